module ppn_agree_mgr
  import ppn_pkg::*;
#(
    parameter ppn_cfg_t Cfg = PpnDefaultCfg
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */
    // the cycle count and the boundary are read
    input  ppn_time_t               time_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [ModeW-1:0] net_mode_i,
    input  logic                    slot_a_i,
    input  logic                    slot_b_i,
    input  logic                    report_valid_i,
    input  logic        [ CtxW-1:0] report_events_i,
    input  logic        [ CtxW-1:0] fault_field_i,
    output logic        [DataW-1:0] decision_word_o,
    output ppn_msg_rx_t             local_a_o,
    output ppn_msg_rx_t             local_b_o,
    output logic        [ CtxW-1:0] context_o
);

  logic          [CtxW-1:0] events_q;
  logic          [CtxW-1:0] events;
  logic                     latched_q;
  logic                     latch;
  ppn_decision_t            word_q;
  ppn_decision_t            word_d;

  // events of the reports taken so far in this cycle, the boundary tick starting afresh
  always_comb begin
    events = time_i.boundary ? '0 : events_q;
    if (report_valid_i) begin
      events = events | report_events_i;
    end
  end

  // the first decision slot of the cycle latches the decision
  assign latch = (slot_a_i || slot_b_i) && (!latched_q || time_i.boundary);

  always_comb begin
    word_d       = '0;
    word_d.cycle = time_i.cycle;
    word_d.mode  = net_mode_i;
    word_d.ctx   = events | fault_field_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_q  <= '0;
      latched_q <= 1'b0;
      word_q    <= '0;
    end else begin
      events_q <= events;
      if (latch) begin
        latched_q <= 1'b1;
        word_q    <= word_d;
      end else if (time_i.boundary) begin
        latched_q <= 1'b0;
      end
    end
  end

  // the injector reads word 0 on the tick after its slot fires, so the word comes straight from the
  // register and the slot path ends at the latch
  assign decision_word_o = word_q;
  assign context_o = word_q.ctx;

  // internal copies for the attachments' own agents, which cannot be lost
  always_comb begin
    local_a_o          = '0;
    local_a_o.valid    = latch;
    local_a_o.src      = TileIdW'(Cfg.mgr_tile_a);
    local_a_o.words[0] = word_d;
    local_b_o          = '0;
    local_b_o.valid    = latch;
    local_b_o.src      = TileIdW'(Cfg.mgr_tile_b);
    local_b_o.words[0] = word_d;
  end

`ifndef SYNTHESIS
  // assertions sample the reset on the clock, which verilator takes for a synchronous reset
  /* verilator lint_off SYNCASYNCNET */
  assert property (@(posedge clk_i) disable iff (!rst_ni) latch |-> time_i.running);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !latch |=> $stable(decision_word_o));
  assert property (@(posedge clk_i) disable iff (!rst_ni) latch |=> latched_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {latch, decision_word_o, context_o}
  ));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

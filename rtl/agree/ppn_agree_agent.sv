module ppn_agree_agent
  import ppn_pkg::*;
#(
    parameter ppn_cfg_t    Cfg    = PpnDefaultCfg,
    parameter int unsigned TileId = 0
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */
    // the tick, the cycle count and the boundary are read
    input  ppn_time_t               time_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                    running_i,
    input  logic        [ModeW-1:0] mode_i,
    input  logic                    tt_stopped_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // a decision uses word 0 only
    input  ppn_msg_rx_t             decision_rx_i,
    input  ppn_msg_rx_t             decision_local_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                    branch_now_i,
    input  logic        [TickW-1:0] branch_instant_i,
    input  logic                    mode_agreed_i,
    output logic        [ CtxW-1:0] context_o,
    output logic                    decision_heard_o,
    output logic                    decision_ok_o,
    output logic        [ModeW-1:0] decision_mode_o,
    output logic                    decision_lost_o
);

  // every field of word 0 above the cycle count, which a copy must match to be taken
  localparam int unsigned FieldW = DataW - CycleW;

  typedef struct packed {
    logic              valid;
    logic [CycleW-1:0] cycle;
    logic [FieldW-1:0] fields;
  } copy_t;

  copy_t                      copy_local;
  copy_t                      copy_rx;
  logic                       take_local;
  logic                       take_rx;

  // first copy of the cycle, and the first copy that differs from it
  logic                       first_valid_q;
  logic          [ TickW-1:0] first_tick_q;
  logic          [FieldW-1:0] first_fields_q;
  logic                       differ_q;
  logic          [ TickW-1:0] differ_tick_q;
  logic                       first_valid;
  logic          [FieldW-1:0] first_fields;
  logic                       differ;
  logic                       first_valid_d;
  logic          [ TickW-1:0] first_tick_d;
  logic          [FieldW-1:0] first_fields_d;
  logic                       differ_d;
  logic          [ TickW-1:0] differ_tick_d;
  /* verilator lint_off UNUSEDSIGNAL */
  // the cycle count is matched on arrival, and spare bits only count as differences
  ppn_decision_t              first_word;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                       used_q;
  logic                       lost_q;
  logic                       in_time;
  logic                       agreed;
  logic                       own_mode;

  assign copy_local = '{
          valid: decision_local_i.valid,
          cycle: decision_local_i.words[0][CycleW-1:0],
          fields: decision_local_i.words[0][DataW-1:CycleW]
      };
  assign copy_rx = '{
          valid: decision_rx_i.valid,
          cycle: decision_rx_i.words[0][CycleW-1:0],
          fields: decision_rx_i.words[0][DataW-1:CycleW]
      };

  // a copy for another cycle is dropped on arrival
  assign take_local = running_i && copy_local.valid && copy_local.cycle == time_i.cycle;
  assign take_rx = running_i && copy_rx.valid && copy_rx.cycle == time_i.cycle;

  // each boundary starts a new cycle with no copy
  assign first_valid = first_valid_q && !time_i.boundary;
  assign first_fields = first_fields_q;
  assign differ = differ_q && !time_i.boundary;

  // the internal copy ranks first when both arrive on one tick
  always_comb begin
    first_valid_d  = first_valid;
    first_tick_d   = first_tick_q;
    first_fields_d = first_fields;
    differ_d       = differ;
    differ_tick_d  = differ_tick_q;
    if (!first_valid) begin
      if (take_local) begin
        first_valid_d  = 1'b1;
        first_tick_d   = time_i.tick;
        first_fields_d = copy_local.fields;
      end else if (take_rx) begin
        first_valid_d  = 1'b1;
        first_tick_d   = time_i.tick;
        first_fields_d = copy_rx.fields;
      end
    end
    if (!differ && ((take_local && first_valid && copy_local.fields != first_fields)
                    || (take_rx && (first_valid || take_local)
                        && copy_rx.fields != first_fields_d))) begin
      differ_d      = 1'b1;
      differ_tick_d = time_i.tick;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_valid_q  <= 1'b0;
      first_tick_q   <= '0;
      first_fields_q <= '0;
      differ_q       <= 1'b0;
      differ_tick_q  <= '0;
    end else begin
      first_valid_q  <= first_valid_d && running_i;
      first_tick_q   <= first_tick_d;
      first_fields_q <= first_fields_d;
      differ_q       <= differ_d && running_i;
      differ_tick_q  <= differ_tick_d;
    end
  end

  // copies that arrived on or after the branch instant do not count
  assign first_word = ppn_decision_t'({first_fields_q, CycleW'(0)});
  assign in_time = first_tick_q < branch_instant_i;
  assign agreed = !differ || differ_tick_q >= branch_instant_i;
  assign own_mode = tt_stopped_i || first_word.mode == mode_i;

  assign decision_heard_o = first_valid;
  assign decision_ok_o = first_valid && in_time && agreed && own_mode;
  assign decision_mode_o = first_word.mode;
  assign context_o = first_word.ctx;

  // one pulse per running cycle that ended with no decision applied
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q <= 1'b0;
      lost_q <= 1'b0;
    end else begin
      lost_q <= time_i.boundary && running_i && mode_agreed_i && !used_q;
      if (time_i.boundary || !running_i) begin
        used_q <= 1'b0;
      end else if (branch_now_i && decision_ok_o) begin
        used_q <= 1'b1;
      end
    end
  end

  assign decision_lost_o = lost_q;

`ifndef SYNTHESIS
  localparam bit Attachment = TileId == Cfg.mgr_tile_a || TileId == Cfg.mgr_tile_b;

  // assertions sample the reset on the clock, which verilator takes for a synchronous reset
  /* verilator lint_off SYNCASYNCNET */
  assert property (@(posedge clk_i) disable iff (!rst_ni) decision_ok_o |-> decision_heard_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) branch_now_i |-> running_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) differ_q |-> first_valid_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   differ_q |-> differ_tick_q >= first_tick_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {decision_heard_o, decision_ok_o, decision_lost_o}
  ));
  if (!Attachment) begin : g_no_local
    assert property (@(posedge clk_i) disable iff (!rst_ni) !decision_local_i.valid);
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

module ppn_router
  import ppn_pkg::*;
#(
    parameter ppn_cfg_t    Cfg      = PpnDefaultCfg,
    parameter int unsigned RouterId = 0
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  ppn_flit_t                       in_flit_i    [NumPorts],
    output ppn_credit_t                     in_credit_o  [NumPorts],
    output ppn_flit_t                       out_flit_o   [NumPorts],
    input  ppn_credit_t                     out_credit_i [NumPorts],
    input  logic        [     NumPorts-1:0] fence_in_i,
    input  logic        [     NumPorts-1:0] fence_out_i,
    output logic                            collision_o,
    output logic        [   DropCountW-1:0] be_drops_o,
    output logic                            route_error_o,
    output logic        [DiscardCountW-1:0] be_discards_o
);

  localparam int unsigned PortSelW = $clog2(NumPorts);

  localparam ppn_flit_t TtClosingTail = '{
      valid: 1'b1,
      cls: ClassTt,
      head: 1'b0,
      tail: 1'b1,
      vc: 1'b0,
      poison: 1'b1,
      data: '0
  };

  logic      [NumPorts-1:0] tt_req;
  logic      [PortSelW-1:0] tt_port      [NumPorts];
  ppn_flit_t                tt_flit      [NumPorts];
  logic      [NumPorts-1:0] tt_close_req;
  logic      [PortSelW-1:0] tt_close_port[NumPorts];
  logic      [NumPorts-1:0] tt_win;
  logic      [NumPorts-1:0] tt_select    [NumPorts];
  logic      [NumPorts-1:0] tt_close;
  logic      [NumPorts-1:0] tt_use;
  logic                     collision;
  logic      [   NumVc-1:0] va_req       [NumPorts];
  logic      [PortSelW-1:0] va_port      [NumPorts] [NumVc];
  logic      [   NumVc-1:0] va_grant     [NumPorts];
  logic      [   NumVc-1:0] sa_req       [NumPorts];
  logic      [PortSelW-1:0] sa_port      [NumPorts] [NumVc];
  ppn_flit_t                sa_flit      [NumPorts] [NumVc];
  logic      [   NumVc-1:0] sa_tail      [NumPorts];
  logic      [   NumVc-1:0] sa_grant     [NumPorts];
  logic      [NumPorts-1:0] sa_select    [NumPorts];
  logic      [   NumVc-1:0] sa_vc        [NumPorts];
  logic      [   NumVc-1:0] busy         [NumPorts];
  logic      [   NumVc-1:0] credit_ok    [NumPorts];
  logic      [NumPorts-1:0] be_drop;
  logic      [NumPorts-1:0] route_error;
  logic      [   NumVc-1:0] be_discard   [NumPorts];
  ppn_flit_t                out_tt_flit  [NumPorts];
  ppn_flit_t                out_be_flit  [NumPorts];

  // input ports
  for (genvar p = 0; p < NumPorts; p++) begin : g_input
    ppn_router_input #(
        .Cfg     (Cfg),
        .RouterId(RouterId),
        .Port    (p)
    ) u_input (
        .clk_i,
        .rst_ni,
        .in_flit_i      (in_flit_i[p]),
        .fence_i        (fence_in_i[p]),
        .credit_o       (in_credit_o[p]),
        .tt_req_o       (tt_req[p]),
        .tt_port_o      (tt_port[p]),
        .tt_flit_o      (tt_flit[p]),
        .tt_close_req_o (tt_close_req[p]),
        .tt_close_port_o(tt_close_port[p]),
        .tt_win_i       (tt_win[p]),
        .va_req_o       (va_req[p]),
        .va_port_o      (va_port[p]),
        .va_grant_i     (va_grant[p]),
        .sa_req_o       (sa_req[p]),
        .sa_port_o      (sa_port[p]),
        .sa_flit_o      (sa_flit[p]),
        .sa_grant_i     (sa_grant[p]),
        .be_drop_o      (be_drop[p]),
        .route_error_o  (route_error[p]),
        .be_discard_o   (be_discard[p])
    );

    for (genvar v = 0; v < NumVc; v++) begin : g_tail
      assign sa_tail[p][v] = sa_flit[p][v].tail;
    end
  end

  // arbitration
  ppn_router_alloc u_alloc (
      .clk_i,
      .rst_ni,
      .tt_req_i       (tt_req),
      .tt_port_i      (tt_port),
      .tt_close_req_i (tt_close_req),
      .tt_close_port_i(tt_close_port),
      .tt_win_o       (tt_win),
      .tt_select_o    (tt_select),
      .tt_close_o     (tt_close),
      .tt_use_o       (tt_use),
      .collision_o    (collision),
      .va_req_i       (va_req),
      .va_port_i      (va_port),
      .va_grant_o     (va_grant),
      .sa_req_i       (sa_req),
      .sa_port_i      (sa_port),
      .sa_tail_i      (sa_tail),
      .credit_ok_i    (credit_ok),
      .fence_out_i    (fence_out_i),
      .sa_grant_o     (sa_grant),
      .sa_select_o    (sa_select),
      .sa_vc_o        (sa_vc),
      .busy_o         (busy)
  );

  // crossbar
  always_comb begin
    for (int o = 0; o < NumPorts; o++) begin
      out_tt_flit[o] = tt_close[o] ? TtClosingTail : FlitIdle;
      out_be_flit[o] = FlitIdle;
      for (int p = 0; p < NumPorts; p++) begin
        if (tt_select[o][p]) begin
          out_tt_flit[o] = tt_flit[p];
        end
        for (int v = 0; v < NumVc; v++) begin
          if (sa_select[o][p] && sa_vc[o][v]) begin
            out_be_flit[o] = sa_flit[p][v];
          end
        end
      end
    end
  end

  // output ports
  for (genvar o = 0; o < NumPorts; o++) begin : g_output
    ppn_router_output #(
        .Cfg(Cfg)
    ) u_output (
        .clk_i,
        .rst_ni,
        .tt_flit_i  (out_tt_flit[o]),
        .be_flit_i  (out_be_flit[o]),
        .fence_i    (fence_out_i[o]),
        .busy_i     (busy[o]),
        .credit_i   (out_credit_i[o]),
        .credit_ok_o(credit_ok[o]),
        .out_flit_o (out_flit_o[o])
    );
  end

  // discarded be flits: unrouted at the inputs, switched toward a fenced output
  logic [DiscardCountW-1:0] be_discards;

  always_comb begin
    be_discards = '0;
    for (int p = 0; p < NumPorts; p++) begin
      be_discards = be_discards + DiscardCountW'($countones(be_discard[p]));
      be_discards = be_discards + DiscardCountW'(out_be_flit[p].valid && fence_out_i[p]);
    end
  end

  // event pulses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      collision_o   <= 1'b0;
      be_drops_o    <= '0;
      route_error_o <= 1'b0;
      be_discards_o <= '0;
    end else begin
      collision_o   <= collision;
      be_drops_o    <= DropCountW'($countones(be_drop));
      route_error_o <= |route_error;
      be_discards_o <= be_discards;
    end
  end

`ifndef SYNTHESIS
  // disable iff reads the asynchronous reset as data, which is intended in assertions
  /* verilator lint_off SYNCASYNCNET */
  // a tt flit that wins its output in stage one is on that output in the next cycle
  ppn_flit_t                tt_sent_q       [NumPorts];
  logic      [NumPorts-1:0] tt_sent_valid_q;
  logic      [NumPorts-1:0] tt_won_q;
  logic      [PortSelW-1:0] tt_won_port_q   [NumPorts];
  ppn_flit_t                tt_won_flit_q   [NumPorts];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tt_sent_valid_q <= '0;
      tt_won_q        <= '0;
    end else begin
      for (int o = 0; o < NumPorts; o++) begin
        tt_sent_valid_q[o] <= out_tt_flit[o].valid && !fence_out_i[o];
      end
      for (int p = 0; p < NumPorts; p++) begin
        tt_won_q[p] <= tt_win[p] && !fence_out_i[tt_port[p]];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    tt_sent_q     <= out_tt_flit;
    tt_won_port_q <= tt_port;
    tt_won_flit_q <= tt_flit;
  end

  for (genvar o = 0; o < NumPorts; o++) begin : g_tt_assert
    a_tt_on_output :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        tt_sent_valid_q[o] |-> out_flit_o[o] == tt_sent_q[o]);

    a_tt_won :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (tt_select[o] != '0) |-> out_tt_flit[o].valid && out_tt_flit[o].cls == ClassTt);

    a_no_be_on_tt_output :
    assert property (@(posedge clk_i) disable iff (!rst_ni) tt_use[o] |-> !out_be_flit[o].valid);
  end

  // the discard count of one tick fits its pulse
  int unsigned discard_total;

  always_comb begin
    discard_total = 0;
    for (int p = 0; p < NumPorts; p++) begin
      discard_total += $countones(be_discard[p]) + 32'(out_be_flit[p].valid && fence_out_i[p]);
    end
  end

  a_discards_fit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) discard_total < (1 << DiscardCountW));

  for (genvar p = 0; p < NumPorts; p++) begin : g_in_assert
    a_tt_stage_one_leaves :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        tt_won_q[p] |-> out_flit_o[tt_won_port_q[p]] == tt_won_flit_q[p]);
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

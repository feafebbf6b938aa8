module ppn_router_alloc
  import ppn_pkg::*;
#(
    localparam int unsigned PortSelW = $clog2(NumPorts)
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic [NumPorts-1:0] tt_req_i,
    input  logic [PortSelW-1:0] tt_port_i      [NumPorts],
    input  logic [NumPorts-1:0] tt_close_req_i,
    input  logic [PortSelW-1:0] tt_close_port_i[NumPorts],
    output logic [NumPorts-1:0] tt_win_o,
    output logic [NumPorts-1:0] tt_select_o    [NumPorts],
    output logic [NumPorts-1:0] tt_close_o,
    output logic [NumPorts-1:0] tt_use_o,
    output logic                collision_o,
    input  logic [   NumVc-1:0] va_req_i       [NumPorts],
    input  logic [PortSelW-1:0] va_port_i      [NumPorts][NumVc],
    output logic [   NumVc-1:0] va_grant_o     [NumPorts],
    input  logic [   NumVc-1:0] sa_req_i       [NumPorts],
    input  logic [PortSelW-1:0] sa_port_i      [NumPorts][NumVc],
    input  logic [   NumVc-1:0] sa_tail_i      [NumPorts],
    input  logic [   NumVc-1:0] credit_ok_i    [NumPorts],
    input  logic [NumPorts-1:0] fence_out_i,
    output logic [   NumVc-1:0] sa_grant_o     [NumPorts],
    output logic [NumPorts-1:0] sa_select_o    [NumPorts],
    output logic [   NumVc-1:0] sa_vc_o        [NumPorts],
    output logic [   NumVc-1:0] busy_o         [NumPorts]
);

  // tt arbitration, lowest input port first
  // a closing tail only takes an output that no real tt flit wants, to avoid destroying a
  // scheduled packet
  logic [NumPorts-1:0] tt_want   [NumPorts];
  logic [NumPorts-1:0] close_want[NumPorts];
  logic [NumPorts-1:0] collided;

  always_comb begin
    tt_win_o   = '0;
    tt_close_o = '0;
    collided   = '0;
    for (int o = 0; o < NumPorts; o++) begin
      for (int p = 0; p < NumPorts; p++) begin
        tt_want[o][p]    = tt_req_i[p] && (tt_port_i[p] == PortSelW'(o));
        close_want[o][p] = tt_close_req_i[p] && (tt_close_port_i[p] == PortSelW'(o));
      end
      tt_select_o[o] = tt_want[o] & (~tt_want[o] + 1'b1);
      collided[o]    = (tt_want[o] & (tt_want[o] - 1'b1)) != '0;
      tt_close_o[o]  = (tt_want[o] == '0) && (close_want[o] != '0);
      tt_use_o[o]    = (tt_want[o] != '0) || (close_want[o] != '0);
      tt_win_o       = tt_win_o | tt_select_o[o];
    end
  end

  assign collision_o = |collided;

  // vc allocation
  // a worm keeps its vc number, so each output vc arbitrates among the inputs on that vc
  logic [   NumVc-1:0] busy_q   [NumPorts];
  logic [NumPorts-1:0] va_want  [NumPorts][NumVc];
  logic [NumPorts-1:0] va_win   [NumPorts][NumVc];
  logic [   NumVc-1:0] released [NumPorts];

  always_comb begin
    for (int o = 0; o < NumPorts; o++) begin
      for (int v = 0; v < NumVc; v++) begin
        for (int p = 0; p < NumPorts; p++) begin
          va_want[o][v][p] = va_req_i[p][v] && (va_port_i[p][v] == PortSelW'(o)) && !busy_q[o][v];
        end
      end
    end
  end

  for (genvar o = 0; o < NumPorts; o++) begin : g_va_out
    for (genvar v = 0; v < NumVc; v++) begin : g_va_vc
      ppn_router_arb #(
          .Width(NumPorts)
      ) u_va_arb (
          .clk_i,
          .rst_ni,
          .req_i    (va_want[o][v]),
          .advance_i(1'b1),
          .grant_o  (va_win[o][v])
      );
    end
  end

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      for (int v = 0; v < NumVc; v++) begin
        va_grant_o[p][v] = 1'b0;
        for (int o = 0; o < NumPorts; o++) begin
          va_grant_o[p][v] = va_grant_o[p][v] | va_win[o][v][p];
        end
      end
    end
  end

  // switch allocation, input first
  logic [   NumVc-1:0] sa_eligible [NumPorts];
  logic [   NumVc-1:0] input_pick  [NumPorts];
  logic [PortSelW-1:0] input_port  [NumPorts];
  logic [NumPorts-1:0] output_want [NumPorts];
  logic [NumPorts-1:0] output_win  [NumPorts];
  logic [NumPorts-1:0] input_won;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      for (int v = 0; v < NumVc; v++) begin
        sa_eligible[p][v] = sa_req_i[p][v] && !tt_use_o[sa_port_i[p][v]] &&
            (credit_ok_i[sa_port_i[p][v]][v] || fence_out_i[sa_port_i[p][v]]);
      end
    end
  end

  for (genvar p = 0; p < NumPorts; p++) begin : g_sa_in
    ppn_router_arb #(
        .Width(NumVc)
    ) u_input_arb (
        .clk_i,
        .rst_ni,
        .req_i    (sa_eligible[p]),
        .advance_i(input_won[p]),
        .grant_o  (input_pick[p])
    );
  end

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      input_port[p] = '0;
      for (int v = 0; v < NumVc; v++) begin
        if (input_pick[p][v]) begin
          input_port[p] = sa_port_i[p][v];
        end
      end
    end
    for (int o = 0; o < NumPorts; o++) begin
      for (int p = 0; p < NumPorts; p++) begin
        output_want[o][p] = (input_pick[p] != '0) && (input_port[p] == PortSelW'(o));
      end
    end
  end

  for (genvar o = 0; o < NumPorts; o++) begin : g_sa_out
    ppn_router_arb #(
        .Width(NumPorts)
    ) u_output_arb (
        .clk_i,
        .rst_ni,
        .req_i    (output_want[o]),
        .advance_i(1'b1),
        .grant_o  (output_win[o])
    );
  end

  always_comb begin
    input_won = '0;
    for (int o = 0; o < NumPorts; o++) begin
      input_won = input_won | output_win[o];
    end
    for (int p = 0; p < NumPorts; p++) begin
      sa_grant_o[p] = input_won[p] ? input_pick[p] : '0;
    end
    for (int o = 0; o < NumPorts; o++) begin
      sa_select_o[o] = output_win[o];
      sa_vc_o[o]     = '0;
      for (int p = 0; p < NumPorts; p++) begin
        if (output_win[o][p]) begin
          sa_vc_o[o] = input_pick[p];
        end
      end
    end
  end

  // output vc ownership
  always_comb begin
    for (int o = 0; o < NumPorts; o++) begin
      released[o] = '0;
    end
    for (int p = 0; p < NumPorts; p++) begin
      for (int v = 0; v < NumVc; v++) begin
        if (sa_grant_o[p][v] && sa_tail_i[p][v]) begin
          released[sa_port_i[p][v]][v] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int o = 0; o < NumPorts; o++) begin
        busy_q[o] <= '0;
      end
    end else begin
      for (int o = 0; o < NumPorts; o++) begin
        for (int v = 0; v < NumVc; v++) begin
          busy_q[o][v] <= (busy_q[o][v] && !released[o][v]) || (va_win[o][v] != '0);
        end
      end
    end
  end

  assign busy_o = busy_q;

`ifndef SYNTHESIS
  for (genvar o = 0; o < NumPorts; o++) begin : g_out_assert
    a_tt_select_onehot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(tt_select_o[o]));

    a_sa_select_onehot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(sa_select_o[o]));

    a_no_be_on_tt_output :
    assert property (@(posedge clk_i) disable iff (!rst_ni) tt_use_o[o] |-> sa_select_o[o] == '0);

    a_one_flit_per_output :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
        {tt_select_o[o] != '0, tt_close_o[o], sa_select_o[o] != '0}
    ));

    for (genvar v = 0; v < NumVc; v++) begin : g_vc_assert
      a_route_grant_onehot :
      assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(va_win[o][v]));

      a_route_grant_free :
      assert property (@(posedge clk_i) disable iff (!rst_ni) (va_win[o][v] != '0) |-> !busy_q[o][v]);

      a_release_held :
      assert property (@(posedge clk_i) disable iff (!rst_ni) released[o][v] |-> busy_q[o][v]);
    end
  end

  for (genvar p = 0; p < NumPorts; p++) begin : g_in_assert
    a_switch_grant_onehot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(sa_grant_o[p]));

    a_switch_grant_credit :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (sa_grant_o[p] != '0) |-> (sa_eligible[p] & sa_grant_o[p]) != '0);
  end
`endif

endmodule

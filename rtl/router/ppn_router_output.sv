module ppn_router_output
  import ppn_pkg::*;
#(
    parameter ppn_cfg_t Cfg = PpnDefaultCfg
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  ppn_flit_t               tt_flit_i,
    input  ppn_flit_t               be_flit_i,
    input  logic                    fence_i,
    input  logic        [NumVc-1:0] busy_i,
    input  ppn_credit_t             credit_i,
    output logic        [NumVc-1:0] credit_ok_o,
    output ppn_flit_t               out_flit_o
);

  localparam int unsigned Depth = Cfg.vc_depth;
  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned IdleW = $clog2(CreditResyncIdle + 1);
  localparam logic [CountW-1:0] FullCount = CountW'(Depth);
  localparam logic [IdleW-1:0] IdleLimit = IdleW'(CreditResyncIdle);

  // output register, tt before be
  ppn_flit_t flit_d;

  always_comb begin
    if (fence_i) begin
      flit_d = FlitIdle;
    end else if (tt_flit_i.valid) begin
      flit_d = tt_flit_i;
    end else begin
      flit_d = be_flit_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_flit_o <= FlitIdle;
    end else begin
      out_flit_o <= flit_d;
    end
  end

  // downstream credits, registered so no path runs from credit_i to an upstream credit
  ppn_credit_t              credit_q;
  logic        [CountW-1:0] count_q  [NumVc];
  logic        [ IdleW-1:0] idle_q   [NumVc];
  logic        [ NumVc-1:0] send;
  logic        [ NumVc-1:0] resync;
  logic        [ NumVc-1:0] overflow;

  always_comb begin
    for (int v = 0; v < NumVc; v++) begin
      send[v]        = be_flit_i.valid && (be_flit_i.vc == 1'(v)) && !fence_i;
      // idle long enough for every credit to be back, so an empty downstream VC means a full count,
      // also while a worm owns the VC and waits for flits
      resync[v]      = (idle_q[v] == IdleLimit) && credit_q.empty[v] && !send[v];
      overflow[v]    = credit_q.credit[v] && !send[v] && (count_q[v] == FullCount);
      credit_ok_o[v] = count_q[v] != '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= '{credit: '0, empty: '1};
      for (int v = 0; v < NumVc; v++) begin
        count_q[v] <= FullCount;
        idle_q[v]  <= '0;
      end
    end else begin
      credit_q <= credit_i;
      for (int v = 0; v < NumVc; v++) begin
        // a restored count wins over a credit arriving in the same cycle, because the
        // empty level that allows it already covers that credit
        if (resync[v]) begin
          count_q[v] <= FullCount;
        end else if (!overflow[v]) begin
          count_q[v] <= count_q[v] - CountW'(send[v]) + CountW'(credit_q.credit[v]);
        end
        if (send[v]) begin
          idle_q[v] <= '0;
        end else if (idle_q[v] != IdleLimit) begin
          idle_q[v] <= idle_q[v] + 1'b1;
        end
      end
    end
  end

`ifndef SYNTHESIS
  a_one_flit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(tt_flit_i.valid && be_flit_i.valid));

  a_be_class :
  assert property (@(posedge clk_i) disable iff (!rst_ni) be_flit_i.valid |-> be_flit_i.cls == ClassBe);

  for (genvar v = 0; v < NumVc; v++) begin : g_vc_assert
    a_send_with_credit :
    assert property (@(posedge clk_i) disable iff (!rst_ni) send[v] |-> count_q[v] != '0);

    a_no_credit_overflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !overflow[v]);

    a_count_in_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni) count_q[v] <= FullCount);

    a_send_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni) send[v] |-> busy_i[v]);
  end
`endif

endmodule

module ppn_formal_guard
  import ppn_pkg::*;
#(
    parameter ppn_cfg_t    Cfg    = PpnFormalCfg,
    parameter int unsigned TileId = 0
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input ppn_flit_t                ni_flit_i,
    input ppn_credit_t              router_credit_i,
    input ppn_time_t                time_i,
    input logic                     running_i,
    input logic         [ModeW-1:0] mode_i,
    input logic                     bank_i,
    input logic                     fail_silent_i,
    input logic                     fence_i,
    input logic                     clear_i,
    input logic         [      3:0] cut_cycles_i,
    input ppn_cfg_req_t             cfg_req_i
);

  ppn_credit_t  ni_credit;
  // the head bit of a closing tail is not checked
  ppn_flit_t    router_flit;
  ppn_cfg_rsp_t cfg_rsp;
  logic         cut_off;
  logic         violation;
  logic         ecc_corrected;
  logic         ecc_fatal;

  ppn_guard #(
      .Cfg   (Cfg),
      .TileId(TileId)
  ) u_guard (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ni_flit_i      (ni_flit_i),
      .ni_credit_o    (ni_credit),
      .router_flit_o  (router_flit),
      .router_credit_i(router_credit_i),
      .time_i         (time_i),
      .running_i      (running_i),
      .mode_i         (mode_i),
      .bank_i         (bank_i),
      .fail_silent_i  (fail_silent_i),
      .fence_i        (fence_i),
      .clear_i        (clear_i),
      .cut_cycles_i   (cut_cycles_i),
      .cfg_req_i      (cfg_req_i),
      .cfg_rsp_o      (cfg_rsp),
      .cut_off_o      (cut_off),
      .violation_o    (violation),
      .ecc_corrected_o(ecc_corrected),
      .ecc_fatal_o    (ecc_fatal)
  );

  logic unused_outputs;
  assign unused_outputs = ^{ni_credit, cfg_rsp, violation, ecc_corrected, ecc_fatal};

  // history of the causes, and closing tails sent per class and vc since silence began
  logic       fence_q;
  logic       cut_q;
  logic       clear_q;
  logic       silent_q;
  logic       silenced_q;
  logic [1:0] tt_tails_q;
  logic [1:0] be_tails_q   [NumVc];
  logic       closing_tail;

  assign closing_tail = router_flit.valid && router_flit.poison && router_flit.tail &&
      router_flit.data == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fence_q    <= 1'b0;
      cut_q      <= 1'b0;
      clear_q    <= 1'b0;
      silent_q   <= 1'b0;
      silenced_q <= 1'b0;
      tt_tails_q <= '0;
      for (int v = 0; v < NumVc; v++) begin
        be_tails_q[v] <= '0;
      end
    end else begin
      fence_q    <= fence_i;
      cut_q      <= cut_off;
      clear_q    <= clear_i;
      silent_q   <= fail_silent_i;
      silenced_q <= cut_off || fail_silent_i;
      if (!silenced_q) begin
        tt_tails_q <= '0;
        for (int v = 0; v < NumVc; v++) begin
          be_tails_q[v] <= '0;
        end
      end else if (router_flit.valid) begin
        if (router_flit.cls == ClassTt) begin
          tt_tails_q <= tt_tails_q + 2'(tt_tails_q != '1);
        end else begin
          be_tails_q[router_flit.vc] <= be_tails_q[router_flit.vc] +
              2'(be_tails_q[router_flit.vc] != '1);
        end
      end
    end
  end

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
  end

  // a fence cuts the tile off on the next tick, even against a clear
  always_comb begin
    if (rst_ni && started_q) begin
      if (fence_q) begin
        assert (cut_off);
      end
      if (cut_q && !clear_q) begin
        assert (cut_off);
      end

      // while cut off or fail-silent only one poisoned tail per packet class and vc leaves
      if (cut_q || silent_q) begin
        assert (!router_flit.valid || closing_tail);
      end
      if (silenced_q) begin
        assert (tt_tails_q == '0 || (tt_tails_q == 2'd1 && !(router_flit.valid &&
                router_flit.cls == ClassTt)));
        for (int v = 0; v < NumVc; v++) begin
          assert (be_tails_q[v] == '0 || (be_tails_q[v] == 2'd1 && !(router_flit.valid &&
                  router_flit.cls == ClassBe && router_flit.vc == 1'(v))));
        end
      end
    end
  end
`endif

`ifndef SYNTHESIS
  // the same properties for simulation
  a_fence_cuts :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fence_q |-> cut_off)
  else $fatal(1, "FAIL a_fence_cuts");

  a_cut_holds :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cut_q && !clear_q |-> cut_off)
  else $fatal(1, "FAIL a_cut_holds");

  a_silent_closing_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (cut_q || silent_q) && router_flit.valid |-> closing_tail)
  else $fatal(1, "FAIL a_silent_closing_only");

  a_one_tt_tail :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      silenced_q |-> tt_tails_q == '0 ||
      (tt_tails_q == 2'd1 && !(router_flit.valid && router_flit.cls == ClassTt)))
  else $fatal(1, "FAIL a_one_tt_tail");

  for (genvar v = 0; v < NumVc; v++) begin : g_vc
    a_one_be_tail :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        silenced_q |-> be_tails_q[v] == '0 || (be_tails_q[v] == 2'd1 &&
        !(router_flit.valid && router_flit.cls == ClassBe && router_flit.vc == 1'(v))))
    else $fatal(1, "FAIL a_one_be_tail");
  end
`endif

endmodule

module ppn_guard
  import ppn_pkg::*;
#(
    parameter ppn_pkg::ppn_cfg_t Cfg    = ppn_pkg::PpnDefaultCfg,
    parameter int unsigned       TileId = 0
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  ppn_flit_t                ni_flit_i,
    output ppn_credit_t              ni_credit_o,
    output ppn_flit_t                router_flit_o,
    input  ppn_credit_t              router_credit_i,
    input  ppn_time_t                time_i,
    input  logic                     running_i,
    input  logic         [ModeW-1:0] mode_i,
    input  logic                     bank_i,
    input  logic                     fail_silent_i,
    input  logic                     fence_i,
    input  logic                     clear_i,
    input  logic         [      3:0] cut_cycles_i,
    input  ppn_cfg_req_t             cfg_req_i,
    output ppn_cfg_rsp_t             cfg_rsp_o,
    output logic                     cut_off_o,
    output logic                     violation_o,
    output logic                     ecc_corrected_o,
    output logic                     ecc_fatal_o
);

  localparam bit IsMaster = TileId == Cfg.time_master;
  localparam int unsigned OwedW = $clog2(Cfg.vc_depth + 1);
  localparam int unsigned RunW = 4;

  typedef enum logic [1:0] {
    TtIdle,
    TtPass,
    TtDrop
  } tt_state_e;

  typedef enum logic [1:0] {
    BeIdle,
    BeOpen,
    BeDrop
  } be_state_e;

  logic window_open;
  logic walk_corrected;
  logic walk_fatal;

  ppn_guard_walk #(
      .Cfg   (Cfg),
      .TileId(TileId)
  ) u_walk (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .time_i         (time_i),
      .mode_i         (mode_i),
      .bank_i         (bank_i),
      .cfg_req_i      (cfg_req_i),
      .cfg_rsp_o      (cfg_rsp_o),
      .window_open_o  (window_open),
      .ecc_corrected_o(walk_corrected),
      .ecc_fatal_o    (walk_fatal)
  );

  tt_state_e tt_state_q;
  logic tt_sync_q;
  be_state_e [NumVc-1:0] be_state_q;
  logic cut_q;
  logic fatal_q;
  logic cycle_violation_q;
  logic [RunW-1:0] run_q;
  logic [NumVc-1:0][OwedW-1:0] owed_q;
  ppn_flit_t out_q;
  ppn_credit_t credit_q;
  logic violation_q;

  // flit classification
  /* verilator lint_off UNUSEDSIGNAL */
  // only kind and startup of a head word matter here
  ppn_head_t head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic running;
  logic silenced;
  logic is_tt;
  logic is_be;
  logic startup_head;

  assign head = ppn_head_t'(ni_flit_i.data);
  assign running = time_i.running && running_i;
  assign silenced = cut_q || fail_silent_i;
  assign is_tt = ni_flit_i.valid && ni_flit_i.cls == ClassTt;
  assign is_be = ni_flit_i.valid && ni_flit_i.cls == ClassBe;
  assign startup_head = ni_flit_i.head && head.kind == KindSync && head.startup;

  // scheduled flits: a window while running, only start-up syncs at the master before
  logic head_ok;
  logic body_ok;
  logic tt_pass;
  logic tt_block;
  logic tt_poison;

  always_comb begin
    if (running) begin
      head_ok = window_open;
      body_ok = window_open;
    end else begin
      head_ok = IsMaster && startup_head;
      body_ok = IsMaster && tt_sync_q;
    end
  end

  assign tt_pass = is_tt && !silenced &&
                   (ni_flit_i.head ? head_ok : (tt_state_q == TtPass && body_ok));
  assign tt_block = is_tt && !tt_pass;
  assign tt_poison = tt_block && tt_state_q == TtPass;

  // best-effort flits per virtual channel
  logic be_open;
  logic be_dropping;
  logic be_pass;
  logic be_block;
  logic be_poison;

  assign be_open = be_state_q[ni_flit_i.vc] == BeOpen;
  assign be_dropping = be_state_q[ni_flit_i.vc] == BeDrop;
  assign be_pass = is_be && !be_dropping && running && !silenced;
  assign be_poison = is_be && !be_dropping && !be_pass && be_open;
  assign be_block = is_be && !be_pass && !be_poison;

  // output register
  ppn_flit_t poison_tail;

  always_comb begin
    poison_tail        = FlitIdle;
    poison_tail.valid  = 1'b1;
    poison_tail.cls    = ni_flit_i.cls;
    poison_tail.tail   = 1'b1;
    poison_tail.vc     = ni_flit_i.cls == ClassTt ? 1'b0 : ni_flit_i.vc;
    poison_tail.poison = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q <= FlitIdle;
    end else if (tt_pass || be_pass) begin
      out_q <= ni_flit_i;
    end else if (tt_poison || be_poison) begin
      out_q <= poison_tail;
    end else begin
      out_q <= FlitIdle;
    end
  end

  // packet state, the unused encoding back to idle
  tt_state_e tt_state_d;

  // a cycle without a scheduled flit ends the packet, as at the router
  always_comb begin
    tt_state_d = TtIdle;
    unique case (tt_state_q)
      TtIdle, TtPass, TtDrop: begin
        if (tt_pass) begin
          tt_state_d = ni_flit_i.tail ? TtIdle : TtPass;
        end else if (tt_block) begin
          tt_state_d = ni_flit_i.tail ? TtIdle : TtDrop;
        end
      end
      default: tt_state_d = TtIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tt_state_q <= TtIdle;
      tt_sync_q  <= 1'b0;
    end else begin
      tt_state_q <= tt_state_d;
      if (tt_pass && ni_flit_i.head) begin
        tt_sync_q <= startup_head;
      end
    end
  end

  for (genvar v = 0; v < NumVc; v++) begin : g_be_state
    logic here;
    be_state_e state_d;
    assign here = is_be && ni_flit_i.vc == 1'(v);

    always_comb begin
      state_d = be_state_q[v];
      unique case (be_state_q[v])
        BeIdle, BeOpen, BeDrop: begin
          if (here) begin
            if (ni_flit_i.tail) begin
              state_d = BeIdle;
            end else if (be_pass) begin
              if (ni_flit_i.head) begin
                state_d = BeOpen;
              end
            end else if (be_poison || be_dropping || ni_flit_i.head) begin
              state_d = BeDrop;
            end
          end
        end
        default: state_d = BeIdle;
      endcase
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        be_state_q[v] <= BeIdle;
      end else begin
        be_state_q[v] <= state_d;
      end
    end
  end

  // credits of blocked best-effort flits are returned here
  for (genvar v = 0; v < NumVc; v++) begin : g_credit
    logic blocked_here;
    logic give;
    assign blocked_here = be_block && ni_flit_i.vc == 1'(v);
    assign give = owed_q[v] != '0 && !router_credit_i.credit[v];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        owed_q[v]          <= '0;
        credit_q.credit[v] <= 1'b0;
        credit_q.empty[v]  <= 1'b0;
      end else begin
        owed_q[v]          <= owed_q[v] + OwedW'(blocked_here) - OwedW'(give);
        credit_q.credit[v] <= router_credit_i.credit[v] || give;
        credit_q.empty[v]  <= router_credit_i.empty[v] && owed_q[v] == '0 && !blocked_here;
      end
    end
  end

  // consecutive violation cycles, limit zero taken as one
  logic violation;
  logic counted;
  logic cycle_counted;
  logic [3:0] limit_min;
  logic [RunW-1:0] run_now;
  logic [RunW:0] run_total;
  logic run_cut;

  assign violation = tt_block && !silenced;
  assign counted   = violation && running;
  always_comb begin
    run_now = run_q;
    if (time_i.boundary) begin
      run_now = (cycle_violation_q && run_q != '1) ? run_q + 1'b1 : (cycle_violation_q ? run_q : '0);
    end
  end

  // The held run is compared on every tick, so a lowered limit that it already meets cuts
  // the tile off without a new violation. A clear drops the run unless its own tick counts one.
  assign cycle_counted = counted || (cycle_violation_q && !time_i.boundary);
  assign run_total = {1'b0, run_now} + (RunW + 1)'(cycle_counted);
  assign limit_min = (cut_cycles_i == '0) ? 4'd1 : cut_cycles_i;
  assign run_cut = (counted || !clear_i) && run_total >= (RunW + 1)'(limit_min);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q             <= '0;
      cycle_violation_q <= 1'b0;
    end else if (clear_i) begin
      run_q             <= '0;
      cycle_violation_q <= 1'b0;
    end else begin
      run_q <= run_now;
      if (time_i.boundary) begin
        cycle_violation_q <= counted;
      end else if (counted) begin
        cycle_violation_q <= 1'b1;
      end
    end
  end

  // cut-off latch
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cut_q   <= 1'b0;
      fatal_q <= 1'b0;
    end else begin
      if (fence_i || walk_fatal || run_cut) begin
        cut_q <= 1'b1;
      end else if (clear_i) begin
        cut_q <= 1'b0;
      end
      if (walk_fatal) begin
        fatal_q <= 1'b1;
      end else if (clear_i) begin
        fatal_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      violation_q <= 1'b0;
    end else begin
      violation_q <= violation;
    end
  end

  assign router_flit_o = out_q;
  assign ni_credit_o = credit_q;
  assign cut_off_o = cut_q;
  assign violation_o = violation_q;
  assign ecc_corrected_o = walk_corrected;
  assign ecc_fatal_o = fatal_q;

`ifndef SYNTHESIS
  // assertions sample the reset on the clock, which verilator takes for a synchronous reset
  /* verilator lint_off SYNCASYNCNET */
  logic open_q;
  logic running_q;
  logic startup_q;

  always_ff @(posedge clk_i) begin
    open_q    <= window_open;
    running_q <= running;
    startup_q <= IsMaster && !running && (startup_head || (!ni_flit_i.head && tt_sync_q));
  end

  // one register from the interface to the router
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   router_flit_o.valid && !router_flit_o.poison |-> router_flit_o == $past(
      ni_flit_i
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(
      ni_flit_i.valid
  ) |-> !router_flit_o.valid);

  // a silenced tile sends at most the poisoned tail that closes a packet
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      cut_q || fail_silent_i
  ) && router_flit_o.valid |-> router_flit_o.poison && router_flit_o.tail);

  // no scheduled flit leaves outside a window of the current mode
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   router_flit_o.valid && router_flit_o.cls == ClassTt && !router_flit_o.poison
                   |-> (running_q && open_q) || (!running_q && startup_q));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   router_flit_o.valid && router_flit_o.cls == ClassBe && !router_flit_o.poison
                   |-> running_q);

  // a truncated packet is closed by a poisoned tail in place of its first blocked flit
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   tt_block && tt_state_q == TtPass |=> router_flit_o.valid &&
                                                        router_flit_o.tail && router_flit_o.poison);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   router_flit_o.valid && router_flit_o.poison |-> router_flit_o.tail);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   tt_state_q == TtDrop && is_tt && !ni_flit_i.head |-> tt_block);
  assert property (@(posedge clk_i) disable iff (!rst_ni) fence_i |=> cut_q);

  // packet states never take their unused encoding
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   tt_state_q inside {TtIdle, TtPass, TtDrop});
  for (genvar v = 0; v < NumVc; v++) begin : g_be_state_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     be_state_q[v] inside {BeIdle, BeOpen, BeDrop});
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   owed_q[0] <= OwedW'(Cfg.vc_depth) && owed_q[1] <= OwedW'(Cfg.vc_depth));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

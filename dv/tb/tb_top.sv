module tb_top;
  import ppn_pkg::*;
  import ppn_tb_regs_pkg::*;
  import ppn_model_dpi_pkg::*;
  import ppn_tb_pkg::*;

  localparam ppn_cfg_t Cfg = PpnDefaultCfg;
  localparam int N = NumTiles;
  localparam int NocHalfPeriod = 1500;

  // clocks and resets
  logic                      clk_noc;
  logic                      rst_noc_n;
  logic         [N-1:0]      aclk;
  logic         [N-1:0]      aresetn;
  int                        tile_half_period[N];

  // ports
  ppn_apb_req_t              apb_req;
  ppn_apb_rsp_t              apb_rsp;
  logic                      irq_noc;
  ppn_axi_req_t [N-1:0]      axi_req;
  ppn_axi_rsp_t [N-1:0]      axi_rsp;
  logic         [N-1:0]      irq_tile;
  logic         [N-1:0]      qreqn;
  logic         [N-1:0]      qacceptn;
  logic         [N-1:0]      qdeny;
  logic         [N-1:0]      qactive;
  logic         [N-1:0]      perf_req;
  logic         [N-1:0][3:0] perf_level;
  logic         [N-1:0]      perf_ack;

  // clock controller policies and what each controller saw
  bit                        cc_deny[N];
  int                        cc_answer_min[N];
  int                        cc_answer_max[N];
  int                        cc_release_max[N];
  int                        cc_ack_min[N];
  int                        cc_ack_max[N];
  bit                        cc_qactive[N];
  bit                        cc_gate[N];
  bit                        cc_stopped[N];
  int                        cc_requests[N];
  int                        cc_accepts[N];
  int                        cc_denies[N];
  int                        cc_handshakes[N];
  logic         [3:0]        cc_level[N];

  int unsigned               seed;
  bit                        monitors_on;
  longint                    watchdog_limit;

  ppn_top #(
      .Cfg(Cfg)
  ) dut (
      .clk_noc   (clk_noc),
      .rst_noc_n (rst_noc_n),
      .apb_req   (apb_req),
      .apb_rsp   (apb_rsp),
      .irq_noc   (irq_noc),
      .aclk      (aclk),
      .aresetn   (aresetn),
      .axi_req   (axi_req),
      .axi_rsp   (axi_rsp),
      .irq_tile  (irq_tile),
      .qreqn     (qreqn),
      .qacceptn  (qacceptn),
      .qdeny     (qdeny),
      .qactive   (qactive),
      .perf_req  (perf_req),
      .perf_level(perf_level),
      .perf_ack  (perf_ack)
  );

  // clock generation
  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    seed_rng(seed);
    for (int t = 0; t < N; t++) tile_half_period[t] = 1250 + rnd(4751);
    for (int t = 0; t < N; t++) begin
      cc_deny[t] = 1'b0;
      cc_answer_min[t] = 1;
      cc_answer_max[t] = 4;
      cc_release_max[t] = 4;
      cc_ack_min[t] = 0;
      cc_ack_max[t] = 4;
      cc_qactive[t] = 1'b0;
      cc_gate[t] = 1'b1;
    end
    clk_noc = 1'b0;
    forever #(NocHalfPeriod) clk_noc = ~clk_noc;
  end

  // each tile clock runs free and reaches the port through its clock controller's gate
  logic [N-1:0] tile_clock;

  for (genvar t = 0; t < N; t++) begin : gen_tile_clock
    initial begin
      tile_clock[t] = 1'b0;
      #(1 + t * 37);
      forever #(tile_half_period[t]) tile_clock[t] = ~tile_clock[t];
    end
  end

  // each reset as the block sees it, held for its release latency after the port rises
  int                        noc_release_edges;
  int                        tile_release_edges[N];
  logic                      noc_held;
  logic         [N-1:0]      tile_held;

  always @(posedge clk_noc or negedge rst_noc_n)
    if (rst_noc_n !== 1'b1) noc_release_edges <= 0;
    else if (noc_release_edges < ResetReleaseCycles) noc_release_edges <= noc_release_edges + 1;

  assign noc_held = noc_release_edges < ResetReleaseCycles;

  // a tile port takes a NoC reset on the second or third edge of its clock, so its count of
  // edges starts again at each fall
  int                        noc_falls;
  int                        tile_seen_falls[N];
  int                        noc_fall_edges[N];

  initial noc_falls = 0;

  always @(negedge rst_noc_n) noc_falls <= noc_falls + 1;

  always @(posedge clk_noc)
    if (monitors_on && noc_held && apb_rsp.pready === 1'b1) fail("PREADY high during NoC reset");

  // NoC cycle count and watchdog
  initial noc_cycle = 0;

  always @(posedge clk_noc) begin
    noc_cycle <= noc_cycle + 1;
    if (watchdog_limit > 0 && noc_cycle >= watchdog_limit) begin
      $display("FAIL %s: watchdog expired after %0d NoC cycles", test_name, noc_cycle);
      $fatal(1, "watchdog");
    end
  end

  // apb and axi agents
  tb_apb_if apb_if (.pclk(clk_noc));
  assign apb_req = apb_if.req;
  assign apb_if.rsp = apb_rsp;

  tb_apb_master apb;
  tb_axi_master axi [N];

  for (genvar t = 0; t < N; t++) begin : gen_axi
    tb_axi_if axi_if (.aclk(aclk[t]));
    assign axi_if.aresetn = aresetn[t];
    assign axi_req[t] = axi_if.req_out;
    assign axi_if.rsp = axi_rsp[t];

    initial begin
      axi[t] = new(axi_if, t);
      axi[t].reset_outputs();
    end

    // no port accepts a transfer while the logic behind it is in reset
    always @(posedge aclk[t] or negedge aresetn[t])
      if (aresetn[t] !== 1'b1) tile_release_edges[t] <= 0;
      else if (tile_release_edges[t] < ResetReleaseCycles) tile_release_edges[t] <= tile_release_edges[t] + 1;

    assign tile_held[t] = tile_release_edges[t] < ResetReleaseCycles;

    initial tile_seen_falls[t] = 0;

    always @(posedge aclk[t])
      if (tile_seen_falls[t] != noc_falls) begin
        tile_seen_falls[t] <= noc_falls;
        noc_fall_edges[t]  <= 1;
      end else if (noc_fall_edges[t] < 3) begin
        noc_fall_edges[t] <= noc_fall_edges[t] + 1;
      end

    always @(posedge aclk[t])
      if (monitors_on) begin
        if (tile_held[t] && (axi_rsp[t].aw_ready || axi_rsp[t].w_ready || axi_rsp[t].ar_ready))
          fail($sformatf("tile %0d in reset: a READY is high", t));
        if (tile_held[t] && (axi_rsp[t].b_valid || axi_rsp[t].r_valid))
          fail($sformatf("tile %0d in reset: BVALID or RVALID high", t));
        if (noc_held && !tile_held[t] && tile_seen_falls[t] == noc_falls && noc_fall_edges[t] >= 3 &&
            (axi_rsp[t].aw_ready || axi_rsp[t].w_ready || axi_rsp[t].ar_ready))
          fail($sformatf("tile %0d: a READY is high during NoC reset", t));
      end

    tb_clkctl #(
        .NocPeriod   (2 * NocHalfPeriod),
        .NocRisePhase(NocHalfPeriod)
    ) u_clkctl (
        .clk_i        (tile_clock[t]),
        .rst_ni       (rst_noc_n),
        .tile_i       (t),
        .deny_i       (cc_deny[t]),
        .answer_min_i (cc_answer_min[t]),
        .answer_max_i (cc_answer_max[t]),
        .release_max_i(cc_release_max[t]),
        .ack_min_i    (cc_ack_min[t]),
        .ack_max_i    (cc_ack_max[t]),
        .qactive_i    (cc_qactive[t]),
        .gate_i       (cc_gate[t]),
        .qreqn_i      (qreqn[t]),
        .qacceptn_o   (qacceptn[t]),
        .qdeny_o      (qdeny[t]),
        .qactive_o    (qactive[t]),
        .perf_req_i   (perf_req[t]),
        .perf_level_i (perf_level[t]),
        .perf_ack_o   (perf_ack[t]),
        .clock_o      (aclk[t]),
        .stopped_o    (cc_stopped[t]),
        .requests_o   (cc_requests[t]),
        .accepts_o    (cc_accepts[t]),
        .denies_o     (cc_denies[t]),
        .handshakes_o (cc_handshakes[t]),
        .level_o      (cc_level[t])
    );
  end

  initial begin
    apb = new(apb_if);
    apb.reset_outputs();
  end

  // router outputs counted, local links forced
  ppn_flit_t router_out_seen[N][NumPorts];
  longint router_out_count[N][NumPorts];
  logic ni_force_on[N];
  ppn_flit_t ni_force_value[N];

  // forces are applied when a test signals a change, to keep the trigger cheap
  event force_changed;

  for (genvar t = 0; t < N; t++) begin : gen_probe
    for (genvar p = 0; p < NumPorts; p++) begin : gen_port
      assign router_out_seen[t][p] = dut.router_out_flit[t][p];

      initial router_out_count[t][p] = 0;

      always @(posedge clk_noc) if (router_out_seen[t][p].valid === 1'b1) router_out_count[t][p]++;
    end

    initial begin
      ni_force_on[t] = 1'b0;
      ni_force_value[t] = FlitIdle;
    end

    always @(force_changed) begin
      if (ni_force_on[t]) force dut.gen_tile[t].u_tile.ni_flit = ni_force_value[t];
      else release dut.gen_tile[t].u_tile.ni_flit;
    end
  end

  function automatic longint router_flits(int tile);
    longint total = 0;
    for (int p = 0; p < NumPorts; p++) total += router_out_count[tile][p];
    return total;
  endfunction

  function automatic longint all_router_flits();
    longint total = 0;
    for (int t = 0; t < N; t++) total += router_flits(t);
    return total;
  endfunction

  `include "tb_env.svh"
  `include "tb_eject_mon.svh"
  `include "tb_fault_inject.svh"
  `include "tb_faults.svh"
  `include "tb_modes.svh"
  `include "tb_power.svh"
  `include "tb_tests.svh"
  `include "tb_be_rate.svh"
  `include "tb_resets.svh"
  `include "tb_sync_foreign.svh"
  `include "tb_eight_modes.svh"
  `include "tb_silent.svh"
  `include "tb_be_guard.svh"
  `include "tb_replica.svh"
  `include "tb_replica_sweep.svh"

  // the reset synchronizers start from random state and clear their outputs only at their
  // first clock edge, so assertions and port checks wait until every clock has ticked three
  // times in the power-on reset
  initial begin
    $assertoff;
    #1;
    for (int t = 0; t < N; t++) begin
      automatic int tile = t;
      fork
        repeat (3) @(posedge aclk[tile]);
      join_none
    end
    repeat (3) @(posedge clk_noc);
    wait fork;
    $asserton;
    monitors_on = 1'b1;
  end

  // test selection
  initial begin
    string name;
    rst_noc_n = 1'b1;
    aresetn = '1;
    monitors_on = 1'b0;
    watchdog_limit = 0;
    if (!$value$plusargs("TEST=%s", name)) name = "cold_start";
    void'($value$plusargs("ERROR_LIMIT=%d", error_limit));
    test_name = name;
    // power-on: both resets fall after time zero, so the asynchronous reset takes effect at once
    #1;
    rst_noc_n = 1'b0;
    aresetn = '0;
    $display("TEST %s seed %0d", name, seed);
    for (int t = 0; t < N; t++) $display("tile %0d clock period %0d ps", t, 2 * tile_half_period[t]);
    run_test(name);
    if (errors != 0) $fatal(1, "FAIL %s: %0d failures", name, errors);
    $display("PASS %s", name);
    $finish;
  end

endmodule

module tb_cover
  import ppn_pkg::*;
  import ppn_tb_regs_pkg::*;
#(
  parameter ppn_cfg_t Cfg = PpnDefaultCfg,
  parameter type axi_req_t = ppn_axi_req_t,
  parameter type axi_rsp_t = ppn_axi_rsp_t,
  parameter type apb_req_t = ppn_apb_req_t,
  parameter type apb_rsp_t = ppn_apb_rsp_t,
  localparam int unsigned NumTiles = Cfg.mesh_x * Cfg.mesh_y
) (
  input logic                          clk_noc,
  input logic                          rst_noc_n,
  input apb_req_t                      apb_req,
  input apb_rsp_t                      apb_rsp,
  input logic                          irq_noc,
  input logic     [NumTiles-1:0]       aclk,
  input logic     [NumTiles-1:0]       aresetn,
  input axi_req_t [NumTiles-1:0]       axi_req,
  input axi_rsp_t [NumTiles-1:0]       axi_rsp,
  input logic     [NumTiles-1:0]       qreqn,
  input logic     [NumTiles-1:0]       qacceptn,
  input logic     [NumTiles-1:0]       qdeny,
  input logic     [NumTiles-1:0]       qactive,
  input logic     [NumTiles-1:0]       perf_req,
  input logic     [NumTiles-1:0][3:0]  perf_level,
  input logic     [NumTiles-1:0]       perf_ack,
  input ppn_flit_t                     router_out_flit [NumTiles][NumPorts],
  input ppn_tile_stat_t                tile_stat       [MaxTiles],
  input ppn_time_t                     tile_time       [MaxTiles],
  input logic     [MaxRes-1:0]         fence,
  input logic     [CtxW-1:0]           fault_field,
  input ppn_log_t                      fault_log,
  input logic                          refused,
  input ppn_diag_pkg::ppn_diag_name_t  named
);

  localparam int unsigned Master = Cfg.time_master;
  localparam logic [31:0] RegScrubCorrected = 32'h0CC;
  localparam logic [31:0] RegScrubLast = 32'h0D4;

  // apb transfers as they complete
  logic        apb_done;
  logic        apb_write;
  logic        apb_read;
  logic        apb_error;
  logic [31:0] apb_addr;
  logic        apb_tile_window;
  logic [15:0] apb_tile_offset;

  assign apb_done = apb_req.psel && apb_req.penable && apb_rsp.pready;
  assign apb_write = apb_done && apb_req.pwrite;
  assign apb_read = apb_done && !apb_req.pwrite;
  assign apb_error = apb_rsp.pslverr;
  assign apb_addr = apb_req.paddr;
  assign apb_tile_window = apb_addr >= TileWindowBase &&
                           apb_addr < TileWindowBase + TileWindowStride * NumTiles;
  assign apb_tile_offset = apb_addr[15:0];

  // tile status gathered into vectors
  logic [NumTiles-1:0] running;
  logic [NumTiles-1:0] bank;
  logic [NumTiles-1:0] stopped;
  logic [NumTiles-1:0] cut_off;
  logic [NumTiles-1:0] fail_silent;
  logic [NumTiles-1:0] time_valid;
  logic [NumTiles-1:0] decision_lost;
  logic [NumTiles-1:0] mon_fail;
  logic [NumTiles-1:0] guard_event;
  logic [NumTiles-1:0] be_drop;
  logic [NumTiles-1:0] pwr_timeout;
  logic [NumTiles-1:0] ecc_corrected_entry;
  logic [NumTiles-1:0] ecc_corrected_window;
  logic [NumTiles-1:0] ecc_fatal;
  logic [NumTiles-1:0] twelve_hop_head;
  logic [NumTiles-1:0][NumPorts-1:0] link_valid;
  logic [NumTiles-1:0] port_busy;
  logic [ModeW-1:0]    master_mode;
  logic [31:0]         master_cycle;

  assign master_mode = tile_stat[Master].mode;
  assign master_cycle = tile_time[Master].cycle[31:0];

  for (genvar t = 0; t < NumTiles; t++) begin : gen_stat
    ppn_head_t eject_head;

    assign running[t] = tile_stat[t].running;
    assign bank[t] = tile_stat[t].bank;
    assign stopped[t] = tile_stat[t].tt_stopped;
    assign cut_off[t] = tile_stat[t].cut_off;
    assign fail_silent[t] = tile_stat[t].fail_silent;
    assign time_valid[t] = tile_stat[t].time_valid;
    assign decision_lost[t] = tile_stat[t].decision_lost;
    assign mon_fail[t] = tile_stat[t].mon_fail;
    assign guard_event[t] = tile_stat[t].guard_event;
    assign be_drop[t] = tile_stat[t].be_drop;
    assign pwr_timeout[t] = tile_stat[t].pwr_timeout;
    assign ecc_corrected_entry[t] = tile_stat[t].ecc_corrected_entry;
    assign ecc_corrected_window[t] = tile_stat[t].ecc_corrected_window;
    assign ecc_fatal[t] = tile_stat[t].ecc_fatal;

    for (genvar p = 0; p < NumPorts; p++) begin : gen_link
      assign link_valid[t][p] = router_out_flit[t][p].valid;
    end

    assign eject_head = ppn_head_t'(router_out_flit[t][PortLocal].data);
    assign twelve_hop_head[t] = router_out_flit[t][PortLocal].valid &&
                                router_out_flit[t][PortLocal].head &&
                                router_out_flit[t][PortLocal].cls == ClassTt &&
                                eject_head.hops == 4'(MaxHops);
  end

  // BE packets open per VC on each eject link, and a flit of one VC while the other's packet is open
  logic [NumTiles-1:0][NumVc-1:0] eject_be_open;
  logic [NumTiles-1:0]            eject_be_interleaved;

  always_ff @(posedge clk_noc or negedge rst_noc_n) begin
    if (!rst_noc_n) eject_be_open <= '0;
    else
      for (int t = 0; t < NumTiles; t++)
        if (router_out_flit[t][PortLocal].valid && router_out_flit[t][PortLocal].cls == ClassBe) begin
          if (router_out_flit[t][PortLocal].head)
            eject_be_open[t][router_out_flit[t][PortLocal].vc] <= !router_out_flit[t][PortLocal].tail;
          else if (router_out_flit[t][PortLocal].tail) eject_be_open[t][router_out_flit[t][PortLocal].vc] <= 1'b0;
        end
  end

  always_comb
    for (int t = 0; t < NumTiles; t++)
      eject_be_interleaved[t] = router_out_flit[t][PortLocal].valid &&
                                router_out_flit[t][PortLocal].cls == ClassBe &&
                                eject_be_open[t][!router_out_flit[t][PortLocal].vc];

  // traffic: a flit on any router output or a transaction open at any tile port
  logic traffic;

  assign traffic = link_valid != '0 || port_busy != '0;

  // last accepted commit target, low word as written
  logic        commit_seen;
  logic [31:0] commit_target;

  always_ff @(posedge clk_noc or negedge rst_noc_n) begin
    if (!rst_noc_n) begin
      commit_seen <= 1'b0;
      commit_target <= '0;
    end else if (apb_write && apb_addr == RegCommitAtCycle && !apb_error && running[Master]) begin
      commit_seen <= 1'b1;
      commit_target <= apb_req.pwdata;
    end
  end

  // level of the last completed performance handshake per tile
  logic [NumTiles-1:0][3:0] perf_level_done;
  logic [NumTiles-1:0]      perf_ack_q;

  always_ff @(posedge clk_noc or negedge rst_noc_n) begin
    if (!rst_noc_n) begin
      perf_level_done <= '0;
      perf_ack_q <= '0;
    end else begin
      perf_ack_q <= perf_ack;
      for (int t = 0; t < NumTiles; t++)
        if (perf_req[t] && perf_ack[t] && !perf_ack_q[t]) perf_level_done[t] <= perf_level[t];
    end
  end

  logic [NumTiles-1:0] perf_moved;

  always_comb
    for (int t = 0; t < NumTiles; t++)
      perf_moved[t] = perf_req[t] && perf_ack[t] && !perf_ack_q[t] && perf_level[t] != perf_level_done[t];

  // start and commit
  start_accepted: cover property (@(posedge clk_noc) disable iff (!rst_noc_n)
    $rose(running[Master]));

  start_refused: cover property (@(posedge clk_noc) disable iff (!rst_noc_n)
    apb_write && apb_addr == RegCommitAtCycle && apb_error && running == '0);

  commit_refused: cover property (@(posedge clk_noc) disable iff (!rst_noc_n)
    apb_write && apb_addr == RegCommitAtCycle && apb_error && running[Master]);

  commit_on_cycle: cover property (@(posedge clk_noc) disable iff (!rst_noc_n)
    running[Master] && $past(running[Master]) && $changed(bank[Master]) && commit_seen &&
    master_cycle == commit_target);

  commit_with_mode_switch: cover property (@(posedge clk_noc) disable iff (!rst_noc_n)
    running[Master] && $past(running[Master]) && $changed(bank[Master]) &&
    master_mode != $past(master_mode, 8));

  bank_switch_while_stopped: cover property (@(posedge clk_noc) disable iff (!rst_noc_n)
    |(running & $past(running) & (bank ^ $past(bank)) & stopped));

  // modes and agreement
  mode_switch: cover property (@(posedge clk_noc) disable iff (!rst_noc_n)
    running[Master] && $past(running[Master]) && $changed(master_mode));

  detour_running: cover property (@(posedge clk_noc) disable iff (!rst_noc_n)
    running[Master] && fence != '0 && fault_field != '0 && master_mode != '0);

  twelve_hop_message: cover property (@(posedge clk_noc) disable iff (!rst_noc_n)
    twelve_hop_head != '0);

  decision_copy_lost: cover property (@(posedge clk_noc) disable iff (!rst_noc_n)
    decision_lost != '0);

  tile_rejoined: cover property (@(posedge clk_noc) disable iff (!rst_noc_n)
    |($past(stopped) & ~stopped & running & $past(running)));

  failsilent_rejoined: cover property (@(posedge clk_noc) disable iff (!rst_noc_n)
    |($past(fail_silent) & ~fail_silent & time_valid));

  // guardian, diagnosis and recovery
  guard_blocked_before_start: cover property (@(posedge clk_noc) disable iff (!rst_noc_n)
    |(guard_event & ~running));

  // the tile status crosses to the tile clock unsynchronized, which is good enough for a cover
  for (genvar t = 0; t < NumTiles; t++) begin : gen_be_blocked
    be_written_while_blocked: cover property (@(posedge aclk[t]) disable iff (!rst_noc_n || !aresetn[t])
      axi_req[t].aw_valid && axi_rsp[t].aw_ready && axi_req[t].aw.addr[15:8] == AxiBeTx[15:8] &&
      (!running[t] || cut_off[t] || fail_silent[t]));
  end

  monitor_failure: cover property (@(posedge clk_noc) disable iff (!rst_noc_n)
    mon_fail != '0);

  resource_named: cover property (@(posedge clk_noc) disable iff (!rst_noc_n)
    named.valid);

  fence_applied: cover property (@(posedge clk_noc) disable iff (!rst_noc_n)
    |(fence & ~$past(fence)));

  fence_refused: cover property (@(posedge clk_noc) disable iff (!rst_noc_n)
    refused);

  fence_cleared: cover property (@(posedge clk_noc) disable iff (!rst_noc_n)
    |($past(fence) & ~fence));

  manual_fence_logged: cover property (@(posedge clk_noc) disable iff (!rst_noc_n)
    fault_log.valid && fault_log.cls == LogManualFence);

  tile_cut_off: cover property (@(posedge clk_noc) disable iff (!rst_noc_n)
    |(cut_off & ~$past(cut_off)));

  fault_log_read: cover property (@(posedge clk_noc) disable iff (!rst_noc_n)
    apb_read && apb_addr == RegFaultLog && apb_rsp.prdata[31]);

  fault_log_empty_read: cover property (@(posedge clk_noc) disable iff (!rst_noc_n)
    apb_read && apb_addr == RegFaultLog && apb_rsp.prdata == '0);

  // power
  quiesce_accepted: cover property (@(posedge clk_noc) disable iff (!rst_noc_n)
    |(~qreqn & ~qacceptn & $past(qacceptn)));

  quiesce_denied: cover property (@(posedge clk_noc) disable iff (!rst_noc_n)
    |(~qreqn & qdeny & ~$past(qdeny)));

  qactive_while_stopped: cover property (@(posedge clk_noc) disable iff (!rst_noc_n)
    |(~qreqn & ~qacceptn & qactive & ~$past(qactive)));

  power_handshake_timeout: cover property (@(posedge clk_noc) disable iff (!rst_noc_n)
    pwr_timeout != '0);

  perf_level_change: cover property (@(posedge clk_noc) disable iff (!rst_noc_n)
    perf_moved != '0);

  tile_reset_while_gated: cover property (@(posedge clk_noc) disable iff (!rst_noc_n)
    |(~aresetn & $past(aresetn) & ~qreqn & ~qacceptn));

  irq_noc_raised: cover property (@(posedge clk_noc) disable iff (!rst_noc_n)
    $rose(irq_noc));

  // best effort
  be_drop_stall: cover property (@(posedge clk_noc) disable iff (!rst_noc_n)
    |(be_drop & aresetn & $past(aresetn, 4)));

  be_eject_two_vcs: cover property (@(posedge clk_noc) disable iff (!rst_noc_n)
    |eject_be_interleaved);

  be_route_refused: cover property (@(posedge clk_noc) disable iff (!rst_noc_n)
    apb_write && apb_error && apb_tile_window &&
    apb_tile_offset >= TileBeRoute[15:0] && apb_tile_offset < TileGuardRoot[15:0]);

  // schedule RAMs and scrub
  bank_write_refused: cover property (@(posedge clk_noc) disable iff (!rst_noc_n)
    apb_write && apb_error && apb_tile_window && running[Master] &&
    ((apb_tile_offset < TileWindow[15:0] && apb_tile_offset[3:0] == 4'h8) ||
     (apb_tile_offset >= TileWindow[15:0] && apb_tile_offset < TileBeRoute[15:0])));

  ecc_entry_corrected: cover property (@(posedge clk_noc) disable iff (!rst_noc_n)
    ecc_corrected_entry != '0);

  ecc_window_corrected: cover property (@(posedge clk_noc) disable iff (!rst_noc_n)
    ecc_corrected_window != '0);

  ecc_double_bit: cover property (@(posedge clk_noc) disable iff (!rst_noc_n)
    ecc_fatal != '0);

  scrub_correction_read: cover property (@(posedge clk_noc) disable iff (!rst_noc_n)
    apb_read && apb_addr == RegScrubCorrected && apb_rsp.prdata[15:0] != '0);

  scrub_fatal_read: cover property (@(posedge clk_noc) disable iff (!rst_noc_n)
    apb_read && apb_addr == RegScrubLast && apb_rsp.prdata[31]);

  // resets
  noc_reset_running: cover property (@(posedge clk_noc)
    !rst_noc_n && $past(rst_noc_n) && $past(running[Master]));

  tile_reset_running: cover property (@(posedge clk_noc) disable iff (!rst_noc_n)
    |(~aresetn & $past(aresetn) & running));

  apb_after_noc_reset: cover property (@(posedge clk_noc)
    rst_noc_n && apb_req.psel && !apb_req.penable && (!$past(rst_noc_n) || !$past(rst_noc_n, 2)));

  // NoC reset alone in mid-traffic, kept until the first edge after its release
  logic rst_noc_q;
  logic noc_busy_q;
  logic noc_reset_alone;

  always_ff @(posedge clk_noc) begin
    rst_noc_q <= rst_noc_n;
    noc_busy_q <= running[Master] && traffic;
    if (rst_noc_n) noc_reset_alone <= 1'b0;
    else if (rst_noc_q) noc_reset_alone <= noc_busy_q && aresetn == '1;
    else if (aresetn != '1) noc_reset_alone <= 1'b0;
  end

  noc_reset_alone_apb_first: cover property (@(posedge clk_noc)
    rst_noc_n && !rst_noc_q && noc_reset_alone && apb_req.psel && !apb_req.penable);

  // tile ports, each on its own clock
  for (genvar t = 0; t < NumTiles; t++) begin : gen_port
    logic aw_done;
    logic ar_done;
    logic b_done;
    logic r_last_done;
    int   writes_open;
    int   reads_open;

    assign aw_done = axi_req[t].aw_valid && axi_rsp[t].aw_ready;
    assign ar_done = axi_req[t].ar_valid && axi_rsp[t].ar_ready;
    assign b_done = axi_rsp[t].b_valid && axi_req[t].b_ready;
    assign r_last_done = axi_rsp[t].r_valid && axi_req[t].r_ready && axi_rsp[t].r_last;

    always_ff @(posedge aclk[t] or negedge aresetn[t]) begin
      if (!aresetn[t]) begin
        writes_open <= 0;
        reads_open <= 0;
      end else begin
        writes_open <= writes_open + int'(aw_done) - int'(b_done);
        reads_open <= reads_open + int'(ar_done) - int'(r_last_done);
      end
    end

    assign port_busy[t] = writes_open != 0 || reads_open != 0;

    // NoC reset as seen on this tile clock
    logic rst_noc_seen_q;

    always_ff @(posedge aclk[t]) rst_noc_seen_q <= rst_noc_n;

    axi_wrap_write: cover property (@(posedge aclk[t]) disable iff (!aresetn[t])
      aw_done && axi_req[t].aw.burst == AxiBurstWrap);

    axi_wrap_read: cover property (@(posedge aclk[t]) disable iff (!aresetn[t])
      ar_done && axi_req[t].ar.burst == AxiBurstWrap);

    axi_fixed_write: cover property (@(posedge aclk[t]) disable iff (!aresetn[t])
      aw_done && axi_req[t].aw.burst == AxiBurstFixed);

    axi_fixed_read: cover property (@(posedge aclk[t]) disable iff (!aresetn[t])
      ar_done && axi_req[t].ar.burst == AxiBurstFixed);

    axi_slverr: cover property (@(posedge aclk[t]) disable iff (!aresetn[t])
      (b_done && axi_rsp[t].b_resp == AxiRespSlverr) ||
      (axi_rsp[t].r_valid && axi_req[t].r_ready && axi_rsp[t].r_resp == AxiRespSlverr));

    axi_decerr: cover property (@(posedge aclk[t]) disable iff (!aresetn[t])
      axi_rsp[t].r_valid && axi_req[t].r_ready && axi_rsp[t].r_resp == AxiRespDecerr);

    axi_two_writes_open: cover property (@(posedge aclk[t]) disable iff (!aresetn[t])
      writes_open >= 2);

    axi_two_reads_open: cover property (@(posedge aclk[t]) disable iff (!aresetn[t])
      reads_open >= 2);

    axi_after_tile_reset: cover property (@(posedge aclk[t])
      aresetn[t] && (axi_req[t].aw_valid || axi_req[t].ar_valid) &&
      (!$past(aresetn[t]) || !$past(aresetn[t], 2)));

    axi_first_edge_after_noc_reset: cover property (@(posedge aclk[t])
      aresetn[t] && rst_noc_n && !rst_noc_seen_q && (axi_req[t].aw_valid || axi_req[t].ar_valid));
  end

  // Each tile's reset alone in mid-traffic and an access on the first edge after it. These points are written out
  // per tile, because every tile port has its own clock, reset and synchronizers, and the coverage data merges the
  // instances of a point inside a generate loop.
  logic [NumTiles-1:0] tile_reset_first;

  for (genvar t = 0; t < NumTiles; t++) begin : gen_tile_reset
    logic others_running;
    logic aresetn_q;
    logic busy_q;
    logic alone;

    assign others_running = (aresetn | NumTiles'(1) << t) == '1 && rst_noc_n;
    assign tile_reset_first[t] = aresetn[t] && !aresetn_q && alone &&
                                 (axi_req[t].aw_valid || axi_req[t].ar_valid);

    always_ff @(posedge aclk[t]) begin
      aresetn_q <= aresetn[t];
      busy_q <= running[t] && traffic;
      if (aresetn[t]) alone <= 1'b0;
      else if (aresetn_q) alone <= busy_q && others_running;
      else if (!others_running) alone <= 1'b0;
    end
  end

  tile_reset_alone_axi_first_0: cover property (@(posedge aclk[0]) tile_reset_first[0]);
  tile_reset_alone_axi_first_1: cover property (@(posedge aclk[1]) tile_reset_first[1]);
  tile_reset_alone_axi_first_2: cover property (@(posedge aclk[2]) tile_reset_first[2]);
  tile_reset_alone_axi_first_3: cover property (@(posedge aclk[3]) tile_reset_first[3]);
  tile_reset_alone_axi_first_4: cover property (@(posedge aclk[4]) tile_reset_first[4]);
  tile_reset_alone_axi_first_5: cover property (@(posedge aclk[5]) tile_reset_first[5]);
  tile_reset_alone_axi_first_6: cover property (@(posedge aclk[6]) tile_reset_first[6]);
  tile_reset_alone_axi_first_7: cover property (@(posedge aclk[7]) tile_reset_first[7]);
  tile_reset_alone_axi_first_8: cover property (@(posedge aclk[8]) tile_reset_first[8]);
  tile_reset_alone_axi_first_9: cover property (@(posedge aclk[9]) tile_reset_first[9]);
  tile_reset_alone_axi_first_10: cover property (@(posedge aclk[10]) tile_reset_first[10]);
  tile_reset_alone_axi_first_11: cover property (@(posedge aclk[11]) tile_reset_first[11]);
  tile_reset_alone_axi_first_12: cover property (@(posedge aclk[12]) tile_reset_first[12]);
  tile_reset_alone_axi_first_13: cover property (@(posedge aclk[13]) tile_reset_first[13]);
  tile_reset_alone_axi_first_14: cover property (@(posedge aclk[14]) tile_reset_first[14]);
  tile_reset_alone_axi_first_15: cover property (@(posedge aclk[15]) tile_reset_first[15]);

  // Resets alone, on an idle block or in mid-traffic, and accesses that start in the first cycle after the reset
  // ends inside the block, two edges of its own clock after the port input rises. A count of 2 marks the first edge
  // out of reset.
  logic [1:0] noc_release_edges;
  logic       noc_over;
  logic       noc_level_q;
  logic       noc_traffic_q;
  logic       noc_cut_alone;
  logic       noc_cut_busy;
  logic       noc_apb_first;

  assign noc_over = rst_noc_n && noc_release_edges >= 2'd2;

  always_ff @(posedge clk_noc or negedge rst_noc_n)
    if (!rst_noc_n) noc_release_edges <= '0;
    else if (noc_release_edges != 2'd3) noc_release_edges <= noc_release_edges + 2'd1;

  always_ff @(posedge clk_noc) begin
    noc_level_q <= rst_noc_n;
    noc_traffic_q <= running[Master] && traffic;
    if (!rst_noc_n && noc_level_q) begin
      noc_cut_busy <= noc_traffic_q;
      noc_cut_alone <= aresetn == '1;
    end else if (aresetn != '1) noc_cut_alone <= 1'b0;
    noc_apb_first <= rst_noc_n && noc_release_edges == 2'd2 && apb_req.psel && !apb_req.penable;
  end

  noc_release_apb_idle: cover property (@(posedge clk_noc)
    noc_apb_first && apb_done && noc_cut_alone && !noc_cut_busy);

  noc_release_apb_traffic: cover property (@(posedge clk_noc)
    noc_apb_first && apb_done && noc_cut_alone && noc_cut_busy);

  for (genvar t = 0; t < NumTiles; t++) begin : gen_release
    logic       aw_done;
    logic       ar_done;
    logic       valid;
    logic       valid_q;
    logic       noc_over_q;
    logic       noc_start;
    logic       noc_pending;
    logic [1:0] tile_release_edges;
    logic       tile_over;
    logic       tile_over_q;
    logic       tile_level_q;
    logic       tile_traffic_q;
    logic       tile_cut_alone;
    logic       tile_cut_busy;
    logic       tile_start;
    logic       tile_pending;
    logic       tile_apb_pending;
    logic       others_running;
    logic       window_access;

    assign aw_done = axi_req[t].aw_valid && axi_rsp[t].aw_ready;
    assign ar_done = axi_req[t].ar_valid && axi_rsp[t].ar_ready;
    assign valid = axi_req[t].aw_valid || axi_req[t].ar_valid;
    assign others_running = (aresetn | NumTiles'(1) << t) == '1 && rst_noc_n;
    assign window_access = apb_addr >= TileWindowBase + TileWindowStride * t &&
                           apb_addr < TileWindowBase + TileWindowStride * (t + 1);

    // NoC reset, first tile edge after it ends
    assign noc_start = noc_over && !noc_over_q && valid && !valid_q;

    always_ff @(posedge aclk[t]) begin
      noc_over_q <= noc_over;
      valid_q <= valid;
      if (noc_start) noc_pending <= !(aw_done || ar_done);
      else if (aw_done || ar_done || !noc_over) noc_pending <= 1'b0;
    end

    noc_release_axi_idle: cover property (@(posedge aclk[t])
      (aw_done || ar_done) && (noc_start || noc_pending) && noc_cut_alone && !noc_cut_busy);

    noc_release_axi_traffic: cover property (@(posedge aclk[t])
      (aw_done || ar_done) && (noc_start || noc_pending) && noc_cut_alone && noc_cut_busy);

    // tile reset, third tile edge after the port input rises
    assign tile_over = aresetn[t] && tile_release_edges >= 2'd2;
    assign tile_start = aresetn[t] && tile_release_edges == 2'd2 && valid && !valid_q;

    always_ff @(posedge aclk[t] or negedge aresetn[t])
      if (!aresetn[t]) tile_release_edges <= '0;
      else if (tile_release_edges != 2'd3) tile_release_edges <= tile_release_edges + 2'd1;

    always_ff @(posedge aclk[t]) begin
      tile_level_q <= aresetn[t];
      tile_traffic_q <= running[t] && traffic;
      if (!aresetn[t] && tile_level_q) begin
        tile_cut_busy <= tile_traffic_q;
        tile_cut_alone <= others_running;
      end else if (!others_running) tile_cut_alone <= 1'b0;
      if (tile_start) tile_pending <= !(aw_done || ar_done);
      else if (aw_done || ar_done || !aresetn[t]) tile_pending <= 1'b0;
    end

    tile_release_axi_idle: cover property (@(posedge aclk[t])
      (aw_done || ar_done) && (tile_start || tile_pending) && tile_cut_alone && !tile_cut_busy);

    tile_release_axi_traffic: cover property (@(posedge aclk[t])
      (aw_done || ar_done) && (tile_start || tile_pending) && tile_cut_alone && tile_cut_busy);

    // tile reset, an APB access to its window set up on the first NoC edge after the reset ends
    always_ff @(posedge clk_noc) begin
      tile_over_q <= tile_over;
      if (tile_over && !tile_over_q) tile_apb_pending <= apb_req.psel && !apb_req.penable && window_access;
      else if (apb_done) tile_apb_pending <= 1'b0;
    end

    tile_release_apb_idle: cover property (@(posedge clk_noc)
      apb_done && window_access && tile_apb_pending && tile_cut_alone && !tile_cut_busy);

    tile_release_apb_traffic: cover property (@(posedge clk_noc)
      apb_done && window_access && tile_apb_pending && tile_cut_alone && tile_cut_busy);
  end

  // Replicated messages on each eject link. A pair is followed from the tail of its copy A to ten ticks after the
  // tail of its copy B, past both copies' results. The tile's monitor failures and SINGLE_COPY pulses in that time
  // are taken as the pair's, which holds where no other message to the tile fails meanwhile, as in the tests that
  // aim at these points.
  localparam int unsigned PairSettle = 10;
  localparam int unsigned MsgPorts = 16;

  logic [NumTiles-1:0] single_copy;

  logic [NumTiles-1:0] copy_b_out;
  logic [NumTiles-1:0] copy_b_port_hit;

  for (genvar t = 0; t < NumTiles; t++) begin : gen_replica
    ppn_flit_t   flit;
    ppn_head_t   head;
    ppn_head_t   open_head;
    logic        open_q;
    logic        tail_done;
    logic [15:0] fails;
    logic [15:0] singles;
    logic [7:0]  a_seq      [NumTiles][MsgPorts];
    logic        a_seen     [NumTiles][MsgPorts];
    logic [15:0] a_fails    [NumTiles][MsgPorts];
    logic [15:0] a_singles  [NumTiles][MsgPorts];
    logic [7:0]  b_seq      [NumTiles][MsgPorts];
    logic        b_seen     [NumTiles][MsgPorts];
    logic [4:0]  settle;
    logic [15:0] pend_fails;
    logic [15:0] pend_singles;
    logic        pair_both_good;
    logic        pair_both_failed;
    logic        pair_twice;

    assign single_copy[t] = tile_stat[t].single_copy;
    assign flit = router_out_flit[t][PortLocal];
    assign head = ppn_head_t'(flit.data);
    assign tail_done = flit.valid && flit.cls == ClassTt && flit.tail && !flit.head && open_q && !flit.poison;

    always_ff @(posedge clk_noc or negedge rst_noc_n) begin
      if (!rst_noc_n) begin
        open_q <= 1'b0;
        open_head <= '0;
        fails <= '0;
        singles <= '0;
        settle <= '0;
        pend_fails <= '0;
        pend_singles <= '0;
        for (int s = 0; s < NumTiles; s++)
          for (int p = 0; p < MsgPorts; p++) begin
            a_seen[s][p] <= 1'b0;
            b_seen[s][p] <= 1'b0;
            a_seq[s][p] <= '0;
            b_seq[s][p] <= '0;
            a_fails[s][p] <= '0;
            a_singles[s][p] <= '0;
          end
      end else begin
        fails <= fails + 16'(tile_stat[t].mon_fail);
        singles <= singles + 16'(tile_stat[t].single_copy);
        if (settle != 0) settle <= settle - 5'd1;
        if (flit.valid && flit.cls == ClassTt && flit.head) begin
          open_q <= !flit.tail && head.kind == KindData && int'(head.port) < MsgPorts;
          open_head <= head;
        end else if (tail_done || (flit.valid && flit.cls == ClassTt && flit.tail)) open_q <= 1'b0;
        if (tail_done && !open_head.copy) begin
          a_seen[open_head.src][open_head.port] <= 1'b1;
          a_seq[open_head.src][open_head.port] <= open_head.seq;
          a_fails[open_head.src][open_head.port] <= fails;
          a_singles[open_head.src][open_head.port] <= singles;
        end
        if (tail_done && open_head.copy) begin
          b_seen[open_head.src][open_head.port] <= 1'b1;
          b_seq[open_head.src][open_head.port] <= open_head.seq;
          if (a_seen[open_head.src][open_head.port] && a_seq[open_head.src][open_head.port] == open_head.seq) begin
            settle <= 5'(PairSettle);
            pend_fails <= a_fails[open_head.src][open_head.port];
            pend_singles <= a_singles[open_head.src][open_head.port];
          end
        end
      end
    end

    assign pair_both_good = settle == 5'd1 && fails == pend_fails && singles == pend_singles;
    assign pair_both_failed = settle == 5'd1 && fails - pend_fails >= 16'd2 && singles == pend_singles;
    assign pair_twice = tail_done && open_head.copy && b_seen[open_head.src][open_head.port] &&
                        b_seq[open_head.src][open_head.port] == open_head.seq;

    // copy B of a pair from this tile leaving its router, and the TX buffer it is read from
    logic       b_out_q;
    logic [4:0] b_port_q;
    logic       b_head_out;
    logic       b_tail_out;
    logic [4:0] b_port_next;
    logic [2:0] b_link_q;
    logic [2:0] b_link_next;

    always_comb begin
      b_head_out = 1'b0;
      b_tail_out = 1'b0;
      b_port_next = b_port_q;
      b_link_next = b_link_q;
      for (int p = 0; p < NumPorts; p++)
        if (p != int'(PortLocal) && router_out_flit[t][p].valid && router_out_flit[t][p].cls == ClassTt) begin
          ppn_head_t out_head;
          out_head = ppn_head_t'(router_out_flit[t][p].data);
          if (router_out_flit[t][p].head && out_head.src == 4'(t) && out_head.copy && out_head.kind == KindData) begin
            b_head_out = 1'b1;
            b_port_next = out_head.port;
            b_link_next = 3'(p);
          end
          if (!router_out_flit[t][p].head && router_out_flit[t][p].tail && b_out_q && 3'(p) == b_link_q)
            b_tail_out = 1'b1;
        end
    end

    always_ff @(posedge clk_noc or negedge rst_noc_n) begin
      if (!rst_noc_n) begin
        b_out_q <= 1'b0;
        b_port_q <= '0;
        b_link_q <= '0;
      end else if (b_head_out) begin
        b_out_q <= 1'b1;
        b_port_q <= b_port_next;
        b_link_q <= b_link_next;
      end else if (b_tail_out) b_out_q <= 1'b0;
    end

    assign copy_b_out[t] = b_out_q;
    assign copy_b_port_hit[t] = axi_req[t].aw.addr < AxiBeTx && axi_req[t].aw.addr[9:6] == b_port_q[3:0];

    replica_both_good: cover property (@(posedge clk_noc) disable iff (!rst_noc_n)
      pair_both_good);

    replica_both_failed: cover property (@(posedge clk_noc) disable iff (!rst_noc_n)
      pair_both_failed);

    replica_two_pairs_cycle: cover property (@(posedge clk_noc) disable iff (!rst_noc_n)
      pair_twice);

    // the copy B state crosses to the tile clock unsynchronized, which is good enough for a cover
    replica_write_during_copy_b: cover property (@(posedge aclk[t]) disable iff (!rst_noc_n || !aresetn[t])
      axi_req[t].aw_valid && axi_rsp[t].aw_ready && copy_b_out[t] && copy_b_port_hit[t]);
  end

  replica_one_copy: cover property (@(posedge clk_noc) disable iff (!rst_noc_n)
    |(running & single_copy));

  // replicated messages: a pair published from one copy since the NoC reset
  logic                single_copy_seen;
  logic                detour_now;

  always_ff @(posedge clk_noc or negedge rst_noc_n)
    if (!rst_noc_n) single_copy_seen <= 1'b0;
    else if (single_copy != '0) single_copy_seen <= 1'b1;

  assign detour_now = running[Master] && fence != '0 && fault_field != '0 && master_mode != '0;

  replica_copy_omission: cover property (@(posedge clk_noc) disable iff (!rst_noc_n)
    single_copy_seen && named.valid && named.cls == ResultOmission);

  replica_copy_corruption: cover property (@(posedge clk_noc) disable iff (!rst_noc_n)
    single_copy_seen && named.valid && named.cls == ResultCorruption);

  replica_copy_delay: cover property (@(posedge clk_noc) disable iff (!rst_noc_n)
    single_copy_seen && named.valid && named.cls == ResultDelay);

  replica_fault_fenced: cover property (@(posedge clk_noc) disable iff (!rst_noc_n)
    single_copy_seen && |(fence & ~$past(fence)));

  // Word 8 of an RX buffer read in INCR order, and the buffers whose status showed paired. The AR and R tracking
  // assumes one read open at a time, which is enough for a cover.
  for (genvar t = 0; t < NumTiles; t++) begin : gen_replica_read
    logic        read_rx;
    logic [3:0]  read_port;
    logic [3:0]  read_word;
    logic [15:0] shown_paired;
    logic        status_beat;

    assign status_beat = read_rx && read_word == 4'd8 && axi_rsp[t].r_valid && axi_req[t].r_ready &&
                         axi_rsp[t].r_data[0];

    always_ff @(posedge aclk[t]) begin
      if (!aresetn[t] || !rst_noc_n) begin
        read_rx <= 1'b0;
        read_port <= '0;
        read_word <= '0;
        shown_paired <= '0;
      end else begin
        if (axi_req[t].ar_valid && axi_rsp[t].ar_ready) begin
          read_rx <= axi_req[t].ar.addr[15:11] == 5'b00001 && axi_req[t].ar.burst == AxiBurstIncr;
          read_port <= axi_req[t].ar.addr[10:7];
          read_word <= axi_req[t].ar.addr[6:3];
        end else if (axi_rsp[t].r_valid && axi_req[t].r_ready) read_word <= read_word + 4'd1;
        if (status_beat && axi_rsp[t].r_data[25]) shown_paired[read_port] <= 1'b1;
      end
    end

    replica_detour_unpaired: cover property (@(posedge aclk[t]) disable iff (!rst_noc_n || !aresetn[t])
      status_beat && !axi_rsp[t].r_data[25] && shown_paired[read_port] && detour_now);
  end

endmodule


bind ppn_top tb_cover #(
  .Cfg      (Cfg),
  .axi_req_t(axi_req_t),
  .axi_rsp_t(axi_rsp_t),
  .apb_req_t(apb_req_t),
  .apb_rsp_t(apb_rsp_t)
) u_cover (.*);

module ppn_tile
  import ppn_pkg::*;
#(
    parameter ppn_cfg_t Cfg = PpnDefaultCfg,
    parameter int unsigned TileId = 0,
    parameter type axi_req_t = ppn_axi_req_t,
    parameter type axi_rsp_t = ppn_axi_rsp_t
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          aclk_i,
    input  logic                          aresetn_i,
    input  axi_req_t                      axi_req_i,
    output axi_rsp_t                      axi_rsp_o,
    output logic                          irq_o,
    // router outputs on all five ports; port 4 comes back as the eject link
    input  ppn_flit_t                     in_flit_i       [NumPorts],
    output ppn_credit_t                   in_credit_o     [NumPorts],
    output ppn_flit_t                     out_flit_o      [NumPorts],
    input  ppn_credit_t                   out_credit_i    [NumPorts],
    input  logic           [NumPorts-1:0] fence_in_i,
    input  logic           [NumPorts-1:0] fence_out_i,
    input  logic                          guard_fence_i,
    input  ppn_ctl_t                      ctl_i,
    input  ppn_cfg_req_t                  cfg_req_i,
    output ppn_cfg_rsp_t                  cfg_rsp_o,
    output ppn_tile_stat_t                stat_o,
    output ppn_time_t                     time_o,
    output logic                          time_valid_o,
    // manager attachment: reports in, decisions out
    output ppn_msg_rx_t                   report_o,
    output logic                          decision_slot_o,
    input  logic           [   DataW-1:0] decision_word_i,
    input  ppn_msg_rx_t                   decision_local_i,
    // power
    input  logic           [        15:0] pwr_timeout_i,
    output logic                          qreqn_o,
    input  logic                          qacceptn_i,
    input  logic                          qdeny_i,
    input  logic                          qactive_i,
    output logic                          perf_req_o,
    output logic           [         3:0] perf_level_o,
    input  logic                          perf_ack_i
);

  localparam bit IsAttachment = TileId == Cfg.mgr_tile_a || TileId == Cfg.mgr_tile_b;

  // internal links
  ppn_flit_t ni_flit;
  ppn_credit_t ni_credit;
  ppn_flit_t guard_flit;
  ppn_credit_t guard_credit;
  ppn_credit_t guard_credit_to_ni;
  ppn_flit_t router_in_flit[NumPorts];
  ppn_credit_t router_in_credit[NumPorts];

  // unit outputs
  ppn_time_t time_base;
  ppn_time_t time_next;
  logic time_valid;
  logic fail_silent;
  logic sync_mismatch;
  ppn_sync_cmd_t sync_cmd;
  ppn_sync_rx_t sync_rx;
  ppn_inj_cmd_t inj_cmd;
  logic [TickW-1:0] cycle_last;
  logic running;
  logic active;
  logic waiting;
  logic tt_stopped_shown;
  logic bank;
  logic bank_valid;
  logic [ModeW-1:0] mode;
  logic tt_stopped;
  logic overrun;
  logic sched_ecc_corrected;
  logic sched_ecc_fatal;
  logic power_valid;
  logic [1:0] power_op;
  logic [3:0] power_level;
  logic cut_off;
  logic violation;
  logic guard_ecc_corrected;
  logic guard_ecc_fatal;
  logic collision;
  logic [DropCountW-1:0] router_be_drops;
  logic ni_be_drop;
  logic route_error;
  logic [DiscardCountW-1:0] router_be_discards;
  logic ni_be_reject;
  logic [1:0] sched_errors;
  logic [CtxW-1:0] events;
  logic [15:0] tile_status;
  ppn_arrival_head_t arrival_head;
  ppn_arrival_end_t arrival_end;
  logic [2:0] rx_class;
  logic rx_paired;
  logic rx_veto;
  logic single_copy;
  logic timed_ok;
  ppn_payload_t report_payload;
  ppn_msg_rx_t report_local;
  ppn_msg_rx_t report_rx;
  ppn_msg_rx_t decision_rx;
  logic mon_fail;
  logic mon_overrun;
  logic rx_req;
  logic [BankAddrW-1:0] rx_addr;
  logic rx_gnt;
  logic rx_rsp_valid;
  logic [EntryW-1:0] rx_rsp_data;
  logic rx_rsp_fatal;
  logic [CtxW-1:0] decision_context;
  logic decision_ok;
  logic decision_heard;
  logic [ModeW-1:0] decision_mode;
  logic decision_lost;
  logic branch_now;
  logic [TickW-1:0] branch_instant;
  logic mode_agreed;
  logic tile_idle;
  logic quiescent;
  logic pwr_deny;
  logic pwr_timeout;
  logic [3:0] pwr_state;
  ppn_cfg_rsp_t ni_cfg_rsp;
  ppn_cfg_rsp_t sched_cfg_rsp;
  ppn_cfg_rsp_t guard_cfg_rsp;

  // router local input comes from the guardian
  always_comb begin
    for (int port = 0; port < NumPorts; port++) begin
      router_in_flit[port] = in_flit_i[port];
      in_credit_o[port] = router_in_credit[port];
    end
    router_in_flit[PortLocal] = guard_flit;
    in_credit_o[PortLocal] = ni_credit;
  end
  assign guard_credit = router_in_credit[PortLocal];

  ppn_router #(
      .Cfg(Cfg),
      .RouterId(TileId)
  ) u_router (
      .clk_i,
      .rst_ni,
      .in_flit_i(router_in_flit),
      .in_credit_o(router_in_credit),
      .out_flit_o,
      .out_credit_i,
      .fence_in_i,
      .fence_out_i,
      .collision_o(collision),
      .be_drops_o(router_be_drops),
      .route_error_o(route_error),
      .be_discards_o(router_be_discards)
  );

  ppn_ni #(
      .Cfg(Cfg),
      .TileId(TileId),
      .CollectReports(IsAttachment),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_ni (
      .clk_i,
      .rst_ni,
      .aclk_i,
      .aresetn_i,
      .axi_req_i,
      .axi_rsp_o,
      .irq_o,
      .time_i(time_base),
      .inj_cmd_i(inj_cmd),
      .sync_cmd_i(sync_cmd),
      .out_flit_o(ni_flit),
      .out_credit_i(guard_credit_to_ni),
      .in_flit_i(in_flit_i[PortLocal]),
      .in_credit_o(ni_credit),
      .sync_rx_o(sync_rx),
      .arrival_head_o(arrival_head),
      .arrival_end_o(arrival_end),
      .rx_class_i(rx_class),
      .rx_paired_i(rx_paired),
      .rx_veto_i(rx_veto),
      .report_i(report_payload),
      .decision_word_i,
      .report_rx_o(report_rx),
      .decision_rx_o(decision_rx),
      .cfg_req_i,
      .cfg_rsp_o(ni_cfg_rsp),
      .tile_status_i(tile_status),
      .events_o(events),
      .be_drop_o(ni_be_drop),
      .be_reject_o(ni_be_reject),
      .tt_enable_i(running && !tt_stopped && !fail_silent),
      .be_stall_limit_i(ctl_i.be_stall_limit),
      .tile_idle_o(tile_idle)
  );

  ppn_guard #(
      .Cfg(Cfg),
      .TileId(TileId)
  ) u_guard (
      .clk_i,
      .rst_ni,
      .ni_flit_i(ni_flit),
      .ni_credit_o(guard_credit_to_ni),
      .router_flit_o(guard_flit),
      .router_credit_i(guard_credit),
      .time_i(time_base),
      .running_i(running),
      .mode_i(mode),
      .bank_i(bank),
      .fail_silent_i(fail_silent),
      .fence_i(guard_fence_i),
      .clear_i(ctl_i.guard_clear[TileId]),
      .cut_cycles_i(ctl_i.guard_cut_cycles),
      .cfg_req_i,
      .cfg_rsp_o(guard_cfg_rsp),
      .cut_off_o(cut_off),
      .violation_o(violation),
      .ecc_corrected_o(guard_ecc_corrected),
      .ecc_fatal_o(guard_ecc_fatal)
  );

  ppn_time #(
      .Cfg(Cfg),
      .TileId(TileId)
  ) u_time (
      .clk_i,
      .rst_ni,
      .ctl_i,
      .cycle_last_i(cycle_last),
      .sync_rx_i(sync_rx),
      .timed_ok_i(timed_ok),
      .sync_cmd_o(sync_cmd),
      .time_o(time_base),
      .time_next_o(time_next),
      .time_valid_o(time_valid),
      .fail_silent_o(fail_silent),
      .sync_mismatch_o(sync_mismatch)
  );

  ppn_sched #(
      .Cfg(Cfg),
      .TileId(TileId)
  ) u_sched (
      .clk_i,
      .rst_ni,
      .ctl_i,
      .time_i(time_base),
      .time_next_i(time_next),
      .context_i(decision_context),
      .decision_ok_i(decision_ok),
      .decision_heard_i(decision_heard),
      .decision_mode_i(decision_mode),
      .branch_now_o(branch_now),
      .branch_instant_o(branch_instant),
      .mode_agreed_o(mode_agreed),
      .cfg_req_i,
      .cfg_rsp_o(sched_cfg_rsp),
      .rx_req_i(rx_req),
      .rx_addr_i(rx_addr),
      .rx_gnt_o(rx_gnt),
      .rx_rsp_valid_o(rx_rsp_valid),
      .rx_rsp_data_o(rx_rsp_data),
      .rx_rsp_fatal_o(rx_rsp_fatal),
      .inj_cmd_o(inj_cmd),
      .decision_slot_o,
      .cycle_last_o(cycle_last),
      .running_o(running),
      .active_o(active),
      .waiting_o(waiting),
      .bank_o(bank),
      .bank_valid_o(bank_valid),
      .mode_o(mode),
      .tt_stopped_o(tt_stopped),
      .overrun_o(overrun),
      .ecc_corrected_o(sched_ecc_corrected),
      .ecc_fatal_o(sched_ecc_fatal),
      .power_valid_o(power_valid),
      .power_op_o(power_op),
      .power_level_o(power_level)
  );

  ppn_mon #(
      .Cfg(Cfg),
      .TileId(TileId)
  ) u_mon (
      .clk_i,
      .rst_ni,
      .time_i(time_base),
      .running_i(active),
      .bank_i(bank),
      .mode_i(mode),
      .tt_stopped_i(tt_stopped),
      .inj_cmd_i(inj_cmd),
      .events_i(events),
      .rx_req_o(rx_req),
      .rx_addr_o(rx_addr),
      .rx_gnt_i(rx_gnt),
      .rx_rsp_valid_i(rx_rsp_valid),
      .rx_rsp_data_i(rx_rsp_data),
      .rx_rsp_fatal_i(rx_rsp_fatal),
      .arrival_head_i(arrival_head),
      .arrival_end_i(arrival_end),
      .sync_mismatch_i(sync_mismatch),
      .rx_class_o(rx_class),
      .rx_paired_o(rx_paired),
      .rx_veto_o(rx_veto),
      .single_copy_o(single_copy),
      .timed_ok_o(timed_ok),
      .report_o(report_payload),
      .report_local_o(report_local),
      .fail_o(mon_fail),
      .overrun_o(mon_overrun)
  );

  ppn_agree_agent #(
      .Cfg(Cfg),
      .TileId(TileId)
  ) u_agent (
      .clk_i,
      .rst_ni,
      .time_i(time_base),
      .running_i(active),
      .mode_i(mode),
      .tt_stopped_i(tt_stopped),
      .branch_now_i(branch_now),
      .branch_instant_i(branch_instant),
      .mode_agreed_i(mode_agreed),
      .decision_rx_i(decision_rx),
      .decision_local_i,
      .context_o(decision_context),
      .decision_ok_o(decision_ok),
      .decision_heard_o(decision_heard),
      .decision_mode_o(decision_mode),
      .decision_lost_o(decision_lost)
  );

  ppn_pwr #(
      .Cfg(Cfg),
      .TileId(TileId)
  ) u_pwr (
      .clk_i,
      .rst_ni,
      .power_valid_i(power_valid),
      .power_op_i(power_op),
      .power_level_i(power_level),
      .tile_idle_i(tile_idle),
      .timeout_i(pwr_timeout_i),
      .qreqn_o,
      .qacceptn_i,
      .qdeny_i,
      .qactive_i,
      .perf_req_o,
      .perf_level_o,
      .perf_ack_i,
      .quiescent_o(quiescent),
      .deny_o(pwr_deny),
      .timeout_o(pwr_timeout),
      .state_o(pwr_state)
  );

  // reports for the manager: a network copy goes straight on, the tile's own report waits for a free tick
  ppn_msg_rx_t local_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      local_held_q <= '0;
    end else if (report_local.valid) begin
      local_held_q <= report_local;
    end else if (!report_rx.valid) begin
      local_held_q.valid <= 1'b0;
    end
  end

  always_comb begin
    report_o = '0;
    if (IsAttachment) begin
      report_o = report_rx.valid ? report_rx : local_held_q;
    end
  end

  // tile status; a tile waiting to join after a late start is not running, so not shown stopped
  assign tt_stopped_shown = tt_stopped && !waiting;

  assign tile_status = {
    7'd0, cut_off, tt_stopped_shown, fail_silent, time_valid, mode, bank, running
  };

  // stop causes counted once each time they are latched
  logic overrun_q;
  logic entry_fatal_q;
  logic window_fatal_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overrun_q      <= 1'b0;
      entry_fatal_q  <= 1'b0;
      window_fatal_q <= 1'b0;
    end else begin
      overrun_q      <= overrun;
      entry_fatal_q  <= sched_ecc_fatal;
      window_fatal_q <= guard_ecc_fatal;
    end
  end

  assign sched_errors = 2'(overrun && !overrun_q) + 2'(sched_ecc_fatal && !entry_fatal_q)
                      + 2'(guard_ecc_fatal && !window_fatal_q);

  always_comb begin
    stat_o = '0;
    stat_o.running = running;
    stat_o.bank_valid = bank_valid;
    stat_o.bank = bank;
    stat_o.mode = mode;
    stat_o.time_valid = time_valid;
    stat_o.fail_silent = fail_silent;
    stat_o.tt_stopped = tt_stopped_shown;
    stat_o.cut_off = cut_off;
    stat_o.overrun = overrun;
    stat_o.ecc_fatal = sched_ecc_fatal || guard_ecc_fatal;
    stat_o.ecc_corrected_entry = sched_ecc_corrected;
    stat_o.ecc_corrected_window = guard_ecc_corrected;
    stat_o.guard_event = violation;
    stat_o.collision = collision;
    stat_o.be_drop = router_be_drops != '0 || ni_be_drop;
    stat_o.be_drops = router_be_drops + DropCountW'(ni_be_drop);
    stat_o.route_error = route_error;
    stat_o.sched_errors = sched_errors;
    stat_o.be_discards = router_be_discards;
    stat_o.be_reject = ni_be_reject;
    stat_o.mon_fail = mon_fail;
    stat_o.mon_overrun = mon_overrun;
    stat_o.single_copy = single_copy;
    stat_o.decision_lost = decision_lost;
    stat_o.pwr_deny = pwr_deny;
    stat_o.pwr_timeout = pwr_timeout;
    stat_o.quiescent = quiescent;
  end

  assign cfg_rsp_o = ni_cfg_rsp | sched_cfg_rsp | guard_cfg_rsp;
  assign time_o = time_base;
  assign time_valid_o = time_valid;

  logic unused_outputs;
  assign unused_outputs = ^{pwr_state, IsAttachment ? 1'b0 : ^report_local};

endmodule

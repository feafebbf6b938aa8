module ppn_tile
  import ppn_pkg::*;
#(
  parameter ppn_cfg_t Cfg = PpnDefaultCfg,
  parameter int unsigned TileId = 0,
  parameter type axi_req_t = ppn_axi_req_t,
  parameter type axi_rsp_t = ppn_axi_rsp_t
) (
  input  logic                 clk_i,
  input  logic                 rst_ni,
  input  logic                 aclk_i,
  input  logic                 aresetn_i,
  input  axi_req_t             axi_req_i,
  output axi_rsp_t             axi_rsp_o,
  output logic                 irq_o,
  // router outputs on all five ports; port 4 comes back as the eject link
  input  ppn_flit_t            in_flit_i    [NumPorts],
  output ppn_credit_t          in_credit_o  [NumPorts],
  output ppn_flit_t            out_flit_o   [NumPorts],
  input  ppn_credit_t          out_credit_i [NumPorts],
  input  logic  [NumPorts-1:0] fence_in_i,
  input  logic  [NumPorts-1:0] fence_out_i,
  input  logic                 guard_fence_i,
  input  ppn_ctl_t             ctl_i,
  input  ppn_cfg_req_t         cfg_req_i,
  output ppn_cfg_rsp_t         cfg_rsp_o,
  output ppn_tile_stat_t       stat_o,
  output ppn_time_t            time_o,
  output logic                 time_valid_o
);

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
  logic time_valid;
  logic fail_silent;
  logic sync_mismatch;
  ppn_sync_cmd_t sync_cmd;
  ppn_sync_rx_t sync_rx;
  ppn_inj_cmd_t inj_cmd;
  logic [TickW-1:0] cycle_last;
  logic running;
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
  logic [CtxW-1:0] events;
  logic [15:0] tile_status;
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
    .route_error_o(route_error)
  );

  ppn_ni #(
    .Cfg(Cfg),
    .TileId(TileId),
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
    .cfg_req_i,
    .cfg_rsp_o(ni_cfg_rsp),
    .tile_status_i(tile_status),
    .events_o(events),
    .be_drop_o(ni_be_drop),
    .tt_enable_i(running && !tt_stopped && !fail_silent),
    .be_stall_limit_i(ctl_i.be_stall_limit)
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
    // the monitor reports timed arrivals; until it is built no other arrival vouches for local time
    .timed_ok_i(1'b0),
    .sync_cmd_o(sync_cmd),
    .time_o(time_base),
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
    // agreement is not built yet: context zero, decisions always heard
    .context_i('0),
    .decision_ok_i(1'b1),
    .cfg_req_i,
    .cfg_rsp_o(sched_cfg_rsp),
    .inj_cmd_o(inj_cmd),
    .cycle_last_o(cycle_last),
    .running_o(running),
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

  // tile status
  assign tile_status = {
    7'd0,
    cut_off,
    tt_stopped,
    fail_silent,
    time_valid,
    mode,
    bank,
    running
  };

  always_comb begin
    stat_o = '0;
    stat_o.running = running;
    stat_o.bank_valid = bank_valid;
    stat_o.bank = bank;
    stat_o.mode = mode;
    stat_o.time_valid = time_valid;
    stat_o.fail_silent = fail_silent;
    stat_o.tt_stopped = tt_stopped;
    stat_o.cut_off = cut_off;
    stat_o.overrun = overrun;
    stat_o.ecc_fatal = sched_ecc_fatal || guard_ecc_fatal;
    stat_o.ecc_corrected = sched_ecc_corrected || guard_ecc_corrected;
    stat_o.guard_event = violation;
    stat_o.collision = collision;
    stat_o.be_drop = router_be_drops != '0 || ni_be_drop;
    stat_o.be_drops = router_be_drops + DropCountW'(ni_be_drop);
    stat_o.route_error = route_error;
  end

  assign cfg_rsp_o = ni_cfg_rsp | sched_cfg_rsp | guard_cfg_rsp;
  assign time_o = time_base;
  assign time_valid_o = time_valid;

  // consumers not built yet: agreement (events), monitor (sync mismatch), power controller
  logic unused_outputs;
  assign unused_outputs = ^{events, sync_mismatch, power_valid, power_op, power_level};

endmodule

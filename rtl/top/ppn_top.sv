module ppn_top
  import ppn_pkg::*;
#(
    parameter ppn_cfg_t Cfg = PpnDefaultCfg,
    parameter type axi_req_t = ppn_axi_req_t,
    parameter type axi_rsp_t = ppn_axi_rsp_t,
    parameter type apb_req_t = ppn_apb_req_t,
    parameter type apb_rsp_t = ppn_apb_rsp_t,
    localparam int unsigned NumTiles = Cfg.mesh_x * Cfg.mesh_y
) (
    input  logic                         clk_noc,
    input  logic                         rst_noc_n,
    input  apb_req_t                     apb_req,
    output apb_rsp_t                     apb_rsp,
    output logic                         irq_noc,
    input  logic     [NumTiles-1:0]      aclk,
    input  logic     [NumTiles-1:0]      aresetn,
    input  axi_req_t [NumTiles-1:0]      axi_req,
    output axi_rsp_t [NumTiles-1:0]      axi_rsp,
    output logic     [NumTiles-1:0]      irq_tile,
    output logic     [NumTiles-1:0]      qreqn,
    input  logic     [NumTiles-1:0]      qacceptn,
    input  logic     [NumTiles-1:0]      qdeny,
    input  logic     [NumTiles-1:0]      qactive,
    output logic     [NumTiles-1:0]      perf_req,
    output logic     [NumTiles-1:0][3:0] perf_level,
    input  logic     [NumTiles-1:0]      perf_ack
);

  // reset release, one synchronizer per clock
  logic noc_rst_n;
  logic [NumTiles-1:0] tile_rst_n;

  ppn_rst_sync u_noc_rst (
      .clk_i (clk_noc),
      .rst_ni(rst_noc_n),
      .rst_no(noc_rst_n)
  );

  for (genvar tile = 0; tile < NumTiles; tile++) begin : gen_tile_rst
    ppn_rst_sync u_tile_rst (
        .clk_i (aclk[tile]),
        .rst_ni(aresetn[tile]),
        .rst_no(tile_rst_n[tile])
    );
  end

  // link fabric: every router output, including the local eject link
  ppn_flit_t router_out_flit[NumTiles][NumPorts];
  ppn_credit_t router_out_credit[NumTiles][NumPorts];
  ppn_flit_t router_in_flit[NumTiles][NumPorts];
  ppn_credit_t router_in_credit[NumTiles][NumPorts];

  // control and config distribution
  ppn_ctl_t ctl;
  ppn_cfg_req_t cfg_req;
  ppn_cfg_req_t cfg_req_q;
  ppn_cfg_rsp_t cfg_rsp_tiles[NumTiles];
  ppn_cfg_rsp_t cfg_rsp_any;
  ppn_cfg_rsp_t cfg_rsp_q;
  ppn_tile_stat_t tile_stat[MaxTiles];
  ppn_time_t tile_time[MaxTiles];
  logic [MaxTiles-1:0] tile_time_valid;

  // manager attachments
  localparam int unsigned TileA = Cfg.mgr_tile_a;
  localparam int unsigned TileB = Cfg.mgr_tile_b;

  ppn_msg_rx_t tile_report[NumTiles];
  logic [NumTiles-1:0] decision_slot;
  logic [DataW-1:0] decision_word;
  ppn_msg_rx_t decision_local_a;
  ppn_msg_rx_t decision_local_b;
  logic [15:0] pwr_timeout;
  ppn_mgr_cfg_t mgr_cfg;
  logic [MaxRes-1:0][CtxW-1:0] event_table;
  logic [MaxRes-1:0] fence;
  logic [CtxW-1:0] fault_field;
  logic [CtxW-1:0] mgr_context;
  logic use_b;
  ppn_time_t mgr_time;
  logic [ModeW-1:0] net_mode;
  logic net_bank;
  ppn_diag_pkg::ppn_diag_name_t named;
  ppn_diag_pkg::ppn_diag_group_t group;
  ppn_diag_pkg::ppn_diag_events_t report_events;
  logic [MaxRes-1:0] charged;
  logic charged_valid;
  logic [ppn_diag_pkg::RecordCountW-1:0] records;
  logic [ResIdW-1:0] susp_addr;
  logic [ppn_diag_pkg::SuspW-1:0] susp;
  ppn_log_t fault_log;
  logic fenced;
  logic ambiguous;
  logic refused;
  ppn_diag_pkg::ppn_diag_name_t recover_named;
  ppn_diag_pkg::ppn_diag_group_t recover_group;

  // fences onto the mesh: a link at both its end ports, a router at every port facing it and at its
  // own tile's guardian, a tile at its guardian
  logic [NumPorts-1:0] fence_in[NumTiles];
  logic [NumPorts-1:0] fence_out[NumTiles];
  logic [NumTiles-1:0] guard_fence;

  for (genvar tile = 0; tile < NumTiles; tile++) begin : gen_fence
    for (genvar port = 0; port < NumPorts; port++) begin : gen_port
      localparam int unsigned Peer = mesh_neighbour(Cfg, tile, port);
      if (port == PortLocal || Peer == NumTiles) begin : gen_none
        assign fence_in[tile][port]  = 1'b0;
        assign fence_out[tile][port] = 1'b0;
      end else begin : gen_mesh
        localparam int unsigned OutLink = link_res_id(Cfg, tile, port);
        localparam int unsigned InLink = link_res_id(Cfg, Peer, port_opposite(port));
        assign fence_out[tile][port] = fence[OutLink] || fence[RouterResBase+Peer];
        assign fence_in[tile][port]  = fence[InLink] || fence[RouterResBase+Peer];
      end
    end
    assign guard_fence[tile] = fence[tile] || fence[RouterResBase+tile];
  end

  for (genvar tile = 0; tile < NumTiles; tile++) begin : gen_links
    for (genvar port = 0; port < NumPorts; port++) begin : gen_port
      localparam int unsigned Peer = mesh_neighbour(Cfg, tile, port);
      if (port == PortLocal) begin : gen_eject
        assign router_in_flit[tile][port] = router_out_flit[tile][port];
        assign router_out_credit[tile][port] = router_in_credit[tile][port];
      end else if (Peer == NumTiles) begin : gen_edge
        assign router_in_flit[tile][port] = FlitIdle;
        assign router_out_credit[tile][port] = '0;
      end else begin : gen_mesh
        assign router_in_flit[tile][port] = router_out_flit[Peer][port_opposite(port)];
        assign router_out_credit[tile][port] = router_in_credit[Peer][port_opposite(port)];
      end
    end
  end

  for (genvar tile = 0; tile < NumTiles; tile++) begin : gen_tile
    ppn_tile #(
        .Cfg(Cfg),
        .TileId(tile),
        .axi_req_t(axi_req_t),
        .axi_rsp_t(axi_rsp_t)
    ) u_tile (
        .clk_i(clk_noc),
        .rst_ni(noc_rst_n),
        .aclk_i(aclk[tile]),
        .aresetn_i(tile_rst_n[tile]),
        .axi_req_i(axi_req[tile]),
        .axi_rsp_o(axi_rsp[tile]),
        .irq_o(irq_tile[tile]),
        .in_flit_i(router_in_flit[tile]),
        .in_credit_o(router_in_credit[tile]),
        .out_flit_o(router_out_flit[tile]),
        .out_credit_i(router_out_credit[tile]),
        .fence_in_i(fence_in[tile]),
        .fence_out_i(fence_out[tile]),
        .guard_fence_i(guard_fence[tile]),
        .ctl_i(ctl),
        .cfg_req_i(cfg_req_q),
        .cfg_rsp_o(cfg_rsp_tiles[tile]),
        .stat_o(tile_stat[tile]),
        .time_o(tile_time[tile]),
        .time_valid_o(tile_time_valid[tile]),
        .report_o(tile_report[tile]),
        .decision_slot_o(decision_slot[tile]),
        .decision_word_i((tile == TileA || tile == TileB) ? decision_word : '0),
        .decision_local_i(tile == TileA ? decision_local_a : tile == TileB ? decision_local_b : '0),
        .pwr_timeout_i(pwr_timeout),
        .qreqn_o(qreqn[tile]),
        .qacceptn_i(qacceptn[tile]),
        .qdeny_i(qdeny[tile]),
        .qactive_i(qactive[tile]),
        .perf_req_o(perf_req[tile]),
        .perf_level_o(perf_level[tile]),
        .perf_ack_i(perf_ack[tile])
    );
  end

  for (genvar tile = NumTiles; tile < MaxTiles; tile++) begin : gen_absent
    assign tile_stat[tile] = '0;
    assign tile_time[tile] = '0;
    assign tile_time_valid[tile] = 1'b0;
  end

  // config bus: one register stage out and one back
  always_comb begin
    cfg_rsp_any = '0;
    for (int tile = 0; tile < NumTiles; tile++) begin
      cfg_rsp_any = cfg_rsp_any | cfg_rsp_tiles[tile];
    end
  end

  always_ff @(posedge clk_noc or negedge noc_rst_n) begin
    if (!noc_rst_n) begin
      cfg_req_q <= '0;
      cfg_rsp_q <= '0;
    end else begin
      cfg_req_q <= cfg_req;
      cfg_rsp_q <= cfg_rsp_any;
    end
  end

  ppn_regs #(
      .Cfg(Cfg),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t),
      .RecordsW(ppn_diag_pkg::RecordCountW)
  ) u_regs (
      .clk_i(clk_noc),
      .rst_ni(noc_rst_n),
      .apb_req_i(apb_req),
      .apb_rsp_o(apb_rsp),
      .irq_o(irq_noc),
      .cfg_req_o(cfg_req),
      .cfg_rsp_i(cfg_rsp_q),
      .ctl_o(ctl),
      .tile_stat_i(tile_stat),
      .tile_time_i(tile_time),
      .tile_time_valid_i(tile_time_valid),
      .pwr_timeout_o(pwr_timeout),
      .mgr_cfg_o(mgr_cfg),
      .event_table_o(event_table),
      .records_i(records),
      .named_valid_i(named.valid),
      .named_res_i(named.resource),
      .named_cls_i(named.cls),
      .group_valid_i(group.valid),
      .group_count_i(group.count),
      .group_ids_i(group.ids),
      .susp_addr_o(susp_addr),
      .susp_i(susp),
      .charged_valid_i(charged_valid),
      .charged_i(charged),
      .log_i(fault_log),
      .fence_i(fence),
      .fenced_i(fenced),
      .refused_i(refused),
      .ambiguous_i(ambiguous),
      .context_i(mgr_context),
      .mode_i(net_mode)
  );

  // the manager follows attachment A, or B once A's tile or router is fenced or while only B runs
  // after a late start at A; each attachment always hears the manager's own copy, so its mode is
  // the network's
  assign use_b = fence[TileA] || fence[RouterResBase + TileA]
              || (!tile_stat[TileA].running && tile_stat[TileB].running);
  assign mgr_time = use_b ? tile_time[TileB] : tile_time[TileA];
  assign net_mode = use_b ? tile_stat[TileB].mode : tile_stat[TileA].mode;
  assign net_bank = use_b ? tile_stat[TileB].bank : tile_stat[TileA].bank;

  ppn_diag #(
      .Cfg(Cfg)
  ) u_diag (
      .clk_i(clk_noc),
      .rst_ni(noc_rst_n),
      .report_a_i(tile_report[TileA]),
      .report_b_i(tile_report[TileB]),
      .time_i(mgr_time),
      .bank_i(net_bank),
      .cfg_i(mgr_cfg),
      .fence_i(fence),
      .fenced_i(fenced),
      .named_o(named),
      .group_o(group),
      .report_events_o(report_events),
      .charged_o(charged),
      .charged_valid_o(charged_valid),
      .records_o(records),
      .susp_addr_i(susp_addr),
      .susp_o(susp)
  );

  ppn_recover #(
      .Cfg(Cfg)
  ) u_recover (
      .clk_i(clk_noc),
      .rst_ni(noc_rst_n),
      .named_i(named),
      .group_i(group),
      .cfg_i(mgr_cfg),
      .event_table_i(event_table),
      .cycle_i(mgr_time.cycle[TickW:0]),
      .fence_o(fence),
      .fault_field_o(fault_field),
      .log_o(fault_log),
      .fenced_o(fenced),
      .ambiguous_o(ambiguous),
      .refused_o(refused),
      .named_o(recover_named),
      .group_o(recover_group)
  );

  ppn_agree_mgr #(
      .Cfg(Cfg)
  ) u_mgr (
      .clk_i(clk_noc),
      .rst_ni(noc_rst_n),
      .time_i(mgr_time),
      .net_mode_i(net_mode),
      .slot_a_i(decision_slot[TileA]),
      .slot_b_i(decision_slot[TileB]),
      .report_valid_i(report_events.valid),
      .report_events_i(report_events.events),
      .fault_field_i(fault_field),
      .decision_word_o(decision_word),
      .local_a_o(decision_local_a),
      .local_b_o(decision_local_b),
      .context_o(mgr_context)
  );

  logic unused_manager;
  assign unused_manager = ^{recover_named, recover_group, decision_slot};

`ifndef SYNTHESIS
  logic [NumTiles-1:0] cfg_acks;
  always_comb begin
    for (int tile = 0; tile < NumTiles; tile++) begin
      cfg_acks[tile] = cfg_rsp_tiles[tile].ack;
    end
  end

  // one config request in flight, answered by one tile
  a_cfg_single_ack :
  assert property (@(posedge clk_noc) disable iff (!noc_rst_n) $onehot0(cfg_acks));
`endif

endmodule

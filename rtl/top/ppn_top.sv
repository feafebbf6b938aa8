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
  input  logic                          clk_noc,
  input  logic                          rst_noc_n,
  input  apb_req_t                      apb_req,
  output apb_rsp_t                      apb_rsp,
  output logic                          irq_noc,
  input  logic     [NumTiles-1:0]       aclk,
  input  logic     [NumTiles-1:0]       aresetn,
  input  axi_req_t [NumTiles-1:0]       axi_req,
  output axi_rsp_t [NumTiles-1:0]       axi_rsp,
  output logic     [NumTiles-1:0]       irq_tile,
  output logic     [NumTiles-1:0]       qreqn,
  input  logic     [NumTiles-1:0]       qacceptn,
  input  logic     [NumTiles-1:0]       qdeny,
  input  logic     [NumTiles-1:0]       qactive,
  output logic     [NumTiles-1:0]       perf_req,
  output logic     [NumTiles-1:0][3:0]  perf_level,
  input  logic     [NumTiles-1:0]       perf_ack
);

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
      .rst_ni(rst_noc_n),
      .aclk_i(aclk[tile]),
      .aresetn_i(aresetn[tile]),
      .axi_req_i(axi_req[tile]),
      .axi_rsp_o(axi_rsp[tile]),
      .irq_o(irq_tile[tile]),
      .in_flit_i(router_in_flit[tile]),
      .in_credit_o(router_in_credit[tile]),
      .out_flit_o(router_out_flit[tile]),
      .out_credit_i(router_out_credit[tile]),
      // recovery is not built yet: nothing is fenced
      .fence_in_i('0),
      .fence_out_i('0),
      .guard_fence_i(1'b0),
      .ctl_i(ctl),
      .cfg_req_i(cfg_req_q),
      .cfg_rsp_o(cfg_rsp_tiles[tile]),
      .stat_o(tile_stat[tile]),
      .time_o(tile_time[tile]),
      .time_valid_o(tile_time_valid[tile])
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

  always_ff @(posedge clk_noc or negedge rst_noc_n) begin
    if (!rst_noc_n) begin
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
    .apb_rsp_t(apb_rsp_t)
  ) u_regs (
    .clk_i(clk_noc),
    .rst_ni(rst_noc_n),
    .apb_req_i(apb_req),
    .apb_rsp_o(apb_rsp),
    .irq_o(irq_noc),
    .cfg_req_o(cfg_req),
    .cfg_rsp_i(cfg_rsp_q),
    .ctl_o(ctl),
    .tile_stat_i(tile_stat),
    .tile_time_i(tile_time),
    .tile_time_valid_i(tile_time_valid)
  );

  // power controller is not built yet: Q-channel and performance request idle
  assign qreqn = '1;
  assign perf_req = '0;
  assign perf_level = '0;

  logic unused_power_inputs;
  assign unused_power_inputs = ^{qacceptn, qdeny, qactive, perf_ack};

`ifndef SYNTHESIS
  logic [NumTiles-1:0] cfg_acks;
  always_comb begin
    for (int tile = 0; tile < NumTiles; tile++) begin
      cfg_acks[tile] = cfg_rsp_tiles[tile].ack;
    end
  end

  // one config request in flight, answered by one tile
  a_cfg_single_ack :
  assert property (@(posedge clk_noc) disable iff (!rst_noc_n) $onehot0(cfg_acks));
`endif

endmodule

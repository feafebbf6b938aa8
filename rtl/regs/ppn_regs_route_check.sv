module ppn_regs_route_check
  import ppn_pkg::*;
#(
    parameter ppn_pkg::ppn_cfg_t Cfg = ppn_pkg::PpnDefaultCfg
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               valid_i,
    input  logic [TileIdW-1:0] src_i,
    input  logic [TileIdW-1:0] dst_i,
    input  logic [       31:0] route_i,
    output logic               valid_o,
    output logic               ok_o
);

  localparam int unsigned NumTiles = num_tiles(Cfg);
  localparam int unsigned CoordW = TileIdW;
  localparam int unsigned StepsPerStage = 4;
  localparam int unsigned NumStages = MaxHops / StepsPerStage;
  localparam logic [CoordW-1:0] LastX = CoordW'(Cfg.mesh_x - 1);
  localparam logic [CoordW-1:0] LastY = CoordW'(Cfg.mesh_y - 1);

  if (MaxHops != NumStages * StepsPerStage) begin : g_stage_check
    $error("ppn_regs_route_check: MaxHops must be a multiple of StepsPerStage");
  end

  typedef struct packed {
    logic [CoordW-1:0] x;
    logic [CoordW-1:0] y;
    logic [1:0]        heading;
    logic              turned;
    logic              ejected;
    logic              bad;
  } walk_t;

  typedef struct packed {
    logic              valid;
    logic              own;
    logic              zero;
    logic [CoordW-1:0] dst_x;
    logic [CoordW-1:0] dst_y;
    logic [RouteW-1:0] route;
    walk_t             walk;
  } stage_t;

  function automatic logic [CoordW-1:0] tile_x(logic [TileIdW-1:0] tile);
    logic [CoordW-1:0] x;
    x = '0;
    for (int unsigned t = 0; t < NumTiles; t++) begin
      if (tile == TileIdW'(t)) begin
        x = CoordW'(t % Cfg.mesh_x);
      end
    end
    return x;
  endfunction

  function automatic logic [CoordW-1:0] tile_y(logic [TileIdW-1:0] tile);
    logic [CoordW-1:0] y;
    y = '0;
    for (int unsigned t = 0; t < NumTiles; t++) begin
      if (tile == TileIdW'(t)) begin
        y = CoordW'(t / Cfg.mesh_x);
      end
    end
    return y;
  endfunction

  // one hop in an absolute direction
  function automatic walk_t move(walk_t walk, logic [1:0] dir);
    walk_t next;
    next = walk;
    next.heading = dir;
    unique case (ppn_port_e'({
      1'b0, dir
    }))
      PortNorth: begin
        next.bad = walk.bad || walk.y == '0;
        next.y   = walk.y - 1'b1;
      end
      PortEast: begin
        next.bad = walk.bad || walk.x == LastX;
        next.x   = walk.x + 1'b1;
      end
      PortSouth: begin
        next.bad = walk.bad || walk.y == LastY;
        next.y   = walk.y + 1'b1;
      end
      default: begin
        next.bad = walk.bad || walk.x == '0;
        next.x   = walk.x - 1'b1;
      end
    endcase
    // west-first: no west hop once another direction was taken
    if (dir == 2'(PortWest)) begin
      next.bad = next.bad || walk.turned;
    end else begin
      next.turned = 1'b1;
    end
    return next;
  endfunction

  // one relative code after the first
  function automatic walk_t step(walk_t walk, logic [1:0] code);
    walk_t next;
    next = walk;
    if (walk.ejected) begin
      next.bad = walk.bad || code != '0;
    end else if (code == 2'(TurnEject)) begin
      next.ejected = 1'b1;
    end else begin
      next = move(walk, turn_dir(walk.heading, code));
    end
    return next;
  endfunction

  stage_t stage_in;
  stage_t stage_q[NumStages];
  stage_t stage_next[NumStages];

  // first hop, absolute
  always_comb begin
    walk_t start;
    start             = '0;
    start.x           = tile_x(src_i);
    start.y           = tile_y(src_i);
    stage_in          = '0;
    stage_in.valid    = valid_i;
    stage_in.own      = src_i == dst_i || 32'(dst_i) >= NumTiles;
    stage_in.zero     = route_i == '0;
    stage_in.dst_x    = tile_x(dst_i);
    stage_in.dst_y    = tile_y(dst_i);
    stage_in.route    = route_i[RouteW-1:0];
    stage_in.walk     = move(start, route_i[1:0]);
    // bits above the route are never part of a legal value
    stage_in.walk.bad = stage_in.walk.bad || route_i[31:RouteW] != '0;
  end

  // four relative codes per stage
  always_comb begin
    for (int unsigned s = 0; s < NumStages; s++) begin
      stage_next[s] = (s == 0) ? stage_in : stage_q[s-1];
      for (int unsigned k = 0; k < StepsPerStage; k++) begin
        stage_next[s].walk =
            step(stage_next[s].walk, stage_next[s].route[2*(s*StepsPerStage+k+1)+:2]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < NumStages; s++) begin
        stage_q[s] <= '0;
      end
    end else begin
      for (int unsigned s = 0; s < NumStages; s++) begin
        stage_q[s] <= stage_next[s];
      end
    end
  end

  // verdict
  // the route itself is spent by the last stage
  /* verilator lint_off UNUSEDSIGNAL */
  stage_t last;
  /* verilator lint_on UNUSEDSIGNAL */
  assign last = stage_q[NumStages-1];
  assign valid_o = last.valid;
  assign ok_o    = last.own ? last.zero
                            : !last.walk.bad && last.walk.ejected &&
                              last.walk.x == last.dst_x && last.walk.y == last.dst_y;

`ifndef SYNTHESIS
  a_known_inputs :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> !$isunknown(
      {src_i, dst_i, route_i}
  ));
  a_fixed_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> ##NumStages valid_o);
`endif

endmodule

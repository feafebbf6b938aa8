module ppn_path_dec
  import ppn_pkg::*;
#(
    parameter ppn_cfg_t Cfg = PpnDefaultCfg
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               valid_i,
    input  logic [TileIdW-1:0] src_i,
    input  logic [ RouteW-1:0] route_i,
    output logic               valid_o,
    output logic [ MaxRes-1:0] path_o
);

  localparam int unsigned NumTiles = num_tiles(Cfg);
  localparam int unsigned FirstHalf = MaxHops / 2;
  localparam int unsigned CoordW = 3;

  typedef struct packed {
    logic              off_mesh;
    logic              done;
    logic [1:0]        heading;
    logic [CoordW-1:0] x;
    logic [CoordW-1:0] y;
  } walk_t;

  typedef struct packed {
    walk_t                     walk;
    logic                      moved;
    logic [$clog2(MaxRes)-1:0] link;
    logic [$clog2(MaxRes)-1:0] router;
  } hop_t;

  // one hop: leave through the heading, enter the next router, read its code
  function automatic hop_t hop(input walk_t walk, input logic [1:0] code);
    hop_t result;
    int unsigned tile;
    result = '0;
    result.walk = walk;
    if (!walk.done && !walk.off_mesh) begin
      tile = int'(walk.y) * Cfg.mesh_x + int'(walk.x);
      unique case (ppn_port_e'({
        1'b0, walk.heading
      }))
        PortNorth: result.walk.off_mesh = walk.y == 0;
        PortEast:  result.walk.off_mesh = int'(walk.x) == Cfg.mesh_x - 1;
        PortSouth: result.walk.off_mesh = int'(walk.y) == Cfg.mesh_y - 1;
        default:   result.walk.off_mesh = walk.x == 0;
      endcase
      if (!result.walk.off_mesh) begin
        result.moved = 1'b1;
        result.link  = $bits(result.link)'(link_res_id(Cfg, tile, int'(walk.heading)));
        unique case (ppn_port_e'({
          1'b0, walk.heading
        }))
          PortNorth: result.walk.y = walk.y - 1'b1;
          PortEast:  result.walk.x = walk.x + 1'b1;
          PortSouth: result.walk.y = walk.y + 1'b1;
          default:   result.walk.x = walk.x - 1'b1;
        endcase
        result.router = $bits(result.router)
            '(RouterResBase + int'(result.walk.y) * Cfg.mesh_x + int'(result.walk.x));
        if (code == TurnEject) begin
          result.walk.done = 1'b1;
        end else begin
          result.walk.heading = turn_dir(walk.heading, code);
        end
      end
    end
    return result;
  endfunction

  // first half of the hops
  walk_t walk_start;
  walk_t walk_mid;
  logic [MaxRes-1:0] path_mid;
  walk_t walk_mid_q;
  logic [MaxRes-1:0] path_mid_q;
  logic [RouteW-1:0] route_q;
  logic valid_q;

  always_comb begin
    walk_start = '0;
    walk_start.heading = route_i[1:0];
    walk_start.x = CoordW'(int'(src_i) % Cfg.mesh_x);
    walk_start.y = CoordW'(int'(src_i) / Cfg.mesh_x);
    path_mid = '0;
    if (int'(src_i) < NumTiles) begin
      path_mid[$clog2(MaxRes)'(src_i)] = 1'b1;
      path_mid[RouterResBase+int'(src_i)] = 1'b1;
    end
    walk_mid = walk_start;
    for (int code = 1; code <= FirstHalf; code++) begin
      hop_t step;
      step = hop(walk_mid, route_i[2*code+:2]);
      walk_mid = step.walk;
      if (step.moved) begin
        path_mid[step.link]   = 1'b1;
        path_mid[step.router] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      walk_mid_q <= '0;
      path_mid_q <= '0;
      route_q <= '0;
    end else begin
      valid_q <= valid_i;
      if (valid_i) begin
        walk_mid_q <= walk_mid;
        path_mid_q <= path_mid;
        route_q <= route_i;
      end
    end
  end

  // second half
  walk_t walk_end;
  logic [MaxRes-1:0] path_end;

  always_comb begin
    walk_end = walk_mid_q;
    path_end = path_mid_q;
    for (int code = FirstHalf + 1; code <= MaxHops; code++) begin
      hop_t step;
      step = hop(walk_end, route_q[2*code+:2]);
      walk_end = step.walk;
      if (step.moved) begin
        path_end[step.link]   = 1'b1;
        path_end[step.router] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o <= 1'b0;
      path_o  <= '0;
    end else begin
      valid_o <= valid_q;
      if (valid_q) begin
        path_o <= path_end;
      end
    end
  end

`ifndef SYNTHESIS
  a_path_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(valid_o));
  a_path_has_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> path_o != '0);
`endif

endmodule

package ppn_tb_pkg;

  import ppn_pkg::*;
  import ppn_tb_regs_pkg::*;
  import ppn_model_dpi_pkg::*;

  localparam int NumTiles = 16;
  localparam int MeshX = 4;
  localparam int MsgBufs = 16;

  // edges of its own clock from a reset's release at the port to its release inside the block
  localparam int ResetReleaseCycles = 2;

  // NoC cycles since time zero, kept by tb_top
  longint noc_cycle;

  int errors;
  int error_limit = 20;
  string test_name;

  function automatic void fail(string message);
    errors++;
    $display("FAIL %s: %s (cycle %0d)", test_name, message, noc_cycle);
    if (errors >= error_limit) $fatal(1, "FAIL %s: %0d failures", test_name, errors);
  endfunction

  function automatic void note(string message);
    $display("NOTE %s: %s", test_name, message);
  endfunction

  // seeded xorshift, so runs repeat for one SEED
  longint unsigned rng_state = 64'h9E37_79B9_7F4A_7C15;

  function automatic void seed_rng(int unsigned seed);
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ (64'(seed) * 64'hBF58_476D_1CE4_E5B9);
    if (rng_state == 0) rng_state = 1;
  endfunction

  function automatic int unsigned rnd(int unsigned range);
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return (range == 0) ? 0 : int'(rng_state[62:31] % range);
  endfunction

  // latency of the specification's formula, ticks from instant to publication
  function automatic int spec_latency(int routers, int flits);
    return TxDelay + TicksPerRouter * routers + (flits - 1) + RxDelay;
  endfunction

  // payload word k of TX buffer port of a tile, in its version
  function automatic logic [63:0] tt_word(int tile, int port, int version, int k);
    return {4'hA, 4'(tile), 3'b000, 5'(port), 8'(k), 8'h5C, 32'(version)};
  endfunction

  function automatic logic [63:0] be_word(int src, int dst, int vc, int words, int k, int serial);
    return {4'hB, 4'(src), 4'(dst), 3'b000, 1'(vc), 8'(k), 8'(words), 32'(serial)};
  endfunction

  function automatic int tile_x(int tile);
    return tile % MeshX;
  endfunction

  function automatic int tile_y(int tile);
    return tile / MeshX;
  endfunction

  // neighbor in a direction (0 N, 1 E, 2 S, 3 W), -1 off the mesh
  function automatic int neighbor(int tile, int dir);
    int x = tile_x(tile);
    int y = tile_y(tile);
    case (dir)
      0: y--;
      1: x++;
      2: y++;
      default: x--;
    endcase
    if (x < 0 || y < 0 || x >= MeshX || y >= NumTiles / MeshX) return -1;
    return y * MeshX + x;
  endfunction

  // route from a list of absolute directions, with the eject code appended
  function automatic logic [25:0] route_of(int dirs[$], bit eject = 1);
    logic [25:0] route = '0;
    int heading;
    foreach (dirs[i]) begin
      logic [1:0] code;
      if (i == 0) code = 2'(dirs[i]);
      else if (dirs[i] == heading) code = TurnStraight;
      else if (dirs[i] == ((heading + 3) % 4)) code = TurnLeft;
      else code = TurnRight;
      route[2*i+:2] = code;
      heading = dirs[i];
    end
    if (eject && dirs.size() < RouteCodes) route[2*dirs.size()+:2] = TurnEject;
    return route;
  endfunction

  `include "tb_axi_master.svh"
  `include "tb_image.svh"
  `include "tb_apb_master.svh"
  `include "tb_timeline.svh"
  `include "tb_scoreboard.svh"
  `include "tb_be_traffic.svh"

endpackage

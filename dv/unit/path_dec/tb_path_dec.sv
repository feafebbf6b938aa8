module tb_path_dec;

  import ppn_pkg::*;

  localparam ppn_cfg_t Cfg = PpnDefaultCfg;
  localparam int unsigned MeshX = 4;
  localparam int unsigned MeshY = 4;
  localparam int unsigned Tiles = MeshX * MeshY;
  localparam int unsigned Resources = 80;
  localparam int unsigned RoutesPerTile = 40;
  localparam int unsigned WatchdogCycles = 100_000;

  typedef struct {
    int unsigned src;
    logic [RouteW-1:0] route;
    logic [Resources-1:0] path;
    int unsigned hops;
  } case_t;

  logic clk;
  logic rst_n;
  logic in_valid;
  logic [TileIdW-1:0] in_src;
  logic [RouteW-1:0] in_route;
  logic out_valid;
  logic [MaxRes-1:0] out_path;

  ppn_path_dec #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .valid_i(in_valid),
      .src_i  (in_src),
      .route_i(in_route),
      .valid_o(out_valid),
      .path_o (out_path)
  );

  int unsigned cycles;
  int unsigned seed;
  int unsigned checks;
  int unsigned hop_counts[13];
  case_t sent[$];
  case_t cases[$];

  task automatic fail(input string msg);
    $display("FAIL tb_path_dec: %s", msg);
    $fatal(1, "tb_path_dec failed");
  endtask

  // clock and watchdog
  initial begin
    clk    = 1'b0;
    cycles = 0;
    forever begin
      #5 clk = ~clk;
      if (clk) begin
        cycles++;
        if (cycles > WatchdogCycles) begin
          fail("watchdog expired");
        end
      end
    end
  end

  `include "tb_mesh_walk.svh"

  // a random route of the given length that stays in the mesh, and its path
  function automatic bit make_case(int unsigned src, int unsigned hops, output case_t c);
    int x;
    int y;
    int unsigned heading;
    int unsigned options[$];
    int unsigned turn;
    c.src          = src;
    c.hops         = hops;
    c.route        = '0;
    x              = src % MeshX;
    y              = src / MeshX;
    for (int unsigned hop = 0; hop < hops; hop++) begin
      options.delete();
      for (int unsigned t = 0; t < ((hop == 0) ? 4 : 3); t++) begin
        int unsigned dir;
        dir = (hop == 0) ? t : turned(heading, t);
        if (!leaves_mesh(x, y, dir)) begin
          options.push_back(t);
        end
      end
      if (options.size() == 0) begin
        return 1'b0;
      end
      turn = options[$urandom_range(options.size()-1)];
      heading = (hop == 0) ? turn : turned(heading, turn);
      c.route[2*hop+:2] = 2'(turn);
      move(heading, x, y);
    end
    c.route[2*hops+:2] = 2'd3;
    c.path = path_of(src, c.route);
    return 1'b1;
  endfunction

  // one input per tick, checked at the falling edge PathDecLatency ticks later
  task automatic check_output(input case_t expected);
    if (out_valid !== (expected.hops != 0)) begin
      fail($sformatf("valid_o %b, expected %b", out_valid, expected.hops != 0));
    end
    if (out_valid && out_path !== expected.path) begin
      fail($sformatf(
           "tile %0d route %h hops %0d: path %h, expected %h",
           expected.src,
           expected.route,
           expected.hops,
           out_path,
           expected.path
           ));
    end
    if (out_valid) begin
      checks++;
    end
  endtask

  task automatic step(input bit valid, input case_t c, input bit eject_fill);
    case_t idle;
    idle = '{src: 0, route: '0, path: '0, hops: 0};
    @(negedge clk);
    if (sent.size() == PathDecLatency) begin
      check_output(sent.pop_front());
    end
    in_valid = valid;
    if (valid) begin
      in_src   = TileIdW'(c.src);
      in_route = c.route;
      // a record carries codes 0 to 11, and the decoder is fed the thirteenth as eject
      if (eject_fill && c.hops < MaxHops) begin
        in_route[RouteW-1:RouteW-2] = 2'd3;
      end
      sent.push_back(c);
    end else begin
      in_src   = TileIdW'($urandom_range(Tiles - 1));
      in_route = {$urandom(), $urandom()};
      sent.push_back(idle);
    end
  endtask

  task automatic drive(input case_t list[$], input bit gaps, input bit eject_fill);
    int unsigned index;
    index = 0;
    while (index < list.size()) begin
      if (gaps && $urandom_range(3) == 0) begin
        step(1'b0, list[index], eject_fill);
      end else begin
        step(1'b1, list[index], eject_fill);
        index++;
      end
    end
    repeat (PathDecLatency) begin
      step(1'b0, list[0], eject_fill);
    end
  endtask

  initial begin
    case_t c;
    case_t example;
    int unsigned attempts;
    if (!$value$plusargs("SEED=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("tb_path_dec: seed %0d", seed);
    checks   = 0;
    in_valid = 1'b0;
    in_src   = '0;
    in_route = '0;
    rst_n    = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // the specification's example: tile 5 to tile 0 by west, right, eject
    example.src = 5;
    example.hops = 2;
    example.route = {20'd0, 2'd3, 2'd2, 2'd3};
    example.path = '0;
    foreach (example.path[i]) begin
      example.path[i] = i inside {5, 21, 39, 20, 57, 16};
    end
    cases.push_back(example);

    // every tile, every length from 1 to 12, then random lengths
    for (int unsigned src = 0; src < Tiles; src++) begin
      for (int unsigned n = 0; n < RoutesPerTile; n++) begin
        int unsigned hops;
        hops = (n < MaxHops) ? n + 1 : $urandom_range(MaxHops, 1);
        attempts = 0;
        while (!make_case(
            src, hops, c
        )) begin
          attempts++;
          if (attempts > 100) begin
            fail($sformatf("no route of %0d hops from tile %0d", hops, src));
          end
        end
        hop_counts[hops]++;
        cases.push_back(c);
      end
    end

    drive(cases, 1'b0, 1'b0);
    drive(cases, 1'b1, 1'b1);
    repeat (4) @(negedge clk);

    for (int unsigned h = 1; h <= MaxHops; h++) begin
      if (hop_counts[h] < Tiles) begin
        fail($sformatf("only %0d routes of %0d hops", hop_counts[h], h));
      end
    end
    if (checks != 2 * cases.size()) begin
      fail($sformatf("%0d paths checked, expected %0d", checks, 2 * cases.size()));
    end
    $display("tb_path_dec: %0d paths checked over %0d routes", checks, cases.size());
    $display("PASS tb_path_dec");
    $finish;
  end

endmodule

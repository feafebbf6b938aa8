module tb_rst_sync;

  localparam int unsigned ReleaseEdges = 2;
  localparam int unsigned HalfPeriod = 500;
  localparam int unsigned NumRounds = 2000;
  localparam int unsigned WatchdogCycles = 1_000_000;

  logic        clk;
  logic        rst_n;
  logic        rst_out_n;
  bit          started;
  longint      last_edge;
  int unsigned cycles;
  int unsigned releases;
  int unsigned aborted_releases;
  int unsigned short_pulses;

  ppn_rst_sync u_dut (
      .clk_i (clk),
      .rst_ni(rst_n),
      .rst_no(rst_out_n)
  );

  task automatic fail(input string msg);
    $display("FAIL tb_rst_sync: %s (time %0t)", msg, $time);
    $fatal(1, "tb_rst_sync failed");
  endtask

  initial begin
    clk = 1'b0;
    cycles = 0;
    forever begin
      #(HalfPeriod) clk = ~clk;
      if (clk) begin
        cycles++;
        if (cycles > WatchdogCycles) fail("watchdog expired");
      end
    end
  end

  always @(posedge clk) last_edge = $time;

  // the output may rise only on a clock edge and only while the input is high
  always @(posedge rst_out_n)
    if (started) begin
      if (rst_n !== 1'b1) fail("output released while the input is low");
      if ($time != last_edge) fail("output released between clock edges");
    end

  // a random point between two edges, away from both
  task automatic between_edges();
    @(posedge clk);
    #(1 + $urandom_range(2 * HalfPeriod - 2));
  endtask

  // asserted between edges: the output falls without a clock edge
  task automatic assert_reset(input string when);
    rst_n = 1'b0;
    #1;
    if (rst_out_n !== 1'b0) fail($sformatf("output still high 1 ps after the reset asserted %s", when));
  endtask

  // released between edges: low after each of the first edges, high after the last
  task automatic release_reset(input int unsigned edges_before_abort);
    rst_n = 1'b1;
    for (int unsigned edge_count = 1; edge_count <= ReleaseEdges; edge_count++) begin
      if (edge_count > edges_before_abort) begin
        #(1 + $urandom_range(2 * HalfPeriod - 3));
        assert_reset("during the release");
        aborted_releases++;
        return;
      end
      @(posedge clk);
      #1;
      if (edge_count < ReleaseEdges && rst_out_n !== 1'b0)
        fail($sformatf("output high %0d edge(s) after the release", edge_count));
      if (edge_count == ReleaseEdges && rst_out_n !== 1'b1)
        fail($sformatf("output still low %0d edges after the release", edge_count));
      if (rst_out_n === 1'bx) fail("output unknown after the release");
    end
    releases++;
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    releases = 0;
    aborted_releases = 0;
    short_pulses = 0;
    started = 1'b0;

    // random start, low from time zero and then asserted again before the first edge, so the
    // module's own assertions never see the random state and the clear is checked without a clock
    rst_n = 1'b0;
    #1;
    rst_n = 1'b1;
    #1;
    assert_reset("at power-on");
    started = 1'b1;

    for (int unsigned round = 0; round < NumRounds; round++) begin
      int unsigned hold_edges;
      longint to_edge;
      hold_edges = $urandom_range(4);
      to_edge = last_edge + 2 * HalfPeriod - $time;
      if (hold_edges == 0 && to_edge > 2) begin
        #($urandom_range(longint'(to_edge) - 2));
        short_pulses++;
      end else begin
        if (hold_edges == 0) hold_edges = 1;
        repeat (hold_edges) @(posedge clk);
        #(1 + $urandom_range(2 * HalfPeriod - 2));
      end
      release_reset($urandom_range(3) == 0 ? $urandom_range(ReleaseEdges - 1) : ReleaseEdges);
      if (rst_n === 1'b1) begin
        repeat ($urandom_range(3)) @(posedge clk);
        between_edges();
        if (rst_out_n !== 1'b1) fail("output low while the input stays high");
        assert_reset("after the release");
      end
    end

    if (releases == 0 || aborted_releases == 0 || short_pulses == 0)
      fail($sformatf(
           "cases missed: %0d releases, %0d cut short, %0d short pulses", releases, aborted_releases, short_pulses));
    $display("tb_rst_sync: %0d releases, %0d cut short by a new assertion, %0d pulses without a clock edge", releases,
             aborted_releases, short_pulses);
    $display("PASS tb_rst_sync");
    $finish;
  end

endmodule

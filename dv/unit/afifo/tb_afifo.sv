module tb_afifo;

  localparam int unsigned Depth = 16;
  localparam int unsigned NumRounds = 8;
  localparam int unsigned ItemsPerRound = 3000;
  localparam int unsigned WatchdogCycles = 2_000_000;
  localparam int unsigned StallLimit = 20_000;
  localparam int unsigned SettleCycles = 64;

  // after the later reset release: no write accepted at the first four write edges and no
  // word presented at the first two read edges, writes accepted again within five write
  // periods plus four read periods
  localparam int unsigned WriteGuardEdges = 4;
  localparam int unsigned ReadGuardEdges = 2;
  localparam int unsigned OwnCyclesMax = 5;
  localparam int unsigned PeerCyclesMax = 4;

  // a reset of one side reaches the other side on its second or third edge after the
  // assertion and leaves it on the third edge after the release; the other clock must have
  // three edges between the assertion and the release inside the resetting side
  localparam int unsigned PeerEnterEdges = 3;
  localparam int unsigned PeerLeaveEdges = 3;
  localparam int unsigned RuleEdges = 3;

  typedef logic [63:0] word_t;

  logic  wclk;
  logic  rclk;
  logic  wrst_n;
  logic  rrst_n;
  logic  wvalid;
  logic  wready;
  word_t wdata;
  logic  rvalid;
  logic  rready;
  word_t rdata;

  ppn_afifo #(
      .T    (word_t),
      .Depth(Depth)
  ) u_dut (
      .wclk_i  (wclk),
      .wrst_ni (wrst_n),
      .wvalid_i(wvalid),
      .wready_o(wready),
      .wdata_i (wdata),
      .rclk_i  (rclk),
      .rrst_ni (rrst_n),
      .rvalid_o(rvalid),
      .rready_i(rready),
      .rdata_o (rdata)
  );

  // clock half periods in ps, even so that every edge falls on an even time
  int unsigned whalf;
  int unsigned rhalf;

  // traffic mode: random rates, fill (reader stalled) or drain (writer idle)
  typedef enum int unsigned {
    ModeRandom,
    ModeFill,
    ModeDrain
  } mode_e;

  mode_e       mode;
  int unsigned write_rate;
  int unsigned read_rate;

  // scoreboard
  word_t       expected            [$];
  int unsigned generated;
  int unsigned accepted;
  int unsigned received;
  int unsigned flushed;
  int unsigned full_seen;
  int unsigned empty_seen;
  int unsigned resets_done;
  int unsigned wcycles;
  int unsigned rcycles;
  int unsigned last_read_cycle;
  int unsigned wready_low_run;
  int unsigned rvalid_low_run;

  // reset sequencing; assertion comes from the control thread at odd times
  int unsigned w_reset_cycles;
  int unsigned r_reset_cycles;
  int unsigned w_guard;
  int unsigned r_guard;
  logic        w_saw_rrst;
  logic        r_saw_wrst;

  // the read side leaves reset at the second read edge after its own release and the third
  // after the write side's release
  int unsigned r_own_high_edges;
  int unsigned r_peer_high_edges;
  bit          r_out;
  int unsigned w_edges_since_r_out;
  bit          w_up_pending;
  realtime     release_time;
  realtime     ready_limit;
  realtime     ready_delay;
  realtime     ready_delay_max;
  int unsigned reset_epoch;
  int unsigned r_hold_epoch;
  logic        r_hold;
  word_t       r_hold_data;

  // the other side's reset as each side sees it: edges since it fell, and whether this side
  // may still be running (entering) or must be closed (blocked)
  int unsigned r_peer_edges;
  bit          r_entering;
  bit          r_blocked;
  int unsigned w_peer_edges;
  bit          w_entering;
  bit          w_blocked;
  int unsigned w_peer_high_edges;
  int unsigned read_in_window;
  int unsigned lost_in_window;

  // edges of each clock, counted from each reset assertion for the integration rule
  int unsigned w_edges_since_rrst_fell;
  int unsigned r_edges_since_wrst_fell;

  task automatic fail(input string msg);
    $display("FAIL tb_afifo: %s (time %0t)", msg, $time);
    $fatal(1, "tb_afifo failed");
  endtask

  function automatic word_t next_item();
    generated++;
    return {generated, $urandom()};
  endfunction

  function automatic bit chance(int unsigned percent);
    return $urandom_range(0, 99) < percent;
  endfunction

  // each side's outputs move only on its own clock edges, or at once with its own reset
  realtime wclk_edge_time;
  realtime rclk_edge_time;

  always @(posedge wclk) wclk_edge_time = $realtime;
  always @(posedge rclk) rclk_edge_time = $realtime;

  always @(wready) begin
    if (wrst_n && $realtime != wclk_edge_time) begin
      fail("wready_o changed between write clock edges");
    end
  end

  always @(rvalid) begin
    if (rrst_n && $realtime != rclk_edge_time) begin
      fail("rvalid_o changed between read clock edges");
    end
  end

  always @(rdata) begin
    if (rrst_n && rvalid && $realtime != rclk_edge_time) begin
      fail("rdata_o changed between read clock edges");
    end
  end

  // write side
  always @(posedge wclk) begin
    wcycles++;
    if (wcycles > WatchdogCycles) begin
      fail("watchdog expired");
    end
    if (wcycles - last_read_cycle > StallLimit && wrst_n && rrst_n) begin
      fail("no read for too long");
    end

    // first write edge after the read-side reset ends
    if (rrst_n && w_saw_rrst) begin
      w_guard = WriteGuardEdges;
      w_up_pending = 1'b1;
    end

    // the read-side reset: the write side may run on for up to three edges, then it is closed
    // until the third edge after the release
    w_edges_since_rrst_fell++;
    if (w_entering) begin
      w_peer_edges++;
      if (w_peer_edges > PeerEnterEdges) begin
        w_entering = 1'b0;
        w_blocked  = 1'b1;
      end
    end
    if (rrst_n && w_peer_high_edges < PeerLeaveEdges) begin
      w_peer_high_edges++;
    end

    // nothing accepted in reset or right after it; the first edge of each clock is not
    // checked because flops on a derived reset that starts low are cleared only by that edge
    if (wcycles > 1 && (!wrst_n || w_blocked) && wready) begin
      fail("wready_o high during reset");
    end
    if (w_blocked && w_peer_high_edges >= PeerLeaveEdges) begin
      w_blocked = 1'b0;
    end
    if (w_guard > 0) begin
      if (wcycles > 1 && wready) begin
        fail("wready_o high too soon after a reset release");
      end
      w_guard--;
    end
    if (r_out) begin
      w_edges_since_r_out++;
    end else begin
      w_edges_since_r_out = 0;
    end
    if (wcycles > 1 && wready && !w_entering && w_edges_since_r_out < 2) begin
      fail("wready_o high before the read side was seen out of reset");
    end
    // wready is seen here one edge after the edge it rose on
    if (w_up_pending && wcycles > 1 && wready) begin
      w_up_pending = 1'b0;
      ready_delay  = $realtime - 2 * whalf - release_time;
      if (ready_delay > ready_limit) begin
        fail($sformatf("write side ready %0t after reset release", ready_delay));
      end
      if (ready_delay > ready_delay_max) begin
        ready_delay_max = ready_delay;
      end
    end else if (w_up_pending && wrst_n && rrst_n && $realtime - release_time > ready_limit) begin
      fail($sformatf("write side not ready %0t after reset release", $realtime - release_time));
    end

    // full: exactly Depth items held
    if (wrst_n && rrst_n && !w_entering && !w_blocked && !wready && !w_up_pending) begin
      wready_low_run++;
      if (expected.size() == Depth) begin
        full_seen++;
      end
    end else begin
      wready_low_run = 0;
    end

    // transfer; a word taken while the read side is being reset is lost with it
    if (wrst_n && wvalid && wready) begin
      accepted++;
      if (w_entering || !rrst_n) begin
        flushed++;
        lost_in_window++;
      end else begin
        expected.push_back(wdata);
        if (expected.size() > Depth) begin
          fail("more than Depth items accepted");
        end
      end
    end

    if (!wrst_n) begin
      // own reset: idle, then an access in the first cycle after release
      wvalid <= 1'b0;
      if (w_reset_cycles > 1) begin
        w_reset_cycles--;
      end else if (r_edges_since_wrst_fell >= RuleEdges) begin
        wrst_n <= 1'b1;
        wvalid <= 1'b1;
        wdata  <= next_item();
        w_guard = WriteGuardEdges;
        w_up_pending = 1'b1;
        release_time = $realtime;
      end
    end else if (wvalid && !wready) begin
      // hold the offer
    end else if (!rrst_n) begin
      wvalid <= 1'b0;
    end else if (w_saw_rrst) begin
      // an access in the first cycle after the read-side reset ends
      wvalid <= 1'b1;
      wdata  <= next_item();
    end else if (mode == ModeDrain) begin
      wvalid <= 1'b0;
    end else if (mode == ModeFill || chance(write_rate)) begin
      wvalid <= 1'b1;
      wdata  <= next_item();
    end else begin
      wvalid <= 1'b0;
    end
    w_saw_rrst = !rrst_n;
  end

  // read side
  always @(posedge rclk) begin
    rcycles++;
    r_edges_since_wrst_fell++;
    if (!rrst_n) begin
      r_own_high_edges = 0;
    end else if (r_own_high_edges < 2) begin
      r_own_high_edges++;
    end
    if (!wrst_n) begin
      r_peer_high_edges = 0;
    end else if (r_peer_high_edges < PeerLeaveEdges) begin
      r_peer_high_edges++;
    end

    // the write-side reset: the read side may run on for up to three edges, presenting only
    // words written before it, then it is closed until the third edge after the release
    if (r_entering) begin
      r_peer_edges++;
    end

    // first read edge after the write-side reset ends
    if (wrst_n && r_saw_wrst) begin
      r_guard = ReadGuardEdges;
    end

    // nothing presented in reset or right after it
    if (rcycles > 1 && (!rrst_n || r_blocked) && rvalid) begin
      fail("rvalid_o high during reset");
    end
    if (r_guard > 0) begin
      if (rcycles > 1 && rvalid) begin
        fail("rvalid_o high too soon after a reset release");
      end
      r_guard--;
    end

    // a presented word stays until taken
    if (r_hold && r_hold_epoch == reset_epoch) begin
      if (!rvalid || rdata !== r_hold_data) begin
        fail("presented word withdrawn or changed before it was read");
      end
    end
    r_hold = rcycles > 1 && rvalid && !rready && !(r_entering && r_peer_edges >= 2);
    r_hold_data = rdata;
    r_hold_epoch = reset_epoch;

    if (wrst_n && rrst_n && !r_entering && !r_blocked && !rvalid) begin
      rvalid_low_run++;
      if (expected.size() == 0) begin
        empty_seen++;
      end
    end else begin
      rvalid_low_run = 0;
    end

    // transfer
    if (rrst_n && rvalid && rready) begin
      if (expected.size() == 0) begin
        fail($sformatf("word %h read but none was written", rdata));
      end else if (rdata !== expected[0]) begin
        fail($sformatf("read %h, expected %h", rdata, expected[0]));
      end
      void'(expected.pop_front());
      received++;
      last_read_cycle = wcycles;
      if (r_entering) begin
        read_in_window++;
      end
    end

    // words still held when the read side enters the reset are lost
    if (r_entering && r_peer_edges >= PeerEnterEdges) begin
      r_entering = 1'b0;
      r_blocked = 1'b1;
      reset_epoch++;
      flushed += expected.size();
      expected.delete();
    end
    if (r_blocked && r_peer_high_edges >= PeerLeaveEdges) begin
      r_blocked = 1'b0;
    end

    if (!rrst_n) begin
      rready <= 1'b0;
      if (r_reset_cycles > 1) begin
        r_reset_cycles--;
      end else if (w_edges_since_rrst_fell >= RuleEdges) begin
        rrst_n <= 1'b1;
        rready <= 1'b1;
        r_guard = ReadGuardEdges;
        release_time = $realtime;
      end
    end else if (r_saw_wrst) begin
      // an access in the first cycle after the write-side reset ends
      rready <= 1'b1;
    end else if (mode == ModeFill) begin
      rready <= 1'b0;
    end else if (mode == ModeDrain) begin
      rready <= 1'b1;
    end else begin
      rready <= chance(read_rate);
    end
    r_saw_wrst = !wrst_n;
    r_out = r_own_high_edges >= 2 && r_peer_high_edges >= PeerLeaveEdges;
  end

  // a reset assertion starts the other side's entry at once
  always @(negedge wrst_n) begin
    r_entering = 1'b1;
    r_peer_edges = 0;
    r_peer_high_edges = 0;
    r_edges_since_wrst_fell = 0;
    r_out = 1'b0;
  end

  // Half of the resets of each side reach the other side on its third edge, as when the first
  // flop of the peer level goes metastable and settles to its old value. The other side's copy
  // of the cleared pointer must still be reset before the pointer jump comes out of it.
  int unsigned r_late_catches;
  int unsigned w_late_catches;

  always @(negedge wrst_n) begin
    if (chance(50)) begin
      @(posedge rclk);
      #1;
      if (!wrst_n) begin
        u_dut.u_r_peer_level.stage_q[0] = 1'b1;
        r_late_catches++;
      end
    end
  end

  always @(negedge rrst_n) begin
    if (chance(50)) begin
      @(posedge wclk);
      #1;
      if (!rrst_n) begin
        u_dut.u_w_peer_level.stage_q[0] = 1'b1;
        w_late_catches++;
      end
    end
  end

  always @(negedge rrst_n) begin
    w_entering = 1'b1;
    w_peer_edges = 0;
    w_peer_high_edges = 0;
    w_edges_since_rrst_fell = 0;
    r_own_high_edges = 0;
    r_out = 1'b0;
    reset_epoch++;
    flushed += expected.size();
    expected.delete();
  end

  // asynchronous reset assertion at an odd time, off every clock edge
  // the delays below are odd, so never zero
  /* verilator lint_off ZERODLY */
  task automatic reset_side(input bit write_side);
    if (write_side) begin
      @(posedge wclk);
      #(2 * $urandom_range(0, whalf - 1) + 1);
      wrst_n = 1'b0;
      w_reset_cycles = $urandom_range(2, 12);
    end else begin
      @(posedge rclk);
      #(2 * $urandom_range(0, rhalf - 1) + 1);
      rrst_n = 1'b0;
      r_reset_cycles = $urandom_range(2, 12);
    end
    wait (wrst_n && rrst_n);
    resets_done++;
  endtask
  /* verilator lint_on ZERODLY */

  function automatic void set_limit();
    ready_limit = real'(OwnCyclesMax * 2 * whalf + PeerCyclesMax * 2 * rhalf);
  endfunction

  // a pulse on the slow side shorter than one period of the fast side, off every edge; the
  // fast side has its three edges before the slow side's second edge after the release
  /* verilator lint_off ZERODLY */
  task automatic pulse_side(input bit write_side);
    int unsigned width;
    int unsigned own_edges;
    if (write_side) begin
      width = 2 * $urandom_range(1, rhalf - 2) + 1;
      @(posedge rclk);
      #(2 * $urandom_range(0, rhalf - width / 2 - 1) + 1);
      wrst_n = 1'b0;
      #(width);
      wrst_n = 1'b1;
      w_guard = WriteGuardEdges;
      w_up_pending = 1'b1;
      release_time = $realtime;
      repeat (2) @(posedge wclk);
      if (r_edges_since_wrst_fell < RuleEdges) begin
        fail("short write-side pulse outside the integration rule");
      end
    end else begin
      width = 2 * $urandom_range(1, whalf - 2) + 1;
      @(posedge wclk);
      #(2 * $urandom_range(0, whalf - width / 2 - 1) + 1);
      rrst_n = 1'b0;
      #(width);
      rrst_n = 1'b1;
      r_guard = ReadGuardEdges;
      w_up_pending = 1'b1;
      release_time = $realtime;
      repeat (2) @(posedge rclk);
      if (w_edges_since_rrst_fell < RuleEdges) begin
        fail("short read-side pulse outside the integration rule");
      end
    end
    resets_done++;
  endtask
  /* verilator lint_on ZERODLY */

  // one side reset while words are in flight and both sides are busy, then every word
  // written after both sides are up must come through once and in order
  task automatic reset_in_flight(input bit write_side, input bit short_pulse);
    int unsigned received_before;
    mode = ModeFill;
    wait (expected.size() >= Depth / 2);
    mode = ModeRandom;
    write_rate = 90;
    read_rate = 60;
    repeat ($urandom_range(0, 3)) @(posedge rclk);
    if (short_pulse) begin
      pulse_side(write_side);
    end else begin
      reset_side(write_side);
    end
    received_before = received;
    run_random(300);
    fill_and_drain();
    if (received - received_before < 300) begin
      fail("too few words after the reset");
    end
  endtask

  // slow side 7 to 10 times the period of the fast side
  task automatic set_ratio(input bit write_fast);
    int unsigned fast;
    fast = 2 * $urandom_range(525, 700);
    if (write_fast) begin
      whalf = fast;
      rhalf = 2 * $urandom_range(7 * fast / 2, 10 * fast / 2);
    end else begin
      rhalf = fast;
      whalf = 2 * $urandom_range(7 * fast / 2, 10 * fast / 2);
    end
    set_limit();
    $display("tb_afifo: write period %0d ps, read period %0d ps", 2 * whalf, 2 * rhalf);
  endtask

  task automatic run_random(input int unsigned items);
    int unsigned target;
    target = received + items;
    mode   = ModeRandom;
    while (received < target) begin
      write_rate = 10 * $urandom_range(1, 10);
      read_rate  = 10 * $urandom_range(1, 10);
      repeat ($urandom_range(50, 400)) @(posedge wclk);
    end
  endtask

  // reader stalled until the writer stops getting in, then all of it drained
  task automatic fill_and_drain();
    mode = ModeFill;
    wait (wready_low_run >= SettleCycles);
    if (expected.size() != Depth) begin
      fail($sformatf("full after %0d words, expected %0d", expected.size(), Depth));
    end
    mode = ModeDrain;
    wait (rvalid_low_run >= SettleCycles);
    if (expected.size() != 0) begin
      fail($sformatf("%0d words never presented", expected.size()));
    end
    mode = ModeRandom;
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("SEED=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));

    whalf = 2 * $urandom_range(525, 2250);
    rhalf = 2 * $urandom_range(525, 2250);
    set_limit();
    $display("tb_afifo: seed %0d, write period %0d ps, read period %0d ps", seed, 2 * whalf,
             2 * rhalf);

    wclk = 1'b0;
    rclk = 1'b0;
    wrst_n = 1'b1;
    rrst_n = 1'b1;
    wvalid = 1'b0;
    rready = 1'b0;
    wdata = '0;
    mode = ModeRandom;
    write_rate = 50;
    read_rate = 50;
    generated = 0;
    accepted = 0;
    received = 0;
    flushed = 0;
    full_seen = 0;
    empty_seen = 0;
    resets_done = 0;
    wcycles = 0;
    rcycles = 0;
    last_read_cycle = 0;
    wready_low_run = 0;
    rvalid_low_run = 0;
    w_reset_cycles = $urandom_range(2, 6);
    r_reset_cycles = $urandom_range(2, 6);
    w_guard = 0;
    r_guard = 0;
    w_saw_rrst = 1'b1;
    r_saw_wrst = 1'b1;
    r_own_high_edges = 0;
    r_peer_high_edges = 0;
    r_peer_edges = 0;
    r_entering = 1'b0;
    r_blocked = 1'b0;
    w_peer_edges = 0;
    w_entering = 1'b0;
    w_blocked = 1'b0;
    w_peer_high_edges = 0;
    read_in_window = 0;
    lost_in_window = 0;
    r_late_catches = 0;
    w_late_catches = 0;
    w_edges_since_rrst_fell = 0;
    r_edges_since_wrst_fell = 0;
    r_out = 1'b0;
    w_edges_since_r_out = 0;
    w_up_pending = 1'b0;
    release_time = 0;
    ready_delay_max = 0;
    reset_epoch = 0;
    r_hold = 1'b0;
    r_hold_epoch = 0;
    r_hold_data = '0;

    // half periods are at least 1050 ps, so no delay below is zero
    /* verilator lint_off ZERODLY */
    fork
      begin
        #(2 * $urandom_range(1, whalf));
        forever #(whalf) wclk = ~wclk;
      end
      begin
        #(2 * $urandom_range(1, rhalf));
        forever #(rhalf) rclk = ~rclk;
      end
    join_none
    /* verilator lint_on ZERODLY */

    // power-on reset with an edge, before the first clock edge
    #1;
    wrst_n = 1'b0;
    rrst_n = 1'b0;

    wait (wrst_n && rrst_n);
    fill_and_drain();

    // each side reset alone in mid-traffic, alternating
    for (int unsigned round = 0; round < NumRounds; round++) begin
      run_random(ItemsPerRound);
      reset_side(round % 2 == 0);
      run_random(100);
      fill_and_drain();
    end
    run_random(ItemsPerRound);

    // a reset of either side in mid-flight in both clock ratios: a short pulse of the slow
    // side, and a longer reset of each side
    for (int ratio = 0; ratio < 2; ratio++) begin
      set_ratio(ratio == 0);
      run_random(200);
      reset_in_flight(ratio != 0, 1'b1);
      reset_in_flight(ratio != 0, 1'b0);
      reset_in_flight(ratio == 0, 1'b0);
    end
    run_random(ItemsPerRound);

    // final drain and accounting
    mode = ModeDrain;
    wait (rvalid_low_run >= SettleCycles && !wvalid);
    if (expected.size() != 0) begin
      fail($sformatf("%0d words left at the end", expected.size()));
    end
    if (accepted != received + flushed) begin
      fail($sformatf("accepted %0d, read %0d, lost in reset %0d", accepted, received, flushed));
    end
    if (full_seen == 0 || empty_seen == 0) begin
      fail("full or empty never reached");
    end
    if (resets_done != NumRounds + 6) begin
      fail("not every reset was applied");
    end
    if (r_late_catches == 0) begin
      fail("no write-side reset reached the read side on its third edge");
    end
    if (w_late_catches == 0) begin
      fail("no read-side reset reached the write side on its third edge");
    end

    $display("tb_afifo: %0d written, %0d read, %0d lost in %0d resets, full %0d, empty %0d cycles",
             accepted, received, flushed, resets_done, full_seen, empty_seen);
    $display("tb_afifo: %0d words read and %0d taken but lost while the other side entered reset",
             read_in_window, lost_in_window);
    $display("tb_afifo: %0d write-side resets reached the read side on its third edge",
             r_late_catches);
    $display("tb_afifo: %0d read-side resets reached the write side on its third edge",
             w_late_catches);
    $display("tb_afifo: reset release to write ready at most %0t ps, limit %0t ps",
             ready_delay_max, ready_limit);
    $display("PASS tb_afifo");
    $finish;
  end

endmodule

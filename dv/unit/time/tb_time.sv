module tb_time;

  import ppn_pkg::*;

  localparam ppn_cfg_t Cfg = PpnDefaultCfg;
  localparam int unsigned NumInst = 5;
  localparam int unsigned Ids[NumInst] = '{0, 1, 6, 9, 15};
  localparam int unsigned WatchdogCycles = 60_000;
  localparam int unsigned SyncWords = 2;
  localparam logic [TileIdW-1:0] MasterId = TileIdW'(Cfg.time_master);

  logic clk;
  logic rst_n;
  ppn_ctl_t ctl;
  logic [TickW-1:0] cycle_last;
  ppn_sync_rx_t sync_rx[NumInst];
  logic timed_ok[NumInst];
  ppn_sync_cmd_t sync_cmd[NumInst];
  ppn_time_t time_q[NumInst];
  logic time_valid[NumInst];
  logic fail_silent[NumInst];
  logic sync_mismatch[NumInst];

  for (genvar g = 0; g < NumInst; g++) begin : g_tile
    ppn_time #(
        .Cfg   (Cfg),
        .TileId(Ids[g])
    ) u_time (
        .clk_i          (clk),
        .rst_ni         (rst_n),
        .ctl_i          (ctl),
        .cycle_last_i   (cycle_last),
        .sync_rx_i      (sync_rx[g]),
        .timed_ok_i     (timed_ok[g]),
        .sync_cmd_o     (sync_cmd[g]),
        .time_o         (time_q[g]),
        .time_valid_o   (time_valid[g]),
        .fail_silent_o  (fail_silent[g]),
        .sync_mismatch_o(sync_mismatch[g])
    );
  end

  // testbench state
  int unsigned seed;
  longint unsigned period;
  int unsigned checks;

  typedef struct {
    longint unsigned due;
    int unsigned inst;
    ppn_sync_rx_t msg;
  } delivery_t;

  delivery_t pending[$];

  // reference time, counted by the testbench alone
  longint unsigned ref_epoch;
  bit ref_running;
  longint unsigned ref_tick;
  longint unsigned ref_cycle;
  int unsigned len0;
  int unsigned len1;
  int unsigned switch_cycle;

  // per receiver expectations
  bit synced[NumInst];
  longint unsigned synced_from[NumInst];
  bit expect_fail[NumInst];
  bit skip_compare[NumInst];
  bit lost[NumInst];
  bit corrupt[NumInst];
  int unsigned wrap_sync[NumInst];
  int unsigned fixed_hops;
  longint unsigned valid_due[NumInst];
  int unsigned mismatch_due[NumInst][$];
  bit late_epoch[NumInst];
  bit drop_startup[NumInst];
  bit set_on_sync[NumInst];

  // syncs from tiles other than the master
  bit foreign_cycle;
  int unsigned foreign_sent;
  int unsigned foreign_seen;

  task automatic fail(input string msg);
    $display("FAIL tb_time: %s (period %0d)", msg, period);
    $fatal(1, "tb_time failed");
  endtask

  function automatic int unsigned sync_delay(int unsigned hops, int unsigned words);
    return 3 + 2 * (hops + 1) + (words + 2 - 1) + 3;
  endfunction

  function automatic int inst_of(int unsigned tile);
    for (int i = 0; i < NumInst; i++) begin
      if (Ids[i] == tile) return i;
    end
    return -1;
  endfunction

  // clock and watchdog
  initial begin
    clk = 1'b0;
    forever begin
      #5 clk = ~clk;
    end
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    fail("watchdog expired");
  end

  // network model: a sync reaches its receiver on the formula's publish tick
  task automatic send_sync(input int unsigned inst, input bit startup, input logic [63:0] word0,
                           input logic [63:0] word1, input int unsigned extra);
    delivery_t   d;
    int unsigned hops;
    hops = (fixed_hops != 0) ? fixed_hops : 1 + $urandom % 12;
    d.inst = inst;
    d.due = period + sync_delay(hops, SyncWords) + extra;
    d.msg = '0;
    d.msg.valid = 1'b1;
    d.msg.startup = startup;
    d.msg.src = MasterId;
    d.msg.hops = 4'(hops);
    d.msg.words = WordsW'(SyncWords);
    d.msg.word0 = word0;
    // a corrupt start-up sync whose epoch is one tick after its own publish tick
    if (startup && late_epoch[inst]) begin
      d.msg.word0 = word1 - 64'(sync_delay(hops, SyncWords)) - 64'd1;
    end
    d.msg.word1 = word1;
    pending.push_back(d);
  endtask

  // the same message from a random tile other than the master, which every receiver must ignore
  task automatic send_foreign(input int unsigned inst, input bit startup, input logic [63:0] word0,
                              input logic [63:0] word1, input int unsigned hops);
    delivery_t d;
    d.inst = inst;
    d.due = period + sync_delay(hops, SyncWords);
    d.msg = '0;
    d.msg.valid = 1'b1;
    d.msg.startup = startup;
    d.msg.src = TileIdW'((Cfg.time_master + 1 + $urandom % (num_tiles(Cfg) - 1)) % num_tiles(Cfg));
    d.msg.hops = 4'(hops);
    d.msg.words = WordsW'(SyncWords);
    d.msg.word0 = word0;
    d.msg.word1 = word1;
    pending.push_back(d);
    foreign_sent++;
  endtask

  function automatic int unsigned last_of_cycle(longint unsigned cycle);
    return (cycle < switch_cycle) ? len0 - 1 : len1 - 1;
  endfunction

  // one period: sample outputs after the edge, check, drive the next inputs
  int unsigned sync_seen;
  longint unsigned start_period;

  task automatic step();
    @(negedge clk);
    period++;

    // reference tick and cycle for this period
    if (ref_running) begin
      if (ref_tick == last_of_cycle(ref_cycle)) begin
        ref_tick = 0;
        ref_cycle++;
      end else begin
        ref_tick++;
      end
    end else if (ref_epoch != 0 && period == ref_epoch) begin
      ref_running = 1'b1;
      ref_tick = 0;
      ref_cycle = 0;
    end
    cycle_last = TickW'(ref_running ? last_of_cycle(ref_cycle) : len0 - 1);

    // the master counts from zero at reset
    checks++;
    if (time_q[0].now != period) fail($sformatf("master now %0d", time_q[0].now));
    if (!time_valid[0] || fail_silent[0]) fail("master time not valid");

    for (int i = 0; i < NumInst; i++) begin
      bool_checks(i);
      mismatch_checks(i);
    end

    // master start-up sync commands
    if (sync_cmd[0].valid) begin
      int unsigned expected_dst;
      int inst;
      expected_dst = sync_seen + 1;
      if (period != start_period + 1 + sync_seen * Cfg.sync_spacing) begin
        fail("start-up sync command off its tick");
      end
      if (sync_cmd[0].dst != TileIdW'(expected_dst)) begin
        fail($sformatf("start-up sync to %0d, expected %0d", sync_cmd[0].dst, expected_dst));
      end
      if (sync_cmd[0].epoch != start_period + Cfg.start_lead) fail("start-up sync epoch");
      inst = inst_of(sync_cmd[0].dst);
      if (inst > 0 && !drop_startup[inst]) begin
        send_sync(inst, 1'b1, time_q[0].now, sync_cmd[0].epoch, 0);
        if (!synced[inst]) valid_due[inst] = pending[$].due + 2;
      end
      sync_seen++;
      checks++;
    end
    for (int i = 1; i < NumInst; i++) begin
      if (sync_cmd[i].valid) fail("sync command from a receiver");
    end

    // publish due syncs
    for (int i = 0; i < NumInst; i++) begin
      sync_rx[i] = '0;
    end
    for (int q = pending.size() - 1; q >= 0; q--) begin
      if (pending[q].due == period) begin
        if (sync_rx[pending[q].inst].valid) fail("two syncs published on one tick");
        if (pending[q].msg.src != MasterId) foreign_seen++;
        sync_rx[pending[q].inst] = pending[q].msg;
        pending.delete(q);
      end
    end
  endtask

  // per-instance checks against the reference
  task automatic bool_checks(input int i);
    if (valid_due[i] != 0 && period == valid_due[i]) begin
      if (!time_valid[i] || time_q[i].now != time_q[0].now) begin
        fail($sformatf("tile %0d not synced two ticks after publication", Ids[i]));
      end
      // a late-started tile is compared in full from the tick its resync takes effect
      if (set_on_sync[i]) begin
        set_on_sync[i] = 1'b0;
        skip_compare[i] = 1'b0;
        lost[i] = 1'b0;
      end
      synced[i] = 1'b1;
      synced_from[i] = period;
      valid_due[i] = 0;
    end else if (valid_due[i] != 0 && !synced[i] && time_valid[i]) begin
      fail($sformatf("tile %0d valid before its sync", Ids[i]));
    end
    if (skip_compare[i]) begin
      return;
    end
    if (time_q[i].running != ref_running) begin
      fail($sformatf("tile %0d running %0d", Ids[i], time_q[i].running));
    end
    if (ref_running && (time_q[i].tick != ref_tick || time_q[i].cycle != ref_cycle)) begin
      fail($sformatf(
           "tile %0d at %0d/%0d, expected %0d/%0d",
           Ids[i],
           time_q[i].cycle,
           time_q[i].tick,
           ref_cycle,
           ref_tick
           ));
    end
    if (time_q[i].boundary != (ref_running && ref_tick == 0)) begin
      fail($sformatf("tile %0d boundary", Ids[i]));
    end
    if (i > 0 && synced[i] && period >= synced_from[i]) begin
      if (time_q[i].now != time_q[0].now) begin
        fail($sformatf("tile %0d now %0d, master %0d", Ids[i], time_q[i].now, time_q[0].now));
      end
      if (!time_valid[i] && !lost[i]) fail($sformatf("tile %0d time not valid", Ids[i]));
    end
    if (fail_silent[i] != expect_fail[i]) begin
      fail($sformatf("tile %0d fail-silent %0d", Ids[i], fail_silent[i]));
    end
    checks++;
  endtask

  task automatic mismatch_checks(input int i);
    if (sync_mismatch[i]) begin
      if (mismatch_due[i].size() == 0 || mismatch_due[i][0] != period) begin
        fail($sformatf("tile %0d unexpected sync mismatch", Ids[i]));
      end
      void'(mismatch_due[i].pop_front());
    end else if (mismatch_due[i].size() != 0 && mismatch_due[i][0] < period) begin
      fail($sformatf("tile %0d missed sync mismatch", Ids[i]));
    end
    checks++;
  endtask

  // the start is driven in this period and takes effect on the next
  task automatic start_network();
    sync_seen = 0;
    start_period = period;
    ctl.start = 1'b1;
    ref_epoch = start_period + Cfg.start_lead;
    ref_running = 1'b0;
    ref_tick = 0;
    ref_cycle = 0;
    step();
    ctl.start = 1'b0;
  endtask

  task automatic run_until(input longint unsigned last_period);
    while (period < last_period) step();
  endtask

  // per-cycle syncs of one schedule cycle from the master at the given ticks
  task automatic run_cycle(input int unsigned extra[NumInst], input bit ok_pulse[NumInst],
                           input bit wrong[NumInst]);
    int unsigned instant[NumInst];
    for (int i = 1; i < NumInst; i++) begin
      case (wrap_sync[i])
        1: instant[i] = last_of_cycle(ref_cycle + 1) - 1 - sync_delay(fixed_hops, SyncWords);
        2: instant[i] = last_of_cycle(ref_cycle + 1) - 12;
        default: instant[i] = 4 + 9 * i;
      endcase
    end
    // wait for tick 0
    while (!(ref_running && ref_tick == last_of_cycle(ref_cycle))) step();
    for (int t = 0; t <= int'(last_of_cycle(ref_cycle + 1)); t++) begin
      step();
      for (int i = 1; i < NumInst; i++) begin
        timed_ok[i] = 1'b0;
        if (ref_tick == instant[i]) begin
          if (corrupt[i]) begin
            send_sync(i, 1'b0, time_q[0].now + 64'd77, {
                      time_q[0].cycle + CycleW'(1000), time_q[0].tick + TickW'(5)}, extra[i]);
          end else begin
            send_sync(i, 1'b0, time_q[0].now, {time_q[0].cycle, time_q[0].tick}, extra[i]);
          end
          if (extra[i] != 0 || wrong[i]) begin
            mismatch_due[i].push_back(int'(pending[$].due + 2));
          end
          if (set_on_sync[i]) begin
            valid_due[i] = pending[$].due + 2;
          end
        end
        // taken as a check, this sync would mismatch and lose the tile its time
        if (foreign_cycle && ref_tick == instant[i] + 40) begin
          send_foreign(i, 1'b0, time_q[0].now + 64'd77, {
                       time_q[0].cycle + CycleW'(3), time_q[0].tick + TickW'(9)}, 1 + $urandom % 12);
        end
        if (ok_pulse[i] && ref_tick == instant[i] + 50) begin
          timed_ok[i] = 1'b1;
        end
      end
    end
  endtask

  int unsigned no_extra[NumInst];
  bit no_ok[NumInst];

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_time: seed %0d", seed);

    period = 0;
    checks = 0;
    ref_epoch = 0;
    ref_running = 1'b0;
    ref_tick = 0;
    ref_cycle = 0;
    len0 = 100 + $urandom % 100;
    len1 = 100 + $urandom % 100;
    switch_cycle = 3;
    ctl = '0;
    fixed_hops = 0;
    foreign_cycle = 1'b0;
    foreign_sent = 0;
    foreign_seen = 0;
    cycle_last = TickW'(len0 - 1);
    for (int i = 0; i < NumInst; i++) begin
      sync_rx[i] = '0;
      timed_ok[i] = 1'b0;
      synced[i] = 1'b0;
      expect_fail[i] = 1'b0;
      skip_compare[i] = 1'b0;
      lost[i] = 1'b0;
      corrupt[i] = 1'b0;
      wrap_sync[i] = 0;
      valid_due[i] = 0;
      late_epoch[i] = 1'b0;
      drop_startup[i] = 1'b0;
      set_on_sync[i] = 1'b0;
      no_extra[i] = 0;
      no_ok[i] = 1'b0;
    end

    // reset, with the clock running
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // receivers are not valid before their sync
    for (int i = 1; i < NumInst; i++) begin
      if (time_valid[i]) fail("receiver valid before sync");
    end

    // start: epoch, start-up syncs, cycle 0 everywhere at the epoch
    run_until(10 + $urandom % 50);
    start_network();
    run_until(ref_epoch + 2);
    for (int i = 1; i < NumInst; i++) begin
      if (!synced[i]) fail($sformatf("tile %0d never synced", Ids[i]));
    end
    if (sync_seen != num_tiles(Cfg) - 1) fail("wrong number of start-up syncs");

    // steady cycles over both cycle lengths with good syncs
    for (int c = 0; c < 5; c++) run_cycle(no_extra, no_ok, no_ok);

    // late syncs: tile 1 alone goes fail-silent at the cycle end, tile 2 has a good arrival
    begin
      int unsigned extra[NumInst];
      bit ok_pulse[NumInst];
      extra = no_extra;
      ok_pulse = no_ok;
      extra[1] = 1;
      extra[2] = 2;
      ok_pulse[2] = 1'b1;
      run_cycle(extra, ok_pulse, no_ok);
    end
    expect_fail[1] = 1'b1;
    lost[1] = 1'b1;
    run_cycle(no_extra, no_ok, no_ok);
    if (time_valid[1]) fail("lost time left the time valid");

    // a corrupt sync taken on a resync gives tile 9 a wrong time, tick and cycle
    skip_compare[3] = 1'b1;
    ctl.resync[Ids[3]] = 1'b1;
    step();
    ctl.resync = '0;
    corrupt[3] = 1'b1;
    run_cycle(no_extra, no_ok, no_ok);
    corrupt[3] = 1'b0;
    run_until(period + 60);
    if (time_q[3].now == time_q[0].now || time_q[3].tick == time_q[0].tick) begin
      fail("corrupt sync did not set the time");
    end

    // the next good sync mismatches and the tile goes fail-silent at its own cycle end
    begin
      bit wrong[NumInst];
      wrong = no_ok;
      wrong[3] = 1'b1;
      run_cycle(no_extra, no_ok, wrong);
    end
    run_until(period + 10);
    if (!fail_silent[3] || time_valid[3]) fail("tile with a wrong time is not fail-silent");
    lost[3] = 1'b1;

    // resync: the next sync sets time, tick and cycle, fail-silent clears at the boundary after;
    // the sync to tile 1 is sent 12 ticks before the cycle end, so it is published in the next
    // cycle, and the one to tile 9 is published so that its position wraps on the set itself
    ctl.resync[Ids[1]] = 1'b1;
    ctl.resync[Ids[3]] = 1'b1;
    step();
    ctl.resync   = '0;
    fixed_hops   = 1 + $urandom % 12;
    wrap_sync[1] = 2;
    wrap_sync[3] = 1;
    run_cycle(no_extra, no_ok, no_ok);
    wrap_sync[1] = 0;
    wrap_sync[3] = 0;
    fixed_hops = 0;
    skip_compare[3] = 1'b0;
    expect_fail[3] = 1'b0;
    lost[3] = 1'b0;

    // the sync to tile 1 crossed the boundary, so it rejoins one cycle later
    run_cycle(no_extra, no_ok, no_ok);
    expect_fail[1] = 1'b0;
    lost[1] = 1'b0;
    for (int c = 0; c < 3; c++) run_cycle(no_extra, no_ok, no_ok);
    for (int i = 1; i < NumInst; i++) begin
      if (!time_valid[i]) fail($sformatf("tile %0d not valid after resync", Ids[i]));
    end

    // restart with a start-up sync to tile 15 that leaves it no time before the epoch
    late_epoch[4] = 1'b1;
    skip_compare[4] = 1'b1;
    lost[4] = 1'b1;
    start_network();
    run_until(ref_epoch + 60);
    if (time_valid[4]) fail("tile synced after its epoch had passed");
    if (time_q[4].running) fail("tile started after its epoch had passed");
    for (int i = 1; i < 4; i++) begin
      if (!time_valid[i] || !time_q[i].running)
        fail($sformatf("tile %0d lost the restart", Ids[i]));
    end
    for (int c = 0; c < 2; c++) run_cycle(no_extra, no_ok, no_ok);

    // late start: restart with tile 15's epoch past and tile 6's start-up sync lost, then resync
    // both; the per-cycle sync each takes sets now, tick, cycle and running
    drop_startup[2] = 1'b1;
    skip_compare[2] = 1'b1;
    lost[2] = 1'b1;
    start_network();
    run_until(ref_epoch + 60);
    if (time_valid[4] || time_q[4].running) fail("tile 15 started after its epoch had passed");
    if (time_q[2].running) fail("tile 6 started without its start-up sync");
    for (int c = 0; c < 2; c++) run_cycle(no_extra, no_ok, no_ok);
    if (time_valid[4] || time_q[4].running || time_q[2].running) begin
      fail("late tile started without a resync");
    end
    // a sync still in flight would be taken by the resync before the testbench expects it
    while (pending.size() != 0) step();
    repeat (3) step();
    ctl.resync[Ids[2]] = 1'b1;
    ctl.resync[Ids[4]] = 1'b1;
    step();
    ctl.resync = '0;
    synced[4] = 1'b0;
    set_on_sync[2] = 1'b1;
    set_on_sync[4] = 1'b1;
    run_cycle(no_extra, no_ok, no_ok);
    run_until(period + 60);
    if (set_on_sync[2] || set_on_sync[4]) fail("resync of a late tile never took effect");
    for (int i = 1; i < NumInst; i++) begin
      if (!time_valid[i] || !time_q[i].running) fail($sformatf("tile %0d not running", Ids[i]));
    end

    // a start-up sync after the resync finds tile 6, still armed before it, disarmed; taken, it
    // would move now
    late_epoch[4] = 1'b0;
    drop_startup[2] = 1'b0;
    send_sync(2, 1'b1, time_q[0].now + 64'd500, time_q[0].now + 64'd900, 0);
    for (int c = 0; c < 3; c++) run_cycle(no_extra, no_ok, no_ok);

    // syncs from other tiles: start-up syncs to armed tiles ahead of the master's, whose epoch
    // would start cycle 0 early, with tile 6 also losing the master's and left unstarted
    drop_startup[2] = 1'b1;
    skip_compare[2] = 1'b1;
    lost[2] = 1'b1;
    start_network();
    for (int i = 2; i < NumInst; i++) begin
      send_foreign(i, 1'b1, time_q[0].now + 64'd500, time_q[0].now + 64'd600, 1);
    end
    run_until(ref_epoch + 60);
    if (foreign_seen != NumInst - 2) fail("start-up syncs from other tiles not published");
    if (time_q[2].running) fail("tile 6 started on a start-up sync from another tile");
    for (int i = 1; i < NumInst; i++) begin
      if (i != 2 && (!time_valid[i] || !time_q[i].running)) begin
        fail($sformatf("tile %0d lost the restart to a sync from another tile", Ids[i]));
      end
    end

    // wrong per-cycle syncs from other tiles while running, with no good arrival to vouch
    foreign_cycle = 1'b1;
    for (int c = 0; c < 2; c++) run_cycle(no_extra, no_ok, no_ok);
    foreign_cycle = 1'b0;
    while (pending.size() != 0) step();
    repeat (3) step();
    for (int i = 1; i < NumInst; i++) begin
      if (i != 2 && (fail_silent[i] || !time_valid[i])) begin
        fail($sformatf("tile %0d lost time to syncs from other tiles", Ids[i]));
      end
    end
    if (time_q[2].running) fail("tile 6 started on a per-cycle sync from another tile");

    // resync of every receiver, and a wrong sync from another tile published ahead of the
    // master's; tile 6 must start on the master's sync alone
    ctl.resync[Ids[1]] = 1'b1;
    ctl.resync[Ids[2]] = 1'b1;
    ctl.resync[Ids[3]] = 1'b1;
    ctl.resync[Ids[4]] = 1'b1;
    step();
    ctl.resync = '0;
    for (int i = 1; i < NumInst; i++) begin
      send_foreign(i, 1'b0, time_q[0].now + 64'd300, {
                   time_q[0].cycle + CycleW'(7), time_q[0].tick + TickW'(11)}, 1);
    end
    while (pending.size() != 0) step();
    repeat (3) step();
    if (time_q[2].running) fail("tile 6 resynced from another tile");
    set_on_sync[2] = 1'b1;
    run_cycle(no_extra, no_ok, no_ok);
    run_until(period + 60);
    if (set_on_sync[2]) fail("resync of tile 6 never took effect");
    for (int c = 0; c < 2; c++) run_cycle(no_extra, no_ok, no_ok);
    for (int i = 1; i < NumInst; i++) begin
      if (!time_valid[i] || !time_q[i].running || fail_silent[i]) begin
        fail($sformatf("tile %0d not running after the syncs from other tiles", Ids[i]));
      end
    end
    if (foreign_seen != foreign_sent || foreign_sent != 4 * NumInst - 5) begin
      fail($sformatf("%0d of %0d syncs from other tiles published", foreign_seen, foreign_sent));
    end

    $display("tb_time: %0d checks, %0d syncs from other tiles, cycle lengths %0d and %0d", checks,
             foreign_seen, len0, len1);
    $display("PASS tb_time");
    $finish;
  end

endmodule

// failsilent_rejoin: a tile that loses time goes fail-silent and rejoins after RESYNC

localparam logic [31:0] TileMonFailCount = 32'h5114;
localparam int unsigned TileIrqTimeLost = 3;

// per-cycle sync, word 0 checked against the latency formula, then resync three ticks after the write
localparam int ResyncLatency = 3;
localparam int ResyncSettle = 2;

// flits seen at one tile's NI output and guardian output, timed as global time
bit     silent_watch_on;
bit     silent_count_on;
longint silent_ni_be_tails [N];
longint silent_guard_be_flits [N];
longint silent_guard_tt   [N] [$];
longint silent_guard_be   [N] [$];
longint silent_ni_tt_head [N] [$];
longint silent_ni_be_tail [N] [$];

// status edges of each tile, as global time
longint silent_fs_rise [N] [$];
longint silent_fs_fall [N] [$];
longint silent_tv_rise [N] [$];
longint silent_tv_fall [N] [$];

initial begin
  silent_watch_on = 0;
  silent_count_on = 0;
end

function automatic void silent_clear();
  for (int t = 0; t < N; t++) begin
    silent_guard_tt[t].delete();
    silent_guard_be[t].delete();
    silent_ni_tt_head[t].delete();
    silent_ni_be_tail[t].delete();
    silent_fs_rise[t].delete();
    silent_fs_fall[t].delete();
    silent_tv_rise[t].delete();
    silent_tv_fall[t].delete();
    silent_ni_be_tails[t] = 0;
    silent_guard_be_flits[t] = 0;
  end
endfunction

for (genvar t = 0; t < N; t++) begin : gen_silent_watch
  ppn_flit_t guard_seen;
  ppn_flit_t ni_seen;
  logic fail_silent_last;
  logic time_valid_last;

  assign guard_seen = dut.gen_tile[t].u_tile.guard_flit;
  assign ni_seen = dut.gen_tile[t].u_tile.ni_flit;

  always @(posedge clk_noc) begin
    longint now;
    if (silent_count_on && rst_noc_n === 1'b1) begin
      if (ni_seen.valid === 1'b1 && ni_seen.cls == ClassBe && ni_seen.tail) silent_ni_be_tails[t]++;
      if (guard_seen.valid === 1'b1 && guard_seen.cls == ClassBe) silent_guard_be_flits[t]++;
    end
    if (silent_watch_on && rst_noc_n === 1'b1 && scoreboard.timeline != null) begin
      now = scoreboard.now_of(noc_cycle) + SampleOffset;
      if (guard_seen.valid === 1'b1) begin
        if (guard_seen.cls == ClassTt) silent_guard_tt[t].push_back(now);
        else silent_guard_be[t].push_back(now);
      end
      if (ni_seen.valid === 1'b1) begin
        if (ni_seen.cls == ClassTt && ni_seen.head) silent_ni_tt_head[t].push_back(now);
        if (ni_seen.cls == ClassBe && ni_seen.tail) silent_ni_be_tail[t].push_back(now);
      end
      if (dut.tile_stat[t].fail_silent === 1'b1 && fail_silent_last === 1'b0) silent_fs_rise[t].push_back(now);
      if (dut.tile_stat[t].fail_silent === 1'b0 && fail_silent_last === 1'b1) silent_fs_fall[t].push_back(now);
      if (dut.tile_stat[t].time_valid === 1'b1 && time_valid_last === 1'b0) silent_tv_rise[t].push_back(now);
      if (dut.tile_stat[t].time_valid === 1'b0 && time_valid_last === 1'b1) silent_tv_fall[t].push_back(now);
    end
    fail_silent_last = dut.tile_stat[t].fail_silent;
    time_valid_last = dut.tile_stat[t].time_valid;
  end
end

function automatic int silent_count_in(longint times[$], longint from_now, longint to_now);
  int count = 0;
  foreach (times[i]) if (times[i] >= from_now && times[i] < to_now) count++;
  return count;
endfunction

// exactly one edge, and inside the window the specification gives plus the status lag
function automatic void silent_edge(longint times[$], longint from_now, longint to_now, longint expected, string what);
  int count = silent_count_in(times, from_now, to_now);
  longint seen = -1;
  foreach (times[i]) if (times[i] >= from_now && times[i] < to_now) seen = times[i];
  if (count != 1) fail($sformatf("%s: %0d edges from %0d to %0d, one expected", what, count, from_now, to_now));
  else if (seen < expected || seen > expected + BoundaryLag)
    fail($sformatf("%s at %0d, %0d to %0d expected", what, seen, expected, expected + BoundaryLag));
endfunction

// A BE packet that the guardian must block. It goes into no expectation of the BE generator, so an arrival of it
// anywhere fails there as a packet that was never sent.
task automatic be_send_lost(int src, int dst, int vc, int words);
  logic [63:0] beats[$];
  tb_axi_txn txn;
  int serial = be.serial_next[src]++;
  be.packet_beats(src, dst, vc, words, serial, beats);
  axi[src].write_burst(AxiBeTx, beats, AxiBurstIncr, txn);
  if (txn.lost || txn.resp[0] != AxiRespOkay)
    fail($sformatf("be %0d->%0d: BE_TX write of the blocked packet ended with %0d", src, dst, txn.resp[0]));
endtask

// Every scheduled message of the cycles from first to last leaves its eject link once, its tail on the model's
// delivery tick less the publish lead. Messages to the delayed tile in the delayed cycle come one tick late, and
// messages from the silent tile in its silent cycles never come.
function automatic void silent_eject_check(tb_image image, longint first, longint last, int tile, longint delayed,
                                           longint silent_from, longint silent_to, output int matched,
                                           output int absent);
  tb_timeline timeline = scoreboard.timeline;
  matched = 0;
  absent = 0;
  for (longint c = first; c <= last; c++) begin
    int mode = timeline.mode_of(c);
    longint start = timeline.cycle_start(c);
    foreach (image.msgs[mode][i]) begin
      tb_msg_t msg = image.msgs[mode][i];
      bit silent = msg.src == tile && c >= silent_from && c < silent_to;
      longint due = start + msg.delivery + (msg.dst == tile && c == delayed ? 1 : 0);
      int seen = 0;
      foreach (eject_log[msg.dst][e]) begin
        eject_msg_t got = eject_log[msg.dst][e];
        longint instant_now = eject_now(got.head_edge) - (TxDelay + TicksPerRouter * (int'(got.head.hops) + 1) - 1);
        if (got.head.startup || int'(got.head.src) != msg.src || int'(got.head.port) != msg.port) continue;
        if (instant_now < start || instant_now >= start + image.cycle_len) continue;
        seen++;
        if (silent) continue;
        if (eject_now(got.tail_edge) + EjectPublishLead != due || !got.good || got.head.seq != c[7:0])
          fail($sformatf("cycle %0d: %0d->%0d port %0d published at %0d (good %0b, seq %0d), %0d expected", c,
                         msg.src, msg.dst, msg.port, eject_now(got.tail_edge) + EjectPublishLead, got.good,
                         got.head.seq, due));
      end
      if (silent) begin
        if (seen != 0)
          fail($sformatf("cycle %0d: %0d->%0d port %0d left the eject link while its source was fail-silent", c,
                         msg.src, msg.dst, msg.port));
        else absent++;
      end else if (seen != 1)
        fail($sformatf("cycle %0d: %0d->%0d port %0d left the eject link %0d times", c, msg.src, msg.dst, msg.port,
                       seen));
      else matched++;
    end
  end
endfunction

// a tile none of whose arrivals is on its eject link at a cycle boundary, so that a fault over exactly one cycle
// delays every arrival of that cycle and nothing else
function automatic bit silent_tile_fits(tb_image image, int tile);
  foreach (image.msgs[0][i]) begin
    tb_msg_t msg = image.msgs[0][i];
    if (msg.dst != tile) continue;
    if (msg.instant + TxDelay + TicksPerRouter * msg.routers - 1 < 2 || msg.delivery + 2 >= image.cycle_len) return 0;
  end
  return 1;
endfunction

// failsilent_rejoin: one tile loses time on a delay fault on its eject link and rejoins after RESYNC
task automatic test_failsilent_rejoin();
  tb_image image;
  tb_image images[$];
  tb_msg_t sync;
  int tile;
  int other;
  int sync_count = 0;
  int matched;
  int absent;
  int candidates[$];
  longint fault_cycle;
  longint resync_done;
  longint publish;
  longint rejoin;
  longint last;
  logic [31:0] value;
  logic [63:0] word;
  logic [1:0] resp;

  arm_watchdog(200000);
  power_on_reset();
  bring_up(case_path("IMAGE", "dense.txt"), 1, image);
  if (image == null) return;
  if (image.mode_used(1)) begin
    fail("the image must run mode 0 alone");
    return;
  end

  // the silent tile: no manager role, one per-cycle sync, no arrival across a boundary
  for (int t = 0; t < N; t++) begin
    int syncs = 0;
    if (t == FieldTile || t == AttachA || t == AttachB || !silent_tile_fits(image, t)) continue;
    foreach (image.msgs[0][i]) if (image.msgs[0][i].dst == t && image.msgs[0][i].kind == KindSync) syncs++;
    if (syncs == 1) candidates.push_back(t);
  end
  if (candidates.size() == 0) begin
    fail("no tile of the image fits the fault");
    return;
  end
  tile = candidates[rnd(candidates.size())];
  foreach (image.msgs[0][i])
    if (image.msgs[0][i].dst == tile && image.msgs[0][i].kind == KindSync) begin
      sync = image.msgs[0][i];
      sync_count++;
    end
  do other = rnd(N); while (other == tile);
  arm_watchdog(longint'(40) * image.cycle_len + 200000);

  // traffic: BE among the other tiles, the tile's TIME_LOST interrupt enabled
  silent_clear();
  silent_watch_on = 1;
  start_be();
  be.avoid[tile] = 1;
  be.hold[tile] = 1;
  axi[tile].write_word(AxiIrqStatus, 64'hF, resp);
  axi[tile].write_word(AxiIrqEnable, 64'(1) << TileIrqTimeLost, resp);
  if (resp != AxiRespOkay) fail($sformatf("tile %0d: IRQ_ENABLE write response %0d", tile, resp));
  fault_cycle = current_cycle() + 3;
  wait_until_now(tick_now(fault_cycle - 1, image.cycle_len / 2));
  if (irq_tile[tile] !== 1'b0) fail($sformatf("tile %0d: irq_tile high before the fault", tile));

  // every arrival of one cycle one tick late, the sync included
  fault_inject_eject(FaultDelay, tile, edge_of_now(tick_now(fault_cycle, 0)));
  fault_site.fault_end_at(edge_of_now(tick_now(fault_cycle + 1, 0)));
  wait_until_now(tick_now(fault_cycle + 1, 20));
  fault_release();

  // fail-silent from tick 0 of the next cycle, the other tiles unchanged
  apb.read_ok(RegTileFailsilent, value);
  if (value[15:0] != 16'(1 << tile)) fail($sformatf("TILE_FAILSILENT 0x%04h, tile %0d alone expected", value[15:0], tile));
  for (int t = 0; t < N; t++) begin
    apb.read_ok(tile_reg(t, TileStat), value);
    if (t == tile ? (value[TileStatusTimeValid] || !value[TileStatusFailSilent]) :
                    (!value[TileStatusTimeValid] || value[TileStatusFailSilent]))
      fail($sformatf("tile %0d: TILE_STAT 0x%03h in cycle %0d", t, value[8:0], fault_cycle + 1));
  end
  axi[tile].read_word(AxiIrqStatus, word, resp);
  if (resp != AxiRespOkay || !word[TileIrqTimeLost])
    fail($sformatf("tile %0d: IRQ_STATUS 0x%0h (response %0d), TIME_LOST expected", tile, word, resp));
  noc_cycles(4);
  if (irq_tile[tile] !== 1'b1) fail($sformatf("tile %0d: irq_tile low with TIME_LOST set and enabled", tile));

  // BE packets sent while fail-silent are lost
  for (int k = 0; k < 2; k++) be_send_lost(tile, other, k, 1 + rnd(MaxWords));

  // the resync early in the cycle after, so the tile takes that cycle's sync
  wait_until_now(tick_now(fault_cycle + 2, 2));
  apb.read_ok(RegTileFailsilent, value);
  if (value[15:0] != 16'(1 << tile))
    fail($sformatf("TILE_FAILSILENT 0x%04h in cycle %0d before the resync", value[15:0], fault_cycle + 2));
  apb.write_ok(RegResync, 32'(1 << tile));
  resync_done = scoreboard.now_of(noc_cycle);
  publish = tick_now(fault_cycle + 2, sync.delivery);
  if (publish < resync_done + ResyncLatency) publish += image.cycle_len;
  rejoin = scoreboard.timeline.cycle_at(publish + ResyncSettle);
  if (tick_now(rejoin, 0) != publish + ResyncSettle) rejoin++;
  last = rejoin + 3;
  note($sformatf("tile %0d: arrivals of cycle %0d delayed, RESYNC done at %0d, sync published at %0d, rejoin in cycle %0d",
                 tile, fault_cycle, resync_done, publish, rejoin));
  wait_until_now(tick_now(rejoin, 20));
  axi[tile].write_word(AxiIrqStatus, 64'(1) << TileIrqTimeLost, resp);
  be.hold[tile] = 0;
  wait_until_now(tick_now(last + 1, 10));
  be.drain(40000);
  silent_watch_on = 0;

  // status edges where the specification puts them
  silent_edge(silent_fs_rise[tile], tick_now(fault_cycle, 0), tick_now(last, 0), tick_now(fault_cycle + 1, 0),
              "fail-silent set");
  silent_edge(silent_tv_fall[tile], tick_now(fault_cycle, 0), tick_now(last, 0), tick_now(fault_cycle + 1, 0),
              "time valid cleared");
  silent_edge(silent_tv_rise[tile], tick_now(fault_cycle, 0), tick_now(last, 0), publish + ResyncSettle,
              "time valid set");
  silent_edge(silent_fs_fall[tile], tick_now(fault_cycle, 0), tick_now(last, 0), tick_now(rejoin, 0),
              "fail-silent cleared");
  for (int t = 0; t < N; t++)
    if (t != tile && silent_fs_rise[t].size() + silent_tv_fall[t].size() != 0)
      fail($sformatf("tile %0d: fail-silent or lost time while tile %0d was silent", t, tile));

  // nothing out of the silent tile, and its own sends from the rejoin on
  if (silent_count_in(silent_guard_tt[tile], tick_now(fault_cycle + 1, 0), tick_now(rejoin, 0)) != 0 ||
      silent_count_in(silent_guard_be[tile], tick_now(fault_cycle + 1, 0), tick_now(rejoin, 0)) != 0)
    fail($sformatf("tile %0d: %0d TT and %0d BE flits passed its guardian while fail-silent", tile,
                   silent_count_in(silent_guard_tt[tile], tick_now(fault_cycle + 1, 0), tick_now(rejoin, 0)),
                   silent_count_in(silent_guard_be[tile], tick_now(fault_cycle + 1, 0), tick_now(rejoin, 0))));
  if (silent_count_in(silent_ni_tt_head[tile], tick_now(fault_cycle + 1, 0), tick_now(rejoin, 0)) != 0)
    fail($sformatf("tile %0d: the NI started TT messages while fail-silent", tile));
  if (silent_count_in(silent_ni_be_tail[tile], tick_now(fault_cycle + 1, 0), tick_now(rejoin, 0)) != 2)
    fail($sformatf("tile %0d: %0d BE tails left the NI while fail-silent, two expected", tile,
                   silent_count_in(silent_ni_be_tail[tile], tick_now(fault_cycle + 1, 0), tick_now(rejoin, 0))));
  if (silent_count_in(silent_guard_be[tile], tick_now(rejoin, 0), tick_now(last + 1, 0)) == 0)
    fail($sformatf("tile %0d: no BE flit passed its guardian after the rejoin", tile));
  silent_eject_check(image, fault_cycle - 2, last, tile, fault_cycle, fault_cycle + 1, rejoin, matched, absent);
  if (absent == 0) fail("no message of the silent tile was due while it was silent");
  note($sformatf("%0d scheduled messages on their ticks in cycles %0d to %0d, %0d of tile %0d absent while silent",
                 matched, fault_cycle - 2, last, absent, tile));
  note(be.summary());

  // the delayed arrivals fail at the tile's monitor, so its MON_FAILS is not compared
  axi[tile].read_word(AxiIrqStatus, word, resp);
  if (word[TileIrqTimeLost]) fail($sformatf("tile %0d: TIME_LOST set again after the rejoin", tile));
  apb.read_ok(tile_reg(tile, TileMonFailCount), value);
  note($sformatf("tile %0d: MON_FAILS %0d after one cycle of delayed arrivals", tile, value));
  check_health();
endtask

initial begin
  wait (test_go);
  if (test_name == "failsilent_rejoin") begin
    test_matched++;
    test_failsilent_rejoin();
    test_done = 1'b1;
  end
end

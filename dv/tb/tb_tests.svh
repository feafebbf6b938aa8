// tt_latency: dense image, 200 cycles, every RX buffer read on every tile
task automatic test_tt_latency();
  tb_image image;
  tb_image images[$];
  int missing;
  int cycles = 200;
  bit be_on = be_wanted(1);
  int limit_checked = 0;
  longint traffic_from;
  longint traffic_to;
  int eject_cycles;
  int eject_messages;
  longint covered;
  longint uncovered;

  arm_watchdog(400000);
  eject_checks_on = 1;
  power_on_reset();
  bring_up(case_path("IMAGE", "dense.txt"), 1, image);
  if (image == null) return;
  images.push_back(image);
  check_time_registers();
  arm_watchdog(longint'(cycles + 8) * image.cycle_len + 400000);
  // Every tile offers its next packet as soon as its port takes it. Under full load a receive queue may stay
  // full past BE_STALL_LIMIT, and the ejector then drops legally.
  if (be_on) begin
    be = new(axi);
    be.full_load = 1;
    foreach (be.lossy[t]) be.lossy[t] = 1;
    be.start();
  end
  start_traffic(images);
  traffic_from = eject_now(noc_cycle);
  wait_cycles_of_schedule(cycles);
  stop_traffic();
  traffic_to = eject_now(noc_cycle);
  final_rx_reads();
  if (be_on) begin
    be.drain(100000);
    check_be_drops();
  end

  // eject-link timing against the formula and the reads
  eject_finish(traffic_from, traffic_to, eject_cycles, eject_messages);
  eject_coverage(covered, uncovered);
  note($sformatf(
       "eject monitor: %0d syncs give edge count less now %0d (TIME_LO calibration %0d), %0d messages of %0d cycles",
       eject_syncs, eject_offset, scoreboard.now_offset, eject_messages, eject_cycles));
  note($sformatf(
       "eject monitor: %0d RX reads matched to a tail %0d ticks before their arrival, %0d unpublished, %0d other reads",
       eject_reads_checked, EjectPublishLead, eject_reads_empty, eject_reads_other));
  note($sformatf("eject monitor: %0d publications covered by reads, %0d after the last read of their buffer", covered,
                 uncovered));
  note($sformatf("eject monitor: a read takes its copy %0d to %0d ticks after its AR is accepted", eject_lead_max,
                 eject_lag_min - 1));
  if (eject_reads_checked == 0) fail("eject monitor: no RX read was checked against the eject link");
  if (eject_cycles < cycles - 4) fail($sformatf("eject monitor: only %0d cycles checked", eject_cycles));

  scoreboard.report(image, missing);
  if (missing != 0) fail($sformatf("%0d scheduled messages never sampled in their RX buffer", missing));
  if (spec_latency(7, 10) > 36)
    fail($sformatf("formula gives %0d ticks for 7 routers and 10 flits", spec_latency(7, 10)));
  for (int mode = 0; mode < NumModes; mode++) begin
    foreach (image.msgs[mode][i]) begin
      tb_msg_t msg = image.msgs[mode][i];
      string   key = scoreboard.message_key(image, msg);
      if (msg.routers > 7 || msg.words + 2 > 10 || !scoreboard.sample_count.exists(key)) continue;
      if (msg.routers == 7 && msg.words == 8) limit_checked++;
      if (scoreboard.latency_max[key] > 36)
        fail($sformatf(
             "message %0d->%0d over %0d routers took %0d ticks, the specification's limit is 36",
             msg.src,
             msg.dst,
             msg.routers,
             scoreboard.latency_max[key]
             ));
    end
  end
  if (limit_checked == 0)
    note(
        "no sampled message has seven routers and ten flits; the 36-tick limit was checked on the formula and on shorter messages");
  else
    note($sformatf("%0d messages with seven routers and ten flits measured against the 36-tick limit", limit_checked));
  check_health();
  note($sformatf("%0d RX samples (%0d before a first publication)", scoreboard.samples, scoreboard.empty_samples));
  note(be_on ? be.summary() : "BE load: not run (+BE_LOAD=0 turned it off)");
endtask

// one more read of every RX buffer in use, once the readers have stopped
int final_readers;

task automatic final_rx_reads();
  final_readers = N;
  for (int t = 0; t < N; t++) begin
    automatic int tile = t;
    fork
      begin
        foreach (reader_ports[tile][i]) begin
          tb_axi_txn txn;
          read_rx(tile, reader_ports[tile][i], txn);
        end
        final_readers--;
      end
    join_none
  end
  while (final_readers != 0) @(negedge clk_noc);
endtask

// Every flit of a lost BE packet must show in a BE_DROPS counter. The lost flits are taken before the
// counters are read, so a drop behind a counted loss is always in the sum.
task automatic check_be_drops();
  logic [31:0] count;
  longint total = 0;
  longint lost_flits = be.lost_flits;
  int lost = be.lost;
  for (int t = 0; t < N; t++) begin
    apb.read_ok(tile_reg(t, TileBeDrops), count);
    total += count;
  end
  note($sformatf("BE loss: %0d packets of %0d flits lost, %0d BE flits counted in BE_DROPS", lost, lost_flits, total));
  if (lost_flits > total)
    fail($sformatf("%0d flits of lost BE packets, but the BE_DROPS counters account for only %0d", lost_flits, total));
endtask

// cold_start: refused start of an unloaded bank, then the firmware sequence
task automatic test_cold_start();
  tb_image image;
  tb_image images[$];
  logic [31:0] value;
  longint flits;
  longint now_at_commit;
  bit ok;
  bit err;

  arm_watchdog(200000);
  power_on_reset();

  // out of reset
  apb.read_ok(RegId, value);
  if (value != IdValue) fail($sformatf("ID 0x%08h", value));
  apb.read_ok(RegHwcfg, value);
  if (value[19:0] != {4'(Cfg.mgr_tile_b), 4'(Cfg.mgr_tile_a), 4'(Cfg.time_master), 4'(Cfg.mesh_y), 4'(Cfg.mesh_x)})
    fail($sformatf("HWCFG 0x%08h", value));
  apb.read_ok(RegStatus, value);
  if (value[StatusRunning] || value[StatusActiveValid] || value[StatusLoaded0] || value[StatusLoaded1])
    fail($sformatf("STATUS 0x%08h out of reset, nothing running or loaded expected", value));

  // start of an unloaded bank
  flits = all_router_flits();
  apb.write_ok(RegSchedBankSel, 1);
  apb.write_refused(RegCommitAtCycle, rnd(100), "start of unloaded bank 1");
  noc_cycles(3000);
  apb.read_ok(RegStatus, value);
  if (value[StatusRunning] || value[StatusStarting]) fail($sformatf("STATUS 0x%08h after a refused start", value));
  if (all_router_flits() != flits)
    fail($sformatf("%0d flits left routers after a refused start", all_router_flits() - flits));

  // firmware sequence
  firmware_load(case_path("IMAGE", "dense.txt"), 1, image);
  if (image == null) return;
  apb.read_ok(RegStatus, value);
  if (!value[StatusLoaded1] || value[StatusLoaded0]) fail($sformatf("STATUS 0x%08h after loading bank 1", value));
  images.push_back(image);
  write_all_tx(images);
  calibrate_time();
  apb.write_ok(RegSchedBankSel, 1);
  apb.apb_write(RegCommitAtCycle, rnd(1000), err);
  now_at_commit = scoreboard.now_of(noc_cycle);
  if (err) begin
    fail("start of loaded bank 1 refused");
    return;
  end
  apb.poll(RegStatus, (1 << StatusRunning) | (1 << StatusActiveValid) | (1 << StatusActiveBank),
           (1 << StatusRunning) | (1 << StatusActiveValid) | (1 << StatusActiveBank), 20000, ok);
  if (!ok) begin
    apb.read_ok(RegStatus, value);
    fail($sformatf("STATUS 0x%08h, bank 1 never became active", value));
    return;
  end
  if (scoreboard.now_of(noc_cycle) > now_at_commit + Cfg.start_lead + 200) fail("ACTIVE_BANK set long after the epoch");
  calibrate_time();
  if (last_epoch < now_at_commit + Cfg.start_lead || last_epoch > now_at_commit + Cfg.start_lead + 16)
    fail($sformatf("epoch %0d, the start at %0d plus start_lead %0d expected", last_epoch, now_at_commit, Cfg.start_lead
         ));
  for (int t = 0; t < N; t++) begin
    apb.read_ok(tile_reg(t, TileStat), value);
    if (!value[TileStatusRunning] || !value[TileStatusBank] || !value[TileStatusTimeValid])
      fail($sformatf("tile %0d TILE_STAT 0x%08h, running in bank 1 with valid time expected", t, value));
  end
  scoreboard.start(last_epoch, image);
  check_time_registers();

  // cycles 0 to 9 through the RX buffers
  arm_watchdog(longint'(20) * image.cycle_len + 200000);
  start_traffic(images);
  wait_cycles_of_schedule(10);
  stop_traffic();
  if (scoreboard.samples == 0) fail("no RX buffer was read");

  // a second start names the active bank
  apb.write_refused(RegCommitAtCycle, 32'(current_cycle() + 4), "commit into the active bank");
  check_health();
endtask

// prestart_block: a data message forced onto a local link before start goes nowhere
int forced_tiles[$] = '{5, Cfg.time_master};

task automatic check_prestart(string phase);
  int tiles[$] = forced_tiles;
  logic [31:0] value;
  logic [63:0] data;
  logic [1:0] resp;
  foreach (tiles[i]) begin
    int tile = tiles[i];
    int dst = neighbor(tile, 1);
    ppn_head_t head = '0;
    logic [63:0] words[$];
    longint prior[N];
    int dirs[$] = '{1};
    tb_axi_txn txn;

    head.route = route_of(dirs);
    head.src   = 4'(tile);
    head.dst   = 4'(dst);
    head.port  = 5'd3;
    head.words = 4'd2;
    head.kind  = KindData;
    head.hops  = 4'd1;
    words.push_back(tt_word(tile, 3, 999, 0));
    words.push_back(tt_word(tile, 3, 999, 1));
    for (int t = 0; t < N; t++) prior[t] = router_flits(t);
    drive_ni_message(tile, head, words);
    noc_cycles(200);
    for (int t = 0; t < N; t++)
    if (router_flits(t) != prior[t])
      fail(
          $sformatf(
          "%s: %0d flits left router %0d after a forced message at tile %0d", phase, router_flits(t) - prior[t], t, tile
          ));
    read_rx(dst, 3, txn);
    if (txn.lost || txn.worst_resp() != AxiRespOkay)
      fail($sformatf("%s: RX buffer read at tile %0d failed", phase, dst));
    else if (txn.data[8][0]) fail($sformatf("%s: RX buffer 3 of tile %0d published 0x%016h", phase, dst, txn.data[8]));
    axi[dst].read_word(AxiIrqStatus, data, resp);
    if (resp != AxiRespOkay) fail($sformatf("%s: IRQ_STATUS read at tile %0d response %0d", phase, dst, resp));
    else if (data[TileIrqRxNew]) fail($sformatf("%s: tile %0d IRQ_STATUS.RX_NEW set", phase, dst));
  end
  apb.read_ok(RegStatus, value);
  if (value[StatusRunning]) fail($sformatf("%s: STATUS 0x%08h shows running", phase, value));
endtask

task automatic test_prestart_block();
  tb_image image;
  tb_image images[$];
  bit ok;

  arm_watchdog(200000);
  power_on_reset();
  check_prestart("before load");
  firmware_load(case_path("IMAGE", "dense.txt"), 1, image);
  if (image == null) return;
  check_prestart("loaded, before start");

  // GUARD_VIOLATIONS counts blocked TT flits: four of each forced message
  foreach (forced_tiles[i]) begin
    logic [31:0] count;
    apb.read_ok(tile_reg(forced_tiles[i], TileGuardViolations), count);
    if (count != 8)
      fail($sformatf("tile %0d: GUARD_VIOLATIONS %0d after two forced messages of four flits", forced_tiles[i], count));
    apb.write_ok(tile_reg(forced_tiles[i], TileGuardViolations), 0);
  end

  // the network still starts and runs
  images.push_back(image);
  write_all_tx(images);
  firmware_commit(1, ok);
  if (!ok) return;
  scoreboard.start(last_epoch, image);
  arm_watchdog(longint'(10) * image.cycle_len + 200000);
  start_traffic(images);
  wait_cycles_of_schedule(4);
  stop_traffic();
  check_health();
endtask

// noc_reset: a NoC reset under traffic, refused restart, reload and restart
task automatic test_noc_reset();
  tb_image image;
  tb_image images[$];
  logic [31:0] value;
  logic [63:0] data;
  longint flits;
  tb_axi_txn txn;
  int probe_tile = 1 + rnd(N - 1);
  bit be_on = be_wanted();
  int be_lost_before;
  bit ok;
  bit err;

  arm_watchdog(400000);
  power_on_reset();
  bring_up(case_path("IMAGE", "dense.txt"), 1, image);
  if (image == null) return;
  images.push_back(image);
  arm_watchdog(longint'(40) * image.cycle_len + 600000);
  if (be_on) begin
    start_be();
    foreach (be.lossy[t]) be.lossy[t] = 1;
  end
  start_traffic(images);
  wait_cycles_of_schedule(3);
  noc_cycles(rnd(image.cycle_len));

  // reset in mid-traffic, with the probe tile's port left idle for the access after it
  reader_pause[probe_tile] = 1;
  if (be_on) be.hold[probe_tile] = 1;
  axi[probe_tile].read_lock.get();
  axi[probe_tile].read_lock.put();
  // the reset clears the drop counters, so the losses before it are checked here
  if (be_on) begin
    be_lost_before = be.lost;
    check_be_drops();
  end
  @(negedge clk_noc);
  rst_noc_n = 1'b0;
  if (be_on) be.reset_all();
  reset_from.push_back(noc_cycle);
  reset_to.push_back(noc_cycle + 1000000);
  scoreboard.clear();
  noc_cycles(20 + rnd(80));
  reset_to[0] = noc_cycle + 1;
  rst_noc_n = 1'b1;

  // first cycle after it: an APB read, and a tile read that is valid on the tile's first edge
  // The tile read starts with the release instead of after the APB read, which takes more than one tile clock.
  fork
    begin
      axi[probe_tile].read_burst(AxiTileStatus, 1, txn, AxiBurstIncr, 1);
      if (txn.lost || txn.resp[0] != AxiRespOkay)
        fail($sformatf("tile %0d: TILE_STATUS read in the first cycle after NoC reset not served", probe_tile));
      else if (txn.data[0][TileStatusRunning]) fail($sformatf("tile %0d: running after NoC reset", probe_tile));
      reader_pause[probe_tile] = 0;
      if (be_on) be.hold[probe_tile] = 0;
    end
  join_none
  apb.immediate = 1;
  apb.apb_read(RegId, value, err);
  if (err || value != IdValue)
    fail($sformatf("ID read in the first cycle after NoC reset: 0x%08h err %0b", value, err));
  noc_cycles(2000);
  stop_traffic();
  if (be_on) begin
    be.drain(20000);
    if (be.lost != be_lost_before)
      fail($sformatf("%0d BE packets lost between the drop check and the NoC reset", be.lost - be_lost_before));
  end
  note($sformatf(
       "accesses across the NoC reset: %0d, %0d ended with SLVERR, %0d with OKAY", reset_reads, reset_slverr, reset_okay
       ));
  if (reset_slverr == 0) fail("no accepted transaction was caught by the NoC reset, SLVERR not checked");

  // nothing runs, nothing is loaded
  apb.read_ok(RegStatus, value);
  if (value[StatusRunning] || value[StatusActiveValid] || value[StatusLoaded0] || value[StatusLoaded1])
    fail($sformatf("STATUS 0x%08h after NoC reset, nothing running or loaded expected", value));
  flits = all_router_flits();
  noc_cycles(2000);
  if (all_router_flits() != flits) fail("flits in the mesh after a NoC reset");
  for (int port = 0; port < MsgBufs; port++) begin
    read_rx(probe_tile, port, txn);
    if (!txn.lost && txn.data[8][0]) fail($sformatf("rx %0d.%0d valid after NoC reset", probe_tile, port));
  end

  // restart without reload
  apb.write_ok(RegSchedBankSel, 1);
  apb.write_refused(RegCommitAtCycle, 0, "restart after NoC reset without reload");
  noc_cycles(2000);
  if (all_router_flits() != flits) fail("flits in the mesh after a refused restart");

  // reload and restart
  scoreboard.clear_versions();
  reset_from.delete();
  reset_to.delete();
  bring_up(case_path("IMAGE", "dense.txt"), 1, image);
  if (image == null) return;
  images.delete();
  images.push_back(image);
  start_traffic(images);
  wait_cycles_of_schedule(6);
  stop_traffic();
  if (scoreboard.samples == 0) fail("no RX sample after the restart");
  check_health();
  if (be_on) note(be.summary());
endtask

// tile_reset: each tile's reset alone under traffic
task automatic test_tile_reset();
  tb_image image;
  tb_image images[$];
  int order[$];
  bit be_on = be_wanted();

  arm_watchdog(400000);
  power_on_reset();
  bring_up(case_path("IMAGE", "dense.txt"), 1, image);
  if (image == null) return;
  images.push_back(image);
  arm_watchdog(longint'(N) * (4000 + 2 * image.cycle_len) + longint'(10) * image.cycle_len + 400000);
  if (be_on) start_be();
  start_traffic(images);
  wait_cycles_of_schedule(2);
  for (int t = 0; t < N; t++) order.push_back(t);
  order.shuffle();

  foreach (order[i]) begin
    int tile = order[i];
    tb_axi_txn txn;
    logic [63:0] data;
    int ports[$];
    noc_cycles(300 + rnd(3000));
    if (be_on) begin
      be.lossy[tile] = 1;
      be.hold[tile]  = 1;
    end
    axi[tile].tick();
    aresetn[tile] = 1'b0;
    reader_pause[tile] = 1;
    axi[tile].tick(4 + rnd(40));
    aresetn[tile] = 1'b1;

    // the port's reset input settles a picosecond later, still inside the first cycle
    #1;

    // the first cycle after it: a write to one of its TX buffers or a read of its status
    if (i % 2 == 0) begin
      for (int port = 0; port < MsgBufs; port++) if (tx_words(images, tile, port) > 0) ports.push_back(port);
      if (ports.size() != 0) begin
        write_tx(tile, ports[0], tx_words(images, tile, ports[0]), txn, 1);
        if (txn.lost || txn.resp[0] != AxiRespOkay)
          fail($sformatf("tile %0d: TX write in the first cycle after its reset not served", tile));
      end
    end
    if (i % 2 == 1 || ports.size() == 0) begin
      axi[tile].read_burst(AxiTileStatus, 1, txn, AxiBurstIncr, 1);
      if (txn.lost || txn.resp[0] != AxiRespOkay)
        fail($sformatf("tile %0d: TILE_STATUS read in the first cycle after its reset not served", tile));
      else if (!txn.data[0][TileStatusRunning] || !txn.data[0][TileStatusTimeValid])
        fail($sformatf("tile %0d: TILE_STATUS 0x%016h after its reset, running expected", tile, txn.data[0]));
    end
    reader_pause[tile] = 0;
    if (be_on) be.hold[tile] = 0;
    note($sformatf("tile %0d reset and served", tile));
  end
  wait_cycles_of_schedule(2);
  stop_traffic();
  if (be_on) begin
    be.drain(100000);
    note(be.summary());
    check_be_drops();
  end
  for (int t = 0; t < N; t++) if (reads_done[t] == 0) fail($sformatf("tile %0d: no RX read completed", t));
  check_health();
endtask

// both images loaded before start: bank 1 runs the first, bank 0 holds the second
task automatic bring_up_two(input string first_name, input string second_name, output tb_image first,
                            output tb_image second);
  tb_image images[$];
  bit ok;

  firmware_load(case_path("IMAGE_B", second_name), 0, second);
  firmware_load(case_path("IMAGE", first_name), 1, first);
  if (first == null || second == null) begin
    first = null;
    return;
  end
  images.push_back(first);
  images.push_back(second);
  write_all_tx(images);
  firmware_commit(1, ok);
  if (!ok) begin
    first = null;
    return;
  end
  scoreboard.start(last_epoch, first);
endtask

// a commit write timed to complete on a given edge; returns the edge it completed on
task automatic commit_on_edge(longint target_edge, longint n, output bit err, output longint done_edge);
  do @(negedge clk_noc); while (noc_cycle < target_edge - 2);
  if (noc_cycle != target_edge - 2) fail("commit write could not be placed on its edge");
  apb.immediate = 1;
  apb.apb_write(RegCommitAtCycle, 32'(n), err);
  done_edge = noc_cycle;
endtask

task automatic test_commit();
  tb_image first;
  tb_image second;
  tb_image images[$];
  logic [31:0] value;
  longint cycle;
  longint n;
  longint target_edge;
  longint done_edge;
  longint done_now;
  longint switched;
  bit expect_accept;
  bit err;
  bit ok;

  arm_watchdog(400000);
  power_on_reset();
  bring_up_two("dense.txt", "detour12.txt", first, second);
  if (first == null) return;
  images.push_back(first);
  images.push_back(second);
  arm_watchdog(longint'(30) * (first.cycle_len + second.cycle_len) + 600000);
  start_traffic(images);
  apb.write_ok(RegSchedBankSel, 0);

  // n = current + 1, mid-cycle
  wait_cycles_of_schedule(1);
  wait_until_now(scoreboard.timeline.cycle_start(current_cycle()) + first.cycle_len / 2);
  cycle = current_cycle();
  apb.apb_write(RegCommitAtCycle, 32'(cycle + 1), err);
  if (!err) fail($sformatf("COMMIT_AT_CYCLE %0d accepted in cycle %0d", cycle + 1, cycle));
  apb.read_ok(RegStatus, value);
  if (!value[StatusCommitRefused] || value[StatusCommitPending])
    fail($sformatf("STATUS 0x%08h after a refused commit", value));
  apb.read_ok(RegIrqStatus, value);
  if (!value[IrqCommitRefused]) fail($sformatf("IRQ_STATUS 0x%08h after a refused commit", value));
  apb.write_ok(RegIrqStatus, 32'hFFFF_FFFF);

  // n = current + 2, completing on the last tick of cycle n - 2
  cycle = current_cycle() + 1;
  n = cycle + 2;
  target_edge = scoreboard.timeline.cycle_start(cycle) + first.cycle_len - 1 + scoreboard.now_offset;
  commit_on_edge(target_edge, n, err, done_edge);
  done_now = scoreboard.now_of(done_edge);
  expect_accept = scoreboard.timeline.cycle_at(done_now) <= n - 2;
  note($sformatf(
       "commit for cycle %0d completed on tick %0d of cycle %0d",
       n,
       done_now - scoreboard.timeline.cycle_start(
           scoreboard.timeline.cycle_at(done_now)
       ),
       scoreboard.timeline.cycle_at(
           done_now
       )
       ));
  if (done_edge != target_edge) note("the commit write was held by PREADY and missed the last tick");
  if (err == expect_accept) begin
    fail($sformatf(
         "COMMIT_AT_CYCLE %0d completing in cycle %0d %s",
         n,
         scoreboard.timeline.cycle_at(
             done_now
         ),
         err ? "refused" : "accepted"
         ));
    stop_traffic();
    return;
  end
  if (err) begin
    stop_traffic();
    return;
  end
  scoreboard.timeline.add_commit(n, second);
  apb.read_ok(RegStatus, value);
  if (!value[StatusCommitPending] || !value[StatusActiveBank])
    fail($sformatf("STATUS 0x%08h after an accepted commit", value));
  apb.read_ok(RegCommitAtCycle, value);
  if (value != n[31:0]) fail($sformatf("COMMIT_AT_CYCLE reads %0d, %0d pending", value, n));

  // the switch
  apb.poll(RegStatus, (1 << StatusActiveBank) | (1 << StatusCommitPending), 0, 3 * (first.cycle_len + second.cycle_len),
           ok);
  switched = scoreboard.timeline.cycle_at(scoreboard.now_of(noc_cycle));
  if (!ok) fail("ACTIVE_BANK never changed to 0");
  else if (switched < n || switched > n + 1)
    fail($sformatf("ACTIVE_BANK changed in cycle %0d, cycle %0d expected", switched, n));
  apb.read_ok(RegIrqStatus, value);
  if (!value[IrqCommitDone]) fail($sformatf("IRQ_STATUS 0x%08h after the switch", value));
  wait_cycles_of_schedule(6);
  stop_traffic();
  report_sides(n);
  check_health();
endtask

// samples on both sides of a commit boundary
task automatic report_sides(longint n);
  int earlier = 0;
  int after = 0;
  for (int t = 0; t < N; t++)
    for (int p = 0; p < MsgBufs; p++)
      if (scoreboard.seen[t][p]) begin
        if (scoreboard.timeline.cycle_at(scoreboard.last_arrival[t][p]) >= n) after++;
        else earlier++;
      end
  note($sformatf("RX buffers last seen before cycle %0d: %0d, from it on: %0d", n, earlier, after));
  if (after == 0) fail("no message of the new bank was read");
endtask

// commit_switch: a commit meeting a mode switch decided in cycle n - 1
task automatic test_commit_switch();
  tb_image first;
  tb_image second;
  tb_image images[$];
  logic [31:0] value;
  logic [1:0] resp;
  longint cycle;
  longint n;
  int event_tile = 1;
  int ctx = -1;
  int mode;
  int cutoff = -1;
  bit err;
  bit ok;

  arm_watchdog(400000);
  power_on_reset();
  bring_up_two("agree.txt", "agree.txt", first, second);
  if (first == null) return;
  images.push_back(first);
  images.push_back(second);

  // a context that switches the first image's mode 0
  for (int value_try = 1; value_try < 256 && ctx < 0; value_try++)
    if (first.next_mode[0][value_try] != first.next_mode[0][0] && second.mode_used(first.next_mode[0][value_try]))
      ctx = value_try;
  foreach (first.msgs[0][i])
    if (first.msgs[0][i].kind == KindReport && first.msgs[0][i].src == event_tile &&
          (cutoff < 0 || first.msgs[0][i].instant - 1 < cutoff))
      cutoff = first.msgs[0][i].instant - 1;
  if (ctx < 0 || cutoff < 0) begin
    fail($sformatf(
         "images %s and %s hold no context-dependent branch of mode 0 with reports from tile %0d",
         first.path,
         second.path,
         event_tile
         ));
    return;
  end
  if (first.next_mode[0][0] != 0) fail("mode 0 of the first image does not repeat without events");
  arm_watchdog(longint'(30) * (first.cycle_len + second.cycle_len) + 600000);
  start_traffic(images);
  apb.write_ok(RegSchedBankSel, 0);
  wait_cycles_of_schedule(1);

  // commit for n, then the event in cycle n - 2 after its cut-off tick
  cycle = current_cycle();
  n = cycle + 3;
  apb.apb_write(RegCommitAtCycle, 32'(n), err);
  if (err) begin
    fail($sformatf("COMMIT_AT_CYCLE %0d refused in cycle %0d", n, cycle));
    stop_traffic();
    return;
  end
  scoreboard.timeline.add_commit(n, second);
  wait_until_now(scoreboard.timeline.cycle_start(n - 2) + cutoff + 16);
  axi[event_tile].write_word(AxiEvents, 64'(ctx), resp);
  if (resp != AxiRespOkay) fail($sformatf("EVENTS write at tile %0d response %0d", event_tile, resp));
  if (current_cycle() != n - 2) fail("the event write left cycle n - 2; the test timing does not fit this image");
  scoreboard.timeline.set_context(n - 1, ctx);
  mode = scoreboard.timeline.mode_of(n);
  note($sformatf(
       "commit for cycle %0d with context 0x%02h from cycle %0d: mode %0d of the new bank expected", n, ctx, n - 1, mode
       ));
  apb.poll(RegStatus, (1 << StatusActiveBank) | (1 << StatusCommitPending), 0, 3 * (first.cycle_len + second.cycle_len),
           ok);
  if (!ok) fail("ACTIVE_BANK never changed to 0");
  wait_cycles_of_schedule(2);
  for (int t = 0; t < N; t++) begin
    apb.read_ok(tile_reg(t, TileStat), value);
    if (value[4:2] != scoreboard.timeline.mode_of(current_cycle()))
      fail($sformatf("tile %0d in mode %0d, %0d expected", t, value[4:2], scoreboard.timeline.mode_of(current_cycle())
           ));
  end
  wait_cycles_of_schedule(4);
  stop_traffic();
  report_sides(n);
  check_health();
endtask

// detour12: the twelve-hop TT message on its tick, and BE route limits
task automatic test_detour12();
  tb_image image;
  tb_image images[$];
  logic [31:0] prior;
  logic [31:0] value;
  logic [25:0] route;
  int long_messages = 0;
  int dirs[$];

  arm_watchdog(400000);
  power_on_reset();
  bring_up(case_path("IMAGE", "detour12.txt"), 1, image);
  if (image == null) return;
  images.push_back(image);
  for (int mode = 0; mode < NumModes; mode++)
    foreach (image.msgs[mode][i]) if (image.msgs[mode][i].hops == 12) long_messages++;
  if (long_messages == 0) fail($sformatf("%s holds no twelve-hop message", image.path));
  arm_watchdog(longint'(16) * image.cycle_len + 400000);
  start_traffic(images);
  wait_cycles_of_schedule(8);
  stop_traffic();
  for (int mode = 0; mode < NumModes; mode++)
    foreach (image.msgs[mode][i]) begin
      tb_msg_t msg = image.msgs[mode][i];
      string   key = scoreboard.message_key(image, msg);
      if (msg.hops != 12 || !tb_image::is_buffered(msg)) continue;
      if (!scoreboard.sample_count.exists(key) && scoreboard.mode_seen.exists($sformatf("%s/%0d", image.path, mode)))
        fail($sformatf("twelve-hop message %0d->%0d port %0d never read", msg.src, msg.dst, msg.port));
      else if (scoreboard.sample_count.exists(key))
        note($sformatf(
             "twelve-hop message %0d->%0d port %0d: latency %0d, formula %0d, %0d samples",
             msg.src,
             msg.dst,
             msg.port,
             scoreboard.latency_min[key],
             spec_latency(
                 msg.routers, msg.words + 2
             ),
             scoreboard.sample_count[key]
             ));
    end

  // thirteen hops from tile 0: no eject code fits
  dirs  = '{2, 2, 2, 1, 0, 0, 0, 1, 2, 2, 2, 1, 0};
  route = route_of(dirs);
  apb.read_ok(be_route_reg(0, 11), prior);
  if (ppn_model_route_ok(0, 11, route) != 0) fail("model accepts a thirteen-hop route");
  apb.write_refused(be_route_reg(0, 11), route, "thirteen-hop BE route");
  apb.read_ok(be_route_reg(0, 11), value);
  if (value != prior) fail($sformatf("refused BE route write changed the entry to 0x%08h", value));

  // north then west from tile 5 to tile 0
  dirs  = '{0, 3};
  route = route_of(dirs);
  apb.read_ok(be_route_reg(5, 0), prior);
  if (ppn_model_route_ok(5, 0, route) != 0) fail("model accepts a route that breaks west-first");
  apb.write_refused(be_route_reg(5, 0), route, "BE route breaking west-first");
  apb.read_ok(be_route_reg(5, 0), value);
  if (value != prior) fail($sformatf("refused BE route write changed the entry to 0x%08h", value));

  // twelve hops from tile 0 to tile 15, west-first
  dirs  = '{2, 2, 2, 1, 0, 0, 0, 1, 2, 2, 2, 1};
  route = route_of(dirs);
  if (ppn_model_route_ok(0, 15, route) != 1) fail("model refuses a legal twelve-hop route");
  apb.read_ok(be_route_reg(0, 15), prior);
  apb.write_ok(be_route_reg(0, 15), route);
  apb.read_ok(be_route_reg(0, 15), value);
  if (value[25:0] != route) fail($sformatf("BE route reads 0x%08h after writing 0x%07h", value, route));
  if (be_wanted()) begin
    be = new(axi);
    be.receiving = 1;
    fork
      be.receiver(15);
    join_none
    for (int k = 0; k < 8; k++) be.send_one(0, 15, k % 2, 1 + rnd(MaxWords));
    be.drain(20000);
    note($sformatf("twelve-hop BE route: %s", be.summary()));
    check_be_drops();
  end else note("twelve-hop BE route end to end: not run (+BE_LOAD=1 turns it on)");
  apb.write_ok(be_route_reg(0, 15), prior);
  check_health();
endtask

// rx_atomic: reads of one RX buffer placed across its arrivals while the sender rewrites it
task automatic test_rx_atomic();
  tb_image image;
  tb_msg_t target;
  int best_gap = -1;
  int reads = 0;
  int spanning = 0;
  longint deadline;
  bit rewriting;

  arm_watchdog(400000);
  power_on_reset();
  bring_up(case_path("IMAGE", "dense.txt"), 1, image);
  if (image == null) return;

  // the buffer of mode 0 with the shortest gap between arrivals
  foreach (image.msgs[0][i]) begin
    tb_msg_t msg = image.msgs[0][i];
    int gap = image.cycle_len;
    if (!tb_image::is_buffered(msg)) continue;
    foreach (image.msgs[0][k]) begin
      tb_msg_t other = image.msgs[0][k];
      int distance = (other.delivery - msg.delivery + image.cycle_len) % image.cycle_len;
      if (k != i && tb_image::is_buffered(
              other
          ) && other.dst == msg.dst && other.port == msg.port && distance < gap && distance > 0)
        gap = distance;
    end
    if (best_gap < 0 || gap < best_gap) begin
      best_gap = gap;
      target   = msg;
    end
  end
  if (best_gap < 0) begin
    fail("no data message in mode 0");
    return;
  end
  note($sformatf(
       "RX buffer %0d of tile %0d, from tile %0d, shortest gap between arrivals %0d ticks",
       target.port,
       target.dst,
       target.src,
       best_gap
       ));
  arm_watchdog(longint'(310) * image.cycle_len + 400000);

  // the sender writes a new copy back to back
  rewriting = 1;
  fork
    while (rewriting) begin
      tb_axi_txn txn;
      write_tx(target.src, target.port, target.words, txn, 1);
      axi[target.src].tick();
    end
  join_none

  deadline = scoreboard.timeline.cycle_start(current_cycle() + 300);
  while (scoreboard.now_of(
      noc_cycle
  ) < deadline && spanning < 100) begin
    tb_axi_txn txn;
    longint next = scoreboard.timeline.cycle_start(current_cycle() + 1) + target.delivery;

    wait_until_now(next - 2 - rnd(40));
    axi[target.dst].tick();
    read_rx(target.dst, target.port, txn);
    reads++;
    if (!txn.lost && scoreboard.now_of(txn.start_cycle) <= next && scoreboard.now_of(txn.end_cycle) >= next) spanning++;
  end
  rewriting = 0;
  axi[target.src].write_lock.get();
  axi[target.src].write_lock.put();
  note($sformatf("%0d reads, %0d spanned an arrival", reads, spanning));
  if (spanning == 0) fail("no read spanned an arrival, atomicity not exercised");
  check_health();
endtask

// model_rules: every bad case refused with its rule, every good case accepted
task automatic test_model_rules();
  int bad = 0;
  int good = 0;
  for (int i = 0; tb_glob({cases_dir, "/*.txt"}, i) != ""; i++) begin
    string path = tb_glob({cases_dir, "/*.txt"}, i);
    string base = path.substr(cases_dir.len() + 1, path.len() - 1);
    int status = ppn_model_load(path);
    if (base.len() >= 4 && base.substr(0, 3) == "bad_") begin
      int rule = tb_expected_rule(path);
      bad++;
      if (rule == -2) fail($sformatf("%s: no rule named in its name or comments", base));
      else if (status != rule)
        fail($sformatf("%s: model returned %0d (%s), rule %0d expected", base, status, ppn_model_error(), rule));
      else $display("MODEL %s refused (%0d): %s", base, status, ppn_model_error());
    end else begin
      good++;
      if (status != 0) fail($sformatf("%s: model refused it with %0d (%s)", base, status, ppn_model_error()));
      else $display("MODEL %s accepted, %0d messages, cycle %0d", base, ppn_model_msg_count(0), ppn_model_cycle_len());
    end
  end
  note($sformatf("%0d bad cases, %0d good cases", bad, good));
  if (bad == 0) fail($sformatf("no bad_*.txt case in %s", cases_dir));
  if (good == 0) fail($sformatf("no good case in %s", cases_dir));
endtask

// be_transient: a BE tail lost on one link must not hold its VC
task automatic test_be_transient();
  tb_image image;
  tb_image images[$];
  int src = 5;
  int port = 1;
  int dst = 7;
  int vc = 0;
  bit hit = 0;
  longint deadline;

  arm_watchdog(400000);
  power_on_reset();
  bring_up(case_path("IMAGE", "dense.txt"), 1, image);
  if (image == null) return;
  images.push_back(image);
  arm_watchdog(longint'(20) * image.cycle_len + 400000);
  start_traffic(images);
  be = new(axi);
  be.receiving = 1;
  fork
    be.receiver(dst);
  join_none

  // the first packet's tail vanishes between routers 5 and 6
  fork
    be.send_one(src, dst, vc, 1);
  join_none
  deadline = noc_cycle + 20000;
  while (!hit && noc_cycle < deadline) begin
    @(negedge clk_noc);
    if (router_out_seen[src][port].valid && router_out_seen[src][port].cls == ClassBe &&
        router_out_seen[src][port].tail && router_out_seen[src][port].vc == vc) begin
      // The register is overwritten rather than forced: a forced register would also lose the router's
      // write on the next edge, which would make the transient two flits long.
      assertions_off();
      dut.router_out_flit[5][1].valid = 1'b0;
      hit = 1;
      assertions_on();
    end
  end
  if (!hit) begin
    fail("the BE packet never crossed router 5's east output");
    stop_traffic();
    return;
  end
  foreach (be.expected[src][dst][vc][i]) be.expected[src][dst][vc][i].optional = 1;

  // later packets on that VC
  noc_cycles(50);
  for (int k = 0; k < 12; k++) be.send_one(src, dst, vc, 1 + rnd(MaxWords));
  be.drain(20000);
  note(be.summary());
  check_be_drops();
  if (be.received < 12) fail($sformatf("%0d of 12 later packets on vc %0d arrived", be.received, vc));
  stop_traffic();

  // router 6 closes the cut worm with a poisoned tail, so the destination rejects that one packet
  error_expected[CountRejects][dst] = 1;
  check_error_counters();
endtask

// one per-tile counter on every tile against the counts the stimulus gives
task automatic expect_tile_counts(string name, logic [31:0] offset, int expected[N]);
  logic [31:0] value;
  for (int t = 0; t < N; t++) begin
    apb.read_ok(tile_reg(t, offset), value);
    if (value != 32'(expected[t])) fail($sformatf("tile %0d: %s %0d, %0d expected", t, name, value, expected[t]));
  end
endtask

// count_sched_errors: an uncorrectable TX entry at one tile and an uncorrectable guard window at another
task automatic test_count_sched_errors();
  tb_image image;
  logic [77:0] word;
  logic [31:0] value;
  int expected[N];
  int done[$];
  int plain[$];
  int entry_tile;
  int window_tile;
  int bit_a;
  int bit_b;
  int roots = 0;

  // two tiles that neither send syncs nor attach the manager, so that the rest of the network keeps its time
  // and its decisions
  for (int t = 0; t < N; t++) if (!(t inside {Cfg.time_master, Cfg.mgr_tile_a, Cfg.mgr_tile_b})) plain.push_back(t);
  plain.shuffle();
  entry_tile = plain[0];
  window_tile = plain[1];

  arm_watchdog(400000);
  power_on_reset();
  bring_up(case_path("IMAGE", "dense.txt"), 1, image);
  if (image == null) return;
  arm_watchdog(longint'(16) * image.cycle_len + 400000);
  wait_cycles_of_schedule(1);
  foreach (expected[t]) expected[t] = 0;
  expect_tile_counts("SCHED_ERRORS before the errors", TileSchedErrors, expected);

  // two bits of the first TX entry of every valid mode in bank 1
  for (int mode = 0; mode < NumModes; mode++) begin
    int root;
    int seen[$];
    pwr_backdoor(entry_tile, PwrRamEntries, 1024 + mode, 0, word);
    root = int'(word[PtrW-1:0]);
    seen = done.find(x) with (x == root);
    if (!word[3*PtrW] || root == 0 || seen.size() != 0) continue;
    done.push_back(root);
    pwr_backdoor(entry_tile, PwrRamEntries, 1024 + root, 0, word);
    bit_a = rnd(EntryCodeW);
    bit_b = (bit_a + 1 + rnd(EntryCodeW - 1)) % EntryCodeW;
    word[bit_a] ^= 1'b1;
    word[bit_b] ^= 1'b1;
    pwr_backdoor(entry_tile, PwrRamEntries, 1024 + root, 1, word);
    roots++;
  end
  if (roots == 0) begin
    fail($sformatf("tile %0d has no TX list in bank 1", entry_tile));
    return;
  end

  // two bits of the first window of every mode in bank 1
  done.delete();
  apb.write_ok(RegSchedBankSel, 1);
  for (int mode = 0; mode < NumModes; mode++) begin
    int root;
    int seen[$];
    if (!image.mode_used(mode)) continue;
    apb.read_ok(tile_reg(window_tile, TileGuardRoot + 32'(4 * mode)), value);
    root = int'(value[9:0]);
    seen = done.find(x) with (x == root);
    if (seen.size() != 0) continue;
    done.push_back(root);
    pwr_backdoor(window_tile, PwrRamWindows, 1024 + root, 0, word);
    bit_a = rnd(WinCodeW);
    bit_b = (bit_a + 1 + rnd(WinCodeW - 1)) % WinCodeW;
    word[bit_a] ^= 1'b1;
    word[bit_b] ^= 1'b1;
    pwr_backdoor(window_tile, PwrRamWindows, 1024 + root, 1, word);
  end
  note($sformatf("uncorrectable: %0d TX list heads at tile %0d, %0d first windows at tile %0d", roots, entry_tile,
                 done.size(), window_tile));

  // one count per latched cause, however often the walkers meet the words again
  wait_cycles_of_schedule(2);
  apb.read_ok(RegTileStopped, value);
  if (!value[entry_tile]) fail($sformatf("TILE_STOPPED 0x%04h, tile %0d stopped expected", value[15:0], entry_tile));
  apb.read_ok(RegTileCutoff, value);
  if (!value[window_tile])
    fail($sformatf("TILE_CUTOFF 0x%04h, tile %0d cut off expected", value[15:0], window_tile));
  expected[entry_tile] = 1;
  expected[window_tile] = 1;
  expect_tile_counts("SCHED_ERRORS after the errors", TileSchedErrors, expected);
  wait_cycles_of_schedule(3);
  expect_tile_counts("SCHED_ERRORS three cycles later", TileSchedErrors, expected);

  // a GUARD_CLEAR halfway through a cycle lets the next read of a bad window count again
  wait_cycles_of_schedule(1);
  noc_cycles(image.cycle_len / 2);
  apb.write_ok(RegGuardClear, 32'(1) << window_tile);
  wait_cycles_of_schedule(2);
  expected[window_tile] = 2;
  expect_tile_counts("SCHED_ERRORS after GUARD_CLEAR", TileSchedErrors, expected);

  // a clear, then no new cause
  apb.write_ok(tile_reg(entry_tile, TileSchedErrors), 0);
  wait_cycles_of_schedule(2);
  expected[entry_tile] = 0;
  expect_tile_counts("SCHED_ERRORS after its clear", TileSchedErrors, expected);
endtask

// A BE packet whose head is bent at its source by a one-flit fault. Every BE route out of tile 0 starts east or
// south, so the misroute fault kind turns its first code into north or west, off the mesh at router 0.
task automatic test_count_route_error();
  tb_image image;
  tb_image images[$];
  logic [31:0] value;
  int expected[N];
  int src = 0;
  int dst = 1 + rnd(N - 1);
  int vc = rnd(NumVc);
  int words = 1 + rnd(MaxWords);
  longint deadline;

  arm_watchdog(400000);
  power_on_reset();
  bring_up(case_path("IMAGE", "dense.txt"), 1, image);
  if (image == null) return;
  images.push_back(image);
  arm_watchdog(longint'(20) * image.cycle_len + 400000);
  start_traffic(images);
  be = new(axi);
  be.receiving = 1;
  fork
    be.receiver(dst);
  join_none
  apb.read_ok(tile_reg(src, TileBeRoute + 32'(4 * dst)), value);
  if (!(value[1:0] inside {2'd1, 2'd2})) fail($sformatf("BE route %0d->%0d 0x%07h starts neither east nor south", src,
                                                        dst, value));

  fault_inject(FaultMisroute, src, noc_cycle, 1, PickBeHead);
  be.send_one(src, dst, vc, words);
  deadline = noc_cycle + 20000;
  while (!fault_site.fault_transient_done(src, FaultMisroute) && noc_cycle < deadline) @(negedge clk_noc);
  if (!fault_site.fault_transient_done(src, FaultMisroute)) fail("the BE head never left the NI");
  noc_cycles(200);
  fault_release();
  foreach (be.expected[src][dst][vc][i]) be.expected[src][dst][vc][i].optional = 1;

  // the head is refused once, and every flit of the packet is discarded at router 0
  foreach (expected[t]) expected[t] = 0;
  expected[src] = 1;
  expect_tile_counts("ROUTE_ERRORS", TileRouteErrors, expected);
  expected[src] = words + 2;
  expect_tile_counts("BE_DISCARDS", TileBeDiscards, expected);
  expected[src] = 0;
  expect_tile_counts("BE_REJECTS", TileBeRejects, expected);
  expect_tile_counts("BE_DROPS", TileBeDrops, expected);

  // the route itself is good
  be.send_one(src, dst, vc, words);
  be.drain(20000);
  note(be.summary());
  if (be.received != 1) fail($sformatf("%0d packets arrived after the bent one, 1 expected", be.received));
  expected[src] = 1;
  expect_tile_counts("ROUTE_ERRORS after a good packet", TileRouteErrors, expected);
  stop_traffic();
endtask

// count_be_reject: a BE payload word flipped at its source, so that the ejector finds a bad CRC at the tail
task automatic test_count_be_reject();
  tb_image image;
  tb_image images[$];
  int expected[N];
  int src = 5;
  int dst = 7;
  int vc = rnd(NumVc);
  int words = 1 + rnd(MaxWords);
  longint deadline;

  arm_watchdog(400000);
  power_on_reset();
  bring_up(case_path("IMAGE", "dense.txt"), 1, image);
  if (image == null) return;
  images.push_back(image);
  arm_watchdog(longint'(20) * image.cycle_len + 400000);
  start_traffic(images);
  be = new(axi);
  be.receiving = 1;
  fork
    be.receiver(dst);
  join_none

  fault_inject(FaultCorrupt, src, noc_cycle, 1, PickBeBody);
  be.send_one(src, dst, vc, words);
  deadline = noc_cycle + 20000;
  while (!fault_site.fault_transient_done(src, FaultCorrupt) && noc_cycle < deadline) @(negedge clk_noc);
  if (!fault_site.fault_transient_done(src, FaultCorrupt)) fail("no BE payload flit left the NI");
  noc_cycles(200);
  fault_release();
  foreach (be.expected[src][dst][vc][i]) be.expected[src][dst][vc][i].optional = 1;

  foreach (expected[t]) expected[t] = 0;
  expected[dst] = 1;
  expect_tile_counts("BE_REJECTS", TileBeRejects, expected);
  expected[dst] = 0;
  expect_tile_counts("BE_DROPS", TileBeDrops, expected);
  expect_tile_counts("BE_DISCARDS", TileBeDiscards, expected);
  expect_tile_counts("ROUTE_ERRORS", TileRouteErrors, expected);

  // the next packet is taken
  be.send_one(src, dst, vc, words);
  be.drain(20000);
  note(be.summary());
  if (be.received != 1) fail($sformatf("%0d packets arrived after the corrupted one, 1 expected", be.received));
  if (be.poisoned != 0) fail($sformatf("%0d poisoned packets read", be.poisoned));
  expected[dst] = 1;
  expect_tile_counts("BE_REJECTS after a good packet", TileBeRejects, expected);
  stop_traffic();
endtask

// the resources a BE packet crosses on the route the model gives its source for that destination
function automatic logic [MaxRes-1:0] be_path(int src, int dst);
  return route_resources(src, RouteW'(ppn_model_be_route(src, dst)));
endfunction

// count_be_discard: a link that BE routes cross and no TT message of modes.txt does is fenced by FENCE_SET,
// and BE packets are sent over it
// BE links that the image's routes cross and its TT messages keep off
function automatic void be_only_links(tb_image image, ref int links[$]);
  for (int res = LinkResBase; res < MaxRes; res++) begin
    bit tt_used = 0;
    bit be_used = 0;
    for (int mode = 0; mode < NumModes; mode++)
      foreach (image.msgs[mode][i]) if (msg_path(image, image.msgs[mode][i])[res]) tt_used = 1;
    for (int s = 0; s < N; s++) for (int d = 0; d < N; d++) if (s != d && be_path(s, d)[res]) be_used = 1;
    if (be_used && !tt_used) links.push_back(res);
  end
endfunction

task automatic test_count_be_discard();
  tb_image image;
  int links[$];
  int pairs[$];
  int zero[N];
  int link;
  int up_tile;
  int up_port;
  int packets = 8;
  int flits = 0;
  int held = 0;
  longint c;
  longint clear_cycle;
  longint last;

  agree_start(image, 16);
  if (image == null) return;
  be_only_links(image, links);
  if (links.size() == 0) begin
    fail($sformatf("%s has no link that BE routes cross and TT messages keep off", image.path));
    return;
  end
  link = links[rnd(links.size())];
  fault_site.link_ends(link, up_tile, up_port);
  for (int s = 0; s < N; s++) for (int d = 0; d < N; d++) if (s != d && be_path(s, d)[link]) pairs.push_back(s * N + d);
  note($sformatf("%s fenced, %0d BE routes cross it, router %0d drives it", res_name(link), pairs.size(), up_tile));
  c = current_cycle() + 2;
  last = c + 12;
  fork
    agree_track(c - 1, last);
  join_none

  // Light load on every route that keeps off the link. The senders pause longer than the readers, so that no
  // receive queue backs up into the mesh and the drain at the end stays short.
  be = new(axi);
  be.send_gap_min = 48;
  foreach (pairs[i]) be.avoid_pair[pairs[i] / N][pairs[i] % N] = 1;
  be.start();

  // packets over the fenced link
  applied_fence(link, 1, c, 20);
  for (int k = 0; k < packets; k++) begin
    int pair = pairs[rnd(pairs.size())];
    int words = 1 + rnd(MaxWords);
    be.send_one(pair / N, pair % N, k % NumVc, words);
    flits += words + 2;
  end
  noc_cycles(600);
  foreach (pairs[i]) for (int vc = 0; vc < NumVc; vc++) held += be.expected[pairs[i] / N][pairs[i] % N][vc].size();
  if (held != packets) fail($sformatf("%0d of %0d packets sent over the fenced link arrived", packets - held, packets));
  foreach (pairs[i])
    for (int vc = 0; vc < NumVc; vc++)
      foreach (be.expected[pairs[i] / N][pairs[i] % N][vc][k]) be.expected[pairs[i] / N][pairs[i] % N][vc][k].optional = 1;
  error_expected[CountDiscards][up_tile] = flits;
  note($sformatf("%0d packets of %0d flits sent toward the fenced link in cycles %0d to %0d", packets, flits, c,
                 current_cycle()));
  check_error_counters();

  // cleared, the same routes deliver and count nothing
  clear_cycle = current_cycle() + 1;
  if (clear_cycle + 3 > last) begin
    fail($sformatf("cycle %0d reached before the clear", current_cycle()));
    return;
  end
  applied_fence(link, 0, clear_cycle, 20);
  for (int vc = 0; vc < NumVc; vc++) begin
    int pair = pairs[rnd(pairs.size())];
    be.send_one(pair / N, pair % N, vc, 1 + rnd(MaxWords));
  end
  be.drain(20000);
  note($sformatf("fence cleared in cycle %0d, load drained in cycle %0d: %s", clear_cycle, current_cycle(),
                 be.summary()));
  agree_finish(last);
  agree_diag_end(image, last);
  foreach (zero[t]) zero[t] = 0;
  expect_tile_counts("BE_DROPS", TileBeDrops, zero);
  agree_health(16'h0000);
endtask

// one packet whose tail the armed fault takes, then one more on its VC, which must be the only one to arrive
task automatic lose_tail(int src, int dst, int vc, int link);
  int received = be.received_at[dst];
  int net = dst * NumPorts + PortLocal;
  int tile;
  int port;
  longint deadline = noc_cycle + 20000;

  if (link < 0) fault_inject_eject(FaultDrop, dst, noc_cycle, 1, PickBeTail);
  else begin
    fault_site.link_ends(link, tile, port);
    net = tile * NumPorts + port;
    fault_inject(FaultDrop, link, noc_cycle, 1, PickBeTail);
  end
  be.send_one(src, dst, vc, 1 + rnd(MaxWords));
  while (!fault_done[net] && noc_cycle < deadline) @(negedge clk_noc);
  if (!fault_done[net]) begin
    fail($sformatf("no BE tail of %0d->%0d crossed router output %0d.%0d", src, dst, net / NumPorts, net % NumPorts));
    fault_release();
    return;
  end
  foreach (be.expected[src][dst][vc][i]) be.expected[src][dst][vc][i].optional = 1;
  be.send_one(src, dst, vc, 1 + rnd(MaxWords));
  while (be.received_at[dst] == received && noc_cycle < deadline) @(negedge clk_noc);
  noc_cycles(200);
  fault_release();
  if (be.received_at[dst] != received + 1)
    fail($sformatf("%0d packets arrived at tile %0d, only the one after the lost tail expected",
                   be.received_at[dst] - received, dst));
  if (be.expected[src][dst][vc].size() != 0) fail($sformatf("the packet after the lost tail is missing at tile %0d", dst));
endtask

// count_be_lost_tail: a BE packet loses its tail on the destination's eject output, so that the next head on its VC
// reaches the ejector in the tail's place, and another on a link of its route, where the next router closes the
// worm with a poisoned tail
task automatic test_count_be_lost_tail();
  tb_image image;
  logic [MaxRes-1:0] path;
  int links[$];
  int zero[N];
  int src;
  int dst;
  int link;
  int vc = rnd(NumVc);
  longint c;
  longint last;

  agree_start(image, 16);
  if (image == null) return;
  dst = rnd(N);
  src = (dst + 1 + rnd(N - 1)) % N;
  path = be_path(src, dst);
  for (int res = LinkResBase; res < MaxRes; res++) if (path[res]) links.push_back(res);
  link = links[rnd(links.size())];
  note($sformatf("BE packets %0d->%0d on vc %0d, the second tail lost on %s", src, dst, vc, res_name(link)));
  c = current_cycle() + 2;
  last = c + 12;
  fork
    agree_track(c - 1, last);
  join_none

  // other load keeps off the destination and the faulty link, so that the first BE tail there is the test's own
  be = new(axi);
  be.send_gap_min = 48;
  be.avoid[dst] = 1;
  for (int s = 0; s < N; s++) for (int d = 0; d < N; d++) if (s != d && be_path(s, d)[link]) be.avoid_pair[s][d] = 1;
  be.start();
  wait_until_now(tick_now(c, 0));
  foreach (zero[t]) zero[t] = 0;

  // the next head in the tail's place at the ejector
  lose_tail(src, dst, vc, -1);
  error_expected[CountRejects][dst] = 1;
  check_error_counters();
  expect_tile_counts("BE_DROPS after the eject loss", TileBeDrops, zero);

  // a poisoned tail from the router after the link
  lose_tail(src, dst, vc, link);
  error_expected[CountRejects][dst] = 2;
  check_error_counters();
  expect_tile_counts("BE_DROPS after the link loss", TileBeDrops, zero);

  be.drain(20000);
  note($sformatf("tails lost from cycle %0d, load drained in cycle %0d: %s", c, current_cycle(), be.summary()));
  agree_finish(last);
  agree_diag_end(image, last);
  agree_health(16'h0000);
endtask

// count_be_fence_cut: a link is fenced under the head of a BE packet. The flits that crossed before the fence reach
// the destination and are closed there by the next router's poisoned tail; the rest are discarded where the link
// starts.
task automatic test_count_be_fence_cut();
  tb_image image;
  logic [MaxRes-1:0] fenced;
  logic [31:0] log[$];
  int links[$];
  int pairs[$];
  int zero[N];
  int link;
  int up_tile;
  int up_port;
  int pair;
  int src;
  int dst;
  int vc = rnd(NumVc);
  int flits = MaxWords + 2;
  int left = 0;
  int arrived = 0;
  int closed = 0;
  bit watching = 1;
  bit seen = 0;
  bit err;
  longint done_now;
  longint deadline;
  longint c;
  longint clear_cycle;
  longint last;

  agree_start(image, 16);
  if (image == null) return;
  be_only_links(image, links);
  if (links.size() == 0) begin
    fail($sformatf("%s has no link that BE routes cross and TT messages keep off", image.path));
    return;
  end
  link = links[rnd(links.size())];
  fault_site.link_ends(link, up_tile, up_port);
  for (int s = 0; s < N; s++) for (int d = 0; d < N; d++) if (s != d && be_path(s, d)[link]) pairs.push_back(s * N + d);
  pair = pairs[rnd(pairs.size())];
  src = pair / N;
  dst = pair % N;
  note($sformatf("%s fenced under a packet %0d->%0d on vc %0d, router %0d drives it", res_name(link), src, dst, vc,
                 up_tile));
  c = current_cycle() + 2;
  last = c + 12;
  fork
    agree_track(c - 1, last);
  join_none

  // other load keeps off the link and the destination
  be = new(axi);
  be.send_gap_min = 48;
  be.avoid[dst] = 1;
  foreach (pairs[i]) be.avoid_pair[pairs[i] / N][pairs[i] % N] = 1;
  be.start();
  wait_until_now(tick_now(c, 0));

  // flits of the packet leaving on the link and at the destination's eject output
  fork
    while (watching) begin
      @(negedge clk_noc);
      if (router_out_seen[up_tile][up_port].valid === 1'b1 && router_out_seen[up_tile][up_port].cls == ClassBe &&
          router_out_seen[up_tile][up_port].vc == vc)
        left++;
      if (router_out_seen[dst][PortLocal].valid === 1'b1 && router_out_seen[dst][PortLocal].cls == ClassBe &&
          router_out_seen[dst][PortLocal].vc == vc) begin
        if (router_out_seen[dst][PortLocal].poison) closed++;
        else arrived++;
      end
    end
  join_none

  // the fence is written as the head leaves on the link
  fork
    be.send_one(src, dst, vc, MaxWords);
  join_none
  deadline = noc_cycle + 20000;
  while (!seen && noc_cycle < deadline) begin
    @(negedge clk_noc);
    if (router_out_seen[up_tile][up_port].valid === 1'b1 && router_out_seen[up_tile][up_port].cls == ClassBe &&
        router_out_seen[up_tile][up_port].head && router_out_seen[up_tile][up_port].vc == vc)
      seen = 1;
  end
  if (!seen) begin
    fail($sformatf("the packet's head never left router %0d on %s", up_tile, res_name(link)));
    watching = 0;
    return;
  end
  fence_write(link, 1, err, done_now);
  if (err) fail($sformatf("FENCE_SET %s refused", res_name(link)));
  noc_cycles(8);
  read_fenced(fenced);
  pop_fault_log(log);
  if (!fenced[link]) fail($sformatf("FENCED 0x%020h after FENCE_SET %s", fenced, res_name(link)));
  if (!log_holds(log, LogClassManual, link)) fail($sformatf("no manual-fence log entry for %s: %s", res_name(link),
                                                            log_list(log)));

  // past the worm timeout of the router after the link
  noc_cycles(600);
  watching = 0;
  foreach (be.expected[src][dst][vc][i]) be.expected[src][dst][vc][i].optional = 1;
  note($sformatf("fence written in cycle %0d: %0d of %0d flits left on the link, %0d reached tile %0d, %0d poisoned tails",
                 c, left, flits, arrived, dst, closed));
  if (left == 0 || left >= flits)
    fail($sformatf("the fence did not cut the packet: %0d of %0d flits left on the link", left, flits));
  if (arrived == 0 || arrived > left)
    fail($sformatf("%0d flits reached tile %0d, at least one and at most the %0d that left expected", arrived, dst, left));
  if (closed != 1) fail($sformatf("%0d poisoned tails reached tile %0d, one expected", closed, dst));
  error_expected[CountDiscards][up_tile] = flits - left;
  error_expected[CountRejects][dst] = 1;
  check_error_counters();

  // cleared, the route delivers again
  clear_cycle = current_cycle() + 1;
  if (clear_cycle + 3 > last) begin
    fail($sformatf("cycle %0d reached before the clear", current_cycle()));
    return;
  end
  applied_fence(link, 0, clear_cycle, 20);
  be.send_one(src, dst, vc, 1 + rnd(MaxWords));
  be.drain(20000);
  if (be.expected[src][dst][vc].size() != 0) fail($sformatf("the packet after the clear is missing at tile %0d", dst));
  note($sformatf("fence cleared in cycle %0d, load drained in cycle %0d: %s", clear_cycle, current_cycle(),
                 be.summary()));
  agree_finish(last);
  agree_diag_end(image, last);
  foreach (zero[t]) zero[t] = 0;
  expect_tile_counts("BE_DROPS", TileBeDrops, zero);
  agree_health(16'h0000);
endtask

// count_be_other_vc: a packet loses its tail at the ejector; a packet on the other VC is taken whole and rejects
// nothing, and only the next head on the packet's own VC rejects it
task automatic test_count_be_other_vc();
  tb_image image;
  int zero[N];
  int src;
  int dst;
  int vc = rnd(NumVc);
  int other;
  int received;
  int net;
  longint deadline;
  longint c;
  longint last;

  agree_start(image, 16);
  if (image == null) return;
  other = 1 - vc;
  dst = rnd(N);
  src = (dst + 1 + rnd(N - 1)) % N;
  net = dst * NumPorts + PortLocal;
  note($sformatf("BE packets %0d->%0d, the tail lost on vc %0d, the next packet on vc %0d", src, dst, vc, other));
  c = current_cycle() + 2;
  last = c + 12;
  fork
    agree_track(c - 1, last);
  join_none

  be = new(axi);
  be.send_gap_min = 48;
  be.avoid[dst] = 1;
  be.start();
  wait_until_now(tick_now(c, 0));
  foreach (zero[t]) zero[t] = 0;

  // the tail is lost on the eject output
  received = be.received_at[dst];
  deadline = noc_cycle + 20000;
  fault_inject_eject(FaultDrop, dst, noc_cycle, 1, PickBeTail);
  be.send_one(src, dst, vc, 1 + rnd(MaxWords));
  while (!fault_done[net] && noc_cycle < deadline) @(negedge clk_noc);
  fault_release();
  if (!fault_done[net]) begin
    fail($sformatf("no BE tail of %0d->%0d reached the eject output of tile %0d", src, dst, dst));
    return;
  end
  foreach (be.expected[src][dst][vc][i]) be.expected[src][dst][vc][i].optional = 1;

  // a head on the other VC
  be.send_one(src, dst, other, 1 + rnd(MaxWords));
  deadline = noc_cycle + 5000;
  while (be.expected[src][dst][other].size() != 0 && noc_cycle < deadline) @(negedge clk_noc);
  if (be.expected[src][dst][other].size() != 0)
    fail($sformatf("the packet on vc %0d has not reached tile %0d after 5000 cycles behind the open packet on vc %0d",
                   other, dst, vc));
  noc_cycles(200);
  check_error_counters();

  // a head on the same VC
  be.send_one(src, dst, vc, 1 + rnd(MaxWords));
  deadline = noc_cycle + 20000;
  while ((be.expected[src][dst][vc].size() != 0 || be.expected[src][dst][other].size() != 0) && noc_cycle < deadline)
    @(negedge clk_noc);
  noc_cycles(200);
  if (be.expected[src][dst][vc].size() != 0 || be.expected[src][dst][other].size() != 0)
    fail($sformatf("packets on vc %0d and %0d still missing at tile %0d after the head on vc %0d", vc, other, dst, vc));
  if (be.received_at[dst] != received + 2)
    fail($sformatf("%0d packets arrived at tile %0d, two expected", be.received_at[dst] - received, dst));
  error_expected[CountRejects][dst] = 1;
  check_error_counters();
  expect_tile_counts("BE_DROPS", TileBeDrops, zero);

  be.drain(20000);
  note($sformatf("tail lost from cycle %0d, load drained in cycle %0d: %s", c, current_cycle(), be.summary()));
  agree_finish(last);
  agree_diag_end(image, last);
  agree_health(16'h0000);
endtask

`include "tb_guard_limit.svh"
`include "tb_slow_read.svh"
`include "tb_apb_pwdata.svh"

// Each test runs in a process of its own. Tasks are inlined where they are called, and one dispatcher
// calling every test became a single C++ function that took the compiler most of an hour.
bit test_go = 1'b0;
bit test_done = 1'b0;
int test_matched = 0;

`define TB_TEST(name) \
  initial begin \
    wait (test_go); \
    if (test_name == `"name`") begin \
      test_matched++; \
      test_``name(); \
      test_done = 1'b1; \
    end \
  end

`TB_TEST(tt_latency)
`TB_TEST(cold_start)
`TB_TEST(prestart_block)
`TB_TEST(noc_reset)
`TB_TEST(tile_reset)
`TB_TEST(commit)
`TB_TEST(commit_switch)
`TB_TEST(detour12)
`TB_TEST(rx_atomic)
`TB_TEST(model_rules)
`TB_TEST(be_transient)
`TB_TEST(fault_sweep)
`TB_TEST(fault_sweep_table)
`TB_TEST(fault_master_tile)
`TB_TEST(diag_router_fault)
`TB_TEST(transient_tile)
`TB_TEST(transient_link)
`TB_TEST(fence_late_reports)
`TB_TEST(mode_switch)
`TB_TEST(branch_tick_event)
`TB_TEST(detour_link)
`TB_TEST(detour_router)
`TB_TEST(decision_lost_both)
`TB_TEST(decision_differ)
`TB_TEST(fence_refused_attachment)
`TB_TEST(agree_stale_copy)
`TB_TEST(report_cutoff)
`TB_TEST(stopped_bank_switch)
`TB_TEST(rejoin_after_switch)
`TB_TEST(commit_late)
`TB_TEST(commit_bank_locked)
`TB_TEST(rejoin_late_copy)
`TB_TEST(late_sync_start)
`TB_TEST(late_sync_delay)
`TB_TEST(pwr_accept)
`TB_TEST(pwr_deny)
`TB_TEST(pwr_late_accept)
`TB_TEST(pwr_qactive)
`TB_TEST(pwr_perf)
`TB_TEST(pwr_tile_reset)
`TB_TEST(gated_tile_be)
`TB_TEST(be_stall_drop)
`TB_TEST(axi_mixed)
`TB_TEST(firmware_sequence)
`TB_TEST(scrub)
`TB_TEST(ecc_walk_fatal)
`TB_TEST(rx_back_to_back)
`TB_TEST(fence_clear_healthy)
`TB_TEST(fence_clear_refault)
`TB_TEST(stop_two_cycles)
`TB_TEST(stop_three_cycles)
`TB_TEST(stop_with_fault)
`TB_TEST(stop_at_commit)
`TB_TEST(stop_on_fault_path)
`TB_TEST(stop_two_at_commit)
`TB_TEST(stop_over_commit)
`TB_TEST(count_sched_errors)
`TB_TEST(count_route_error)
`TB_TEST(count_be_reject)
`TB_TEST(count_be_discard)
`TB_TEST(count_be_lost_tail)
`TB_TEST(count_be_fence_cut)
`TB_TEST(count_be_other_vc)
`TB_TEST(replica_latency)
`TB_TEST(replica_two_pairs)
`TB_TEST(replica_axi_burst)
`TB_TEST(replica_transient)
`TB_TEST(replica_marking)
`TB_TEST(replica_reset)
`TB_TEST(replica_sweep)
`TB_TEST(replica_sweep_table)
`TB_TEST(replica_sweep_ci)
`TB_TEST(replica_sweep_ci_table)
`TB_TEST(replica_detour)
`TB_TEST(guard_limit_lower)
`TB_TEST(tile_reset_slow_read)
`TB_TEST(apb_read_pwdata)

`undef TB_TEST

task automatic run_test(string name);
  test_name = name;
  test_go = 1'b1;
  #1;
  if (test_matched != 1) begin
    fail($sformatf("no test named %s", name));
    return;
  end
  wait (test_done);
endtask

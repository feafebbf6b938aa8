// be_guard_loss: BE packets sent before the tile runs and while it is cut off are lost without a count
task automatic test_be_guard_loss();
  tb_image image;
  tb_image images[$];
  int tile;
  int dst;
  int before_sent;
  logic [31:0] value;
  longint cut_from;
  longint cut_to;
  bit ok;

  arm_watchdog(400000);
  power_on_reset();
  tile = random_tile(-1, -1);
  do dst = rnd(N); while (dst == tile);
  firmware_load(case_path("IMAGE", "dense.txt"), 1, image);
  if (image == null) return;
  images.push_back(image);
  write_all_tx(images);
  be = new(axi);
  be.receiving = 1;
  for (int t = 0; t < N; t++) begin
    automatic int sink = t;
    fork
      be.receiver(sink);
    join_none
  end

  // before the start: the NI sends, the guardian passes nothing
  silent_clear();
  silent_count_on = 1;
  for (int k = 0; k < 3; k++) be_send_lost(tile, dst, k % NumVc, 1 + rnd(MaxWords));
  noc_cycles(200);
  silent_count_on = 0;
  if (silent_ni_be_tails[tile] != 3 || silent_guard_be_flits[tile] != 0)
    fail($sformatf("tile %0d before the start: %0d BE tails out of the NI, three expected, %0d BE flits through the guardian",
                   tile, silent_ni_be_tails[tile], silent_guard_be_flits[tile]));
  firmware_commit(1, ok);
  if (!ok) return;
  scoreboard.start(last_epoch, image);
  arm_watchdog(longint'(40) * image.cycle_len + 300000);

  // BE load on every tile, then the tile cut off by a fence while its sender pauses
  silent_clear();
  silent_watch_on = 1;
  be.sending = 1;
  for (int t = 0; t < N; t++) begin
    automatic int source = t;
    fork
      be.sender(source);
    join_none
  end
  wait_cycles_of_schedule(3);
  be.pause[tile] = 1;
  apb.write_ok(RegDiagThreshold, 255);

  // fence and clears late in a cycle, after the tile's last TT message, to avoid cutting a message in two
  wait_until_now(tick_now(current_cycle() + 1, image.cycle_len - 40));
  apb.write_ok(RegFenceSet, tile);
  noc_cycles(4);
  apb.read_ok(RegTileCutoff, value);
  if (value[15:0] != 16'(1 << tile)) fail($sformatf("TILE_CUTOFF 0x%04h, tile %0d alone expected", value[15:0], tile));
  cut_from = scoreboard.now_of(noc_cycle);
  for (int k = 0; k < 3; k++) be_send_lost(tile, dst, k % NumVc, 1 + rnd(MaxWords));
  wait_until_now(tick_now(current_cycle() + 2, image.cycle_len - 40));
  cut_to = scoreboard.now_of(noc_cycle);
  apb.write_ok(RegFenceClear, tile);
  noc_cycles(4);
  apb.read_ok(RegTileCutoff, value);
  if (value[15:0] != 16'(1 << tile))
    fail($sformatf("TILE_CUTOFF 0x%04h after the fence was lifted, tile %0d until GUARD_CLEAR expected", value[15:0],
                   tile));
  apb.write_ok(RegGuardClear, 32'(1 << tile));
  noc_cycles(4);
  apb.read_ok(RegTileCutoff, value);
  if (value[15:0] != 0) fail($sformatf("TILE_CUTOFF 0x%04h after GUARD_CLEAR", value[15:0]));
  be.pause[tile] = 0;
  before_sent = be.sent;
  wait_cycles_of_schedule(4);
  be.drain(40000);
  silent_watch_on = 0;

  // the cut-off: three tails out of the NI, no BE flit through the guardian
  if (silent_count_in(silent_ni_be_tail[tile], cut_from, cut_to) != 3)
    fail($sformatf("tile %0d: %0d BE tails left the NI while cut off, three expected", tile,
                   silent_count_in(silent_ni_be_tail[tile], cut_from, cut_to)));
  if (silent_count_in(silent_guard_be[tile], cut_from, cut_to) != 0)
    fail($sformatf("tile %0d: %0d BE flits passed the guardian while cut off", tile,
                   silent_count_in(silent_guard_be[tile], cut_from, cut_to)));
  if (silent_count_in(silent_guard_be[tile], cut_to, scoreboard.now_of(noc_cycle)) == 0)
    fail($sformatf("tile %0d: no BE flit passed the guardian after GUARD_CLEAR", tile));
  if (be.sent == before_sent || be.received != be.sent || be.lost != 0)
    fail($sformatf("BE after the clear: %s", be.summary()));
  note($sformatf("tile %0d: six BE packets to tile %0d blocked before the start and while cut off; %s", tile, dst,
                 be.summary()));
  for (int t = 0; t < N; t++) begin
    apb.read_ok(tile_reg(t, TileBeDrops), value);
    if (value != 0) fail($sformatf("tile %0d: BE_DROPS %0d", t, value));
  end

  apb.read_ok(RegFaultLogCount, value);
  if (value[4:0] != 1) fail($sformatf("FAULT_LOG_COUNT 0x%08h, the manual fence alone expected", value));
  check_health();
endtask

initial begin
  wait (test_go);
  if (test_name == "be_guard_loss") begin
    test_matched++;
    test_be_guard_loss();
    test_done = 1'b1;
  end
end

// guard_limit_lower: GUARD_LIMIT lowered while violation cycles are counted
localparam logic [31:0] RegGuardLimit = 32'h03C;
localparam int LimitTile = 6;
localparam int LimitWindowStart = 21;
localparam int LimitWindowLength = 3;
localparam longint LimitNever = 64'h7FFF_FFFF_FFFF_FFFF;

// TILE_CUTOFF read back to back until a tick; a read completing on tick r shows the state of tick r - 1, which must
// hold the cut-off exactly from set_from on
task automatic limit_watch_cutoff(longint set_from, longint last_tick, string what);
  logic [31:0] value;
  longint shown;
  while (scoreboard.now_of(noc_cycle) < last_tick) begin
    apb.read_ok(RegTileCutoff, value);
    shown = scoreboard.now_of(noc_cycle) - 1;
    if (value[15:0] != ((shown >= set_from) ? 16'(1 << LimitTile) : 16'h0))
      fail($sformatf("%s: TILE_CUTOFF 0x%04h for tick %0d, tile %0d %s expected", what, value[15:0], shown, LimitTile,
                     (shown >= set_from) ? "cut off" : "not cut off"));
  end
endtask

// one cycle of the tile's message: the cut-off before it, the flits out of its router, then the counts on tick 60;
// the first cycle may have begun before the start was seen
task automatic limit_cycle(longint cycle, int violations, bit cut_before, bit cut_after, string what);
  logic [31:0] value;
  longint flits = -1;

  if (scoreboard.now_of(noc_cycle) <= tick_now(cycle, 4)) begin
    wait_until_now(tick_now(cycle, 4));
    apb.read_ok(RegTileCutoff, value);
    if (value[15:0] != (cut_before ? 16'(1 << LimitTile) : 16'h0))
      fail($sformatf("%s: TILE_CUTOFF 0x%04h at the start of cycle %0d, tile %0d %s expected", what, value[15:0],
                     cycle, LimitTile, cut_before ? "cut off" : "not cut off"));
    if (scoreboard.now_of(noc_cycle) < tick_now(cycle, LimitWindowStart - 4)) flits = router_flits(LimitTile);
  end
  if (flits < 0 && cycle != 0) fail($sformatf("%s: cycle %0d checked late", what, cycle));
  wait_until_now(tick_now(cycle, 60));
  if (flits >= 0) begin
    flits = router_flits(LimitTile) - flits;
    if (cut_before && flits != 0)
      fail($sformatf("%s: %0d flits left router %0d in cycle %0d while cut off", what, flits, LimitTile, cycle));
    if (!cut_before && flits == 0) fail($sformatf("%s: no flit left router %0d in cycle %0d", what, LimitTile, cycle));
  end
  apb.read_ok(tile_reg(LimitTile, TileGuardViolations), value);
  if (value != 32'(violations))
    fail($sformatf("%s: GUARD_VIOLATIONS %0d after cycle %0d, %0d expected", what, value, cycle, violations));
  apb.read_ok(RegTileCutoff, value);
  if (value[15:0] != (cut_after ? 16'(1 << LimitTile) : 16'h0))
    fail($sformatf("%s: TILE_CUTOFF 0x%04h in cycle %0d, tile %0d %s expected", what, value[15:0], cycle, LimitTile,
                   cut_after ? "cut off" : "not cut off"));
endtask

// a GUARD_LIMIT write that completes near a tick, and the tick it completed on
task automatic limit_write(longint cycle, int tick, int limit, output longint done_now);
  wait_until_now(tick_now(cycle, tick - 3));
  apb.write_ok(RegGuardLimit, limit);
  done_now = scoreboard.now_of(noc_cycle);
  note($sformatf("GUARD_LIMIT = %0d completed on tick %0d of cycle %0d", limit, done_now - tick_now(cycle, 0), cycle));
  if (done_now < tick_now(cycle, tick - 2) || done_now > tick_now(cycle, tick + 6))
    fail($sformatf("GUARD_LIMIT write completed on tick %0d of cycle %0d, near %0d expected",
                   done_now - tick_now(cycle, 0), cycle, tick));
endtask

// GUARD_CLEAR under the highest limit, so that no count kept from before can cut the tile off on the tick of the
// clear, then the limit for the next cycles
task automatic limit_clear(longint cycle, int limit);
  logic [31:0] value;
  longint done_now;
  limit_write(cycle, 80, 15, done_now);
  noc_cycles(8);
  apb.write_ok(RegGuardClear, 32'(1 << LimitTile));
  noc_cycles(8);
  apb.read_ok(RegTileCutoff, value);
  if (value[15:0] != 0) fail($sformatf("TILE_CUTOFF 0x%04h after GUARD_CLEAR in cycle %0d", value[15:0], cycle));
  apb.write_ok(RegGuardLimit, limit);
  if (current_cycle() != cycle) fail($sformatf("GUARD_CLEAR and limit %0d ran on into cycle %0d", limit,
                                               current_cycle()));
endtask

task automatic limit_commit(int bank, longint cycle, tb_image image);
  bit err;
  apb.write_ok(RegSchedBankSel, bank);
  apb.apb_write(RegCommitAtCycle, 32'(cycle), err);
  if (err) fail($sformatf("commit of bank %0d for cycle %0d refused in cycle %0d", bank, cycle, current_cycle()));
  else scoreboard.timeline.add_commit(cycle, image);
endtask

task automatic limit_bank(int bank);
  logic [31:0] value;
  apb.read_ok(RegStatus, value);
  if (value[StatusActiveBank] != bank[0] || value[StatusCommitPending])
    fail($sformatf("STATUS 0x%08h in cycle %0d, bank %0d active expected", value, current_cycle(), bank));
endtask

task automatic test_guard_limit_lower();
  tb_image image;
  tb_image wide;
  tb_image images[$];
  logic [31:0] narrow;
  logic [31:0] value;
  logic [63:0] status;
  logic [1:0] resp;
  longint done_now;
  int root;
  bit ok;

  arm_watchdog(400000);
  power_on_reset();

  // bank 0 holds the image as compiled, bank 1 the same image with the tile's window cut to three ticks
  firmware_load(case_path("IMAGE", "guard_limit.txt"), 0, wide);
  if (wide == null) return;
  firmware_load(case_path("IMAGE", "guard_limit.txt"), 1, image);
  if (image == null) return;
  root = ppn_model_guard_root(LimitTile, 0);
  if (32'(ppn_model_window(LimitTile, root)) != {1'b1, 11'd6, 20'(LimitWindowStart)})
    fail($sformatf("the model gives tile %0d the window 0x%08h, start %0d and length 6 expected", LimitTile,
                   ppn_model_window(LimitTile, root), LimitWindowStart));
  narrow = {1'b1, 11'(LimitWindowLength), 20'(LimitWindowStart)};
  apb.write_ok(window_reg(LimitTile, root), narrow);
  apb.read_ok(window_reg(LimitTile, root), value);
  if (value != narrow) fail($sformatf("WINDOW %0d of tile %0d reads 0x%08h, 0x%08h written", root, LimitTile, value,
                                      narrow));
  apb.write_ok(RegGuardLimit, 3);
  images.push_back(image);
  write_all_tx(images);
  firmware_commit(1, ok);
  if (!ok) return;
  scoreboard.start(last_epoch, image);
  arm_watchdog(longint'(20) * image.cycle_len + 100000);

  // three flits pass and three are blocked in every cycle, under the limit of three
  limit_cycle(0, 3, 0, 0, "limit 3");
  limit_cycle(1, 6, 0, 0, "limit 3");

  // two violation cycles counted when the limit drops to two: cut off on the tick after it reaches the tile
  limit_write(1, 98, 2, done_now);
  limit_watch_cutoff(done_now + CtlLatency + 1, done_now + CtlLatency + 8, "limit 3 lowered to 2");
  apb.read_ok(tile_reg(LimitTile, TileStat), value);
  if (!value[TileStatusCutOff]) fail($sformatf("TILE_STAT 0x%08h of tile %0d, cut off expected", value, LimitTile));
  apb.read_ok(RegIrqStatus, value);
  if (!value[IrqCutOff]) fail($sformatf("IRQ_STATUS 0x%08h, CUT_OFF expected", value));
  if (current_cycle() != 1) fail($sformatf("cut-off checks ran on into cycle %0d", current_cycle()));
  limit_cycle(2, 6, 1, 1, "cut off by the lowered limit");
  apb.read_ok(RegGuardLimit, value);
  if (value[3:0] != 2) fail($sformatf("GUARD_LIMIT reads %0d, 2 written", value[3:0]));
  axi[LimitTile].read_word(AxiTileStatus, status, resp);
  if (resp !== AxiRespOkay || !status[TileStatusCutOff])
    fail($sformatf("TILE_STATUS 0x%016h (response %0d) at tile %0d, cut off expected", status, resp, LimitTile));
  apb.write_ok(RegIrqStatus, 1 << IrqCutOff);

  // one violation cycle when the limit drops from four to three: cut off in the third
  limit_clear(3, 4);
  limit_cycle(4, 9, 0, 0, "limit 4");
  limit_write(4, 98, 3, done_now);
  limit_watch_cutoff(LimitNever, done_now + CtlLatency + 16, "limit 4 lowered to 3 after one violation cycle");
  limit_cycle(5, 12, 0, 0, "limit 3, two violation cycles");
  limit_cycle(6, 13, 0, 1, "limit 3, third violation cycle");
  apb.read_ok(RegIrqStatus, value);
  if (!value[IrqCutOff]) fail($sformatf("IRQ_STATUS 0x%08h after the third violation cycle, CUT_OFF expected", value));

  // two violation cycles, two cycles of bank 0 without one, and a limit of two written after the first of them
  limit_clear(6, 4);
  limit_cycle(7, 16, 0, 0, "limit 4");
  limit_commit(0, 9, wide);
  limit_cycle(8, 19, 0, 0, "limit 4");
  limit_cycle(9, 19, 0, 0, "bank 0, no violation");
  limit_bank(0);
  limit_write(10, 98, 2, done_now);
  limit_watch_cutoff(LimitNever, done_now + CtlLatency + 16, "limit 2 written after a cycle without violations");
  limit_commit(1, 13, image);
  limit_cycle(12, 19, 0, 0, "bank 0, no violation");
  limit_cycle(13, 22, 0, 0, "limit 2, one violation cycle after the run ended");
  limit_bank(1);
  limit_cycle(14, 23, 0, 1, "limit 2, second violation cycle");

  // release and the end-of-test counters
  apb.write_ok(RegGuardClear, 32'(1 << LimitTile));
  noc_cycles(8);
  apb.read_ok(RegTileCutoff, value);
  if (value[15:0] != 0) fail($sformatf("TILE_CUTOFF 0x%04h after the last GUARD_CLEAR", value[15:0]));
  apb.read_ok(RegTileStopped, value);
  if (value[15:0] != 0) fail($sformatf("TILE_STOPPED 0x%04h", value[15:0]));
  apb.read_ok(RegTileFailsilent, value);
  if (value[15:0] != 0) fail($sformatf("TILE_FAILSILENT 0x%04h", value[15:0]));
  apb.read_ok(RegTileRunning, value);
  if (value[15:0] != 16'hFFFF) fail($sformatf("TILE_RUNNING 0x%04h", value[15:0]));
  for (int t = 0; t < N; t++) begin
    apb.read_ok(tile_reg(t, TileCollisions), value);
    if (value != 0) fail($sformatf("tile %0d: %0d TT collisions", t, value));
    if (t == LimitTile) continue;
    apb.read_ok(tile_reg(t, TileGuardViolations), value);
    if (value != 0) fail($sformatf("tile %0d: %0d guard violations", t, value));
  end
  check_overruns();
  check_error_counters();
endtask

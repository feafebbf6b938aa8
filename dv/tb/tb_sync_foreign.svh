// sync_foreign: a tile other than the time master sends a sync-kind message in its own window

localparam logic [31:0] TileMonFails = 32'h5114;
localparam int ActionResync = 3;

// the stamp moves the receiver's time by this many ticks if it is taken
localparam int ForeignShift = 1000;

// the tile's clock crossing and the AXI read around a TIME or CYCLE read
localparam int TimeReadSlack = 64;

typedef struct {
  int     index;
  int     src;
  int     dst;
  int     port;
  int     words;
  int     instant;
  int     delivery;
  int     sync_delivery;
  longint cycle;
} foreign_pick_t;

// the rewrite on the sender's NI output
int          foreign_tile;
int          foreign_dst;
int          foreign_port;
bit          foreign_startup;
logic [63:0] foreign_stamp [2];
longint      foreign_from;
bit          foreign_armed;
bit          foreign_busy;
bit          foreign_forced [N];
int          foreign_count;
ppn_head_t   foreign_head;
logic [63:0] foreign_payload [$];
ppn_flit_t   foreign_value [N];
longint      foreign_head_edge;

initial begin
  foreign_tile = -1;
  foreign_armed = 0;
  foreign_busy = 0;
  foreign_count = 0;
  for (int t = 0; t < N; t++) foreign_forced[t] = 0;
end

// The head is rewritten to port 16 and kind 1 and the first two payload words to the stamp. The CRC of the tail is
// computed over the rewritten message in one call, because the eject monitors share the model's CRC state.
function automatic bit foreign_step(ppn_flit_t driven, output ppn_flit_t value);
  value = driven;
  if (driven.valid !== 1'b1 || driven.cls != ClassTt) return 0;
  if (!foreign_busy) begin
    ppn_head_t head = driven.data;
    if (!driven.head || noc_cycle < foreign_from || int'(head.dst) != foreign_dst || int'(head.port) != foreign_port)
      return 0;
    head.port = PortNumSync;
    head.kind = KindSync;
    head.startup = foreign_startup;
    foreign_head = head;
    foreign_payload.delete();
    foreign_busy = 1;
    foreign_head_edge = noc_cycle;
    value.data = head;
    return 1;
  end
  if (!driven.tail) begin
    logic [63:0] word = foreign_payload.size() < 2 ? foreign_stamp[foreign_payload.size()] : driven.data;
    foreign_payload.push_back(word);
    value.data = word;
    return 1;
  end
  begin
    ppn_head_t crc_head = foreign_head;
    crc_head.route = '0;
    ppn_model_crc_reset();
    ppn_model_crc_word(crc_head);
    foreach (foreign_payload[i]) ppn_model_crc_word(foreign_payload[i]);
    value.data = 64'(unsigned'(ppn_model_crc_final()));
  end
  foreign_busy = 0;
  foreign_armed = 0;
  foreign_count++;
  return 1;
endfunction

// ni_flit is the NI's output register, so the force is lifted on the falling edge and the driven value read
// just after the rising edge, as for the fault nets
for (genvar t = 0; t < N; t++) begin : gen_foreign
  always @(negedge clk_noc)
    if (foreign_forced[t]) begin
      release dut.gen_tile[t].u_tile.ni_flit;
      foreign_forced[t] = 1'b0;
    end

  always @(posedge clk_noc)
    if (foreign_armed && foreign_tile == t) begin
      ppn_flit_t driven;
      ppn_flit_t value;
      #1;
      driven = dut.gen_tile[t].u_tile.ni_flit;
      if (foreign_armed && foreign_step(driven, value)) begin
        foreign_value[t] = value;
        force dut.gen_tile[t].u_tile.ni_flit = foreign_value[t];
        foreign_forced[t] = 1'b1;
      end
    end
end

// A mode-0 message from a tile other than the master and the receiver to the receiver, with two words or more, whose
// publication lies at least gap ticks from the master's sync to the receiver. Data messages are preferred.
function automatic bit foreign_choose(tb_image image, int dst, int avoid, int gap, output foreign_pick_t pick);
  int sync_delivery = -1;
  int best = -1;
  foreach (image.msgs[0][i])
    if (image.msgs[0][i].kind == KindSync && image.msgs[0][i].dst == dst) sync_delivery = image.msgs[0][i].delivery;
  foreach (image.msgs[0][i]) begin
    tb_msg_t msg = image.msgs[0][i];
    int distance = msg.delivery - sync_delivery;
    if (msg.dst != dst || msg.src == Cfg.time_master || msg.src == avoid || msg.words < 2) continue;
    if (msg.kind != KindData && msg.kind != KindDecision) continue;
    if (gap > 0 && (sync_delivery < 0 || (distance < gap && (distance > -gap || msg.delivery < gap)))) continue;
    if (best < 0 || (msg.kind == KindData && image.msgs[0][best].kind != KindData)) best = i;
  end
  if (best < 0) return 0;
  pick.index = image.msgs[0][best].index;
  pick.src = image.msgs[0][best].src;
  pick.dst = dst;
  pick.port = image.msgs[0][best].port;
  pick.words = image.msgs[0][best].words;
  pick.instant = image.msgs[0][best].instant;
  pick.delivery = image.msgs[0][best].delivery;
  pick.sync_delivery = sync_delivery;
  return 1;
endfunction

// arms the rewrite a few ticks before the instant and waits for its tail
task automatic foreign_send(tb_image image, foreign_pick_t pick, bit startup, longint epoch);
  longint inject_now = tick_now(pick.cycle, pick.instant);
  longint shifted = inject_now + ForeignShift;
  longint shifted_cycle = (shifted - epoch) / image.cycle_len;
  longint shifted_tick = (shifted - epoch) % image.cycle_len;
  copy_key_t key;
  extra_copy_t extra;
  int done = foreign_count;

  foreign_stamp[0] = 64'(shifted);
  // a start-up sync carries an epoch, a per-cycle sync the cycle and tick of its stamp
  if (startup) foreign_stamp[1] = 64'(shifted + image.cycle_len);
  else foreign_stamp[1] = {shifted_cycle[43:0], shifted_tick[19:0]};
  foreign_tile = pick.src;
  foreign_dst = pick.dst;
  foreign_port = pick.port;
  foreign_startup = startup;
  wait_until_now(inject_now - 4);
  assertions_off();
  foreign_from = edge_of_now(inject_now + 1);
  foreign_armed = 1;

  // the eject check takes the sync in place of the message it replaced
  key.cycle = pick.cycle;
  key.tile = pick.dst;
  key.src = pick.src;
  key.port = pick.port;
  optional_copies.push_back(key);
  extra.cycle = pick.cycle;
  extra.tile = pick.dst;
  extra.src = pick.src;
  extra.port = PortNumSync;
  extra.seq = int'(pick.cycle[7:0]);
  extra.mode = plan_mode[pick.cycle];
  extra.tail = tick_now(pick.cycle, pick.delivery - TailLead);
  extra_copies.push_back(extra);

  wait_until_now(inject_now + pick.words + 8);
  foreign_armed = 0;
  assertions_on();
  if (foreign_count != done + 1)
    fail($sformatf("the %0d->%0d message of instant %0d in cycle %0d was not rewritten", pick.src, pick.dst, pick.instant,
                   pick.cycle));
  else
    note($sformatf("%0d->%0d port %0d (instant %0d, %0d words) sent as a %s sync in cycle %0d, stamp %0d ahead", pick.src,
                   pick.dst, pick.port, pick.instant, pick.words, startup ? "start-up" : "per-cycle", pick.cycle,
                   ForeignShift));
endtask

// TIME and CYCLE of a tile read over its AXI port against global time
task automatic foreign_time_check(int tile, string phase);
  tb_axi_txn txn;
  logic [63:0] value;
  longint low;
  longint high;

  axi[tile].read_burst(AxiTime, 1, txn, AxiBurstIncr);
  value = txn.data.size() != 0 ? txn.data[0] : '0;
  low = scoreboard.now_of(txn.start_cycle) - TimeReadSlack;
  high = scoreboard.now_of(txn.end_cycle) + TimeReadSlack;
  if (txn.lost || txn.resp[0] != AxiRespOkay || longint'(value) < low || longint'(value) > high)
    fail($sformatf("%s: tile %0d TIME %0d, global time %0d to %0d", phase, tile, value, low, high));
  axi[tile].read_burst(AxiCycle, 1, txn, AxiBurstIncr);
  value = txn.data.size() != 0 ? txn.data[0] : '0;
  low = scoreboard.now_of(txn.start_cycle) - TimeReadSlack;
  high = scoreboard.now_of(txn.end_cycle) + TimeReadSlack;
  if (txn.lost || txn.resp[0] != AxiRespOkay || longint'(value[63:20]) < scoreboard.timeline.cycle_at(low) ||
      longint'(value[63:20]) > scoreboard.timeline.cycle_at(high) ||
      tick_now(longint'(value[63:20]), int'(value[19:0])) < low ||
      tick_now(longint'(value[63:20]), int'(value[19:0])) > high)
    fail($sformatf("%s: tile %0d CYCLE 0x%016h, global time %0d to %0d", phase, tile, value, low, high));
endtask

task automatic foreign_all_times(string phase);
  logic [31:0] value;
  for (int t = 0; t < N; t++) foreign_time_check(t, phase);
  apb.read_ok(RegTileFailsilent, value);
  if (value[15:0] != 0) fail($sformatf("%s: TILE_FAILSILENT 0x%04h", phase, value[15:0]));
endtask

// The start-up case: the receiver missed its start-up sync and waits for a resync, armed for a start-up sync.
// A foreign start-up sync must leave its time invalid; its monitor checks nothing before it runs, so no result.
task automatic foreign_startup_phase();
  tb_image image;
  tb_image images[$];
  foreign_pick_t pick;
  int tile;
  longint commit_now;
  longint epoch;
  longint read_edge;
  longint resync_cycle = 3;
  longint first_run;
  logic [31:0] low;
  logic [31:0] high;
  logic [31:0] value;
  logic [31:0] fails_before;
  logic [MaxRes-1:0] fenced;
  bit err;

  arm_watchdog(600000);
  tile = random_tile(-1, -1);
  power_on_reset();
  agree_load(case_path("IMAGE", "modes.txt"), 1, image);
  if (image == null) return;
  images.push_back(image);
  write_all_tx(images);
  apb.write_ok(RegDiagThreshold, 255);
  arm_watchdog(longint'(12) * image.cycle_len + 300000);
  if (!foreign_choose(image, tile, -1, 0, pick)) begin
    fail($sformatf("mode 0 of %s sends tile %0d no message of two words or more from another tile", image.path, tile));
    return;
  end
  pick.cycle = 1;

  // start with the tile's start-up sync cut, as late_sync_start does
  late_tile = tile;
  late_from = PlanCycles;
  late_action = EditDrop;
  late_cut = 0;
  late_flits.delete();
  assertions_off();
  apb.write_ok(RegSchedBankSel, 1);
  apb.read_ok(RegTimeLo, low);
  read_edge = noc_cycle;
  apb.read_ok(RegTimeHi, high);
  commit_now = {high, low};
  apb.apb_write(RegCommitAtCycle, rnd(1000), err);
  if (err) begin
    fail("start of bank 1 refused");
    return;
  end
  scoreboard.calibrate(read_edge, commit_now);
  commit_now = scoreboard.now_of(noc_cycle);
  wait_until_now(commit_now + (N - 1) * Cfg.sync_spacing + 100);
  if (late_cut != 1) fail($sformatf("%0d start-up syncs to tile %0d cut, one expected", late_cut, tile));
  noc_cycles(2);
  assertions_on();
  epoch = startup_epoch(tile);
  last_epoch = epoch;
  scoreboard.start(epoch, image);
  agree_watch_start();
  fork
    agree_track(0, 9);
  join_none

  // the foreign start-up sync reaches the waiting tile
  apb.read_ok(tile_reg(tile, TileMonFails), fails_before);
  foreign_send(image, pick, 1, epoch);
  wait_until_now(tick_now(2, image.cycle_len / 2));
  late_out(tile, 0, "cycle 2, after the foreign start-up sync");
  apb.read_ok(tile_reg(tile, TileMonFails), value);
  if (value != fails_before)
    fail($sformatf("tile %0d: MON_FAILS %0d to %0d before it runs", tile, fails_before, value));

  // the resync then brings it in as late_sync_start does
  wait_until_now(tick_now(resync_cycle, image.cycle_len - 30));
  late_from = int'(resync_cycle) + 2;
  first_run = resync_cycle + 3;
  apb.write_ok(RegResync, 32'(1 << tile));
  if (current_cycle() != resync_cycle) fail($sformatf("RESYNC write completed in cycle %0d", current_cycle()));
  wait_until_now(tick_now(first_run - 1, image.cycle_len / 2));
  late_out(tile, 1, $sformatf("cycle %0d", first_run - 1));
  wait_until_now(tick_now(first_run, 100));
  apb.read_ok(RegTileRunning, value);
  if (value[15:0] != 16'hFFFF) fail($sformatf("TILE_RUNNING 0x%04h in cycle %0d", value[15:0], first_run));
  apb.read_ok(RegEpochLo, low);
  apb.read_ok(RegEpochHi, high);
  if ({high, low} != epoch) fail($sformatf("EPOCH %0d, the start-up syncs carried %0d", {high, low}, epoch));
  foreign_all_times($sformatf("cycle %0d", first_run));
  agree_finish(9);

  for (longint c = 0; c < first_run; c++)
    if (plan_tile[c][tile] != -1) fail($sformatf("model: tile %0d in mode %0d in cycle %0d", tile, plan_tile[c][tile], c));
  apb.read_ok(RegDiagNamed, value);
  if (value[31]) fail($sformatf("DIAG_NAMED 0x%08h at a threshold of 255", value));
  read_fenced(fenced);
  if (fenced != 0) fail($sformatf("FENCED 0x%020h", fenced));
  note($sformatf("start-up case: tile %0d ignored the start-up sync from tile %0d and ran from cycle %0d", tile, pick.src,
                 first_run));
  agree_health(16'h0000);
  late_tile = -1;
endtask

// The running case: a resync is pending at the receiver when the foreign per-cycle sync arrives, so taking it
// would set the receiver's time. The master's next sync must set it instead.
task automatic foreign_running_phase();
  tb_image image;
  tb_image images[$];
  foreign_pick_t pick;
  diag_view_t view;
  model_diag_t expected;
  int tile;
  int sender;
  int status = 0;
  int model_fails[N];
  int master_tick;
  int foreign_tick;
  longint c = 3;
  longint last = 7;
  longint done_now;
  longint lo;
  longint hi;
  logic [31:0] value;
  logic [MaxRes-1:0] path;
  ppn_head_t head;
  bit found = 0;
  bit ok;

  faults.noc_reset_pulse();
  faults.log_entries.delete();
  agree_load(case_path("IMAGE", "modes.txt"), 1, image);
  if (image == null) return;
  apb.write_ok(RegDiagThreshold, 4);
  images.push_back(image);
  arm_watchdog(longint'(last + 6) * image.cycle_len + 300000);
  write_all_tx(images);
  firmware_commit(1, ok);
  if (!ok) return;
  scoreboard.start(last_epoch, image);
  agree_watch_start();

  for (int attempt = 0; attempt < 64 && !found; attempt++) begin
    tile = rnd(N);
    if (tile != Cfg.time_master) found = foreign_choose(image, tile, -1, 40, pick);
  end
  if (!found) begin
    fail($sformatf("mode 0 of %s has no message to a tile 40 ticks or more from its sync", image.path));
    return;
  end
  pick.cycle = c;
  sender = pick.src;
  master_tick = pick.sync_delivery;
  foreign_tick = pick.delivery;

  // the receiver's RX buffer of the replaced message misses one publication, so it is not read
  start_traffic(images);
  for (int i = reader_ports[tile].size() - 1; i >= 0; i--)
    if (reader_ports[tile][i] == pick.port) reader_ports[tile].delete(i);
  faults.fail_watch_start();
  fork
    agree_track(current_cycle() + 1, last);
  join_none

  // the resync reaches the tile after the master's last sync and before the foreign one
  if (foreign_tick > master_tick) begin
    lo = tick_now(c, master_tick);
    hi = tick_now(c, foreign_tick);
  end else begin
    lo = tick_now(c - 1, master_tick);
    hi = tick_now(c, foreign_tick);
  end
  wait_until_now(hi - 30);
  apb.write_ok(RegResync, 32'(1 << tile));
  done_now = scoreboard.now_of(noc_cycle);
  add_action(ActionResync, tile, done_now);
  if (done_now + CtlLatency <= lo || done_now + CtlLatency >= hi)
    fail($sformatf("RESYNC of tile %0d completed at %0d, outside %0d to %0d less the control latency", tile, done_now,
                   lo, hi));
  foreign_send(image, pick, 0, last_epoch);
  wait_until_now(tick_now(c + 1, image.cycle_len / 2));
  foreign_all_times($sformatf("cycle %0d", c + 1));

  // the model's prediction of the same stimulus
  ppn_model_stim_clear();
  ppn_model_sim_clear();
  ppn_model_sim_epoch(last_epoch);
  foreach (image.msgs[0][i])
    if (tb_image::is_buffered(image.msgs[0][i]))
      for (int k = 0; k < image.msgs[0][i].words; k++)
        void'(ppn_model_sim_tx_word(image.msgs[0][i].src, image.msgs[0][i].port, k,
                                    tt_word(image.msgs[0][i].src, image.msgs[0][i].port, 0, k)));
  foreach (model_actions[i])
    status |= ppn_model_sim_action(model_actions[i].action, model_actions[i].target, int'(model_actions[i].cycle),
                                   model_actions[i].tick);
  status |= ppn_model_sim_foreign(sender, int'(c), pick.instant, longint'(foreign_stamp[0]), longint'(foreign_stamp[1]), 0);
  if (status == 0) status = ppn_model_sim_run(int'(last) + 2);
  if (status != 0) begin
    fail($sformatf("the model's fault simulation refused the foreign sync (%0d)", status));
    return;
  end
  if (ppn_model_sim_time(tile, 0) != 0 || ppn_model_sim_time(tile, 1) != 1 ||
      ppn_model_sim_time(tile, 2) != Cfg.time_master)
    fail($sformatf("model: tile %0d's time offset %0d, %0d syncs taken, last from tile %0d", tile,
                   ppn_model_sim_time(tile, 0), ppn_model_sim_time(tile, 1), ppn_model_sim_time(tile, 2)));
  if (ppn_model_sim_results(int'(c), tile, 4) != 1)
    fail($sformatf("model: %0d misroutes at tile %0d in cycle %0d, one expected", ppn_model_sim_results(int'(c), tile, 4),
                   tile, c));
  for (int t = 0; t < N; t++) begin
    model_fails[t] = 0;
    for (int cycle = 0; cycle <= last; cycle++)
      for (int code = 1; code <= 4; code++) model_fails[t] += ppn_model_sim_results(cycle, t, code);
  end

  // monitor results, suspicion along the replaced message's path and the diagnosis registers
  wait_until_now(tick_now(c + 1, ppn_model_eval_tick() + DiagEvalTicks + 8));
  head = ppn_model_head(0, pick.index, 0);
  path = route_resources(sender, head.route);
  for (int r = 0; r < MaxRes; r++)
    if (path[r]) begin
      int suspicion;
      faults.read_suspicion(r, suspicion);
      if (suspicion != ppn_model_sim_suspicion(int'(c) + 1, r))
        fail($sformatf("cycle %0d: DIAG_SUSP of %s %0d, model %0d", c + 1, res_name(r), suspicion,
                       ppn_model_sim_suspicion(int'(c) + 1, r)));
    end
  agree_finish(last);
  stop_traffic();
  fail_watch = 0;
  for (int t = 0; t < N; t++) begin
    apb.read_ok(tile_reg(t, TileMonFails), value);
    if (int'(value) != model_fails[t] || int'(fail_pulses[t]) != model_fails[t])
      fail($sformatf("tile %0d: MON_FAILS %0d and %0d failure pulses, the model gives %0d", t, value, fail_pulses[t],
                     model_fails[t]));
  end
  faults.diag_read(view);
  model_diag_at(int'(last), expected);
  begin
    string diff = model_diag_diff(expected, view.named, view.group, view.fenced, faults.log_entries);
    if (diff != "") fail($sformatf("design and model differ after the foreign sync:%s", diff));
  end
  note($sformatf("running case: %0d->%0d as a per-cycle sync with a resync pending, %0d misroute and %0d omission at tile %0d",
                 sender, tile, ppn_model_sim_results(int'(c), tile, 4), ppn_model_sim_results(int'(c), tile, 1), tile));
  agree_health(16'h0000);
endtask

task automatic test_sync_foreign();
  foreign_startup_phase();
  foreign_running_phase();
endtask

initial begin
  wait (test_go);
  if (test_name == "sync_foreign") begin
    test_matched++;
    test_sync_foreign();
    test_done = 1'b1;
  end
end

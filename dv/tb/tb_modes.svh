// modes.txt: context bits, the resources its detour modes keep off, and the spare link that no mode uses
localparam int CtxSlack = 'h01;
localparam int CtxPower = 'h02;
localparam int CtxLinkFault = 'h10;
localparam int CtxRouterFault = 'h20;
localparam int CtxSpareFault = 'h40;
localparam int DetourLink = 34;
localparam int DetourRouter = 6;
localparam int SpareLink = 52;
localparam int LinkDetourMode = 4;
localparam int RouterDetourMode = 5;

localparam logic [31:0] RegContext = 32'h0C0;
localparam logic [31:0] RegFaultEvent = 32'h600;
localparam int unsigned IrqDecisionLost = 11;

localparam int AttachA = Cfg.mgr_tile_a;
localparam int AttachB = Cfg.mgr_tile_b;

// cycles from the epoch that these tests may reach; the model keeps as many
localparam int PlanCycles = 256;

// ticks after a boundary by which TILE_STAT shows the new mode
localparam int BoundaryLag = 4;

// a TT tail leaves the eject link RxDelay + 1 ticks before its message is published
localparam int TailLead = RxDelay + 1;

// The monitors below sample on the rising edge. This offset maps the testbench's edge count, as the TIME_LO
// calibration sets it, to the tick of the sampled flit: a message's tail then shows on its delivery tick less
// TailLead, the tick the NI document gives for the tail on the ejector's input.
localparam int SampleOffset = 1;

// flits of a decision copy
localparam int DecisionFlits = 4;

// a manual fence is written this far from the first decision slot, so the cycle whose context takes it is known
localparam int FenceClearance = 40;

// the recovery fault field enters the model as the events of this tile, which these tests never write
localparam int FieldTile = Cfg.time_master;

// state of an expected message in a cycle
localparam int MsgRequired = 0;
localparam int MsgOptional = 1;
localparam int MsgAbsent = 2;

// what the eject editor does to a copy
localparam int EditDrop = 0;
localparam int EditHold = 1;
localparam int EditAlter = 2;

// where the expected modes come from
localparam int PredictModel = 0;
localparam int PredictSim = 1;
localparam int PredictSv = 2;

// per-cycle expectations
int     plan_mode    [PlanCycles];
int     plan_context [PlanCycles];
int     plan_tile    [PlanCycles] [N];
bit     plan_silent  [PlanCycles] [N];
int     plan_bank    [PlanCycles];
logic   [MaxRes-1:0] plan_lost[PlanCycles];
int     predict_source;
longint predicted_through;
longint contexts_through;
bit     context_check;

// EVENTS levels and the recovery fault field as the prediction takes them
typedef struct {
  int     tile;
  int     value;
  longint cycle;
  int     tick;
  bit     field;
} level_event_t;

level_event_t level_events[$];

// an EVENTS write over AXI: the NoC side changes somewhere between lo and hi
typedef struct {
  int     tile;
  int     value;
  int     old;
  longint lo;
  longint hi;
  bit     resolved;
} event_write_t;

event_write_t event_writes[$];
int           events_value[N];
int           event_lead[N];
int           cutoff_windows;
int           cutoff_before;
int           branch_windows;

// decision copies removed at a tile's eject output, as the model's loss stimulus
typedef struct {
  int     tile;
  longint cycle;
  int     side;
} copy_loss_t;

copy_loss_t model_losses[$];

// other copies removed at an eject output, firmware writes and one permanent fault, as the fault simulation takes them
typedef struct {
  int     tile;
  longint cycle;
  int     src;
  int     port;
} copy_drop_t;

typedef struct {
  int     action;
  int     target;
  longint cycle;
  int     tick;
} fw_action_t;

copy_drop_t  model_drops[$];
fw_action_t  model_actions[$];
int          model_codes[int];
int          model_fault_kind;
int          model_fault_res;
longint      model_fault_cycle;

// every FAULT_LOG entry popped since the bring-up
logic [31:0] agree_log[$];

// copies that the test removes, alters or replays
typedef struct {
  longint cycle;
  int     tile;
  int     src;
  int     port;
} copy_key_t;

typedef struct {
  longint cycle;
  int     tile;
  int     src;
  int     port;
  int     seq;
  int     mode;
  longint tail;
} extra_copy_t;

copy_key_t   optional_copies[$];
copy_key_t   altered_copies[$];
extra_copy_t extra_copies[$];

// facts of each loaded image, by "path/mode" and "path/mode/tile"
int branch_of_image [string];
int decision_of_image[string];
int cutoff_of_image [string];
logic [MaxRes-1:0] path_list[$];
int path_base [string];

// TT messages off every eject link, by the cycle of their publication
typedef struct {
  int          tile;
  int          src;
  int          port;
  int          kind;
  int          mode;
  int          seq;
  longint      tail;
  bit          good;
  logic [63:0] word0;
} ejected_t;

ejected_t    ejected_by_cycle[PlanCycles][$];
bit          agree_watch_on;
bit          eject_open     [N];
ppn_head_t   eject_head     [N];
logic [63:0] eject_words    [N] [$];
bit          eject_poison   [N];

// event levels of the first report copy of each cycle, at its source
int          report_level   [PlanCycles] [N];
bit          report_pending [N];
longint      report_head_now[N];

// TILE_STAT of every tile, one entry per change
typedef struct {
  longint now;
  int     mode;
  bit     running;
  bit     stopped;
  bit     bank;
  bit     cut_off;
  bit     overrun;
} stat_entry_t;

stat_entry_t stat_log[N][$];

// eject editor
typedef struct {
  int     action;
  longint cycle;
  int     src;
  int     port;
} copy_edit_t;

copy_edit_t  copy_edits  [N] [$];
bit          edit_on;
bit          edit_forced [N];
bit          edit_busy   [N];
int          edit_kind   [N];
ppn_flit_t   edit_value  [N];
ppn_head_t   edit_head   [N];
logic [63:0] edit_words  [N] [$];
ppn_flit_t   held_flits  [$];
ppn_flit_t   replay_flits[N] [$];
longint      replay_from [N];
int          edits_done;
int          checked_messages;
int          checked_cycles;
longint      watch_from;

initial begin
  agree_watch_on = 0;
  edit_on = 0;
  for (int t = 0; t < N; t++) begin
    edit_forced[t] = 0;
    edit_busy[t] = 0;
    replay_from[t] = -1;
  end
end

// late start: the tile without a start-up sync, its first waiting cycle and the cut on its eject output
localparam logic [31:0] TileDecisionsLost = 32'h5124;

// ticks after a boundary by which STATUS shows every tile running
localparam int StatusLag = 16;

int        late_tile;
int        late_from;
int        late_action;
int        late_cut;
bit        late_busy   [N];
bit        late_forced [N];
ppn_flit_t late_value  [N];
ppn_flit_t late_flits  [$];

initial begin
  late_tile = -1;
  late_from = PlanCycles;
  late_cut = 0;
  for (int t = 0; t < N; t++) begin
    late_busy[t] = 0;
    late_forced[t] = 0;
  end
end

// image facts

function automatic string mode_key(tb_image image, int mode);
  return $sformatf("%s/%0d", image.path, mode);
endfunction

// a route walked from its source: the source tile, every router and every link
function automatic logic [MaxRes-1:0] route_resources(int src, logic [RouteW-1:0] route);
  logic [MaxRes-1:0] set = '0;
  int tile = src;
  int heading = int'(route[1:0]);
  set[src] = 1'b1;
  set[RouterResBase+src] = 1'b1;
  for (int k = 1; k <= RouteCodes; k++) begin
    int next;
    int code;
    next = int'(mesh_neighbour(Cfg, tile, heading));
    if (next == N) break;
    set[link_res_id(Cfg, tile, heading)] = 1'b1;
    tile = next;
    set[RouterResBase+tile] = 1'b1;
    if (k == RouteCodes) break;
    code = int'(route[2*k+:2]);
    if (code == TurnEject) break;
    if (code == TurnLeft) heading = (heading + 3) % 4;
    else if (code == TurnRight) heading = (heading + 1) % 4;
  end
  return set;
endfunction

// the model must hold the image
function automatic void image_facts(tb_image image);
  for (int mode = 0; mode < NumModes; mode++) begin
    string key = mode_key(image, mode);
    if (path_base.exists(key)) return;
    branch_of_image[key] = ppn_model_branch_instant(mode);
    path_base[key] = path_list.size();
    foreach (image.msgs[mode][i]) begin
      tb_msg_t msg = image.msgs[mode][i];
      ppn_head_t head = ppn_model_head(mode, i, 0);
      path_list.push_back(route_resources(msg.src, head.route));
      if (msg.kind == KindReport) begin
        string tile_key = $sformatf("%s/%0d", key, msg.src);
        if (!cutoff_of_image.exists(tile_key) || msg.instant < cutoff_of_image[tile_key])
          cutoff_of_image[tile_key] = msg.instant;
      end
      if (msg.kind == KindDecision && (!decision_of_image.exists(key) || msg.instant < decision_of_image[key]))
        decision_of_image[key] = msg.instant;
    end
  end
endfunction

function automatic int cutoff_of(tb_image image, int mode, int tile);
  string key = $sformatf("%s/%0d", mode_key(image, mode), tile);
  return cutoff_of_image.exists(key) ? cutoff_of_image[key] : -1;
endfunction

function automatic int first_decision_of(tb_image image, int mode);
  string key = mode_key(image, mode);
  return decision_of_image.exists(key) ? decision_of_image[key] : -1;
endfunction

function automatic int branch_of(tb_image image, int mode);
  string key = mode_key(image, mode);
  return branch_of_image.exists(key) ? branch_of_image[key] : -1;
endfunction

function automatic logic [MaxRes-1:0] msg_path(tb_image image, tb_msg_t msg);
  return path_list[path_base[mode_key(image, msg.mode)]+msg.index];
endfunction

// loading and start

// The firmware's load plus the eval tick of the bank. A staged word that already holds the value is not written
// again, since the two staged words are shared by every tile and entry.
task automatic agree_load(input string path, input int bank, output tb_image image);
  int status;
  int eval_tick;
  logic [31:0] staged[2];
  bit staged_known = 0;

  image  = null;
  status = ppn_model_load(path);
  if (status != 0) begin
    fail($sformatf("%s: model refused it (%0d: %s)", path, status, ppn_model_error()));
    return;
  end
  eval_tick = ppn_model_eval_tick();
  if (eval_tick < 0) begin
    fail($sformatf("%s holds no eval line", path));
    return;
  end
  image = new(path);
  image_facts(image);
  apb.write_ok(RegSchedBankSel, bank);
  for (int tile = 0; tile < N; tile++) begin
    for (int entry = 0; entry < ppn_model_entry_count(tile); entry++) begin
      for (int word = 0; word < 2; word++) begin
        logic [31:0] value = ppn_model_entry_word(tile, entry, word);
        if (!staged_known || staged[word] != value) apb.write_ok(entry_reg(tile, entry, word), value);
        staged[word] = value;
      end
      staged_known = 1;
      apb.write_ok(entry_reg(tile, entry, 2), ppn_model_entry_word(tile, entry, 2));
    end
    for (int index = 0; index < ppn_model_window_count(tile); index++)
      apb.write_ok(window_reg(tile, index), ppn_model_window(tile, index));
    for (int mode = 0; mode < NumModes; mode++) apb.write_ok(guard_root_reg(tile, mode), ppn_model_guard_root(tile, mode));
    for (int dst = 0; dst < N; dst++) apb.write_ok(be_route_reg(tile, dst), ppn_model_be_route(tile, dst));
  end
  apb.write_ok(bank ? RegCycleLen1 : RegCycleLen0, image.cycle_len);
  apb.write_ok(bank ? RegEvalTick1 : RegEvalTick0, eval_tick);
endtask

// One image in bank 1, or a second one in bank 0 that a commit will run. The running image is loaded last, so
// the model holds it afterwards.
task automatic agree_bring_up(input string path, input string other_path, output tb_image image,
                              output tb_image other);
  tb_image images[$];
  bit ok;

  other = null;
  power_on_reset();
  if (other_path != "") begin
    agree_load(other_path, 0, other);
    if (other == null) begin
      image = null;
      return;
    end
    images.push_back(other);
  end
  agree_load(path, 1, image);
  if (image == null) return;
  images.push_back(image);
  write_all_tx(images);
  firmware_commit(1, ok);
  if (!ok) begin
    image = null;
    return;
  end
  scoreboard.start(last_epoch, image);
  agree_watch_start();
endtask

task automatic agree_watch_start();
  level_events.delete();
  event_writes.delete();
  model_losses.delete();
  model_drops.delete();
  model_actions.delete();
  model_codes.delete();
  model_fault_kind = FaultNone;
  agree_log.delete();
  optional_copies.delete();
  altered_copies.delete();
  extra_copies.delete();
  held_flits.delete();
  for (int c = 0; c < PlanCycles; c++) begin
    plan_mode[c] = -1;
    plan_context[c] = 0;
    plan_bank[c] = 1;
    plan_lost[c] = '0;
    ejected_by_cycle[c].delete();
    for (int t = 0; t < N; t++) begin
      plan_tile[c][t] = -1;
      plan_silent[c][t] = 0;
      report_level[c][t] = -1;
    end
  end
  plan_mode[0] = 0;
  for (int t = 0; t < N; t++) begin
    plan_tile[0][t] = 0;
    events_value[t] = 0;
    event_lead[t] = 10;
    stat_log[t].delete();
    eject_open[t] = 0;
    report_pending[t] = 0;
    copy_edits[t].delete();
    replay_flits[t].delete();
    replay_from[t] = -1;
    edit_busy[t] = 0;
  end
  predict_source = PredictModel;
  predicted_through = -1;
  contexts_through = 0;
  context_check = 1;
  cutoff_windows = 0;
  cutoff_before = 0;
  branch_windows = 0;
  edits_done = 0;
  checked_cycles = 0;
  checked_messages = 0;
  watch_from = scoreboard.now_of(noc_cycle);
  agree_watch_on = 1;
endtask

// monitors

function automatic void watch_eject(int t, ppn_flit_t flit, longint now);
  if (flit.valid !== 1'b1 || flit.cls != ClassTt) return;
  if (flit.head) begin
    eject_open[t] = 1;
    eject_head[t] = flit.data;
    eject_words[t].delete();
    eject_poison[t] = flit.poison;
    return;
  end
  if (!eject_open[t]) return;
  if (flit.poison) eject_poison[t] = 1;
  if (!flit.tail) begin
    eject_words[t].push_back(flit.data);
    return;
  end
  begin
    ejected_t seen;
    ppn_head_t crc_head = eject_head[t];
    longint cycle = scoreboard.timeline.cycle_at(now + TailLead);
    crc_head.route = '0;
    ppn_model_crc_reset();
    ppn_model_crc_word(crc_head);
    foreach (eject_words[t][i]) ppn_model_crc_word(eject_words[t][i]);
    seen.tile = t;
    seen.src = int'(eject_head[t].src);
    seen.port = int'(eject_head[t].port);
    seen.kind = int'(eject_head[t].kind);
    seen.mode = int'(eject_head[t].mode);
    seen.seq = int'(eject_head[t].seq);
    seen.tail = now;
    seen.word0 = eject_words[t].size() != 0 ? eject_words[t][0] : '0;
    seen.good = !eject_poison[t] && eject_words[t].size() == int'(eject_head[t].words) &&
        flit.data == 64'(unsigned'(ppn_model_crc_final()));
    eject_open[t] = 0;
    if (cycle >= 0 && cycle < PlanCycles) ejected_by_cycle[cycle].push_back(seen);
  end
endfunction

// the first payload word of every report that the NI hands to its guardian
function automatic void watch_sent(int t, ppn_flit_t flit, longint now);
  if (flit.valid !== 1'b1 || flit.cls != ClassTt) return;
  if (flit.head) begin
    ppn_head_t head = flit.data;
    report_pending[t] = head.port == PortNumReport;
    report_head_now[t] = now;
    return;
  end
  if (!report_pending[t]) return;
  report_pending[t] = 0;
  begin
    longint cycle = scoreboard.timeline.cycle_at(report_head_now[t] - 1);
    int level = int'(flit.data[7:0]);
    if (cycle < 0 || cycle >= PlanCycles) return;
    if (report_level[cycle][t] < 0) report_level[cycle][t] = level;
    else if (report_level[cycle][t] != level)
      fail($sformatf("tile %0d cycle %0d: report copies carry event levels 0x%02h and 0x%02h", t, cycle,
                     report_level[cycle][t], level));
  end
endfunction

function automatic void watch_stat(int t, ppn_tile_stat_t stat, longint now);
  stat_entry_t entry;
  entry.now = now;
  entry.mode = int'(stat.mode);
  entry.running = stat.running;
  entry.stopped = stat.tt_stopped;
  entry.bank = stat.bank;
  entry.cut_off = stat.cut_off;
  entry.overrun = stat.overrun;
  if (stat_log[t].size() != 0) begin
    stat_entry_t last = stat_log[t][$];
    if (last.mode == entry.mode && last.running == entry.running && last.stopped == entry.stopped &&
        last.bank == entry.bank && last.cut_off == entry.cut_off && last.overrun == entry.overrun)
      return;
  end
  stat_log[t].push_back(entry);
endfunction

for (genvar t = 0; t < N; t++) begin : gen_agree_watch
  always @(posedge clk_noc) begin
    longint now;
    if (agree_watch_on && rst_noc_n === 1'b1 && scoreboard.timeline != null) begin
      now = scoreboard.now_of(noc_cycle) + SampleOffset;
      watch_eject(t, dut.router_out_flit[t][PortLocal], now);
      watch_sent(t, dut.gen_tile[t].u_tile.ni_flit, now);
      watch_stat(t, dut.tile_stat[t], now);
    end
  end
end

// eject editor: drops, holds or alters one copy on a tile's eject output, and replays a held copy

task automatic edit_copy(int tile, int action, longint cycle, int src, int port);
  copy_edit_t edit;
  copy_key_t key;
  edit.action = action;
  edit.cycle = cycle;
  edit.src = src;
  edit.port = port;
  key.cycle = cycle;
  key.tile = tile;
  key.src = src;
  key.port = port;
  copy_edits[tile].push_back(edit);
  if (action == EditAlter) altered_copies.push_back(key);
  else optional_copies.push_back(key);
  if (port == PortNumDecision && action == EditDrop) add_loss(tile, cycle, src == AttachB);
  else if (action == EditDrop) begin
    copy_drop_t drop;
    drop.tile = tile;
    drop.cycle = cycle;
    drop.src = src;
    drop.port = port;
    model_drops.push_back(drop);
  end
  if (!edit_on) assertions_off();
  edit_on = 1;
endtask

// replays the held copy so that its tail is on the eject link on a given tick
task automatic replay_copy(int tile, longint tail_now, longint cycle, int seq, int mode);
  extra_copy_t extra;
  ppn_head_t head;
  if (held_flits.size() == 0) begin
    fail($sformatf("no held copy to replay at tile %0d", tile));
    return;
  end
  head = held_flits[0].data;
  extra.cycle = cycle;
  extra.tile = tile;
  extra.src = int'(head.src);
  extra.port = int'(head.port);
  extra.seq = seq;
  extra.mode = mode;
  extra.tail = tail_now;
  extra_copies.push_back(extra);
  replay_from[tile] = tail_now - held_flits.size() + 1;
  foreach (held_flits[i]) replay_flits[tile].push_back(held_flits[i]);
  held_flits.delete();
endtask

// waits until every armed edit and replay is done, then gives the assertions back; an edit whose copy never came
// is a failure
task automatic edits_finish();
  longint last = 0;
  for (int t = 0; t < N; t++) begin
    foreach (copy_edits[t][i]) if (copy_edits[t][i].cycle > last) last = copy_edits[t][i].cycle;
    if (replay_flits[t].size() != 0 && scoreboard.timeline.cycle_at(replay_from[t]) > last)
      last = scoreboard.timeline.cycle_at(replay_from[t]);
  end
  wait_until_now(scoreboard.timeline.cycle_start(last + 1) + 2);
  for (int t = 0; t < N; t++) begin
    foreach (copy_edits[t][i])
      fail($sformatf("tile %0d: the copy from %0d on port %0d in cycle %0d never came by", t, copy_edits[t][i].src,
                     copy_edits[t][i].port, copy_edits[t][i].cycle));
    if (replay_flits[t].size() != 0 || edit_busy[t]) fail($sformatf("tile %0d: an edit or replay did not finish", t));
    copy_edits[t].delete();
    replay_flits[t].delete();
    edit_busy[t] = 0;
  end
  if (edit_on) begin
    edit_on = 0;
    @(negedge clk_noc);
    assertions_on();
  end
endtask

function automatic void edit_step(int t, ppn_flit_t driven, longint now, output bit apply, output ppn_flit_t value);
  apply = 0;
  value = driven;
  if (replay_flits[t].size() != 0 && now >= replay_from[t]) begin
    if (driven.valid === 1'b1) fail($sformatf("tile %0d: a replayed flit overwrote a flit on tick %0d", t, now));
    value = replay_flits[t].pop_front();
    apply = 1;
    return;
  end
  if (edit_busy[t]) begin
    if (driven.valid !== 1'b1 || driven.cls != ClassTt || driven.head) begin
      fail($sformatf("tile %0d: the edited copy broke off on tick %0d", t, now));
      edit_busy[t] = 0;
      return;
    end
    apply = 1;
    case (edit_kind[t])
      EditDrop: value.valid = 1'b0;
      EditHold: begin
        held_flits.push_back(driven);
        value.valid = 1'b0;
      end
      default: begin
        if (driven.tail) begin
          ppn_head_t crc_head = edit_head[t];
          crc_head.route = '0;
          ppn_model_crc_reset();
          ppn_model_crc_word(crc_head);
          foreach (edit_words[t][i]) ppn_model_crc_word(edit_words[t][i]);
          value.data = 64'(unsigned'(ppn_model_crc_final()));
        end else begin
          // context bit 0 of the decision word
          if (edit_words[t].size() == 0) value.data[48] = ~driven.data[48];
          edit_words[t].push_back(value.data);
        end
      end
    endcase
    if (driven.tail) begin
      edit_busy[t] = 0;
      edits_done++;
    end
    return;
  end
  if (driven.valid === 1'b1 && driven.cls == ClassTt && driven.head && copy_edits[t].size() != 0) begin
    ppn_head_t head = driven.data;
    longint cycle = scoreboard.timeline.cycle_at(now);
    foreach (copy_edits[t][i]) begin
      copy_edit_t edit = copy_edits[t][i];
      if (edit.cycle != cycle || edit.src != int'(head.src) || edit.port != int'(head.port) ||
          int'(head.seq) != int'(cycle[7:0]))
        continue;
      copy_edits[t].delete(i);
      edit_kind[t] = edit.action;
      edit_busy[t] = 1;
      if (edit.action == EditAlter) begin
        edit_head[t] = head;
        edit_words[t].delete();
      end else begin
        if (edit.action == EditHold) begin
          held_flits.delete();
          held_flits.push_back(driven);
        end
        value.valid = 1'b0;
        apply = 1;
      end
      break;
    end
  end
endfunction

for (genvar t = 0; t < N; t++) begin : gen_copy_edit
  always @(negedge clk_noc) begin
    ppn_flit_t driven;
    ppn_flit_t value;
    bit apply;
    if (edit_forced[t]) release dut.router_out_flit[t][PortLocal];
    edit_forced[t] = 1'b0;
    if (edit_on && scoreboard.timeline != null &&
        (copy_edits[t].size() != 0 || edit_busy[t] || replay_flits[t].size() != 0)) begin
      driven = dut.router_out_flit[t][PortLocal];
      edit_step(t, driven, scoreboard.now_of(noc_cycle) + SampleOffset, apply, value);
      if (apply) begin
        edit_value[t] = value;
        force dut.router_out_flit[t][PortLocal] = edit_value[t];
        edit_forced[t] = 1'b1;
      end
    end
  end
end

// ticks of a tile's eject output that the schedule of a mode leaves idle, from first to last
function automatic bit eject_idle(tb_image image, int mode, int tile, int first, int last);
  foreach (image.msgs[mode][i]) begin
    tb_msg_t msg = image.msgs[mode][i];
    int tail = msg.delivery - TailLead;
    int head = tail - (msg.words + 1);
    if (msg.dst == tile && head <= last && tail >= first) return 0;
  end
  return 1;
endfunction

// event levels

function automatic int level_at(int tile, longint cycle, int tick);
  int level = 0;
  longint best_cycle = -1;
  int best_tick = -1;
  foreach (level_events[i]) begin
    level_event_t e = level_events[i];
    if (e.field || e.tile != tile) continue;
    if (e.cycle > cycle || (e.cycle == cycle && e.tick > tick)) continue;
    if (e.cycle > best_cycle || (e.cycle == best_cycle && e.tick >= best_tick)) begin
      best_cycle = e.cycle;
      best_tick = e.tick;
      level = e.value;
    end
  end
  return level;
endfunction

function automatic int field_at(longint cycle);
  int level = 0;
  longint best = -1;
  foreach (level_events[i])
    if (level_events[i].field && level_events[i].cycle <= cycle && level_events[i].cycle >= best) begin
      best  = level_events[i].cycle;
      level = level_events[i].value;
    end
  return level;
endfunction

// the context of the Agreement section: levels of the running tiles on their cut-off ticks, and the fault field
function automatic int sv_context(longint c);
  tb_image image = scoreboard.timeline.image_of(c);
  int mode = plan_mode[c];
  int value = field_at(c);
  if (mode < 0 || first_decision_of(image, mode) < 0) return 0;
  for (int t = 0; t < N; t++) begin
    int cut = cutoff_of(image, mode, t);
    if (plan_tile[c][t] >= 0 && cut >= 0) value |= level_at(t, c, cut);
  end
  return value;
endfunction

function automatic void add_loss(int tile, longint cycle, int side);
  copy_loss_t loss;
  loss.tile = tile;
  loss.cycle = cycle;
  loss.side = side;
  model_losses.push_back(loss);
endfunction

function automatic bit lost_both(int tile, longint cycle);
  bit side[2] = '{0, 0};
  foreach (model_losses[i])
    if (model_losses[i].tile == tile && model_losses[i].cycle == cycle) side[model_losses[i].side] = 1;
  return side[0] && side[1];
endfunction

// EVENTS writes: the write starts so that the NoC side is expected to change near the target tick
task automatic raise_event(int tile, int value, longint target_now);
  tb_axi_txn txn;
  logic [63:0] words[$];
  event_write_t write;

  while (scoreboard.now_of(noc_cycle) < target_now - event_lead[tile]) @(negedge clk_noc);
  axi[tile].tick();
  words.push_back(64'(value));
  write.tile = tile;
  write.value = value;
  write.old = events_value[tile];
  axi[tile].write_burst(AxiEvents, words, AxiBurstIncr, txn, 1);
  write.lo = scoreboard.now_of(txn.start_cycle) - 2;
  write.hi = scoreboard.now_of(txn.end_cycle) + 2;
  write.resolved = 0;
  if (txn.lost || txn.resp[0] != AxiRespOkay) begin
    fail($sformatf("EVENTS write at tile %0d failed", tile));
    return;
  end
  events_value[tile] = value;
  event_lead[tile] = int'((write.hi - write.lo) / 2);
  event_writes.push_back(write);
endtask

// Each write lands on one tick of its window. Where the window holds the tile's cut-off tick, the report sent
// from that tick shows on which side it landed; elsewhere every tick of the window gives the same prediction.
function automatic void resolve_writes(longint now);
  tb_timeline timeline = scoreboard.timeline;
  foreach (event_writes[i]) begin
    event_write_t w = event_writes[i];
    longint landing = w.lo;
    longint first_cycle;
    longint last_cycle;
    if (w.resolved || w.hi >= now) continue;
    first_cycle = timeline.cycle_at(w.lo);
    last_cycle  = timeline.cycle_at(w.hi);
    if (first_cycle < 0) first_cycle = 0;
    for (longint y = first_cycle; y <= last_cycle; y++) begin
      tb_image image = timeline.image_of(y);
      longint start = timeline.cycle_start(y);
      int cut;
      int branch;
      if (y >= PlanCycles || plan_mode[y] < 0) begin
        fail($sformatf("EVENTS write at tile %0d resolved before the mode of cycle %0d is known", w.tile, y));
        continue;
      end
      cut = cutoff_of(image, plan_mode[y], w.tile);
      branch = branch_of(image, plan_mode[y]);
      if (branch >= 0 && w.lo <= start + branch && start + branch <= w.hi) branch_windows++;
      if (cut < 0 || plan_tile[y][w.tile] < 0 || !(w.lo <= start + cut && start + cut < w.hi)) continue;
      cutoff_windows++;
      if (w.old == w.value) continue;
      if (report_level[y][w.tile] == w.value) begin
        landing = start + cut;
        cutoff_before++;
      end else if (report_level[y][w.tile] == w.old) landing = start + cut + 1;
      else
        fail($sformatf(
             "tile %0d cycle %0d: report level 0x%02h, neither 0x%02h before nor 0x%02h after the EVENTS write",
             w.tile,
             y,
             report_level[y][w.tile],
             w.old,
             w.value
             ));
    end
    begin
      level_event_t e;
      e.tile = w.tile;
      e.value = w.value;
      e.cycle = timeline.cycle_at(landing);
      e.tick = int'(landing - timeline.cycle_start(e.cycle));
      e.field = 0;
      level_events.push_back(e);
    end
    event_writes[i].resolved = 1;
  end
endfunction

// the recovery fault field changes on the tick a manual fence completes
task automatic field_change(longint done_now, int value);
  tb_timeline timeline = scoreboard.timeline;
  longint cycle = timeline.cycle_at(done_now);
  int tick = int'(done_now - timeline.cycle_start(cycle));
  int slot = first_decision_of(timeline.image_of(cycle), plan_mode[cycle]);
  level_event_t e;
  if (tick > slot - FenceClearance && tick < slot + FenceClearance) begin
    fail($sformatf("fence completed on tick %0d, within %0d ticks of the decision slot %0d", tick, FenceClearance, slot));
    return;
  end
  e.tile = FieldTile;
  e.value = value;
  e.cycle = tick < slot ? cycle : cycle + 1;
  e.tick = 0;
  e.field = 1;
  level_events.push_back(e);
endtask

// predictions

function automatic void predict_model(longint upto);
  int status;
  ppn_model_stim_clear();
  foreach (level_events[i]) begin
    level_event_t e = level_events[i];
    if (e.field && e.tile != FieldTile) fail("fault field stimulus on a tile other than the field tile");
    if (!e.field && e.tile == FieldTile) fail("EVENTS written at the tile that carries the fault field");
    status = ppn_model_stim_event(e.tile, e.value, int'(e.cycle), e.tick);
    if (status != 0) fail($sformatf("model refused event %0d at tile %0d", i, e.tile));
  end
  foreach (model_losses[i])
    if (ppn_model_stim_loss(model_losses[i].tile, int'(model_losses[i].cycle), model_losses[i].side) != 0)
      fail("model refused a copy loss");
  predict_late();
  if (ppn_model_mode_run(int'(upto) + 2) != 0) begin
    fail($sformatf("model mode sequence failed for %0d cycles", upto + 2));
    return;
  end
  for (longint c = 0; c <= upto + 1; c++) begin
    plan_mode[c] = ppn_model_mode_of(int'(c));
    plan_context[c] = ppn_model_mode_context(int'(c));
    for (int t = 0; t < N; t++) plan_tile[c][t] = ppn_model_mode_tile(int'(c), t);
  end
  for (longint c = 0; c <= upto; c++)
    if (sv_context(c) != plan_context[c])
      fail($sformatf("cycle %0d: the model's context 0x%02h, the testbench's reading of the rule 0x%02h", c,
                     plan_context[c], sv_context(c)));
endfunction

function automatic void predict_sv(longint upto);
  for (longint c = predicted_through + 1; c <= upto; c++) begin
    plan_context[c] = sv_context(c);
    plan_mode[c+1] = scoreboard.timeline.image_of(c).next_mode[plan_mode[c]][plan_context[c]];
    for (int t = 0; t < N; t++) plan_tile[c+1][t] = lost_both(t, c) ? -1 : plan_mode[c+1];
  end
endfunction

// The flit-level simulation of one permanent fault, with its fault event code, fills the whole plan at once.
function automatic bit predict_sim(int kind, int res, int code, longint fault_cycle, int cycles, tb_image image);
  int status;
  ppn_model_stim_clear();
  ppn_model_sim_clear();
  ppn_model_sim_epoch(last_epoch);
  for (int mode = 0; mode < NumModes; mode++)
    foreach (image.msgs[mode][i])
      if (tb_image::is_buffered(image.msgs[mode][i]))
        for (int k = 0; k < image.msgs[mode][i].words; k++)
          void'(ppn_model_sim_tx_word(image.msgs[mode][i].src, image.msgs[mode][i].port, k,
                                      tt_word(image.msgs[mode][i].src, image.msgs[mode][i].port, 0, k)));
  foreach (model_losses[i])
    if (ppn_model_stim_loss(model_losses[i].tile, int'(model_losses[i].cycle), model_losses[i].side) != 0)
      fail("model refused a copy loss");
  model_fault_kind = kind;
  model_fault_res = res;
  model_fault_cycle = fault_cycle;
  status = ppn_model_sim_diag_config(1, 1, 4, 2);
  if (status == 0) status = ppn_model_sim_fault_code(res, code);
  if (status == 0) status = ppn_model_sim_fault(kind, res, int'(fault_cycle), 0, 1);
  if (status == 0) status = ppn_model_sim_run(cycles);
  if (status != 0) begin
    fail($sformatf("model fault simulation failed (%0d)", status));
    return 0;
  end
  for (int c = 0; c < cycles; c++) begin
    plan_mode[c] = ppn_model_sim_mode(c);
    plan_context[c] = ppn_model_sim_context(c);
    for (int t = 0; t < N; t++) begin
      plan_tile[c][t] = ppn_model_sim_tile(c, t, TileMode);
      if (ppn_model_sim_tile(c, t, TileStopped)) plan_tile[c][t] = -1;
      if (c > 0 && (ppn_model_sim_tile(c - 1, t, TileCutOff) || ppn_model_sim_tile(c - 1, t, TileFailSilent)))
        plan_silent[c][t] = 1;
      if (ppn_model_sim_tile(c, t, TileCutOff) || ppn_model_sim_tile(c, t, TileFailSilent)) plan_lost[c][t] = 1;
    end
    if (c >= fault_cycle) plan_lost[c][res] = 1;
    for (int r = 0; r < MaxRes; r++) if (ppn_model_sim_fenced(c, r)) plan_lost[c][r] = 1;
  end
  predict_source = PredictSim;
  predicted_through = cycles - 2;
  return 1;
endfunction

task automatic agree_predict(longint upto);
  tb_timeline timeline = scoreboard.timeline;
  if (upto + 2 >= PlanCycles) begin
    fail($sformatf("cycle %0d is past the %0d cycles these tests plan", upto, PlanCycles));
    return;
  end
  case (predict_source)
    PredictModel: predict_model(upto);
    PredictSv: predict_sv(upto);
    default: if (upto > predicted_through) fail($sformatf("cycle %0d is past the simulated run", upto));
  endcase
  if (predict_source != PredictSim) predicted_through = upto;
  // the timeline takes each cycle's context once, in order
  while (contexts_through < upto) begin
    contexts_through++;
    timeline.set_context(contexts_through, plan_context[contexts_through]);
  end
  for (longint c = 0; c <= upto + 1; c++)
    if (timeline.mode_of(c) != plan_mode[c])
      fail($sformatf("cycle %0d: the image's branch chain gives mode %0d, the prediction %0d", c, timeline.mode_of(c),
                     plan_mode[c]));
endtask

// checks

function automatic stat_entry_t stat_at(int t, longint now);
  stat_entry_t entry;
  entry.now = -1;
  entry.mode = -1;
  entry.running = 0;
  entry.stopped = 0;
  entry.bank = 0;
  entry.cut_off = 0;
  entry.overrun = 0;
  foreach (stat_log[t][i]) begin
    if (stat_log[t][i].now > now) break;
    entry = stat_log[t][i];
  end
  return entry;
endfunction

function automatic bit is_listed(copy_key_t list[$], longint cycle, int tile, int src, int port);
  foreach (list[i]) if (list[i].cycle == cycle && list[i].tile == tile && list[i].src == src && list[i].port == port) return 1;
  return 0;
endfunction

function automatic int message_state(longint c, tb_image image, tb_msg_t msg);
  if (plan_tile[c][msg.src] < 0 || plan_silent[c][msg.src]) return MsgAbsent;
  if ((msg_path(image, msg) & plan_lost[c]) != 0) return MsgOptional;
  if (is_listed(optional_copies, c, msg.dst, msg.src, msg.port)) return MsgOptional;
  return MsgRequired;
endfunction

function automatic void check_copy(longint c, tb_msg_t msg, ejected_t seen);
  string what = $sformatf("cycle %0d: %0d->%0d port %0d", c, msg.src, msg.dst, msg.port);
  if (!seen.good) fail($sformatf("%s arrived incomplete or with a bad CRC", what));
  if (seen.mode != plan_mode[c]) fail($sformatf("%s carries mode %0d in a cycle of mode %0d", what, seen.mode, plan_mode[c]));
  if (seen.seq != int'(c[7:0])) fail($sformatf("%s carries seq %0d", what, seen.seq));
  if (msg.kind == KindDecision && !is_listed(altered_copies, c, msg.dst, msg.src, msg.port)) begin
    ppn_decision_t expected = '0;
    expected.cycle = CycleW'(c);
    expected.mode = ModeW'(plan_mode[c]);
    expected.ctx = CtxW'(plan_context[c]);
    if (seen.word0 != 64'(expected))
      fail($sformatf("%s: decision word 0x%016h, 0x%016h expected", what, seen.word0, 64'(expected)));
  end
  if (msg.kind == KindReport) begin
    int level = level_at(msg.src, c, cutoff_of(scoreboard.timeline.image_of(c), plan_mode[c], msg.src));
    // bit 20: the reported cycle, the one before, had the source stopped
    bit stopped = c > 0 && plan_tile[c-1][msg.src] < 0;
    if (int'(seen.word0[7:0]) != level || seen.word0[20] != stopped || seen.word0[63:21] != 0)
      fail($sformatf("%s: report word 0 0x%016h, event levels 0x%02h and stopped bit %0b expected", what, seen.word0,
                     level, stopped));
  end
endfunction

// every message of the cycle's mode once on its tick, nothing else, and every tile in its mode
function automatic void agree_check_cycle(longint c);
  tb_timeline timeline = scoreboard.timeline;
  tb_image image = timeline.image_of(c);
  int mode = plan_mode[c];
  longint start = timeline.cycle_start(c);
  ejected_t seen[$] = ejected_by_cycle[c];
  bit used[$];
  int missing = 0;

  // a cycle that began before the monitors started is not checked
  if (start - BoundaryLag < watch_from) return;
  foreach (seen[j]) used.push_back(0);
  foreach (image.msgs[mode][i]) begin
    tb_msg_t msg = image.msgs[mode][i];
    int state = message_state(c, image, msg);
    longint tail = start + msg.delivery - TailLead;
    int found = -1;
    foreach (seen[j])
      if (!used[j] && seen[j].tile == msg.dst && seen[j].src == msg.src && seen[j].port == msg.port &&
          seen[j].kind == msg.kind && seen[j].tail == tail) begin
        found = j;
        break;
      end
    if (found < 0) begin
      if (state == MsgRequired && missing++ < 8)
        fail($sformatf("cycle %0d mode %0d: %0d->%0d port %0d never left the eject link on tick %0d", c, mode, msg.src,
                       msg.dst, msg.port, msg.delivery - TailLead));
      continue;
    end
    used[found] = 1;
    checked_messages++;
    if (state == MsgAbsent)
      fail($sformatf("cycle %0d: %0d->%0d port %0d sent by a tile that is stopped or cut off", c, msg.src, msg.dst,
                     msg.port));
    check_copy(c, msg, seen[found]);
  end
  if (missing > 8) fail($sformatf("cycle %0d: %0d scheduled messages missing in all", c, missing));

  foreach (seen[j]) begin
    bit extra = 0;
    if (used[j]) continue;
    foreach (extra_copies[k])
      if (extra_copies[k].cycle == c && extra_copies[k].tile == seen[j].tile && extra_copies[k].src == seen[j].src &&
          extra_copies[k].port == seen[j].port && extra_copies[k].tail == seen[j].tail) begin
        extra = 1;
        if (!seen[j].good || seen[j].seq != extra_copies[k].seq || seen[j].mode != extra_copies[k].mode)
          fail($sformatf("cycle %0d: the replayed copy at tile %0d was changed on its way", c, seen[j].tile));
      end
    if (!extra)
      fail($sformatf(
           "cycle %0d (mode %0d): unexpected TT message %0d->%0d port %0d mode %0d seq %0d on tick %0d of the cycle",
           c,
           mode,
           seen[j].src,
           seen[j].tile,
           seen[j].port,
           seen[j].mode,
           seen[j].seq,
           seen[j].tail - start
           ));
  end
  check_tiles(c);
  checked_cycles++;
endfunction

function automatic string plan_text(longint c);
  string text = "";
  for (int t = 0; t < N; t++) text = {text, plan_tile[c][t] < 0 ? "-" : $sformatf("%0d", plan_tile[c][t])};
  return text;
endfunction

// TILE_STAT from the boundary lag to the middle of the cycle, and one edge for every change at the boundary
function automatic void check_tiles(longint c);
  tb_timeline timeline = scoreboard.timeline;
  longint start = timeline.cycle_start(c);
  int len = timeline.cycle_len(c);
  longint change_now = -1;
  longint probes[2];
  probes[0] = start + BoundaryLag;
  probes[1] = start + len / 2;
  for (int t = 0; t < N; t++) begin
    int expected = plan_tile[c][t];
    foreach (probes[p]) begin
      stat_entry_t s = stat_at(t, probes[p]);
      string when = $sformatf("tile %0d cycle %0d tick %0d", t, c, probes[p] - start);
      // a tile that has not started is neither running nor stopped, and has no bank
      if (t == late_tile && c <= late_from) begin
        if (s.running || s.stopped) fail($sformatf("%s: running %0b stopped %0b before the tile started", when, s.running,
                                                   s.stopped));
        continue;
      end
      if (expected >= 0 && (!s.running || s.stopped || s.mode != expected))
        fail($sformatf("%s: running %0b stopped %0b mode %0d, running in mode %0d expected", when, s.running, s.stopped,
                       s.mode, expected));
      if (expected < 0 && !s.stopped) fail($sformatf("%s: TT not stopped, a stop expected", when));
      if (plan_bank[c] >= 0 && s.bank != plan_bank[c])
        fail($sformatf("%s: bank %0d, bank %0d expected", when, s.bank, plan_bank[c]));
      if (s.overrun) fail($sformatf("%s: overrun", when));
    end
    // a running tile keeps its mode through the cycle
    if (expected >= 0 && c + 1 < PlanCycles && plan_tile[c+1][t] >= 0)
      foreach (stat_log[t][i])
        if (stat_log[t][i].now > start + BoundaryLag && stat_log[t][i].now < start + len &&
            stat_log[t][i].mode != expected)
          fail($sformatf("tile %0d: mode %0d on tick %0d of cycle %0d, mid-cycle", t, stat_log[t][i].mode,
                         stat_log[t][i].now - start, c));
    // the change at the boundary
    if (c > 0 && expected >= 0 && plan_tile[c-1][t] >= 0 && plan_tile[c-1][t] != expected) begin
      longint at = -1;
      foreach (stat_log[t][i])
        if (stat_log[t][i].now >= start - 2 && stat_log[t][i].now <= start + BoundaryLag &&
            stat_log[t][i].mode == expected && at < 0)
          at = stat_log[t][i].now;
      if (at < 0) fail($sformatf("tile %0d: no change to mode %0d at the boundary into cycle %0d", t, expected, c));
      else if (change_now < 0) change_now = at;
      else if (at != change_now)
        fail($sformatf("tile %0d changed mode on tick %0d of cycle %0d, another tile on tick %0d", t, at - start, c,
                       change_now - start));
    end
  end
endfunction

// the manager's latched context and the network's mode
task automatic check_context(longint c);
  logic [31:0] value;
  apb.read_ok(RegContext, value);
  if (int'(value[7:0]) != plan_context[c] || int'(value[10:8]) != plan_mode[c])
    fail($sformatf("cycle %0d: CONTEXT 0x%08h, context 0x%02h and mode %0d expected", c, value, plan_context[c],
                   plan_mode[c]));
endtask

// One pass per cycle, late in it: resolve the event writes, predict, check the manager, and check the cycle before.
task automatic agree_track(longint first, longint last);
  tb_timeline timeline = scoreboard.timeline;
  for (longint c = first; c <= last; c++) begin
    wait_until_now(timeline.cycle_start(c) + timeline.cycle_len(c) - 20);
    resolve_writes(scoreboard.now_of(noc_cycle));
    foreach (event_writes[i])
      if (!event_writes[i].resolved && timeline.cycle_at(event_writes[i].lo) <= c &&
          event_writes[i].lo - timeline.cycle_start(c) < timeline.cycle_len(c) / 2)
        fail($sformatf("EVENTS write at tile %0d from tick %0d still open late in cycle %0d", event_writes[i].tile,
                       event_writes[i].lo - timeline.cycle_start(c), c));
    agree_predict(c);
    if (context_check) check_context(c);
    if (c > first) agree_check_cycle(c - 1);
  end
endtask

// the cycle in which a plan is known, so a stimulus may look at it
task automatic wait_planned(longint c);
  while (predicted_through < c - 1) @(negedge clk_noc);
endtask

// tile and register state that every healthy end must show
task automatic agree_health(logic [15:0] cut_expected, logic [15:0] stopped_expected = 16'h0000);
  logic [31:0] value;
  apb.read_ok(RegTileStopped, value);
  if (value[15:0] != stopped_expected)
    fail($sformatf("TILE_STOPPED 0x%04h at the end, 0x%04h expected", value[15:0], stopped_expected));
  apb.read_ok(RegTileCutoff, value);
  if (value[15:0] != cut_expected) fail($sformatf("TILE_CUTOFF 0x%04h at the end, 0x%04h expected", value[15:0], cut_expected));
  apb.read_ok(RegTileFailsilent, value);
  if (value[15:0] != 0) fail($sformatf("TILE_FAILSILENT 0x%04h at the end", value[15:0]));
  for (int t = 0; t < N; t++) begin
    apb.read_ok(tile_reg(t, TileCollisions), value);
    if (value != 0) fail($sformatf("tile %0d: %0d TT collisions", t, value));
  end
  check_error_counters();
endtask

task automatic read_fenced(output logic [MaxRes-1:0] fenced);
  logic [31:0] word;
  apb.read_ok(RegFenced0, word);
  fenced[31:0] = word;
  apb.read_ok(RegFenced0 + 4, word);
  fenced[63:32] = word;
  apb.read_ok(RegFenced0 + 8, word);
  fenced[MaxRes-1:64] = word[MaxRes-65:0];
endtask

task automatic pop_fault_log(ref logic [31:0] entries[$]);
  logic [31:0] count;
  logic [31:0] word;
  apb.read_ok(RegFaultLogCount, count);
  for (int i = 0; i < int'(count[4:0]); i++) begin
    apb.read_ok(RegFaultLog, word);
    if (!word[31]) fail($sformatf("FAULT_LOG read 0x%08h with entries waiting", word));
    else begin
      entries.push_back(word);
      agree_log.push_back(word);
    end
  end
endtask

function automatic bit log_holds(logic [31:0] entries[$], int cls, int res);
  foreach (entries[i]) if (int'(entries[i][30:28]) == cls && int'(entries[i][27:21]) == res) return 1;
  return 0;
endfunction

function automatic string log_list(logic [31:0] entries[$]);
  string text = "";
  foreach (entries[i])
    text = {text, $sformatf("%s%s %s cycle %0d", i ? "; " : "", result_name(int'(entries[i][30:28])),
                            res_name(int'(entries[i][27:21])), entries[i][20:0])};
  return text == "" ? "empty" : text;
endfunction

// the tick a write completing now falls on, as a target for the next one
function automatic longint tick_now(longint cycle, int tick);
  return scoreboard.timeline.cycle_start(cycle) + tick;
endfunction

function automatic int random_tile(int avoid0, int avoid1);
  int tile;
  do tile = rnd(N); while (tile == FieldTile || tile == AttachA || tile == AttachB || tile == avoid0 || tile == avoid1);
  return tile;
endfunction

// mode_switch: slack, power and fault events at random ticks of the seed, on cut-off ticks and branch instants

// a firmware write as the fault simulation takes it, by the tick on which it completed
function automatic void add_action(int action, int target, longint done_now);
  fw_action_t entry;
  entry.action = action;
  entry.target = target;
  entry.cycle = scoreboard.timeline.cycle_at(done_now);
  entry.tick = int'(done_now - scoreboard.timeline.cycle_start(entry.cycle));
  model_actions.push_back(entry);
endfunction

task automatic guard_clear(int tile);
  apb.write_ok(RegGuardClear, 1 << tile);
  add_action(ActionGuardClear, tile, scoreboard.now_of(noc_cycle));
endtask

task automatic fault_event(int res, int code);
  apb.write_ok(RegFaultEvent + 4 * res, code);
  model_codes[res] = code;
endtask

task automatic spare_fence(bit on, longint at_now);
  logic [MaxRes-1:0] fenced;
  logic [31:0] log[$];
  bit err;
  wait_until_now(at_now);
  apb.apb_write(on ? RegFenceSet : RegFenceClear, SpareLink, err);
  if (!err) add_action(on ? ActionFenceSet : ActionFenceClear, SpareLink, scoreboard.now_of(noc_cycle));
  if (err) fail($sformatf("FENCE_%s of the spare link refused", on ? "SET" : "CLEAR"));
  field_change(scoreboard.now_of(noc_cycle), on ? CtxSpareFault : 0);
  read_fenced(fenced);
  if (fenced != (on ? (80'b1 << SpareLink) : '0)) fail($sformatf("FENCED 0x%020h after a spare fence %s", fenced,
                                                                  on ? "set" : "clear"));
  pop_fault_log(log);
  foreach (log[i])
    if (int'(log[i][27:21]) != SpareLink || int'(log[i][30:28]) != LogClassManual)
      fail($sformatf("FAULT_LOG after a spare fence: %s", log_list(log)));
  if (on && !log_holds(log, LogClassManual, SpareLink)) fail("a manual fence left no FAULT_LOG entry");
endtask

task automatic test_mode_switch();
  tb_image image;
  tb_image other;
  tb_image images[$];
  int cycles = 44;
  longint first;
  longint last;
  int owner[2] = '{-1, -1};
  int bits[2] = '{CtxSlack, CtxPower};
  bit fence_on = 0;
  int fences = 0;
  int switches = 0;
  bit seen_mode[NumModes];
  int modes_seen = 0;
  int missing;
  logic [31:0] value;

  arm_watchdog(600000);
  agree_bring_up(case_path("IMAGE", "modes.txt"), "", image, other);
  if (image == null) return;
  fault_event(SpareLink, CtxSpareFault);
  first = current_cycle() + 2;
  last = first + cycles;
  arm_watchdog(longint'(cycles + 8) * image.cycle_len + 300000);
  images.push_back(image);
  start_traffic(images);
  fork
    agree_track(first - 1, last + 1);
  join_none

  // Slack and power are each held by at most one tile, so the context walks over all four combinations.
  for (longint c = first; c < last; c++) begin
    int step = int'(c - first);
    int which = rnd(2);
    int tile;
    int value_new;
    longint target;
    wait_planned(c);
    if (owner[which] >= 0) begin
      tile = owner[which];
      owner[which] = -1;
      value_new = events_value[tile] & ~bits[which];
    end else begin
      tile = random_tile(owner[1-which], -1);
      owner[which] = tile;
      value_new = events_value[tile] | bits[which];
    end
    case (step % 4)
      0: target = tick_now(c, cutoff_of(image, plan_mode[c], tile));
      2: target = tick_now(c, branch_of(image, plan_mode[c]));
      default: target = tick_now(c, rnd(image.cycle_len - 40));
    endcase
    // the spare link's fault event every ninth cycle, away from the decision slot
    if (step % 9 == 4) begin
      automatic bit on = !fence_on;
      automatic longint at_now = tick_now(c + 1, (step % 2) ? 230 : 20);
      fork
        spare_fence(on, at_now);
      join_none
      fence_on = !fence_on;
      fences++;
    end
    raise_event(tile, value_new, target);
  end
  if (fence_on) spare_fence(0, tick_now(last, 230));
  wait_until_now(tick_now(last + 2, 10));
  stop_traffic();

  // coverage of the stimulus
  foreach (seen_mode[m]) seen_mode[m] = 0;
  for (longint c = first; c <= last; c++) begin
    if (plan_mode[c] != plan_mode[c-1]) switches++;
    if (!seen_mode[plan_mode[c]]) modes_seen++;
    seen_mode[plan_mode[c]] = 1;
  end
  note($sformatf("%0d cycles checked, %0d messages matched on their ticks, %0d mode switches, %0d modes", checked_cycles,
                 checked_messages, switches, modes_seen));
  note($sformatf(
       "%0d EVENTS writes, %0d with a cut-off tick in their window (%0d landed on or before it), %0d with a branch instant in it, %0d spare fences",
       event_writes.size(), cutoff_windows, cutoff_before, branch_windows, fences));
  if (checked_cycles < 40) fail($sformatf("only %0d cycles checked, at least 40 required", checked_cycles));
  if (switches < 8 || modes_seen < 4) fail("the events visited fewer than four modes or switched fewer than eight times");
  if (cutoff_windows < 2) fail("fewer than two EVENTS writes had a cut-off tick in their window");
  if (branch_windows < 2) fail("fewer than two EVENTS writes had a branch instant in their window");
  if (!seen_mode[6]) fail("the spare link's fault event never selected mode 6");
  scoreboard.report(image, missing);
  note($sformatf("%0d RX samples, %0d sole messages of a buffer never sampled", scoreboard.samples, missing));
  apb.read_ok(RegTileRunning, value);
  if (value[15:0] != 16'hFFFF) fail($sformatf("TILE_RUNNING 0x%04h at the end", value[15:0]));
  agree_health(16'h0000);
endtask

// branch_tick_event: an EVENTS write whose window holds a branch instant counts in the next cycle's decision
task automatic test_branch_tick_event();
  tb_image image;
  tb_image other;
  int tile;
  int hits = 0;
  longint first;
  longint c;
  longint landed[$];

  arm_watchdog(600000);
  agree_bring_up(case_path("IMAGE", "modes.txt"), "", image, other);
  if (image == null) return;
  first = current_cycle() + 2;
  arm_watchdog(longint'(30) * image.cycle_len + 300000);
  tile = random_tile(-1, -1);
  fork
    agree_track(first - 1, first + 22);
  join_none

  // slack raised and then cleared on branch instants; a write that misses is undone and tried again
  c = first;
  while (hits < 2 && c < first + 16) begin
    int windows = branch_windows;
    int value_new = hits ? 0 : CtxSlack;
    wait_planned(c);
    raise_event(tile, value_new, tick_now(c, branch_of(image, plan_mode[c])));
    wait_until_now(tick_now(c + 1, image.cycle_len - 10));
    if (branch_windows > windows) begin
      hits++;
      landed.push_back(c);
      note($sformatf("slack %s at tile %0d between ticks %0d and %0d of cycle %0d, branch instant %0d",
                     hits == 1 ? "raised" : "cleared", tile, event_writes[$].lo - tick_now(c, 0),
                     event_writes[$].hi - tick_now(c, 0), c, branch_of(image, plan_mode[c])));
    end else raise_event(tile, value_new ^ CtxSlack, tick_now(c + 2, 200));
    c += 4;
  end
  wait_until_now(tick_now(first + 23, 10));
  if (hits < 2) fail($sformatf("only %0d of 2 EVENTS writes held a branch instant in their window", hits));
  foreach (landed[i]) begin
    longint k = landed[i];
    if (plan_mode[k+1] != plan_mode[k] || plan_mode[k+2] == plan_mode[k+1])
      fail($sformatf("model: modes %0d %0d %0d around the event of cycle %0d", plan_mode[k], plan_mode[k+1],
                     plan_mode[k+2], k));
  end
  agree_health(16'h0000);
endtask

// detour_link and detour_router: a permanent drop from tick 0 of a cycle is named, fenced, and its fault event
// selects the detour mode on every tile from one boundary

localparam int DetourFaultCycle = 2;
localparam int DetourCycles = 12;

task automatic run_detour(int res, int code, int detour_mode);
  tb_image image;
  tb_image other;
  tb_image images[$];
  longint fault_time;
  longint named_cycle = -1;
  longint switch_cycle = -1;
  logic [MaxRes-1:0] fenced;
  logic [31:0] log[$];
  logic [31:0] named;

  arm_watchdog(600000);
  agree_bring_up(case_path("IMAGE", "modes.txt"), "", image, other);
  if (image == null) return;
  fault_event(res, code);
  if (current_cycle() >= DetourFaultCycle) begin
    fail($sformatf("cycle %0d reached before the fault could be armed", current_cycle()));
    return;
  end
  if (!predict_sim(FaultDrop, res, code, DetourFaultCycle, DetourCycles, image)) return;
  for (int c = DetourFaultCycle; c < DetourCycles; c++) begin
    if (named_cycle < 0 && ppn_model_sim_eval(c, EvalKind) == EvalNamed) named_cycle = c;
    if (switch_cycle < 0 && plan_mode[c] == detour_mode) switch_cycle = c;
  end
  if (named_cycle < 0 || ppn_model_sim_eval(named_cycle, EvalId0) != res || switch_cycle < 0) begin
    fail($sformatf("the model names %0d in cycle %0d and switches in cycle %0d; %s and mode %0d expected",
                   ppn_model_sim_eval(named_cycle, EvalId0), named_cycle, switch_cycle, res_name(res), detour_mode));
    return;
  end
  note($sformatf("model: %s named in cycle %0d, fault event 0x%02h in the context of cycle %0d, mode %0d from cycle %0d",
                 res_name(res), named_cycle, code, switch_cycle - 1, detour_mode, switch_cycle));
  arm_watchdog(longint'(DetourCycles + 4) * image.cycle_len + 300000);
  fork
    agree_track(current_cycle(), DetourCycles - 2);
  join_none

  fault_time = scoreboard.timeline.cycle_start(DetourFaultCycle);
  wait_until_now(fault_time - 4);
  fault_inject(FaultDrop, res, fault_time + scoreboard.now_offset);

  // the name, its fence and its log entry
  wait_until_now(scoreboard.timeline.cycle_start(named_cycle) + ppn_model_eval_tick() + DiagEvalTicks + 16);
  apb.read_ok(RegDiagNamed, named);
  if (!named[31] || int'(named[6:0]) != res || int'(named[10:8]) != ResultOmission)
    fail($sformatf("DIAG_NAMED 0x%08h, %s as an omission expected", named, res_name(res)));
  read_fenced(fenced);
  pop_fault_log(log);
  if (fenced != (80'b1 << res)) fail($sformatf("FENCED 0x%020h after the name, only %s expected", fenced, res_name(res)));
  if (!log_holds(log, ResultOmission, res))
    fail($sformatf("FAULT_LOG holds no omission of %s: %s", res_name(res), log_list(log)));
  note($sformatf("cycle %0d: FENCED 0x%020h, log %s", named_cycle, fenced, log_list(log)));

  // RX buffers of the detour mode from its second cycle
  wait_until_now(scoreboard.timeline.cycle_start(switch_cycle + 1) + 2);
  images.push_back(image);
  for (int t = 0; t < N; t++) image.rx_ports(detour_mode, t, reader_ports[t]);
  readers_on = 1;
  for (int t = 0; t < N; t++) begin
    automatic int tile = t;
    fork
      rx_reader(tile);
    join_none
  end
  wait_until_now(scoreboard.timeline.cycle_start(DetourCycles - 1) + 10);
  stop_traffic();
  fault_release();
  if (checked_cycles < DetourCycles - 4) fail($sformatf("only %0d cycles checked", checked_cycles));
  note($sformatf("%0d cycles checked on every eject link, %0d messages matched, %0d RX samples", checked_cycles,
                 checked_messages, scoreboard.samples));
  read_fenced(fenced);
  if (fenced != (80'b1 << res)) fail($sformatf("FENCED 0x%020h at the end", fenced));
endtask

task automatic test_detour_link();
  run_detour(DetourLink, CtxLinkFault, LinkDetourMode);
  agree_health(16'h0000);
endtask

task automatic test_detour_router();
  run_detour(RouterResBase + DetourRouter, CtxRouterFault, RouterDetourMode);
  agree_health(16'(1 << DetourRouter), 16'(1 << DetourRouter));
endtask

// directed agreement cases on modes.txt

// Diagnosis runs at its reset settings, and each test ends with agree_diag_check.
task automatic agree_start(output tb_image image, input int cycles);
  tb_image other;
  arm_watchdog(600000);
  agree_bring_up(case_path("IMAGE", "modes.txt"), "", image, other);
  if (image == null) return;
  arm_watchdog(longint'(cycles + 6) * image.cycle_len + 300000);
endtask

// the model's fault simulation of the stimulus given so far, one bank
function automatic bit agree_sim(tb_image image, int cycles);
  int status = 0;
  ppn_model_stim_clear();
  ppn_model_sim_clear();
  ppn_model_sim_epoch(last_epoch);
  for (int mode = 0; mode < NumModes; mode++)
    foreach (image.msgs[mode][i])
      if (tb_image::is_buffered(image.msgs[mode][i]))
        for (int k = 0; k < image.msgs[mode][i].words; k++)
          void'(ppn_model_sim_tx_word(image.msgs[mode][i].src, image.msgs[mode][i].port, k,
                                      tt_word(image.msgs[mode][i].src, image.msgs[mode][i].port, 0, k)));
  // the fault field comes from the simulated fences and their codes, not from the field stand-in
  foreach (level_events[i])
    if (!level_events[i].field)
      status |= ppn_model_stim_event(level_events[i].tile, level_events[i].value, int'(level_events[i].cycle),
                                     level_events[i].tick);
  foreach (model_losses[i])
    status |= ppn_model_stim_loss(model_losses[i].tile, int'(model_losses[i].cycle), model_losses[i].side);
  foreach (model_drops[i])
    status |= ppn_model_stim_drop(model_drops[i].tile, int'(model_drops[i].cycle), model_drops[i].src,
                                  model_drops[i].port);
  foreach (model_actions[i])
    status |= ppn_model_sim_action(model_actions[i].action, model_actions[i].target, int'(model_actions[i].cycle),
                                   model_actions[i].tick);
  foreach (model_codes[r]) status |= ppn_model_sim_fault_code(r, model_codes[r]);
  if (model_fault_kind != FaultNone)
    status |= ppn_model_sim_fault(model_fault_kind, model_fault_res, int'(model_fault_cycle), 0, 1);
  if (status == 0) status = ppn_model_sim_run(cycles);
  if (status != 0) fail($sformatf("the model's fault simulation refused the stimulus (%0d)", status));
  return status == 0;
endfunction

// resources whose DIAG_SUSP agree_diag_check also compares, when it reads in cycle last
int diag_watch[$];

// DIAG_NAMED, DIAG_GROUP, FENCED and every FAULT_LOG entry after the recovery of cycle last, against the model.
// The registers are read in cycle last, or later when the model cannot run the cycles in between.
task automatic agree_diag_check(tb_image image, longint last, output model_diag_t expected, input longint read = -1);
  logic [31:0] named;
  logic [31:0] group;
  logic [MaxRes-1:0] fenced;
  logic [31:0] log[$];
  string diff;
  longint from;
  longint upto;
  if (read < last) read = last;
  from = tick_now(read, ppn_model_eval_tick() + DiagEvalTicks + 8);
  upto = tick_now(read + 1, ppn_model_eval_tick());
  if (!agree_sim(image, int'(last) + 2)) return;
  model_diag_at(int'(last), expected);
  if (scoreboard.now_of(noc_cycle) >= upto) begin
    fail($sformatf("the diagnosis of cycle %0d is read too late", last));
    return;
  end
  wait_until_now(from);
  apb.read_ok(RegDiagNamed, named);
  apb.read_ok(RegDiagGroup, group);
  read_fenced(fenced);
  pop_fault_log(log);
  if (read == last)
    foreach (diag_watch[i]) begin
      int value;
      faults.read_suspicion(diag_watch[i], value);
      if (value != ppn_model_sim_suspicion(int'(last), diag_watch[i]))
        diff = {diff, $sformatf(" DIAG_SUSP of %s %0d, model %0d;", res_name(diag_watch[i]), value,
                                ppn_model_sim_suspicion(int'(last), diag_watch[i]))};
    end
  if (scoreboard.now_of(noc_cycle) >= upto) fail($sformatf("the diagnosis of cycle %0d was read too late", last));
  diff = {diff, model_diag_diff(expected, named, group, fenced, agree_log)};
  if (diff != "") fail($sformatf("cycle %0d: design and model (through cycle %0d) differ:%s", read, last, diff));
  else
    note($sformatf("through cycle %0d the model and the design agree: DIAG_NAMED 0x%08h, DIAG_GROUP 0x%08h, FENCED 0x%020h, log %s",
                   last, named, group, fenced, log_entries_text(agree_log)));
endtask

task automatic agree_diag_end(tb_image image, longint last, longint read = -1);
  model_diag_t expected;
  agree_diag_check(image, last, expected, read);
endtask

task automatic agree_finish(longint last);
  edits_finish();
  wait_until_now(tick_now(last + 1, 8));
endtask

// both decision copies of a cycle and a tile removed
task automatic lose_decision(int tile, longint cycle);
  edit_copy(tile, EditDrop, cycle, AttachA, PortNumDecision);
  edit_copy(tile, EditDrop, cycle, AttachB, PortNumDecision);
endtask

// decision_lost_both: the tile stops for a cycle and rejoins in the mode of the decision it hears next, which
// switches the network
task automatic test_decision_lost_both();
  tb_image image;
  int tile;
  int event_tile;
  longint c;
  logic [31:0] value;

  agree_start(image, 12);
  if (image == null) return;
  tile = random_tile(-1, -1);
  event_tile = random_tile(tile, -1);
  c = current_cycle() + 2;
  fork
    agree_track(c - 1, c + 5);
  join_none
  lose_decision(tile, c);
  apb.write_ok(RegIrqStatus, 32'hFFFF_FFFF);
  wait_planned(c + 1);
  raise_event(event_tile, CtxSlack, tick_now(c + 1, 0) - 80);
  wait_until_now(tick_now(c + 1, image.cycle_len / 2));
  apb.read_ok(RegTileStopped, value);
  if (!value[tile]) fail($sformatf("TILE_STOPPED 0x%04h in cycle %0d, tile %0d stopped expected", value[15:0], c + 1, tile));
  apb.read_ok(RegIrqStatus, value);
  if (!value[IrqDecisionLost] || !value[IrqTtStopped])
    fail($sformatf("IRQ_STATUS 0x%08h after a lost decision, DECISION_LOST and TT_STOPPED expected", value));
  agree_finish(c + 5);
  agree_diag_end(image, c + 5);
  if (plan_tile[c+1][tile] != -1 || plan_tile[c+2][tile] != 1 || plan_mode[c+2] != 1)
    fail($sformatf("model: tile %0d in cycles %0d to %0d: %0d %0d %0d, network %0d %0d %0d", tile, c, c + 2,
                   plan_tile[c][tile], plan_tile[c+1][tile], plan_tile[c+2][tile], plan_mode[c], plan_mode[c+1],
                   plan_mode[c+2]));
  note($sformatf("tile %0d lost both copies of cycle %0d; tiles by cycle: %s / %s / %s", tile, c, plan_text(c),
                 plan_text(c + 1), plan_text(c + 2)));
  agree_health(16'h0000);
endtask

// decision_differ: two valid copies that differ in the context stop the tile as if it had heard none. The model
// has no stimulus for differing copies; its prediction is taken from both copies lost, which the rule treats alike.
task automatic test_decision_differ();
  tb_image image;
  int tile;
  longint c;

  agree_start(image, 12);
  if (image == null) return;
  tile = random_tile(-1, -1);
  c = current_cycle() + 2;
  fork
    agree_track(c - 1, c + 4);
  join_none
  edit_copy(tile, EditAlter, c, AttachB, PortNumDecision);
  add_loss(tile, c, 0);
  add_loss(tile, c, 1);
  agree_finish(c + 4);
  agree_diag_end(image, c + 4);
  if (plan_tile[c+1][tile] != -1 || plan_tile[c+2][tile] != 0) fail("model: the tile does not stop for one cycle");
  note($sformatf("copy B to tile %0d altered in cycle %0d; tiles by cycle: %s / %s", tile, c, plan_text(c + 1),
                 plan_text(c + 2)));
  agree_health(16'h0000);
endtask

// fence_refused_attachment: with one attachment fenced, a fence of the other attachment's tile or router is
// refused and logged, and the manager keeps every tile running. A second fence on the attachment that is already
// out cuts off nothing more and is applied.
task automatic fence_write(int res, bit set, output bit err, output longint done_now);
  apb.apb_write(set ? RegFenceSet : RegFenceClear, res, err);
  done_now = scoreboard.now_of(noc_cycle);
  if (!err) add_action(set ? ActionFenceSet : ActionFenceClear, res, done_now);
endtask

task automatic refused_fence(int res, logic [MaxRes-1:0] fenced_before);
  logic [MaxRes-1:0] fenced;
  logic [31:0] log[$];
  logic [31:0] irq;
  bit err;
  longint done_now;
  apb.write_ok(RegIrqStatus, 32'hFFFF_FFFF);
  fence_write(res, 1, err, done_now);
  noc_cycles(8);
  read_fenced(fenced);
  pop_fault_log(log);
  apb.read_ok(RegIrqStatus, irq);
  note($sformatf("fence of %s: PSLVERR %0b, FENCED 0x%020h, log %s", res_name(res), err, fenced, log_list(log)));
  if (fenced != fenced_before) fail($sformatf("a fence of %s changed FENCED to 0x%020h", res_name(res), fenced));
  if (!log_holds(log, LogClassRefused, res)) fail($sformatf("no refused-fence log entry for %s", res_name(res)));
  if (!irq[IrqFenceRefused]) fail($sformatf("IRQ_STATUS 0x%08h: FENCE_REFUSED not raised", irq));
endtask

task automatic applied_fence(int res, bit set, longint cycle, int tick);
  logic [MaxRes-1:0] fenced;
  logic [31:0] log[$];
  bit err;
  longint done_now;
  wait_until_now(tick_now(cycle, tick));
  fence_write(res, set, err, done_now);
  if (err) fail($sformatf("FENCE_%s %s refused", set ? "SET" : "CLEAR", res_name(res)));
  noc_cycles(8);
  read_fenced(fenced);
  pop_fault_log(log);
  if (fenced[res] != set) fail($sformatf("FENCED 0x%020h after FENCE_%s %s", fenced, set ? "SET" : "CLEAR", res_name(res)));
  if (set && !log_holds(log, LogClassManual, res)) fail($sformatf("no manual-fence log entry for %s: %s", res_name(res),
                                                                  log_list(log)));
endtask

// messages over a fenced resource may be lost from the fence's cycle to its clearing
function automatic void mark_lost(int res, longint from, longint to);
  for (longint c = from; c <= to && c < PlanCycles; c++) plan_lost[c][res] = 1;
endfunction

function automatic void lose_side(int side, longint from, longint to);
  for (longint c = from; c <= to; c++)
    for (int t = 0; t < N; t++)
      if (t != AttachA && t != AttachB) add_loss(t, c, side);
endfunction

task automatic test_fence_refused_attachment();
  tb_image image;
  longint c;
  int router_a = RouterResBase + AttachA;
  int router_b = RouterResBase + AttachB;

  // Reports of the fenced cycles still arrive after a FENCE_CLEAR. The cleared resources are masked while they are
  // taken, so nothing may be named again.
  agree_start(image, 16);
  if (image == null) return;
  c = current_cycle() + 2;
  fork
    agree_track(c - 1, c + 9);
  join_none

  // attachment A's router fenced: its tile may be too, B's tile and router may not be
  mark_lost(router_a, c, c + 3);
  mark_lost(AttachA, c + 1, c + 3);
  lose_side(0, c, c + 3);
  applied_fence(router_a, 1, c, 240);
  applied_fence(AttachA, 1, c + 1, 240);
  refused_fence(AttachB, (80'b1 << router_a) | (80'b1 << AttachA));
  refused_fence(router_b, (80'b1 << router_a) | (80'b1 << AttachA));
  applied_fence(router_a, 0, c + 3, 240);
  applied_fence(AttachA, 0, c + 3, 240);
  guard_clear(AttachA);

  // attachment B's tile fenced: A's tile and router may not be, B's router may
  mark_lost(AttachB, c + 5, c + 7);
  mark_lost(router_b, c + 6, c + 7);
  lose_side(1, c + 5, c + 7);
  applied_fence(AttachB, 1, c + 5, 240);
  wait_until_now(tick_now(c + 6, 240));
  refused_fence(AttachA, 80'b1 << AttachB);
  refused_fence(router_a, 80'b1 << AttachB);
  applied_fence(router_b, 1, c + 6, 240);
  refused_fence(router_a, (80'b1 << AttachB) | (80'b1 << router_b));
  applied_fence(AttachB, 0, c + 7, 240);
  applied_fence(router_b, 0, c + 7, 240);
  guard_clear(AttachB);
  agree_diag_end(image, c + 9);
  agree_health(16'h0000);
endtask

// agree_stale_copy (F1): copy A of a switching cycle held past the boundary reaches a stopped tile in the next
// cycle, whose own copies are lost. The tile drops it, stays stopped and rejoins in the network's mode. The model
// takes the held copy as lost, which is what the rule does with a copy of another cycle.
task automatic test_agree_stale_copy();
  tb_image image;
  int tile;
  int event_tile;
  longint c;
  int tail;

  agree_start(image, 12);
  if (image == null) return;
  tile = random_tile(-1, -1);
  event_tile = random_tile(tile, -1);
  c = current_cycle() + 3;
  fork
    agree_track(c - 2, c + 5);
  join_none
  edit_copy(tile, EditHold, c, AttachA, PortNumDecision);
  add_loss(tile, c, 0);
  edit_copy(tile, EditDrop, c, AttachB, PortNumDecision);
  lose_decision(tile, c + 1);

  // slack in the context of c only, so the held copy's mode 0 and context lead elsewhere than the network
  wait_planned(c - 1);
  raise_event(event_tile, CtxSlack, tick_now(c, 0) - 80);
  raise_event(event_tile, 0, tick_now(c, image.cycle_len - 100));

  // the held copy on the tile's eject link before the branch instant of c + 1
  wait_planned(c + 1);
  tail = branch_of(image, plan_mode[c+1]) - 12;
  if (!eject_idle(image, plan_mode[c+1], tile, tail - 8, tail + 2)) begin
    fail($sformatf("tile %0d's eject output is busy around tick %0d in mode %0d", tile, tail, plan_mode[c+1]));
    return;
  end
  wait_until_now(tick_now(c + 1, 0));
  replay_copy(tile, tick_now(c + 1, tail), c + 1, int'(c % 256), plan_mode[c]);
  agree_finish(c + 5);
  agree_diag_end(image, c + 5);
  if (plan_mode[c+1] != 1 || plan_mode[c+2] != 0 || plan_tile[c+1][tile] != -1 || plan_tile[c+2][tile] != -1 ||
      plan_tile[c+3][tile] != plan_mode[c+3])
    fail($sformatf("model: network %0d %0d %0d, tile %0d %0d %0d %0d", plan_mode[c+1], plan_mode[c+2], plan_mode[c+3],
                   tile, plan_tile[c+1][tile], plan_tile[c+2][tile], plan_tile[c+3][tile]));
  note($sformatf("copy A of cycle %0d replayed at tile %0d on tick %0d of cycle %0d; tiles: %s / %s / %s", c, tile, tail,
                 c + 1, plan_text(c + 1), plan_text(c + 2), plan_text(c + 3)));
  agree_health(16'h0000);
endtask

// report_cutoff (F2): slack raised between a tile's two report copies, with the first copy lost, reaches the
// decision one cycle later than the second copy would suggest
task automatic test_report_cutoff();
  tb_image image;
  int tile = -1;
  int first_copy = 0;
  int second_copy = 0;
  int first_dst = 0;
  longint c;

  agree_start(image, 10);
  if (image == null) return;
  // the tile with the widest gap between its two copies in mode 0
  for (int t = 0; t < N; t++) begin
    int instants[$];
    int dsts[$];
    if (t == AttachA || t == AttachB || t == FieldTile) continue;
    foreach (image.msgs[0][i])
      if (image.msgs[0][i].kind == KindReport && image.msgs[0][i].src == t) begin
        instants.push_back(image.msgs[0][i].instant);
        dsts.push_back(image.msgs[0][i].dst);
      end
    if (instants.size() != 2) continue;
    if (instants[0] > instants[1]) begin
      instants.reverse();
      dsts.reverse();
    end
    if (tile < 0 || instants[1] - instants[0] > second_copy - first_copy) begin
      tile = t;
      first_copy = instants[0];
      second_copy = instants[1];
      first_dst = dsts[0];
    end
  end
  c = current_cycle() + 2;
  note($sformatf("tile %0d: report copies on ticks %0d and %0d, the first to tile %0d", tile, first_copy, second_copy,
                 first_dst));
  fork
    agree_track(c - 1, c + 4);
  join_none
  edit_copy(first_dst, EditDrop, c, tile, PortNumReport);
  wait_planned(c);
  event_lead[tile] = 0;
  raise_event(tile, CtxSlack, tick_now(c, first_copy + 4));
  if (event_writes[$].lo <= tick_now(c, first_copy) || event_writes[$].hi >= tick_now(c, second_copy))
    fail($sformatf("the EVENTS write took ticks %0d to %0d, outside the gap between the copies",
                   event_writes[$].lo - tick_now(c, 0), event_writes[$].hi - tick_now(c, 0)));
  agree_finish(c + 4);
  agree_diag_end(image, c + 4);
  if (plan_context[c] != 0 || plan_mode[c+1] != 0 || plan_mode[c+2] != 1)
    fail($sformatf("model: context of cycle %0d 0x%02h, modes %0d %0d", c, plan_context[c], plan_mode[c+1],
                   plan_mode[c+2]));
  agree_health(16'h0000);
endtask

// rejoin_after_switch (F4): a tile that missed the decision of a switch rejoins in the network's new mode
task automatic test_rejoin_after_switch();
  tb_image image;
  int tile;
  int event_tile;
  longint c;

  agree_start(image, 10);
  if (image == null) return;
  tile = random_tile(-1, -1);
  event_tile = random_tile(tile, -1);
  c = current_cycle() + 2;
  fork
    agree_track(c - 1, c + 4);
  join_none
  lose_decision(tile, c);
  wait_planned(c - 1);
  raise_event(event_tile, CtxSlack, tick_now(c, 0) - 80);
  agree_finish(c + 4);
  agree_diag_end(image, c + 4);
  if (plan_mode[c+1] != 1 || plan_tile[c+1][tile] != -1 || plan_tile[c+2][tile] != 1)
    fail($sformatf("model: network %0d, tile %0d %0d", plan_mode[c+1], plan_tile[c+1][tile], plan_tile[c+2][tile]));
  agree_health(16'h0000);
endtask

// rejoin_late_copy (F7): one copy published on the tick before the branch instant of a seven-entry chain at the
// rule 4 limit whose last entry is taken, with BE load and APB reads of the tile's bank competing for its RAM
task automatic test_rejoin_late_copy();
  tb_image image;
  int tile;
  longint c;
  int branch;
  int tail;
  int held_tail = -1;
  logic [31:0] value;

  agree_start(image, 10);
  if (image == null) return;
  tile = random_tile(-1, -1);
  c = current_cycle() + 2;
  fork
    agree_track(c - 1, c + 4);
  join_none
  // BE load between the other tiles; the tile's own eject output stays free of BE flits for the replay
  be = new(axi);
  be.hold[tile] = 1;
  for (int t = 0; t < N; t++) begin
    be.dst_fixed[t] = (t + 1) % N;
    if (be.dst_fixed[t] == tile) be.dst_fixed[t] = (t + 2) % N;
  end
  be.start();
  lose_decision(tile, c);
  edit_copy(tile, EditHold, c + 1, AttachA, PortNumDecision);
  edit_copy(tile, EditDrop, c + 1, AttachB, PortNumDecision);
  wait_planned(c + 1);
  branch = branch_of(image, plan_mode[c+1]);
  tail = branch - 1 - TailLead;
  if (!eject_idle(image, plan_mode[c+1], tile, tail - 8, tail + 2)) begin
    fail($sformatf("tile %0d's eject output is busy around tick %0d", tile, tail));
    return;
  end
  foreach (image.msgs[plan_mode[c+1]][i]) begin
    tb_msg_t msg = image.msgs[plan_mode[c+1]][i];
    if (msg.kind == KindDecision && msg.src == AttachA && msg.dst == tile) held_tail = msg.delivery - TailLead;
  end
  if (held_tail < 0 || held_tail + 2 >= tail - DecisionFlits) begin
    fail($sformatf("copy A to tile %0d leaves the eject link on tick %0d, too late to replay on tick %0d", tile,
                   held_tail, tail));
    return;
  end

  // the copy of c + 1 is held on its own tick and replayed once its tail has passed
  wait_until_now(tick_now(c + 1, held_tail + 2));
  replay_copy(tile, tick_now(c + 1, tail), c + 1, int'((c + 1) % 256), plan_mode[c+1]);
  // APB reads of the tile's bank compete with its walkers from before the branch instant to after the boundary
  wait_until_now(tick_now(c + 1, branch - 30));
  while (scoreboard.now_of(noc_cycle) < tick_now(c + 2, 20)) apb.read_ok(entry_reg(tile, 8 + rnd(64), rnd(3)), value);
  agree_finish(c + 4);
  agree_diag_end(image, c + 4);
  be.drain(20000);
  if (plan_tile[c+1][tile] != -1 || plan_tile[c+2][tile] != plan_mode[c+2])
    fail($sformatf("model: tile %0d in cycles %0d and %0d: %0d %0d", tile, c + 1, c + 2, plan_tile[c+1][tile],
                   plan_tile[c+2][tile]));
  note($sformatf("tile %0d heard copy A of cycle %0d published on tick %0d, branch instant %0d; %s", tile, c + 1,
                 tail + TailLead, branch, be.summary()));
  agree_health(16'h0000);
endtask

// commit cases: modes.txt runs in bank 1, agree.txt waits in bank 0

task automatic commit_start(output tb_image image, output tb_image other, input int cycles);
  arm_watchdog(800000);
  agree_bring_up(case_path("IMAGE", "modes.txt"), case_path("IMAGE_B", "agree.txt"), image, other);
  if (image == null) return;
  predict_source = PredictSv;
  arm_watchdog(longint'(cycles) * other.cycle_len + 400000);
endtask

function automatic void plan_commit(longint n, tb_image other, int bank);
  scoreboard.timeline.add_commit(n, other);
  for (longint c = n; c < PlanCycles; c++) plan_bank[c] = bank;
endfunction

// stopped_bank_switch (F3): a tile stopped in cycle n still switches bank at n and rejoins from the new bank
task automatic test_stopped_bank_switch();
  tb_image image;
  tb_image other;
  int tile;
  longint n;
  logic [31:0] value;
  bit err;
  bit seen_change = 0;

  commit_start(image, other, 12);
  if (image == null) return;
  tile = random_tile(-1, -1);
  n = current_cycle() + 3;
  fork
    agree_track(n - 3, n + 3);
  join_none
  wait_until_now(tick_now(n - 3, image.cycle_len / 2));
  apb.write_ok(RegSchedBankSel, 0);
  apb.apb_write(RegCommitAtCycle, 32'(n), err);
  if (err) begin
    fail($sformatf("COMMIT_AT_CYCLE %0d refused in cycle %0d", n, n - 3));
    return;
  end
  plan_commit(n, other, 0);
  lose_decision(tile, n - 1);

  // ACTIVE_BANK changes while the tile is stopped
  wait_until_now(tick_now(n, 0));
  while (scoreboard.now_of(noc_cycle) < tick_now(n, other.cycle_len / 2) && !seen_change) begin
    apb.read_ok(RegStatus, value);
    if (!value[StatusActiveBank] && !value[StatusCommitPending]) begin
      seen_change = 1;
      apb.read_ok(RegTileStopped, value);
      if (!value[tile]) fail($sformatf("ACTIVE_BANK changed, TILE_STOPPED 0x%04h without tile %0d", value[15:0], tile));
      if (current_cycle() != n) fail($sformatf("ACTIVE_BANK changed in cycle %0d, cycle %0d expected", current_cycle(), n));
    end
  end
  if (!seen_change) fail($sformatf("ACTIVE_BANK did not change in the first half of cycle %0d", n));
  agree_finish(n + 3);
  agree_diag_end(image, n - 1, n + 3);
  if (plan_tile[n][tile] != -1 || plan_tile[n+1][tile] != 0) fail("the stop does not fall on cycle n");
  agree_health(16'h0000);
endtask

// commit_late (F5): writes in cycle n - 1 are refused; one on the last tick of n - 2 is accepted, and the old
// bank's chain picks the first mode of the new bank
task automatic test_commit_late();
  tb_image image;
  tb_image other;
  int event_tile;
  longint c;
  longint n;
  longint done_edge;
  logic [31:0] value;
  bit err;

  commit_start(image, other, 16);
  if (image == null) return;
  event_tile = random_tile(-1, -1);
  c = current_cycle() + 2;
  fork
    agree_track(c - 1, c + 8);
  join_none
  apb.write_ok(RegSchedBankSel, 0);
  apb.write_ok(RegIrqStatus, 32'hFFFF_FFFF);

  // cycle c is n - 1 for n = c + 1: on its first tick and after its branch instant
  commit_on_edge(tick_now(c, 0) + scoreboard.now_offset, c + 1, err, done_edge);
  if (!err) fail($sformatf("COMMIT_AT_CYCLE %0d accepted on tick %0d of cycle %0d", c + 1,
                           scoreboard.now_of(done_edge) - tick_now(c, 0), c));
  wait_until_now(tick_now(c, branch_of(image, plan_mode[c]) + 2));
  apb.apb_write(RegCommitAtCycle, 32'(c + 1), err);
  if (!err) fail($sformatf("COMMIT_AT_CYCLE %0d accepted after the branch instant of cycle %0d", c + 1, c));
  apb.read_ok(RegStatus, value);
  if (!value[StatusCommitRefused] || value[StatusCommitPending] || !value[StatusActiveBank])
    fail($sformatf("STATUS 0x%08h after two refused commits", value));
  apb.read_ok(RegIrqStatus, value);
  if (!value[IrqCommitRefused]) fail($sformatf("IRQ_STATUS 0x%08h after refused commits", value));

  // n = c + 4, with slack in the context of n - 1
  // The EVENTS write lands after the tile's cut-off tick in n - 2 and must be over before the commit write starts,
  // because an AXI write on a slow tile clock can take a hundred ticks.
  n = c + 4;
  wait_planned(n - 2);
  raise_event(event_tile, CtxSlack, tick_now(n - 2, cutoff_of(image, plan_mode[n-2], event_tile) + 40));
  if (scoreboard.now_of(noc_cycle) >= tick_now(n - 2, image.cycle_len - 8))
    fail($sformatf("the EVENTS write of cycle %0d ended on tick %0d, too late for the commit write", n - 2,
                   scoreboard.now_of(noc_cycle) - tick_now(n - 2, 0)));
  commit_on_edge(tick_now(n - 2, image.cycle_len - 1) + scoreboard.now_offset, n, err, done_edge);
  if (scoreboard.timeline.cycle_at(scoreboard.now_of(done_edge)) != n - 2)
    fail("the commit write did not complete in cycle n - 2");
  if (err) begin
    fail($sformatf("COMMIT_AT_CYCLE %0d refused on the last tick of cycle %0d", n, n - 2));
    return;
  end
  plan_commit(n, other, 0);
  agree_finish(n + 4);
  agree_diag_end(image, n - 1, n + 4);
  if (plan_mode[n-1] != 0 || plan_mode[n] != 1)
    fail($sformatf("the old bank's chain gives modes %0d and %0d for cycles %0d and %0d, 0 and 1 expected",
                   plan_mode[n-1], plan_mode[n], n - 1, n));
  apb.read_ok(RegStatus, value);
  if (value[StatusActiveBank] || value[StatusCommitPending] || value[StatusCommitRefused])
    fail($sformatf("STATUS 0x%08h after the accepted commit", value));
  agree_health(16'h0000);
endtask

// commit_bank_locked (F6): from an accepted commit until ACTIVE_BANK changes, writes into the target bank are
// refused and change nothing; afterwards the old bank takes writes
// The two staged words of an entry are shared registers and not part of a bank, so only the write at +8, the
// window, GUARD_ROOT and CYCLE_LEN must be refused; a read-back shows whether anything changed.
typedef struct {
  logic [31:0] addr;
  logic [31:0] value;
  bit          locked;
} bank_word_t;

function automatic void add_word(ref bank_word_t words[$], input logic [31:0] addr, input logic [31:0] value,
                                 input bit locked);
  bank_word_t word;
  word.addr = addr;
  word.value = value;
  word.locked = locked;
  words.push_back(word);
endfunction

function automatic bit bank_switched(logic [31:0] status);
  return status[StatusActiveBank] && !status[StatusCommitPending];
endfunction

task automatic locked_writes(string phase, ref bank_word_t words[$]);
  logic [31:0] status;
  bit err;
  foreach (words[i]) begin
    apb.apb_write(words[i].addr, ~words[i].value, err);
    apb.read_ok(RegStatus, status);
    if (bank_switched(status)) begin
      note($sformatf("%s: ACTIVE_BANK had changed by write %0d, which is not checked", phase, i));
      return;
    end
    if (words[i].locked && !err) fail($sformatf("%s: write 0x%08h into the committed bank accepted", phase, words[i].addr));
  end
endtask

task automatic test_commit_bank_locked();
  tb_image image;
  tb_image other;
  tb_image images[$];
  bank_word_t words[$];
  int tile;
  longint n;
  logic [31:0] value;
  bit err;
  bit ok;

  // modes.txt runs in bank 0 here, and agree.txt waits in bank 1
  arm_watchdog(800000);
  power_on_reset();
  agree_load(case_path("IMAGE_B", "agree.txt"), 1, other);
  if (other == null) return;
  tile = rnd(N);
  add_word(words, entry_reg(tile, 8, 0), ppn_model_entry_word(tile, 8, 0), 0);
  add_word(words, entry_reg(tile, 8, 1), ppn_model_entry_word(tile, 8, 1), 0);
  add_word(words, entry_reg(tile, 8, 2), ppn_model_entry_word(tile, 8, 2), 1);
  add_word(words, window_reg(tile, 0), ppn_model_window(tile, 0), 1);
  add_word(words, guard_root_reg(tile, 1), ppn_model_guard_root(tile, 1), 1);
  add_word(words, RegCycleLen1, other.cycle_len, 1);
  add_word(words, RegEvalTick1, ppn_model_eval_tick(), 1);
  agree_load(case_path("IMAGE", "modes.txt"), 0, image);
  if (image == null) return;
  images.push_back(image);
  images.push_back(other);
  write_all_tx(images);
  apb.write_ok(RegSchedBankSel, 0);
  apb.apb_write(RegCommitAtCycle, 0, err);
  if (err) begin
    fail("start of bank 0 refused");
    return;
  end
  apb.poll(RegStatus, (1 << StatusRunning) | (1 << StatusActiveValid) | (1 << StatusActiveBank),
           (1 << StatusRunning) | (1 << StatusActiveValid), 20000, ok);
  if (!ok) begin
    fail("bank 0 never ran");
    return;
  end
  calibrate_time();
  scoreboard.start(last_epoch, image);
  agree_watch_start();
  predict_source = PredictSv;
  for (int c = 0; c < PlanCycles; c++) plan_bank[c] = 0;
  arm_watchdog(longint'(16) * other.cycle_len + 400000);

  n = current_cycle() + 4;
  fork
    agree_track(n - 4, n + 3);
  join_none
  apb.write_ok(RegSchedBankSel, 1);
  apb.apb_write(RegCommitAtCycle, 32'(n), err);
  if (err) begin
    fail($sformatf("COMMIT_AT_CYCLE %0d for bank 1 refused", n));
    return;
  end
  plan_commit(n, other, 1);
  wait_until_now(tick_now(n - 2, image.cycle_len / 2));
  locked_writes("cycle n - 2", words);
  wait_until_now(tick_now(n - 1, branch_of(image, plan_mode[n-1]) + 2));
  locked_writes("cycle n - 1 after the branch instant", words);
  // one write timed to complete on the first tick of cycle n
  do @(negedge clk_noc); while (noc_cycle < tick_now(n, 0) + scoreboard.now_offset - 2);
  apb.immediate = 1;
  apb.apb_write(words[2].addr, ~words[2].value, err);
  apb.read_ok(RegStatus, value);
  if (bank_switched(value)) note("ACTIVE_BANK had changed by the write on the first tick of cycle n, not checked");
  else if (!err) fail("the entry write on the first tick of cycle n was accepted");
  locked_writes("cycle n", words);
  apb.poll(RegStatus, (1 << StatusActiveBank) | (1 << StatusCommitPending), 1 << StatusActiveBank, 4 * other.cycle_len,
           ok);
  if (!ok) fail("ACTIVE_BANK never changed to 1");

  // nothing changed in bank 1, and bank 0 takes a write now
  foreach (words[i]) begin
    apb.read_ok(words[i].addr, value);
    if (value != words[i].value)
      fail($sformatf("0x%08h reads 0x%08h, 0x%08h was loaded", words[i].addr, value, words[i].value));
  end
  apb.write_ok(RegSchedBankSel, 0);
  apb.apb_write(window_reg(tile, 0), 32'h0000_0000, err);
  if (err) fail("a write into bank 0 after the switch refused");
  apb.read_ok(window_reg(tile, 0), value);
  if (value != 0) fail($sformatf("bank 0 window 0 of tile %0d reads 0x%08h after a write of zero", tile, value));
  agree_finish(n + 3);
  agree_diag_end(image, n - 1, n + 3);
  agree_health(16'h0000);
endtask

// fence, stop and fault cases at the default diagnosis settings, each compared with the model's fault simulation

// stimulus lists of the model, for a test that did not start through agree_bring_up
function automatic void model_stim_reset();
  level_events.delete();
  model_losses.delete();
  model_drops.delete();
  model_actions.delete();
  model_codes.delete();
  model_fault_kind = FaultNone;
endfunction

// last tick, plus the eject lag, on which a mode-0 message of the image crosses the resource; -1 when none does
function automatic int last_use(tb_image image, int res);
  int last = -1;
  foreach (image.msgs[0][i]) begin
    ppn_head_t head = ppn_model_head(0, i, 0);
    logic [MaxRes-1:0] path = route_resources(image.msgs[0][i].src, head.route);
    if (path[res] && image.msgs[0][i].delivery + 4 > last) last = image.msgs[0][i].delivery + 4;
  end
  return last;
endfunction

// the link whose mode-0 traffic ends earliest in the cycle, so that a fence can change on a quiet tick
function automatic int quiet_link(tb_image image, output int quiet_from);
  int best = -1;
  quiet_from = image.cycle_len;
  for (int res = LinkResBase; res < NumResources; res++) begin
    int last = last_use(image, res);
    if (last >= 0 && last < quiet_from && res != SpareLink) begin
      best = res;
      quiet_from = last;
    end
  end
  return best;
endfunction

// a FENCE_SET or FENCE_CLEAR that must complete, and take effect, between a resource's last use and the boundary
task automatic quiet_fence(int res, bit set, longint cycle, int from_tick, int cycle_len);
  bit err;
  longint done_now;
  wait_until_now(tick_now(cycle, from_tick));
  fence_write(res, set, err, done_now);
  if (err) fail($sformatf("FENCE_%s of %s refused", set ? "SET" : "CLEAR", res_name(res)));
  if (done_now + 2 >= tick_now(cycle, cycle_len))
    fail($sformatf("FENCE_%s of %s completed on tick %0d of cycle %0d, too late for a quiet fence", set ? "SET" : "CLEAR",
                   res_name(res), done_now - tick_now(cycle, 0), cycle));
  else
    note($sformatf("FENCE_%s of %s completed on tick %0d of cycle %0d", set ? "SET" : "CLEAR", res_name(res),
                   done_now - tick_now(cycle, 0), cycle));
endtask

// what the registers showed after the recovery of a cycle, and how much of the log had been popped by then
typedef struct {
  longint     cycle;
  diag_view_t view;
  int         log_size;
  int         susp_res;
  int         susp;
} diag_poll_t;

task automatic poll_diag(longint cycle, ref diag_poll_t polls[$], input int susp_res = -1);
  diag_poll_t poll;
  wait_until_now(faults.poll_time(cycle));
  faults.diag_read(poll.view);
  poll.cycle = cycle;
  poll.log_size = faults.log_entries.size();
  poll.susp_res = susp_res;
  poll.susp = -1;
  if (susp_res >= 0) faults.read_suspicion(susp_res, poll.susp);
  if (scoreboard.now_of(noc_cycle) >= tick_now(cycle + 1, ppn_model_eval_tick()))
    fail($sformatf("the registers of cycle %0d were read after the next evaluation", cycle));
  polls.push_back(poll);
endtask

// every poll against the model's state at the end of its cycle
function automatic void compare_polls(diag_poll_t polls[$]);
  foreach (polls[i]) begin
    model_diag_t expected;
    logic [31:0] log[$];
    string diff;
    model_diag_at(int'(polls[i].cycle), expected);
    for (int k = 0; k < polls[i].log_size; k++) log.push_back(faults.log_entries[k]);
    diff = model_diag_diff(expected, polls[i].view.named, polls[i].view.group, polls[i].view.fenced, log);
    if (polls[i].susp_res >= 0 && polls[i].susp != ppn_model_sim_suspicion(int'(polls[i].cycle), polls[i].susp_res))
      diff = {diff, $sformatf(" DIAG_SUSP of %s %0d, model %0d;", res_name(polls[i].susp_res), polls[i].susp,
                              ppn_model_sim_suspicion(int'(polls[i].cycle), polls[i].susp_res))};
    if (diff != "") fail($sformatf("cycle %0d: design and model differ:%s", polls[i].cycle, diff));
  end
endfunction

function automatic bit sweep_sim(tb_image image, longint cycles);
  // agree_sim takes the stimulus lists; the sweep image has no events or lost copies
  return agree_sim(image, int'(cycles));
endfunction

// fence_clear_healthy: a healthy link fenced by hand for two cycles and cleared; nothing is named or fenced after
task automatic test_fence_clear_healthy();
  tb_image image;
  diag_poll_t polls[$];
  int link;
  int quiet_from;
  longint set_cycle = 2;
  longint clear_cycle = 4;
  longint last = clear_cycle + 8;

  arm_watchdog(400000);
  faults.fault_bring_up(case_path("IMAGE", "sweep.txt"), 1, image);
  if (image == null) return;
  arm_watchdog(longint'(last + 4) * image.cycle_len + 100000);
  model_stim_reset();
  link = quiet_link(image, quiet_from);
  note($sformatf("%s carries no message after tick %0d of the %0d-tick cycle", res_name(link), quiet_from,
                 image.cycle_len));
  if (current_cycle() >= set_cycle) begin
    fail($sformatf("cycle %0d reached before the fence", current_cycle()));
    return;
  end

  for (longint c = set_cycle; c <= last; c++) begin
    if (c == set_cycle) quiet_fence(link, 1, c, quiet_from + 1, image.cycle_len);
    if (c == clear_cycle) quiet_fence(link, 0, c, quiet_from + 1, image.cycle_len);
    poll_diag(c, polls, link);
  end
  if (!sweep_sim(image, last + 2)) return;
  compare_polls(polls);

  // the manual fence is the one entry, and the eight cycles after the clear are quiet
  if (faults.log_entries.size() != 1 || !faults.log_has(LogClassManual, link))
    fail($sformatf("FAULT_LOG %s, the manual fence of %s alone expected", faults.log_text(), res_name(link)));
  foreach (polls[i]) begin
    if (polls[i].cycle < clear_cycle) continue;
    if (polls[i].view.named[31] || polls[i].view.group[31] || polls[i].view.fenced != 0 || polls[i].susp != 0)
      fail($sformatf("cycle %0d: DIAG_NAMED 0x%08h, DIAG_GROUP 0x%08h, FENCED 0x%020h, suspicion %0d after the clear",
                     polls[i].cycle, polls[i].view.named, polls[i].view.group, polls[i].view.fenced, polls[i].susp));
  end
  faults.check_running("after the clear", 16'h0000);
  check_error_counters();
endtask

// fence_clear_refault: a dead link is named and fenced, its fence cleared, and it is charged, named and fenced
// again within the sweep's bounds counted from the clear
task automatic test_fence_clear_refault();
  tb_image image;
  diag_poll_t polls[$];
  int link;
  int quiet_from;
  int first_name = -1;
  int second_name = -1;
  longint charged = -1;
  longint fault_cycle = 2;
  longint clear_cycle;
  longint last;
  logic [31:0] records;

  arm_watchdog(400000);
  faults.fault_bring_up(case_path("IMAGE", "sweep.txt"), 1, image);
  if (image == null) return;
  model_stim_reset();
  link = quiet_link(image, quiet_from);
  model_fault_kind = FaultDrop;
  model_fault_res = link;
  model_fault_cycle = fault_cycle;

  // the first name from the model, and the clear two cycles after it
  if (!sweep_sim(image, fault_cycle + 10)) return;
  for (int c = int'(fault_cycle); c < fault_cycle + 10 && first_name < 0; c++)
    if (ppn_model_sim_eval(c, EvalKind) == EvalNamed) first_name = c;
  if (first_name < 0 || ppn_model_sim_eval(first_name, EvalId0) != link) begin
    fail($sformatf("the model does not name %s after its drop (cycle %0d)", res_name(link), first_name));
    return;
  end
  clear_cycle = first_name + 2;
  last = clear_cycle + LocalTarget;
  arm_watchdog(longint'(last + 4) * image.cycle_len + 100000);
  note($sformatf("model: %s named in cycle %0d; cleared on a quiet tick after %0d of cycle %0d", res_name(link),
                 first_name, quiet_from, clear_cycle));

  wait_until_now(tick_now(fault_cycle, 0) - 4);
  fault_inject(FaultDrop, link, edge_of_now(tick_now(fault_cycle, 0)));
  for (longint c = fault_cycle; c <= last; c++) begin
    if (c == clear_cycle) quiet_fence(link, 0, c, quiet_from + 1, image.cycle_len);
    poll_diag(c, polls, link);
  end
  fault_release();
  if (!sweep_sim(image, last + 2)) return;
  compare_polls(polls);

  // detected within two cycles of the fault, and again of the clear; named and fenced again within eight
  records = polls[1].view.records;
  if (records == 0) fail($sformatf("DIAG_RECORDS 0 in cycle %0d, the second cycle of the fault", fault_cycle + 1));
  foreach (polls[i]) begin
    if (polls[i].cycle < clear_cycle || charged >= 0) continue;
    if (polls[i].susp != 0 || polls[i].view.fenced[link]) charged = polls[i].cycle;
  end
  if (charged < 0 || charged > clear_cycle + DetectTarget)
    fail($sformatf("%s charged again in cycle %0d, within %0d cycles of the clear in %0d expected", res_name(link),
                   charged, DetectTarget, clear_cycle));
  for (int c = int'(clear_cycle) + 1; c <= last && second_name < 0; c++)
    if (ppn_model_sim_eval(c, EvalKind) == EvalNamed && ppn_model_sim_eval(c, EvalId0) == link) second_name = c;
  if (second_name < 0 || second_name > clear_cycle + LocalTarget)
    fail($sformatf("the model names %s again in cycle %0d, within %0d cycles of the clear in %0d expected",
                   res_name(link), second_name, LocalTarget, clear_cycle));
  foreach (polls[i])
    if (polls[i].cycle == last && !polls[i].view.fenced[link])
      fail($sformatf("%s not fenced again by cycle %0d (FENCED 0x%020h)", res_name(link), last, polls[i].view.fenced));
  error_route_from_model();
  check_error_counters();
  if (faults.log_entries.size() != 2 || faults.log_entries[0][27:21] != 7'(link) || faults.log_entries[1][27:21] != 7'(link))
    fail($sformatf("FAULT_LOG %s, two names of %s expected", faults.log_text(), res_name(link)));
  note($sformatf("%s named in cycles %0d and %0d, charged again in cycle %0d, log %s", res_name(link), first_name,
                 second_name, charged, faults.log_text()));
endtask

// a healthy tile that hears no decision for a number of cycles in a row is never charged
task automatic stop_run(int stops);
  tb_image image;
  model_diag_t expected;
  int tile;
  longint c;
  longint last;
  string held = "";

  agree_start(image, stops + 8);
  if (image == null) return;
  tile = random_tile(-1, -1);
  c = current_cycle() + 2;
  last = c + stops + 3;
  fork
    agree_track(c - 1, last);
  join_none
  for (int k = 0; k < stops; k++) lose_decision(tile, c + k);
  agree_finish(last);
  for (int k = 1; k <= stops; k++)
    if (plan_tile[c+k][tile] != -1) fail($sformatf("model: tile %0d runs in cycle %0d", tile, c + k));
  if (plan_tile[c+stops+1][tile] < 0) fail($sformatf("model: tile %0d does not rejoin in cycle %0d", tile, c + stops + 1));
  diag_watch.push_back(tile);
  diag_watch.push_back(RouterResBase + tile);
  agree_diag_check(image, last, expected);
  diag_watch.delete();
  for (longint k = c; k <= last; k++) held = {held, $sformatf("%0d", ppn_model_sim_eval(int'(k), EvalHeld))};
  if (expected.named[31] || expected.group[31] || expected.fenced != 0 || expected.log.size() != 0)
    fail($sformatf("the model charges tile %0d's stop: %s", tile, log_entries_text(expected.log)));
  note($sformatf("tile %0d stopped in cycles %0d to %0d; held evaluations from cycle %0d: %s", tile, c + 1, c + stops, c,
                 held));
  agree_health(16'h0000);
endtask

task automatic test_stop_two_cycles();
  stop_run(2);
endtask

task automatic test_stop_three_cycles();
  stop_run(3);
endtask

// failures at each tile in cycles first to last of the last model run
function automatic void model_failures(longint first, longint last, output int failures[N]);
  for (int t = 0; t < N; t++) begin
    failures[t] = 0;
    for (longint c = first; c <= last; c++)
      for (int code = ResultOmission; code <= ResultMisroute; code++) failures[t] += ppn_model_sim_results(int'(c), t, code);
  end
endfunction

// A tile stopped in cycles c + 1 and c + 2 while a link dies from c + 1, either a link that none of the tile's
// messages uses (its stopped report vouches for none of the link's records) or one that some of them use (the
// stop hides the link's charge for one evaluation). The link must be detected and named exactly within the
// sweep's bounds counted from c + 1, as the model gives. Every tile hears a probe from the stopped tile in mode 0,
// so the stop alone already fails at every other tile, and the link's detection is judged by failure counts: a
// tile detects it when its monitor fails more often than the model gives for the stop without the link.
task automatic stop_fault_run(bit on_path);
  tb_image image;
  model_diag_t expected;
  logic [MaxRes-1:0] own = '0;
  logic [MaxRes-1:0] others = '0;
  int links[$];
  int stop_only[N];
  int failures[N];
  int witnesses[$];
  longint pulses[N];
  int tile;
  int link;
  int named = -1;
  int detected = 0;
  longint c;
  longint last;

  agree_start(image, 16);
  if (image == null) return;
  tile = random_tile(-1, -1);
  c = current_cycle() + 2;
  last = c + LocalTarget + 2;

  // a link that only the stopped tile uses is silent during the stop anyway, so it is not taken
  foreach (image.msgs[0][i])
    if (image.msgs[0][i].src == tile) own |= msg_path(image, image.msgs[0][i]);
    else others |= msg_path(image, image.msgs[0][i]);
  for (int res = LinkResBase; res < NumResources; res++)
    if (own[res] == on_path && others[res] && res != SpareLink) links.push_back(res);
  if (links.size() == 0) begin
    fail($sformatf("no link %s a message of tile %0d and carries another tile's", on_path ? "carries" : "is free of",
                   tile));
    return;
  end
  link = links[rnd(links.size())];
  lose_decision(tile, c);
  lose_decision(tile, c + 1);

  // failures per tile in cycles c to c + DetectTarget, for the stop alone and with the link dead
  if (!agree_sim(image, int'(last) + 2)) return;
  model_failures(c, c + DetectTarget, stop_only);
  if (!predict_sim(FaultDrop, link, 0, c + 1, int'(last) + 2, image)) return;
  model_failures(c, c + DetectTarget, failures);
  for (int t = 0; t < N; t++) if (failures[t] > stop_only[t]) witnesses.push_back(t);
  if (witnesses.size() == 0) fail($sformatf("model: %s adds no failure to the stop's in cycles %0d and %0d",
                                            res_name(link), c + 1, c + DetectTarget));
  for (int k = int'(c) + 1; k <= last && named < 0; k++) if (ppn_model_sim_eval(k, EvalKind) == EvalNamed) named = k;
  if (named < 0 || ppn_model_sim_eval(named, EvalId0) != link || named > c + LocalTarget)
    fail($sformatf("the model names %0d in cycle %0d; %s within %0d cycles of cycle %0d expected",
                   ppn_model_sim_eval(named, EvalId0), named, res_name(link), LocalTarget, c + 1));
  begin
    string counts = "";
    for (int t = 0; t < N; t++) counts = {counts, $sformatf(" %0d/%0d", stop_only[t], failures[t])};
    note($sformatf("tile %0d stopped in cycles %0d and %0d, %s (%s its paths) dead from cycle %0d; model: named in cycle %0d, failures per tile without and with the link:%s",
                   tile, c + 1, c + 2, res_name(link), on_path ? "on" : "off", c + 1, named, counts));
  end

  fork
    agree_track(current_cycle(), last);
  join_none
  wait_until_now(tick_now(c + 1, 0) - 4);
  fault_inject(FaultDrop, link, edge_of_now(tick_now(c + 1, 0)));
  faults.fail_watch_start();
  wait_until_now(tick_now(c + 1 + DetectTarget, 0));
  pulses = fail_pulses;
  foreach (witnesses[i]) if (pulses[witnesses[i]] > stop_only[witnesses[i]]) detected++;
  if (detected == 0) begin
    string counts = "";
    foreach (witnesses[i])
      counts = {counts, $sformatf(" tile %0d %0d (stop alone %0d, with the link %0d);", witnesses[i], pulses[witnesses[i]],
                                  stop_only[witnesses[i]], failures[witnesses[i]])};
    fail($sformatf("cycles %0d and %0d: no tile fails more often than the stop alone makes it, monitor failures:%s",
                   c + 1, c + DetectTarget, counts));
  end
  agree_finish(last);
  fault_release();
  diag_watch.push_back(link);
  diag_watch.push_back(tile);
  diag_watch.push_back(RouterResBase + tile);
  agree_diag_check(image, last, expected);
  diag_watch.delete();
  if (expected.fenced != (80'b1 << link)) fail($sformatf("the model fences 0x%020h", expected.fenced));
  if (ppn_model_sim_suspicion(int'(last), tile) != 0 || ppn_model_sim_suspicion(int'(last), RouterResBase + tile) != 0)
    fail($sformatf("the model charges tile %0d or its router", tile));
  agree_health(16'h0000);
endtask

task automatic test_stop_with_fault();
  stop_fault_run(0);
endtask

task automatic test_stop_on_fault_path();
  stop_fault_run(1);
endtask

// A tile stopped for a number of cycles that rejoins in cycle n + after, around a commit to bank 0 at n. Both banks
// hold modes.txt, so the model's one-bank simulation covers the whole run. Nothing may be named, grouped,
// fenced or logged, and neither the tile nor its router charged.
task automatic stop_commit_run(int stops, int after);
  tb_image image;
  tb_image other;
  model_diag_t expected;
  int tile;
  longint n;
  longint first;
  longint last;
  string held = "";
  logic [31:0] value;
  bit err;

  arm_watchdog(800000);
  agree_bring_up(case_path("IMAGE", "modes.txt"), case_path("IMAGE", "modes.txt"), image, other);
  if (image == null) return;
  tile = random_tile(-1, -1);
  n = current_cycle() + 3 + stops;
  first = n + after - stops;
  last = n + after + 3;
  arm_watchdog(longint'(last - current_cycle() + 6) * image.cycle_len + 400000);
  fork
    agree_track(first - 2, last);
  join_none
  for (longint k = first - 1; k < first - 1 + stops; k++) lose_decision(tile, k);
  wait_until_now(tick_now(n - 3, image.cycle_len / 2));
  apb.write_ok(RegSchedBankSel, 0);
  apb.apb_write(RegCommitAtCycle, 32'(n), err);
  if (err) begin
    fail($sformatf("COMMIT_AT_CYCLE %0d refused in cycle %0d", n, n - 3));
    return;
  end
  plan_commit(n, other, 0);
  agree_finish(last);
  for (longint k = first; k < first + stops; k++)
    if (plan_tile[k][tile] != -1) fail($sformatf("model: tile %0d runs in cycle %0d", tile, k));
  if (plan_tile[first+stops][tile] < 0) fail($sformatf("model: tile %0d does not rejoin in cycle %0d", tile, first + stops));
  apb.read_ok(RegStatus, value);
  if (value[StatusActiveBank] || value[StatusCommitPending])
    fail($sformatf("STATUS 0x%08h after the commit to bank 0", value));
  diag_watch.push_back(tile);
  diag_watch.push_back(RouterResBase + tile);
  agree_diag_check(image, last, expected);
  diag_watch.delete();
  for (longint k = first - 1; k <= last; k++) held = {held, $sformatf("%0d", ppn_model_sim_eval(int'(k), EvalHeld))};
  if (expected.named[31] || expected.group[31] || expected.fenced != 0 || expected.log.size() != 0)
    fail($sformatf("the model charges the stop around the commit: %s", log_entries_text(expected.log)));
  note($sformatf("tile %0d stopped in cycles %0d to %0d, bank 0 from cycle %0d; held evaluations from cycle %0d: %s", tile,
                 first, first + stops - 1, n, first - 1, held));
  agree_health(16'h0000);
endtask

// stop_at_commit: a tile stopped in n - 1 runs again in n, the first cycle of the committed bank
task automatic test_stop_at_commit();
  stop_commit_run(1, 0);
endtask

// stop_two_at_commit: stopped in n - 2 and n - 1, so the evaluation of n - 1 is held and n judges both cycles
task automatic test_stop_two_at_commit();
  stop_commit_run(2, 0);
endtask

// stop_over_commit: stopped in n - 1 and n, so the evaluation held is the one of the switching cycle
task automatic test_stop_over_commit();
  stop_commit_run(2, 1);
endtask

// late start: the start-up sync to one tile is dropped or held on its eject output

// A head word declared with an initializer inside the always block below would be static and keep the value
// of its first pass, so the sync would never be recognized. The test is made in an automatic function.
function automatic bit late_step(int t, ppn_flit_t driven);
  if (driven.valid !== 1'b1) return 0;
  if (driven.cls == ClassTt && driven.head) begin
    ppn_head_t head = driven.data;
    late_busy[t] = head.kind == KindSync && head.startup && int'(head.dst) == t;
  end
  if (!late_busy[t]) return 0;
  if (late_action == EditHold) late_flits.push_back(driven);
  if (driven.tail) begin
    late_busy[t] = 0;
    late_cut++;
  end
  return 1;
endfunction

for (genvar t = 0; t < N; t++) begin : gen_late_cut
  always @(negedge clk_noc) begin
    ppn_flit_t driven;
    if (late_forced[t]) release dut.router_out_flit[t][PortLocal];
    late_forced[t] = 1'b0;
    if (late_tile == t && late_cut == 0 && rst_noc_n === 1'b1) begin
      driven = dut.router_out_flit[t][PortLocal];
      if (late_step(t, driven)) begin
        late_value[t] = driven;
        late_value[t].valid = 1'b0;
        force dut.router_out_flit[t][PortLocal] = late_value[t];
        late_forced[t] = 1'b1;
      end
    end
  end
end

// the mode run with the late tile: it hears no decision before its first waiting cycle
function automatic void predict_late();
  if (late_tile >= 0 && ppn_model_stim_unstarted(late_tile, late_from) != 0) fail("model refused the late tile");
endfunction

// start-up syncs on the eject links: one per tile but the master and the late tile, all with one epoch
function automatic longint startup_epoch(int tile);
  longint epoch = -1;
  for (int t = 0; t < N; t++) begin
    int count = 0;
    foreach (eject_log[t][i]) begin
      eject_msg_t msg = eject_log[t][i];
      if (msg.head.kind != KindSync || !msg.head.startup) continue;
      count++;
      if (epoch < 0) epoch = longint'(msg.payload[1]);
      else if (longint'(msg.payload[1]) != epoch)
        fail($sformatf("tile %0d: start-up sync with epoch %0d, another had %0d", t, msg.payload[1], epoch));
    end
    if (count != (t == Cfg.time_master || t == tile ? 0 : 1))
      fail($sformatf("tile %0d: %0d start-up syncs on its eject link", t, count));
  end
  return epoch;
endfunction

// the late tile's status and the network's while it has not started
task automatic late_out(int tile, bit resynced, string phase);
  logic [31:0] value;
  apb.read_ok(RegStatus, value);
  if (value[StatusRunning] || value[StatusActiveValid] || !value[StatusStarting])
    fail($sformatf("%s: STATUS 0x%08h, STARTING without RUNNING and ACTIVE_VALID expected", phase, value));
  apb.read_ok(RegTileRunning, value);
  if (value[15:0] != 16'(~(1 << tile))) fail($sformatf("%s: TILE_RUNNING 0x%04h, every tile but %0d expected", phase,
                                                      value[15:0], tile));
  apb.read_ok(RegTileStopped, value);
  if (value[15:0] != 0) fail($sformatf("%s: TILE_STOPPED 0x%04h", phase, value[15:0]));
  apb.read_ok(tile_reg(tile, TileStat), value);
  if (value[TileStatusRunning] || value[TileStatusTtStopped] || value[TileStatusTimeValid] != resynced)
    fail($sformatf("%s: TILE_STAT of tile %0d 0x%03h, running and TT stopped clear, time valid %0b expected", phase, tile,
                   value[8:0], resynced));
endtask

task automatic late_suspicion(int tile, output int value);
  logic [31:0] word;
  apb.write_ok(RegDiagSuspSel, tile);
  apb.read_ok(RegDiagSusp, word);
  value = int'(word[7:0]);
endtask

// The tile's sync of cycle 4 is the first published after the resync write late in cycle 3, so cycle 5 is its
// first waiting cycle and it runs from cycle 6. A slack event makes cycle 5's decision switch the network to
// mode 1, and clearing it brings the network back to mode 0 with the tile running.
task automatic late_start(int action);
  tb_image image;
  tb_image other;
  tb_image images[$];
  int tile;
  int event_tile;
  longint commit_now;
  longint epoch;
  longint read_edge;
  longint running_now = -1;
  longint resync_cycle = 3;
  longint first_run;
  int suspicion[3];
  logic [31:0] low;
  logic [31:0] high;
  logic [31:0] value;
  logic [MaxRes-1:0] fenced;
  bit err;

  arm_watchdog(600000);
  tile = random_tile(-1, -1);
  event_tile = random_tile(tile, -1);
  power_on_reset();
  agree_load(case_path("IMAGE", "modes.txt"), 0, other);
  if (other == null) return;
  agree_load(case_path("IMAGE", "modes.txt"), 1, image);
  if (image == null) return;
  images.push_back(image);
  write_all_tx(images);
  apb.write_ok(RegDiagThreshold, 255);
  arm_watchdog(longint'(14) * image.cycle_len + 300000);

  // start with the tile's start-up sync cut
  late_tile = tile;
  late_from = PlanCycles;
  late_action = action;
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
  if (epoch < commit_now + Cfg.start_lead || epoch > commit_now + Cfg.start_lead + 16)
    fail($sformatf("epoch %0d, the start at %0d plus start_lead %0d expected", epoch, commit_now, Cfg.start_lead));
  last_epoch = epoch;
  scoreboard.start(epoch, image);
  agree_watch_start();
  fork
    agree_track(0, 11);
  join_none

  // the network runs without the tile
  wait_until_now(tick_now(1, 20));
  late_out(tile, 0, "cycle 1");
  apb.write_ok(RegIrqStatus, 32'hFFFF_FFFF);
  apb.write_ok(RegSchedBankSel, 0);
  apb.apb_write(RegCommitAtCycle, 32'(current_cycle() + 4), err);
  if (!err) fail("COMMIT_AT_CYCLE accepted while a tile has not started");
  apb.read_ok(RegStatus, value);
  if (!value[StatusCommitRefused]) fail($sformatf("STATUS 0x%08h after a refused commit, COMMIT_REFUSED expected", value));
  apb.write_ok(RegSchedBankSel, 1);
  wait_until_now(tick_now(resync_cycle, image.cycle_len / 2));
  late_out(tile, 0, $sformatf("cycle %0d", resync_cycle));

  // the resync, late in the cycle and after its decisions
  wait_until_now(tick_now(resync_cycle, image.cycle_len - 30));
  late_from = int'(resync_cycle) + 2;
  first_run = resync_cycle + 3;
  apb.write_ok(RegResync, 32'(1 << tile));
  if (current_cycle() != resync_cycle) fail($sformatf("RESYNC write completed in cycle %0d", current_cycle()));
  wait_planned(resync_cycle + 1);
  raise_event(event_tile, CtxSlack, tick_now(resync_cycle + 2, 0) - 80);

  // time set in the next cycle, the tile waiting in the one after
  wait_until_now(tick_now(first_run - 1, image.cycle_len / 2));
  late_out(tile, 1, $sformatf("cycle %0d", first_run - 1));
  apb.read_ok(RegIrqStatus, value);
  if (value[IrqCommitDone]) fail($sformatf("IRQ_STATUS 0x%08h: COMMIT_DONE before the tile runs", value));

  // a held start-up sync comes back once the tile waits, and must change nothing
  if (action == EditHold) begin
    int tail = -1;
    int mode = plan_mode[first_run-1];
    int from = int'(scoreboard.now_of(noc_cycle) - tick_now(first_run - 1, 0)) + 30;
    for (int k = from; k < image.cycle_len - 40 && tail < 0; k++)
      if (eject_idle(image, mode, tile, k - late_flits.size() - 2, k + 2)) tail = k;
    if (late_flits.size() != 4 || tail < 0) begin
      fail($sformatf("%0d flits held, no idle ticks on tile %0d's eject output in cycle %0d", late_flits.size(), tile,
                     first_run - 1));
      return;
    end
    begin
      ppn_head_t head = late_flits[0].data;
      foreach (late_flits[i]) held_flits.push_back(late_flits[i]);
      assertions_off();
      edit_on = 1;
      replay_copy(tile, tick_now(first_run - 1, tail), first_run - 1, int'(head.seq), int'(head.mode));
    end
  end

  // RUNNING rises at the boundary into the first_run cycle and not before
  wait_until_now(tick_now(first_run - 1, image.cycle_len - 55));
  late_suspicion(tile, suspicion[0]);
  wait_until_now(tick_now(first_run - 1, image.cycle_len - 30));
  while (scoreboard.now_of(noc_cycle) < tick_now(first_run, 100) && running_now < 0) begin
    apb.read_ok(RegStatus, value);
    if (value[StatusRunning]) running_now = scoreboard.now_of(noc_cycle);
  end
  if (running_now < 0) fail($sformatf("STATUS.RUNNING still clear on tick 100 of cycle %0d", first_run));
  else if (running_now <= tick_now(first_run, 1) || running_now > tick_now(first_run, 1 + StatusLag))
    fail($sformatf("STATUS.RUNNING set on tick %0d of cycle %0d, from tick 2 to %0d expected",
                   running_now - tick_now(first_run, 0), first_run, 1 + StatusLag));
  apb.read_ok(RegStatus, value);
  if (!value[StatusActiveValid] || value[StatusStarting] || !value[StatusActiveBank])
    fail($sformatf("STATUS 0x%08h with every tile running", value));
  apb.read_ok(RegTileRunning, value);
  if (value[15:0] != 16'hFFFF) fail($sformatf("TILE_RUNNING 0x%04h in cycle %0d", value[15:0], first_run));
  apb.read_ok(RegIrqStatus, value);
  if (!value[IrqCommitDone]) fail($sformatf("IRQ_STATUS 0x%08h: no COMMIT_DONE once every tile runs", value));
  apb.read_ok(RegEpochLo, low);
  apb.read_ok(RegEpochHi, high);
  if ({high, low} != epoch) fail($sformatf("EPOCH %0d, the start-up syncs carried %0d", {high, low}, epoch));
  wait_until_now(tick_now(first_run, image.cycle_len - 30));
  late_suspicion(tile, suspicion[1]);
  raise_event(event_tile, 0, tick_now(first_run + 2, 0) - 80);
  wait_until_now(tick_now(first_run + 3, image.cycle_len - 30));
  late_suspicion(tile, suspicion[2]);
  agree_finish(11);

  // the model's prediction and what diagnosis made of the silent tile
  for (longint c = 0; c < first_run; c++)
    if (plan_tile[c][tile] != -1) fail($sformatf("model: tile %0d in mode %0d in cycle %0d", tile, plan_tile[c][tile], c));
  if (plan_mode[first_run] != 1 || plan_tile[first_run][tile] != 1 || plan_mode[first_run+3] != 0)
    fail($sformatf("model: network %0d, tile %0d in cycle %0d, network %0d in cycle %0d", plan_mode[first_run],
                   plan_tile[first_run][tile], first_run, plan_mode[first_run+3], first_run + 3));
  if (suspicion[0] == 0 || suspicion[1] >= suspicion[0] || suspicion[2] >= suspicion[1])
    fail($sformatf("suspicion of tile %0d %0d, %0d and %0d in cycles %0d to %0d, charged and then falling expected", tile,
                   suspicion[0], suspicion[1], suspicion[2], first_run - 1, first_run + 3));
  apb.read_ok(RegDiagNamed, value);
  if (value[31]) fail($sformatf("DIAG_NAMED 0x%08h at a threshold of 255", value));
  read_fenced(fenced);
  if (fenced != 0) fail($sformatf("FENCED 0x%020h", fenced));
  apb.read_ok(RegFaultLogCount, value);
  if (value[4:0] != 0) fail($sformatf("FAULT_LOG_COUNT 0x%08h", value));
  apb.read_ok(tile_reg(tile, TileDecisionsLost), value);
  if (value != 0) fail($sformatf("tile %0d: DECISIONS_LOST %0d", tile, value));
  apb.read_ok(RegIrqStatus, value);
  if (value[IrqDecisionLost] || value[IrqTtStopped])
    fail($sformatf("IRQ_STATUS 0x%08h: DECISION_LOST or TT_STOPPED raised", value));
  foreach (stat_log[tile][i])
    if (stat_log[tile][i].running && stat_log[tile][i].now < tick_now(first_run, 0))
      fail($sformatf("tile %0d running on tick %0d of cycle %0d", tile,
                     stat_log[tile][i].now - tick_now(scoreboard.timeline.cycle_at(stat_log[tile][i].now), 0),
                     scoreboard.timeline.cycle_at(stat_log[tile][i].now)));
  note($sformatf("tile %0d %s its start-up sync, resynced in cycle %0d, running from cycle %0d; suspicion %0d %0d %0d; %s",
                 tile, action == EditHold ? "had" : "lost", resync_cycle, first_run, suspicion[0], suspicion[1],
                 suspicion[2], action == EditHold ? "the held sync replayed while it waited" : "nothing replayed"));
  agree_health(16'h0000);
  late_tile = -1;
endtask

task automatic test_late_sync_start();
  late_start(EditDrop);
endtask

task automatic test_late_sync_delay();
  late_start(EditHold);
endtask

tb_scoreboard scoreboard = new();
tb_be_traffic be;
bit readers_on;
bit updaters_on;
bit reader_pause[N];
int reader_ports[N][$];
longint reset_from[$];
longint reset_to[$];
int reset_slverr;
int reset_okay;
int reset_reads;
int reads_done[N];
string cases_dir = "dv/tests/cases";

task automatic arm_watchdog(longint cycles);
  watchdog_limit = noc_cycle + cycles;
endtask

task automatic noc_cycles(int count);
  repeat (count) @(negedge clk_noc);
endtask

task automatic wait_until_now(longint now);
  while (scoreboard.now_of(noc_cycle) < now) @(negedge clk_noc);
endtask

// both resets from power-up, released one after the other
task automatic power_on_reset();
  rst_noc_n = 1'b0;
  aresetn   = '0;
  noc_cycles(20 + rnd(20));
  for (int t = 0; t < N; t++) begin
    automatic int tile = t;
    fork
      begin
        axi[tile].tick(2 + rnd(8));
        aresetn[tile] = 1'b1;
      end
    join_none
  end
  noc_cycles(rnd(10));
  rst_noc_n = 1'b1;
  noc_cycles(64);
  if (aresetn !== '1) begin
    noc_cycles(200);
    if (aresetn !== '1) fail("tile resets not released");
  end
endtask

// the firmware's load: select the bank and write the image into it
task automatic firmware_load(input string path, input int bank, output tb_image image);
  apb.write_ok(RegSchedBankSel, bank);
  apb.load_image(path, image);
endtask

// the firmware's start: commit while stopped and wait until every tile runs
task automatic firmware_commit(input int bank, output bit ok);
  logic [31:0] status;
  bit err;

  apb.write_ok(RegSchedBankSel, bank);
  apb.apb_write(RegCommitAtCycle, rnd(1000), err);
  if (err) begin
    fail($sformatf("start of bank %0d refused", bank));
    ok = 0;
    return;
  end
  commit_edge = noc_cycle;
  apb.poll(RegStatus, (1 << StatusRunning) | (1 << StatusActiveValid) | (1 << StatusActiveBank),
           (1 << StatusRunning) | (1 << StatusActiveValid) | (bank << StatusActiveBank), 20000, ok);
  if (!ok) begin
    apb.read_ok(RegStatus, status);
    fail($sformatf("start of bank %0d: STATUS 0x%08h after 20000 cycles", bank, status));
    return;
  end
  calibrate_time();
endtask

longint commit_edge;

// load, write the TX buffers, start and attach the scoreboard
task automatic bring_up(input string path, input int bank, output tb_image image);
  tb_image images[$];
  bit ok;

  firmware_load(path, bank, image);
  if (image == null) return;
  images.push_back(image);
  write_all_tx(images);
  firmware_commit(bank, ok);
  if (!ok) begin
    image = null;
    return;
  end
  scoreboard.start(last_epoch, image);
endtask

function automatic string case_path(string plusarg, string file);
  string path;
  if ($value$plusargs({plusarg, "=%s"}, path)) return path;
  return {cases_dir, "/", file};
endfunction

// the block's now against the testbench's cycle count, and the epoch
task automatic calibrate_time();
  logic [31:0] low;
  logic [31:0] high;
  longint now;
  longint epoch;
  longint read_edge;

  apb.read_ok(RegTimeLo, low);
  read_edge = noc_cycle;
  apb.read_ok(RegTimeHi, high);
  now = {high, low};
  apb.read_ok(RegEpochLo, low);
  apb.read_ok(RegEpochHi, high);
  epoch = {high, low};
  scoreboard.calibrate(read_edge, now);
  note($sformatf("now %0d on NoC edge %0d, epoch %0d", now, read_edge, epoch));
  if (now < epoch) fail($sformatf("running, but now %0d is before the epoch %0d", now, epoch));
  last_epoch = epoch;
endtask

longint last_epoch;

// whether TICK and CYCLE_LO read on an edge agree with the calibrated time
task automatic check_time_registers();
  logic [31:0] value;
  longint edge_count;
  longint expected;
  tb_timeline timeline = scoreboard.timeline;

  apb.read_ok(RegTick, value);
  edge_count = noc_cycle;
  expected   = scoreboard.now_of(edge_count) - timeline.cycle_start(timeline.cycle_at(scoreboard.now_of(edge_count)));
  if (value != expected) fail($sformatf("TICK read %0d, %0d expected from TIME_LO", value, expected));
  apb.read_ok(RegCycleLo, value);
  edge_count = noc_cycle;
  expected   = timeline.cycle_at(scoreboard.now_of(edge_count));
  if (value != expected[31:0]) fail($sformatf("CYCLE_LO read %0d, %0d expected", value, expected));
endtask

// the current cycle and tick as the calibration says
function automatic longint current_cycle();
  return scoreboard.timeline.cycle_at(scoreboard.now_of(noc_cycle));
endfunction

// TX buffers
task automatic write_tx(int tile, int port, int words, output tb_axi_txn txn, input bit no_delay = 0);
  logic [63:0] data[$];
  int version = scoreboard.next_version(tile, port);

  for (int k = 0; k < words; k++) data.push_back(tt_word(tile, port, version, k));
  scoreboard.version_started(tile, port, version, noc_cycle);
  axi[tile].write_burst(tx_buf_addr(port), data, AxiBurstIncr, txn, no_delay);
  if (txn.lost) scoreboard.version_ended(tile, port, version, noc_cycle, 0, txn.w_beats < words);
  else begin
    scoreboard.version_ended(tile, port, version, noc_cycle, txn.resp[0] == AxiRespOkay, txn.resp[0] != AxiRespOkay);
    if (in_reset_window(txn)) check_reset_response(txn, $sformatf("tx %0d.%0d", tile, port));
    else if (txn.resp[0] != AxiRespOkay) fail($sformatf("tx %0d.%0d: write response %0d", tile, port, txn.resp[0]));
  end
endtask

// the longest message each TX buffer sends in the images
function automatic int tx_words(tb_image images[$], int tile, int port);
  int words = 0;
  foreach (images[i])
  for (int mode = 0; mode < NumModes; mode++)
  foreach (images[i].msgs[mode][k])
  if (tb_image::is_buffered(
          images[i].msgs[mode][k]
      ) && images[i].msgs[mode][k].src == tile && images[i].msgs[mode][k].port == port &&
          images[i].msgs[mode][k].words > words)
    words = images[i].msgs[mode][k].words;
  return words;
endfunction

task automatic write_all_tx(tb_image images[$]);
  for (int t = 0; t < N; t++) begin
    automatic int tile = t;
    fork
      for (int port = 0; port < MsgBufs; port++) begin
        tb_axi_txn txn;
        int words = tx_words(images, tile, port);
        if (words > 0) write_tx(tile, port, words, txn);
      end
    join_none
  end
  wait fork;
endtask

// the RX buffers each tile reads
task automatic set_reader_ports(tb_image images[$]);
  for (int t = 0; t < N; t++) begin
    reader_ports[t].delete();
    foreach (images[i]) begin
      for (int mode = 0; mode < NumModes; mode++) begin
        int ports[$];
        images[i].rx_ports(mode, t, ports);
        foreach (ports[k]) begin
          int found[$] = reader_ports[t].find_first_index(p) with (p == ports[k]);
          if (found.size() == 0) reader_ports[t].push_back(ports[k]);
        end
      end
    end
  end
endtask

function automatic bit in_reset_window(tb_axi_txn txn);
  foreach (reset_from[i]) if (txn.start_cycle <= reset_to[i] && txn.end_cycle >= reset_from[i]) return 1;
  return 0;
endfunction

// A transaction accepted before a NoC reset and answered after it must end with SLVERR, and one accepted
// after the reset with OKAY. The margin covers the reset's way into the tile clock domain.
localparam int ResetMargin = 16;

task automatic check_reset_response(tb_axi_txn txn, string what);
  logic [1:0] last = txn.resp.size() != 0 ? txn.resp[txn.resp.size()-1] : AxiRespOkay;
  reset_reads++;
  if (txn.resp.size() == 0) return;
  if (last == AxiRespSlverr) reset_slverr++;
  else if (last == AxiRespOkay) reset_okay++;
  if (txn.accept_cycle < reset_from[0] && txn.end_cycle > reset_from[0] + ResetMargin && last != AxiRespSlverr)
    fail($sformatf(
         "%s: accepted on NoC edge %0d before the reset at %0d, answered at %0d with %0d, SLVERR expected",
         what,
         txn.accept_cycle,
         reset_from[0],
         txn.end_cycle,
         last
         ));
  if (txn.accept_cycle > reset_to[0] + ResetMargin && last != AxiRespOkay)
    fail($sformatf(
         "%s: accepted on NoC edge %0d after the reset ended at %0d, response %0d",
         what,
         txn.accept_cycle,
         reset_to[0],
         last
         ));
  if (last != AxiRespOkay && last != AxiRespSlverr) fail($sformatf("%s: response %0d across a NoC reset", what, last));
  foreach (txn.data[i])
    if (txn.resp[i] == AxiRespSlverr && txn.data[i] != 0)
      fail($sformatf("%s: SLVERR beat %0d carries 0x%016h, zero expected", what, i, txn.data[i]));
endtask

task automatic read_rx(int tile, int port, output tb_axi_txn txn, input bit no_delay = 0);
  axi[tile].read_burst(rx_buf_addr(port), RxWords, txn, AxiBurstIncr, no_delay);
  if (txn.lost) return;
  reads_done[tile]++;
  if (in_reset_window(txn)) begin
    check_reset_response(txn, $sformatf("rx %0d.%0d", tile, port));
    return;
  end
  scoreboard.check_rx(tile, port, txn);
endtask

int active_workers;

task automatic rx_reader(int tile);
  active_workers++;
  while (readers_on) begin
    if (reader_pause[tile] || reader_ports[tile].size() == 0 || axi[tile].in_reset()) axi[tile].tick();
    else begin
      foreach (reader_ports[tile][i]) begin
        tb_axi_txn txn;
        if (!readers_on || reader_pause[tile]) break;
        read_rx(tile, reader_ports[tile][i], txn);
      end
    end
  end
  active_workers--;
endtask

// rewrite a random TX buffer of the tile now and then
task automatic tx_updater(int tile, tb_image images[$]);
  active_workers++;
  while (updaters_on) begin
    int port = rnd(MsgBufs);
    int words = tx_words(images, tile, port);
    axi[tile].tick(50 + rnd(400));
    if (words > 0 && !reader_pause[tile] && !axi[tile].in_reset()) begin
      tb_axi_txn txn;
      write_tx(tile, port, words, txn);
    end
  end
  active_workers--;
endtask

task automatic start_traffic(tb_image images[$]);
  set_reader_ports(images);
  readers_on  = 1;
  updaters_on = 1;
  for (int t = 0; t < N; t++) begin
    automatic int tile = t;
    fork
      rx_reader(tile);
      tx_updater(tile, images);
    join_none
  end
endtask

task automatic stop_traffic();
  readers_on  = 0;
  updaters_on = 0;
  while (active_workers != 0) @(negedge clk_noc);
endtask

// best-effort load as the plusarg asks, or the test's default without it
function automatic bit be_wanted(bit default_on = 0);
  int value;
  if ($value$plusargs("BE_LOAD=%d", value)) return value != 0;
  return default_on;
endfunction

task automatic start_be();
  be = new(axi);
  be.start();
endtask

task automatic wait_cycles_of_schedule(longint cycles);
  longint target = scoreboard.timeline.cycle_start(current_cycle() + cycles);
  wait_until_now(target);
endtask

// counters that a healthy run leaves at zero
task automatic check_health();
  logic [31:0] value;
  apb.read_ok(RegTileStopped, value);
  if (value != 0) fail($sformatf("TILE_STOPPED 0x%04h", value));
  apb.read_ok(RegTileCutoff, value);
  if (value != 0) fail($sformatf("TILE_CUTOFF 0x%04h", value));
  apb.read_ok(RegTileFailsilent, value);
  if (value != 0) fail($sformatf("TILE_FAILSILENT 0x%04h", value));
  apb.read_ok(RegTileRunning, value);
  if (value != 16'hFFFF) fail($sformatf("TILE_RUNNING 0x%04h", value));
  for (int t = 0; t < N; t++) begin
    apb.read_ok(tile_reg(t, TileCollisions), value);
    if (value != 0) fail($sformatf("tile %0d: %0d TT collisions", t, value));
    apb.read_ok(tile_reg(t, TileGuardViolations), value);
    if (value != 0) fail($sformatf("tile %0d: %0d guard violations", t, value));
  end
  check_overruns();
  check_error_counters();
endtask

// MON_OVERRUNS: zero unless a test opens a tile and names its reason
localparam logic [31:0] TileMonOverruns = 32'h5118;

logic [N-1:0] overrun_open = '0;
string        overrun_reason = "";

function automatic void overruns_open(logic [N-1:0] tiles, string reason);
  overrun_open |= tiles;
  overrun_reason = overrun_reason == "" ? reason : {overrun_reason, "; ", reason};
endfunction

task automatic check_overruns();
  logic [31:0] value;
  string seen = "";
  for (int t = 0; t < N; t++) begin
    apb.read_ok(tile_reg(t, TileMonOverruns), value);
    if (overrun_open[t]) seen = {seen, $sformatf(" tile %0d %0d", t, value)};
    else if (value != 0) fail($sformatf("tile %0d: MON_OVERRUNS %0d", t, value));
  end
  if (overrun_open != 0) note($sformatf("MON_OVERRUNS open (%s):%s", overrun_reason, seen));
endtask

// per-tile error counters: zero at the end of a fault-free run, or the counts the test provoked
localparam int ErrorCounters = 4;
localparam int CountSched = 0;
localparam int CountRoute = 1;
localparam int CountDiscards = 2;
localparam int CountRejects = 3;

int           error_expected[ErrorCounters][N];
logic [N-1:0] error_open[ErrorCounters];
string        error_reason = "";

initial for (int kind = 0; kind < ErrorCounters; kind++) begin
  error_open[kind] = '0;
  for (int t = 0; t < N; t++) error_expected[kind][t] = 0;
end

function automatic logic [31:0] error_counter_reg(int kind);
  case (kind)
    CountSched: return TileSchedErrors;
    CountRoute: return TileRouteErrors;
    CountDiscards: return TileBeDiscards;
    default: return TileBeRejects;
  endcase
endfunction

function automatic string error_counter_name(int kind);
  case (kind)
    CountSched: return "SCHED_ERRORS";
    CountRoute: return "ROUTE_ERRORS";
    CountDiscards: return "BE_DISCARDS";
    default: return "BE_REJECTS";
  endcase
endfunction

// A test whose stimulus leaves a count unknown to the testbench opens that counter at the tiles the stimulus can
// reach and names its reason. Open counts are printed, and every other count must equal error_expected.
function automatic void error_counts_open(int kind, logic [N-1:0] tiles, string reason);
  error_open[kind] |= tiles;
  if (error_reason == "") error_reason = reason;
  else if (error_reason != reason) error_reason = {error_reason, "; ", reason};
endfunction

// ROUTE_ERRORS of every tile as the model's fault simulation counts them
function automatic void error_route_from_model();
  for (int t = 0; t < N; t++) error_expected[CountRoute][t] = ppn_model_sim_route_errors(t);
endfunction

task automatic check_error_counters();
  logic [31:0] value;
  string seen = "";
  bit open = 0;
  for (int kind = 0; kind < ErrorCounters; kind++)
    for (int t = 0; t < N; t++) begin
      apb.read_ok(tile_reg(t, error_counter_reg(kind)), value);
      if (error_open[kind][t]) begin
        open = 1;
        if (value != 0) seen = {seen, $sformatf(" tile %0d %s %0d", t, error_counter_name(kind), value)};
      end else if (value != 32'(error_expected[kind][t]))
        fail($sformatf("tile %0d: %s %0d, %0d expected", t, error_counter_name(kind), value, error_expected[kind][t]));
    end
  if (open) note($sformatf("error counters open (%s):%s", error_reason, seen == "" ? " all zero" : seen));
endtask

// The block's own assertions watch the nets that are forced, so they are switched off while a force is
// applied and for two cycles after its release. Only assert and assume directives are switched, because the
// simulator applies assertion control to the whole model and would also stop the cover points of tb_cover.
task automatic assertions_off();
  $assertcontrol(4, 15, 5, 0, dut);
endtask

task automatic assertions_on();
  noc_cycles(2);
  $assertcontrol(3, 15, 5, 0, dut);
endtask

// a message written straight onto a tile's local link, one flit per cycle
task automatic drive_ni_message(int tile, logic [63:0] head, logic [63:0] words[$]);
  ppn_flit_t flit;
  ppn_head_t fields = head;

  ppn_model_crc_reset();
  fields.route = '0;
  ppn_model_crc_word(fields);
  foreach (words[i]) ppn_model_crc_word(words[i]);
  @(negedge clk_noc);
  assertions_off();
  flit = FlitIdle;
  flit.valid = 1'b1;
  flit.cls = ClassTt;
  flit.head = 1'b1;
  flit.data = head;
  ni_force_value[tile] = flit;
  ni_force_on[tile] = 1'b1;
  ->force_changed;
  foreach (words[i]) begin
    @(negedge clk_noc);
    flit.head = 1'b0;
    flit.data = words[i];
    ni_force_value[tile] = flit;
    ->force_changed;
  end
  @(negedge clk_noc);
  flit.tail = 1'b1;
  flit.data = 64'(unsigned'(ppn_model_crc_final()));
  ni_force_value[tile] = flit;
  ->force_changed;
  @(negedge clk_noc);
  ni_force_value[tile] = FlitIdle;
  ->force_changed;
  @(negedge clk_noc);
  ni_force_on[tile] = 1'b0;
  ->force_changed;
  assertions_on();
endtask

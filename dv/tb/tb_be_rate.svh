// be_eject_rate: BE delivery rate at one ejector

localparam int RateDst = 9;
localparam int RateReaders = 6;
localparam int RateWarmCycles = 400;
localparam int RateWindowCycles = 2000;
localparam int RateSampleCycles = 100;
localparam int RateOverloadSources = 6;
localparam int RateTileHalfPeriod = 1500;
localparam real RateShare = 0.95;
localparam real RateBacklogShare = 0.5;

// flits on every eject link and every injection, counted from time zero
longint rate_eject_flits[N];
longint rate_eject_heads[N];
longint rate_eject_tt[N];
longint rate_eject_mixed[N];
bit     rate_eject_open[N][NumVc];
longint rate_inject_flits[N];
longint rate_inject_heads[N];

// BE_TX writes answered at each port, and the cycles in which one of them had not started
longint rate_written[N];
longint rate_pending_base[N];
longint rate_waiting_cycles[N];
bit     rate_watch[N];

for (genvar t = 0; t < N; t++) begin : gen_rate
  ppn_flit_t eject_flit;
  ppn_flit_t inject_flit;

  assign eject_flit  = router_out_seen[t][PortLocal];
  assign inject_flit = dut.gen_tile[t].u_tile.ni_flit;

  initial begin
    rate_eject_flits[t] = 0;
    rate_eject_heads[t] = 0;
    rate_eject_tt[t] = 0;
    rate_eject_mixed[t] = 0;
    for (int vc = 0; vc < NumVc; vc++) rate_eject_open[t][vc] = 0;
    rate_inject_flits[t] = 0;
    rate_inject_heads[t] = 0;
    rate_written[t] = 0;
    rate_pending_base[t] = 0;
    rate_waiting_cycles[t] = 0;
    rate_watch[t] = 0;
  end

  always @(posedge clk_noc) begin
    if (eject_flit.valid === 1'b1 && eject_flit.cls == ClassTt) rate_eject_tt[t]++;
    if (eject_flit.valid === 1'b1 && eject_flit.cls == ClassBe) begin
      rate_eject_flits[t]++;
      if (rate_eject_open[t][1-int'(eject_flit.vc)]) rate_eject_mixed[t]++;
      if (eject_flit.head) begin
        rate_eject_heads[t]++;
        rate_eject_open[t][eject_flit.vc] = !eject_flit.tail;
      end else if (eject_flit.tail) rate_eject_open[t][eject_flit.vc] = 0;
    end
    if (inject_flit.valid === 1'b1 && inject_flit.cls == ClassBe) begin
      rate_inject_flits[t]++;
      if (inject_flit.head) rate_inject_heads[t]++;
    end
    if (rate_watch[t] && rate_written[t] - rate_inject_heads[t] > rate_pending_base[t]) rate_waiting_cycles[t]++;
  end
end

// one measurement: what each counter showed over the window
typedef struct {
  string  name;
  int     words;
  int     vcs;
  int     sources;
  bit     overload;
  longint cycles;
  longint tt_ticks;
  longint tt_seen;
  longint inject_flits;
  longint inject_packets;
  longint eject_flits;
  longint eject_packets;
  longint mixed_flits;
  longint delivered;
  int     empty_reads;
  int     count_max;
  real    backlog;
} rate_result_t;

bit           rate_sending;
bit           rate_reading;
int           rate_senders_active;
int           rate_readers_active;
longint       rate_popped_at[$];
longint       rate_empty_at[$];
int           rate_count_max;
rate_result_t rate_results[$];

task automatic rate_sender(tb_be_traffic traffic, int src, int vc, int words);
  rate_senders_active++;
  while (rate_sending) begin
    traffic.send_one(src, RateDst, vc, words);
    rate_written[src]++;
  end
  rate_senders_active--;
endtask

// Every read asks for exactly one packet of the case's length, so that no beat is wasted past it.
task automatic rate_reader(tb_be_traffic traffic, int words);
  rate_readers_active++;
  while (rate_reading) begin
    tb_axi_txn txn;
    axi[RateDst].read_burst(AxiBeRx, words + 1, txn, AxiBurstIncr, 1);
    if (txn.lost) fail("BE_RX read lost");
    else if (txn.worst_resp() != AxiRespOkay) fail($sformatf("BE_RX read response %0d", txn.worst_resp()));
    else if (txn.data[0][31]) begin
      rate_popped_at.push_back(txn.accept_cycle);
      traffic.take(RateDst, txn);
    end else rate_empty_at.push_back(txn.accept_cycle);
  end
  rate_readers_active--;
endtask

task automatic rate_queue_count(output longint accepted, output int count);
  tb_axi_txn txn;
  axi[RateDst].read_burst(AxiBeRxCount, 1, txn, AxiBurstIncr, 1);
  accepted = txn.accept_cycle;
  count = 0;
  if (txn.lost || txn.resp[0] != AxiRespOkay) fail("BE_RX_COUNT read failed");
  else count = int'(txn.data[0][31:0]);
  if (count > rate_count_max) rate_count_max = count;
endtask

// TT flits on a tile's eject link between two edges, from the model's messages and the formula's flit ticks
function automatic longint rate_tt_ticks(int dst, longint from_edge, longint to_edge);
  tb_timeline timeline = scoreboard.timeline;
  longint from_now = scoreboard.now_of(from_edge);
  longint to_now = scoreboard.now_of(to_edge);
  longint ticks = 0;
  for (longint c = timeline.cycle_at(from_now) - 1; c <= timeline.cycle_at(to_now); c++) begin
    tb_image image;
    int mode;
    longint start;
    if (c < 0) continue;
    image = timeline.image_of(c);
    mode  = timeline.mode_of(c);
    start = timeline.cycle_start(c);
    foreach (image.msgs[mode][i]) begin
      tb_msg_t msg = image.msgs[mode][i];
      longint head = start + msg.instant + TxDelay + TicksPerRouter * msg.routers - 1;
      if (msg.dst != dst) continue;
      for (int f = 0; f < msg.words + 2; f++) if (head + f >= from_now && head + f < to_now) ticks++;
    end
  end
  return ticks;
endfunction

function automatic real rate_of(longint count, longint cycles);
  return cycles > 0 ? real'(count) / real'(cycles) : 0.0;
endfunction

task automatic rate_case(string name, int words, int sources[$], int vcs[$], bit overload);
  tb_be_traffic traffic = new(axi);
  rate_result_t result;
  longint from_edge;
  longint to_edge;
  longint from_read;
  longint to_read;
  int from_count;
  int to_count;
  longint inject_flits[$];
  longint inject_heads[$];
  longint eject_flits;
  longint eject_heads;
  longint eject_tt;
  longint eject_mixed;
  real backlog = 1.0;
  bit used_vc[NumVc];

  traffic.full_load = 1;
  rate_popped_at.delete();
  rate_empty_at.delete();
  rate_count_max = 0;
  foreach (used_vc[vc]) used_vc[vc] = 0;
  foreach (vcs[i]) used_vc[vcs[i]] = 1;
  foreach (sources[i]) begin
    rate_pending_base[sources[i]] = rate_written[sources[i]] - rate_inject_heads[sources[i]];
    rate_watch[sources[i]] = 0;
  end

  rate_sending = 1;
  rate_reading = 1;
  foreach (sources[i]) begin
    automatic int src = sources[i];
    automatic int vc = vcs[i];
    fork
      rate_sender(traffic, src, vc, words);
    join_none
  end
  for (int k = 0; k < RateReaders; k++)
    fork
      rate_reader(traffic, words);
    join_none
  noc_cycles(RateWarmCycles);

  // window
  from_edge = noc_cycle;
  foreach (sources[i]) begin
    inject_flits.push_back(rate_inject_flits[sources[i]]);
    inject_heads.push_back(rate_inject_heads[sources[i]]);
    rate_waiting_cycles[sources[i]] = 0;
    rate_watch[sources[i]] = 1;
  end
  eject_flits = rate_eject_flits[RateDst];
  eject_heads = rate_eject_heads[RateDst];
  eject_tt = rate_eject_tt[RateDst];
  eject_mixed = rate_eject_mixed[RateDst];
  rate_queue_count(from_read, from_count);
  while (noc_cycle < from_edge + RateWindowCycles) begin
    longint sampled;
    int count;
    noc_cycles(RateSampleCycles);
    rate_queue_count(sampled, count);
  end
  to_edge = noc_cycle;
  result.inject_flits = 0;
  result.inject_packets = 0;
  foreach (sources[i]) begin
    real share = rate_of(rate_waiting_cycles[sources[i]], to_edge - from_edge);
    rate_watch[sources[i]] = 0;
    result.inject_flits += rate_inject_flits[sources[i]] - inject_flits[i];
    result.inject_packets += rate_inject_heads[sources[i]] - inject_heads[i];
    if (share < backlog) backlog = share;
  end
  result.eject_flits = rate_eject_flits[RateDst] - eject_flits;
  result.eject_packets = rate_eject_heads[RateDst] - eject_heads;
  result.tt_seen = rate_eject_tt[RateDst] - eject_tt;
  result.mixed_flits = rate_eject_mixed[RateDst] - eject_mixed;
  rate_queue_count(to_read, to_count);

  // everything sent must arrive
  rate_sending = 0;
  while (rate_senders_active != 0) @(negedge clk_noc);
  traffic.drain(40000);
  rate_reading = 0;
  while (rate_readers_active != 0) @(negedge clk_noc);
  if (traffic.lost != 0 || traffic.received != traffic.sent)
    fail($sformatf("%s, %0d words: %s", name, words, traffic.summary()));

  result.name = name;
  result.words = words;
  result.vcs = 0;
  foreach (used_vc[vc]) result.vcs += used_vc[vc];
  result.sources = sources.size();
  result.overload = overload;
  result.cycles = to_edge - from_edge;
  result.tt_ticks = rate_tt_ticks(RateDst, from_edge, to_edge);
  result.delivered = to_count - from_count;
  foreach (rate_popped_at[i]) if (rate_popped_at[i] > from_read && rate_popped_at[i] < to_read) result.delivered++;
  result.empty_reads = 0;
  foreach (rate_empty_at[i]) if (rate_empty_at[i] > from_read && rate_empty_at[i] < to_read) result.empty_reads++;
  result.count_max = rate_count_max;
  result.backlog = backlog;
  rate_results.push_back(result);
  rate_report(result);
endtask

// the figures of one case and its checks
function automatic void rate_report(rate_result_t r);
  longint available = r.cycles - r.tt_ticks;
  real eject_rate = rate_of(r.eject_flits, r.cycles);
  real delivery_rate = rate_of(r.delivered * (r.words + 2), r.cycles);
  real ratio = r.eject_packets > 0 ? real'(r.delivered) / real'(r.eject_packets) : 0.0;
  real link_share = rate_of(r.eject_flits, available);
  real allowed;
  string what = $sformatf("%s, %0d words", r.name, r.words);

  $display(
      "RATE %-14s words %0d: inject %.3f flits/cycle (%0d packets), eject %.3f flits/cycle (%0d packets, %.3f of %0d free ticks), delivered %.3f flits/cycle (%0d packets), delivered/ejected %.3f, sources backlogged %.2f, queue max %0d, empty reads %0d, two-VC flits %0d",
      r.name, r.words, rate_of(r.inject_flits, r.cycles), r.inject_packets, eject_rate, r.eject_packets, link_share,
      available, delivery_rate, r.delivered, ratio, r.backlog, r.count_max, r.empty_reads, r.mixed_flits);

  if (r.tt_seen != r.tt_ticks)
    fail($sformatf("%s: %0d TT flits on the eject link, the model gives %0d", what, r.tt_seen, r.tt_ticks));
  if (r.eject_packets == 0) begin
    fail($sformatf("%s: no BE packet on the eject link in the window", what));
    return;
  end
  if (ratio < RateShare)
    fail($sformatf("%s: %0d packets delivered into the receive queue for %0d on the eject link (%.3f, at least %.2f required)",
                   what, r.delivered, r.eject_packets, ratio, RateShare));

  // A source with a complete packet still waiting for half the window offers more than the eject link takes.
  if (r.overload && r.backlog < RateBacklogShare)
    fail($sformatf(
         "%s: a source had a packet waiting in only %.2f of the window, so the offered load did not exceed the link and the link check cannot run",
         what, r.backlog));
  allowed = r.backlog >= RateBacklogShare ? real'(available) : real'(r.inject_flits);
  if (real'(r.eject_flits) < RateShare * allowed)
    fail($sformatf(
         "%s: the eject link carried %0d BE flits in %0d cycles, %.3f of the %0d that the %s allows (at least %.2f required)",
         what, r.eject_flits, r.cycles, real'(r.eject_flits) / allowed, longint'(allowed),
         r.backlog >= RateBacklogShare ? "free link" : "offered load", RateShare));
endfunction

// distinct tiles drawn from a list
function automatic void rate_pick(int pool[$], int count, ref int picked[$]);
  int left[$] = pool;
  picked.delete();
  for (int k = 0; k < count && left.size() != 0; k++) begin
    int index = rnd(left.size());
    picked.push_back(left[index]);
    left.delete(index);
  end
endfunction

task automatic test_be_eject_rate();
  tb_image image;
  int pool[$];
  int zero[N];
  int tt_flits = 0;
  bit tt_source[N];

  // every tile port runs at the NoC clock's 333 MHz, the frequency the block is specified for
  for (int t = 0; t < N; t++) tile_half_period[t] = RateTileHalfPeriod;
  note($sformatf("every tile clock period set to %0d ps for this test", 2 * RateTileHalfPeriod));
  arm_watchdog(2000000);
  power_on_reset();
  bring_up(case_path("IMAGE", "rx_back_to_back.txt"), 1, image);
  if (image == null) return;

  // sources keep off the tiles that send TT traffic
  foreach (tt_source[t]) tt_source[t] = 0;
  foreach (image.msgs[0][i]) begin
    tt_source[image.msgs[0][i].src] = 1;
    if (image.msgs[0][i].dst == RateDst) tt_flits += image.msgs[0][i].words + 2;
  end
  for (int t = 0; t < N; t++) if (t != RateDst && !tt_source[t]) pool.push_back(t);
  note($sformatf("%s: tile %0d receives %0d TT flits per %0d-tick cycle by the model, %0d tiles can send BE", image.path,
                 RateDst, tt_flits, image.cycle_len, pool.size()));
  for (int t = 0; t < N; t++) axi[t].ready_low_pct = 0;
  axi[RateDst].outstanding = 8;

  for (int words = 1; words <= MaxWords; words++) begin
    int sources[$];
    int vcs[$];
    int vc = rnd(NumVc);

    rate_pick(pool, 1, sources);
    vcs = {vc};
    rate_case("one_vc", words, sources, vcs, 0);

    rate_pick(pool, 2, sources);
    vcs = {0, 1};
    rate_case("two_vc", words, sources, vcs, 0);

    rate_pick(pool, RateOverloadSources, sources);
    vcs.delete();
    foreach (sources[i]) vcs.push_back(vc);
    rate_case("overload_one_vc", words, sources, vcs, 1);

    rate_pick(pool, RateOverloadSources, sources);
    vcs.delete();
    foreach (sources[i]) vcs.push_back(i % NumVc);
    rate_case("overload_two_vc", words, sources, vcs, 1);
  end

  // what the specification leaves to the port
  note(
      "a source sends one BE_TX packet per write response (interface specification, BE queues), so one source alone can offer less than the link takes");
  note(
      "a BE_RX read returns one packet of words + 1 beats on the tile clock, at most eight reads outstanding, and the specification gives no read latency");

  foreach (zero[t]) zero[t] = 0;
  expect_tile_counts("BE_DROPS", TileBeDrops, zero);
  check_health();
endtask

initial begin
  wait (test_go);
  if (test_name == "be_eject_rate") begin
    test_matched++;
    test_be_eject_rate();
    test_done = 1'b1;
  end
end

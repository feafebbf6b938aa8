// replicated messages: publication against the model, the hold of a TX buffer, faults on one copy

// ppn_model_sim_publish fields of the second publication follow those of the first
localparam int PublishNext = PublishTick2 - PublishTick;

localparam logic [31:0] TileSingleCopy = 32'h513C;

// the limit of the specification for seven routers and ten flits
localparam int ReplicaLimit = 36;

// a read is issued this many ticks after the publication it is meant to see
localparam int ReplicaReadLag = 2;

// ticks of uncertainty between a tile port and the NoC side, as the scoreboard's
localparam int ReplicaSlack = 64;

// one expected publication into an RX buffer
typedef struct {
  longint at;
  longint cycle;
  int     tile;
  int     port;
  int     src;
  int     words;
  int     mode;
  int     copy;
  int     paired;
  longint fire;
  int     index;
  int     a_index;
  string  path;
} rep_pub_t;

// one TT data message off an eject link
typedef struct {
  int          tile;
  int          src;
  int          port;
  int          seq;
  int          mode;
  int          copy;
  int          words;
  longint      head_now;
  longint      tail_now;
  logic [63:0] payload [8];
  int          received;
  bit          good;
} rep_copy_t;

// the pairing fields of one image, taken while the model holds it
class tb_pair_facts;
  string path;
  int    paired   [NumModes][$];
  int    copy     [NumModes][$];
  int    partner  [NumModes][$];
  int    first    [NumModes][$];
  int    tx_pairs [NumModes][NumTiles];
  int    rx_pairs [NumModes][NumTiles];

  function new(tb_image image);
    path = image.path;
    for (int mode = 0; mode < NumModes; mode++) begin
      foreach (image.msgs[mode][i]) begin
        paired[mode].push_back(ppn_model_msg(mode, i, MsgPaired));
        copy[mode].push_back(ppn_model_msg(mode, i, MsgCopy));
        partner[mode].push_back(ppn_model_msg(mode, i, MsgPartner));
        first[mode].push_back(ppn_model_msg(mode, i, MsgFirst));
      end
      for (int t = 0; t < NumTiles; t++) begin
        tx_pairs[mode][t] = ppn_model_pairs(mode, t, PairsTx);
        rx_pairs[mode][t] = ppn_model_pairs(mode, t, PairsRx);
      end
    end
  endfunction

  function automatic bit is_pair(int mode, int index);
    return paired[mode][index] == 1;
  endfunction

  // copy A of a pair, or the message itself
  function automatic int a_of(int mode, int index);
    if (is_pair(mode, index) && copy[mode][index] == 1) return partner[mode][index];
    return index;
  endfunction

  function automatic int pair_count(tb_image image);
    int count = 0;
    for (int mode = 0; mode < NumModes; mode++)
      foreach (image.msgs[mode][i]) if (is_pair(mode, i) && copy[mode][i] == 0) count++;
    return count;
  endfunction
endclass

// RX reads of a running network against the model's publications
class tb_replica_board;
  tb_pair_facts facts       [string];
  bit           use_sim;
  longint       sim_cycles;
  rep_pub_t     cache       [longint][$];
  longint       suppressed  [longint];

  bit           seen        [NumTiles][MsgBufs];
  longint       last_count  [NumTiles][MsgBufs];
  longint       last_at     [NumTiles][MsgBufs];
  int           last_version[NumTiles][MsgBufs][NumTiles];
  bit           first_read_counts;

  int           lat_min     [string];
  int           lat_max     [string];
  int           lat_samples [string];
  bit           sampled     [string];
  int           combo       [string];

  int           reads;
  int           empty_reads;
  int           checked;
  int           unknown_bits;
  bit           reading;
  int           readers_active;

  function new();
    use_sim = 0;
    sim_cycles = 0;
    first_read_counts = 1;
    clear();
  endfunction

  function automatic void clear();
    cache.delete();
    foreach (seen[t, p]) begin
      seen[t][p] = 0;
      for (int s = 0; s < NumTiles; s++) last_version[t][p][s] = -1;
    end
  endfunction

  function automatic void add_image(tb_image image);
    tb_pair_facts f = new(image);
    facts[image.path] = f;
  endfunction

  function automatic tb_pair_facts facts_of(tb_image image);
    return facts[image.path];
  endfunction

  function automatic longint cache_key(longint cycle, int tile, int port);
    return (cycle * NumTiles + tile) * MsgBufs + port;
  endfunction

  // a pair's publication in a cycle that the test itself takes away
  function automatic void suppress(longint cycle, int tile, int port);
    suppressed[cache_key(cycle, tile, port)] = 1;
    cache.delete(cache_key(cycle, tile, port));
  endfunction

  function automatic int mode_at(longint cycle);
    if (use_sim && cycle < sim_cycles) return ppn_model_sim_mode(int'(cycle));
    return scoreboard.timeline.mode_of(cycle);
  endfunction

  function automatic void fill_pub(tb_image image, int mode, int index, longint cycle, output rep_pub_t pub);
    tb_pair_facts f = facts[image.path];
    tb_msg_t msg = image.msgs[mode][index];
    longint start = scoreboard.timeline.cycle_start(cycle);
    int a_index = f.a_of(mode, index);
    pub.at = start + msg.delivery;
    pub.cycle = cycle;
    pub.tile = msg.dst;
    pub.port = msg.port;
    pub.src = msg.src;
    pub.words = msg.words;
    pub.mode = mode;
    pub.copy = f.is_pair(mode, index) ? f.copy[mode][index] : 0;
    pub.paired = f.is_pair(mode, index);
    pub.fire = start + image.msgs[mode][a_index].instant;
    pub.index = index;
    pub.a_index = a_index;
    pub.path = image.path;
  endfunction

  // publications of a fault-free cycle from the message table: every unpaired message and the first copy of a pair
  function automatic void table_pubs(longint cycle, int tile, int port, ref rep_pub_t pubs[$]);
    tb_image image = scoreboard.timeline.image_of(cycle);
    tb_pair_facts f = facts[image.path];
    int mode = scoreboard.timeline.mode_of(cycle);
    pubs.delete();
    foreach (image.msgs[mode][i]) begin
      tb_msg_t msg = image.msgs[mode][i];
      rep_pub_t pub;
      if (!tb_image::is_buffered(msg) || msg.dst != tile || msg.port != port) continue;
      if (f.is_pair(mode, i) && f.first[mode][i] != 1) continue;
      fill_pub(image, mode, i, cycle, pub);
      pubs.push_back(pub);
    end
    pubs.sort() with (item.at);
  endfunction

  // publications of a cycle as the model's simulation gives them
  function automatic void sim_pubs(longint cycle, int tile, int port, ref rep_pub_t pubs[$]);
    tb_image image = scoreboard.timeline.image_of(cycle);
    tb_pair_facts f = facts[image.path];
    int mode = mode_at(cycle);
    int count = ppn_model_sim_publish(int'(cycle), tile, port, PublishCount);
    pubs.delete();
    for (int k = 0; k < count && k < 2; k++) begin
      int tick = ppn_model_sim_publish(int'(cycle), tile, port, PublishTick + k * PublishNext);
      int copy = ppn_model_sim_publish(int'(cycle), tile, port, PublishCopy + k * PublishNext);
      int paired = ppn_model_sim_publish(int'(cycle), tile, port, PublishPaired + k * PublishNext);
      int found = -1;
      foreach (image.msgs[mode][i]) begin
        tb_msg_t msg = image.msgs[mode][i];
        if (found < 0 && tb_image::is_buffered(msg) && msg.dst == tile && msg.port == port && msg.delivery == tick &&
            (f.is_pair(mode, i) ? f.copy[mode][i] == copy : copy == 0))
          found = i;
      end
      if (found < 0) begin
        fail($sformatf("model publishes into rx %0d.%0d in cycle %0d on tick %0d (copy %0d), but no message of mode %0d is delivered then",
                       tile, port, cycle, tick, copy, mode));
        continue;
      end
      begin
        rep_pub_t pub;
        fill_pub(image, mode, found, cycle, pub);
        if (pub.paired != paired)
          fail($sformatf("model publishes rx %0d.%0d in cycle %0d with paired %0d, its message table says %0d", tile,
                         port, cycle, paired, pub.paired));
        pubs.push_back(pub);
      end
    end
  endfunction

  function automatic void expected(longint cycle, int tile, int port, ref rep_pub_t pubs[$]);
    longint key = cache_key(cycle, tile, port);
    pubs.delete();
    if (cycle < 0) return;
    if (cache.exists(key)) begin
      pubs = cache[key];
      return;
    end
    if (!suppressed.exists(key)) begin
      if (use_sim && cycle < sim_cycles) sim_pubs(cycle, tile, port, pubs);
      else table_pubs(cycle, tile, port, pubs);
    end
    cache[key] = pubs;
  endfunction

  // the model's simulation and its message table agree on every fault-free publication
  function automatic void compare_sim(longint first, longint last);
    int differ = 0;
    for (longint c = first; c <= last && c < sim_cycles; c++)
      for (int t = 0; t < NumTiles; t++)
        for (int p = 0; p < MsgBufs; p++) begin
          rep_pub_t from_sim[$];
          rep_pub_t from_table[$];
          sim_pubs(c, t, p, from_sim);
          table_pubs(c, t, p, from_table);
          if (from_sim.size() != from_table.size()) differ++;
          else foreach (from_sim[k]) if (from_sim[k].at != from_table[k].at || from_sim[k].copy != from_table[k].copy) differ++;
          if (differ != 0 && differ <= 3 && (from_sim.size() != from_table.size()))
            fail($sformatf("model: cycle %0d rx %0d.%0d, the simulation publishes %0d times, the message table %0d times",
                           c, t, p, from_sim.size(), from_table.size()));
        end
    if (differ != 0) fail($sformatf("model: simulation and message table differ in %0d buffer cycles", differ));
  endfunction

  // publications into a buffer at times in (from, to]
  function automatic int pubs_between(int tile, int port, longint from, longint to);
    int count = 0;
    longint first = scoreboard.timeline.cycle_at(from);
    longint last = scoreboard.timeline.cycle_at(to);
    if (first < 0) first = 0;
    for (longint c = first; c <= last; c++) begin
      rep_pub_t pubs[$];
      expected(c, tile, port, pubs);
      foreach (pubs[i]) if (pubs[i].at > from && pubs[i].at <= to) count++;
    end
    return count;
  endfunction

  // the latest publication at or before a time, at.at -1 for none
  function automatic void latest_pub(int tile, int port, longint at_time, output rep_pub_t latest);
    longint cycle = scoreboard.timeline.cycle_at(at_time);
    latest.at = -1;
    for (longint c = cycle; c >= 0 && c > cycle - 8; c--) begin
      rep_pub_t pubs[$];
      expected(c, tile, port, pubs);
      foreach (pubs[i]) if (pubs[i].at <= at_time && pubs[i].at > latest.at) latest = pubs[i];
      if (latest.at >= 0) return;
    end
  endfunction

  function automatic bit find_pub(int tile, int port, longint arrival, output rep_pub_t found);
    longint cycle = scoreboard.timeline.cycle_at(arrival);
    for (longint c = cycle; c >= 0 && c >= cycle - 1; c--) begin
      rep_pub_t pubs[$];
      expected(c, tile, port, pubs);
      foreach (pubs[i])
        if (pubs[i].at == arrival) begin
          found = pubs[i];
          return 1;
        end
    end
    return 0;
  endfunction

  function automatic string pub_key(rep_pub_t pub);
    return $sformatf("%s/%0d/%0d", pub.path, pub.mode, pub.index);
  endfunction

  function automatic string combo_key(rep_pub_t pub);
    return $sformatf("%s mode %0d rx %0d.%0d %s", pub.path, pub.mode, pub.tile, pub.port, pub.paired ? "paired" : "unpaired");
  endfunction

  // one read of a whole RX buffer
  function automatic void check_read(int tile, int port, tb_axi_txn txn);
    string where = $sformatf("rx %0d.%0d", tile, port);
    logic [63:0] status;
    longint arrival;
    longint read_from;
    longint read_to;
    longint count;
    rep_pub_t pub;
    rep_pub_t latest;
    int version;
    int measured;
    string why;
    string key;

    if (txn.lost) return;
    reads++;
    if (txn.data.size() != RxWords || txn.worst_resp() != AxiRespOkay) begin
      fail($sformatf("%s: %0d words, response %0d", where, txn.data.size(), txn.worst_resp()));
      return;
    end
    status = txn.data[8];
    if ($isunknown(status) || $isunknown(txn.data[9])) begin
      unknown_bits++;
      fail($sformatf("%s: status 0x%016h arrival 0x%016h has unknown bits", where, status, txn.data[9]));
      return;
    end
    read_from = scoreboard.now_of(txn.start_cycle);
    read_to = scoreboard.now_of(txn.end_cycle);
    arrival = longint'(txn.data[9]);

    if (!status[0]) begin
      latest_pub(tile, port, read_from - ReplicaSlack, latest);
      if (latest.at >= 0)
        fail($sformatf("%s: valid clear, but a publication was due at %0d before the read at %0d", where, latest.at,
                       read_from));
      empty_reads++;
      return;
    end
    for (int k = 0; k < 8; k++)
      if ($isunknown(txn.data[k])) begin
        unknown_bits++;
        fail($sformatf("%s: payload word %0d 0x%016h has unknown bits", where, k, txn.data[k]));
        return;
      end

    if (!find_pub(tile, port, arrival, pub)) begin
      longint c = scoreboard.timeline.cycle_at(arrival);
      fail($sformatf("%s: arrival %0d (cycle %0d tick %0d) copy %0d paired %0d from tile %0d matches no publication of the model",
                     where, arrival, c, arrival - scoreboard.timeline.cycle_start(c), status[24], status[25],
                     status[23:20]));
      return;
    end
    checked++;
    key = pub_key(pub);

    // status word
    if (status[3:1] != 0) fail($sformatf("%s: class %0d, good expected", where, status[3:1]));
    if (status[7:4] != pub.words) fail($sformatf("%s: words %0d, %0d expected", where, status[7:4], pub.words));
    if (status[15:8] != pub.cycle[7:0])
      fail($sformatf("%s: seq %0d, %0d expected for cycle %0d", where, status[15:8], pub.cycle[7:0], pub.cycle));
    if (status[18:16] != pub.mode) fail($sformatf("%s: mode %0d, %0d expected", where, status[18:16], pub.mode));
    if (status[23:20] != pub.src) fail($sformatf("%s: source %0d, %0d expected", where, status[23:20], pub.src));
    if (status[24] != pub.copy[0] || status[25] != pub.paired[0])
      fail($sformatf("%s: copy %0d paired %0d in cycle %0d, the model publishes copy %0d paired %0d", where, status[24],
                     status[25], pub.cycle, pub.copy, pub.paired));
    if (status[31:26] != 0 || status[19] != 0) fail($sformatf("%s: reserved status bits set (0x%016h)", where, status));

    // not stale
    if (arrival > read_to + ReplicaSlack) fail($sformatf("%s: arrival %0d after the read ended at %0d", where, arrival, read_to));
    latest_pub(tile, port, read_from - ReplicaSlack, latest);
    if (latest.at > arrival)
      fail($sformatf("%s: stale, shows %0d but %0d was due before the read at %0d", where, arrival, latest.at, read_from));

    // payload: one whole version of the buffer as it was before copy A's fire tick
    version = int'(txn.data[0][31:0]);
    for (int k = 0; k < pub.words; k++)
      if (txn.data[k] != tt_word(pub.src, port, version, k))
        fail($sformatf("%s: word %0d is 0x%016h, 0x%016h expected (version %0d)", where, k, txn.data[k],
                       tt_word(pub.src, port, version, k), version));
    if (!scoreboard.version_allowed(pub.src, port, version, pub.fire, why))
      fail($sformatf("%s: payload version %0d of tx %0d.%0d %s (copy A fired at %0d)", where, version, pub.src, port,
                     why, pub.fire));
    if (version < last_version[tile][port][pub.src])
      fail($sformatf("%s: version %0d after version %0d", where, version, last_version[tile][port][pub.src]));
    last_version[tile][port][pub.src] = version;

    // one count per publication, so one per pair
    count = longint'(status[63:32]);
    if (seen[tile][port]) begin
      int due = pubs_between(tile, port, last_at[tile][port], arrival);
      if (arrival < last_at[tile][port])
        fail($sformatf("%s: arrival %0d older than the previous read's %0d", where, arrival, last_at[tile][port]));
      else if (count - last_count[tile][port] != due)
        fail($sformatf("%s: publish counter moved %0d between arrivals %0d and %0d, the model publishes %0d times",
                       where, count - last_count[tile][port], last_at[tile][port], arrival, due));
    end else if (first_read_counts) begin
      int due = pubs_between(tile, port, scoreboard.timeline.epoch - 1, arrival);
      if (count != due)
        fail($sformatf("%s: publish counter %0d at the first read, %0d publications since the start", where, count, due));
    end
    seen[tile][port] = 1;
    last_count[tile][port] = count;
    last_at[tile][port] = arrival;

    // latency from copy A's fire tick, which must not jitter
    measured = int'(arrival - pub.fire);
    if (!lat_samples.exists(key)) begin
      lat_samples[key] = 0;
      lat_min[key] = measured;
      lat_max[key] = measured;
    end
    lat_samples[key]++;
    if (measured < lat_min[key]) lat_min[key] = measured;
    if (measured > lat_max[key]) lat_max[key] = measured;
    if (lat_min[key] != lat_max[key])
      fail($sformatf("%s: jitter, %0d->%0d copy %0d took %0d to %0d ticks from copy A's fire tick", where, pub.src,
                     tile, pub.copy, lat_min[key], lat_max[key]));
    sampled[$sformatf("%0d/%0d", pub.cycle, pub_key(pub))] = 1;
    if (!combo.exists(combo_key(pub))) combo[combo_key(pub)] = 0;
    combo[combo_key(pub)]++;
  endfunction

  function automatic bit was_sampled(rep_pub_t pub);
    return sampled.exists($sformatf("%0d/%0d", pub.cycle, pub_key(pub)));
  endfunction

  // publications of cycles first to last that no read showed
  function automatic int missed(longint first, longint last, int tile, int port);
    int count = 0;
    for (longint c = first; c <= last; c++) begin
      rep_pub_t pubs[$];
      expected(c, tile, port, pubs);
      foreach (pubs[i]) if (!was_sampled(pubs[i])) count++;
    end
    return count;
  endfunction
endclass

tb_replica_board replica_board = new();

// every TT data message off every eject link while the observer is on
bit        replica_observe;
bit        replica_x_check;
int        replica_x_seen;
rep_copy_t replica_ejected[N][$];
rep_copy_t replica_open   [N];
bit        replica_in_msg [N];
bit        replica_poison [N];
ppn_head_t replica_head   [N];

initial begin
  replica_observe = 0;
  replica_x_check = 0;
  replica_x_seen = 0;
end

function automatic void replica_eject_flit(int t, ppn_flit_t flit, longint now);
  ppn_head_t head;
  if (flit.valid !== 1'b1 || flit.cls != ClassTt) return;
  if (flit.head) begin
    head = flit.data;
    replica_in_msg[t] = !flit.tail && head.kind == KindData && head.port < MsgBufs;
    replica_poison[t] = flit.poison;
    replica_open[t].tile = t;
    replica_open[t].src = int'(head.src);
    replica_open[t].port = int'(head.port);
    replica_open[t].seq = int'(head.seq);
    replica_open[t].mode = int'(head.mode);
    replica_open[t].copy = int'(head.copy);
    replica_open[t].words = int'(head.words);
    replica_open[t].head_now = now;
    replica_open[t].received = 0;
    return;
  end
  if (!replica_in_msg[t]) return;
  if (flit.poison) replica_poison[t] = 1;
  if (!flit.tail) begin
    if (replica_open[t].received < 8) replica_open[t].payload[replica_open[t].received] = flit.data;
    replica_open[t].received++;
    return;
  end
  replica_in_msg[t] = 0;
  replica_open[t].tail_now = now;
  replica_open[t].good = !replica_poison[t] && replica_open[t].received == replica_open[t].words &&
      flit.data == 64'(unsigned'(replica_crc(t)));
  replica_ejected[t].push_back(replica_open[t]);
endfunction

// CRC-32 of the open message: head with its route cleared, then the payload
function automatic int replica_crc(int t);
  ppn_model_crc_reset();
  ppn_model_crc_word(replica_head[t]);
  for (int i = 0; i < replica_open[t].received && i < 8; i++) ppn_model_crc_word(replica_open[t].payload[i]);
  return ppn_model_crc_final();
endfunction

for (genvar t = 0; t < N; t++) begin : gen_replica_watch
  always @(posedge clk_noc) begin
    if (replica_observe && rst_noc_n === 1'b1 && scoreboard.calibrated) begin
      ppn_flit_t flit;
      flit = dut.router_out_flit[t][PortLocal];
      if (flit.valid === 1'b1 && flit.cls == ClassTt && flit.head) begin
        replica_head[t] = flit.data;
        replica_head[t].route = '0;
      end
      replica_eject_flit(t, flit, scoreboard.now_of(noc_cycle) + SampleOffset);
    end
    if (replica_x_check && rst_noc_n === 1'b1 && noc_held == 1'b0)
      for (int p = 0; p < NumPorts; p++)
        if ($isunknown(dut.router_out_flit[t][p].valid)) begin
          replica_x_seen++;
          if (replica_x_seen <= 3) fail($sformatf("router %0d output %0d: valid is unknown", t, p));
        end
  end
end

// a burst at the replicated buffer's port, timed by its last W beat at the tile pins
longint replica_last_beat[N][$];
bit     replica_beat_watch;

initial replica_beat_watch = 0;

for (genvar t = 0; t < N; t++) begin : gen_replica_beats
  always @(posedge aclk[t])
    if (replica_beat_watch && aresetn[t] === 1'b1 && axi_req[t].w_valid && axi_rsp[t].w_ready && axi_req[t].w_last)
      replica_last_beat[t].push_back(noc_cycle);
end

class tb_replica_tests;
  tb_replica_board board;
  bit              watch[NumTiles][MsgBufs];
  bit              writing;
  int              writers_active;
  int              bursts;
  int              bursts_bad;
  int              eval_tick;

  function new();
    board = replica_board;
  endfunction

  // the image, its facts, and the buffers that receive a data message in any of its modes
  function automatic void take_image(tb_image image);
    board.add_image(image);
    for (int mode = 0; mode < NumModes; mode++)
      foreach (image.msgs[mode][i])
        if (tb_image::is_buffered(image.msgs[mode][i])) watch[image.msgs[mode][i].dst][image.msgs[mode][i].port] = 1;
  endfunction

  function automatic void watch_clear();
    foreach (watch[t, p]) watch[t][p] = 0;
  endfunction

  // reads

  task automatic read_buffer(int tile, int port);
    tb_axi_txn txn;
    axi[tile].read_burst(rx_buf_addr(port), RxWords, txn, AxiBurstIncr, 1);
    if (txn.lost) return;
    if (in_reset_window(txn)) begin
      check_reset_response(txn, $sformatf("rx %0d.%0d", tile, port));
      return;
    end
    board.check_read(tile, port, txn);
  endtask

  // each tile reads every watched buffer right after each publication that the model gives
  task automatic reader(int tile);
    longint cycle = current_cycle();
    board.readers_active++;
    while (board.reading) begin
      rep_pub_t due[$];
      for (int p = 0; p < MsgBufs; p++)
        if (watch[tile][p]) begin
          rep_pub_t pubs[$];
          board.expected(cycle, tile, p, pubs);
          foreach (pubs[i]) due.push_back(pubs[i]);
        end
      due.sort() with (item.at);
      foreach (due[i]) begin
        if (!board.reading) break;
        wait_until_now(due[i].at + ReplicaReadLag);
        while (axi[tile].in_reset() && board.reading) axi[tile].tick();
        if (board.reading) read_buffer(tile, due[i].port);
      end
      cycle++;
      if (cycle < current_cycle()) cycle = current_cycle();
      if (due.size() == 0 && board.reading) wait_until_now(scoreboard.timeline.cycle_start(cycle));
    end
    board.readers_active--;
  endtask

  task automatic start_readers();
    board.reading = 1;
    for (int t = 0; t < N; t++) begin
      automatic int tile = t;
      bit any = 0;
      for (int p = 0; p < MsgBufs; p++) any |= watch[t][p];
      if (any)
        fork
          reader(tile);
        join_none
    end
    #0;
  endtask

  task automatic stop_readers();
    board.reading = 0;
    while (board.readers_active != 0) @(negedge clk_noc);
  endtask

  // one more read of every watched buffer
  task automatic final_reads();
    int left = 0;
    for (int t = 0; t < N; t++) begin
      automatic int tile = t;
      left++;
      fork
        begin
          for (int p = 0; p < MsgBufs; p++) if (watch[tile][p]) read_buffer(tile, p);
          left--;
        end
      join_none
    end
    while (left != 0) @(negedge clk_noc);
  endtask

  // TX buffers rewritten now and then on every tile
  task automatic start_updaters(tb_image images[$]);
    updaters_on = 1;
    for (int t = 0; t < N; t++) begin
      automatic int tile = t;
      fork
        tx_updater(tile, images);
      join_none
    end
  endtask

  task automatic stop_updaters();
    updaters_on = 0;
    while (active_workers != 0) @(negedge clk_noc);
  endtask

  task automatic one_burst(int tile, int port, int words);
    tb_axi_txn txn;
    write_tx(tile, port, words, txn, 1);
    if (txn.lost) return;
    bursts++;
    if (txn.resp.size() != 1 || txn.w_beats != words) begin
      bursts_bad++;
      fail($sformatf("tx %0d.%0d: burst of %0d beats took %0d, %0d responses", tile, port, words, txn.w_beats,
                     txn.resp.size()));
    end
  endtask

  // back-to-back bursts to one TX buffer, with a short random pause now and then to move their phase
  task automatic burst_writer(int tile, int port, int words);
    writers_active++;
    while (writing) begin
      if (axi[tile].in_reset()) begin
        axi[tile].tick();
        continue;
      end
      one_burst(tile, port, words);
      if (rnd(4) == 0) axi[tile].tick(rnd(6));
    end
    writers_active--;
  endtask

  task automatic start_writer(int tile, int port, int words);
    writing = 1;
    fork
      burst_writer(tile, port, words);
    join_none
    #0;
  endtask

  task automatic stop_writer(int tile);
    writing = 0;
    while (writers_active != 0) @(negedge clk_noc);
  endtask

  // image facts

  // the pair with the most routers and words, preferring seven routers, eight words and one idle tick
  function automatic bit long_pair(tb_image image, output int mode, output int a, output int b);
    tb_pair_facts f = board.facts_of(image);
    int best = -1;
    mode = -1;
    a = -1;
    b = -1;
    for (int m = 0; m < NumModes; m++)
      foreach (image.msgs[m][i]) begin
        tb_msg_t msg = image.msgs[m][i];
        int score;
        if (!f.is_pair(m, i) || f.copy[m][i] != 0 || f.partner[m][i] < 0) continue;
        score = msg.routers * 16 + msg.words;
        if (msg.routers == 7 && msg.words == 8 && image.msgs[m][f.partner[m][i]].routers == 7 &&
            image.msgs[m][f.partner[m][i]].instant == msg.instant + msg.words + 3)
          score += 1000;
        if (score > best) begin
          best = score;
          mode = m;
          a = i;
          b = f.partner[m][i];
        end
      end
    return best >= 1000;
  endfunction

  // the model's flit simulation of the loaded image from cycle 0, optionally with one fault
  function automatic int sim_prepare(tb_image image, int kind, int res, int cycle, int tick, bit permanent,
                                     int end_cycle, int end_tick, int cycles);
    int status;
    ppn_model_sim_clear();
    ppn_model_sim_epoch(last_epoch);
    for (int mode = 0; mode < NumModes; mode++)
      foreach (image.msgs[mode][i])
        if (tb_image::is_buffered(image.msgs[mode][i]))
          for (int k = 0; k < image.msgs[mode][i].words; k++)
            void'(ppn_model_sim_tx_word(image.msgs[mode][i].src, image.msgs[mode][i].port, k,
                                        tt_word(image.msgs[mode][i].src, image.msgs[mode][i].port, 0, k)));
    status = ppn_model_sim_diag_config(1, 1, 4, 2);
    if (status == 0 && kind != FaultNone) status = ppn_model_sim_fault(kind, res, cycle, tick, permanent);
    if (status == 0 && kind != FaultNone && end_cycle >= 0) status = ppn_model_sim_fault_end(end_cycle, end_tick);
    if (status == 0) status = ppn_model_sim_run(cycles);
    if (status != 0) fail($sformatf("the model's simulation refused %0d cycles of %s (%0d)", cycles, image.path, status));
    return status;
  endfunction

  // a link of a message's route, the middle one
  function automatic int route_link(tb_image image, int mode, int index);
    ppn_head_t head = ppn_model_head(mode, index, 0);
    int tile = image.msgs[mode][index].src;
    int heading = int'(head.route[1:0]);
    int links[$];
    for (int k = 1; k <= RouteCodes; k++) begin
      int next = int'(mesh_neighbour(Cfg, tile, heading));
      int code;
      if (next == N) break;
      links.push_back(link_res_id(Cfg, tile, heading));
      tile = next;
      if (k == RouteCodes) break;
      code = int'(head.route[2*k+:2]);
      if (code == TurnEject) break;
      if (code == TurnLeft) heading = (heading + 3) % 4;
      else if (code == TurnRight) heading = (heading + 1) % 4;
    end
    return links.size() == 0 ? -1 : links[links.size() / 2];
  endfunction

  // the tick on which a message's head leaves the router that drives a link of its route
  function automatic int link_head_tick(tb_image image, int mode, int index, int link);
    ppn_head_t head = ppn_model_head(mode, index, 0);
    int tile = image.msgs[mode][index].src;
    int heading = int'(head.route[1:0]);
    for (int k = 1; k <= RouteCodes; k++) begin
      int next = int'(mesh_neighbour(Cfg, tile, heading));
      int code;
      if (next == N) break;
      if (link_res_id(Cfg, tile, heading) == link) return image.msgs[mode][index].instant + TxDelay + 2 * (k - 1) + 1;
      tile = next;
      code = int'(head.route[2*k+:2]);
      if (code == TurnEject) break;
      if (code == TurnLeft) heading = (heading + 3) % 4;
      else if (code == TurnRight) heading = (heading + 1) % 4;
    end
    return -1;
  endfunction

  // pairs into a tile of which exactly one copy crosses a link, which is what SINGLE_COPY adds in a cycle while the
  // link drops every TT flit
  function automatic int single_in_cycle(tb_image image, int mode, int tile, int link);
    tb_pair_facts f = board.facts_of(image);
    int count = 0;
    foreach (image.msgs[mode][i]) begin
      logic [MaxRes-1:0] path_a;
      logic [MaxRes-1:0] path_b;
      ppn_head_t head;
      int b;
      if (!f.is_pair(mode, i) || f.copy[mode][i] != 0 || image.msgs[mode][i].dst != tile) continue;
      b = f.partner[mode][i];
      head = ppn_model_head(mode, i, 0);
      path_a = route_resources(image.msgs[mode][i].src, head.route);
      head = ppn_model_head(mode, b, 0);
      path_b = route_resources(image.msgs[mode][b].src, head.route);
      if (path_a[link] != path_b[link]) count++;
    end
    return count;
  endfunction

  task automatic read_tile_counter(int tile, logic [31:0] offset, output int value);
    logic [31:0] word;
    apb.read_ok(tile_reg(tile, offset), word);
    value = int'(word[15:0]);
  endtask

  task automatic expect_counter(string name, logic [31:0] offset, int expected[N]);
    for (int t = 0; t < N; t++) begin
      int value;
      read_tile_counter(t, offset, value);
      if (value != expected[t]) fail($sformatf("tile %0d: %s %0d, %0d expected", t, name, value, expected[t]));
    end
  endtask

  // every published publication of the window was read, or only counted where two came too close for a read
  task automatic coverage_note(longint first, longint last, bit strict);
    int total = 0;
    int missing = 0;
    int pairs = 0;
    int pairs_missing = 0;
    for (int t = 0; t < N; t++)
      for (int p = 0; p < MsgBufs; p++)
        if (watch[t][p])
          for (longint c = first; c <= last; c++) begin
            rep_pub_t pubs[$];
            board.expected(c, t, p, pubs);
            total += pubs.size();
            foreach (pubs[i]) begin
              if (pubs[i].paired) pairs++;
              if (board.was_sampled(pubs[i])) continue;
              missing++;
              if (pubs[i].paired) pairs_missing++;
            end
          end
    note($sformatf("cycles %0d to %0d: %0d publications, %0d read on their own, %0d only counted; %0d reads, %0d before a first publication",
                   first, last, total, total - missing, missing, board.reads, board.empty_reads));
    note($sformatf("cycles %0d to %0d: %0d publications of pairs, %0d read on their own, %0d only counted", first, last,
                   pairs, pairs - pairs_missing, pairs_missing));
    if (total == 0) fail("no publication was due in the checked cycles");
    if (strict && missing != 0) fail($sformatf("%0d publications were not read on their own", missing));
  endtask

  // one line per replicated message, with its fault-free and fallback ticks from copy A's fire tick
  function automatic void pair_report(tb_image image, output int limit_checked);
    tb_pair_facts f = board.facts_of(image);
    limit_checked = 0;
    for (int mode = 0; mode < NumModes; mode++)
      foreach (image.msgs[mode][i]) begin
        tb_msg_t msg = image.msgs[mode][i];
        tb_msg_t other;
        int first;
        int second;
        int formula_first;
        int formula_second;
        string key_first;
        string key_second;
        string measured_first;
        string measured_second;
        if (!tb_image::is_buffered(msg)) continue;
        if (msg.delivery - msg.instant != spec_latency(msg.routers, msg.words + 2))
          fail($sformatf("model delivery tick %0d of %0d->%0d is not instant %0d plus the formula's %0d", msg.delivery,
                         msg.src, msg.dst, msg.instant, spec_latency(msg.routers, msg.words + 2)));
        if (!f.is_pair(mode, i)) begin
          key_first = $sformatf("%s/%0d/%0d", image.path, mode, i);
          if (!board.lat_samples.exists(key_first)) continue;
          $display("REPLICA mode %0d %2d->%2d port %2d unpaired, %0d routers %0d flits: formula %0d, measured %0d (%0d samples)",
                   mode, msg.src, msg.dst, msg.port, msg.routers, msg.words + 2,
                   spec_latency(msg.routers, msg.words + 2), board.lat_max[key_first], board.lat_samples[key_first]);
          if (msg.routers <= 7 && msg.words + 2 <= 10 && board.lat_max[key_first] > ReplicaLimit)
            fail($sformatf("%0d->%0d port %0d took %0d ticks, the specification's limit is %0d", msg.src, msg.dst,
                           msg.port, board.lat_max[key_first], ReplicaLimit));
          continue;
        end
        if (f.copy[mode][i] != 0) continue;
        if (f.partner[mode][i] < 0) begin
          fail($sformatf("model: copy A %0d->%0d port %0d of mode %0d has no partner", msg.src, msg.dst, msg.port, mode));
          continue;
        end
        other = image.msgs[mode][f.partner[mode][i]];
        first = f.first[mode][i] == 1 ? i : f.partner[mode][i];
        second = first == i ? f.partner[mode][i] : i;
        if (f.first[mode][first] != 1 || f.first[mode][second] != 0)
          fail($sformatf("model: pair %0d->%0d port %0d of mode %0d marks %0d copies first", msg.src, msg.dst, msg.port,
                         mode, f.first[mode][i] + f.first[mode][f.partner[mode][i]]));
        if (image.msgs[mode][first].delivery > image.msgs[mode][second].delivery)
          fail($sformatf("model: pair %0d->%0d port %0d, the copy marked first is delivered later", msg.src, msg.dst,
                         msg.port));
        formula_first = image.msgs[mode][first].instant - msg.instant +
            spec_latency(image.msgs[mode][first].routers, image.msgs[mode][first].words + 2);
        formula_second = image.msgs[mode][second].instant - msg.instant +
            spec_latency(image.msgs[mode][second].routers, image.msgs[mode][second].words + 2);
        key_first = $sformatf("%s/%0d/%0d", image.path, mode, first);
        key_second = $sformatf("%s/%0d/%0d", image.path, mode, second);
        measured_first = board.lat_samples.exists(key_first) ?
            $sformatf("%0d (%0d samples)", board.lat_max[key_first], board.lat_samples[key_first]) : "not sampled";
        measured_second = board.lat_samples.exists(key_second) ?
            $sformatf("%0d (%0d samples)", board.lat_max[key_second], board.lat_samples[key_second]) : "not sampled";
        $display("REPLICA mode %0d %2d->%2d port %2d copy A %0d routers at %0d, copy B %0d routers at %0d, %0d flits: fault-free copy %s formula %0d measured %s; fallback copy %s formula %0d measured %s",
                 mode, msg.src, msg.dst, msg.port, msg.routers, msg.instant, other.routers, other.instant,
                 msg.words + 2, f.copy[mode][first] ? "B" : "A", formula_first, measured_first,
                 f.copy[mode][second] ? "B" : "A", formula_second, measured_second);
        if (board.lat_samples.exists(key_first)) begin
          if (board.lat_max[key_first] != formula_first)
            fail($sformatf("pair %0d->%0d port %0d: fault-free delivery %0d ticks after copy A, formula %0d", msg.src,
                           msg.dst, msg.port, board.lat_max[key_first], formula_first));
          if (image.msgs[mode][first].routers <= 7 && image.msgs[mode][first].words + 2 <= 10) begin
            limit_checked++;
            if (board.lat_max[key_first] > ReplicaLimit)
              fail($sformatf("pair %0d->%0d port %0d: fault-free delivery %0d ticks after copy A, the specification's limit is %0d",
                             msg.src, msg.dst, msg.port, board.lat_max[key_first], ReplicaLimit));
          end
        end
        if (board.lat_samples.exists(key_second) && board.lat_max[key_second] != formula_second)
          fail($sformatf("pair %0d->%0d port %0d: fallback delivery %0d ticks after copy A, formula %0d", msg.src, msg.dst,
                         msg.port, board.lat_max[key_second], formula_second));
      end
  endfunction

  function automatic bit same_payload(rep_copy_t a, rep_copy_t b);
    if (a.received != b.received) return 0;
    for (int w = 0; w < a.received && w < 8; w++) if (a.payload[w] != b.payload[w]) return 0;
    return 1;
  endfunction

  // both copies of each pair into a buffer off the eject link: whole, equal, one version, on their ticks
  function automatic int check_ejected_pairs(tb_image image, int tile, int port, longint first, longint last);
    tb_pair_facts f = board.facts_of(image);
    int pairs_seen = 0;
    for (longint c = first; c <= last; c++) begin
      int mode = scoreboard.timeline.mode_of(c);
      longint start = scoreboard.timeline.cycle_start(c);
      foreach (image.msgs[mode][i]) begin
        tb_msg_t msg = image.msgs[mode][i];
        rep_copy_t copies[2];
        bit found[2];
        int b;
        if (msg.dst != tile || msg.port != port || !f.is_pair(mode, i) || f.copy[mode][i] != 0) continue;
        b = f.partner[mode][i];
        found[0] = 0;
        found[1] = 0;
        foreach (replica_ejected[tile][k]) begin
          rep_copy_t seen = replica_ejected[tile][k];
          if (seen.src != msg.src || seen.port != port || seen.seq != int'(c[7:0]) || seen.tail_now < start ||
              seen.tail_now >= start + image.cycle_len)
            continue;
          if (seen.copy < 2) begin
            if (found[seen.copy])
              fail($sformatf("eject %0d: copy %0d of %0d->%0d port %0d twice in cycle %0d", tile, seen.copy, msg.src,
                             tile, port, c));
            copies[seen.copy] = seen;
            found[seen.copy] = 1;
          end
        end
        if (!found[0] || !found[1]) begin
          fail($sformatf("eject %0d: cycle %0d, copy A %s and copy B %s of %0d->%0d port %0d", tile, c,
                         found[0] ? "seen" : "missing", found[1] ? "seen" : "missing", msg.src, tile, port));
          continue;
        end
        pairs_seen++;
        for (int k = 0; k < 2; k++) begin
          tb_msg_t own = image.msgs[mode][k == 0 ? i : b];
          int version = int'(copies[k].payload[0][31:0]);
          string why;
          if (!copies[k].good) fail($sformatf("eject %0d: copy %0d of cycle %0d has a bad CRC or length", tile, k, c));
          if (copies[k].tail_now != start + own.delivery - TailLead)
            fail($sformatf("eject %0d: copy %0d of cycle %0d left on tick %0d, %0d expected", tile, k, c,
                           copies[k].tail_now - start, own.delivery - TailLead));
          for (int w = 0; w < copies[k].received && w < 8; w++)
            if (copies[k].payload[w] != tt_word(msg.src, port, version, w))
              fail($sformatf("eject %0d: copy %0d of cycle %0d word %0d 0x%016h is not word %0d of version %0d", tile, k,
                             c, w, copies[k].payload[w], w, version));
          if (!scoreboard.version_allowed(msg.src, port, version, start + msg.instant, why))
            fail($sformatf("eject %0d: copy %0d of cycle %0d carries version %0d, %s", tile, k, c, version, why));
        end
        if (!same_payload(copies[0], copies[1]))
          fail($sformatf("eject %0d: the copies of cycle %0d differ, versions %0d and %0d", tile, c,
                         copies[0].payload[0][31:0], copies[1].payload[0][31:0]));
      end
    end
    return pairs_seen;
  endfunction

  // The dropped copy of a pair must set no RX_NEW. RX_NEW is cleared after the publication and read after the
  // other copy's tick and before the tile's next publication. A cycle whose write or read misses its window is
  // counted as skipped, because the clock crossing of a slow tile clock can take longer than the gap.
  task automatic rx_new_window(int tile, longint first_at, longint second_at, longint next_at, ref int checked,
                               ref int skipped);
    logic [63:0] clear[$];
    tb_axi_txn txn;

    wait_until_now(first_at + ReplicaReadLag);
    axi[tile].read_burst(AxiIrqStatus, 1, txn, AxiBurstIncr, 1);
    if (txn.lost || txn.resp[0] != AxiRespOkay) fail($sformatf("tile %0d: IRQ_STATUS read failed", tile));
    else if (!txn.data[0][TileIrqRxNew] && scoreboard.now_of(txn.end_cycle) < second_at)
      fail($sformatf("tile %0d: RX_NEW clear after the publication on %0d", tile, first_at));
    clear.push_back(64'(1) << TileIrqRxNew);
    axi[tile].write_burst(AxiIrqStatus, clear, AxiBurstIncr, txn, 1);
    if (txn.lost || txn.resp[0] != AxiRespOkay) begin
      fail($sformatf("tile %0d: IRQ_STATUS write failed", tile));
      return;
    end
    if (scoreboard.now_of(txn.end_cycle) >= second_at) begin
      skipped++;
      return;
    end
    wait_until_now(second_at + ReplicaReadLag + 4);
    axi[tile].read_burst(AxiIrqStatus, 1, txn, AxiBurstIncr, 1);
    if (txn.lost || txn.resp[0] != AxiRespOkay) begin
      fail($sformatf("tile %0d: IRQ_STATUS read failed", tile));
      return;
    end
    if (scoreboard.now_of(txn.end_cycle) >= next_at) begin
      skipped++;
      return;
    end
    checked++;
    if (txn.data[0][TileIrqRxNew])
      fail($sformatf("tile %0d: RX_NEW set between the publication on %0d and the next on %0d, after the other copy on %0d",
                     tile, first_at, next_at, second_at));
  endtask

  // replica_latency: the replicated image under full BE load, then copy A of the long pair dropped on a link
  task automatic replica_latency();
    tb_image image;
    tb_image images[$];
    int cycles = 200;
    bit be_on = be_wanted(1);
    int mode;
    int a;
    int b;
    int limit_checked;
    int zero[N];
    longint first;
    longint last;
    string path = case_path("IMAGE", "replica.txt");

    arm_watchdog(400000);
    power_on_reset();
    bring_up(path, 1, image);
    if (image == null) return;
    take_image(image);
    images.push_back(image);
    note($sformatf("%s: %0d pairs", image.path, board.facts_of(image).pair_count(image)));
    if (board.facts_of(image).pair_count(image) == 0) fail($sformatf("%s replicates no message", image.path));
    if (!long_pair(image, mode, a, b))
      fail($sformatf("%s has no pair of seven routers and ten flits with one idle tick between the copies", image.path));
    if (a < 0) return;
    arm_watchdog(longint'(cycles + 8) * image.cycle_len + 400000);

    // fault-free publications as the model's simulation gives them
    if (sim_prepare(image, FaultNone, 0, 0, 0, 0, -1, 0, cycles + 8) != 0) return;
    board.sim_cycles = cycles + 8;
    board.use_sim = 0;

    if (be_on) begin
      be = new(axi);
      be.full_load = 1;
      foreach (be.lossy[t]) be.lossy[t] = 1;
      be.start();
    end
    start_updaters(images);
    start_readers();
    first = current_cycle() + 1;
    wait_cycles_of_schedule(cycles);
    last = current_cycle() - 1;
    stop_readers();
    stop_updaters();
    final_reads();
    if (be_on) begin
      be.drain(100000);
      check_be_drops();
    end
    board.compare_sim(first, last);
    coverage_note(first, last, 0);
    pair_report(image, limit_checked);
    if (limit_checked == 0) fail("no fault-free delivery of seven routers or fewer was measured");
    check_health();
    foreach (zero[t]) zero[t] = 0;
    expect_counter("SINGLE_COPY", TileSingleCopy, zero);
    expect_counter("MON_FAILS", TileMonFailCount, zero);
    note(be_on ? be.summary() : "BE load: not run (+BE_LOAD=0 turned it off)");

    latency_fallback(path, mode, a, b);
  endtask

  // copy A of the long pair dropped on a link of its route from tick 0 of a cycle, for several cycles
  task automatic latency_fallback(string path, int mode, int a, int b);
    localparam int FaultCycle = 2;
    localparam int FaultCycles = 6;
    tb_image image;
    int link;
    int dst;
    int single_through[N][$];
    int earliest = -1;
    int measured;
    int formula;
    longint fault_time;
    longint stop_time;
    string key;

    faults.noc_reset_pulse();
    scoreboard.clear_versions();
    board.clear();
    bring_up(path, 1, image);
    if (image == null) return;
    take_image(image);
    link = route_link(image, mode, a);
    dst = image.msgs[mode][a].dst;
    note($sformatf("copy A of %0d->%0d port %0d dropped on %s from cycle %0d", image.msgs[mode][a].src, dst,
                   image.msgs[mode][a].port, res_name(link), FaultCycle));
    arm_watchdog(longint'(FaultCycle + FaultCycles + 4) * image.cycle_len + 200000);

    // the model's run of the fault, ending at the boundary after its last cycle
    if (sim_prepare(image, FaultDrop, link, FaultCycle, 0, 1, FaultCycle + FaultCycles, 0,
                    FaultCycle + FaultCycles + 2 + N) != 0)
      return;
    board.use_sim = 1;
    board.sim_cycles = FaultCycle + FaultCycles + 2 + N;

    // SINGLE_COPY of every tile through each cycle: the link drops while the fault lasts and while it is fenced
    for (int t = 0; t < N; t++) single_through[t].push_back(0);
    for (int c = 1; c < board.sim_cycles; c++) begin
      bit dropping = (c >= FaultCycle && c < FaultCycle + FaultCycles) || (c > FaultCycle && ppn_model_sim_fenced(c - 1, link) == 1);
      for (int t = 0; t < N; t++)
        single_through[t].push_back(single_through[t][c-1] + (dropping ? single_in_cycle(image, ppn_model_sim_mode(c), t, link) : 0));
    end
    foreach (image.msgs[ppn_model_sim_mode(FaultCycle)][i]) begin
      tb_msg_t msg = image.msgs[ppn_model_sim_mode(FaultCycle)][i];
      if (tb_image::is_buffered(msg) && msg.dst == dst && (earliest < 0 || msg.delivery < earliest)) earliest = msg.delivery;
    end

    fault_site.fail_watch_start();
    start_readers();
    fault_time = scoreboard.timeline.cycle_start(FaultCycle);
    wait_until_now(fault_time - 4);
    fault_inject(FaultDrop, link, edge_of_now(fault_time));
    stop_time = scoreboard.timeline.cycle_start(FaultCycle + FaultCycles);
    fault_site.fault_end_at(edge_of_now(stop_time));
    for (int k = 0; k < FaultCycles; k++) begin
      int value;
      longint boundary = scoreboard.timeline.cycle_start(FaultCycle + k + 1);
      wait_until_now(boundary + 1);
      read_tile_counter(dst, TileSingleCopy, value);
      if (scoreboard.now_of(noc_cycle) >= boundary + earliest)
        fail($sformatf("SINGLE_COPY of cycle %0d read after the tile's first publication of the next", FaultCycle + k));
      note($sformatf("cycle %0d: SINGLE_COPY at tile %0d reads %0d, %0d expected", FaultCycle + k, dst, value,
                     single_through[dst][FaultCycle+k]));
      if (value != single_through[dst][FaultCycle+k])
        fail($sformatf("tile %0d: SINGLE_COPY %0d after cycle %0d, %0d expected", dst, value, FaultCycle + k,
                       single_through[dst][FaultCycle+k]));
    end
    wait_cycles_of_schedule(1);
    stop_readers();
    final_reads();
    fail_watch = 0;
    if (fault_site.fault_flits_changed(link, FaultDrop) == 0)
      fail($sformatf("%s carried no flit under the fault", res_name(link)));
    fault_release();

    // the fallback tick
    key = $sformatf("%s/%0d/%0d", image.path, mode, b);
    formula = image.msgs[mode][b].instant - image.msgs[mode][a].instant +
        spec_latency(image.msgs[mode][b].routers, image.msgs[mode][b].words + 2);
    if (!board.lat_samples.exists(key)) fail("copy B of the long pair was never read while copy A was dropped");
    else begin
      measured = board.lat_max[key];
      $display("REPLICA FALLBACK %0d->%0d port %0d: copy A dropped on %s, copy B published %0d ticks after copy A's fire tick, formula %0d, %0d samples",
               image.msgs[mode][a].src, dst, image.msgs[mode][a].port, res_name(link), measured, formula,
               board.lat_samples[key]);
      if (measured != formula) fail($sformatf("fallback delivery %0d ticks, formula %0d", measured, formula));
    end
    coverage_note(FaultCycle, FaultCycle + FaultCycles - 1, 0);

    // MON_FAILS and SINGLE_COPY of tile t at the boundary into cycle c_t, before its first result of that cycle
    for (int t = 0; t < N; t++)
      if (ppn_model_sim_single_copy(t) != single_through[t][board.sim_cycles-1])
        fail($sformatf("tile %0d: the model counts SINGLE_COPY %0d over %0d cycles, the dropped link gives %0d", t,
                       ppn_model_sim_single_copy(t), board.sim_cycles, single_through[t][board.sim_cycles-1]));
    for (int t = 0; t < N; t++) begin
      longint c = FaultCycle + FaultCycles + 2 + t;
      longint boundary = scoreboard.timeline.cycle_start(c);
      int first_result = -1;
      int fails = 0;
      int value;
      int mode_now = ppn_model_sim_mode(int'(c));
      foreach (image.msgs[mode_now][i])
        if (image.msgs[mode_now][i].dst == t && (first_result < 0 || image.msgs[mode_now][i].delivery < first_result))
          first_result = image.msgs[mode_now][i].delivery;
      for (int k = 0; k < c; k++) for (int code = 1; code <= 4; code++) fails += ppn_model_sim_results(k, t, code);
      wait_until_now(boundary + 1);
      read_tile_counter(t, TileMonFailCount, value);
      if (value != fails) fail($sformatf("tile %0d: MON_FAILS %0d before cycle %0d, the model counts %0d", t, value, c, fails));
      read_tile_counter(t, TileSingleCopy, value);
      if (value != single_through[t][c-1])
        fail($sformatf("tile %0d: SINGLE_COPY %0d before cycle %0d, %0d expected", t, value, c, single_through[t][c-1]));
      if (first_result >= 0 && scoreboard.now_of(noc_cycle) >= boundary + first_result)
        fail($sformatf("tile %0d: counters of cycle %0d read after its first arrival of cycle %0d", t, c - 1, c));
    end
    error_route_from_model();
    check_error_counters();
  endtask

  // replica_two_pairs: one buffer sent as two pairs in every cycle, both published, neither's other copy
  task automatic replica_two_pairs();
    tb_image image;
    tb_image images[$];
    tb_pair_facts f;
    int cycles = 24;
    int pairs[$];
    int dst = -1;
    int port = -1;
    int checked = 0;
    int skipped = 0;
    int zero[N];
    bit b_first = 0;
    longint first;
    longint last;

    arm_watchdog(400000);
    power_on_reset();
    bring_up(case_path("IMAGE", "replica_pairs.txt"), 1, image);
    if (image == null) return;
    take_image(image);
    images.push_back(image);
    f = board.facts_of(image);

    // the buffer with two pairs, and whether any pair publishes its copy B first
    foreach (image.msgs[0][i]) begin
      tb_msg_t msg = image.msgs[0][i];
      int same = 0;
      if (!f.is_pair(0, i)) continue;
      if (f.copy[0][i] == 1 && f.first[0][i] == 1) b_first = 1;
      if (f.copy[0][i] != 0) continue;
      foreach (image.msgs[0][k])
        if (f.is_pair(0, k) && f.copy[0][k] == 0 && image.msgs[0][k].dst == msg.dst && image.msgs[0][k].port == msg.port)
          same++;
      if (same == 2) begin
        dst = msg.dst;
        port = msg.port;
        pairs.push_back(i);
      end
    end
    if (pairs.size() != 2) begin
      fail($sformatf("%s sends no buffer as two pairs in one cycle", image.path));
      return;
    end
    if (!b_first) fail($sformatf("%s has no pair whose copy B is published first", image.path));
    note($sformatf("rx %0d.%0d from tile %0d: pairs fired on %0d and %0d", dst, port, image.msgs[0][pairs[0]].src,
                   image.msgs[0][pairs[0]].instant, image.msgs[0][pairs[1]].instant));
    arm_watchdog(longint'(cycles + 6) * image.cycle_len + 200000);

    start_updaters(images);
    start_readers();
    first = current_cycle() + 1;

    // RX_NEW across the dropped copy of each pair, cycle by cycle
    for (longint c = first; c < first + cycles; c++) begin
      rep_pub_t pubs[$];
      rep_pub_t next[$];
      longint start = scoreboard.timeline.cycle_start(c);
      board.expected(c, dst, port, pubs);
      board.expected(c + 1, dst, port, next);
      if (pubs.size() != 2 || next.size() == 0) begin
        fail($sformatf("cycle %0d: %0d publications into rx %0d.%0d expected, two wanted", c, pubs.size(), dst, port));
        break;
      end
      for (int k = 0; k < 2; k++) begin
        int other = f.partner[0][pubs[k].index];
        longint second_at = start + image.msgs[pubs[k].mode][other].delivery;
        rx_new_window(dst, pubs[k].at, second_at, k == 0 ? pubs[1].at : next[0].at, checked, skipped);
      end
    end
    last = current_cycle() - 1;
    stop_readers();
    stop_updaters();
    final_reads();
    note($sformatf("RX_NEW: %0d dropped copies checked, %0d windows missed by the clock crossing", checked, skipped));
    if (checked == 0) fail("RX_NEW was never checked across a dropped copy");
    coverage_note(first, last, 1);
    foreach (zero[t]) zero[t] = 0;
    expect_counter("SINGLE_COPY", TileSingleCopy, zero);
    expect_counter("MON_FAILS", TileMonFailCount, zero);
    check_health();
  endtask

  // the window of the pair's hold that a burst's last beat fell into: 0 before copy A, 1 between, 2 during copy B
  function automatic int burst_phase(tb_image image, int a, int b, longint beat_now);
    longint cycle = scoreboard.timeline.cycle_at(beat_now);
    longint tick = beat_now - scoreboard.timeline.cycle_start(cycle);
    if (tick < image.msgs[0][a].instant) return 0;
    if (tick <= image.msgs[0][b].instant) return 1;
    if (tick <= image.msgs[0][b].instant + image.msgs[0][b].words + 2) return 2;
    return 3;
  endfunction

  // replica_axi_burst: back-to-back bursts to a replicated TX buffer across its pairs
  task automatic replica_axi_burst();
    tb_image image;
    tb_pair_facts f;
    int cycles = 60;
    int dropped = 16;
    int a = -1;
    int b;
    int src;
    int dst;
    int port;
    int words;
    int link;
    int phases[4];
    int pairs_seen;
    longint first;
    longint last;
    longint fault_time;
    longint stop_time;

    arm_watchdog(400000);
    power_on_reset();
    bring_up(case_path("IMAGE", "replica_burst.txt"), 1, image);
    if (image == null) return;
    take_image(image);
    f = board.facts_of(image);
    foreach (image.msgs[0][i]) if (a < 0 && f.is_pair(0, i) && f.copy[0][i] == 0) a = i;
    if (a < 0) begin
      fail($sformatf("%s replicates no message in mode 0", image.path));
      return;
    end
    b = f.partner[0][a];
    src = image.msgs[0][a].src;
    dst = image.msgs[0][a].dst;
    port = image.msgs[0][a].port;
    words = image.msgs[0][a].words;
    link = route_link(image, 0, a);
    arm_watchdog(longint'(cycles + dropped + 8) * image.cycle_len + 300000);

    // the model with copy A dropped in the second part, so the reads show copy B
    first = current_cycle() + 1;
    fault_time = scoreboard.timeline.cycle_start(first + cycles);
    stop_time = scoreboard.timeline.cycle_start(first + cycles + dropped);
    if (sim_prepare(image, FaultDrop, link, int'(first + cycles), 0, 1, int'(first + cycles + dropped), 0,
                    int'(first + cycles + dropped + 2)) != 0)
      return;
    board.use_sim = 1;
    board.sim_cycles = first + cycles + dropped + 2;

    foreach (replica_last_beat[t]) replica_last_beat[t].delete();
    foreach (replica_ejected[t]) replica_ejected[t].delete();
    replica_observe = 1;
    replica_beat_watch = 1;
    bursts = 0;
    bursts_bad = 0;
    start_writer(src, port, words);
    start_readers();
    wait_until_now(scoreboard.timeline.cycle_start(first + cycles / 2));
    stop_writer(src);

    // One burst a cycle, its start swept across the pair, because back to back the stall behind a waiting publish
    // keeps last beats out of copy B's ticks.
    begin
      int from = image.msgs[0][a].instant - 60;
      int span = image.msgs[0][b].instant + words + 2 + 10 - from;
      for (longint c = first + cycles / 2 + 1; c < first + cycles - 1; c++) begin
        wait_until_now(scoreboard.timeline.cycle_start(c) + from + int'((c * 7) % span));
        one_burst(src, port, words);
      end
    end
    start_writer(src, port, words);
    wait_until_now(fault_time - 4);
    last = current_cycle() - 1;
    fault_inject(FaultDrop, link, edge_of_now(fault_time));
    fault_site.fault_end_at(edge_of_now(stop_time));
    wait_until_now(stop_time + 8);
    fault_release();
    wait_cycles_of_schedule(1);
    stop_writer(src);
    stop_readers();
    final_reads();
    replica_observe = 0;
    replica_beat_watch = 0;

    // both copies of every fault-free cycle at the eject link
    pairs_seen = check_ejected_pairs(image, dst, port, first, last);
    note($sformatf("%0d pairs compared copy by copy at the eject link of tile %0d", pairs_seen, dst));

    // where the last beats fell, and every burst answered OKAY
    foreach (phases[i]) phases[i] = 0;
    foreach (replica_last_beat[src][i]) phases[burst_phase(image, a, b, scoreboard.now_of(replica_last_beat[src][i]))]++;
    note($sformatf("%0d bursts of %0d beats: last beat before copy A %0d, between the copies %0d, during copy B %0d, after it %0d",
                   bursts, words, phases[0], phases[1], phases[2], phases[3]));
    if (phases[0] == 0 || phases[1] == 0 || phases[2] == 0)
      fail("the bursts did not reach every window of the pair (before copy A, between the copies, during copy B)");
    if (bursts == 0 || bursts_bad != 0) fail($sformatf("%0d of %0d bursts lost beats or responses", bursts_bad, bursts));
    for (int v = 0; v < scoreboard.versions[src][port].size(); v++)
      if (scoreboard.versions[src][port][v].aborted || scoreboard.versions[src][port][v].published < 0)
        fail($sformatf("tx %0d.%0d version %0d: no OKAY response", src, port, v));
    coverage_note(first, first + cycles + dropped - 1, 0);
    begin
      int copy_b = 0;
      for (longint c = first + cycles; c < first + cycles + dropped; c++) begin
        rep_pub_t pubs[$];
        board.expected(c, dst, port, pubs);
        foreach (pubs[i]) if (pubs[i].copy == 1 && board.was_sampled(pubs[i])) copy_b++;
      end
      note($sformatf("copy A dropped on %s for %0d cycles: %0d publications of copy B read", res_name(link), dropped, copy_b));
      if (copy_b == 0) fail("no publication of copy B was read while copy A was dropped");
    end
    error_route_from_model();
    check_error_counters();
  endtask

  // a one-flit corruption of one payload flit of a message on a link of its route, in a cycle
  task automatic corrupt_copy(tb_image image, int mode, int index, int link, longint cycle, output int hit_tick);
    int head_tick = link_head_tick(image, mode, index, link);
    longint from = scoreboard.timeline.cycle_start(cycle) + head_tick;
    int nets[$];
    hit_tick = -1;
    wait_until_now(from - 4);
    fault_inject(FaultCorrupt, link, edge_of_now(from), 1, PickBody);
    wait_until_now(from + image.msgs[mode][index].words + 4);
    fault_site.res_nets(link, FaultCorrupt, nets);
    foreach (nets[i]) if (fault_hit_edge[nets[i]] >= 0) hit_tick = faults.tick_of_edge(fault_hit_edge[nets[i]]);
    if (hit_tick != head_tick + 1)
      fail($sformatf("the transient on %s hit tick %0d, the first payload flit of the copy leaves on %0d", res_name(link),
                     hit_tick, head_tick + 1));
  endtask

  // the tick by which the registers show the evaluation of a cycle, or the next boundary without one
  function automatic longint diag_time(longint cycle);
    if (eval_tick < 0) return scoreboard.timeline.cycle_start(cycle + 1);
    return scoreboard.timeline.cycle_start(cycle) + eval_tick + DiagEvalTicks + PollMargin;
  endfunction

  task automatic diag_quiet(string phase);
    logic [31:0] value;
    logic [MaxRes-1:0] fenced;
    apb.read_ok(RegDiagNamed, value);
    if (value[31]) fail($sformatf("%s: DIAG_NAMED 0x%08h", phase, value));
    apb.read_ok(RegDiagGroup, value);
    if (value[31]) fail($sformatf("%s: DIAG_GROUP 0x%08h", phase, value));
    read_fenced(fenced);
    if (fenced != 0) fail($sformatf("%s: FENCED 0x%020h", phase, fenced));
    apb.read_ok(RegFaultLogCount, value);
    if (value[4:0] != 0) fail($sformatf("%s: %0d FAULT_LOG entries", phase, value[4:0]));
  endtask

  // replica_transient: one payload flit of copy A corrupted once, then both copies of a later cycle
  task automatic replica_transient();
    localparam int HitCycle = 2;
    localparam int BothCycle = 8;
    tb_image image;
    model_fault_t model;
    int mode;
    int a;
    int b;
    int dst;
    int port;
    int link_a;
    int link_b;
    int hit_tick;
    int tick_b;
    int value;
    int before_fails;
    int model_fails = 0;
    int failures = 0;
    logic [31:0] records;
    bit has_eval;
    rep_pub_t pubs[$];
    string key;

    arm_watchdog(400000);
    power_on_reset();
    bring_up(case_path("IMAGE", "replica.txt"), 1, image);
    if (image == null) return;
    take_image(image);
    void'(long_pair(image, mode, a, b));
    if (a < 0) begin
      fail($sformatf("%s replicates no message", image.path));
      return;
    end
    eval_tick = ppn_model_eval_tick();
    has_eval = eval_tick >= 0;
    dst = image.msgs[mode][a].dst;
    port = image.msgs[mode][a].port;
    link_a = route_link(image, mode, a);
    link_b = route_link(image, mode, b);
    arm_watchdog(longint'(BothCycle + 8) * image.cycle_len + 300000);
    if (!has_eval) note($sformatf("%s has no evaluation tick, so diagnosis records nothing", image.path));

    // the model's run of the first transient, on the tick it is planned to hit
    hit_tick = link_head_tick(image, mode, a, link_a) + 1;
    if (model_fault(FaultCorrupt, link_a, HitCycle, BothCycle - HitCycle, image, model, hit_tick, 0) != 0) begin
      fail("the model's simulation refused the transient");
      return;
    end
    board.use_sim = 1;
    board.sim_cycles = BothCycle;
    // both copies corrupted: nothing is published in that cycle, as the interface specification says
    board.suppress(BothCycle, dst, port);
    error_route_from_model();

    fault_site.fail_watch_start();
    start_readers();
    corrupt_copy(image, mode, a, link_a, HitCycle, value);
    fault_release();
    wait_until_now(diag_time(HitCycle + 3));
    fail_watch = 0;
    for (int t = 0; t < N; t++) failures += int'(fail_pulses[t]);
    note($sformatf("copy A of %0d->%0d port %0d corrupted once on %s in cycle %0d: %0d failure results, model %0d",
                   image.msgs[mode][a].src, dst, port, res_name(link_a), HitCycle, failures, model.failures));
    if (failures != model.failures)
      fail($sformatf("%0d monitor failure results, the model predicts %0d", failures, model.failures));
    if (model.failures < 1) fail("the model predicts no failure for the transient");
    if (has_eval) begin
      apb.read_ok(RegDiagRecords, records);
      if (records != model.records_taken)
        fail($sformatf("DIAG_RECORDS %0d, the model predicts %0d", records, model.records_taken));
    end
    read_tile_counter(dst, TileMonFailCount, before_fails);
    read_tile_counter(dst, TileSingleCopy, value);
    for (int c = 0; c < BothCycle; c++) for (int code = 1; code <= 4; code++) model_fails += ppn_model_sim_results(c, dst, code);
    if (before_fails != model_fails)
      fail($sformatf("tile %0d: MON_FAILS %0d after the transient, the model counts %0d", dst, before_fails, model_fails));
    if (value != 1) fail($sformatf("tile %0d: SINGLE_COPY %0d after one corrupted copy, one expected", dst, value));
    if (value != ppn_model_sim_single_copy(dst))
      fail($sformatf("tile %0d: SINGLE_COPY %0d, the model counts %0d", dst, value, ppn_model_sim_single_copy(dst)));
    key = $sformatf("%s/%0d/%0d", image.path, mode, b);
    board.expected(HitCycle, dst, port, pubs);
    if (pubs.size() != 1 || pubs[0].copy != 1) fail("the model does not publish copy B in the transient's cycle");
    else if (!board.was_sampled(pubs[0])) fail("copy B's publication in the transient's cycle was not read");
    else note($sformatf("copy B published on its tick, %0d ticks after copy A's fire tick", board.lat_max[key]));
    diag_quiet("three cycles after the transient");

    // both copies of one cycle
    fault_site.fail_watch_start();
    fork
      corrupt_copy(image, mode, a, link_a, BothCycle, value);
      corrupt_copy(image, mode, b, link_b, BothCycle, tick_b);
    join
    fault_release();
    wait_until_now(scoreboard.timeline.cycle_start(BothCycle + 1) + 8);
    stop_readers();
    final_reads();
    fail_watch = 0;
    read_tile_counter(dst, TileMonFailCount, value);
    if (value != before_fails + 2)
      fail($sformatf("tile %0d: MON_FAILS rose by %0d with both copies corrupted, two expected", dst, value - before_fails));
    read_tile_counter(dst, TileSingleCopy, value);
    if (value != 1) fail($sformatf("tile %0d: SINGLE_COPY %0d after both copies failed, still one expected", dst, value));
    wait_until_now(diag_time(BothCycle + 3));
    diag_quiet("three cycles after both copies failed");
    check_error_counters();
  endtask

  // replica_marking: two modes with opposite markings that alternate, then a commit to a bank that swaps them
  task automatic replica_marking();
    tb_image first;
    tb_image second;
    tb_image images[$];
    longint n;
    longint start;
    longint last;
    int zero[N];
    int combos = 0;
    bit err;
    bit ok;

    arm_watchdog(400000);
    power_on_reset();
    firmware_load(case_path("IMAGE_B", "replica_marking_b.txt"), 0, second);
    if (second == null) return;
    take_image(second);
    firmware_load(case_path("IMAGE", "replica_marking.txt"), 1, first);
    if (first == null) return;
    take_image(first);
    images.push_back(first);
    images.push_back(second);
    write_all_tx(images);
    firmware_commit(1, ok);
    if (!ok) return;
    scoreboard.start(last_epoch, first);
    arm_watchdog(longint'(24) * first.cycle_len + 400000);

    // the marking differs between the modes of one bank and between the banks in one mode
    begin
      tb_pair_facts fa = board.facts_of(first);
      tb_pair_facts fb = board.facts_of(second);
      bit modes_differ = 0;
      bit banks_differ = 0;
      for (int t = 0; t < N; t++) begin
        if (fa.rx_pairs[0][t] != fa.rx_pairs[1][t]) modes_differ = 1;
        if (fa.rx_pairs[0][t] != fb.rx_pairs[0][t] || fa.rx_pairs[1][t] != fb.rx_pairs[1][t]) banks_differ = 1;
      end
      if (!modes_differ || !banks_differ)
        fail($sformatf("the markings of %s and %s do not differ between modes and banks", first.path, second.path));
      for (int i = 0; i < 2; i++) begin
        tb_image image = images[i];
        tb_pair_facts f = board.facts_of(image);
        for (int mode = 0; mode < NumModes; mode++)
          foreach (image.msgs[mode][k]) begin
            tb_msg_t msg = image.msgs[mode][k];
            if (!tb_image::is_buffered(msg)) continue;
            if (f.is_pair(mode, k) != ((f.rx_pairs[mode][msg.dst] >> msg.port) & 1))
              fail($sformatf("model: %s mode %0d message %0d->%0d port %0d paired %0d, rx_pairs 0x%04h", image.path,
                             mode, msg.src, msg.dst, msg.port, f.paired[mode][k], f.rx_pairs[mode][msg.dst]));
          end
      end
    end

    start_updaters(images);
    start_readers();
    start = current_cycle() + 1;
    wait_cycles_of_schedule(6);

    // commit to bank 0 three cycles on
    apb.write_ok(RegSchedBankSel, 0);
    n = current_cycle() + 3;
    apb.apb_write(RegCommitAtCycle, 32'(n), err);
    if (err) begin
      fail($sformatf("COMMIT_AT_CYCLE %0d refused in cycle %0d", n, current_cycle()));
      stop_readers();
      stop_updaters();
      return;
    end
    scoreboard.timeline.add_commit(n, second);
    board.cache.delete();
    note($sformatf("commit for cycle %0d, which runs mode %0d of %s", n, scoreboard.timeline.mode_of(n), second.path));
    apb.poll(RegStatus, (1 << StatusActiveBank) | (1 << StatusCommitPending), 0, 6 * first.cycle_len, ok);
    if (!ok) fail("ACTIVE_BANK never changed to 0");
    wait_cycles_of_schedule(6);
    last = current_cycle() - 1;
    stop_readers();
    stop_updaters();
    final_reads();
    coverage_note(start, last, 0);

    // every mode of both banks published its buffers as its marking says
    for (int i = 0; i < 2; i++)
      for (int mode = 0; mode < 2; mode++)
        foreach (images[i].msgs[mode][k]) begin
          tb_msg_t msg = images[i].msgs[mode][k];
          rep_pub_t pub;
          string key;
          if (!tb_image::is_buffered(msg)) continue;
          pub.path = images[i].path;
          pub.mode = mode;
          pub.tile = msg.dst;
          pub.port = msg.port;
          pub.paired = board.facts_of(images[i]).is_pair(mode, k);
          key = board.combo_key(pub);
          if (!board.combo.exists(key)) fail($sformatf("never read: %s", key));
          else if (board.combo[key] > 0) begin
            note($sformatf("%s: %0d reads", key, board.combo[key]));
            board.combo[key] = -1;
            combos++;
          end
        end
    if (combos < 8) fail($sformatf("%0d of the eight buffer and mode combinations were read", combos));
    foreach (zero[t]) zero[t] = 0;
    expect_counter("SINGLE_COPY", TileSingleCopy, zero);
    expect_counter("MON_FAILS", TileMonFailCount, zero);
    check_health();
  endtask

  // replica_reset: a tile reset at the sender and at the receiver in mid-pair, then a NoC reset in mid-pair
  task automatic replica_reset();
    tb_image image;
    tb_pair_facts f;
    tb_axi_txn txn;
    string path = case_path("IMAGE", "replica_burst.txt");
    int a = -1;
    int b;
    int src;
    int dst;
    int port;
    int words;
    int versions_at_reset;
    int zero[N];
    int pairs_seen;
    longint c;
    longint first;
    longint last;

    arm_watchdog(400000);
    power_on_reset();
    replica_x_check = 1;
    replica_x_seen = 0;
    bring_up(path, 1, image);
    if (image == null) return;
    take_image(image);
    f = board.facts_of(image);
    foreach (image.msgs[0][i]) if (a < 0 && f.is_pair(0, i) && f.copy[0][i] == 0) a = i;
    if (a < 0) begin
      fail($sformatf("%s replicates no message in mode 0", image.path));
      return;
    end
    b = f.partner[0][a];
    src = image.msgs[0][a].src;
    dst = image.msgs[0][a].dst;
    port = image.msgs[0][a].port;
    words = image.msgs[0][a].words;
    arm_watchdog(longint'(40) * image.cycle_len + 600000);

    foreach (replica_ejected[t]) replica_ejected[t].delete();
    replica_observe = 1;
    start_writer(src, port, words);
    start_readers();
    first = current_cycle() + 1;
    wait_cycles_of_schedule(3);

    // the sender's tile reset between the two copies' fire ticks, while a burst waits for the pair
    c = current_cycle() + 1;
    wait_until_now(scoreboard.timeline.cycle_start(c) + (image.msgs[0][a].instant + image.msgs[0][b].instant) / 2);
    aresetn[src] = 1'b0;
    versions_at_reset = scoreboard.versions[src][port].size();
    axi[src].tick(4 + rnd(20));
    aresetn[src] = 1'b1;
    note($sformatf("tile %0d reset in cycle %0d between copy A and copy B, %0d versions written before", src, c,
                   versions_at_reset));
    wait_cycles_of_schedule(4);

    // the receiver's tile reset between the two copies' publications
    c = current_cycle() + 1;
    wait_until_now(scoreboard.timeline.cycle_start(c) + (image.msgs[0][a].delivery + image.msgs[0][b].delivery) / 2);
    aresetn[dst] = 1'b0;
    axi[dst].tick(4 + rnd(20));
    aresetn[dst] = 1'b1;
    note($sformatf("tile %0d reset in cycle %0d between the two copies' ticks", dst, c));
    wait_cycles_of_schedule(4);
    last = current_cycle() - 1;
    stop_readers();
    final_reads();
    pairs_seen = check_ejected_pairs(image, dst, port, first, last);
    note($sformatf("%0d pairs compared at the eject link across the tile resets", pairs_seen));
    if (board.last_version[dst][port][src] < versions_at_reset)
      fail($sformatf("rx %0d.%0d shows version %0d at the end, none written after the sender's reset", dst, port,
                     board.last_version[dst][port][src]));
    coverage_note(first, last, 0);
    foreach (zero[t]) zero[t] = 0;
    expect_counter("SINGLE_COPY", TileSingleCopy, zero);
    expect_counter("MON_FAILS", TileMonFailCount, zero);

    // NoC reset after copy A has fired and before copy B, with the sender's burst running
    c = current_cycle() + 1;
    wait_until_now(scoreboard.timeline.cycle_start(c) + image.msgs[0][a].instant + 4);
    replica_observe = 0;
    @(negedge clk_noc);
    rst_noc_n = 1'b0;
    reset_from.push_back(noc_cycle);
    reset_to.push_back(noc_cycle + 1000000);
    scoreboard.clear();
    noc_cycles(20 + rnd(60));
    reset_to[0] = noc_cycle + 1;
    rst_noc_n = 1'b1;
    noc_cycles(200);
    stop_writer(src);
    axi[dst].read_burst(rx_buf_addr(port), RxWords, txn, AxiBurstIncr, 1);
    if (txn.lost || txn.worst_resp() != AxiRespOkay) fail($sformatf("rx %0d.%0d: read after the NoC reset failed", dst, port));
    else if (txn.data[8] !== 64'h0 || txn.data[9] !== 64'h0)
      fail($sformatf("rx %0d.%0d after the NoC reset: status 0x%016h arrival 0x%016h, zero expected", dst, port,
                     txn.data[8], txn.data[9]));
    note($sformatf("NoC reset in cycle %0d after copy A; %0d accesses across it, %0d with SLVERR", c, reset_reads,
                   reset_slverr));

    // restart
    scoreboard.clear_versions();
    reset_from.delete();
    reset_to.delete();
    board.clear();
    foreach (replica_ejected[t]) replica_ejected[t].delete();
    bring_up(path, 1, image);
    if (image == null) return;
    take_image(image);
    replica_observe = 1;
    start_writer(src, port, words);
    start_readers();
    first = current_cycle();
    wait_cycles_of_schedule(6);
    last = current_cycle() - 1;
    stop_writer(src);
    stop_readers();
    final_reads();
    replica_observe = 0;
    replica_x_check = 0;
    pairs_seen = check_ejected_pairs(image, dst, port, first, last);
    note($sformatf("%0d pairs compared at the eject link after the restart", pairs_seen));
    if (pairs_seen == 0) fail("no pair reached the eject link after the restart");
    coverage_note(first, last, 0);
    expect_counter("SINGLE_COPY", TileSingleCopy, zero);
    expect_counter("MON_FAILS", TileMonFailCount, zero);
    if (replica_x_seen != 0) fail($sformatf("%0d unknown valid bits on router outputs", replica_x_seen));
    check_health();
  endtask
endclass

tb_replica_tests replica_tests = new();

task automatic test_replica_latency();
  replica_tests.replica_latency();
endtask

task automatic test_replica_two_pairs();
  replica_tests.replica_two_pairs();
endtask

task automatic test_replica_axi_burst();
  replica_tests.replica_axi_burst();
endtask

task automatic test_replica_transient();
  replica_tests.replica_transient();
endtask

task automatic test_replica_marking();
  replica_tests.replica_marking();
endtask

task automatic test_replica_reset();
  replica_tests.replica_reset();
endtask

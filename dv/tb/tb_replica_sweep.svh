// replicated messages under single permanent faults, and unpaired in a detour mode

// A sweep run watches its fault through at least ReplicaMinCycles cycles and one cycle past a name, so that
// cycles with the fence in place are checked too.
localparam int ReplicaMinCycles = 5;
localparam int ReplicaFirstCycle = 1;
localparam int ReplicaPlanCycles = 40;

// ticks from the later copy's delivery tick to the read of its buffer, and the ticks a read of ten words can take
// from its AR to its last beat at the slowest tile clock
localparam int SweepReadLag = 4;
localparam int ReplicaReadWindow = 100;

// replica_detour: FENCE_SET of link 0->1 in this cycle. The tick is after tile 0's pairs and its reports have
// passed the link and before the first decision slot, so the fault event reaches that cycle's decision.
localparam int DetourFenceCycle = 2;
localparam int DetourFenceTick = 200;
localparam int DetourCheckCycles = 10;
localparam int DetourCode = 'h10;

// one read of words 0 to 9 of an RX buffer, planned after a message's delivery tick
typedef struct {
  int          tile;
  int          port;
  int          cycle;
  int          mode;
  int          index;
  longint      due;
  longint      accept_edge;
  longint      end_edge;
  logic [63:0] data       [RxWords];
  bit          skip;
  bit          done;
  bit          ok;
} replica_read_t;

// a publication the model gives, with its global time
typedef struct {
  int     cycle;
  int     tick;
  int     copy;
  int     paired;
  longint at;
} replica_pub_t;

// a sweep row: the fault_sweep fields and the publications of the checked cycles
typedef struct {
  sweep_row_t base;
  int         first_cycle;
  int         last_cycle;
  int         pairs;
  int         from_a;
  int         from_b;
  int         lost;
  int         singles;
  int         failures;
  int         unread;
  string      per_cycle;
} replica_row_t;

// a data head on an eject link
typedef struct {
  longint    at_edge;
  ppn_head_t head;
} replica_head_t;

replica_read_t  replica_reads    [N] [$];
longint         replica_read_until;
int             replica_readers;
ppn_tile_stat_t replica_stat     [N];
int             replica_mode_seen[ReplicaPlanCycles] [N];
int             replica_stop_seen[ReplicaPlanCycles] [N];
bit             replica_heads_on;
replica_head_t  replica_heads    [N] [$];

initial begin
  replica_read_until = -1;
  replica_readers = 0;
  replica_heads_on = 0;
end

for (genvar t = 0; t < N; t++) begin : gen_sweep_watch
  assign replica_stat[t] = dut.tile_stat[t];

  always @(posedge clk_noc)
    if (replica_heads_on && rst_noc_n === 1'b1) begin
      ppn_flit_t flit;
      flit = router_out_seen[t][PortLocal];
      if (flit.valid === 1'b1 && flit.cls == ClassTt && flit.head) begin
        replica_head_t seen;
        seen.at_edge = noc_cycle;
        seen.head = flit.data;
        if (seen.head.kind == KindData) replica_heads[t].push_back(seen);
      end
    end
end

class tb_replica_sweep_tests extends tb_fault_tests;
  // RX buffers marked in some mode, tile * MsgBufs + port
  bit watched[N*MsgBufs];
  int mode_plan[ReplicaPlanCycles];
  int resources[$];
  int runs[$];

  // links and routers of a message's route between its two end routers
  function automatic bit interior(int mode, int index, ref int found[$]);
    ppn_head_t head = ppn_model_head(mode, index, 0);
    int src = ppn_model_msg(mode, index, MsgSrc);
    int dst = ppn_model_msg(mode, index, MsgDst);
    logic [MaxRes-1:0] set = route_resources(src, head.route);
    found.delete();
    if (!set[RouterResBase+dst]) return 0;
    set[src] = 1'b0;
    set[RouterResBase+src] = 1'b0;
    set[RouterResBase+dst] = 1'b0;
    for (int r = 0; r < MaxRes; r++) if (set[r]) found.push_back(r);
    return 1;
  endfunction

  function automatic bit is_pair_copy(int mode, int index, int copy);
    return ppn_model_msg(mode, index, MsgPaired) == 1 && ppn_model_msg(mode, index, MsgCopy) == copy;
  endfunction

  function automatic string msg_text(int mode, int index);
    return $sformatf("%0d->%0d port %0d", ppn_model_msg(mode, index, MsgSrc), ppn_model_msg(mode, index, MsgDst),
                     ppn_model_msg(mode, index, MsgPort));
  endfunction

  // the buffers to read, from the rx_pairs of every mode of the image the model holds
  function automatic int watch_buffers();
    int count = 0;
    foreach (watched[i]) watched[i] = 0;
    for (int mode = 0; mode < NumModes; mode++)
      for (int tile = 0; tile < N; tile++) begin
        int marks = ppn_model_pairs(mode, tile, PairsRx);
        if (marks < 0) continue;
        for (int port = 0; port < MsgBufs; port++)
          if (marks[port] && !watched[tile*MsgBufs+port]) begin
            watched[tile*MsgBufs+port] = 1;
            count++;
          end
      end
    return count;
  endfunction

  // The resources of both routes of every pair of mode 0, ascending. Each pair's two routes must share nothing
  // between the end routers, or the image breaks source rule 12 and the sweep would not mean what it says.
  function automatic void sweep_set();
    bit member[MaxRes];
    foreach (member[r]) member[r] = 0;
    resources.delete();
    for (int index = 0; index < ppn_model_msg_count(0); index++) begin
      int route_a[$];
      int route_b[$];
      int partner;
      if (!is_pair_copy(0, index, 0)) continue;
      partner = ppn_model_msg(0, index, MsgPartner);
      if (partner < 0 || !is_pair_copy(0, partner, 1)) begin
        fail($sformatf("mode 0 message %0d (%s) is copy A with partner %0d, which is no copy B", index,
                       msg_text(0, index), partner));
        continue;
      end
      if (!interior(0, index, route_a) || !interior(0, partner, route_b)) begin
        fail($sformatf("a route of the pair %s does not reach its destination", msg_text(0, index)));
        continue;
      end
      foreach (route_a[i])
        foreach (route_b[j])
          if (route_a[i] == route_b[j]) fail($sformatf("both routes of %s pass %s", msg_text(0, index), res_name(route_a[i])));
      foreach (route_a[i]) member[route_a[i]] = 1;
      foreach (route_b[i]) member[route_b[i]] = 1;
    end
    foreach (member[r]) if (member[r]) resources.push_back(r);
  endfunction

  // Every kind at every resource, or for the CI subset one kind per resource: the kind index is the resource's
  // position in the ascending list modulo four, so neighbouring resources of one route take different kinds.
  function automatic void sweep_runs(bit subset);
    runs.delete();
    foreach (resources[i])
      for (int k = 0; k < FaultKinds; k++) if (!subset || k == i % FaultKinds) runs.push_back(i * FaultKinds + k);
  endfunction

  function automatic bit in_runs(int run);
    foreach (runs[i]) if (runs[i] == run) return 1;
    return 0;
  endfunction

  // the delivery ticks of a watched message: the later one, after which it shows, and the earlier one, on which
  // it can first be published
  function automatic void message_ticks(int mode, int index, output int later, output int earlier);
    later = ppn_model_msg(mode, index, MsgDelivery);
    earlier = later;
    if (is_pair_copy(mode, index, 0)) begin
      int other = ppn_model_msg(mode, ppn_model_msg(mode, index, MsgPartner), MsgDelivery);
      if (other > later) later = other;
      if (other < earlier) earlier = other;
    end
  endfunction

  function automatic bit watched_message(int mode, int index);
    int dst = ppn_model_msg(mode, index, MsgDst);
    int port = ppn_model_msg(mode, index, MsgPort);
    return ppn_model_msg(mode, index, MsgKind) == KindData && port < MsgBufs && watched[dst*MsgBufs+port] &&
        !is_pair_copy(mode, index, 1);
  endfunction

  // whether another watched message into a buffer has a delivery tick from lo to hi, ticks from the start of
  // cycle c and running into the next cycle
  function automatic bit other_delivery(int c, int tile, int port, int index, longint lo, longint hi);
    for (int k = 0; k < 2; k++) begin
      int cycle = c + k;
      int mode = mode_plan[(cycle < ReplicaPlanCycles) ? cycle : ReplicaPlanCycles-1];
      longint base = longint'(k) * scoreboard.timeline.cycle_len(c);
      for (int other = 0; other < ppn_model_msg_count(mode); other++) begin
        int later;
        int earlier;
        if ((k == 0 && other == index) || !watched_message(mode, other)) continue;
        if (ppn_model_msg(mode, other, MsgDst) != tile || ppn_model_msg(mode, other, MsgPort) != port) continue;
        message_ticks(mode, other, later, earlier);
        if ((base + earlier >= lo && base + earlier <= hi) || (base + later >= lo && base + later <= hi)) return 1;
      end
    end
    return 0;
  endfunction

  // A read after each watched message of each cycle, from the modes of mode_plan. A message gets no read of its own
  // when another message into its buffer can be published between its first delivery tick and the end of its read,
  // because the read could not show which of the two it saw. The next read's publish counter still counts it.
  function automatic void plan_reads(int first, int last);
    tb_timeline timeline = scoreboard.timeline;
    for (int t = 0; t < N; t++) replica_reads[t].delete();
    for (int c = first; c <= last; c++) begin
      int mode = mode_plan[(c < ReplicaPlanCycles) ? c : ReplicaPlanCycles-1];
      longint start = timeline.cycle_start(c);
      for (int index = 0; index < ppn_model_msg_count(mode); index++) begin
        replica_read_t read;
        int later;
        int earlier;
        if (!watched_message(mode, index)) continue;
        message_ticks(mode, index, later, earlier);
        read.tile = ppn_model_msg(mode, index, MsgDst);
        read.port = ppn_model_msg(mode, index, MsgPort);
        read.cycle = c;
        read.mode = mode;
        read.index = index;
        read.due = start + later + SweepReadLag;
        read.accept_edge = -1;
        read.end_edge = -1;
        read.done = 0;
        read.ok = 0;
        read.skip = other_delivery(c, read.tile, read.port, index, earlier, later + SweepReadLag + ReplicaReadWindow);
        insert_read(read);
      end
    end
  endfunction

  // each tile's reads in due order
  function automatic void insert_read(replica_read_t read);
    int at = replica_reads[read.tile].size();
    while (at > 0 && replica_reads[read.tile][at-1].due > read.due) at--;
    replica_reads[read.tile].insert(at, read);
  endfunction

  task automatic reader(int tile);
    replica_readers++;
    foreach (replica_reads[tile][i]) begin
      tb_axi_txn txn;
      while (replica_reads[tile][i].due <= replica_read_until && scoreboard.now_of(noc_cycle) < replica_reads[tile][i].due)
        @(negedge clk_noc);
      if (replica_reads[tile][i].due > replica_read_until) break;
      if (replica_reads[tile][i].skip) continue;
      axi[tile].read_burst(rx_buf_addr(replica_reads[tile][i].port), RxWords, txn, AxiBurstIncr, 1);
      replica_reads[tile][i].done = 1;
      replica_reads[tile][i].accept_edge = txn.accept_cycle;
      replica_reads[tile][i].end_edge = txn.end_cycle;
      replica_reads[tile][i].ok = !txn.lost && txn.accepted && txn.data.size() == RxWords &&
          txn.worst_resp() == AxiRespOkay;
      for (int k = 0; k < RxWords && k < txn.data.size(); k++) replica_reads[tile][i].data[k] = txn.data[k];
    end
    replica_readers--;
  endtask

  // TILE_STAT of every tile in the middle of each cycle
  task automatic sampler(int first, int last);
    tb_timeline timeline = scoreboard.timeline;
    replica_readers++;
    for (int c = first; c <= last && c < ReplicaPlanCycles; c++) begin
      longint at = timeline.cycle_start(c) + timeline.cycle_len(c) / 2;
      while (at <= replica_read_until && scoreboard.now_of(noc_cycle) < at) @(negedge clk_noc);
      if (at > replica_read_until) break;
      for (int t = 0; t < N; t++) begin
        replica_mode_seen[c][t] = int'(replica_stat[t].mode);
        replica_stop_seen[c][t] = replica_stat[t].tt_stopped;
      end
    end
    replica_readers--;
  endtask

  task automatic watch_start(int first, int last);
    for (int c = 0; c < ReplicaPlanCycles; c++)
      for (int t = 0; t < N; t++) begin
        replica_mode_seen[c][t] = -1;
        replica_stop_seen[c][t] = -1;
      end
    plan_reads(first, last);
    replica_read_until = 64'h7FFF_FFFF_FFFF_FFFF;
    for (int t = 0; t < N; t++) begin
      automatic int tile = t;
      if (replica_reads[tile].size() != 0)
        fork
          reader(tile);
        join_none
    end
    fork
      sampler(first, last);
    join_none
    #1;
  endtask

  // reads due after a time are dropped, earlier ones still run
  task automatic watch_stop(longint cutoff);
    replica_read_until = cutoff;
    wait (replica_readers == 0);
  endtask

  // the publications of the last model run into one buffer, in time order
  function automatic void model_pubs(int tile, int port, int cycles, ref replica_pub_t pubs[$]);
    tb_timeline timeline = scoreboard.timeline;
    pubs.delete();
    for (int c = 0; c < cycles; c++) begin
      int count = ppn_model_sim_publish(c, tile, port, PublishCount);
      if (count > 2) fail($sformatf("rx %0d.%0d: the model gives %0d publications in cycle %0d, two can be checked", tile,
                                    port, count, c));
      for (int j = 0; j < count && j < 2; j++) begin
        replica_pub_t pub;
        pub.cycle = c;
        pub.tick = ppn_model_sim_publish(c, tile, port, PublishTick + PublishNext * j);
        pub.copy = ppn_model_sim_publish(c, tile, port, PublishCopy + PublishNext * j);
        pub.paired = ppn_model_sim_publish(c, tile, port, PublishPaired + PublishNext * j);
        pub.at = timeline.cycle_start(c) + pub.tick;
        pubs.push_back(pub);
      end
    end
  endfunction

  // The scheduled message a publication belongs to: its tick is a delivery tick of the buffer in the cycle's mode,
  // and for a pair the copy must be the one published.
  function automatic int pub_message(int tile, int port, replica_pub_t pub);
    int mode = ppn_model_sim_mode(pub.cycle);
    for (int index = 0; index < ppn_model_msg_count(mode); index++) begin
      if (ppn_model_msg(mode, index, MsgDst) != tile || ppn_model_msg(mode, index, MsgPort) != port) continue;
      if (ppn_model_msg(mode, index, MsgDelivery) != pub.tick) continue;
      if (ppn_model_msg(mode, index, MsgPaired) == 1 && ppn_model_msg(mode, index, MsgCopy) != pub.copy) continue;
      return index;
    end
    return -1;
  endfunction

  // One read against the model: the last publication before the AR was accepted must show, and none may fall
  // between the AR and the last beat, or the read cannot tell which it saw.
  function automatic bit check_read(replica_read_t read, replica_pub_t pubs[$], string label);
    longint from = scoreboard.now_of(read.accept_edge);
    longint upto = scoreboard.now_of(read.end_edge);
    logic [63:0] status = read.data[8];
    string where = $sformatf("%s: rx %0d.%0d read for cycle %0d", label, read.tile, read.port, read.cycle);
    int count = 0;
    int index;
    int mode;
    int src;
    int words;
    replica_pub_t pub;

    if (!read.ok) begin
      fail($sformatf("%s: the read was lost or not OKAY", where));
      return 0;
    end
    foreach (pubs[i]) begin
      if (pubs[i].at < from) count = i + 1;
      else if (pubs[i].at <= upto) begin
        fail($sformatf("%s: the model publishes at %0d, between the AR at %0d and the last beat at %0d", where,
                       pubs[i].at, from, upto));
        return 0;
      end
    end
    if (count == 0) begin
      if (status[0]) fail($sformatf("%s: status 0x%016h, the model has published nothing", where, status));
      return !status[0];
    end
    pub = pubs[count-1];
    mode = ppn_model_sim_mode(pub.cycle);
    index = pub_message(read.tile, read.port, pub);
    if (index < 0) begin
      fail($sformatf("%s: the model publishes copy %0d on tick %0d of cycle %0d, which no message delivers", where,
                     pub.copy, pub.tick, pub.cycle));
      return 0;
    end
    src = ppn_model_msg(mode, index, MsgSrc);
    words = ppn_model_msg(mode, index, MsgWords);
    if (longint'(read.data[9]) != pub.at || status[24] != 1'(pub.copy) || status[25] != 1'(pub.paired) ||
        status[63:32] != 32'(count) || !status[0] || (pub.paired && status[3:1] != 3'(ResultGood)) ||
        status[7:4] != 4'(words) || status[15:8] != 8'(pub.cycle) || status[18:16] != 3'(mode) ||
        status[23:20] != 4'(src)) begin
      fail($sformatf(
           "%s: status 0x%016h arrival %0d; the model publishes copy %0d (paired %0d) of %s on tick %0d of cycle %0d (%0d), mode %0d, publication %0d",
           where, status, read.data[9], pub.copy, pub.paired, msg_text(mode, index), pub.tick, pub.cycle, pub.at, mode,
           count));
      return 0;
    end
    for (int k = 0; k < words; k++)
      if (read.data[k] != tt_word(src, read.port, 0, k)) begin
        fail($sformatf("%s: word %0d is 0x%016h, 0x%016h expected", where, k, read.data[k], tt_word(src, read.port, 0, k)));
        return 0;
      end
    return 1;
  endfunction

  // Every read of cycles first to last against the last model run of cycles runs, which must hold them. The model's
  // publications are counted per pair: from copy A, from copy B or none, and unpaired messages apart.
  function automatic void check_reads(int first, int last, int cycles, string label, ref replica_row_t row);
    replica_pub_t pubs[N*MsgBufs][$];
    int from_a[ReplicaPlanCycles];
    int from_b[ReplicaPlanCycles];
    int lost[ReplicaPlanCycles];
    int singles[ReplicaPlanCycles];
    foreach (from_a[c]) begin
      from_a[c] = 0;
      from_b[c] = 0;
      lost[c] = 0;
      singles[c] = 0;
    end
    for (int t = 0; t < N; t++)
      for (int p = 0; p < MsgBufs; p++) if (watched[t*MsgBufs+p]) model_pubs(t, p, cycles, pubs[t*MsgBufs+p]);
    for (int t = 0; t < N; t++)
      foreach (replica_reads[t][i]) begin
        replica_read_t read = replica_reads[t][i];
        int key = t * MsgBufs + read.port;
        int mode = read.mode;
        int shown = -1;
        if (read.cycle < first || read.cycle > last) continue;
        if (mode != ppn_model_sim_mode(read.cycle)) begin
          fail($sformatf("%s: cycle %0d was planned in mode %0d, the model runs mode %0d", label, read.cycle, mode,
                         ppn_model_sim_mode(read.cycle)));
          row.failures++;
          continue;
        end
        if (read.skip) row.unread++;
        else if (!read.done) begin
          fail($sformatf("%s: rx %0d.%0d was never read for cycle %0d", label, t, read.port, read.cycle));
          row.failures++;
          continue;
        end else if (!check_read(read, pubs[key], label)) row.failures++;

        // what the model published for this message in its cycle
        foreach (pubs[key][j]) begin
          replica_pub_t pub = pubs[key][j];
          int index;
          if (pub.cycle != read.cycle) continue;
          index = pub_message(t, read.port, pub);
          if (index == read.index || (index >= 0 && ppn_model_msg(mode, index, MsgPartner) == read.index))
            shown = pub.copy;
        end
        if (is_pair_copy(mode, read.index, 0)) begin
          row.pairs++;
          if (shown == 0) from_a[read.cycle]++;
          else if (shown == 1) from_b[read.cycle]++;
          else lost[read.cycle]++;
        end else if (shown >= 0) singles[read.cycle]++;
        else lost[read.cycle]++;
      end

    // one A/B/lost/unpaired group per cycle
    row.per_cycle = "";
    for (int c = first; c <= last && c < ReplicaPlanCycles; c++) begin
      row.from_a += from_a[c];
      row.from_b += from_b[c];
      row.lost += lost[c];
      row.singles += singles[c];
      row.per_cycle = {row.per_cycle, (c == first) ? "" : ",", $sformatf("%0d/%0d/%0d/%0d", from_a[c], from_b[c], lost[c],
                                                                          singles[c])};
    end
    if (row.per_cycle == "") row.per_cycle = "-";
  endfunction

  // The guarantee of source rule 13 in the model's own run: while nothing but the faulty resource is fenced, a
  // fault away from a pair's end tiles and routers leaves one copy published in every cycle.
  function automatic void check_guarantee(int kind, int res, int first, int last, string label);
    for (int c = first; c <= last; c++) begin
      int mode = ppn_model_sim_mode(c);
      bit others = 0;
      for (int r = 0; r < MaxRes; r++) if (r != res && ppn_model_sim_fenced(c, r) == 1) others = 1;
      if (others) break;
      for (int index = 0; index < ppn_model_msg_count(mode); index++) begin
        int src = ppn_model_msg(mode, index, MsgSrc);
        int dst = ppn_model_msg(mode, index, MsgDst);
        int port = ppn_model_msg(mode, index, MsgPort);
        int partner;
        bit published = 0;
        if (!is_pair_copy(mode, index, 0)) continue;
        if (res == src || res == dst || res == int'(RouterResBase) + src || res == int'(RouterResBase) + dst) continue;
        partner = ppn_model_msg(mode, index, MsgPartner);
        for (int j = 0; j < 2 && j < ppn_model_sim_publish(c, dst, port, PublishCount); j++) begin
          int tick = ppn_model_sim_publish(c, dst, port, PublishTick + PublishNext * j);
          if (tick == ppn_model_msg(mode, index, MsgDelivery) || tick == ppn_model_msg(mode, partner, MsgDelivery))
            published = 1;
        end
        if (!published)
          fail($sformatf("%s: the model loses both copies of %s in cycle %0d under a single %s fault at %s", label,
                         msg_text(mode, index), c, fault_kind_name(kind), res_name(res)));
      end
    end
  endfunction

  // mid-cycle TILE_STAT against the last model run: the TT stop of every tile, and the mode of every tile that runs
  function automatic int check_modes(int first, int last, string label);
    int bad = 0;
    for (int c = first; c <= last && c < ReplicaPlanCycles; c++)
      for (int t = 0; t < N; t++) begin
        int stopped = ppn_model_sim_tile(c, t, TileStopped);
        int silent = ppn_model_sim_tile(c, t, TileCutOff) || ppn_model_sim_tile(c, t, TileFailSilent);
        int mode = ppn_model_sim_tile(c, t, TileMode);
        if (replica_mode_seen[c][t] < 0) begin
          fail($sformatf("%s: TILE_STAT of tile %0d not sampled in cycle %0d", label, t, c));
          bad++;
        end else if (replica_stop_seen[c][t] != stopped || (!stopped && !silent && replica_mode_seen[c][t] != mode)) begin
          fail($sformatf("%s: tile %0d in cycle %0d shows mode %0d, TT stop %0d; the model gives mode %0d, stop %0d",
                         label, t, c, replica_mode_seen[c][t], replica_stop_seen[c][t], mode, stopped));
          bad++;
        end
      end
    return bad;
  endfunction

  function automatic string pubs_text(replica_row_t row);
    return $sformatf(
        "cycles %0d-%0d: %0d pairs, %0d from copy A, %0d from copy B, %0d lost, %0d unpaired, %0d counted only, %0d failures",
        row.first_cycle, row.last_cycle, row.pairs, row.from_a, row.from_b, row.lost, row.singles, row.unread,
        row.failures);
  endfunction

  // per cycle from first_cycle: pairs published from copy A, from copy B, lost, and unpaired messages published
  function automatic string cycles_text(replica_row_t row);
    return $sformatf("A/B/lost/unpaired by cycle from %0d: %s", row.first_cycle, row.per_cycle);
  endfunction

  function automatic string row_text(replica_row_t row);
    return $sformatf("%s %0d %0d %0d %0d %0d %0d %0d %0d %0d %s", sweep_row_text(row.base), row.first_cycle,
                     row.last_cycle, row.pairs, row.from_a, row.from_b, row.lost, row.singles, row.failures, row.unread,
                     row.per_cycle);
  endfunction

  function automatic bit row_parse(string line, output replica_row_t row);
    sweep_row_t base;
    string word;
    int skip;
    int fields;
    if (!sweep_row_parse(line, base)) return 0;
    row.base = base;
    fields = $sscanf(line,
        "%s %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %s",
        word, skip, skip, skip, skip, skip, skip, skip, skip, skip, skip, skip, skip, skip, skip, skip, skip, skip, skip,
        skip, skip, skip, skip, skip, skip, skip, skip, row.first_cycle, row.last_cycle, row.pairs, row.from_a,
        row.from_b, row.lost, row.singles, row.failures, row.unread, row.per_cycle);
    return fields == 37;
  endfunction

  // one fault: a NoC reset, the image, the fault from tick 0 of SweepFaultCycle, and the checks against the model
  task automatic replica_run(input string path, input int run, input bit first, output replica_row_t result);
    tb_image image;
    diag_view_t view;
    sweep_row_t row;
    model_diag_t expected;
    model_fault_t model;
    longint fault_time;
    longint stop_time;
    longint end_cycle;
    logic [31:0] last_group = '0;
    int watch_last = SweepFaultCycle + ReplicaMinCycles - 1;
    string label;
    bit named = 0;

    row.run = run;
    row.kind = sweep_kind(run % FaultKinds);
    row.res = resources[run/FaultKinds];
    row.detect = -1;
    row.records = -1;
    row.local_cycle = -1;
    row.local_kind = EvalNone;
    row.named = -1;
    row.named_class = -1;
    row.group_count = 0;
    for (int i = 0; i < GroupLimit; i++) row.group[i] = -1;
    row.fenced = 0;
    row.changed = 0;
    row.model_linked = 0;
    row.model_detect = -1;
    row.model_records = -1;
    row.model_local_cycle = -1;
    row.model_local_kind = EvalNone;
    row.model_named = -1;
    row.model_class = -1;
    row.model_group_count = 0;
    for (int i = 0; i < GroupLimit; i++) row.model_group[i] = -1;
    result.first_cycle = ReplicaFirstCycle;
    result.last_cycle = -1;
    result.pairs = 0;
    result.from_a = 0;
    result.from_b = 0;
    result.lost = 0;
    result.singles = 0;
    result.failures = 0;
    result.unread = 0;
    result.per_cycle = "-";
    label = $sformatf("run %0d (%s at %s)", run, fault_kind_name(row.kind), res_name(row.res));
    result.base = row;

    // every run writes version 0 of each TX buffer, the words the model's fault simulation is given
    arm_watchdog(400000);
    scoreboard.clear_versions();
    fault_bring_up(path, first, image);
    if (image == null) return;
    arm_watchdog(longint'(SweepFaultCycle + SweepCycles + 4) * image.cycle_len + 40000);
    void'(watch_buffers());

    // the model's prediction, and the mode of every cycle for the read plan
    if (model_fault(row.kind, row.res, SweepFaultCycle, SweepCycles, image, model) != 0)
      fail($sformatf("%s: the model's fault simulation refused the run", label));
    else begin
      row.model_linked = 1;
      row.model_detect = (model.detect >= 0) ? model.detect - SweepFaultCycle : -1;
      row.model_records = (model.records >= 0) ? model.records - SweepFaultCycle : -1;
      row.model_local_cycle = (model.local_cycle >= 0) ? model.local_cycle - SweepFaultCycle : -1;
      row.model_local_kind = model.local_kind;
      row.model_named = model.named;
      row.model_class = model.named_class;
      row.model_group_count = model.group_count;
      for (int i = 0; i < GroupLimit; i++) row.model_group[i] = model.group[i];
    end
    for (int c = 0; c < ReplicaPlanCycles; c++)
      mode_plan[c] = (c < SweepFaultCycle + SweepCycles) ? ppn_model_sim_mode(c) : mode_plan[c-1];
    watch_start(ReplicaFirstCycle, SweepFaultCycle + SweepCycles + 1);

    fail_watch_start();
    fault_time = scoreboard.timeline.cycle_start(SweepFaultCycle);
    wait_until_now(fault_time - 4);
    fault_inject(row.kind, row.res, edge_of_now(fault_time));

    // every evaluation against the model, up to the name and at least one cycle past it
    for (int cycle = SweepFaultCycle; cycle < SweepFaultCycle + SweepCycles && cycle <= watch_last; cycle++) begin
      string diff;
      wait_until_now(poll_time(cycle));
      diag_read(view);
      if (row.model_linked) begin
        model_diag_at(cycle, expected);
        diff = model_diag_diff(expected, view.named, view.group, view.fenced, log_entries);
        if (diff != "") fail($sformatf("%s: cycle %0d:%s", label, cycle, diff));
      end
      if (view.records != 0 && row.records < 0) row.records = cycle - SweepFaultCycle;
      if (!named && view.named[31]) begin
        named = 1;
        row.local_kind = EvalNamed;
        row.local_cycle = cycle - SweepFaultCycle;
        row.named = int'(view.named[6:0]);
        row.named_class = int'(view.named[10:8]);
        if (cycle + 1 > watch_last) watch_last = cycle + 1;
      end else if (!named && view.group[31]) begin
        if (row.local_kind != EvalGroup || view.group != last_group) begin
          row.local_kind = EvalGroup;
          row.local_cycle = cycle - SweepFaultCycle;
          row.group_count = group_count_of(view.group);
          for (int i = 0; i < GroupLimit; i++) row.group[i] = (i < row.group_count) ? group_member(view.group, i) : -1;
        end
        last_group = view.group;
      end
    end

    stop_time = scoreboard.now_of(noc_cycle) + NetTickLead + 4;
    end_cycle = scoreboard.timeline.cycle_at(stop_time);
    fault_end_at(edge_of_now(stop_time));
    wait_until_now(stop_time + 2);
    fail_watch = 0;
    row.changed = fault_flits_changed(row.res, row.kind);
    ni_driver_summary(row.res, row.kind);
    fault_release();
    watch_stop(stop_time);

    if (fail_first_edge >= 0) begin
      longint cycle = cycle_of_edge(fail_first_edge);
      if (fail_first_edge < edge_of_now(fault_time)) fail($sformatf("%s: monitor failure in cycle %0d, before the fault", label, cycle));
      row.detect = int'(cycle - SweepFaultCycle);
    end
    if (row.local_kind == EvalNamed) begin
      if (view.fenced[row.named]) row.fenced = 1;
      else if (log_has(LogClassRefused, row.named)) row.fenced = 2;
      else fail($sformatf("%s: %s named but neither fenced nor refused (log: %s)", label, res_name(row.named), log_text()));
    end
    if (row.changed == 0) note($sformatf("%s: the fault changed no flit", label));
    if (row.model_linked && !sweep_model_agrees(row)) fail($sformatf("%s: design and model differ: %s", label,
                                                                       sweep_row_summary(row)));

    // the model's run with the same end holds the cycles after the fault too
    sweep_error_counters(row, image, stop_time);
    result.base = row;
    result.last_cycle = int'(end_cycle) - 1;
    check_reads(result.first_cycle, result.last_cycle, int'(end_cycle) + 2, label, result);
    check_guarantee(row.kind, row.res, SweepFaultCycle, result.last_cycle, label);
    result.failures += check_modes(result.first_cycle, result.last_cycle, label);
  endtask

  // exact, in a group, other; as fault_sweep counts them
  function automatic void table_print(string name, replica_row_t rows[$], int expected_runs, bit check_targets);
    int total = rows.size();
    int detected_in = 0;
    int exact = 0;
    int rest_bad = 0;
    int model_bad = 0;
    int pub_bad = 0;
    int count[FaultKinds][3];
    int detect_in[FaultKinds][3];
    int exact_in[FaultKinds][3];
    int group_in[FaultKinds][3];
    int pairs[FaultKinds][3];
    int from_b[FaultKinds][3];
    int lost[FaultKinds][3];

    foreach (count[k, s]) begin
      count[k][s] = 0;
      detect_in[k][s] = 0;
      exact_in[k][s] = 0;
      group_in[k][s] = 0;
      pairs[k][s] = 0;
      from_b[k][s] = 0;
      lost[k][s] = 0;
    end
    $display("REPLICA SWEEP: %-9s %-14s %9s %5s %-44s %s", "fault", "resource", "detected", "named", "localization",
             "published copies");
    foreach (rows[i]) begin
      replica_row_t row = rows[i];
      int k = row.base.kind - FaultDrop;
      int s = res_type(row.base.res);
      int first = first_detect(row.base);
      int outcome = sweep_outcome(row.base);
      string named = (row.base.local_kind == EvalNamed) ? $sformatf("%0d", row.base.local_cycle + 1) : "-";
      $display("REPLICA SWEEP: %-9s %-14s %9s %5s %-44s %s", fault_kind_name(row.base.kind), res_name(row.base.res),
               (first < 0) ? "never" : $sformatf("%0d", first + 1), named,
               local_text(row.base.local_kind, row.base.local_cycle, row.base.named, row.base.named_class,
                          row.base.group_count, row.base.group), pubs_text(row));
      $display("REPLICA SWEEP: %-9s %-14s %s", "", "", cycles_text(row));
      count[k][s]++;
      pairs[k][s] += row.pairs;
      from_b[k][s] += row.from_b;
      lost[k][s] += row.lost;
      if (first >= 0 && first + 1 <= DetectTarget) begin
        detected_in++;
        detect_in[k][s]++;
      end
      if (outcome == OutcomeExact) begin
        exact++;
        exact_in[k][s]++;
      end else if (outcome == OutcomeGroup) group_in[k][s]++;
      else rest_bad++;
      if (!sweep_model_agrees(row.base)) model_bad++;
      if (row.failures != 0 || row.last_cycle < SweepFaultCycle) pub_bad++;
    end
    $display("REPLICA SWEEP: %-9s %-7s %5s %7s %6s %6s %8s %8s %6s", "kind", "site", "runs", "in 2", "exact", "group",
             "pairs", "from B", "lost");
    for (int k = 0; k < FaultKinds; k++)
      for (int s = 1; s < 3; s++)
        $display("REPLICA SWEEP: %-9s %-7s %5d %7d %6d %6d %8d %8d %6d", fault_kind_name(sweep_kind(k)), res_type_name(s),
                 count[k][s], detect_in[k][s], exact_in[k][s], group_in[k][s], pairs[k][s], from_b[k][s], lost[k][s]);
    if (!check_targets) return;

    $display("REPLICA SWEEP TARGET: %s: detected within %0d cycles: %0d of %0d, localized exactly within %0d: %0d",
             name, DetectTarget, detected_in, total, LocalTarget, exact);
    $display("REPLICA SWEEP TARGET: %s: %0d runs differ from the model, %0d with publication or mode failures", name,
             model_bad, pub_bad);
    if (total != expected_runs) fail($sformatf("%0d sweep rows, %0d expected", total, expected_runs));
    if (100 * detected_in < 99 * total) fail("fewer than 99% of the faults detected within two cycles");
    if (100 * exact < 90 * total) fail("fewer than 90% of the faults localized exactly within eight cycles");
    if (rest_bad != 0) fail($sformatf("%0d faults neither localized exactly nor left in a group", rest_bad));
    if (model_bad != 0) fail($sformatf("%0d runs differ from the model or were not compared", model_bad));
    if (pub_bad != 0) fail($sformatf("%0d runs with publication or mode failures", pub_bad));
  endfunction

  // the image's sweep set and run list, as every shard and the table compute it
  task automatic sweep_prepare(string path, bit subset, output bit ok);
    int status = ppn_model_load(path);
    ok = 0;
    if (status != 0) begin
      fail($sformatf("%s: model refused it (%0d: %s)", path, status, ppn_model_error()));
      return;
    end
    sweep_set();
    sweep_runs(subset);
    if (resources.size() == 0) begin
      fail($sformatf("%s has no replicated message in mode 0", path));
      return;
    end
    note($sformatf("%s: %0d resources on the routes of the pairs of mode 0, %0d marked RX buffers, %0d runs", path,
                   resources.size(), watch_buffers(), runs.size()));
    ok = 1;
  endtask

  // replica_sweep and replica_sweep_ci: the runs of +SHARD=i of +SHARDS=n, or +SWEEP_ONLY=<run>
  task automatic sweep(string name, bit subset);
    string path = case_path("IMAGE", "replica.txt");
    string out_path = "";
    replica_row_t rows[$];
    int shard = 0;
    int shards = 1;
    int only = -1;
    int fd = 0;
    bit first = 1;
    bit ok;

    void'($value$plusargs("SHARD=%d", shard));
    void'($value$plusargs("SHARDS=%d", shards));
    void'($value$plusargs("SWEEP_ONLY=%d", only));
    void'($value$plusargs("SWEEP_OUT=%s", out_path));
    if (shards < 1 || shard < 0 || shard >= shards) begin
      fail($sformatf("shard %0d of %0d", shard, shards));
      return;
    end
    if (!$test$plusargs("ERROR_LIMIT=")) error_limit = 1 << 30;
    sweep_prepare(path, subset, ok);
    if (!ok) return;
    if (out_path != "") begin
      fd = $fopen(out_path, "w");
      if (fd == 0) begin
        fail($sformatf("cannot write %s", out_path));
        return;
      end
      $fdisplay(fd, "# %s shard %0d of %0d, seed %0d, image %s", name, shard, shards, seed, path);
      $fflush(fd);
    end
    for (int i = shard; i < runs.size(); i += shards) begin
      replica_row_t row;
      if (only >= 0 && runs[i] != only) continue;
      replica_run(path, runs[i], first, row);
      first = 0;
      rows.push_back(row);
      $display("REPLICA %s; %s; %s", sweep_row_summary(row.base), pubs_text(row), cycles_text(row));
      if (fd != 0) begin
        $fdisplay(fd, "%s", row_text(row));
        $fflush(fd);
      end
    end
    if (fd != 0) $fclose(fd);
    table_print(name, rows, runs.size(), shards == 1 && only < 0);
    if (shards > 1 || only >= 0) note($sformatf("partial sweep: %s_table checks the targets over all shards", name));
  endtask

  // <name>_table: the shard files <name>.shard<i>.txt in +SWEEP_DIR
  task automatic sweep_table(string name, bit subset);
    string dir = "";
    int shards = 0;
    replica_row_t by_run[int];
    replica_row_t rows[$];
    bit ok;

    if (!$value$plusargs("SWEEP_DIR=%s", dir) || !$value$plusargs("SHARDS=%d", shards)) begin
      fail($sformatf("%s_table needs +SWEEP_DIR=<dir> and +SHARDS=<n>", name));
      return;
    end
    if (!$test$plusargs("ERROR_LIMIT=")) error_limit = 1 << 30;
    sweep_prepare(case_path("IMAGE", "replica.txt"), subset, ok);
    if (!ok) return;
    for (int i = 0; i < shards; i++) begin
      string file = $sformatf("%s/%s.shard%0d.txt", dir, name, i);
      int fd = $fopen(file, "r");
      string line;
      if (fd == 0) begin
        fail($sformatf("cannot read %s", file));
        continue;
      end
      while ($fgets(line, fd) != 0) begin
        replica_row_t row;
        if (line.len() == 0 || line[0] == "#" || line == "\n") continue;
        if (!row_parse(line, row)) fail($sformatf("%s: unreadable line %s", file, line));
        else if (!in_runs(row.base.run)) fail($sformatf("%s: run %0d is not in the sweep", file, row.base.run));
        else if (by_run.exists(row.base.run)) fail($sformatf("%s: run %0d appears twice", file, row.base.run));
        else by_run[row.base.run] = row;
      end
      $fclose(fd);
    end
    foreach (runs[i]) begin
      if (!by_run.exists(runs[i]))
        fail($sformatf("run %0d (%s at %s) has no row", runs[i], fault_kind_name(sweep_kind(runs[i] % FaultKinds)),
                       res_name(resources[runs[i]/FaultKinds])));
      else rows.push_back(by_run[runs[i]]);
    end
    table_print(name, rows, runs.size(), 1);
  endtask
endclass

tb_replica_sweep_tests replica = new();

// replica_detour: a FENCE_SET of corner link 0->1 raises its fault event, the detour mode sends tile 0's replicated
// messages once, and every cycle publishes each of them on the model's tick
task automatic test_replica_detour();
  tb_image image;
  tb_image other;
  replica_row_t counts;
  logic [MaxRes-1:0] fenced;
  logic [31:0] log[$];
  string path = case_path("IMAGE", "replica.txt");
  int link = link_res_id(Cfg, 0, PortEast);
  int detour;
  int detour_cycles = 0;
  int last = DetourFenceCycle + DetourCheckCycles;
  int singles[$];
  bit err;

  arm_watchdog(600000);
  agree_bring_up(path, "", image, other);
  if (image == null) return;
  arm_watchdog(longint'(last + 4) * image.cycle_len + 300000);
  fault_event(link, DetourCode);
  void'(replica.watch_buffers());

  // The detour mode and its messages from tile 0 into buffers that mode 0 marks: each must be unpaired, with both
  // its buffers unmarked there, and be the partner of a mode 0 pair over the fenced link.
  detour = image.next_mode[0][DetourCode];
  if (detour == 0) begin
    fail($sformatf("%s: context 0x%02h keeps mode 0", path, DetourCode));
    return;
  end
  for (int index = 0; index < ppn_model_msg_count(detour); index++) begin
    int dst = ppn_model_msg(detour, index, MsgDst);
    int port = ppn_model_msg(detour, index, MsgPort);
    int tx_marks = ppn_model_pairs(detour, 0, PairsTx);
    int rx_marks = ppn_model_pairs(detour, dst, PairsRx);
    if (ppn_model_msg(detour, index, MsgSrc) != 0 || ppn_model_msg(detour, index, MsgKind) != KindData ||
        port >= MsgBufs || !replica.watched[dst*MsgBufs+port])
      continue;
    if (ppn_model_msg(detour, index, MsgPaired) != 0 || tx_marks[port] || rx_marks[port])
      fail($sformatf("%s: mode %0d pairs %s or marks its buffers (tx 0x%04h, rx 0x%04h)", path, detour,
                     replica.msg_text(detour, index), tx_marks, rx_marks));
    singles.push_back(index);
  end
  if (singles.size() == 0) begin
    fail($sformatf("%s: mode %0d sends no message from tile 0 into a buffer that mode 0 marks", path, detour));
    return;
  end
  foreach (singles[i])
    note($sformatf("%s: %s unpaired in mode %0d", path, replica.msg_text(detour, singles[i]), detour));
  if (current_cycle() >= DetourFenceCycle) begin
    fail($sformatf("cycle %0d reached before the fence could be planned", current_cycle()));
    return;
  end

  // Reads from cycle 1 on, planned for mode 0 up to the fence's cycle and the detour mode after it. The model's
  // run of the fence must give the same modes.
  for (int c = 0; c < ReplicaPlanCycles; c++) replica.mode_plan[c] = (c <= DetourFenceCycle) ? 0 : detour;
  for (int t = 0; t < N; t++) replica_heads[t].delete();
  replica_heads_on = 1;
  replica.watch_start(ReplicaFirstCycle, last);

  wait_until_now(tick_now(DetourFenceCycle, DetourFenceTick));
  apb.apb_write(RegFenceSet, link, err);
  if (err) begin
    fail($sformatf("FENCE_SET of %s refused", res_name(link)));
    replica.watch_stop(0);
    return;
  end
  add_action(ActionFenceSet, link, scoreboard.now_of(noc_cycle));
  if (current_cycle() != DetourFenceCycle) fail($sformatf("the fence landed in cycle %0d", current_cycle()));
  read_fenced(fenced);
  pop_fault_log(log);
  if (fenced != (80'b1 << link)) fail($sformatf("FENCED 0x%020h, only %s expected", fenced, res_name(link)));
  if (!log_holds(log, LogClassManual, link))
    fail($sformatf("FAULT_LOG holds no manual fence of %s: %s", res_name(link), log_list(log)));

  wait_until_now(tick_now(last + 1, 20));
  replica.watch_stop(tick_now(last + 1, 0));
  replica_heads_on = 0;
  if (!agree_sim(image, last + 2)) return;
  for (int c = DetourFenceCycle + 1; c <= last; c++) if (ppn_model_sim_mode(c) == detour) detour_cycles++;
  if (detour_cycles != last - DetourFenceCycle)
    fail($sformatf("the model runs mode %0d in %0d of cycles %0d to %0d", detour, detour_cycles, DetourFenceCycle + 1,
                   last));

  // publications and modes against the model's run
  counts.first_cycle = ReplicaFirstCycle;
  counts.last_cycle = last;
  counts.pairs = 0;
  counts.from_a = 0;
  counts.from_b = 0;
  counts.lost = 0;
  counts.singles = 0;
  counts.failures = 0;
  counts.unread = 0;
  counts.per_cycle = "-";
  replica.check_reads(ReplicaFirstCycle, last, last + 2, "replica_detour", counts);
  counts.failures += replica.check_modes(ReplicaFirstCycle, last, "replica_detour");

  // each message once per detour cycle, in the model and on the eject link, on its tick and with copy clear
  for (int c = DetourFenceCycle + 1; c <= last; c++) begin
    if (ppn_model_sim_mode(c) != detour) continue;
    foreach (singles[i]) begin
      int index = singles[i];
      int dst = ppn_model_msg(detour, index, MsgDst);
      int port = ppn_model_msg(detour, index, MsgPort);
      int delivery = ppn_model_msg(detour, index, MsgDelivery);
      int count = ppn_model_sim_publish(c, dst, port, PublishCount);
      int seen = 0;
      longint due = tick_now(c, ppn_model_msg(detour, index, MsgInstant) + TxDelay +
                               TicksPerRouter * ppn_model_msg(detour, index, MsgRouters) - 1);
      if (count != 1 || ppn_model_sim_publish(c, dst, port, PublishPaired) != 0 ||
          ppn_model_sim_publish(c, dst, port, PublishTick) != delivery)
        fail($sformatf("cycle %0d: the model publishes %0d messages into rx %0d.%0d (paired %0d, tick %0d), one unpaired on tick %0d expected",
                       c, count, dst, port, ppn_model_sim_publish(c, dst, port, PublishPaired),
                       ppn_model_sim_publish(c, dst, port, PublishTick), delivery));
      foreach (replica_heads[dst][k]) begin
        replica_head_t head = replica_heads[dst][k];
        longint at = scoreboard.now_of(head.at_edge) + NetTickLead;
        if (int'(head.head.src) != 0 || int'(head.head.port) != port || scoreboard.timeline.cycle_at(at) != c) continue;
        seen++;
        if (at != due || head.head.copy || int'(head.head.mode) != detour)
          fail($sformatf("cycle %0d: head 0x%016h at %0d, copy 0 of mode %0d on %0d expected", c, head.head, at, detour,
                         due));
      end
      if (seen != 1)
        fail($sformatf("cycle %0d: %0d messages 0->%0d port %0d on the eject link, one expected", c, seen, dst, port));
    end
  end
  note($sformatf("mode %0d in %0d cycles; %s; %s", detour, detour_cycles, replica.pubs_text(counts),
                 replica.cycles_text(counts)));
  if (counts.singles != detour_cycles * singles.size() || counts.lost != 0)
    fail($sformatf("%0d unpaired publications and %0d lost, %0d and none expected", counts.singles, counts.lost,
                   detour_cycles * singles.size()));
  agree_health(16'h0000);
endtask

task automatic test_replica_sweep();
  replica.sweep("replica_sweep", 0);
endtask

task automatic test_replica_sweep_table();
  replica.sweep_table("replica_sweep", 0);
endtask

task automatic test_replica_sweep_ci();
  replica.sweep("replica_sweep_ci", 1);
endtask

task automatic test_replica_sweep_ci_table();
  replica.sweep_table("replica_sweep_ci", 1);
endtask

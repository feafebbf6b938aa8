// eject-link and RX-read monitor

// a TT message on a tile's eject link, timed in testbench edges
typedef struct {
  ppn_head_t   head;
  logic [63:0] payload   [8];
  int          words_seen;
  longint      head_edge;
  longint      tail_edge;
  logic [63:0] tail_data;
  bit          good;
} eject_msg_t;

// a read at a tile port from its AR to its last R beat
typedef struct {
  logic [AxiIdW-1:0]   id;
  logic [AxiAddrW-1:0] addr;
  logic [1:0]          burst;
  int                  beats;
  longint              ar_edge;
  logic [63:0]         data    [16];
  logic [1:0]          worst;
  int                  received;
} eject_read_t;

// the NI publishes a message this many ticks after its tail was on the eject link
localparam int EjectPublishLead = RxDelay + 1;

bit          eject_checks_on;
eject_msg_t  eject_log          [N]         [$];
bit          eject_in_message         [N];
eject_msg_t  eject_current      [N];
longint      eject_last_edge    [N];
longint      eject_pub_edge     [N][MsgBufs][$];
int          eject_pub_entry    [N][MsgBufs][$];
eject_read_t eject_reads_open   [N]         [$];

// testbench edge count minus global time, taken from the sync messages
longint      eject_offset;
bit          eject_offset_known;
int          eject_syncs;

// what the read checks covered
int          eject_reads_checked;
int          eject_reads_empty;
int          eject_reads_other;
longint      eject_covered      [N][MsgBufs];
int          eject_lead_max;
int          eject_lag_min;

initial begin
  eject_checks_on = 0;
  eject_offset_known = 0;
  eject_syncs = 0;
  eject_reads_checked = 0;
  eject_reads_empty = 0;
  eject_reads_other = 0;
  eject_lead_max = -1000000;
  eject_lag_min = 1000000;
end

function automatic longint eject_now(longint edge_count);
  return edge_count - eject_offset;
endfunction

function automatic void eject_clear(int t);
  eject_log[t].delete();
  eject_in_message[t] = 0;
  eject_reads_open[t].delete();
  for (int p = 0; p < MsgBufs; p++) begin
    eject_pub_edge[t][p].delete();
    eject_pub_entry[t][p].delete();
    eject_covered[t][p] = 0;
  end
  if (t == 0) eject_offset_known = 0;
endfunction

// a sync's word 0 is the master's now on its injection tick, so its head gives the edge count of a known tick;
// syncs are judged only where the checks are on, since fault tests delay and damage them on purpose
function automatic void eject_calibrate(int t, eject_msg_t msg);
  longint head_now = longint'(msg.payload[0]) + TxDelay + TicksPerRouter * (int'(msg.head.hops) + 1) - 1;
  longint offset = msg.head_edge - head_now;
  eject_syncs++;
  if (!eject_offset_known) begin
    eject_offset = offset;
    eject_offset_known = 1;
  end else if (offset != eject_offset && eject_checks_on)
    fail($sformatf(
         "eject %0d: sync (hops %0d, startup %0d) puts the edge count %0d ticks from global time, earlier syncs %0d",
         t,
         msg.head.hops,
         msg.head.startup,
         offset,
         eject_offset
         ));
endfunction

function automatic void eject_tail(int t);
  eject_msg_t msg = eject_current[t];
  ppn_head_t crc_head = msg.head;
  int port = int'(msg.head.port);

  eject_in_message[t] = 0;
  crc_head.route = '0;
  ppn_model_crc_reset();
  ppn_model_crc_word(crc_head);
  for (int k = 0; k < msg.words_seen && k < 8; k++) ppn_model_crc_word(msg.payload[k]);
  msg.good = msg.good && msg.words_seen == int'(msg.head.words) && msg.head.dst == 4'(t) &&
      msg.tail_data == 64'(unsigned'(ppn_model_crc_final()));
  eject_log[t].push_back(msg);

  if (!msg.good) begin
    if (eject_checks_on)
      fail($sformatf("eject %0d: TT message from tile %0d port %0d with a bad CRC, length or destination", t,
                     msg.head.src, port));
    return;
  end
  if (msg.head.kind == KindSync) eject_calibrate(t, msg);
  if (msg.head.kind == KindData && port < MsgBufs) begin
    eject_pub_edge[t][port].push_back(msg.tail_edge + EjectPublishLead);
    eject_pub_entry[t][port].push_back(eject_log[t].size() - 1);
  end
endfunction

function automatic void eject_flit(int t, ppn_flit_t flit, longint edge_count);
  if (flit.valid !== 1'b1 || flit.cls != ClassTt) return;
  if (eject_in_message[t] && edge_count != eject_last_edge[t] + 1 && eject_checks_on)
    fail($sformatf("eject %0d: TT message from tile %0d paused for %0d ticks", t, eject_current[t].head.src,
                   edge_count - eject_last_edge[t] - 1));
  eject_last_edge[t] = edge_count;
  if (flit.head) begin
    if (eject_in_message[t] && eject_checks_on)
      fail($sformatf("eject %0d: head before the tail of the message from tile %0d", t, eject_current[t].head.src));
    eject_current[t].words_seen = 0;
    eject_current[t].head = flit.data;
    eject_current[t].head_edge = edge_count;
    eject_current[t].good = !flit.poison && !flit.tail;
    eject_in_message[t] = 1;
    return;
  end
  if (!eject_in_message[t]) begin
    if (eject_checks_on) fail($sformatf("eject %0d: TT flit outside a message", t));
    return;
  end
  if (flit.poison) eject_current[t].good = 0;
  if (!flit.tail) begin
    if (eject_current[t].words_seen < 8) eject_current[t].payload[eject_current[t].words_seen] = flit.data;
    eject_current[t].words_seen++;
    return;
  end
  eject_current[t].tail_edge = edge_count;
  eject_current[t].tail_data = flit.data;
  eject_tail(t);
endfunction

// index of the last publication into a buffer at or before an edge, -1 for none
function automatic int eject_pub_before(int t, int port, longint edge_count);
  int low = 0;
  int high = eject_pub_edge[t][port].size();
  while (low < high) begin
    int middle = (low + high) / 2;
    if (eject_pub_edge[t][port][middle] <= edge_count) low = middle + 1;
    else high = middle;
  end
  return low - 1;
endfunction

// the scheduled buffered message that a stamp names, by the latency formula
function automatic bit eject_formula_match(int t, int port, int src, longint stamp, output longint cycle);
  tb_timeline timeline = scoreboard.timeline;
  cycle = timeline.cycle_at(stamp - spec_latency(2, 3));
  for (longint c = cycle; c >= 0 && c >= cycle - 1; c--) begin
    tb_image image = timeline.image_of(c);
    int mode = timeline.mode_of(c);
    longint start = timeline.cycle_start(c);
    foreach (image.msgs[mode][i]) begin
      tb_msg_t msg = image.msgs[mode][i];
      if (tb_image::is_buffered(msg) && msg.dst == t && msg.port == port && msg.src == src &&
          start + msg.instant + spec_latency(msg.routers, msg.words + 2) == stamp) begin
        cycle = c;
        return 1;
      end
    end
  end
  return 0;
endfunction

function automatic void eject_check_read(int t, eject_read_t rd, longint end_edge);
  string where;
  logic [63:0] status;
  longint stamp_edge;
  longint cycle;
  int port;
  int shown;
  int latest;
  int entry;
  eject_msg_t msg;

  port = (int'(rd.addr) - int'(AxiRxBuf)) / int'(AxiRxStride);
  if (rd.addr < AxiRxBuf || port >= MsgBufs || rd.addr != rx_buf_addr(port) || rd.beats != RxWords ||
      rd.burst != AxiBurstIncr || rd.worst != AxiRespOkay || scoreboard.timeline == null || !eject_offset_known) begin
    eject_reads_other++;
    return;
  end
  where = $sformatf("rx %0d.%0d read from edge %0d", t, port, rd.ar_edge);
  status = rd.data[8];
  latest = eject_pub_before(t, port, rd.ar_edge);

  // a publication due before the AR was accepted must show
  if (!status[0]) begin
    eject_reads_empty++;
    if (latest >= 0)
      fail($sformatf("%s: valid clear, but a tail seen at now %0d was due for publication at %0d", where,
                     eject_now(eject_pub_edge[t][port][latest] - EjectPublishLead),
                     eject_now(eject_pub_edge[t][port][latest])));
    return;
  end

  // the stamp is the monitored tail plus the receive delay
  stamp_edge = longint'(rd.data[9]) + eject_offset;
  shown = eject_pub_before(t, port, stamp_edge);
  if (shown < 0 || eject_pub_edge[t][port][shown] != stamp_edge) begin
    fail($sformatf("%s: arrival %0d is no monitored tail plus %0d (the last tail before it was at now %0d)", where,
                   rd.data[9], EjectPublishLead,
                   shown < 0 ? -1 : eject_now(eject_pub_edge[t][port][shown] - EjectPublishLead)));
    return;
  end
  entry = eject_pub_entry[t][port][shown];
  msg = eject_log[t][entry];
  eject_reads_checked++;
  if (status[23:20] != msg.head.src || status[15:8] != msg.head.seq || status[18:16] != msg.head.mode ||
      status[7:4] != msg.head.words)
    fail($sformatf("%s: status 0x%016h, but the ejected head 0x%016h", where, status, msg.head));
  for (int k = 0; k < int'(msg.head.words); k++)
    if (rd.data[k] != msg.payload[k])
      fail($sformatf("%s: word %0d is 0x%016h, 0x%016h was ejected", where, k, rd.data[k], msg.payload[k]));

  // and the formula's delivery tick
  if (!eject_formula_match(t, port, int'(msg.head.src), longint'(rd.data[9]), cycle))
    fail($sformatf("%s: arrival %0d from tile %0d is no scheduled instant plus the formula's latency", where,
                   rd.data[9], msg.head.src));
  else if (msg.head.seq != cycle[7:0])
    fail($sformatf("%s: ejected seq %0d in cycle %0d", where, msg.head.seq, cycle));

  // one publication per monitored tail since reset
  if (longint'(status[63:32]) != shown + 1)
    fail($sformatf("%s: publish counter %0d, %0d tails into this buffer published by %0d", where, status[63:32],
                   shown + 1, rd.data[9]));
  if (shown + 1 > eject_covered[t][port]) eject_covered[t][port] = shown + 1;

  // no publication later than its stamp, none before it
  if (latest > shown)
    fail($sformatf(
         "%s: shows arrival %0d, but the message due at %0d was not published when the AR was accepted at %0d",
         where,
         rd.data[9],
         eject_now(eject_pub_edge[t][port][latest]),
         eject_now(rd.ar_edge)
         ));
  if (stamp_edge > end_edge)
    fail($sformatf("%s: arrival %0d is after the last beat at %0d", where, rd.data[9], eject_now(end_edge)));

  // bounds on the time from the AR to the copy the read returns
  if (int'(stamp_edge - rd.ar_edge) > eject_lead_max) eject_lead_max = int'(stamp_edge - rd.ar_edge);
  if (shown + 1 < eject_pub_edge[t][port].size() && eject_pub_edge[t][port][shown+1] <= end_edge &&
      int'(eject_pub_edge[t][port][shown+1] - rd.ar_edge) < eject_lag_min)
    eject_lag_min = int'(eject_pub_edge[t][port][shown+1] - rd.ar_edge);
endfunction

function automatic void eject_r_beat(int t, logic [AxiIdW-1:0] id, logic [63:0] data, logic [1:0] resp, bit last,
                                     longint edge_count);
  int found[$] = eject_reads_open[t].find_first_index(r) with (r.id == id);
  int index;
  if (found.size() == 0) begin
    if (eject_checks_on) fail($sformatf("tile %0d: R beat with ID %0d and no open read", t, id));
    return;
  end
  index = found[0];
  if (eject_reads_open[t][index].received < 16)
    eject_reads_open[t][index].data[eject_reads_open[t][index].received] = data;
  eject_reads_open[t][index].received++;
  if (resp > eject_reads_open[t][index].worst) eject_reads_open[t][index].worst = resp;
  if (!last) return;
  if (eject_checks_on) eject_check_read(t, eject_reads_open[t][index], edge_count);
  eject_reads_open[t].delete(index);
endfunction

for (genvar t = 0; t < N; t++) begin : gen_eject_mon
  always @(posedge clk_noc) begin
    if (rst_noc_n !== 1'b1) eject_clear(t);
    else eject_flit(t, router_out_seen[t][PortLocal], noc_cycle);
  end

  always @(posedge aclk[t]) begin
    if (aresetn[t] !== 1'b1 || rst_noc_n !== 1'b1) eject_reads_open[t].delete();
    else begin
      if (axi_req[t].r_ready && axi_rsp[t].r_valid)
        eject_r_beat(t, axi_rsp[t].r_id, axi_rsp[t].r_data, axi_rsp[t].r_resp, axi_rsp[t].r_last, noc_cycle);
      if (axi_req[t].ar_valid && axi_rsp[t].ar_ready) begin
        eject_read_t rd;
        rd.received = 0;
        rd.worst = AxiRespOkay;
        rd.id = axi_req[t].ar.id;
        rd.addr = axi_req[t].ar.addr;
        rd.burst = axi_req[t].ar.burst;
        rd.beats = int'(axi_req[t].ar.len) + 1;
        rd.ar_edge = noc_cycle;
        eject_reads_open[t].push_back(rd);
      end
    end
  end
end

// every scheduled message of the whole cycles between two times leaves its eject link once, on its ticks, and
// every other TT message seen after the epoch is a failure
function automatic void eject_finish(longint from_now, longint to_now, output int checked_cycles,
                                     output int checked_messages);
  tb_timeline timeline = scoreboard.timeline;
  int claims[string];
  longint first_cycle = timeline.cycle_at(from_now) + 1;
  longint last_cycle = timeline.cycle_at(to_now) - 2;

  checked_cycles = 0;
  checked_messages = 0;
  if (!eject_offset_known) begin
    fail("no sync message seen on an eject link, so ejected messages cannot be timed");
    return;
  end
  for (int t = 0; t < N; t++) begin
    foreach (eject_log[t][e]) begin
      eject_msg_t seen = eject_log[t][e];
      int routers = int'(seen.head.hops) + 1;
      longint instant_now = eject_now(seen.head_edge) - (TxDelay + TicksPerRouter * routers - 1);
      longint cycle = timeline.cycle_at(instant_now);
      bit matched = 0;
      if (seen.head.startup || cycle < 0) continue;
      begin
        tb_image image = timeline.image_of(cycle);
        int mode = timeline.mode_of(cycle);
        longint start = timeline.cycle_start(cycle);
        foreach (image.msgs[mode][i]) begin
          tb_msg_t msg = image.msgs[mode][i];
          if (msg.src == int'(seen.head.src) && msg.dst == t && msg.port == int'(seen.head.port) &&
              start + msg.instant == instant_now) begin
            string key = $sformatf("%0d/%0d", cycle, i);
            matched = 1;
            claims[key] = claims.exists(key) ? claims[key] + 1 : 1;
            if (msg.kind != int'(seen.head.kind) || msg.words != int'(seen.head.words) ||
                msg.hops != int'(seen.head.hops) || seen.head.seq != cycle[7:0] || seen.head.mode != 3'(mode))
              fail($sformatf("eject %0d: head 0x%016h in cycle %0d, mode %0d kind %0d words %0d hops %0d scheduled",
                             t, seen.head, cycle, mode, msg.kind, msg.words, msg.hops));
            if (seen.tail_edge - seen.head_edge != msg.words + 1)
              fail($sformatf("eject %0d: message from tile %0d took %0d ticks from head to tail", t, msg.src,
                             seen.tail_edge - seen.head_edge));
            if (eject_now(seen.tail_edge) + EjectPublishLead !=
                start + msg.instant + spec_latency(msg.routers, msg.words + 2))
              fail($sformatf("eject %0d: tail from tile %0d at now %0d, the formula publishes at %0d", t, msg.src,
                             eject_now(seen.tail_edge),
                             start + msg.instant + spec_latency(msg.routers, msg.words + 2)));
            break;
          end
        end
      end
      if (!matched)
        fail($sformatf("eject %0d: TT head 0x%016h at now %0d matches no scheduled message (instant %0d of cycle %0d)",
                       t, seen.head, eject_now(seen.head_edge), instant_now - timeline.cycle_start(cycle), cycle));
    end
  end

  for (longint c = first_cycle; c <= last_cycle; c++) begin
    tb_image image = timeline.image_of(c);
    int mode = timeline.mode_of(c);
    checked_cycles++;
    foreach (image.msgs[mode][i]) begin
      tb_msg_t msg = image.msgs[mode][i];
      string key = $sformatf("%0d/%0d", c, i);
      checked_messages++;
      if (!claims.exists(key))
        fail($sformatf("cycle %0d: message %0d->%0d port %0d never left the eject link", c, msg.src, msg.dst,
                       msg.port));
      else if (claims[key] != 1)
        fail($sformatf("cycle %0d: message %0d->%0d port %0d left the eject link %0d times", c, msg.src, msg.dst,
                       msg.port, claims[key]));
    end
  end
endfunction

// monitored publications that a read of their buffer has covered, and those that none has
function automatic void eject_coverage(output longint covered, output longint uncovered);
  covered = 0;
  uncovered = 0;
  for (int t = 0; t < N; t++)
  for (int p = 0; p < MsgBufs; p++) begin
    covered += eject_covered[t][p];
    uncovered += eject_pub_edge[t][p].size() - eject_covered[t][p];
  end
endfunction

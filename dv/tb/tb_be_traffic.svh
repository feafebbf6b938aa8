typedef struct {
  int serial;
  int words;
  bit optional;
} tb_be_packet_t;

// best-effort load: every tile sends to random tiles and drains its receive queue
class tb_be_traffic;
  tb_axi_master  axi        [NumTiles];
  tb_be_packet_t expected   [NumTiles] [NumTiles][NumVc][$];
  int            serial_next[NumTiles];
  bit            sending;
  bit            receiving;
  bit            lossy      [NumTiles];
  bit            hold       [NumTiles];
  bit            mute       [NumTiles];
  bit            pause      [NumTiles];
  bit            lossy_dst  [NumTiles];
  bit            avoid      [NumTiles];
  bit            avoid_pair [NumTiles] [NumTiles];
  int            dst_fixed  [NumTiles];
  int            vc_fixed   [NumTiles];
  int            gap_max;
  int            send_gap_min;
  bit            full_load;
  bit            burst_mix;

  int            sent;
  int            received;
  int            poisoned;
  int            lost;
  longint        lost_flits;
  longint        lost_flits_to[NumTiles];
  int            sent_to    [NumTiles];
  int            received_at[NumTiles];
  int            excused;
  int            excuse     [NumTiles];
  int            excuses_given[NumTiles];
  longint        missing_flits[NumTiles][$];
  bit            all_optional;
  longint        reset_cycle;
  int            refused;

  function new(tb_axi_master axi[NumTiles]);
    this.axi = axi;
    foreach (lossy[t]) begin
      lossy[t] = 0;
      hold[t] = 0;
      mute[t] = 0;
      pause[t] = 0;
      lossy_dst[t] = 0;
      avoid[t] = 0;
      foreach (avoid_pair[t][d]) avoid_pair[t][d] = 0;
      lost_flits_to[t] = 0;
      sent_to[t] = 0;
      received_at[t] = 0;
      dst_fixed[t] = -1;
      vc_fixed[t] = -1;
      serial_next[t] = 0;
      excuse[t] = 0;
      excuses_given[t] = 0;
    end
    gap_max = 4;
    send_gap_min = 0;
    full_load = 0;
    burst_mix = 0;
    lost_flits = 0;
    excused = 0;
    all_optional = 0;
    reset_cycle = 0;
  endfunction

  function automatic int waiting();
    int count = 0;
    foreach (expected[s, d, v]) foreach (expected[s][d][v][i]) if (!expected[s][d][v][i].optional) count++;
    return count;
  endfunction

  // the BE_TX burst of one packet, its head beat and then its words
  function void packet_beats(int src, int dst, int vc, int words, int serial, output logic [63:0] beats[$]);
    beats = {};
    beats.push_back(64'(dst) | (64'(vc) << 4) | (64'(words) << 8));
    for (int k = 0; k < words; k++) beats.push_back(be_word(src, dst, vc, words, k, serial));
  endfunction

  task automatic send_one(int src, int dst, int vc, int words);
    logic [63:0] beats[$];
    tb_axi_txn txn;
    tb_be_packet_t packet;

    packet.serial = serial_next[src]++;
    packet.words = words;
    packet.optional = all_optional;
    packet_beats(src, dst, vc, words, packet.serial, beats);
    expected[src][dst][vc].push_back(packet);
    axi[src].write_burst(AxiBeTx, beats, (burst_mix && rnd(2)) ? AxiBurstFixed : AxiBurstIncr, txn, full_load);
    foreach (expected[src][dst][vc][i]) begin
      if (expected[src][dst][vc][i].serial != packet.serial) continue;
      if (txn.lost || all_optional) expected[src][dst][vc][i].optional = 1;
      if (txn.lost) break;
      if (txn.resp[0] == AxiRespOkay) begin
        sent++;
        sent_to[dst]++;
      end
      else if (!cut_by_reset(txn) || txn.resp[0] != AxiRespSlverr) begin
        refused++;
        expected[src][dst][vc].delete(i);
        fail($sformatf("be %0d->%0d: BE_TX write response %0d", src, dst, txn.resp[0]));
      end
      break;
    end
  endtask

  task automatic sender(int src);
    while (sending) begin
      int dst = dst_fixed[src];
      int vc = vc_fixed[src];
      if (dst < 0) begin
        dst = rnd(NumTiles - 1);
        if (dst >= src) dst++;
        while (avoid[dst] || avoid_pair[src][dst]) begin
          dst = rnd(NumTiles - 1);
          if (dst >= src) dst++;
        end
      end
      if (vc < 0) vc = rnd(NumVc);
      if (axi[src].in_reset() || hold[src] || pause[src]) axi[src].tick();
      else send_one(src, dst, vc, 1 + rnd(MaxWords));
      if (!full_load) axi[src].tick(send_gap_min + rnd(gap_max + 1));
    end
  endtask

  // A packet counts as lost unless a BE_RX read lost to a reset at its destination may have removed it.
  function automatic bit count_lost(int dst, tb_be_packet_t packet);
    missing_flits[dst].push_back(packet.words + 2);
    if (excuse[dst] > 0) begin
      excuse[dst]--;
      excused++;
      return 0;
    end
    lost++;
    lost_flits += packet.words + 2;
    lost_flits_to[dst] += packet.words + 2;
    return 1;
  endfunction

  // a read cut off by a tile reset may have removed the packet at the front of the receive queue
  function automatic void read_lost(int dst, tb_axi_txn txn);
    int src;
    int vc;
    int serial;
    if (!txn.accepted) return;
    if (txn.data.size() == 0) begin
      excuse[dst]++;
      excuses_given[dst]++;
      return;
    end
    if (!txn.data[0][31]) return;
    src = int'(txn.data[0][3:0]);
    vc  = int'(txn.data[0][4]);
    if (txn.data.size() < 2) begin
      if (expected[src][dst][vc].size() != 0) expected[src][dst][vc][0].optional = 1;
      return;
    end
    serial = int'(txn.data[1][31:0]);
    foreach (expected[src][dst][vc][i]) if (expected[src][dst][vc][i].serial == serial) expected[src][dst][vc][i].optional = 1;
  endfunction

  // a NoC reset clears every queue and the network sends nothing until it is started again
  function automatic void reset_all();
    all_optional = 1;
    reset_cycle  = noc_cycle;
    foreach (expected[s, d, v]) foreach (expected[s][d][v][i]) expected[s][d][v][i].optional = 1;
  endfunction

  // an access that started before a NoC reset may end with SLVERR
  function automatic bit cut_by_reset(tb_axi_txn txn);
    return all_optional && txn.start_cycle <= reset_cycle;
  endfunction

  function automatic void take(int dst, tb_axi_txn txn);
    logic [63:0] descriptor = txn.data[0];
    int src = int'(descriptor[3:0]);
    int vc = int'(descriptor[4]);
    int words = int'(descriptor[11:8]);
    int serial;
    int index = -1;

    if (!descriptor[31]) return;
    if (descriptor[12]) begin
      poisoned++;
      fail($sformatf("be rx %0d: poisoned descriptor 0x%016h, the ejector discards such packets", dst, descriptor));
      return;
    end
    if (words < 1 || words > MaxWords) begin
      fail($sformatf("be rx %0d: descriptor 0x%016h has %0d words", dst, descriptor, words));
      return;
    end
    serial = int'(txn.data[1][31:0]);
    for (int k = 0; k < words; k++)
    if (txn.data[1+k] != be_word(src, dst, vc, words, k, serial))
      fail($sformatf(
           "be rx %0d: word %0d is 0x%016h, 0x%016h expected",
           dst,
           k,
           txn.data[1+k],
           be_word(
               src, dst, vc, words, k, serial
           )
           ));
    for (int k = words + 1; k < txn.data.size(); k++)
    if (txn.data[k] != 0) fail($sformatf("be rx %0d: beat %0d past the packet is 0x%016h", dst, k, txn.data[k]));
    foreach (expected[src][dst][vc][i]) if (expected[src][dst][vc][i].serial == serial) index = i;
    if (index < 0) begin
      fail($sformatf("be rx %0d: packet %0d from %0d on vc %0d not sent or received twice", dst, serial, src, vc));
      return;
    end
    for (int i = 0; i < index; i++) begin
      if (!expected[src][dst][vc][0].optional && count_lost(dst, expected[src][dst][vc][0])) begin
        if (!lossy[dst] && !lossy[src] && !lossy_dst[dst])
          fail($sformatf(
               "be %0d->%0d vc %0d: packet %0d missing, packet %0d arrived",
               src,
               dst,
               vc,
               expected[src][dst][vc][0].serial,
               serial
               ));
      end
      void'(expected[src][dst][vc].pop_front());
    end
    void'(expected[src][dst][vc].pop_front());
    received++;
    received_at[dst]++;
  endfunction

  task automatic receiver(int dst);
    tb_axi_txn txn;
    while (receiving) begin
      if (axi[dst].in_reset() || hold[dst] || mute[dst]) begin
        axi[dst].tick();
        continue;
      end
      // FIXED reads may run past the packet, and those beats read as zero
      if (burst_mix && rnd(2)) axi[dst].read_burst(AxiBeRx, 1 + MaxWords + rnd(8), txn, AxiBurstFixed);
      else axi[dst].read_burst(AxiBeRx, 1 + MaxWords, txn);
      if (txn.lost) begin
        read_lost(dst, txn);
        continue;
      end
      if (cut_by_reset(txn) && txn.worst_resp() != AxiRespOkay) begin
        foreach (txn.resp[i])
        if (txn.resp[i] != AxiRespOkay && (txn.resp[i] != AxiRespSlverr || txn.data[i] != 0))
          fail($sformatf("be rx %0d: beat %0d across the NoC reset has response %0d and data 0x%016h", dst, i,
                         txn.resp[i], txn.data[i]));
      end else if (txn.worst_resp() != AxiRespOkay) fail($sformatf("be rx %0d: read response %0d", dst, txn.worst_resp()));
      else take(dst, txn);
      axi[dst].tick(rnd(gap_max + 1));
    end
  endtask

  task automatic start();
    sending   = 1;
    receiving = 1;
    for (int t = 0; t < NumTiles; t++) begin
      automatic int tile = t;
      fork
        sender(tile);
        receiver(tile);
      join_none
    end
  endtask

  // stop sending and wait for what is still in the network
  task automatic drain(int timeout_cycles);
    longint deadline = noc_cycle + timeout_cycles;
    sending = 0;
    while (waiting() != 0 && noc_cycle < deadline) axi[0].tick(16);
    receiving = 0;
    foreach (expected[s, d, v]) begin
      foreach (expected[s][d][v][i]) begin
        if (expected[s][d][v][i].optional || !count_lost(d, expected[s][d][v][i])) continue;
        if (!lossy[d] && !lossy[s] && !lossy_dst[d])
          fail($sformatf("be %0d->%0d vc %0d: packet %0d never arrived", s, d, v, expected[s][d][v][i].serial));
      end
      expected[s][d][v].delete();
    end
  endtask

  // Excuses are spent on missing packets in the order they are found, which need not be the
  // packets the cut-off reads removed. The least a correct design can leave unexcused is the
  // flits of the missing packets other than the largest ones, one per excuse.
  function automatic longint least_unexcused_flits(int dst);
    longint sizes[$] = missing_flits[dst];
    longint sum = 0;
    sizes.rsort();
    foreach (sizes[i]) if (i >= excuses_given[dst]) sum += sizes[i];
    return sum;
  endfunction

  function automatic string summary();
    return $sformatf("BE load: %0d packets sent, %0d received, %0d poisoned, %0d lost (%0d flits), %0d excused by resets",
                     sent, received, poisoned, lost, lost_flits, excused);
  endfunction
endclass

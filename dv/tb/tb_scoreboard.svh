typedef struct {
  longint started;
  longint published;
  bit     aborted;
} tb_version_t;

// TT messages seen in RX buffers against the model's schedule
class tb_scoreboard;
  tb_timeline  timeline;
  longint      now_offset;
  bit          calibrated;
  tb_version_t versions             [NumTiles][MsgBufs] [       $];

  bit          seen                 [NumTiles][MsgBufs];
  longint      last_count           [NumTiles][MsgBufs];
  longint      last_arrival         [NumTiles][MsgBufs];
  int          last_version         [NumTiles][MsgBufs] [NumTiles];

  int          latency_min[string];
  int          latency_max[string];
  int          sample_count[string];
  bit          mode_seen[string];

  int          samples;
  int          empty_samples;
  int          overlaps;

  // ticks of uncertainty between the testbench's count and the block's time
  localparam int Slack = 64;

  bit trace;

  function new();
    trace = $test$plusargs("RX_TRACE");
    clear();
  endfunction

  function automatic void clear();
    timeline   = null;
    calibrated = 0;
    foreach (seen[t, p]) begin
      seen[t][p] = 0;
      for (int s = 0; s < NumTiles; s++) last_version[t][p][s] = -1;
    end
  endfunction

  function automatic void clear_versions();
    foreach (versions[t, p]) versions[t][p].delete();
  endfunction

  function automatic void start(longint epoch, tb_image image);
    timeline = new(epoch, image);
  endfunction

  function automatic void calibrate(longint cycle_count, longint now);
    now_offset = cycle_count - now;
    calibrated = 1;
  endfunction

  function automatic longint now_of(longint cycle_count);
    return cycle_count - now_offset;
  endfunction

  // TX buffer versions
  function automatic int next_version(int tile, int port);
    return versions[tile][port].size();
  endfunction

  function automatic void version_started(int tile, int port, int version, longint cycle_count);
    tb_version_t entry;
    entry.started   = cycle_count;
    entry.published = -1;
    entry.aborted   = 0;
    if (version != versions[tile][port].size())
      fail($sformatf("scoreboard: version %0d of tx %0d.%0d out of order", version, tile, port));
    versions[tile][port].push_back(entry);
  endfunction

  function automatic void version_ended(int tile, int port, int version, longint cycle_count, bit published,
                                        bit aborted);
    versions[tile][port][version].published = published ? cycle_count : -1;
    versions[tile][port][version].aborted   = aborted;
  endfunction

  // a message in that buffer scheduled at that time
  function automatic bit find_message(int tile, int port, int src, longint arrival, output tb_msg_t msg,
                                      output longint cycle);
    longint start;
    tb_image image;
    int mode;

    cycle = timeline.cycle_at(arrival);
    if (cycle < 0) return 0;
    start = timeline.cycle_start(cycle);
    image = timeline.image_of(cycle);
    mode  = timeline.mode_of(cycle);
    foreach (image.msgs[mode][i]) begin
      msg = image.msgs[mode][i];
      if (tb_image::is_buffered(
              msg
          ) && msg.dst == tile && msg.port == port && msg.src == src && start + msg.delivery == arrival)
        return 1;
    end
    return 0;
  endfunction

  // scheduled publications into one buffer at times in (from, to]
  function automatic int deliveries_between(int tile, int port, longint from, longint to);
    int count = 0;
    longint first = timeline.cycle_at(from);
    longint last = timeline.cycle_at(to);
    if (first < 0) first = 0;
    for (longint cycle = first; cycle <= last; cycle++) begin
      tb_image image = timeline.image_of(cycle);
      int mode = timeline.mode_of(cycle);
      longint start = timeline.cycle_start(cycle);
      foreach (image.msgs[mode][i]) begin
        tb_msg_t msg = image.msgs[mode][i];
        longint  at_time = start + msg.delivery;
        if (tb_image::is_buffered(msg) && msg.dst == tile && msg.port == port && at_time > from && at_time <= to)
          count++;
      end
    end
    return count;
  endfunction

  // latest scheduled publication at or before a time, -1 for none
  function automatic longint latest_delivery(int tile, int port, longint at_time);
    longint cycle = timeline.cycle_at(at_time);
    for (longint c = cycle; c >= 0 && c > cycle - 16; c--) begin
      tb_image image = timeline.image_of(c);
      int mode = timeline.mode_of(c);
      longint start = timeline.cycle_start(c);
      longint best = -1;
      foreach (image.msgs[mode][i]) begin
        tb_msg_t msg = image.msgs[mode][i];
        longint  at = start + msg.delivery;
        if (tb_image::is_buffered(msg) && msg.dst == tile && msg.port == port && at <= at_time && at > best) best = at;
      end
      if (best >= 0) return best;
    end
    return -1;
  endfunction

  function automatic string message_key(tb_image image, tb_msg_t msg);
    return $sformatf("%s/%0d/%0d", image.path, msg.mode, msg.index);
  endfunction

  // the copy a message injected at that time may carry
  function automatic bit version_allowed(int src, int port, int version, longint injected, output string why);
    if (version >= versions[src][port].size()) begin
      why = "never written";
      return 0;
    end
    if (versions[src][port][version].aborted) begin
      why = "from a burst cut short by reset";
      return 0;
    end
    if (now_of(versions[src][port][version].started) > injected + Slack) begin
      why = "written after the injection";
      return 0;
    end
    for (int newer = version + 1; newer < versions[src][port].size(); newer++) begin
      if (versions[src][port][newer].published >= 0 && now_of(
              versions[src][port][newer].published
          ) + 8 < injected) begin
        why = $sformatf("stale, version %0d was published before the injection", newer);
        return 0;
      end
    end
    return 1;
  endfunction

  // one read of a whole RX buffer
  function automatic void check_rx(int tile, int port, tb_axi_txn txn);
    string where = $sformatf("rx %0d.%0d", tile, port);
    logic [63:0] status;
    longint arrival;
    longint read_from;
    longint read_to;
    longint cycle;
    longint start;
    longint latest;
    longint count;
    tb_msg_t msg;
    tb_image image;
    int mode;
    int version;
    int measured;
    int formula;
    string why;
    string key;

    if (txn.lost) return;

    // nothing running: every buffer reads as unpublished
    if (timeline == null) begin
      if (txn.worst_resp() != AxiRespOkay)
        fail($sformatf("%s: read response %0d while stopped", where, txn.worst_resp()));
      else if (txn.data.size() == RxWords && txn.data[8][0])
        fail($sformatf("%s: valid set while the network is stopped (0x%016h)", where, txn.data[8]));
      return;
    end
    if (txn.data.size() != RxWords) begin
      fail($sformatf("%s: %0d words read", where, txn.data.size()));
      return;
    end
    if (txn.worst_resp() != AxiRespOkay) begin
      fail($sformatf("%s: read response %0d", where, txn.worst_resp()));
      return;
    end
    if (trace)
      $display(
          "RX %0d.%0d read %0d..%0d status 0x%016h arrival %0d word0 0x%016h",
          tile,
          port,
          now_of(
              txn.start_cycle
          ),
          now_of(
              txn.end_cycle
          ),
          txn.data[8],
          txn.data[9],
          txn.data[0]
      );
    read_from = now_of(txn.start_cycle);
    read_to = now_of(txn.end_cycle);
    status = txn.data[8];
    arrival = longint'(txn.data[9]);
    samples++;

    // nothing published yet
    if (!status[0]) begin
      latest = latest_delivery(tile, port, read_from - Slack);
      if (latest >= 0)
        fail($sformatf("%s: valid clear, but a message was due at %0d before the read at %0d", where, latest, read_from
             ));
      empty_samples++;
      return;
    end

    // which scheduled message
    if (!find_message(tile, port, int'(status[23:20]), arrival, msg, cycle)) begin
      longint at_cycle = timeline.cycle_at(arrival);
      fail($sformatf(
           "%s: arrival %0d (cycle %0d tick %0d, expected mode %0d) from tile %0d in mode %0d matches no scheduled message",
           where,
           arrival,
           at_cycle,
           arrival - timeline.cycle_start(
               at_cycle
           ),
           timeline.mode_of(
               at_cycle
           ),
           status[23:20],
           status[18:16]
           ));
      return;
    end
    start = timeline.cycle_start(cycle);
    image = timeline.image_of(cycle);
    mode = timeline.mode_of(cycle);
    key = message_key(image, msg);
    mode_seen[$sformatf("%s/%0d", image.path, mode)] = 1;

    // status word
    if (status[3:1] != 0) fail($sformatf("%s: class %0d, good expected", where, status[3:1]));
    if (status[7:4] != msg.words) fail($sformatf("%s: words %0d, %0d expected", where, status[7:4], msg.words));
    if (status[15:8] != cycle[7:0])
      fail($sformatf("%s: seq %0d, %0d expected for cycle %0d", where, status[15:8], cycle[7:0], cycle));
    if (status[18:16] != mode) fail($sformatf("%s: mode %0d, %0d expected", where, status[18:16], mode));
    if (status[31:24] != 0 || status[19] != 0) fail($sformatf("%s: reserved status bits set (0x%016h)", where, status));

    // time of the read
    if (arrival > read_to + Slack)
      fail($sformatf("%s: arrival %0d after the read ended at %0d", where, arrival, read_to));
    latest = latest_delivery(tile, port, read_from - Slack);
    if (latest > arrival)
      fail($sformatf(
           "%s: stale, shows arrival %0d but a message was due at %0d before the read at %0d",
           where,
           arrival,
           latest,
           read_from
           ));
    if (latest_delivery(tile, port, read_to) > arrival && latest_delivery(tile, port, read_to) > read_from) overlaps++;

    // payload of one copy
    version = int'(txn.data[0][31:0]);
    for (int k = 0; k < msg.words; k++) begin
      if (txn.data[k] != tt_word(msg.src, msg.port, version, k))
        fail($sformatf(
             "%s: word %0d is 0x%016h, 0x%016h expected (tile %0d port %0d version %0d)",
             where,
             k,
             txn.data[k],
             tt_word(
                 msg.src, msg.port, version, k
             ),
             msg.src,
             msg.port,
             version
             ));
    end
    if (!version_allowed(msg.src, msg.port, version, start + msg.instant, why))
      fail($sformatf("%s: payload version %0d of tx %0d.%0d %s", where, version, msg.src, msg.port, why));
    if (version < last_version[tile][port][msg.src])
      fail($sformatf("%s: version %0d after version %0d", where, version, last_version[tile][port][msg.src]));
    last_version[tile][port][msg.src] = version;

    // publish counter against the schedule
    count = longint'(status[63:32]);
    if (seen[tile][port]) begin
      int expected = deliveries_between(tile, port, last_arrival[tile][port], arrival);
      if (arrival < last_arrival[tile][port])
        fail($sformatf("%s: arrival %0d older than the previous read (%0d)", where, arrival, last_arrival[tile][port]));
      else if (count - last_count[tile][port] != expected)
        fail($sformatf(
             "%s: publish counter moved %0d between arrivals %0d and %0d, %0d publications scheduled",
             where,
             count - last_count[tile][port],
             last_arrival[tile][port],
             arrival,
             expected
             ));
    end
    seen[tile][port] = 1;
    last_count[tile][port] = count;
    last_arrival[tile][port] = arrival;

    // latency and jitter
    measured = int'(arrival - (start + msg.instant));
    formula = spec_latency(msg.routers, msg.words + 2);
    if (measured != formula)
      fail(
          $sformatf(
          "%s: message %0d->%0d port %0d latency %0d, formula %0d", where, msg.src, msg.dst, msg.port, measured, formula
          ));
    if (!sample_count.exists(key)) begin
      sample_count[key] = 0;
      latency_min[key]  = measured;
      latency_max[key]  = measured;
    end
    sample_count[key]++;
    if (measured < latency_min[key]) latency_min[key] = measured;
    if (measured > latency_max[key]) latency_max[key] = measured;
    if (latency_min[key] != latency_max[key])
      fail($sformatf(
           "%s: jitter on message %0d->%0d port %0d, latency %0d to %0d",
           where,
           msg.src,
           msg.dst,
           msg.port,
           latency_min[key],
           latency_max[key]
           ));
  endfunction

  // one line per scheduled message of every mode that ran; unsampled sole messages of a buffer fail
  function automatic void report(tb_image image, output int missing);
    missing = 0;
    for (int mode = 0; mode < NumModes; mode++) begin
      if (!mode_seen.exists($sformatf("%s/%0d", image.path, mode))) continue;
      foreach (image.msgs[mode][i]) begin
        tb_msg_t msg = image.msgs[mode][i];
        string key = message_key(image, msg);
        int formula = spec_latency(msg.routers, msg.words + 2);
        int model = ppn_model_latency(msg.routers, msg.words + 2);
        string measured;
        if (!tb_image::is_buffered(msg)) measured = "internal sink";
        else if (sample_count.exists(key))
          measured = $sformatf("%0d (%0d samples)", latency_min[key], sample_count[key]);
        else measured = "not sampled";
        $display(
            "LATENCY mode %0d %2d->%2d port %2d kind %0d words %0d hops %2d instant %6d: formula %2d model %2d measured %s",
            mode, msg.src, msg.dst, msg.port, msg.kind, msg.words, msg.hops, msg.instant, formula,
            msg.delivery - msg.instant, measured);
        if (model != formula)
          fail($sformatf(
               "model latency %0d and formula %0d differ for %0d routers %0d flits",
               model,
               formula,
               msg.routers,
               msg.words + 2
               ));
        if (msg.delivery - msg.instant != formula)
          fail($sformatf(
               "model delivery tick %0d of message %0d->%0d is not instant %0d plus formula %0d",
               msg.delivery,
               msg.src,
               msg.dst,
               msg.instant,
               formula
               ));
        if (tb_image::is_buffered(msg) && !sample_count.exists(key) && sole_message(image, msg)) missing++;
      end
    end
  endfunction

  static function automatic bit sole_message(tb_image image, tb_msg_t msg);
    int count = 0;
    foreach (image.msgs[msg.mode][i])
    if (tb_image::is_buffered(
            image.msgs[msg.mode][i]
        ) && image.msgs[msg.mode][i].dst == msg.dst && image.msgs[msg.mode][i].port == msg.port)
      count++;
    return count == 1;
  endfunction
endclass

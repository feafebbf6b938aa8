// handshakes at the ports, timed for the accesses around a reset release
realtime aw_first[N];
realtime w_first[N];
realtime ar_first[N];
int      r_beats[N];
realtime apb_setup_time;
realtime apb_done_time;

initial begin
  apb_setup_time = 0;
  apb_done_time  = 0;
  for (int t = 0; t < N; t++) begin
    aw_first[t] = 0;
    w_first[t]  = 0;
    ar_first[t] = 0;
    r_beats[t]  = 0;
  end
end

for (genvar t = 0; t < N; t++) begin : gen_release_watch
  always @(posedge aclk[t]) begin
    if (axi_req[t].aw_valid && axi_rsp[t].aw_ready && aw_first[t] == 0) aw_first[t] <= $realtime;
    if (axi_req[t].w_valid && axi_rsp[t].w_ready && w_first[t] == 0) w_first[t] <= $realtime;
    if (axi_req[t].ar_valid && axi_rsp[t].ar_ready && ar_first[t] == 0) ar_first[t] <= $realtime;
    if (axi_rsp[t].r_valid && axi_req[t].r_ready) r_beats[t] <= r_beats[t] + 1;
  end
end

always @(posedge clk_noc) begin
  if (apb_req.psel && !apb_req.penable) apb_setup_time <= $realtime;
  if (apb_req.psel && apb_req.penable && apb_rsp.pready) apb_done_time <= $realtime;
end

// call on a falling edge of the tile clock
function automatic void clear_handshakes(int tile);
  aw_first[tile] = 0;
  w_first[tile]  = 0;
  ar_first[tile] = 0;
endfunction

// the tile's READY may stay low for six tile cycles and five NoC cycles after the reset ends
function automatic realtime latest_accept(int tile, realtime ended);
  realtime period = 2 * tile_half_period[tile];
  return ended + 6 * period + 10 * NocHalfPeriod + period;
endfunction

function automatic void check_accept(string what, int tile, realtime ended, realtime presented, realtime accepted);
  realtime period = 2 * tile_half_period[tile];
  if (accepted == 0) fail($sformatf("%s: never accepted", what));
  else if (accepted <= ended)
    fail($sformatf("%s: accepted at %0t, before the reset ended at %0t", what, accepted, ended));
  else if (accepted < presented) fail($sformatf("%s: accepted at %0t, before it was presented at %0t", what, accepted,
                                                presented));
  else if (accepted > latest_accept(tile, ended))
    fail($sformatf("%s: accepted at %0t, %0.1f tile cycles after the reset ended at %0t, the latest edge is %0t", what,
                   accepted, (accepted - ended) / period, ended, latest_accept(tile, ended)));
  else
    note($sformatf("%s: accepted %0.2f tile cycles after the reset ended (%0t ps)", what, (accepted - ended) / period,
                   accepted - ended));
endfunction

// an APB access that the testbench holds open across a reset, on a falling edge of clk_noc
task automatic apb_open(logic [31:0] addr);
  apb.lock.get();
  apb.vif.req.paddr = addr;
  apb.vif.req.pwrite = 1'b0;
  apb.vif.req.pwdata = '0;
  apb.vif.req.pstrb = '0;
  apb.vif.req.pprot = '0;
  apb.vif.req.psel = 1'b1;
  apb.vif.req.penable = 1'b0;
  @(negedge clk_noc);
  apb.vif.req.penable = 1'b1;
endtask

task automatic apb_close(output logic [31:0] data, output bit err, output bit done);
  int waited = 0;
  do begin
    @(negedge clk_noc);
    waited++;
  end while (!apb.vif.done && waited < apb.timeout_cycles);
  done = apb.vif.done;
  data = apb.vif.rsp_seen.prdata;
  err  = apb.vif.rsp_seen.pslverr;
  apb.vif.req.psel = 1'b0;
  apb.vif.req.penable = 1'b0;
  apb.lock.put();
endtask

task automatic apb_drop();
  apb.vif.req.psel = 1'b0;
  apb.vif.req.penable = 1'b0;
  apb.lock.put();
endtask

// APB read with its setup phase on the next rising edge of clk_noc after the call, which must be on a falling edge
task automatic apb_read_timed(input logic [31:0] addr, input string what, input bit no_wait, output logic [31:0] data,
                              output bit err);
  realtime presented = $realtime;
  apb.immediate = 1;
  apb.apb_read(addr, data, err);
  if (apb_setup_time != presented + NocHalfPeriod)
    fail($sformatf("%s: setup phase sampled at %0t, %0t expected", what, apb_setup_time, presented + NocHalfPeriod));
  else if (no_wait && apb_done_time != presented + 3 * NocHalfPeriod)
    fail($sformatf("%s: completed at %0t, without wait states at %0t expected", what, apb_done_time,
                   presented + 3 * NocHalfPeriod));
  else
    note($sformatf("%s: setup on the first NoC edge out of reset, completed %0d NoC cycles later", what,
                   int'((apb_done_time - apb_setup_time) / (2 * NocHalfPeriod))));
endtask

// wait until a transaction of the tile's agent has been accepted and is still waiting for its response
task automatic await_open_read(int tile, output tb_axi_txn txn);
  txn = null;
  for (int waited = 0; waited < 2000 && txn == null; waited++) begin
    axi[tile].tick();
    foreach (axi[tile].reads_open[i])
    if (axi[tile].reads_open[i].accepted && !axi[tile].reads_open[i].done && axi[tile].reads_open[i].data.size() <
        axi[tile].reads_open[i].beats)
      txn = axi[tile].reads_open[i];
  end
endtask

task automatic wait_port_idle(int tile);
  axi[tile].read_lock.get(tb_axi_master::MaxOutstanding);
  axi[tile].read_lock.put(tb_axi_master::MaxOutstanding);
  axi[tile].write_lock.get(tb_axi_master::MaxOutstanding);
  axi[tile].write_lock.put(tb_axi_master::MaxOutstanding);
endtask

// NoC reset alone, on an idle block or in mid-traffic with an AXI read and an APB read open, then an APB read and an
// AXI write and read that start in the first cycle after the reset ends
task automatic noc_reset_episode(int probe, bit busy, int round);
  tb_axi_txn open_read;
  tb_axi_txn write_txn;
  tb_axi_txn read_txn;
  tb_axi_txn check_txn;
  int open_beats = 0;
  int beats_base;
  bit beat_shown = 0;
  bit last_shown = 0;
  realtime done_before;
  realtime risen;
  realtime ended;
  realtime presented;
  logic [63:0] words[$];
  logic [31:0] value;
  logic [31:0] dropped_data;
  bit err;

  reader_pause[probe] = 1;
  if (busy) be.hold[probe] = 1;
  wait_port_idle(probe);
  axi[probe].outstanding = tb_axi_master::MaxOutstanding;
  beats_base = r_beats[probe];

  // an RX read held open by RREADY, and a config-bus read in its access phase
  if (busy) begin
    axi[probe].ready_low_pct = 95;
    fork
      begin
        tb_axi_txn txn;
        axi[probe].read_burst(rx_buf_addr(rnd(MsgBufs)), RxWords, txn, AxiBurstIncr, 1);
      end
    join_none
    await_open_read(probe, open_read);
    if (open_read == null) begin
      fail("no AXI read could be held open for the NoC reset");
      return;
    end
    @(negedge clk_noc);
    apb_open(be_route_reg(rnd(N), rnd(N)));
    if (open_read.done) fail("the AXI read closed before the NoC reset, the case is not reached");
    open_beats = r_beats[probe] - beats_base;
    beat_shown = axi_rsp[probe].r_valid;
    last_shown = beat_shown && axi_rsp[probe].r_last;
  end else @(negedge clk_noc);

  done_before = apb_done_time;
  rst_noc_n = 1'b0;
  reset_from.push_back(noc_cycle);
  reset_to.push_back(noc_cycle + 1000000);
  scoreboard.clear();
  if (busy) begin
    foreach (be.hold[t]) be.hold[t] = 1;
    be.reset_all();
    axi[probe].ready_low_pct = 30;
    @(negedge clk_noc);
    apb_drop();
  end
  noc_cycles(20 + rnd(80));
  if (apb_done_time != done_before) fail("the APB read cut off by the NoC reset completed");
  clear_handshakes(probe);

  // release on a falling edge, so the reset ends on the second rising edge after it
  rst_noc_n = 1'b1;
  risen = $realtime;
  ended = risen + 3 * NocHalfPeriod;
  reset_to[reset_to.size()-1] = noc_cycle + ResetReleaseCycles;

  for (int k = 0; k < 8; k++) words.push_back(tt_word(probe, 0, 32'hF0 + round, k));
  fork
    begin
      noc_cycles(ResetReleaseCycles);
      apb_read_timed(RegStatus, $sformatf("STATUS read after NoC reset %0d", round), 1, value, err);
      if (err) fail("STATUS read after the NoC reset: PSLVERR");
      else if (value[StatusRunning] || value[StatusActiveValid] || value[StatusLoaded0] || value[StatusLoaded1])
        fail($sformatf("STATUS 0x%08h in the first access after the NoC reset, no bank active or loaded expected",
                       value));
    end
    begin
      // the first tile edge after the reset ends samples the valids
      @(negedge aclk[probe]);
      while ($realtime + tile_half_period[probe] <= ended) @(negedge aclk[probe]);
      presented = $realtime;
      fork
        axi[probe].write_burst(tx_buf_addr(0), words, AxiBurstIncr, write_txn, 1);
        axi[probe].read_burst(AxiTileStatus, 1, read_txn, AxiBurstIncr, 1);
      join
    end
  join
  check_accept($sformatf("tile %0d AW after NoC reset %0d", probe, round), probe, ended, presented, aw_first[probe]);
  check_accept($sformatf("tile %0d AR after NoC reset %0d", probe, round), probe, ended, presented, ar_first[probe]);
  if (w_first[probe] != 0 && w_first[probe] < aw_first[probe])
    fail($sformatf("tile %0d: W beat taken at %0t before its AW at %0t", probe, w_first[probe], aw_first[probe]));
  if (write_txn.lost || write_txn.resp[0] != AxiRespOkay)
    fail($sformatf("tile %0d: TX write after the NoC reset not served", probe));
  if (read_txn.lost || read_txn.resp[0] != AxiRespOkay)
    fail($sformatf("tile %0d: TILE_STATUS read after the NoC reset not served", probe));
  else if (read_txn.data[0][TileStatusRunning])
    fail($sformatf("tile %0d: TILE_STATUS 0x%016h after the NoC reset, not running expected", probe, read_txn.data[0]));

  // the write landed, and the RX status words were cleared
  axi[probe].read_burst(tx_buf_addr(0), words.size(), check_txn);
  if (check_txn.lost || check_txn.worst_resp() != AxiRespOkay) fail($sformatf("tile %0d: TX read-back failed", probe));
  else foreach (words[k])
    if (check_txn.data[k] != words[k])
      fail($sformatf("tile %0d: TX word %0d reads 0x%016h, 0x%016h written", probe, k, check_txn.data[k], words[k]));
  axi[probe].read_burst(rx_buf_addr(0), RxWords, check_txn);
  if (check_txn.lost || check_txn.worst_resp() != AxiRespOkay) fail($sformatf("tile %0d: RX read failed", probe));
  else if (check_txn.data[8] != 0 || check_txn.data[9] != 0)
    fail($sformatf("tile %0d: RX status 0x%016h 0x%016h after the NoC reset, zero expected", probe, check_txn.data[8],
                   check_txn.data[9]));

  // the read open across the reset ends with SLVERR and zero data
  if (busy) begin
    for (int waited = 0; waited < 20000 && !open_read.done; waited++) axi[probe].tick();
    if (!open_read.done || open_read.lost) fail($sformatf("tile %0d: read open across the NoC reset never ended", probe));
    else begin
      int last = open_read.resp.size() - 1;
      note($sformatf("read open across the NoC reset: %0d of %0d beats before it, a beat shown %0b, responses %p",
                     open_beats, RxWords, beat_shown, open_read.resp));
      for (int i = open_beats + int'(beat_shown); i <= last; i++)
        if (open_read.resp[i] != AxiRespSlverr || open_read.data[i] != 0)
          fail($sformatf("tile %0d: beat %0d after the NoC reset has response %0d and data 0x%016h, SLVERR and zero",
                         probe, i, open_read.resp[i], open_read.data[i]));
      if (!last_shown && open_read.resp[last] != AxiRespSlverr)
        fail($sformatf("tile %0d: read accepted before the NoC reset ends with %0d, SLVERR expected", probe,
                       open_read.resp[last]));
    end
  end

  axi[probe].outstanding = 1;
  reader_pause[probe] = 0;
endtask

// noc_release: a NoC reset alone on an idle block and in mid-traffic
task automatic test_noc_release();
  tb_image image;
  tb_image images[$];
  logic [31:0] value;
  longint flits;
  int probe = rnd(N);

  arm_watchdog(400000);
  power_on_reset();

  // idle: loaded, not started, no access open
  firmware_load(case_path("IMAGE", "dense.txt"), 1, image);
  if (image == null) return;
  noc_cycles(100 + rnd(400));
  noc_reset_episode(probe, 0, 0);
  reset_from.delete();
  reset_to.delete();

  // TT and BE traffic, an AXI read and an APB read open
  bring_up(case_path("IMAGE", "dense.txt"), 1, image);
  if (image == null) return;
  images.push_back(image);
  arm_watchdog(longint'(40) * image.cycle_len + 600000);
  start_be();
  foreach (be.lossy[t]) be.lossy[t] = 1;
  start_traffic(images);
  wait_cycles_of_schedule(3);
  noc_cycles(rnd(image.cycle_len));
  noc_reset_episode(probe, 1, 1);
  noc_cycles(1000);
  stop_traffic();
  be.drain(20000);
  note(be.summary());
  note($sformatf(
       "accesses across the NoC reset: %0d, %0d ended with SLVERR, %0d with OKAY", reset_reads, reset_slverr, reset_okay
       ));

  // nothing runs, nothing is loaded, the mesh is quiet
  apb.read_ok(RegStatus, value);
  if (value[StatusRunning] || value[StatusActiveValid] || value[StatusLoaded0] || value[StatusLoaded1])
    fail($sformatf("STATUS 0x%08h after the NoC reset, nothing running or loaded expected", value));
  flits = all_router_flits();
  noc_cycles(1000);
  if (all_router_flits() != flits) fail("flits in the mesh after the NoC reset");

  // reload and restart
  scoreboard.clear_versions();
  reset_from.delete();
  reset_to.delete();
  bring_up(case_path("IMAGE", "dense.txt"), 1, image);
  if (image == null) return;
  images.delete();
  images.push_back(image);
  start_traffic(images);
  wait_cycles_of_schedule(4);
  stop_traffic();
  if (scoreboard.samples == 0) fail("no RX sample after the restart");
  check_health();
endtask

// A reset of one tile alone, on an idle block or in mid-traffic with an AXI read at its port and an APB read of its
// window open, then a TX write and a read at its port that start in the first cycle after the reset ends, and an APB
// read of its TILE_STAT on the first NoC edge after that
task automatic tile_reset_episode(int tile, bit busy, tb_image images[$]);
  tb_axi_txn open_read;
  tb_axi_txn write_txn;
  tb_axi_txn read_txn;
  realtime released;
  realtime ended;
  realtime presented;
  logic [31:0] value;
  bit err;
  bit done;
  int window = rnd(ppn_model_window_count(tile));
  int ports[$];
  int rx_ports[$] = reader_ports[tile];
  int port;

  for (int port = 0; port < MsgBufs; port++) if (tx_words(images, tile, port) > 0) ports.push_back(port);
  if (ports.size() == 0) begin
    fail($sformatf("tile %0d sends no TT message in the image", tile));
    return;
  end
  port = ports[rnd(ports.size())];
  if (busy && rx_ports.size() == 0) begin
    fail($sformatf("tile %0d receives no TT message in the image", tile));
    return;
  end
  if (busy) begin
    be.lossy[tile] = 1;
    be.hold[tile]  = 1;
  end
  reader_pause[tile] = 1;
  wait_port_idle(tile);

  // an RX read held open by RREADY, and a window read in its access phase
  if (busy) begin
    axi[tile].ready_low_pct = 95;
    fork
      begin
        tb_axi_txn txn;
        axi[tile].read_burst(rx_buf_addr(rx_ports[0]), RxWords, txn, AxiBurstIncr, 1);
      end
    join_none
    await_open_read(tile, open_read);
    if (open_read == null) begin
      fail($sformatf("tile %0d: no AXI read could be held open for its reset", tile));
      return;
    end
    @(negedge clk_noc);
    apb_open(window_reg(tile, window));
    if (open_read.done) fail($sformatf("tile %0d: the AXI read closed before its reset, the case is not reached", tile));
  end else axi[tile].tick();
  aresetn[tile] = 1'b0;

  // the window read is not affected
  if (busy) begin
    axi[tile].ready_low_pct = 30;
    apb_close(value, err, done);
    if (!done) fail($sformatf("tile %0d: WINDOW read open at its reset never completed", tile));
    else if (err) fail($sformatf("tile %0d: WINDOW read open at its reset ended with PSLVERR", tile));
    else if (value != 32'(ppn_model_window(tile, window)))
      fail($sformatf("tile %0d: WINDOW %0d read 0x%08h across its reset, 0x%08h expected", tile, window, value,
                     ppn_model_window(tile, window)));
  end
  axi[tile].tick(4 + rnd(40));
  if (busy && !open_read.lost) fail($sformatf("tile %0d: the read open at its reset was not lost", tile));
  clear_handshakes(tile);

  // release on a falling edge of the tile clock, so the reset ends on the second rising edge after it
  aresetn[tile] = 1'b1;
  released = $realtime;
  ended = released + 3 * tile_half_period[tile];
  fork
    begin
      axi[tile].tick(ResetReleaseCycles);
      presented = $realtime;
      fork
        write_tx(tile, port, tx_words(images, tile, port), write_txn, 1);
        if (busy) read_rx(tile, rx_ports[rnd(rx_ports.size())], read_txn, 1);
        else axi[tile].read_burst(AxiTileStatus, 1, read_txn, AxiBurstIncr, 1);
      join
    end
    begin
      @(negedge clk_noc);
      while ($realtime + NocHalfPeriod <= ended) @(negedge clk_noc);
      apb_read_timed(tile_reg(tile, TileStat), $sformatf("TILE_STAT read of tile %0d after its reset", tile), 1, value,
                     err);
      if (err) fail($sformatf("tile %0d: TILE_STAT read after its reset: PSLVERR", tile));
      else if (value[TileStatusRunning] != busy)
        fail($sformatf("tile %0d: TILE_STAT 0x%08h after its reset, running %0b expected", tile, value, busy));
      apb.apb_read(window_reg(tile, window), value, err);
      if (err || value != 32'(ppn_model_window(tile, window)))
        fail($sformatf("tile %0d: WINDOW %0d read 0x%08h err %0b after its reset, 0x%08h expected", tile, window, value,
                       err, ppn_model_window(tile, window)));
    end
  join
  check_accept($sformatf("tile %0d AW after its reset", tile), tile, ended, presented, aw_first[tile]);
  check_accept($sformatf("tile %0d AR after its reset", tile), tile, ended, presented, ar_first[tile]);
  if (w_first[tile] != 0 && w_first[tile] < aw_first[tile])
    fail($sformatf("tile %0d: W beat taken at %0t before its AW at %0t", tile, w_first[tile], aw_first[tile]));
  if (write_txn.lost || write_txn.resp[0] != AxiRespOkay)
    fail($sformatf("tile %0d: TX write in the first cycle after its reset not served", tile));
  if (read_txn.lost || read_txn.worst_resp() != AxiRespOkay)
    fail($sformatf("tile %0d: read in the first cycle after its reset not served", tile));
  else if (!busy && read_txn.data[0][TileStatusRunning])
    fail($sformatf("tile %0d: TILE_STATUS 0x%016h before the start, not running expected", tile, read_txn.data[0]));
  reader_pause[tile] = 0;
  if (busy) be.hold[tile] = 0;
endtask

// tile_release: one tile's reset alone on an idle block and in mid-traffic
task automatic test_tile_release();
  tb_image image;
  tb_image images[$];
  int tile = rnd(N);
  bit ok;

  arm_watchdog(400000);
  power_on_reset();

  // idle: loaded, not started, no access open
  firmware_load(case_path("IMAGE", "dense.txt"), 1, image);
  if (image == null) return;
  images.push_back(image);
  noc_cycles(100 + rnd(400));
  tile_reset_episode(tile, 0, images);

  // TT and BE traffic, an AXI read and an APB read open
  write_all_tx(images);
  firmware_commit(1, ok);
  if (!ok) return;
  scoreboard.start(last_epoch, image);
  arm_watchdog(longint'(20) * image.cycle_len + 400000);
  start_be();
  start_traffic(images);
  wait_cycles_of_schedule(2);
  noc_cycles(rnd(image.cycle_len));
  tile_reset_episode(tile, 1, images);
  wait_cycles_of_schedule(2);
  stop_traffic();
  be.drain(100000);
  note(be.summary());
  check_be_drops();
  if (reads_done[tile] == 0) fail($sformatf("tile %0d: no RX read completed", tile));
  check_health();
endtask

initial begin
  wait (test_go);
  if (test_name == "noc_release") begin
    test_matched++;
    test_noc_release();
    test_done = 1'b1;
  end
end

initial begin
  wait (test_go);
  if (test_name == "tile_release") begin
    test_matched++;
    test_tile_release();
    test_done = 1'b1;
  end
end

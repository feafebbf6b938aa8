// tile_reset_slow_read: tile resets of every length while BE_RX reads wait on RREADY at a slow tile clock
tb_axi_txn slow_reads[$];
int        slow_reads_running;

task automatic slow_read(int tile);
  tb_axi_txn txn;
  slow_reads_running++;
  axi[tile].read_burst(AxiBeRx, 1 + MaxWords, txn, AxiBurstIncr, 1);
  slow_reads.push_back(txn);
  slow_reads_running--;
endtask

function automatic int slow_reads_accepted(int tile);
  int count = 0;
  foreach (axi[tile].reads_open[i]) if (axi[tile].reads_open[i].accepted) count++;
  return count;
endfunction

// Two reads of nine beats are held by RREADY, more than the read-data crossing holds. The reset starts at a random
// point of the NoC cycle and lasts the given number of NoC cycles, so it ends at any phase of the tile clock.
task automatic slow_read_episode(int tile, int reset_cycles);
  logic [63:0] count;
  logic [1:0] resp;
  logic [31:0] drops;
  int waited = 0;
  realtime released;

  be.mute[tile] = 1;
  wait_port_idle(tile);
  do begin
    axi[tile].read_word(AxiBeRxCount, count, resp);
    if (resp !== AxiRespOkay) fail($sformatf("tile %0d: BE_RX_COUNT read response %0d", tile, resp));
    axi[tile].tick(8);
  end while (count < 2 && ++waited < 400);
  if (count < 2) fail($sformatf("tile %0d: only %0d BE packets queued after %0d reads", tile, count, waited));

  axi[tile].outstanding = tb_axi_master::MaxOutstanding;
  axi[tile].ready_low_pct = 100;
  fork
    slow_read(tile);
    slow_read(tile);
  join_none
  waited = 0;
  while (slow_reads_accepted(tile) < 2 && waited++ < 2000) axi[tile].tick();
  if (slow_reads_accepted(tile) < 2) begin
    fail($sformatf("tile %0d: %0d of two BE_RX reads accepted with RREADY low", tile, slow_reads_accepted(tile)));
    return;
  end
  noc_cycles(40 + rnd(40));
  if (axi[tile].vif.req.r_ready !== 1'b0) fail($sformatf("tile %0d: RREADY not held low", tile));

  #(1 + rnd(2 * NocHalfPeriod - 2));
  aresetn[tile] = 1'b0;
  #(reset_cycles * 2 * NocHalfPeriod);
  aresetn[tile] = 1'b1;
  released = $realtime;
  axi[tile].lose_open();
  while (slow_reads_running != 0) @(negedge clk_noc);

  // both reads are lost with the port, and each may have taken its packet
  foreach (slow_reads[i]) begin
    if (!slow_reads[i].lost)
      fail($sformatf("tile %0d: BE_RX read with RREADY low completed across the reset (%0d beats)", tile,
                     slow_reads[i].data.size()));
    else if (slow_reads[i].data.size() != 0)
      fail($sformatf("tile %0d: %0d beats taken with RREADY low", tile, slow_reads[i].data.size()));
    else be.read_lost(tile, slow_reads[i]);
  end
  slow_reads.delete();
  axi[tile].ready_low_pct = 30;
  axi[tile].outstanding = 1;
  while ($realtime < latest_accept(tile, released + 4 * tile_half_period[tile])) @(negedge clk_noc);
  be.mute[tile] = 0;
  noc_cycles(1500);
  apb.read_ok(tile_reg(tile, TileBeDrops), drops);
  note($sformatf("tile %0d, clock period %0d ps, reset of %0d NoC cycles (%0.2f tile cycles): BE_DROPS %0d, %s", tile,
                 2 * tile_half_period[tile], reset_cycles, reset_cycles * NocHalfPeriod / real'(tile_half_period[tile]),
                 drops, be.summary()));
endtask

task automatic test_tile_reset_slow_read();
  tb_image image;
  tb_image images[$];
  int tile = random_tile(-1, -1);
  int source;
  int half_periods[$] = '{2 * NocHalfPeriod, 3 * NocHalfPeriod, 13 * NocHalfPeriod / 5};
  int lengths[$] = '{1, 2, 5, 40};
  logic [31:0] drops;

  tile_half_period[tile] = half_periods[0];
  note($sformatf("tile %0d, clock periods %0d, %0d and %0d ps against %0d ps of clk_noc", tile, 2 * half_periods[0],
                 2 * half_periods[1], 2 * half_periods[2], 2 * NocHalfPeriod));
  arm_watchdog(400000);
  power_on_reset();
  bring_up(case_path("IMAGE", "dense.txt"), 1, image);
  if (image == null) return;
  images.push_back(image);
  arm_watchdog(200000);

  // TT readers everywhere but the tile, BE load from every other tile and one source that sends only to it
  reader_pause[tile] = 1;
  start_traffic(images);
  be = new(axi);
  be.pause[tile] = 1;
  be.lossy_dst[tile] = 1;
  do source = rnd(N); while (source == tile);
  be.dst_fixed[source] = tile;
  be.start();
  wait_cycles_of_schedule(1);

  foreach (half_periods[p]) begin
    if (p != 0) begin
      be.mute[tile] = 1;
      wait_port_idle(tile);
      tile_half_period[tile] = half_periods[p];
      axi[tile].tick(4);
      be.mute[tile] = 0;
    end
    foreach (lengths[i]) slow_read_episode(tile, lengths[i]);
  end

  // every packet to the tile read whole or counted in its BE_DROPS, and no other packet lost
  stop_traffic();
  be.drain(100000);
  note(be.summary());
  apb.read_ok(tile_reg(tile, TileBeDrops), drops);
  note($sformatf({"tile %0d: %0d packets of %0d flits lost, %0d excused by reads cut off by its resets, ",
                  "at least %0d flits not removed by those reads, BE_DROPS %0d"}, tile, be.lost,
                 be.lost_flits_to[tile], be.excused, be.least_unexcused_flits(tile), drops));
  if (be.least_unexcused_flits(tile) > drops)
    fail($sformatf("tile %0d: at least %0d flits of lost BE packets to it, but its BE_DROPS counts %0d", tile,
                   be.least_unexcused_flits(tile), drops));
  if (be.lost_flits != be.lost_flits_to[tile])
    fail($sformatf("%0d flits of BE packets lost to other tiles", be.lost_flits - be.lost_flits_to[tile]));
  if (be.received_at[tile] == 0) fail($sformatf("tile %0d: no BE packet read", tile));
  for (int t = 0; t < N; t++) if (t != tile && reads_done[t] == 0) fail($sformatf("tile %0d: no RX read completed", t));
  check_health();
endtask

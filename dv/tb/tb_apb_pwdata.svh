// apb_read_pwdata: reads with a new PWDATA value in every cycle of the access
bit          pwdata_watch;
bit          pwdata_open;
logic [31:0] pwdata_last;
int          pwdata_cycles;
int          pwdata_repeats;
int          pwdata_waits;

// every cycle of a read, setup included, is sampled, and a cycle that repeats the PWDATA of the one before counts
always @(posedge clk_noc) begin
  if (pwdata_watch && apb_req.psel && !apb_req.pwrite) begin
    if (pwdata_open && apb_req.pwdata == pwdata_last) pwdata_repeats++;
    pwdata_cycles++;
    if (apb_req.penable && !apb_rsp.pready) pwdata_waits++;
    pwdata_last = apb_req.pwdata;
    pwdata_open = !(apb_req.penable && apb_rsp.pready);
  end else pwdata_open = 0;
end

task automatic test_apb_read_pwdata();
  int tiles[$] = '{0, 5, 10, 15};
  int extra;
  logic [9:0] roots[2][N][NumModes];
  logic [31:0] plain_addr[$] = '{RegGuardLimit, RegBeStallLimit, RegDiagThreshold};
  logic [31:0] plain_mask[$] = '{32'hF, 32'hFFFF, 32'hFF};
  logic [31:0] plain_value[$];
  logic [31:0] value;
  int order[$];
  int reads = 0;

  arm_watchdog(200000);
  power_on_reset();
  do extra = rnd(N); while (extra inside {tiles});
  tiles.push_back(extra);

  // GUARD_ROOT entries of both banks and three plain registers, written with PWDATA as usual
  for (int bank = 0; bank < 2; bank++) begin
    apb.write_ok(RegSchedBankSel, bank);
    foreach (tiles[i])
      for (int mode = 0; mode < NumModes; mode++) begin
        roots[bank][tiles[i]][mode] = 10'(1 + rnd(1023));
        apb.write_ok(guard_root_reg(tiles[i], mode), 32'(roots[bank][tiles[i]][mode]));
      end
  end
  foreach (plain_addr[i]) begin
    plain_value.push_back(32'(1 + rnd(int'(plain_mask[i]))));
    apb.write_ok(plain_addr[i], plain_value[i]);
  end

  // the same values read back, PWDATA changing in every cycle of each read
  pwdata_cycles = 0;
  pwdata_repeats = 0;
  pwdata_waits = 0;
  pwdata_watch = 1;
  apb.read_noise = 1;
  for (int bank = 0; bank < 2; bank++) begin
    apb.write_ok(RegSchedBankSel, bank);
    order.delete();
    for (int k = 0; k < tiles.size() * NumModes; k++) order.push_back(k);
    order.shuffle();
    foreach (order[k]) begin
      int tile = tiles[order[k] / NumModes];
      int mode = order[k] % NumModes;
      apb.read_ok(guard_root_reg(tile, mode), value);
      reads++;
      if (value != 32'(roots[bank][tile][mode]))
        fail($sformatf("bank %0d tile %0d GUARD_ROOT %0d reads 0x%08h, 0x%08h written", bank, tile, mode, value,
                       roots[bank][tile][mode]));
      if (k % 4 == 0) begin
        int index = rnd(plain_addr.size());
        apb.read_ok(plain_addr[index], value);
        reads++;
        if (value != plain_value[index])
          fail($sformatf("register 0x%03h reads 0x%08h, 0x%08h written", plain_addr[index], value, plain_value[index]));
      end
    end
  end
  apb.read_ok(RegId, value);
  reads++;
  if (value != IdValue) fail($sformatf("ID reads 0x%08h", value));
  apb.read_noise = 0;
  pwdata_watch = 0;

  note($sformatf("%0d reads over %0d cycles, %0d of them wait states, PWDATA repeated in %0d", reads, pwdata_cycles,
                 pwdata_waits, pwdata_repeats));
  if (pwdata_repeats != 0) fail($sformatf("PWDATA held in %0d cycles of a read", pwdata_repeats));
  if (pwdata_cycles < 2 * reads) fail($sformatf("%0d read cycles for %0d reads, at least two each expected",
                                                 pwdata_cycles, reads));
  if (pwdata_waits == 0) fail("no read had a wait state, the tile config bus was never waited for");
  check_error_counters();
endtask

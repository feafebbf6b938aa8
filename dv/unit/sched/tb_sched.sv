module tb_sched;

  import ppn_pkg::*;

  localparam int unsigned TileId = 5;
  localparam int unsigned NumValidModes = 4;
  localparam int unsigned LongMode = 3;
  localparam int unsigned LongChain = 8;
  localparam int unsigned StartLead = 300;
  localparam int unsigned WatchdogCycles = 600_000;
  localparam int unsigned AckTimeout = 200;
  localparam int unsigned Margin = 32;
  localparam int unsigned RxLatency = 2;

  typedef struct {
    int unsigned kind;
    int unsigned instant;
    int unsigned dst;
    int unsigned port;
    int unsigned route;
    int unsigned words_m1;
    int unsigned op;
    int unsigned level;
    int unsigned addr;
  } list_ent_t;

  // what a stopped tile hears in its cycle, as its agent presents it
  typedef enum int unsigned {
    JoinEarly,
    JoinEdge,
    JoinLate,
    JoinNone,
    JoinRefused,
    JoinCases
  } join_e;

  // load the monitor's RX walker puts on the bank RAM port
  typedef enum int unsigned {
    RxOff,
    RxLight,
    RxHeavy,
    RxAdverse
  } rx_load_e;

  // header faults written into an image
  typedef enum int unsigned {
    HeaderGood,
    HeaderInvalid,
    HeaderTxRoot,
    HeaderBranchRoot
  } header_fault_e;

  typedef struct {
    int unsigned mask;
    int unsigned match;
    int unsigned target;
    int unsigned addr;
  } chain_ent_t;

  logic                clk;
  logic                rst_n;
  ppn_ctl_t            ctl;
  ppn_time_t           tm;
  ppn_time_t           tm_next;
  logic         [ 7:0] agreed_ctx;
  logic                decision_ok;
  logic                decision_heard;
  logic         [ 2:0] decision_mode;
  logic                branch_now;
  logic         [19:0] branch_instant_out;
  logic                rx_req;
  logic         [10:0] rx_addr;
  logic                rx_gnt;
  logic                rx_rsp_valid;
  logic         [69:0] rx_rsp_data;
  logic                rx_rsp_fatal;
  logic                decision_slot;
  ppn_cfg_req_t        cfg_req;
  ppn_cfg_rsp_t        cfg_rsp;
  ppn_inj_cmd_t        inj_cmd;
  logic         [19:0] cycle_last;
  logic                running;
  logic                active;
  logic                waiting;
  logic                bank;
  logic                bank_valid;
  logic         [ 2:0] mode;
  logic                tt_stopped;
  logic                overrun;
  logic                ecc_corrected;
  logic                ecc_fatal;
  logic                power_valid;
  logic         [ 1:0] power_op;
  logic         [ 3:0] power_level;

  ppn_sched #(
      .Cfg   (PpnDefaultCfg),
      .TileId(TileId)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .ctl_i           (ctl),
      .time_i          (tm),
      .time_next_i     (tm_next),
      .context_i       (agreed_ctx),
      .decision_ok_i   (decision_ok),
      .decision_heard_i(decision_heard),
      .decision_mode_i (decision_mode),
      .branch_now_o    (branch_now),
      .branch_instant_o(branch_instant_out),
      .cfg_req_i       (cfg_req),
      .cfg_rsp_o       (cfg_rsp),
      .rx_req_i        (rx_req),
      .rx_addr_i       (rx_addr),
      .rx_gnt_o        (rx_gnt),
      .rx_rsp_valid_o  (rx_rsp_valid),
      .rx_rsp_data_o   (rx_rsp_data),
      .rx_rsp_fatal_o  (rx_rsp_fatal),
      .inj_cmd_o       (inj_cmd),
      .decision_slot_o (decision_slot),
      .cycle_last_o    (cycle_last),
      .running_o       (running),
      .active_o        (active),
      .waiting_o       (waiting),
      .bank_o          (bank),
      .bank_valid_o    (bank_valid),
      .mode_o          (mode),
      .tt_stopped_o    (tt_stopped),
      .overrun_o       (overrun),
      .ecc_corrected_o (ecc_corrected),
      .ecc_fatal_o     (ecc_fatal),
      .power_valid_o   (power_valid),
      .power_op_o      (power_op),
      .power_level_o   (power_level)
  );

  // image held by the testbench
  int unsigned            cycle_len            [        2];
  bit                     mode_ok              [        2] [   8];
  list_ent_t              tx_list              [        2] [   8] [$];
  chain_ent_t             chain                [        2] [   8] [$];
  int unsigned            branch_instant       [        2] [   8];
  logic            [69:0] image                [        2] [1024];
  bit                     image_used           [        2] [1024];
  int unsigned            tx_root              [        2] [   8];
  int unsigned            tx_pairs             [        2] [   8];
  int unsigned            branch_root          [        2] [   8];

  // deliberate schedule faults, cleared by build_image
  header_fault_e          header_fault         [        2] [   8];
  int                     tx_bad_next          [        2] [   8];
  int unsigned            chain_tail_next      [        2] [   8];

  // expected fire per bank, mode and tick, in list order up to any overrun point
  int                     fire_index           [        2] [   8] [int unsigned];

  // expected replication marking per list position, and what the run has shown of it
  bit                     exp_paired           [        2] [   8] [$];
  bit                     exp_copy             [        2] [   8] [$];
  int unsigned            pairs_fired;
  int unsigned            pairs_power_between;
  int unsigned            pairs_twice;
  int unsigned            unmarked_fired;
  int unsigned            marking_changes;
  int unsigned            commit_marking_changes;
  int unsigned            pair_flushes;
  int unsigned            copy_b_count         [16];
  int unsigned            cycle_marking;
  bit                     cycle_marking_known;
  int unsigned            overrun_after        [        2] [   8];

  // reference state
  bit                     model_on;
  int unsigned            model_bank;
  int unsigned            model_mode;
  int unsigned            model_next;
  bit                     model_skip;
  bit                     model_skip_next;
  bit                     model_stopped;
  bit                     allow_stop;
  bit                     commit_armed;
  int unsigned            commit_bank;
  longint unsigned        commit_cycle;
  bit                     modes_seen           [        8];
  int unsigned            deadline_tick;
  longint unsigned        deadline_cycle;
  bit                     deadline_on;
  bit                     earliest_on;
  longint unsigned        earliest_cycle;
  int unsigned            earliest_tick;
  bit                     expect_overrun;
  bit                     power_strict;
  longint unsigned        stop_cycle;
  int unsigned            stop_tick;
  int unsigned            stopped_switches;
  int unsigned            start_lead;

  // late start: the epoch passes unseen, then a resync sets the time at a chosen tick
  bit                     hold_epoch;
  bit                     late_set;
  longint unsigned        late_cycle;
  int unsigned            late_tick;
  bit                     model_late;
  bit                     model_late_pending;
  bit                     late_join_now;
  int unsigned            late_net;
  int unsigned            late_joins;
  int unsigned            late_waits;
  int unsigned            late_refusals;

  // the network's mode, which a tile that missed a decision no longer follows
  int unsigned            net_mode;
  int unsigned            net_next;

  // decision as the agent presents it in the current cycle
  join_e                  join_case;
  bit                     join_active;
  bit                     heard_on;
  int unsigned            heard_from;
  bit                     join_ok;
  logic            [ 7:0] join_ctx;
  bit                     join_forced;
  join_e                  join_force_case;
  logic            [ 7:0] join_force_ctx;
  int unsigned            join_count           [JoinCases];
  int unsigned            rejoins;
  int unsigned            rejoins_moved;
  int unsigned            rejoins_across;
  bit                     random_drops;
  int unsigned            stale_power;
  int unsigned            stopped_power;
  int unsigned            skip_power;
  int unsigned            stopped_commits;
  int unsigned            branch_pulses;
  int unsigned            branch_pulse_tick;
  int unsigned            branch_pulse_instant;
  bit                     measure_slack;
  int                     min_slack;

  // driver requests to the context process
  bit                     force_switch;
  bit                     long_walk;
  bit                     drop_decision;
  bit                     ctx_hold;
  logic            [ 7:0] ctx_value;

  // RX walker model
  rx_load_e               rx_load;
  bit                     rx_pause;
  bit                     rx_inflight;
  bit                     rx_granted;
  int unsigned            rx_wait;
  longint unsigned        rx_due;
  int unsigned            rx_bank_q;
  int unsigned            rx_entry_q;
  bit                     rx_avoid             [        2] [1024];
  bit                     rx_force;
  int unsigned            rx_force_bank;
  int unsigned            rx_force_entry;
  int unsigned            rx_reads;
  int unsigned            rx_waits;
  int unsigned            rx_fatals;
  int unsigned            decision_slots;
  int unsigned            stopped_slots;
  int                     head_slack;

  // counters
  int unsigned            cycles;
  int unsigned            tx_fired;
  int unsigned            power_fired;
  int unsigned            zero_fired;
  int unsigned            after_zero_fired;
  int unsigned            long_taken;
  int unsigned            switches;
  int unsigned            commits_done;
  int unsigned            commit_switches;
  int unsigned            corrected_count;
  int unsigned            skipped_cycles;
  bit                     cfg_outstanding;
  logic            [69:0] last_rdata;
  bit                     last_err;
  int unsigned            start_count;
  int unsigned            fault_cases;
  int unsigned            seed;

  task automatic fail(input string msg);
    $display("FAIL tb_sched: %s (cycle %0d tick %0d time %0t)", msg, tm.cycle, tm.tick, $time);
    $fatal(1, "tb_sched failed");
  endtask

  // clock and watchdog
  initial begin
    clk    = 1'b0;
    cycles = 0;
    forever begin
      #5 clk = ~clk;
      if (clk) begin
        cycles++;
        if (cycles > WatchdogCycles) begin
          fail("watchdog expired");
        end
      end
    end
  end

  // secded as the specification states it
  function automatic int unsigned data_position(int unsigned index);
    int unsigned position = 2;
    for (int unsigned n = 0; n <= index; n++) begin
      position++;
      while ((position & (position - 1)) == 0) begin
        position++;
      end
    end
    return position;
  endfunction

  function automatic logic [77:0] encode(logic [69:0] data);
    logic [7:0] check;
    check = '0;
    for (int unsigned i = 0; i < 7; i++) begin
      for (int unsigned j = 0; j < 70; j++) begin
        if (((data_position(j) >> i) & 1) != 0) begin
          check[i] ^= data[j];
        end
      end
    end
    check[7] = ^{data, check[6:0]};
    return {check, data};
  endfunction

  // entry layouts as the specification states them
  function automatic logic [69:0] pack_header(int unsigned txr, int unsigned brr, bit valid,
                                              int unsigned pairs);
    logic [69:0] e;
    e = '0;
    e[9:0] = txr[9:0];
    e[19:10] = 10'd0;
    e[29:20] = brr[9:0];
    e[30] = valid;
    // every mode of these images takes its branch by agreement
    e[31] = 1'b1;
    e[47:32] = pairs[15:0];
    // RX marking belongs to the monitor and must not reach the TX side
    e[63:48] = ~pairs[15:0];
    return e;
  endfunction

  function automatic logic [69:0] pack_list(list_ent_t x, int unsigned next);
    logic [69:0] e;
    e = '0;
    e[1:0] = x.kind[1:0];
    e[21:2] = x.instant[19:0];
    e[31:22] = next[9:0];
    if (x.kind == 3) begin
      e[33:32] = x.op[1:0];
      e[37:34] = x.level[3:0];
    end else begin
      e[57:32] = x.route[25:0];
      e[61:58] = x.dst[3:0];
      e[66:62] = x.port[4:0];
      e[69:67] = x.words_m1[2:0];
    end
    return e;
  endfunction

  function automatic logic [69:0] pack_branch(int unsigned instant, chain_ent_t c,
                                              int unsigned next);
    logic [69:0] e;
    e = '0;
    e[1:0] = 2'd2;
    e[21:2] = instant[19:0];
    e[31:22] = next[9:0];
    e[39:32] = c.mask[7:0];
    e[47:40] = c.match[7:0];
    e[50:48] = c.target[2:0];
    return e;
  endfunction

  function automatic int unsigned chain_target(int unsigned b, int unsigned m, logic [7:0] ctx);
    foreach (chain[b][m][k]) begin
      if (((ctx & chain[b][m][k].mask[7:0]) == chain[b][m][k].match[7:0]) || chain[b][m][k].mask == 0) begin
        return chain[b][m][k].target;
      end
    end
    return m;
  endfunction

  // a branch instant later than the margin allows is taken at the margin
  function automatic int unsigned eval_tick(int unsigned b, int unsigned m);
    return branch_instant[b][m] < cycle_len[b] - Margin ? branch_instant[b][m] : cycle_len[b] - Margin;
  endfunction

  // a mode's lists and chain as the walkers can reach them
  function automatic bit lists_live(int unsigned b, int unsigned m);
    return mode_ok[b][m] && header_fault[b][m] != HeaderInvalid && header_fault[b][m] != HeaderTxRoot;
  endfunction

  function automatic bit chain_live(int unsigned b, int unsigned m);
    return mode_ok[b][m] && header_fault[b][m] != HeaderInvalid
        && header_fault[b][m] != HeaderBranchRoot;
  endfunction

  function automatic int unsigned max2(int unsigned a, int unsigned b);
    return a > b ? a : b;
  endfunction

  // random image for one bank, list entries at shuffled addresses
  task automatic build_image(input int unsigned b);
    int unsigned pool[$];
    for (int unsigned a = FirstListEntry; a < 1024; a++) begin
      pool.push_back(a);
    end
    pool.shuffle();
    cycle_len[b] = 200 + $urandom_range(0, 200);
    for (int unsigned a = 0; a < 1024; a++) begin
      image_used[b][a] = 1'b0;
    end
    for (int unsigned m = 0; m < 8; m++) begin
      tx_list[b][m].delete();
      chain[b][m].delete();
      mode_ok[b][m] = m < NumValidModes;
      header_fault[b][m] = HeaderGood;
      tx_bad_next[b][m] = -1;
      chain_tail_next[b][m] = 0;
    end
    for (int unsigned m = 0; m < NumValidModes; m++) begin
      int unsigned n;
      int unsigned hi;
      int unsigned t;
      int unsigned gap;
      int partner;
      // about a quarter of the buffers marked, and most marked entries followed by a partner
      tx_pairs[b][m] = $urandom_range(0, 65535) & $urandom_range(0, 65535);
      partner = -1;
      n = (m == LongMode) ? LongChain : $urandom_range(1, 4);
      hi = cycle_len[b] - max2(32, 16 + 4 * n);
      branch_instant[b][m] = (m == LongMode) ? hi : $urandom_range(hi - 60, hi);
      t = (m == 0 || $urandom_range(0, 1) == 0) ? 0 : $urandom_range(1, 12);
      gap = 3;
      while (t < branch_instant[b][m] && tx_list[b][m].size() < 14) begin
        list_ent_t x;
        x.instant = t;
        x.addr = pool.pop_front();
        if ($urandom_range(0, 4) == 0) begin
          x.kind = 3;
          x.op = $urandom_range(0, 2);
          x.level = $urandom_range(0, 15);
          x.dst = 0;
          x.port = 0;
          x.route = 0;
          x.words_m1 = 0;
          gap = (gap >= 3 && $urandom_range(0, 1) == 0) ? 1 : 2 + $urandom_range(0, 5);
          t += gap;
        end else begin
          x.kind  = 0;
          x.dst   = $urandom_range(0, 15);
          x.port  = $urandom_range(0, 19);
          if (partner >= 0 && $urandom_range(0, 3) != 0) begin
            x.port = partner;
            partner = -1;
          end else if (x.port < 16 && tx_pairs[b][m][x.port]) begin
            partner = x.port;
          end
          x.route = $urandom();
          x.route &= 32'h03FF_FFFF;
          x.words_m1 = $urandom_range(0, 7);
          x.op = 0;
          x.level = 0;
          gap = x.words_m1 + 3 + $urandom_range(0, 12);
          t += gap;
        end
        tx_list[b][m].push_back(x);
      end
      // a power entry just before the branch instant, still due when a stopped tile rejoins
      if (m != LongMode && (tx_list[b][m].size() == 0
          || tx_list[b][m][$].instant + 4 < branch_instant[b][m] - 2)) begin
        list_ent_t x;
        x.kind     = 3;
        x.instant  = branch_instant[b][m] - 2;
        x.addr     = pool.pop_front();
        x.op       = $urandom_range(0, 2);
        x.level    = $urandom_range(0, 15);
        x.dst      = 0;
        x.port     = 0;
        x.route    = 0;
        x.words_m1 = 0;
        tx_list[b][m].push_back(x);
      end
      for (int unsigned k = 0; k < n; k++) begin
        chain_ent_t c;
        c.addr = pool.pop_front();
        if (k + 1 == n) begin
          c.mask   = 0;
          c.match  = 0;
          c.target = (m == LongMode) ? 0 : $urandom_range(0, NumValidModes - 1);
        end else begin
          c.mask  = $urandom_range(1, 255);
          c.match = $urandom_range(0, 255) & c.mask;
          if (c.match == 0) begin
            c.match = c.mask & (~c.mask + 1);
          end
          c.target = $urandom_range(0, NumValidModes - 1);
        end
        // every chain can leave its mode; by default mode 0 goes to the long chain and the
        // others to mode 0
        if (k == 0 && m != LongMode) begin
          c.target = (m + $urandom_range(1, NumValidModes - 1)) % NumValidModes;
        end
        if (k + 1 == n && m != LongMode) begin
          c.target = m == 0 ? LongMode : 0;
        end
        chain[b][m].push_back(c);
      end
    end
    pack_image(b);
  endtask

  // encode the lists into entries and rebuild the expected fire table
  task automatic pack_image(input int unsigned b);
    for (int unsigned m = 0; m < 8; m++) begin
      int unsigned last;
      int unsigned ends;
      int unsigned header_tx;
      int unsigned header_branch;
      bit cut;
      bit open_pair;
      tx_root[b][m] = mode_ok[b][m] && tx_list[b][m].size() > 0 ? tx_list[b][m][0].addr : 0;
      branch_root[b][m] = mode_ok[b][m] ? chain[b][m][0].addr : 0;
      header_tx = header_fault[b][m] == HeaderTxRoot ? 5 : tx_root[b][m];
      header_branch = header_fault[b][m] == HeaderBranchRoot ? 3 : branch_root[b][m];
      image[b][m] = pack_header(header_tx, header_branch,
                                mode_ok[b][m] && header_fault[b][m] != HeaderInvalid,
                                mode_ok[b][m] ? tx_pairs[b][m] : 0);
      image_used[b][m] = 1'b1;
      fire_index[b][m].delete();
      exp_paired[b][m].delete();
      exp_copy[b][m].delete();
      overrun_after[b][m] = 0;
      cut = 1'b0;
      last = 0;
      open_pair = 1'b0;

      // the list ends at an RX or branch entry, or after a pointer into the headers
      ends = lists_live(b, m) ? tx_list[b][m].size() : 0;
      foreach (tx_list[b][m][k]) begin
        if (k < ends && (tx_list[b][m][k].kind == 1 || tx_list[b][m][k].kind == 2)) begin
          ends = k;
        end
        if (k < ends && tx_bad_next[b][m] == k) begin
          ends = k + 1;
        end
      end

      foreach (tx_list[b][m][k]) begin
        list_ent_t   x;
        int unsigned next;
        x = tx_list[b][m][k];
        next = (k + 1 < tx_list[b][m].size()) ? tx_list[b][m][k+1].addr : 0;
        if (tx_bad_next[b][m] == k) begin
          next = 6;
        end
        image[b][x.addr] = pack_list(x, next);
        image_used[b][x.addr] = 1'b1;
        exp_paired[b][m].push_back(1'b0);
        exp_copy[b][m].push_back(1'b0);
        if (k >= ends) begin
          continue;
        end
        // an entry reached after its instant is dropped and costs one tick
        if (k > 0 && x.instant <= last) begin
          if (!cut) begin
            overrun_after[b][m] = last;
          end
          cut  = 1'b1;
          last = last + 1;
        end else begin
          fire_index[b][m][x.instant] = k;
          last = x.instant;
          // a marked TX entry is copy A, unless the TX entry fired before it was a copy A
          if (x.kind == 0) begin
            exp_paired[b][m][k] = x.port < 16 && tx_pairs[b][m][x.port];
            exp_copy[b][m][k] = exp_paired[b][m][k] && open_pair;
            open_pair = exp_paired[b][m][k] && !exp_copy[b][m][k];
          end
        end
      end
      foreach (chain[b][m][k]) begin
        int unsigned next;
        next = (k + 1 < chain[b][m].size()) ? chain[b][m][k+1].addr : chain_tail_next[b][m];
        image[b][chain[b][m][k].addr] =
            pack_branch(k == 0 ? branch_instant[b][m] : 0, chain[b][m][k], next);
        image_used[b][chain[b][m][k].addr] = 1'b1;
      end
    end
  endtask

  // config bus
  task automatic cfg_access(input bit write, input bit raw, input int unsigned b,
                            input int unsigned entry, input logic [69:0] wdata,
                            output logic [69:0] rdata, output bit err);
    int unsigned waited;
    // a request for another tile or unit must not be answered
    if ($urandom_range(0, 7) == 0) begin
      @(negedge clk);
      cfg_req.valid  = 1'b1;
      cfg_req.write  = 1'b0;
      cfg_req.tile   = $urandom_range(0, 1) ? TileIdW'(TileId + 1) : TileIdW'(TileId);
      cfg_req.target = (cfg_req.tile == TileIdW'(TileId)) ? 3'(CfgWindow) : 3'(CfgSched);
      cfg_req.addr   = 12'(entry);
      @(negedge clk);
      cfg_req = '0;
      repeat (6) @(negedge clk);
    end
    @(negedge clk);
    cfg_req.valid   = 1'b1;
    cfg_req.write   = write;
    cfg_req.tile    = TileIdW'(TileId);
    cfg_req.target  = 3'(CfgSched);
    cfg_req.addr    = {raw, b[0], entry[9:0]};
    cfg_req.wdata   = wdata;
    cfg_outstanding = 1'b1;
    @(negedge clk);
    cfg_req = '0;
    waited  = 0;
    while (cfg_outstanding) begin
      @(negedge clk);
      waited++;
      if (waited > AckTimeout) begin
        fail("config access not acknowledged");
      end
    end
    rdata = last_rdata;
    err   = last_err;
  endtask

  task automatic cfg_write(input int unsigned b, input int unsigned entry, input logic [69:0] data);
    logic [69:0] rdata;
    bit err;
    cfg_access(1'b1, 1'b0, b, entry, data, rdata, err);
    if (err) begin
      fail($sformatf("write of bank %0d entry %0d refused", b, entry));
    end
    rx_avoid[b][entry] = 1'b0;
  endtask

  task automatic load_image(input int unsigned b);
    for (int unsigned a = 0; a < 1024; a++) begin
      if (image_used[b][a]) begin
        cfg_write(b, a, image[b][a]);
      end
    end
  endtask

  task automatic check_entry_read(input int unsigned b, input int unsigned a);
    logic [69:0] rdata;
    bit err;
    cfg_access(1'b0, 1'b0, b, a, '0, rdata, err);
    if (err || rdata !== image[b][a]) begin
      fail($sformatf(
           "read of bank %0d entry %0d gave %h err %0d, expected %h", b, a, rdata, err, image[b][a]
           ));
    end
  endtask

  // direct access to the macros
  function automatic logic [77:0] ram_word(int unsigned b, int unsigned a);
    return {u_dut.u_ram.u_macro_hi.mem_q[b*1024+a], u_dut.u_ram.u_macro_lo.mem_q[b*1024+a]};
  endfunction

  task automatic flip_bit(input int unsigned b, input int unsigned a, input int unsigned bitpos);
    if (bitpos < 39) begin
      u_dut.u_ram.u_macro_lo.mem_q[b*1024+a][bitpos] = ~u_dut.u_ram.u_macro_lo.mem_q[b*1024+a][bitpos];
    end else begin
      u_dut.u_ram.u_macro_hi.mem_q[b*1024+a][bitpos-39] =
          ~u_dut.u_ram.u_macro_hi.mem_q[b*1024+a][bitpos-39];
    end
  endtask

  // time base model: ppn_time's behaviour at its ports, with the next tick's time
  always_comb begin
    tm_next          = tm;
    tm_next.now      = tm.now + 1;
    tm_next.boundary = 1'b0;
    if (ctl.start) begin
      tm_next.running = 1'b0;
      tm_next.tick    = '0;
      tm_next.cycle   = '0;
    end else if (start_count != 0) begin
      if (start_count == 1 && !hold_epoch) begin
        tm_next.running  = 1'b1;
        tm_next.boundary = 1'b1;
      end
    end else if (late_set) begin
      tm_next.running  = 1'b1;
      tm_next.tick     = 20'(late_tick);
      tm_next.cycle    = 44'(late_cycle);
      tm_next.boundary = late_tick == 0;
    end else if (tm.running) begin
      if (tm.tick >= cycle_last) begin
        tm_next.tick     = '0;
        tm_next.cycle    = tm.cycle + 1;
        tm_next.boundary = 1'b1;
      end else begin
        tm_next.tick = tm.tick + 1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tm          <= '0;
      start_count <= 0;
    end else begin
      tm <= tm_next;
      if (ctl.start) begin
        start_count <= start_lead;
      end else if (start_count != 0) begin
        start_count <= start_count - 1;
      end
    end
  end

  // a running tile hears the decision early; a stopped one as its cycle's case says
  task automatic plan_cycle();
    int unsigned bi;
    join_active = model_skip && !model_stopped;
    heard_on    = 1'b1;
    heard_from  = 1;
    join_ok     = 1'b1;
    if (!join_active) begin
      return;
    end
    bi = branch_instant[model_bank][net_mode];
    if (join_forced) begin
      join_case   = join_force_case;
      join_ctx    = join_force_ctx;
      join_forced = 1'b0;
    end else begin
      join_ctx = 8'($urandom());
      unique case ($urandom_range(
          0, 9
      ))
        5: join_case = JoinEdge;
        6: join_case = JoinLate;
        7: join_case = JoinNone;
        8: join_case = JoinRefused;
        default: join_case = JoinEarly;
      endcase
    end
    unique case (join_case)
      JoinEarly: begin
        heard_from = $urandom_range(1, bi - 12);
      end
      JoinEdge: begin
        heard_from = bi;
      end
      JoinLate: begin
        heard_from = bi + 1 + $urandom_range(0, 4);
        join_ok    = 1'b0;
      end
      JoinNone: begin
        heard_on = 1'b0;
      end
      default: begin
        heard_from = $urandom_range(1, bi - 12);
        join_ok    = 1'b0;
      end
    endcase
    join_count[join_case]++;
  endtask

  // agreed_ctx and decision drivers
  always @(negedge clk) begin
    if (rst_n) begin
      decision_ok <= join_active ? join_ok : 1'b1;
      decision_heard <= model_on && tm.running && heard_on && !tm.boundary && tm.tick >= heard_from;
      decision_mode <= 3'(join_active ? net_mode : model_mode);
      if ($urandom_range(0, 15) == 0) begin
        agreed_ctx <= 8'($urandom());
      end
      if (model_on && tm.running && !join_active && chain_live(
              model_bank, model_mode
          ) && tm.tick == eval_tick(
              model_bank, model_mode
          )) begin
        if (force_switch) begin
          logic [7:0] c;
          c = 8'($urandom());
          for (int n = 0; n < 256; n++) begin
            if (chain_target(model_bank, model_mode, c) != model_mode) begin
              break;
            end
            c = c + 1;
          end
          agreed_ctx <= c;
          force_switch = 1'b0;
        end else if (long_walk && model_mode == LongMode) begin
          agreed_ctx <= '0;
        end else if ($urandom_range(0, 1) == 0) begin
          agreed_ctx <= 8'($urandom());
        end
        if (drop_decision) begin
          decision_ok <= 1'b0;
          drop_decision = 1'b0;
        end
      end

      // a stopped tile's context comes from the one decision it hears; a held context wins
      if (join_active) begin
        agreed_ctx <= join_ctx;
      end
      if (ctx_hold) begin
        agreed_ctx <= ctx_value;
      end
    end
  end

  // monitor's RX walker: one read in flight, a new request from the response tick on
  function automatic int unsigned rx_pick(int unsigned b);
    int unsigned a;
    for (int n = 0; n < 40; n++) begin
      a = $urandom_range(0, 1023);
      if (a < FirstListEntry || (image_used[b][a] && !rx_avoid[b][a])) begin
        return a;
      end
    end
    return $urandom_range(0, FirstListEntry - 1);
  endfunction

  always @(negedge clk) begin
    if (rst_n) begin
      if (rx_granted) begin
        rx_req <= 1'b0;
        rx_granted = 1'b0;
      end else if (!rx_req && (!rx_inflight || rx_rsp_valid) && !rx_pause && model_on && tm.running)
          begin
        if (rx_force) begin
          rx_bank_q  = rx_force_bank;
          rx_entry_q = rx_force_entry;
          rx_force   = 1'b0;
          rx_req <= 1'b1;
        end else if (rx_load == RxHeavy || (rx_load == RxLight && $urandom_range(
                0, 3
            ) == 0) || (rx_load == RxAdverse && u_dut.walk_req[0])) begin
          rx_bank_q  = model_bank;
          rx_entry_q = rx_pick(model_bank);
          rx_req <= 1'b1;
        end
        rx_addr <= {rx_bank_q[0], rx_entry_q[9:0]};
        rx_wait = 0;
      end
    end
  end

  // response two ticks after the grant, with the image's entry
  always @(posedge clk) begin
    int unsigned fl_bank;
    int unsigned fl_entry;
    longint unsigned ticks;
    if (rst_n) begin
      ticks++;
      if (rx_rsp_valid) begin
        if (!rx_inflight || ticks != rx_due) begin
          fail("RX response off its tick");
        end
        if (rx_rsp_fatal !== rx_avoid[fl_bank][fl_entry]) begin
          fail($sformatf("RX read of bank %0d entry %0d: fatal %0d", fl_bank, fl_entry, rx_rsp_fatal
               ));
        end
        if (!rx_rsp_fatal && rx_rsp_data !== image[fl_bank][fl_entry]) begin
          fail($sformatf(
               "RX read of bank %0d entry %0d gave %h, expected %h",
               fl_bank,
               fl_entry,
               rx_rsp_data,
               image[fl_bank][fl_entry]
               ));
        end
        if (rx_rsp_fatal) begin
          rx_fatals++;
        end
        rx_inflight = 1'b0;
      end
      if (rx_gnt && !rx_req) begin
        fail("RX grant without a request");
      end
      if (rx_req) begin
        if (rx_gnt) begin
          rx_inflight = 1'b1;
          rx_granted  = 1'b1;
          rx_due      = ticks + RxLatency;
          fl_bank     = rx_bank_q;
          fl_entry    = rx_entry_q;
          rx_reads++;
        end else begin
          rx_wait++;
          rx_waits++;
          if (rx_wait >= 2) begin
            fail("RX request not granted within two ticks");
          end
        end
      end
    end
  end

  task automatic rx_quiet();
    rx_pause = 1'b1;
    while (rx_req || rx_inflight) begin
      @(negedge clk);
    end
  endtask

  // reference check on every tick
  always @(posedge clk) begin
    if (rst_n) begin
      if (cfg_rsp.ack) begin
        if (!cfg_outstanding) begin
          fail("config acknowledge without a request");
        end
        cfg_outstanding <= 1'b0;
        last_rdata <= cfg_rsp.rdata;
        last_err <= cfg_rsp.err;
      end else if (cfg_rsp != '0) begin
        fail("config response drives data without acknowledge");
      end
      if (ecc_corrected) begin
        corrected_count++;
      end
      if (!model_on) begin
        if (inj_cmd.valid || power_valid || running) begin
          fail("activity before start");
        end
      end else if (!tm.running) begin
        if (inj_cmd.valid || power_valid || running) begin
          fail("activity before cycle 0");
        end
        if (!bank_valid || bank !== model_bank[0]) begin
          fail("bank not armed by start");
        end
      end else begin
        check_tick();
      end
    end
  end

  function automatic bit reached(longint unsigned c, int unsigned t);
    return tm.cycle > c || (tm.cycle == c && tm.tick >= t);
  endfunction

  // a stopped tile samples the decision once, at the branch instant of the decision's mode
  task automatic check_join_cycle();
    int unsigned bi;
    bi = branch_instant[model_bank][net_mode];

    // a copy heard after the margin is too late for every mode and starts no rejoin
    if (join_case == JoinNone || heard_from > cycle_len[model_bank] - Margin) begin
      if (branch_pulses != 0) begin
        fail("stopped tile sampled a decision it never heard");
      end
      return;
    end
    if (branch_pulses != 1) begin
      fail($sformatf("stopped tile sampled the decision %0d times", branch_pulses));
    end
    if (branch_pulse_instant != bi) begin
      fail($sformatf(
           "stopped tile sampled at instant %0d, the decision's mode has %0d",
           branch_pulse_instant,
           bi
           ));
    end
    if (((join_case == JoinEarly || join_case == JoinRefused) && branch_pulse_tick != bi)
        || (join_case == JoinEdge && (branch_pulse_tick < bi || branch_pulse_tick > bi + 10))
        || (join_case == JoinLate && branch_pulse_tick < heard_from)) begin
      fail($sformatf(
           "stopped tile sampled on tick %0d (case %s, heard from %0d, instant %0d)",
           branch_pulse_tick,
           join_case.name(),
           heard_from,
           bi
           ));
    end
  endtask

  task automatic check_tick();
    int unsigned t;
    int idx;
    list_ent_t x;
    bit expect_tx;
    bit expect_power;
    bit expect_slot;
    bit joined;
    bit committed;
    t = tm.tick;
    committed = 1'b0;

    // rest of the cycle in which a resync set the time: nothing runs before the next boundary
    if (model_late_pending && !tm.boundary) begin
      if (running || waiting || active || inj_cmd.valid || power_valid || decision_slot
          || branch_now) begin
        fail("activity before the first boundary after a late resync");
      end
      return;
    end

    // boundary transitions
    late_join_now = 1'b0;
    if (tm.boundary) begin
      if (tm.cycle == 0) begin
        model_mode      = 0;
        model_next      = 0;
        model_skip      = 0;
        model_skip_next = 0;
        net_mode        = 0;
        net_next        = 0;
      end else if (model_late_pending) begin
        // first waiting cycle: stopped in mode 0 of the started bank, the network elsewhere
        model_late_pending = 1'b0;
        model_late         = 1'b1;
        model_mode         = 0;
        model_next         = 0;
        model_skip         = 1;
        model_skip_next    = 1;
        net_mode           = late_net;
        net_next           = late_net;
        late_waits++;
      end else begin
        if (join_active && !allow_stop) begin
          check_join_cycle();
        end
        // ready no earlier than the boundary tick itself
        if (measure_slack && join_active && join_case == JoinEdge && net_mode == LongMode && join_ctx == 0 && head_slack < 0) begin
          min_slack = 0;
        end
        if (commit_armed && tm.cycle == commit_cycle) begin
          model_bank   = commit_bank;
          commit_armed = 1'b0;
          committed    = 1'b1;
          commits_done++;
          if (model_next != model_mode) begin
            commit_switches++;
          end
          if (model_skip_next) begin
            stopped_commits++;
          end
        end
        if (model_next != model_mode) begin
          switches++;
          if (model_stopped) begin
            stopped_switches++;
          end
        end
        model_mode      = model_next;
        model_skip      = model_skip_next;
        model_skip_next = 0;
        net_mode        = net_next;
        if (model_skip) begin
          skipped_cycles++;
        end
        if (model_late && model_skip) begin
          late_waits++;
          late_refusals++;
        end else if (model_late) begin
          model_late    = 1'b0;
          late_join_now = 1'b1;
          late_joins++;
        end
      end
      modes_seen[model_mode] = 1'b1;
      if (cycle_marking_known && tx_pairs[model_bank][model_mode] != cycle_marking && !model_skip) begin
        marking_changes++;
        if (committed) begin
          commit_marking_changes++;
        end
      end
      cycle_marking = tx_pairs[model_bank][model_mode];
      cycle_marking_known = !model_skip;
      foreach (copy_b_count[p]) begin
        copy_b_count[p] = 0;
      end
      branch_pulses = 0;
      head_slack = -1;
      plan_cycle();
      if (!model_skip && net_mode != model_mode) begin
        fail("testbench lost the network's mode");
      end
    end

    // a waiting tile is active but not running; running_o rises on tick 1 of its first cycle
    if (model_late || late_join_now) begin
      if (running) begin
        fail("running_o set on a tile waiting after a late start");
      end
    end else if (!running && !(tm.boundary && tm.cycle == 0)) begin
      fail("running_o low in a running cycle");
    end
    if (waiting !== (model_late || late_join_now) || !active) begin
      fail($sformatf("waiting_o %0d active_o %0d, expected waiting %0d", waiting, active,
                     model_late || late_join_now));
    end
    if (bank !== model_bank[0] || mode !== 3'(model_mode)) begin
      fail($sformatf(
           "bank %0d mode %0d, expected bank %0d mode %0d", bank, mode, model_bank, model_mode));
    end
    if (cycle_last !== 20'(cycle_len[model_bank] - 1)) begin
      fail("cycle_last_o does not follow the active bank");
    end

    // stop status
    if (allow_stop) begin
      if (tt_stopped && !model_skip && !model_stopped) begin
        model_stopped = 1'b1;
        stop_cycle = tm.cycle;
        stop_tick = t;
        if (earliest_on && !reached(earliest_cycle, earliest_tick)) begin
          fail("TT stopped before the fault could be seen");
        end
      end
      if (model_stopped && !tt_stopped) begin
        fail("TT stop is not sticky");
      end
      if (model_stopped && inj_cmd.valid) begin
        fail("TT message started after the stop");
      end
      if (expect_overrun && model_stopped && (!overrun || ecc_fatal)) begin
        fail($sformatf(
             "stop reported as overrun %0d fatal %0d, expected an overrun", overrun, ecc_fatal));
      end
      if (deadline_on && !tt_stopped && reached(deadline_cycle, deadline_tick)) begin
        fail("TT not stopped by the faulty entry's deadline");
      end
    end else begin
      if (tt_stopped !== (model_skip || model_stopped)) begin
        fail($sformatf(
             "tt_stopped_o %0d, expected %0d (overrun %0d fatal %0d mode %0d bank %0d)",
             tt_stopped,
             model_skip,
             overrun,
             ecc_fatal,
             model_mode,
             model_bank
             ));
      end
      if (overrun || ecc_fatal) begin
        fail("error status without a fault");
      end
    end

    // fires
    expect_tx    = 1'b0;
    expect_power = 1'b0;
    expect_slot  = 1'b0;
    if (fire_index[model_bank][model_mode].exists(t)) begin
      idx = fire_index[model_bank][model_mode][t];
      x = tx_list[model_bank][model_mode][idx];
      expect_tx    = x.kind == 0 && !tt_stopped;
      expect_power = x.kind == 3 && !model_late;
      expect_slot  = x.kind == 0 && x.port == 19 && !model_late;
    end
    if (inj_cmd.valid !== expect_tx) begin
      fail($sformatf(
           "inj_cmd_o valid %0d, expected %0d (bank %0d mode %0d)",
           inj_cmd.valid,
           expect_tx,
           model_bank,
           model_mode
           ));
    end
    if (expect_tx) begin
      if (inj_cmd.dst !== 4'(x.dst) || inj_cmd.port !== 5'(x.port)
          || inj_cmd.route !== 26'(x.route) || inj_cmd.words_m1 !== 3'(x.words_m1)
          || inj_cmd.mode !== 3'(model_mode) || inj_cmd.seq !== tm.cycle[7:0]) begin
        fail($sformatf("inj_cmd_o fields %p wrong for entry at %0d", inj_cmd, x.addr));
      end
      if (inj_cmd.paired !== exp_paired[model_bank][model_mode][idx]
          || inj_cmd.copy !== exp_copy[model_bank][model_mode][idx]) begin
        fail($sformatf(
             "entry at %0d (port %0d, marking %h) fired as paired %0d copy %0d, expected %0d %0d",
             x.addr,
             x.port,
             tx_pairs[model_bank][model_mode],
             inj_cmd.paired,
             inj_cmd.copy,
             exp_paired[model_bank][model_mode][idx],
             exp_copy[model_bank][model_mode][idx]
             ));
      end
      if (inj_cmd.copy) begin
        pairs_fired++;
        if (idx > 0 && tx_list[model_bank][model_mode][idx-1].kind == 3) begin
          pairs_power_between++;
        end
        copy_b_count[x.port]++;
        if (copy_b_count[x.port] == 2) begin
          pairs_twice++;
        end
      end else if (x.port < 16 && !inj_cmd.paired) begin
        unmarked_fired++;
      end
      tx_fired++;
      if (t == 0) begin
        zero_fired++;
      end
    end
    if (t == 1 && (expect_tx || expect_power) && fire_index[model_bank][model_mode].exists(0)) begin
      after_zero_fired++;
    end
    if (power_valid && !expect_power) begin
      fail("power entry handed on off its instant");
    end
    if (expect_power && !power_valid && (!model_stopped || power_strict)) begin
      fail("power entry not handed on at its instant");
    end
    if (power_valid && (power_op !== 2'(x.op) || power_level !== 4'(x.level))) begin
      fail("power entry fields wrong");
    end
    if (power_valid) begin
      power_fired++;
      if (tt_stopped) begin
        stopped_power++;
      end
      if (model_skip) begin
        skip_power++;
      end
      if (join_active && u_dut.u_tx.defer_q) begin
        stale_power++;
      end
    end

    // decision slots are counted on a stopped tile too
    if (decision_slot && !expect_slot) begin
      fail("decision slot off a port 19 entry");
    end
    if (expect_slot && !decision_slot && (!model_stopped || power_strict)) begin
      fail("port 19 entry fired without a decision slot");
    end
    if (decision_slot) begin
      decision_slots++;
      if (tt_stopped) begin
        stopped_slots++;
      end
    end

    // decision sampling
    if (branch_now) begin
      branch_pulses++;
      branch_pulse_tick = t;
      branch_pulse_instant = branch_instant_out;
    end
    if (!allow_stop && !join_active) begin
      if (branch_now !== (chain_live(
              model_bank, model_mode
          ) && t == eval_tick(
              model_bank, model_mode
          ))) begin
        fail($sformatf("branch_now_o %0d off the branch instant", branch_now));
      end
      if (branch_now && branch_instant_out !== 20'(branch_instant[model_bank][model_mode])) begin
        fail("branch_instant_o is not the running mode's branch instant");
      end
    end
    if (measure_slack && join_active && join_case == JoinEdge && net_mode == LongMode && join_ctx == 0 && head_slack < 0 && !tm.boundary
        && u_dut.u_tx.list_next_q && u_dut.u_tx.count_q != 0) begin
      head_slack = cycle_len[model_bank] - t;
      if (head_slack < min_slack) begin
        min_slack = head_slack;
      end
    end

    // branch instant of the running mode, or of the decision's mode on a stopped tile
    if (join_active) begin
      if (t == eval_tick(model_bank, net_mode)) begin
        net_next = chain_live(model_bank, net_mode) ?
            chain_target(model_bank, net_mode, agreed_ctx) : net_mode;
        joined = heard_on && heard_from <= branch_instant[model_bank][net_mode] && join_ok;
        model_next = joined ? net_next : model_mode;
        model_skip_next = !joined;
        if (joined) begin
          rejoins++;
          if (commit_armed && tm.cycle + 1 == commit_cycle) begin
            rejoins_across++;
          end
          if (net_mode != model_mode) begin
            rejoins_moved++;
          end
          if (net_mode == LongMode && agreed_ctx == 0) begin
            long_taken++;
          end
        end
      end
    end else if (chain_live(model_bank, model_mode) && t == eval_tick(model_bank, model_mode)) begin
      net_next = chain_target(model_bank, model_mode, agreed_ctx);
      model_next = decision_ok ? net_next : model_mode;
      model_skip_next = !decision_ok;
      if (model_mode == LongMode && agreed_ctx == 0) begin
        long_taken++;
      end
    end
  endtask

  // wait helpers
  task automatic wait_cycles(input int unsigned n);
    longint unsigned target;
    target = tm.cycle + n;
    while (tm.cycle < target) begin
      @(negedge clk);
    end
  endtask

  task automatic wait_tick(input longint unsigned c, input int unsigned t);
    while (!(tm.running && tm.cycle == c && tm.tick == t)) begin
      @(negedge clk);
    end
  endtask

  task automatic issue_start(input int unsigned b, input bit stop_allowed);
    @(negedge clk);
    ctl.start = 1'b1;
    ctl.bank  = b[0];
    @(negedge clk);
    ctl.start = 1'b0;
    model_on = 1'b1;
    model_bank = b;
    model_stopped = 1'b0;
    commit_armed = 1'b0;
    allow_stop = stop_allowed;
    join_active = 1'b0;
    heard_on = 1'b0;
    if (overrun || ecc_fatal || running || !bank_valid) begin
      fail("start did not clear status or arm the bank");
    end
  endtask

  task automatic start_bank(input int unsigned b, input bit stop_allowed);
    issue_start(b, stop_allowed);
    while (!tm.running) begin
      @(negedge clk);
    end
  endtask

  // start a bank whose epoch the tile misses, then let a resync set its time on tick t of cycle c;
  // the first waiting cycle hears the given case
  task automatic late_start(input int unsigned b, input longint unsigned c, input int unsigned t,
                            input join_e first_case);
    hold_epoch = 1'b1;
    issue_start(b, 1'b0);
    model_late = 1'b0;
    repeat (start_lead + 3 * cycle_len[b]) @(negedge clk);
    if (tm.running || running || waiting || active) begin
      fail("tile started without its epoch");
    end
    hold_epoch         = 1'b0;
    model_late_pending = 1'b1;
    late_net           = $urandom_range(0, NumValidModes - 1);
    join_forced        = 1'b1;
    join_force_case    = first_case;
    join_force_ctx     = 8'($urandom());
    late_cycle         = c;
    late_tick          = t;
    late_set           = 1'b1;
    @(negedge clk);
    late_set = 1'b0;
  endtask

  // commit pulse on a given tick of the given cycle
  task automatic commit_at(input int unsigned b, input longint unsigned n, input longint unsigned c,
                           input int unsigned t);
    wait_tick(c, t);
    ctl.commit = 1'b1;
    ctl.bank = b[0];
    ctl.commit_cycle = n;
    if (tm.cycle < n) begin
      commit_armed = 1'b1;
      commit_bank  = b;
      commit_cycle = n;
    end
    @(negedge clk);
    ctl.commit = 1'b0;
  endtask

  // schedule fault cases, each on a fresh image in the idle bank
  function automatic int unsigned free_entry(int unsigned b);
    for (int unsigned a = FirstListEntry; a < 1024; a++) begin
      if (!image_used[b][a]) begin
        image_used[b][a] = 1'b1;
        return a;
      end
    end
    return 0;
  endfunction

  function automatic chain_ent_t branch_ent(int unsigned b, int unsigned mask, int unsigned match,
                                            int unsigned target);
    chain_ent_t c;
    c.mask   = mask;
    c.match  = match;
    c.target = target;
    c.addr   = free_entry(b);
    return c;
  endfunction

  // a context that leaves mode m through its chain
  function automatic logic [7:0] leave_context(int unsigned b, int unsigned m);
    for (int c = 0; c < 256; c++) begin
      if (chain_target(b, m, 8'(c)) != m && chain_target(b, m, 8'(c)) != 0) begin
        return 8'(c);
      end
    end
    for (int c = 0; c < 256; c++) begin
      if (chain_target(b, m, 8'(c)) != m) begin
        return 8'(c);
      end
    end
    return 8'd0;
  endfunction

  function automatic void make_power(int unsigned b, int unsigned m, int unsigned k);
    tx_list[b][m][k].kind  = 3;
    tx_list[b][m][k].op    = 1;
    tx_list[b][m][k].level = 9;
  endfunction

  task automatic fault_begin(output int unsigned b);
    ctx_hold = 1'b0;
    b = model_bank ^ 1;
    build_image(b);
  endtask

  task automatic fault_start(input int unsigned b);
    pack_image(b);
    if (b == 0) begin
      ctl.cycle_last0 = 20'(cycle_len[0] - 1);
    end else begin
      ctl.cycle_last1 = 20'(cycle_len[1] - 1);
    end
    load_image(b);
    start_bank(b, 1'b1);
    start_lead = StartLead;
    stopped_switches = 0;
  endtask

  // stop window and overrun expectation, set once the new run is armed
  task automatic expect_stop(input bit early_on, input longint unsigned early_cycle,
                             input int unsigned early_tick, input longint unsigned late_cycle,
                             input int unsigned late_tick, input bit strict);
    earliest_on    = early_on;
    earliest_cycle = early_cycle;
    earliest_tick  = early_tick;
    deadline_on    = 1'b1;
    deadline_cycle = late_cycle;
    deadline_tick  = late_tick;
    expect_overrun = 1'b1;
    power_strict   = strict;
  endtask

  task automatic fault_end(input string name, input int unsigned min_switches);
    if (!model_stopped || !overrun || !tt_stopped || ecc_fatal) begin
      fail($sformatf(
           "%s: overrun %0d tt_stopped %0d ecc_fatal %0d, expected an overrun",
           name,
           overrun,
           tt_stopped,
           ecc_fatal
           ));
    end
    if (stopped_switches < min_switches) begin
      fail($sformatf(
           "%s: %0d mode switches after the stop, expected at least %0d",
           name,
           stopped_switches,
           min_switches
           ));
    end
    $display("tb_sched: %s: overrun, TT stopped from cycle %0d tick %0d, %0d mode switches after",
             name, stop_cycle, stop_tick, stopped_switches);
    fault_cases++;
  endtask

  task automatic run_switching(input int unsigned n);
    for (int unsigned i = 0; i < n; i++) begin
      force_switch = 1'b1;
      wait_cycles(1);
    end
    force_switch = 1'b0;
  endtask

  task automatic run_normal(input int unsigned n);
    for (int unsigned i = 0; i < n; i++) begin
      if ($urandom_range(0, 3) == 0) begin
        force_switch = 1'b1;
      end
      if (random_drops && $urandom_range(0, 4) == 0) begin
        drop_decision = 1'b1;
      end
      wait_cycles(1);
    end
    drop_decision = 1'b0;
  endtask

  // a context that moves mode m to the target, or -1
  function automatic int ctx_to(int unsigned b, int unsigned m, int unsigned target);
    for (int c = 0; c < 256; c++) begin
      if (chain_target(b, m, 8'(c)) == target) begin
        return c;
      end
    end
    return -1;
  endfunction

  // the tile misses the decision that moves the network to the target mode, then hears the
  // next one as the case says
  task automatic miss_into(input int unsigned target, input join_e jc, input logic [7:0] jctx);
    int c;
    c = -1;
    for (int tries = 0; tries < 20 && c < 0; tries++) begin
      wait_cycles(1);
      @(negedge clk);
      if (!model_skip && model_mode != target) begin
        c = ctx_to(model_bank, model_mode, target);
      end
      // every mode reaches mode 0, and mode 0 the long chain
      if (c < 0 && !model_skip && model_mode != 0) begin
        ctx_value = 8'(ctx_to(model_bank, model_mode, 0));
        ctx_hold  = 1'b1;
        wait_tick(tm.cycle, eval_tick(model_bank, model_mode) + 1);
        ctx_hold = 1'b0;
      end
    end
    if (c < 0) begin
      fail($sformatf("no mode leads to mode %0d", target));
    end
    ctx_value       = 8'(c);
    ctx_hold        = 1'b1;
    drop_decision   = 1'b1;
    join_forced     = 1'b1;
    join_force_case = jc;
    join_force_ctx  = jctx;
    wait_tick(tm.cycle, eval_tick(model_bank, model_mode) + 1);
    ctx_hold = 1'b0;
    if (!model_skip_next || net_next != target) begin
      fail("decision not dropped as planned");
    end
    wait_cycles(1);
  endtask

  // A start between copy A and copy B. The new bank's first TX entry is marked, so a pair left
  // open by the flush would turn it into a copy B.
  task automatic flush_mid_pair();
    int unsigned b;
    int unsigned first;
    int idx;
    bit cut_now;
    longint unsigned give_up;
    b = model_bank ^ 1;
    build_image(b);
    first = 0;
    while (tx_list[b][0][first].kind != 0) begin
      first++;
    end
    if (tx_list[b][0][first].port >= 16) begin
      tx_list[b][0][first].port = $urandom_range(0, 15);
    end
    tx_pairs[b][0][tx_list[b][0][first].port] = 1'b1;
    pack_image(b);
    if (b == 0) begin
      ctl.cycle_last0 = 20'(cycle_len[0] - 1);
    end else begin
      ctl.cycle_last1 = 20'(cycle_len[1] - 1);
    end
    load_image(b);
    cut_now  = 1'b0;
    give_up  = tm.cycle + 40;
    while (!cut_now) begin
      @(negedge clk);
      // no pair in the running image: start the prepared bank, whose mode 0 has one, and count
      // nothing, so that the caller tries again on it
      if (tm.cycle > give_up) begin
        start_bank(b, 1'b0);
        run_normal(4);
        return;
      end
      if (inj_cmd.valid && fire_index[model_bank][model_mode].exists(tm.tick)) begin
        idx = fire_index[model_bank][model_mode][tm.tick];
        if (exp_paired[model_bank][model_mode][idx] && !exp_copy[model_bank][model_mode][idx]) begin
          for (int k = idx + 1; k < tx_list[model_bank][model_mode].size(); k++) begin
            if (tx_list[model_bank][model_mode][k].kind == 0) begin
              cut_now = exp_copy[model_bank][model_mode][k];
              break;
            end
          end
        end
      end
    end
    start_bank(b, 1'b0);
    pair_flushes++;
    run_normal(4);
  endtask

  initial begin
    logic [69:0] rdata;
    bit err;
    int unsigned flipped[$];
    int unsigned fb;
    int unsigned fa;
    longint unsigned n;
    list_ent_t x;
    int unsigned b;
    int unsigned k;
    chain_ent_t c;

    if (!$value$plusargs("SEED=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("tb_sched: seed %0d", seed);

    rst_n = 1'b0;
    ctl = '0;
    cfg_req = '0;
    agreed_ctx = '0;
    decision_ok = 1'b1;
    model_on = 1'b0;
    allow_stop = 1'b0;
    deadline_on = 1'b0;
    deadline_cycle = 0;
    earliest_on = 1'b0;
    expect_overrun = 1'b0;
    power_strict = 1'b0;
    decision_heard = 1'b0;
    decision_mode = '0;
    join_active = 1'b0;
    heard_on = 1'b0;
    heard_from = 0;
    join_ok = 1'b1;
    join_forced = 1'b0;
    random_drops = 1'b0;
    measure_slack = 1'b0;
    min_slack = 1 << 20;
    head_slack = -1;
    rx_req = 1'b0;
    rx_addr = '0;
    rx_load = RxLight;
    rx_pause = 1'b0;
    rx_force = 1'b0;
    rx_inflight = 1'b0;
    rx_granted = 1'b0;
    start_lead = StartLead;
    hold_epoch = 1'b0;
    late_set = 1'b0;
    late_cycle = 0;
    late_tick = 0;
    model_late = 1'b0;
    model_late_pending = 1'b0;
    late_join_now = 1'b0;
    late_net = 0;
    late_joins = 0;
    late_waits = 0;
    late_refusals = 0;
    ctx_hold = 1'b0;
    ctx_value = '0;
    fault_cases = 0;
    force_switch = 1'b0;
    long_walk = 1'b0;
    drop_decision = 1'b0;
    cfg_outstanding = 1'b0;
    ctl.cycle_last0 = '0;
    ctl.cycle_last1 = '0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);
    if (bank_valid || running || tt_stopped || overrun || ecc_fatal) begin
      fail("status after reset");
    end

    // load both banks, read some entries back, then start bank 0
    build_image(0);
    build_image(1);
    ctl.cycle_last0 = 20'(cycle_len[0] - 1);
    ctl.cycle_last1 = 20'(cycle_len[1] - 1);
    load_image(0);
    load_image(1);
    for (int unsigned i = 0; i < 20; i++) begin
      fb = $urandom_range(0, 1);
      fa = $urandom_range(0, 1023);
      if (image_used[fb][fa]) begin
        check_entry_read(fb, fa);
      end
    end
    for (int unsigned m = 0; m < 8; m++) begin
      check_entry_read(0, m);
    end
    start_bank(0, 1'b0);
    $display("tb_sched: started bank 0, cycle lengths %0d and %0d", cycle_len[0], cycle_len[1]);

    // normal running with mode switches and long chain walks
    long_walk = 1'b1;
    run_normal(30);

    // commit arriving at the latest tick, with a forced mode switch in cycle n - 1
    n = tm.cycle + 2;
    commit_at(1, n, n - 1, 2);
    force_switch = 1'b1;
    wait_cycles(3);
    if (bank !== 1'b1 || commits_done != 1 || commit_switches != 1) begin
      fail("commit to bank 1 not applied together with the mode switch");
    end

    // reload bank 0 while bank 1 runs, then commit written late in cycle n - 2
    build_image(0);
    ctl.cycle_last0 = 20'(cycle_len[0] - 1);
    load_image(0);
    n = tm.cycle + 3;
    commit_at(0, n, n - 2, cycle_len[model_bank] - 1);
    run_normal(5);
    if (bank !== 1'b0 || commits_done != 2) begin
      fail("commit to bank 0 not applied");
    end

    // a commit whose cycle has passed is ignored
    n = tm.cycle + 1;
    commit_at(1, n, n, 5);
    run_normal(3);
    if (bank !== 1'b0 || commits_done != 2) begin
      fail("late commit was applied");
    end

    // missing decision stops TT for one cycle
    wait_cycles(1);
    drop_decision = 1'b1;
    run_normal(4);
    if (skipped_cycles == 0) begin
      fail("missing decision did not stop a cycle");
    end
    run_normal(6);

    // a commit reaches a tile stopped in cycle n, which rejoins from the new bank
    n = tm.cycle + 3;
    commit_at(1, n, n - 2, 5);
    wait_tick(n - 1, 1);
    drop_decision   = 1'b1;
    join_forced     = 1'b1;
    join_force_case = JoinEarly;
    join_force_ctx  = 8'($urandom());
    wait_cycles(3);
    if (bank !== 1'b1 || commits_done != 3 || stopped_commits != 1) begin
      fail("commit not applied on a stopped tile");
    end

    // a tile stopped in cycle n - 1 rejoins by the old bank's chain into the new bank's roots
    n = tm.cycle + 3;
    commit_at(0, n, n - 2, 5);
    drop_decision   = 1'b1;
    join_forced     = 1'b1;
    join_force_case = JoinEarly;
    join_force_ctx  = 8'($urandom());
    wait_cycles(4);
    if (bank !== 1'b0 || commits_done != 4 || rejoins_across != 1) begin
      fail("rejoin in cycle n - 1 not applied across the commit");
    end
    $display("tb_sched: commits met a stopped tile and a rejoin");

    // the network switches mode in the cycle the tile misses (F4)
    n = rejoins_moved;
    wait_cycles(1);
    force_switch    = 1'b1;
    drop_decision   = 1'b1;
    join_forced     = 1'b1;
    join_force_case = JoinEarly;
    join_force_ctx  = 8'($urandom());
    wait_cycles(3);
    if (rejoins_moved != n + 1) begin
      fail("tile did not rejoin in the network's new mode");
    end

    // a stopped cycle that hears nothing: the tile stays stopped and hands on power entries
    n = skipped_cycles;
    wait_cycles(1);
    drop_decision   = 1'b1;
    join_forced     = 1'b1;
    join_force_case = JoinNone;
    wait_tick(tm.cycle + 1, 5);
    join_forced     = 1'b1;
    join_force_case = JoinEarly;
    join_force_ctx  = 8'($urandom());
    wait_cycles(3);
    @(negedge clk);
    if (skipped_cycles < n + 2 || model_skip) begin
      fail("tile without a decision did not stay stopped, or did not rejoin");
    end

    // random losses, each stopped cycle hearing early, on the last tick, late, nothing or a refusal
    random_drops = 1'b1;
    run_normal(80);
    random_drops = 1'b0;
    for (int i = 0; i < JoinCases; i++) begin
      if (join_count[i] == 0) begin
        miss_into(0, join_e'(i), 8'($urandom()));
        run_normal(3);
      end
    end
    $display(
        "tb_sched: %0d stopped cycles: %0d early, %0d last tick, %0d late, %0d none, %0d refused; %0d rejoins, %0d into another mode",
        skipped_cycles, join_count[JoinEarly], join_count[JoinEdge], join_count[JoinLate],
        join_count[JoinNone], join_count[JoinRefused], rejoins, rejoins_moved);

    // copy on the tick before the branch instant of the longest chain, RX port loaded (F7); the
    // adverse load asks for the port whenever the scheduler does
    measure_slack = 1'b1;
    for (int unsigned i = 0; i < 8; i++) begin
      rx_load = i % 2 == 0 ? RxAdverse : RxHeavy;
      miss_into(LongMode, JoinEdge, 8'h00);
      wait_cycles(1);
      @(negedge clk);
      if (model_skip || model_mode != 0) begin
        fail("rejoin through the longest chain did not fire its tick 0 entry");
      end
      run_normal(2);
    end
    measure_slack = 1'b0;
    run_normal(10);
    rx_load = RxLight;
    $display(
        "tb_sched: rejoin on the last tick through %0d chain entries with the RX port loaded: first entry in the head slot %0d ticks before the boundary at the least",
        LongChain, min_slack);

    // single-bit errors in entries the walkers use
    wait_tick(tm.cycle + 1, 1);
    flipped.delete();
    for (int unsigned m = 0; m < NumValidModes; m++) begin
      flip_bit(0, m, $urandom_range(0, 77));
      flipped.push_back(m);
      flip_bit(0, branch_root[0][m], $urandom_range(0, 77));
      flipped.push_back(branch_root[0][m]);
      if (tx_root[0][m] != 0) begin
        flip_bit(0, tx_root[0][m], $urandom_range(0, 77));
        flipped.push_back(tx_root[0][m]);
      end
    end
    foreach (modes_seen[m]) begin
      modes_seen[m] = 1'b0;
    end
    corrected_count = 0;
    run_normal(20);
    if (corrected_count == 0) begin
      fail("no corrected entry reported");
    end
    foreach (flipped[k]) begin
      fa = flipped[k];
      for (int unsigned m = 0; m < NumValidModes; m++) begin
        if (modes_seen[m] && (fa == m || fa == branch_root[0][m] || fa == tx_root[0][m])) begin
          if (ram_word(0, fa) !== encode(image[0][fa])) begin
            fail($sformatf("entry %0d not written back after correction", fa));
          end
        end
      end
    end
    $display("tb_sched: %0d corrections in use", corrected_count);

    // config read of a corrupted entry in the inactive bank
    build_image(1);
    ctl.cycle_last1 = 20'(cycle_len[1] - 1);
    load_image(1);
    fa = tx_list[1][0][0].addr;
    fb = $urandom_range(0, 77);
    flip_bit(1, fa, fb);
    check_entry_read(1, fa);
    cfg_access(1'b0, 1'b1, 1, fa, '0, rdata, err);
    if (err || rdata[7:0] !== encode(image[1][fa]) [77:70] || rdata[69:8] !== '0) begin
      fail($sformatf(
           "raw read gave %h, expected check bits %h", rdata[7:0], encode(image[1][fa]) [77:70]));
    end
    repeat (20) @(negedge clk);
    if (ram_word(1, fa) !== encode(image[1][fa])) begin
      fail("config read did not write the corrected entry back");
    end
    cfg_access(1'b1, 1'b1, 1, fa, '0, rdata, err);
    if (!err || ram_word(1, fa) !== encode(image[1][fa])) begin
      fail("raw write was not refused");
    end

    // double-bit error in a TX entry of mode 0, needed in cycle 0
    x = tx_list[1][0][1];
    flip_bit(1, x.addr, 3);
    flip_bit(1, x.addr, 50);
    rx_avoid[1][x.addr] = 1'b1;
    deadline_on = 1'b1;
    deadline_tick = x.instant;
    start_bank(1, 1'b1);
    wait_cycles(3);
    if (!ecc_fatal || !tt_stopped || overrun) begin
      fail("double-bit error did not stop TT");
    end
    cfg_access(1'b0, 1'b0, 1, x.addr, '0, rdata, err);
    if (!err) begin
      fail("config read of an uncorrectable entry did not report an error");
    end
    cfg_write(1, x.addr, image[1][x.addr]);

    // overrun: an entry whose instant has passed when it is reached
    rx_quiet();
    x = tx_list[1][0][2];
    tx_list[1][0][2].instant = tx_list[1][0][1].instant;
    pack_image(1);
    cfg_write(1, x.addr, image[1][x.addr]);
    rx_pause = 1'b0;
    deadline_tick = overrun_after[1][0] + 4;
    start_bank(1, 1'b1);
    wait_cycles(3);
    if (!overrun || !tt_stopped || ecc_fatal) begin
      fail("overrun did not stop TT");
    end
    rx_quiet();
    tx_list[1][0][2].instant = x.instant;
    pack_image(1);
    cfg_write(1, x.addr, image[1][x.addr]);
    rx_pause = 1'b0;
    deadline_on = 1'b0;

    // restart clears the sticky status
    start_bank(1, 1'b0);
    run_normal(15);
    long_walk = 1'b0;

    // chosen mode without a valid header
    fault_begin(b);
    chain[b][0].delete();
    chain[b][0].push_back(branch_ent(b, 8'h01, 8'h01, 2));
    chain[b][0].push_back(branch_ent(b, 0, 0, 1));
    header_fault[b][2] = HeaderInvalid;
    ctx_hold = 1'b1;
    ctx_value = 8'h01;
    fault_start(b);
    expect_stop(1'b1, 0, branch_instant[b][0] + 1, 1, 0, 1'b1);
    wait_cycles(5);
    if (mode !== 3'd2) begin
      fail("mode with an invalid header was not entered and kept");
    end
    fault_end("header of the chosen mode not valid", 1);

    // TX root into the headers, chain still in use
    fault_begin(b);
    header_fault[b][0] = HeaderTxRoot;
    fault_start(b);
    expect_stop(1'b0, 0, 0, 0, 0, 1'b1);
    run_switching(6);
    fault_end("TX root into the headers", 3);

    // branch root into the headers, TX list still in use
    fault_begin(b);
    make_power(b, 0, 1);
    header_fault[b][0] = HeaderBranchRoot;
    fault_start(b);
    expect_stop(1'b0, 0, 0, 0, 0, 1'b1);
    run_switching(4);
    fault_end("branch root into the headers", 0);

    // TX next pointer into the headers
    fault_begin(b);
    k = 3;
    make_power(b, 0, k - 1);
    tx_bad_next[b][0] = k;
    fault_start(b);
    expect_stop(1'b0, 0, 0, 0, tx_list[b][0][k].instant, 1'b1);
    run_switching(6);
    fault_end("TX next pointer into the headers", 3);

    // chain pointer into the headers behind an entry not taken
    fault_begin(b);
    chain[b][0].delete();
    chain[b][0].push_back(branch_ent(b, 8'hFF, 8'hA5, 1));
    chain_tail_next[b][0] = 4;
    ctx_hold = 1'b1;
    ctx_value = 8'h00;
    fault_start(b);
    expect_stop(1'b1, 0, branch_instant[b][0] + 1, 1, 0, 1'b1);
    wait_cycles(4);
    fault_end("chain pointer into the headers", 0);

    // start on the branch instant of the stopped run
    b = model_bank ^ 1;
    build_image(b);
    pack_image(b);
    if (b == 0) begin
      ctl.cycle_last0 = 20'(cycle_len[0] - 1);
    end else begin
      ctl.cycle_last1 = 20'(cycle_len[1] - 1);
    end
    load_image(b);
    wait_tick(tm.cycle + 1, branch_instant[model_bank][model_mode] - 1);
    start_bank(b, 1'b0);
    ctx_hold       = 1'b0;
    expect_overrun = 1'b0;
    deadline_on    = 1'b0;
    earliest_on    = 1'b0;
    power_strict   = 1'b0;
    run_normal(4);
    $display("tb_sched: start on the branch instant of an overrun cycle runs clean");

    // chain with no entry taken, later matched
    fault_begin(b);
    chain[b][0].delete();
    chain[b][0].push_back(branch_ent(b, 8'hF0, 8'h30, 1));
    chain[b][0].push_back(branch_ent(b, 8'h0F, 8'h0C, 2));
    ctx_hold  = 1'b1;
    ctx_value = 8'h00;
    fault_start(b);
    expect_stop(1'b1, 0, branch_instant[b][0] + 1, 1, 0, 1'b1);
    wait_tick(2, 0);
    ctx_value = 8'h30;
    wait_tick(3, 0);
    ctx_hold = 1'b0;
    if (mode !== 3'd1) begin
      fail("chain did not leave the mode once its entry matched");
    end
    run_switching(4);
    fault_end("chain with no entry taken", 3);

    // the walker looks one tick ahead, so a branch instant on tick 0 is always late
    fault_begin(b);
    branch_instant[b][0] = 0;
    tx_list[b][0].delete();
    ctx_hold  = 1'b1;
    ctx_value = leave_context(b, 0);
    fault_start(b);
    expect_stop(1'b1, 0, 0, 0, 4, 1'b1);
    wait_cycles(5);
    fault_end("branch instant on tick 0", 1);

    // start three ticks before cycle 0, first chain entry late
    fault_begin(b);
    branch_instant[b][0] = 2;
    tx_list[b][0].delete();
    ctx_hold   = 1'b1;
    ctx_value  = leave_context(b, 0);
    start_lead = 3;
    fault_start(b);
    expect_stop(1'b0, 0, 0, 0, 4, 1'b1);
    wait_cycles(5);
    fault_end("start three ticks before cycle 0", 1);

    // branch instant past the cycle end, taken at the margin with every entry of the next cycle
    fault_begin(b);
    branch_instant[b][0] = cycle_len[b] + 10;
    fault_start(b);
    expect_stop(1'b0, 0, 0, 1, 3, 1'b1);
    wait_cycles(4);
    fault_end("branch instant past the cycle end", 0);

    // branch instant three ticks before the boundary, taken at the margin
    fault_begin(b);
    branch_instant[b][0] = cycle_len[b] - 3;
    c = chain[b][0][0];
    c.mask = 0;
    c.match = 0;
    c.target = 1;
    chain[b][0].delete();
    chain[b][0].push_back(c);
    fault_start(b);
    expect_stop(1'b0, 0, 0, 1, 3, 1'b1);
    run_switching(6);
    fault_end("branch instant three ticks before the boundary", 3);

    // RX entry inside a TX list
    fault_begin(b);
    k = 3;
    make_power(b, 0, k - 1);
    tx_list[b][0][k].kind = 1;
    fault_start(b);
    expect_stop(1'b0, 0, 0, 0, tx_list[b][0][k].instant, 1'b1);
    run_switching(6);
    fault_end("RX entry in a TX list", 3);

    // branch entry inside a TX list
    fault_begin(b);
    k = 2;
    make_power(b, 0, k - 1);
    tx_list[b][0][k].kind = 2;
    fault_start(b);
    expect_stop(1'b0, 0, 0, 0, tx_list[b][0][k].instant, 1'b1);
    run_switching(6);
    fault_end("branch entry in a TX list", 3);

    // uncorrectable entry read by the RX walker
    fault_begin(b);
    fa = free_entry(b);
    image[b][fa] = {6'($urandom()), 32'($urandom()), 32'($urandom())};
    fault_start(b);
    expect_overrun = 1'b0;
    deadline_on    = 1'b0;
    run_normal(2);
    rx_quiet();
    flip_bit(b, fa, 7);
    flip_bit(b, fa, 61);
    rx_avoid[b][fa] = 1'b1;
    earliest_on     = 1'b1;
    earliest_cycle  = tm.cycle;
    earliest_tick   = tm.tick;
    rx_force_bank   = b;
    rx_force_entry  = fa;
    rx_force        = 1'b1;
    rx_pause        = 1'b0;
    wait_cycles(2);
    if (rx_fatals != 1 || !model_stopped || !ecc_fatal || overrun) begin
      fail($sformatf(
           "RX read of an uncorrectable entry: %0d fatal responses, ecc_fatal %0d overrun %0d",
           rx_fatals,
           ecc_fatal,
           overrun
           ));
    end
    $display(
        "tb_sched: uncorrectable entry read by the RX walker: TT stopped from cycle %0d tick %0d",
        stop_cycle, stop_tick);
    fault_cases++;

    // clean start on a branch instant that leaves its mode
    b = model_bank ^ 1;
    build_image(b);
    pack_image(b);
    if (b == 0) begin
      ctl.cycle_last0 = 20'(cycle_len[0] - 1);
    end else begin
      ctl.cycle_last1 = 20'(cycle_len[1] - 1);
    end
    load_image(b);
    start_bank(b, 1'b0);
    expect_overrun = 1'b0;
    deadline_on    = 1'b0;
    earliest_on    = 1'b0;
    power_strict   = 1'b0;
    b = model_bank ^ 1;
    build_image(b);
    pack_image(b);
    if (b == 0) begin
      ctl.cycle_last0 = 20'(cycle_len[0] - 1);
    end else begin
      ctl.cycle_last1 = 20'(cycle_len[1] - 1);
    end
    load_image(b);
    wait_tick(tm.cycle + 1, 1);
    ctx_value = leave_context(model_bank, model_mode);
    ctx_hold  = 1'b1;
    $display("tb_sched: start on the branch instant of mode %0d, which leaves for mode %0d",
             model_mode, chain_target(model_bank, model_mode, ctx_value));
    wait_tick(tm.cycle, branch_instant[model_bank][model_mode] - 1);
    start_bank(b, 1'b0);
    ctx_hold = 1'b0;
    run_normal(10);
    $display("tb_sched: %0d schedule fault cases", fault_cases);

    // a rejoin decided while the stale mode still has a power entry to hand on: mode 0 leads to
    // mode 1, which the tile keeps when it misses the move to mode 2, whose branch instant is
    // 60 ticks earlier
    b = model_bank ^ 1;
    build_image(b);
    chain[b][0].delete();
    chain[b][0].push_back(branch_ent(b, 8'h02, 8'h02, 1));
    chain[b][0].push_back(branch_ent(b, 0, 0, LongMode));
    chain[b][1].delete();
    chain[b][1].push_back(branch_ent(b, 8'h01, 8'h01, 2));
    chain[b][1].push_back(branch_ent(b, 0, 0, 0));
    branch_instant[b][1] = cycle_len[b] - Margin;
    branch_instant[b][2] = branch_instant[b][1] - 60;
    while (tx_list[b][2].size() > 0 && tx_list[b][2][$].instant + 1 >= branch_instant[b][2]) begin
      void'(tx_list[b][2].pop_back());
    end
    while (tx_list[b][1].size() > 0 && tx_list[b][1][$].instant + 8 >= branch_instant[b][1]) begin
      void'(tx_list[b][1].pop_back());
    end
    x.kind = 3;
    x.instant = branch_instant[b][1] - 2;
    x.addr = free_entry(b);
    x.op = 1;
    x.level = 5;
    x.dst = 0;
    x.port = 0;
    x.route = 0;
    x.words_m1 = 0;
    tx_list[b][1].push_back(x);
    pack_image(b);
    if (b == 0) begin
      ctl.cycle_last0 = 20'(cycle_len[0] - 1);
    end else begin
      ctl.cycle_last1 = 20'(cycle_len[1] - 1);
    end
    load_image(b);
    start_bank(b, 1'b0);
    n = stale_power;
    ctx_value = 8'h02;
    ctx_hold = 1'b1;
    wait_tick(1, 1);
    ctx_value       = 8'h01;
    drop_decision   = 1'b1;
    join_forced     = 1'b1;
    join_force_case = JoinEarly;
    join_force_ctx  = 8'h00;
    wait_tick(2, 1);
    ctx_hold = 1'b0;
    if (!model_skip || model_mode != 1 || net_mode != 2) begin
      fail("deferred list case not set up");
    end
    wait_cycles(2);
    if (model_skip || stale_power == n) begin
      fail("stale mode's last power entry not handed on behind the rejoin decision");
    end
    run_normal(5);
    $display("tb_sched: power entry of the stale mode handed on after the rejoin decision");

    // densest lists that source rule 1 allows, with the RX walker asking whenever the
    // scheduler does: one-word messages three ticks apart, then power entries two ticks apart
    b = model_bank ^ 1;
    build_image(b);
    for (int unsigned m = 0; m < NumValidModes; m++) begin
      int unsigned t;
      t = m == 0 ? 0 : 1;
      tx_list[b][m].delete();
      for (int unsigned i = 0; i < 24; i++) begin
        x.kind = i < 12 ? 0 : 3;
        x.instant = t;
        x.addr = free_entry(b);
        x.dst = $urandom_range(0, 15);
        x.port = $urandom_range(0, 19);
        x.route = $urandom() & 32'h03FF_FFFF;
        x.words_m1 = 0;
        x.op = $urandom_range(0, 2);
        x.level = $urandom_range(0, 15);
        tx_list[b][m].push_back(x);
        t += i < 12 ? 3 : 2;
      end
    end
    pack_image(b);
    if (b == 0) begin
      ctl.cycle_last0 = 20'(cycle_len[0] - 1);
    end else begin
      ctl.cycle_last1 = 20'(cycle_len[1] - 1);
    end
    load_image(b);
    rx_load = RxAdverse;
    n = tx_fired;
    start_bank(b, 1'b0);
    run_normal(8);
    rx_load = RxLight;
    $display("tb_sched: dense lists with the RX port loaded: %0d TX fires", tx_fired - n);

    // late start: the tile misses the epoch, a resync sets its time, and it waits stopped in
    // mode 0, firing nothing, until a decision it hears moves it into the network's mode; the
    // first waiting cycle hears nothing, a refused copy, a late copy or a good one
    late_start(model_bank, 6, $urandom_range(1, cycle_len[model_bank] - 1), JoinNone);
    wait_cycles(12);
    late_start(model_bank, 3, 0, JoinRefused);
    wait_cycles(12);
    late_start(model_bank, 9, cycle_len[model_bank] - 1, JoinLate);
    wait_cycles(12);
    late_start(model_bank, 4, $urandom_range(1, cycle_len[model_bank] - 1), JoinEarly);
    wait_cycles(12);
    $display("tb_sched: late starts: %0d joins after %0d waiting cycles, %0d of them refused or empty",
             late_joins, late_waits, late_refusals);
    if (late_joins != 4 || late_refusals < 3 || model_late) begin
      fail("late start cases did not all join after their planned waits");
    end

    // starts between the two copies of a pair
    for (int unsigned i = 0; i < 8 && pair_flushes < 3; i++) begin
      flush_mid_pair();
    end
    $display(
        "tb_sched: %0d copy B fires, %0d behind a power entry, %0d second pairs of a buffer in a cycle, %0d unmarked buffer fires, %0d marking changes (%0d by a commit), %0d starts inside a pair",
        pairs_fired, pairs_power_between, pairs_twice, unmarked_fired, marking_changes,
        commit_marking_changes, pair_flushes);
    if (pairs_fired < 50 || pairs_power_between == 0 || pairs_twice == 0 || unmarked_fired < 50
        || marking_changes == 0 || commit_marking_changes == 0 || pair_flushes != 3) begin
      fail("coverage of the replication marking too thin");
    end

    $display(
        "tb_sched: %0d TX fires (%0d on tick 0), %0d power, %0d on tick 1 behind tick 0, %0d mode switches, %0d long chain walks, %0d commits",
        tx_fired, zero_fired, power_fired, after_zero_fired, switches, long_taken, commits_done);
    $display(
        "tb_sched: %0d power entries on stopped tiles (%0d in cycles after a lost decision, %0d behind a rejoin decision), %0d decision slots (%0d stopped), %0d RX reads (%0d waits)",
        stopped_power, skip_power, stale_power, decision_slots, stopped_slots, rx_reads, rx_waits);
    if (tx_fired < 100 || zero_fired == 0 || power_fired == 0 || switches == 0 || long_taken == 0
        || fault_cases != 13) begin
      fail("coverage of the run too thin");
    end
    foreach (join_count[i]) begin
      if (join_count[i] == 0) begin
        fail($sformatf("no stopped cycle of case %0d", i));
      end
    end
    if (rejoins == 0 || rejoins_moved == 0 || rejoins_across == 0 || stopped_commits == 0
        || skip_power == 0 || stale_power == 0 || decision_slots == 0 || stopped_slots == 0
        || rx_reads == 0 || rx_waits == 0 || min_slack < 0) begin
      fail($sformatf(
           "agreement coverage of the run too thin: %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d",
           rejoins,
           rejoins_moved,
           rejoins_across,
           stopped_commits,
           skip_power,
           stale_power,
           decision_slots,
           stopped_slots,
           rx_reads,
           rx_waits,
           min_slack
           ));
    end
    $display("PASS tb_sched");
    $finish;
  end

endmodule

module tb_regs;

  import ppn_pkg::*;

  import "DPI-C" function int ppn_model_route_ok(
    input int src,
    input int dst,
    input int route
  );

  import "DPI-C" function int ppn_header_count();
  import "DPI-C" function string ppn_header_name(input int index);
  import "DPI-C" function longint ppn_header_value(input string name);

  localparam ppn_cfg_t Cfg = PpnDefaultCfg;
  localparam int unsigned NumTiles = Cfg.mesh_x * Cfg.mesh_y;
  localparam longint unsigned WatchdogCycles = 6_000_000;
  localparam int unsigned Latency = 3;

  // register map as the specification gives it
  localparam logic [31:0] AddrId = 32'h000;
  localparam logic [31:0] AddrHwcfg = 32'h004;
  localparam logic [31:0] AddrStatus = 32'h00C;
  localparam logic [31:0] AddrBankSel = 32'h010;
  localparam logic [31:0] AddrCycleLen0 = 32'h014;
  localparam logic [31:0] AddrCycleLen1 = 32'h018;
  localparam logic [31:0] AddrCommit = 32'h01C;
  localparam logic [31:0] AddrCycleLo = 32'h020;
  localparam logic [31:0] AddrCycleHi = 32'h024;
  localparam logic [31:0] AddrTick = 32'h028;
  localparam logic [31:0] AddrTimeLo = 32'h02C;
  localparam logic [31:0] AddrTimeHi = 32'h030;
  localparam logic [31:0] AddrResync = 32'h034;
  localparam logic [31:0] AddrGuardClear = 32'h038;
  localparam logic [31:0] AddrGuardLimit = 32'h03C;
  localparam logic [31:0] AddrFaultLog = 32'h040;
  localparam logic [31:0] AddrFaultLogCount = 32'h044;
  localparam logic [31:0] AddrIrqStatus = 32'h048;
  localparam logic [31:0] AddrIrqEnable = 32'h04C;
  localparam logic [31:0] AddrTileRunning = 32'h050;
  localparam logic [31:0] AddrTileStopped = 32'h054;
  localparam logic [31:0] AddrTileCutoff = 32'h058;
  localparam logic [31:0] AddrTileFailsilent = 32'h05C;
  localparam logic [31:0] AddrBeStallLimit = 32'h060;
  localparam logic [31:0] AddrEpochLo = 32'h064;
  localparam logic [31:0] AddrEpochHi = 32'h068;
  localparam logic [31:0] AddrEvalTick0 = 32'h070;
  localparam logic [31:0] AddrEvalTick1 = 32'h074;
  localparam logic [31:0] AddrDiag = 32'h080;
  localparam logic [31:0] AddrDiagWeight = 32'h080;
  localparam logic [31:0] AddrDiagDecay = 32'h084;
  localparam logic [31:0] AddrDiagThreshold = 32'h088;
  localparam logic [31:0] AddrDiagMargin = 32'h08C;
  localparam logic [31:0] AddrDiagRecords = 32'h090;
  localparam logic [31:0] AddrDiagNamed = 32'h094;
  localparam logic [31:0] AddrDiagGroup = 32'h098;
  localparam logic [31:0] AddrDiagSuspSel = 32'h09C;
  localparam logic [31:0] AddrDiagSusp = 32'h0A0;
  localparam logic [31:0] AddrFenceSet = 32'h0A4;
  localparam logic [31:0] AddrFenceClear = 32'h0A8;
  localparam logic [31:0] AddrFenced0 = 32'h0B0;
  localparam logic [31:0] AddrFenced1 = 32'h0B4;
  localparam logic [31:0] AddrFenced2 = 32'h0B8;
  localparam logic [31:0] AddrContext = 32'h0C0;
  localparam logic [31:0] AddrPwrTimeout = 32'h0C4;
  localparam logic [31:0] AddrScrubCtrl = 32'h0C8;
  localparam logic [31:0] AddrScrubCorrected = 32'h0CC;
  localparam logic [31:0] AddrScrubFatal = 32'h0D0;
  localparam logic [31:0] AddrScrubLast = 32'h0D4;
  localparam logic [31:0] AddrFaultCount = 32'h400;
  localparam logic [31:0] AddrFaultEvent = 32'h600;

  localparam int unsigned StRunning = 0;
  localparam int unsigned StActiveValid = 1;
  localparam int unsigned StActiveBank = 2;
  localparam int unsigned StPending = 3;
  localparam int unsigned StRefused = 4;
  localparam int unsigned StStarting = 5;
  localparam int unsigned StLoaded0 = 8;
  localparam int unsigned StLoaded1 = 9;

  localparam int unsigned IrqDone = 0;
  localparam int unsigned IrqRefused = 1;
  localparam int unsigned IrqFaultLog = 2;
  localparam int unsigned IrqAmbiguous = 3;
  localparam int unsigned IrqStopped = 4;
  localparam int unsigned IrqCutOff = 5;
  localparam int unsigned IrqFenced = 6;
  localparam int unsigned IrqFenceRefused = 7;
  localparam int unsigned IrqScrubFatal = 8;
  localparam int unsigned IrqPower = 9;
  localparam int unsigned IrqMonOverrun = 10;
  localparam int unsigned IrqDecisionLost = 11;
  localparam int unsigned IrqFaultLogLost = 12;
  localparam logic [31:0] IrqMask = 32'h1FFF;
  localparam int unsigned NumCounters = 14;
  localparam int unsigned LogDepth = 16;

  localparam logic [31:0] TileBase = 32'h0010_0000;
  localparam logic [31:0] TileStride = 32'h0001_0000;
  localparam logic [31:0] OffWindow = 32'h4000;
  localparam logic [31:0] OffRoute = 32'h5000;
  localparam logic [31:0] OffRoot = 32'h5040;
  localparam logic [31:0] OffTileStat = 32'h5100;
  localparam logic [31:0] OffCounter = 32'h5104;
  localparam logic [31:0] OffPwrState = 32'h5128;
  localparam logic [31:0] OffSchedErrors = 32'h512C;
  localparam logic [31:0] OffSingleCopy = 32'h513C;

  function automatic logic [31:0] tile_addr(int tile, logic [31:0] offset);
    return TileBase + TileStride * 32'(tile) + offset;
  endfunction

  // counters in register order, around PWR_STATE
  function automatic logic [31:0] counter_addr(int tile, int index);
    return tile_addr(
        tile, index < 9 ? OffCounter + 32'(4 * index) : OffSchedErrors + 32'(4 * (index - 9)));
  endfunction

  function automatic logic [31:0] entry_addr(int tile, int entry, int word);
    return tile_addr(tile, 32'h10 * 32'(entry) + 32'(4 * word));
  endfunction

  logic clk;
  logic rst_n;
  ppn_apb_req_t apb_req;
  ppn_apb_rsp_t apb_rsp;
  logic irq;
  ppn_cfg_req_t cfg_req;
  ppn_cfg_req_t cfg_req_q;
  ppn_cfg_rsp_t cfg_rsp;
  ppn_cfg_rsp_t cfg_rsp_q;
  ppn_ctl_t ctl;
  ppn_tile_stat_t tile_stat[MaxTiles];
  ppn_time_t tile_time[MaxTiles];
  logic [MaxTiles-1:0] tile_time_valid;
  logic [15:0] pwr_timeout;
  ppn_mgr_cfg_t mgr_cfg;
  logic [MaxRes-1:0][CtxW-1:0] event_table;
  logic [3:0] records;
  logic named_valid;
  logic [ResIdW-1:0] named_res;
  logic [2:0] named_cls;
  logic group_valid;
  logic [1:0] group_count;
  logic [2:0][ResIdW-1:0] group_ids;
  logic [ResIdW-1:0] susp_addr;
  logic [7:0] susp;
  logic charged_valid;
  logic [MaxRes-1:0] charged;
  ppn_log_t log_in;
  logic [MaxRes-1:0] fence;
  logic fenced;
  logic fence_refused;
  logic ambiguous;
  logic [CtxW-1:0] context_in;
  logic [ModeW-1:0] mode_in;

  ppn_regs #(
      .Cfg(Cfg)
  ) dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .apb_req_i        (apb_req),
      .apb_rsp_o        (apb_rsp),
      .irq_o            (irq),
      .cfg_req_o        (cfg_req),
      .cfg_rsp_i        (cfg_rsp_q),
      .ctl_o            (ctl),
      .tile_stat_i      (tile_stat),
      .tile_time_i      (tile_time),
      .tile_time_valid_i(tile_time_valid),
      .pwr_timeout_o    (pwr_timeout),
      .mgr_cfg_o        (mgr_cfg),
      .event_table_o    (event_table),
      .records_i        (records),
      .named_valid_i    (named_valid),
      .named_res_i      (named_res),
      .named_cls_i      (named_cls),
      .group_valid_i    (group_valid),
      .group_count_i    (group_count),
      .group_ids_i      (group_ids),
      .susp_addr_o      (susp_addr),
      .susp_i           (susp),
      .charged_valid_i  (charged_valid),
      .charged_i        (charged),
      .log_i            (log_in),
      .fence_i          (fence),
      .fenced_i         (fenced),
      .refused_i        (fence_refused),
      .ambiguous_i      (ambiguous),
      .context_i        (context_in),
      .mode_i           (mode_in)
  );

  int unsigned seed;
  int unsigned checks;
  int unsigned access_cycles;

  task automatic fail(input string msg);
    $display("FAIL tb_regs: %s (edge %0d, seed %0d)", msg, edge_count, seed);
    $fatal(1, "tb_regs failed");
  endtask

  function automatic void check(input bit ok, input string msg);
    checks++;
    if (!ok) begin
      $display("FAIL tb_regs: %s (edge %0d, seed %0d)", msg, edge_count, seed);
      $fatal(1, "tb_regs failed");
    end
  endfunction

  function automatic int unsigned rnd(int unsigned range);
    return $urandom % range;
  endfunction

  // clock and watchdog
  initial begin
    clk = 1'b0;
    forever begin
      #5 clk = ~clk;
    end
  end

  longint edge_count;

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    fail("cycle watchdog expired");
  end

  // tile model

  // config bus: one register stage each way, as in the top level
  typedef struct {
    logic [EntryW-1:0] data;
    logic [7:0]        check;
  } entry_t;

  entry_t entry_mem[longint];
  logic [31:0] window_mem[longint];
  logic [PtrW-1:0] root_mem[MaxTiles][2][NumModes];
  logic [RouteW-1:0] route_mem[MaxTiles][MaxTiles];
  int unsigned cfg_requests;
  bit cfg_busy;
  int unsigned cfg_wait;
  ppn_cfg_req_t cfg_held;
  int unsigned cfg_max_delay;
  int unsigned cfg_min_delay;
  bit scrub_check_on;

  function automatic longint mem_key(int tile, int bank, int index);
    return longint'((tile * 2 + bank) * 2048 + index);
  endfunction

  // injected RAM errors by word (1 single, 2 double); a single error is gone once it is read
  int inject[longint];
  bit served_corrected;
  bit served_fatal;

  function automatic longint word_key(bit window, int tile, int bank, int index);
    return (window ? 64'h1_0000_0000 : 0) + mem_key(tile, bank, index);
  endfunction

  function automatic void take_error(longint key, ref ppn_cfg_rsp_t rsp);
    if (inject.exists(key)) begin
      if (inject[key] == 1) begin
        served_corrected = 1;
        inject.delete(key);
      end else begin
        served_fatal = 1;
        rsp.err = 1'b1;
      end
    end
  endfunction

  function automatic logic [7:0] check_bits(logic [EntryW-1:0] data);
    logic [7:0] folded = 8'h5A;
    for (int b = 0; b < EntryW; b++) folded[b%8] ^= data[b];
    return folded;
  endfunction

  function automatic ppn_cfg_rsp_t serve(ppn_cfg_req_t req);
    ppn_cfg_rsp_t rsp = '0;
    int tile = int'(req.tile);
    int bank;
    longint key;
    rsp.ack = 1'b1;
    unique case (req.target)
      3'(CfgSched): begin
        bank = int'(req.addr[PtrW]);
        key  = mem_key(tile, bank, int'(req.addr[PtrW-1:0]));
        if (req.addr[11] && req.write) begin
          rsp.err = 1'b1;
        end else if (req.write) begin
          entry_mem[key] = '{data: req.wdata, check: check_bits(req.wdata)};
          inject.delete(word_key(0, tile, bank, int'(req.addr[PtrW-1:0])));
        end else begin
          if (entry_mem.exists(key)) begin
            rsp.rdata = req.addr[11] ? EntryW'(entry_mem[key].check) : entry_mem[key].data;
          end
          if (!req.addr[11]) take_error(word_key(0, tile, bank, int'(req.addr[PtrW-1:0])), rsp);
        end
      end
      3'(CfgWindow): begin
        bank = int'(req.addr[PtrW]);
        key  = mem_key(tile, bank, int'(req.addr[PtrW-1:0]));
        if (req.addr[11]) begin
          rsp.err = 1'b1;
        end else if (req.write) begin
          window_mem[key] = req.wdata[31:0];
          inject.delete(word_key(1, tile, bank, int'(req.addr[PtrW-1:0])));
        end else begin
          if (window_mem.exists(key)) rsp.rdata = EntryW'(window_mem[key]);
          take_error(word_key(1, tile, bank, int'(req.addr[PtrW-1:0])), rsp);
        end
      end
      3'(CfgGuardRoot): begin
        if (req.addr[11:4] != '0) begin
          rsp.err = 1'b1;
        end else if (req.write) begin
          root_mem[tile][req.addr[3]][req.addr[2:0]] = req.wdata[PtrW-1:0];
        end else begin
          rsp.rdata = EntryW'(root_mem[tile][req.addr[3]][req.addr[2:0]]);
        end
      end
      3'(CfgRoute): begin
        if (req.addr[11:4] != '0) begin
          rsp.err = 1'b1;
        end else if (req.write) begin
          route_mem[tile][req.addr[3:0]] = req.wdata[RouteW-1:0];
        end else begin
          rsp.rdata = EntryW'(route_mem[tile][req.addr[3:0]]);
        end
      end
      default: rsp.err = 1'b1;
    endcase
    return rsp;
  endfunction

  // scrub walk as the specification orders it, checked on every scrub read
  bit scrub_on_tb;
  longint scrub_off_edge;
  int unsigned scrub_interval_tb;
  int unsigned scrub_pos;
  int unsigned scrub_reads;
  longint scrub_prev_edge;
  int unsigned exp_scrub_corrected;
  int unsigned exp_scrub_fatal;
  logic [31:0] exp_scrub_last;
  bit scrub_read_q;
  int unsigned scrub_pos_q;
  logic [MaxTiles-1:0] cfg_ecc_entry;
  logic [MaxTiles-1:0] cfg_ecc_window;
  int unsigned walker_on_scrub_ack;

  function automatic bit is_scrub_read(ppn_cfg_req_t req);
    return !req.write && !req.addr[11]
        && (req.target == 3'(CfgSched) || req.target == 3'(CfgWindow));
  endfunction

  task automatic check_scrub_read(ppn_cfg_req_t req);
    int unsigned tile = scrub_pos >> 12;
    bit window = scrub_pos[11];
    bit bank = scrub_pos[10];
    int unsigned index = scrub_pos & 1023;
    check(scrub_on_tb || edge_count <= scrub_off_edge + 2,
          "scrub read while the scrub is disabled");
    check(
        32'(req.tile) == tile && req.target == (window ? 3'(CfgWindow) : 3'(CfgSched))
          && req.addr == {1'b0, bank, 10'(index)},
        $sformatf(
        "scrub read of tile %0d target %0d addr 0x%03h, tile %0d %s bank %0d index %0d expected",
        req.tile,
        req.target,
        req.addr,
        tile,
        window ? "window" : "entry",
        bank,
        index
        ));
    if (scrub_prev_edge >= 0) begin
      check(edge_count - scrub_prev_edge >= longint'(scrub_interval_tb > 1 ? scrub_interval_tb : 1),
            $sformatf(
            "scrub reads %0d ticks apart, interval %0d",
            edge_count - scrub_prev_edge,
            scrub_interval_tb
            ));
    end
    scrub_prev_edge = edge_count;
    scrub_reads++;
    scrub_pos = (scrub_pos + 1) % (NumTiles * 4096);
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_req_q <= '0;
      cfg_rsp_q <= '0;
      cfg_ecc_entry  <= '0;
      cfg_ecc_window <= '0;
      cfg_rsp = '0;
      cfg_busy = 1'b0;
      scrub_pos = 0;
      scrub_prev_edge = -1;
    end else begin
      cfg_req_q <= cfg_req;
      cfg_rsp_q <= cfg_rsp;
      cfg_ecc_entry  <= '0;
      cfg_ecc_window <= '0;
      cfg_rsp = '0;
      if (cfg_req_q.valid) begin
        check(!cfg_busy, "second config request while one is outstanding");
        check(32'(cfg_req_q.tile) < NumTiles, "config request for a tile that does not exist");
        cfg_requests++;
        cfg_busy = 1'b1;
        cfg_held = cfg_req_q;
        cfg_wait = cfg_min_delay + rnd(cfg_max_delay + 1);
        scrub_read_q = scrub_check_on && is_scrub_read(cfg_req_q);
        scrub_pos_q = scrub_pos;
        if (scrub_read_q) check_scrub_read(cfg_req_q);
      end else if (cfg_busy) begin
        cfg_wait--;
      end
      // the acknowledge follows the request by one cycle plus the random wait
      if (cfg_busy && cfg_wait == 0) begin
        served_corrected = 0;
        served_fatal = 0;
        cfg_rsp = serve(cfg_held);
        cfg_busy = 1'b0;
        // the tile pulses ecc_corrected on the tick its response leaves, as ppn_sched_ram does
        if (served_corrected && cfg_held.target == 3'(CfgWindow)) cfg_ecc_window[cfg_held.tile] <= 1'b1;
        if (served_corrected && cfg_held.target != 3'(CfgWindow)) cfg_ecc_entry[cfg_held.tile] <= 1'b1;
        if (scrub_read_q) begin
          if (ev_ecc_entry[cfg_held.tile] || ev_ecc_window[cfg_held.tile]) walker_on_scrub_ack++;
          exp_scrub_corrected += served_corrected;
          exp_scrub_fatal += served_fatal;
          if (served_fatal) begin
            exp_scrub_last = {
              1'b1,
              11'd0,
              4'(scrub_pos_q >> 12),
              3'd0,
              1'(scrub_pos_q >> 11),
              1'b0,
              11'(scrub_pos_q)
            };
          end
        end
      end
    end
  end

  // time bases and schedulers of sixteen tiles; they agree, so one state serves all
  longint now_v;
  bit time_running;
  longint tick_v;
  longint cycle_v;
  bit epoch_armed;
  longint epoch_v;
  bit bank_valid_v;
  bit bank_v;
  bit sched_running;
  bit commit_in;
  bit commit_in_bank;
  longint commit_in_n;
  bit armed;
  bit armed_bank;
  longint armed_n;
  longint start_edge;
  longint arrival_cycle;
  longint arrival_tick;
  int unsigned commits_seen;

  // per-tile knobs
  bit force_invalid[MaxTiles];
  bit jump_req;
  longint jump_to;
  longint skew[MaxTiles];
  bit hold_running[MaxTiles];
  bit hold_bank[MaxTiles];
  bit held_bank[MaxTiles];
  bit ev_guard[MaxTiles];
  bit ev_drop[MaxTiles];
  bit ev_collision[MaxTiles];
  bit ev_ecc_entry[MaxTiles];
  bit ev_ecc_window[MaxTiles];
  logic [2:0] ev_drops[MaxTiles];
  bit ev_mon_fail[MaxTiles];
  bit ev_mon_overrun[MaxTiles];
  bit ev_pwr_deny[MaxTiles];
  bit ev_pwr_timeout[MaxTiles];
  bit ev_decision_lost[MaxTiles];
  logic [1:0] ev_sched_errors[MaxTiles];
  bit ev_route_error[MaxTiles];
  logic [DiscardCountW-1:0] ev_be_discards[MaxTiles];
  bit ev_be_reject[MaxTiles];
  bit ev_single_copy[MaxTiles];
  bit lv_quiescent[MaxTiles];
  bit lv_stopped[MaxTiles];
  bit lv_cut_off[MaxTiles];
  bit lv_fail_silent[MaxTiles];
  logic [63:0] garbage;

  function automatic longint cycle_last_of(bit bank);
    return longint'(bank ? ctl.cycle_last1 : ctl.cycle_last0);
  endfunction

  bit valid_v[MaxTiles];

  always @(posedge clk) begin
    for (int t = 0; t < MaxTiles; t++) begin
      valid_v[t] <= !force_invalid[t] && t < NumTiles
                 && (t == int'(Cfg.time_master) || (start_edge >= 0 && edge_count >= start_edge + 100 + 37 * t));
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_v <= 0;
      time_running <= 0;
      tick_v <= 0;
      cycle_v <= 0;
      epoch_armed <= 0;
      epoch_v <= 0;
      bank_valid_v <= 0;
      bank_v <= 0;
      sched_running <= 0;
      commit_in <= 0;
      armed <= 0;
    end else begin
      now_v <= now_v + 1;
      if (ctl.start) begin
        tick_v <= 0;
        cycle_v <= 0;
        time_running <= 0;
        epoch_armed <= 1;
        epoch_v <= now_v + longint'(Cfg.start_lead);
        bank_valid_v <= 1;
        bank_v <= ctl.bank;
        sched_running <= 0;
        armed <= 0;
      end else if (epoch_armed && now_v + 1 == epoch_v) begin
        time_running <= 1;
        tick_v <= 0;
        cycle_v <= 0;
        epoch_armed <= 0;
      end else if (time_running && tick_v >= cycle_last_of(bank_v)) begin
        tick_v  <= 0;
        cycle_v <= cycle_v + 1;
        if (armed && cycle_v == armed_n - 1) begin
          bank_v <= armed_bank;
          armed  <= 0;
        end
      end else if (time_running) begin
        tick_v <= tick_v + 1;
      end
      if (bank_valid_v && time_running && tick_v == 0 && cycle_v == 0) sched_running <= 1;

      // a commit arms on arrival while the cycle is before its target
      commit_in <= ctl.commit;
      if (ctl.commit) begin
        commit_in_bank <= ctl.bank;
        commit_in_n <= longint'(ctl.commit_cycle);
        arrival_cycle <= cycle_v;
        arrival_tick <= tick_v;
        commits_seen <= commits_seen + 1;
      end
      if (commit_in && sched_running && cycle_v < commit_in_n) begin
        armed <= 1;
        armed_bank <= commit_in_bank;
        armed_n <= commit_in_n;
      end
      garbage <= {$urandom, $urandom};
      if (jump_req && time_running && tick_v == 0) begin
        cycle_v <= jump_to;
        jump_req = 0;
      end
    end
  end

  always_comb begin
    for (int t = 0; t < MaxTiles; t++) begin
      tile_stat[t] = '0;
      tile_time[t] = '0;
      tile_time_valid[t] = 1'b0;
      if (t < NumTiles) begin
        tile_time_valid[t] = valid_v[t];
        if (tile_time_valid[t]) begin
          tile_time[t].running = time_running;
          tile_time[t].boundary = time_running && tick_v == 0;
          tile_time[t].tick = TickW'(tick_v);
          tile_time[t].cycle = CycleW'(cycle_v);
          tile_time[t].now = TimeW'(now_v + skew[t]);
        end else begin
          // an unsynced tile shows a time that must never be chosen
          tile_time[t].tick  = garbage[TickW-1:0];
          tile_time[t].cycle = CycleW'(garbage);
          tile_time[t].now   = garbage ^ 64'(t);
        end
        tile_stat[t].running = sched_running && !hold_running[t];
        tile_stat[t].bank_valid = bank_valid_v;
        tile_stat[t].bank = hold_bank[t] ? held_bank[t] : bank_v;
        tile_stat[t].time_valid = tile_time_valid[t];
        tile_stat[t].fail_silent = lv_fail_silent[t];
        tile_stat[t].tt_stopped = lv_stopped[t];
        tile_stat[t].cut_off = lv_cut_off[t];
        tile_stat[t].guard_event = ev_guard[t];
        tile_stat[t].be_drop = ev_drop[t];
        tile_stat[t].be_drops = ev_drops[t];
        tile_stat[t].collision = ev_collision[t];
        tile_stat[t].ecc_corrected_entry = ev_ecc_entry[t] || cfg_ecc_entry[t];
        tile_stat[t].ecc_corrected_window = ev_ecc_window[t] || cfg_ecc_window[t];
        tile_stat[t].mon_fail = ev_mon_fail[t];
        tile_stat[t].mon_overrun = ev_mon_overrun[t];
        tile_stat[t].pwr_deny = ev_pwr_deny[t];
        tile_stat[t].pwr_timeout = ev_pwr_timeout[t];
        tile_stat[t].decision_lost = ev_decision_lost[t];
        tile_stat[t].sched_errors = ev_sched_errors[t];
        tile_stat[t].route_error = ev_route_error[t];
        tile_stat[t].be_discards = ev_be_discards[t];
        tile_stat[t].be_reject = ev_be_reject[t];
        tile_stat[t].single_copy = ev_single_copy[t];
        tile_stat[t].quiescent = lv_quiescent[t];
      end
    end
  end

  // monitor

  // every completed access, and the broadcast it must cause exactly Latency edges later
  int unsigned apb_done_count;
  logic [31:0] done_rdata;
  bit done_err;
  longint done_edge;
  longint done_now;
  longint done_tick;
  longint done_cycle;
  bit net_started;

  bit exp_start[longint];
  bit exp_commit[longint];
  longint exp_commit_cycle[longint];
  bit exp_bank[longint];
  logic [MaxTiles-1:0] exp_resync[longint];
  logic [MaxTiles-1:0] exp_clear[longint];
  longint exp_cl0;
  longint exp_cl1;
  int unsigned exp_cut;
  int unsigned exp_stall;
  longint upd_cl0[longint];
  longint upd_cl1[longint];
  int unsigned upd_cut[longint];
  int unsigned upd_stall[longint];
  int unsigned ctl_starts;
  int unsigned ctl_commits;
  bit bank_sel_v;

  // the commit target as the specification extends the written low word
  function automatic longint extend_target(logic [31:0] n, longint cycle);
    longint target = (cycle & ~longint'(32'hFFFF_FFFF)) | longint'(n);
    if (n < cycle[31:0]) target += 64'h1_0000_0000;
    return target;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      exp_cl0 = longint'(20'hFFFFF);
      exp_cl1 = longint'(20'hFFFFF);
      exp_cut = Cfg.guard_cut_cycles;
      exp_stall = Cfg.be_stall_limit;
      net_started = 0;
      bank_sel_v = 0;
      exp_start.delete();
      exp_commit.delete();
      exp_resync.delete();
      exp_clear.delete();
      upd_cl0.delete();
      upd_cl1.delete();
      upd_cut.delete();
      upd_stall.delete();
    end else begin
      // broadcast against the accesses that caused it
      if (upd_cl0.exists(edge_count)) exp_cl0 = upd_cl0[edge_count];
      if (upd_cl1.exists(edge_count)) exp_cl1 = upd_cl1[edge_count];
      if (upd_cut.exists(edge_count)) exp_cut = upd_cut[edge_count];
      if (upd_stall.exists(edge_count)) exp_stall = upd_stall[edge_count];
      check(ctl.start == exp_start.exists(edge_count), $sformatf("ctl.start %0b", ctl.start));
      check(ctl.commit == exp_commit.exists(edge_count), $sformatf("ctl.commit %0b", ctl.commit));
      if (ctl.start || ctl.commit) check(ctl.bank == exp_bank[edge_count], "ctl.bank");
      if (ctl.commit)
        check(longint'(ctl.commit_cycle) == exp_commit_cycle[edge_count], $sformatf(
              "ctl.commit_cycle %0d, %0d expected", ctl.commit_cycle, exp_commit_cycle[edge_count]
              ));
      check(ctl.resync == (exp_resync.exists(edge_count) ? exp_resync[edge_count] : '0),
            "ctl.resync");
      check(ctl.guard_clear == (exp_clear.exists(edge_count) ? exp_clear[edge_count] : '0),
            "ctl.guard_clear");
      check(longint'(ctl.cycle_last0) == exp_cl0, $sformatf(
            "ctl.cycle_last0 %0d, %0d expected", ctl.cycle_last0, exp_cl0));
      check(longint'(ctl.cycle_last1) == exp_cl1, $sformatf(
            "ctl.cycle_last1 %0d, %0d expected", ctl.cycle_last1, exp_cl1));
      check(int'(ctl.guard_cut_cycles) == exp_cut, "ctl.guard_cut_cycles");
      check(int'(ctl.be_stall_limit) == exp_stall, "ctl.be_stall_limit");
      if (ctl.start) ctl_starts++;
      if (ctl.commit) ctl_commits++;

      // apb protocol seen from the master side
      if (apb_req.psel && apb_req.penable && apb_rsp.pready) begin
        done_rdata = apb_rsp.prdata;
        done_err   = apb_rsp.pslverr;
        done_edge  = edge_count;
        done_now   = now_v;
        done_tick  = tick_v;
        done_cycle = cycle_v;
        if (apb_req.pwrite && !apb_rsp.pslverr) begin
          unique case (apb_req.paddr)
            AddrCommit: begin
              exp_bank[edge_count+Latency] = bank_sel_v;
              if (!net_started) begin
                exp_start[edge_count+Latency] = 1;
                net_started = 1;
              end else begin
                exp_commit[edge_count+Latency] = 1;
                exp_commit_cycle[edge_count+Latency] = extend_target(apb_req.pwdata, cycle_v);
              end
            end
            AddrBankSel: bank_sel_v = apb_req.pwdata[0];
            AddrResync: exp_resync[edge_count+Latency] = apb_req.pwdata[MaxTiles-1:0];
            AddrGuardClear: exp_clear[edge_count+Latency] = apb_req.pwdata[MaxTiles-1:0];
            AddrCycleLen0: upd_cl0[edge_count+Latency] = longint'(20'(apb_req.pwdata[20:0] - 1));
            AddrCycleLen1: upd_cl1[edge_count+Latency] = longint'(20'(apb_req.pwdata[20:0] - 1));
            AddrGuardLimit: upd_cut[edge_count+Latency] = apb_req.pwdata[3:0];
            AddrBeStallLimit: upd_stall[edge_count+Latency] = apb_req.pwdata[15:0];
            default: ;
          endcase
        end
        apb_done_count++;
      end
      edge_count++;
    end
  end

  initial edge_count = 0;

  // diagnosis readout: the suspicion of the addressed resource one tick later
  logic [7:0] susp_table[128];

  always @(posedge clk) susp <= susp_table[susp_addr];

  // fault log queue, manager settings and fence pulses, against completed accesses
  logic [31:0] log_model[$];
  int unsigned log_drops;
  int unsigned log_pushes;
  int unsigned log_reads;
  int unsigned m_weight;
  int unsigned m_decay;
  int unsigned m_threshold;
  int unsigned m_margin;
  longint m_eval[2];
  int unsigned m_pwr_timeout;
  logic [MaxRes-1:0][CtxW-1:0] m_events;
  bit fence_set_due[longint];
  bit fence_clear_due[longint];
  int unsigned fence_id_due[longint];
  int unsigned fence_pulses;

  always @(posedge clk) begin
    if (!rst_n) begin
      log_model.delete();
      log_drops = 0;
      m_weight = 1;
      m_decay = 1;
      m_threshold = 4;
      m_margin = 2;
      m_eval[0] = 0;
      m_eval[1] = 0;
      m_pwr_timeout = 256;
      m_events = '0;
      fence_set_due.delete();
      fence_clear_due.delete();
      fence_id_due.delete();
    end else begin
      bit done;
      bit ok_write;
      bit drop;
      done = apb_req.psel && apb_req.penable && apb_rsp.pready;
      ok_write = done && apb_req.pwrite && !apb_rsp.pslverr;

      // outputs show every write completed on an earlier edge
      check(
          int'(mgr_cfg.weight) == m_weight && int'(mgr_cfg.decay) == m_decay
            && int'(mgr_cfg.threshold) == m_threshold && int'(mgr_cfg.margin) == m_margin,
          $sformatf(
          "manager weights %0d %0d %0d %0d",
          mgr_cfg.weight,
          mgr_cfg.decay,
          mgr_cfg.threshold,
          mgr_cfg.margin
          ));
      check(longint'(mgr_cfg.eval_tick0) == m_eval[0] && longint'(mgr_cfg.eval_tick1) == m_eval[1],
            $sformatf("evaluation ticks %0d %0d", mgr_cfg.eval_tick0, mgr_cfg.eval_tick1));
      check(int'(pwr_timeout) == m_pwr_timeout, $sformatf("pwr_timeout %0d", pwr_timeout));
      check(event_table == m_events, "fault event table");
      check(mgr_cfg.fence_set == fence_set_due.exists(edge_count), "fence_set pulse");
      check(mgr_cfg.fence_clear == fence_clear_due.exists(edge_count), "fence_clear pulse");
      if (mgr_cfg.fence_set || mgr_cfg.fence_clear) begin
        check(int'(mgr_cfg.fence_id) == fence_id_due[edge_count], "fence_id");
        fence_pulses++;
      end

      if (ok_write) begin
        unique case (apb_req.paddr)
          AddrDiagWeight: m_weight = apb_req.pwdata[3:0];
          AddrDiagDecay: m_decay = apb_req.pwdata[3:0];
          AddrDiagThreshold: m_threshold = apb_req.pwdata[7:0];
          AddrDiagMargin: m_margin = apb_req.pwdata[7:0];
          AddrEvalTick0: m_eval[0] = apb_req.pwdata[19:0];
          AddrEvalTick1: m_eval[1] = apb_req.pwdata[19:0];
          AddrPwrTimeout: m_pwr_timeout = apb_req.pwdata[15:0];
          AddrFenceSet: begin
            fence_set_due[edge_count+1] = 1;
            fence_id_due[edge_count+1]  = apb_req.pwdata[6:0];
          end
          AddrFenceClear: begin
            fence_clear_due[edge_count+1] = 1;
            fence_id_due[edge_count+1] = apb_req.pwdata[6:0];
          end
          default: begin
            if (apb_req.paddr >= AddrFaultEvent && apb_req.paddr < AddrFaultEvent + 4 * MaxRes) begin
              m_events[(apb_req.paddr-AddrFaultEvent)/4] = apb_req.pwdata[CtxW-1:0];
            end
          end
        endcase
      end

      // a read pops the head before an entry pushed on the same tick is taken
      if (done && !apb_req.pwrite && apb_req.paddr == AddrFaultLog) begin
        check(!apb_rsp.pslverr, "FAULT_LOG read refused");
        check(apb_rsp.prdata == (log_model.size() > 0 ? log_model[0] : 32'd0), $sformatf(
              "FAULT_LOG read 0x%08h, 0x%08h expected",
              apb_rsp.prdata,
              log_model.size() > 0 ? log_model[0] : 32'd0
              ));
        if (log_model.size() > 0) void'(log_model.pop_front());
        log_reads++;
      end
      if (done && !apb_req.pwrite && apb_req.paddr == AddrFaultLogCount) begin
        check(apb_rsp.prdata == {8'd0, 8'(log_drops), 11'd0, 5'(log_model.size())}, $sformatf(
              "FAULT_LOG_COUNT 0x%08h, %0d dropped and %0d waiting expected",
              apb_rsp.prdata,
              log_drops,
              log_model.size()
              ));
      end
      drop = 0;
      if (log_in.valid) begin
        if (log_model.size() < LogDepth) begin
          log_model.push_back({1'b1, log_in[30:0]});
          log_pushes++;
        end else begin
          drop = 1;
        end
      end
      if (ok_write && apb_req.paddr == AddrFaultLogCount) log_drops = drop;
      else if (drop && log_drops < 255) log_drops++;
    end
  end

  // apb master

  task automatic apb_idle();
    apb_req = '0;
  endtask

  // with read_wdata_moves set, a read drives a new PWDATA on every cycle of its access
  bit read_wdata_moves;
  int unsigned wdata_moves;

  // one transfer, called on a falling edge, which opens the setup phase
  task automatic apb_xfer(input logic [31:0] addr, input bit write, input logic [31:0] wdata,
                          input logic [3:0] strb, output logic [31:0] rdata, output bit err);
    int unsigned prior = apb_done_count;
    int unsigned waited = 0;
    apb_req.paddr = addr;
    apb_req.pwrite = write;
    apb_req.pwdata = wdata;
    apb_req.pstrb = strb;
    apb_req.pprot = 3'(rnd(8));
    apb_req.psel = 1'b1;
    apb_req.penable = 1'b0;
    @(negedge clk);
    apb_req.penable = 1'b1;
    do begin
      if (read_wdata_moves && !write) begin
        apb_req.pwdata = apb_req.pwdata + 32'h9E37_79B9;
        wdata_moves++;
      end
      @(negedge clk);
      waited++;
      if (waited > 5000) fail($sformatf("PREADY low for 5000 cycles at 0x%08h", addr));
    end while (apb_done_count == prior);
    rdata = done_rdata;
    err = done_err;
    access_cycles = waited;
    apb_req.psel = 1'b0;
    apb_req.penable = 1'b0;
    if (!write) apb_req.pwdata = {$urandom};
    repeat (rnd(3)) @(negedge clk);
  endtask

  task automatic wr(input logic [31:0] addr, input logic [31:0] data, output bit err);
    logic [31:0] unused;
    apb_xfer(addr, 1'b1, data, 4'hF, unused, err);
  endtask

  task automatic rd(input logic [31:0] addr, output logic [31:0] data, output bit err);
    apb_xfer(addr, 1'b0, {$urandom}, 4'h0, data, err);
  endtask

  task automatic wr_ok(input logic [31:0] addr, input logic [31:0] data, input string what);
    bit err;
    wr(addr, data, err);
    check(!err, $sformatf("%s: write 0x%08h = 0x%08h ended with PSLVERR", what, addr, data));
  endtask

  task automatic wr_refused(input logic [31:0] addr, input logic [31:0] data, input string what);
    bit err;
    wr(addr, data, err);
    check(err, $sformatf("%s: write 0x%08h = 0x%08h accepted, PSLVERR expected", what, addr, data));
  endtask

  task automatic rd_ok(input logic [31:0] addr, output logic [31:0] data, input string what);
    bit err;
    rd(addr, data, err);
    check(!err, $sformatf("%s: read 0x%08h ended with PSLVERR", what, addr));
  endtask

  task automatic rd_expect(input logic [31:0] addr, input logic [31:0] expected, input string what);
    logic [31:0] data;
    rd_ok(addr, data, what);
    check(data == expected, $sformatf(
          "%s: read 0x%08h = 0x%08h, 0x%08h expected", what, addr, data, expected));
  endtask

  task automatic cycles(input int n);
    repeat (n) @(negedge clk);
  endtask

  // tests

  typedef struct {
    logic [31:0] addr;
    logic [31:0] reset;
    logic [31:0] mask;
    string       kind;
  } reg_desc_t;

  task automatic test_reset_and_access();
    reg_desc_t regs[$];
    logic [31:0] data;
    logic [31:0] value;
    bit err;

    regs = '{
        '{AddrId, 32'h5050_4E01, '0, "RO"},
        '{AddrHwcfg, 32'h000A_5044, '0, "RO"},
        '{AddrStatus, 0, '0, "RO"},
        '{AddrBankSel, 0, 32'h1, "RW"},
        '{AddrCycleLen0, 0, 32'h1F_FFFF, "RW"},
        '{AddrCycleLen1, 0, 32'h1F_FFFF, "RW"},
        '{AddrCommit, 0, '0, "COMMIT"},
        '{AddrCycleLo, 0, '0, "RO"},
        '{AddrCycleHi, 0, '0, "RO"},
        '{AddrTick, 0, '0, "RO"},
        '{AddrTimeLo, 0, '0, "TIME"},
        '{AddrTimeHi, 0, '0, "RO"},
        '{AddrResync, 0, '0, "WO"},
        '{AddrGuardClear, 0, '0, "WO"},
        '{AddrGuardLimit, 32'(Cfg.guard_cut_cycles), 32'hF, "RW"},
        '{AddrFaultLog, 0, '0, "RO"},
        '{AddrFaultLogCount, 0, '0, "CLR"},
        '{AddrIrqStatus, 0, '0, "W1C"},
        '{AddrIrqEnable, 0, IrqMask, "RW"},
        '{AddrTileRunning, 0, '0, "RO"},
        '{AddrTileStopped, 0, '0, "RO"},
        '{AddrTileCutoff, 0, '0, "RO"},
        '{AddrTileFailsilent, 0, '0, "RO"},
        '{AddrBeStallLimit, 32'(Cfg.be_stall_limit), 32'hFFFF, "RW"},
        '{AddrEpochLo, 0, '0, "RO"},
        '{AddrEpochHi, 0, '0, "RO"},
        '{AddrEvalTick0, 0, 32'hF_FFFF, "RW"},
        '{AddrEvalTick1, 0, 32'hF_FFFF, "RW"},
        '{AddrDiagWeight, 1, 32'hF, "RW"},
        '{AddrDiagDecay, 1, 32'hF, "RW"},
        '{AddrDiagThreshold, 4, 32'hFF, "RW"},
        '{AddrDiagMargin, 2, 32'hFF, "RW"},
        '{AddrDiagRecords, 0, '0, "CLR"},
        '{AddrDiagNamed, 0, '0, "RO"},
        '{AddrDiagGroup, 0, '0, "RO"},
        '{AddrDiagSuspSel, 0, 32'h7F, "RW"},
        '{AddrDiagSusp, 32'(susp_table[0]), '0, "RO"},
        '{AddrFenceSet, 0, '0, "FENCE"},
        '{AddrFenceClear, 0, '0, "FENCE"},
        '{AddrFenced0, 0, '0, "RO"},
        '{AddrFenced1, 0, '0, "RO"},
        '{AddrFenced2, 0, '0, "RO"},
        '{AddrContext, 0, '0, "RO"},
        '{AddrPwrTimeout, 256, 32'hFFFF, "RW"},
        '{AddrScrubCtrl, 0, 32'hFFFF_0001, "RW"},
        '{AddrScrubCorrected, 0, '0, "CLR"},
        '{AddrScrubFatal, 0, '0, "CLR"},
        '{AddrScrubLast, 0, '0, "RO"},
        '{AddrFaultCount, 0, '0, "CLR"},
        '{AddrFaultCount + 4 * 79, 0, '0, "CLR"},
        '{AddrFaultCount + 4 * 32'(rnd(80)), 0, '0, "CLR"},
        '{AddrFaultEvent, 0, 32'hFF, "RW"},
        '{AddrFaultEvent + 4 * 79, 0, 32'hFF, "RW"},
        '{AddrFaultEvent + 4 * 32'(rnd(80)), 0, 32'hFF, "RW"}
    };

    // reset values
    foreach (regs[i]) begin
      if (regs[i].kind == "TIME") begin
        rd_ok(regs[i].addr, data, "TIME_LO after reset");
        check(longint'(data) == (done_now & 64'hFFFF_FFFF), $sformatf(
              "TIME_LO %0d, now %0d on the completing tick", data, done_now));
      end else begin
        rd_expect(regs[i].addr, regs[i].reset, $sformatf("reset value of 0x%03h", regs[i].addr));
      end
    end

    // access types
    foreach (regs[i]) begin
      value = {$urandom};
      // the scrub stays off here, so its walk starts at zero in its own test
      if (regs[i].addr == AddrScrubCtrl) value[0] = 1'b0;
      if (regs[i].kind == "RW") begin
        wr_ok(regs[i].addr, value, "RW register");
        rd_expect(regs[i].addr, value & regs[i].mask, "RW read back");
        wr_ok(regs[i].addr, regs[i].reset, "RW register restore");
      end else if (regs[i].kind == "RO" || regs[i].kind == "TIME") begin
        wr_refused(regs[i].addr, value, "write to a read-only register");
      end else if (regs[i].kind == "WO") begin
        wr_ok(regs[i].addr, value, "write-only register");
        rd_expect(regs[i].addr, 0, "write-only register reads zero");
      end else if (regs[i].kind == "W1C") begin
        wr_ok(regs[i].addr, value, "W1C register");
        rd_expect(regs[i].addr, 0, "W1C register stays clear");
      end else if (regs[i].kind == "CLR") begin
        wr_ok(regs[i].addr, value, "counter clear");
        rd_expect(regs[i].addr, 0, "cleared counter");
      end else if (regs[i].kind == "FENCE") begin
        wr_ok(regs[i].addr, value % MaxRes, "fence write");
        rd_expect(regs[i].addr, 0, "fence register reads zero");
        wr_refused(regs[i].addr, MaxRes + value % (128 - MaxRes), "fence of a resource id past 79");
      end
    end
    rd_expect(AddrId, 32'h5050_4E01, "ID unchanged by a write");
    rd_expect(AddrStatus, 0, "STATUS unchanged by a write");

    // SINGLE_COPY of every tile
    for (int t = 0; t < NumTiles; t++) begin
      rd_expect(tile_addr(t, OffSingleCopy), 0, $sformatf("SINGLE_COPY of tile %0d after reset", t));
    end
    wr_ok(tile_addr(NumTiles - 1, OffSingleCopy), {$urandom}, "SINGLE_COPY clear");
    rd_expect(tile_addr(NumTiles - 1, OffSingleCopy), 0, "SINGLE_COPY after a clear");

    // TIME_HI is the upper half latched by the last TIME_LO read
    rd_ok(AddrTimeLo, data, "TIME_LO");
    value = 32'(done_now >> 32);
    rd_expect(AddrTimeHi, value, "TIME_HI latched");

    // PSTRB and unmapped addresses
    for (int k = 0; k < 20; k++) begin
      logic [31:0] data_before;
      logic [31:0] strb = 32'(rnd(15));
      rd_ok(AddrDiag, data_before, "DIAG prior a partial write");
      apb_xfer(AddrDiag, 1'b1, {$urandom}, strb[3:0], data, err);
      check(err, $sformatf("PSTRB 0x%0h accepted", strb[3:0]));
      rd_expect(AddrDiag, data_before, "partial write changed nothing");
    end
    begin
      logic [31:0] unmapped[$] = '{
          32'h008,
          32'h06C,
          32'h078,
          32'h07C,
          32'h0AC,
          32'h0BC,
          32'h0D8,
          32'h0FC,
          32'h100,
          32'h3FC,
          32'h540,
          32'h5FC,
          32'h740,
          32'h800,
          32'hFFC,
          32'h011,
          32'h002,
          32'h0001_0000,
          32'h000F_FFFC,
          32'h0020_0000,
          32'h0110_0000,
          32'h8010_0000,
          tile_addr(3, 32'h5060),
          tile_addr(3, 32'h50FC),
          tile_addr(3, 32'h5140),
          tile_addr(3, 32'h6000),
          tile_addr(3, 32'h8000),
          tile_addr(3, 32'hFFFC),
          tile_addr(3, 32'h5101),
          tile_addr(3, 32'h4002)
      };
      int unsigned prior;
      foreach (unmapped[i]) begin
        prior = cfg_requests;
        rd(unmapped[i], data, err);
        check(err, $sformatf("read of unmapped 0x%08h accepted", unmapped[i]));
        wr(unmapped[i], {$urandom}, err);
        check(err, $sformatf("write of unmapped 0x%08h accepted", unmapped[i]));
        cycles(4);
        check(cfg_requests == prior, $sformatf("unmapped 0x%08h reached the config bus", unmapped[i]
              ));
      end
    end
    // a write to TILE_STAT is refused
    wr_refused(tile_addr(2, OffTileStat), 1, "TILE_STAT write");
  endtask

  // three-word entry write, and reads of every word
  task automatic entry_write(input int tile, input int bank, input int entry,
                             input logic [EntryW-1:0] value);
    wr_ok(entry_addr(tile, entry, 0), value[31:0], "entry word 0");
    wr_ok(entry_addr(tile, entry, 1), value[63:32], "entry word 1");
    wr_ok(entry_addr(tile, entry, 2), 32'(value[EntryW-1:64]), "entry word 2");
    check(entry_mem.exists(mem_key(tile, bank, entry)) && entry_mem[mem_key(tile, bank, entry
          )].data == value, $sformatf(
          "tile %0d bank %0d entry %0d not written with the staged words", tile, bank, entry));
  endtask

  task automatic entry_check(input int tile, input int bank, input int entry);
    entry_t stored = entry_mem[mem_key(tile, bank, entry)];
    rd_expect(entry_addr(tile, entry, 0), stored.data[31:0], "entry word 0 read");
    rd_expect(entry_addr(tile, entry, 1), stored.data[63:32], "entry word 1 read");
    rd_expect(entry_addr(tile, entry, 2), 32'(stored.data[EntryW-1:64]), "entry word 2 read");
    rd_expect(entry_addr(tile, entry, 3), 32'(stored.check), "entry check bits read");
  endtask

  task automatic test_config_access();
    int unsigned prior;

    for (int k = 0; k < 40; k++) begin
      int tile = rnd(NumTiles);
      int bank = rnd(2);
      int entry = rnd(1024);
      int window = rnd(1024);
      int mode = rnd(8);
      logic [EntryW-1:0] value = {$urandom, $urandom, $urandom};
      logic [31:0] word = {$urandom};
      cfg_max_delay = rnd(12);
      wr_ok(AddrBankSel, 32'(bank), "SCHED_BANK_SEL");
      entry_write(tile, bank, entry, value);
      entry_check(tile, bank, entry);
      wr_ok(tile_addr(tile, OffWindow + 32'(4 * window)), word, "WINDOW");
      check(window_mem[mem_key(tile, bank, window)] == word, "window stored");
      rd_expect(tile_addr(tile, OffWindow + 32'(4 * window)), word, "WINDOW read");
      wr_ok(tile_addr(tile, OffRoot + 32'(4 * mode)), word, "GUARD_ROOT");
      check(root_mem[tile][bank][mode] == word[PtrW-1:0], "guard root stored");
      rd_expect(tile_addr(tile, OffRoot + 32'(4 * mode)), 32'(word[PtrW-1:0]), "GUARD_ROOT read");
    end

    // check bits are never written
    prior = cfg_requests;
    wr_refused(entry_addr(1, 9, 3), 32'h55, "write of entry check bits");
    cycles(4);
    check(cfg_requests == prior, "a check-bit write reached the config bus");

    // staging words are shared and only the third word writes
    wr_ok(AddrBankSel, 0, "SCHED_BANK_SEL");
    prior = cfg_requests;
    wr_ok(entry_addr(4, 100, 0), 32'h1111_1111, "stage word 0");
    wr_ok(entry_addr(4, 100, 1), 32'h2222_2222, "stage word 1");
    cycles(4);
    check(cfg_requests == prior, "staging words reached the config bus");
    wr_ok(entry_addr(4, 200, 2), 32'h3F, "entry word 2 of another entry");
    check(entry_mem[mem_key(4, 0, 200)].data == {6'h3F, 32'h2222_2222, 32'h1111_1111},
          "entry written from the last staged words");
  endtask

  // PWDATA means nothing on a read, so a requester may change it while the read waits
  task automatic test_read_wdata_moves();
    int unsigned delay_before = cfg_max_delay;
    wr_ok(AddrBankSel, 0, "SCHED_BANK_SEL");
    for (int k = 0; k < 8; k++) begin
      int tile = rnd(NumTiles);
      int mode = rnd(8);
      logic [31:0] word = {$urandom};
      logic [31:0] data;
      cfg_max_delay = 2 + rnd(8);
      wr_ok(tile_addr(tile, OffRoot + 32'(4 * mode)), word, "GUARD_ROOT");
      read_wdata_moves = 1'b1;
      wdata_moves = 0;
      rd_ok(tile_addr(tile, OffRoot + 32'(4 * mode)), data, "GUARD_ROOT read with moving PWDATA");
      read_wdata_moves = 1'b0;
      check(access_cycles > 2 && wdata_moves == access_cycles, $sformatf(
            "GUARD_ROOT read waited %0d cycles with %0d PWDATA changes", access_cycles, wdata_moves
            ));
      check(data == 32'(word[PtrW-1:0]), $sformatf(
            "GUARD_ROOT read with moving PWDATA = 0x%08h, 0x%08h expected", data,
            32'(word[PtrW-1:0])));
    end
    cfg_max_delay = delay_before;
  endtask

  // routes from a direction list
  function automatic logic [31:0] route_of(string dirs);
    logic [31:0] route = 0;
    int heading;
    int dir;
    for (int k = 0; k < dirs.len(); k++) begin
      unique case (dirs[k])
        "N": dir = 0;
        "E": dir = 1;
        "S": dir = 2;
        default: dir = 3;
      endcase
      if (k == 0) route |= 32'(dir);
      else if (dir == heading) route |= 32'(0) << (2 * k);
      else if (((dir - heading) & 3) == 3) route |= 32'(1) << (2 * k);
      else route |= 32'(2) << (2 * k);
      heading = dir;
    end
    route |= 32'(3) << (2 * dirs.len());
    return route;
  endfunction

  task automatic route_case(input int src, input int dst, input logic [31:0] route,
                            input bit expected, input string what);
    bit err;
    logic [RouteW-1:0] prior = route_mem[src][dst];
    bit model_ok = ppn_model_route_ok(src, dst, int'(route)) != 0;
    check(model_ok == expected, $sformatf("%s: the model says %0b", what, model_ok));
    cfg_max_delay = rnd(6);
    wr(tile_addr(src, OffRoute + 32'(4 * dst)), route, err);
    check(err == !expected, $sformatf(
          "%s: route 0x%07h from %0d to %0d %s", what, route, src, dst, err ? "refused" : "accepted"
          ));
    if (expected) begin
      check(route_mem[src][dst] == route[RouteW-1:0], $sformatf("%s: route not stored", what));
      rd_expect(tile_addr(src, OffRoute + 32'(4 * dst)), route, what);
    end else begin
      check(route_mem[src][dst] == prior, $sformatf("%s: refused route changed the table", what));
    end
  endtask

  task automatic test_routes();
    logic [31:0] twelve = route_of("WWWNNESENNES");
    route_case(5, 0, route_of("WN"), 1, "legal XY route");
    route_case(5, 7, route_of("EE"), 1, "legal straight route");
    route_case(0, 15, route_of("EEESSS"), 1, "legal six-hop route");
    route_case(15, 7, twelve, 1, "twelve-hop legal route");
    route_case(15, 11, twelve, 0, "twelve-hop route ending at the wrong tile");
    route_case(15, 7, twelve & 32'hFF_FFFF, 0, "thirteen codes without eject");
    route_case(0, 1, route_of("SENNEESSWS") & 32'hF_FFFF, 0, "route without eject");
    route_case(3, 10, route_of("WWWSSSENNNESS") & 32'h3FF_FFFF, 0, "thirteen-hop route");
    route_case(3, 10, route_of("WWWSSSENNNESS"), 0, "thirteen hops with an eject past the field");
    route_case(4, 0, route_of("ENW"), 0, "west after east");
    route_case(5, 0, route_of("NW"), 0, "north then west");
    route_case(0, 1, route_of("NES"), 0, "route off the mesh to the north");
    route_case(3, 7, route_of("ES"), 0, "route off the mesh to the east");
    route_case(12, 13, route_of("SEN"), 0, "route off the mesh to the south");
    route_case(0, 2, route_of("E"), 0, "route ending at the wrong tile");
    route_case(6, 6, 0, 1, "own entry zero");
    route_case(6, 6, route_of("E"), 0, "own entry nonzero");
    route_case(0, 1, route_of("E") | (32'(1) << 6), 0, "code after eject");
    route_case(0, 1, route_of("E") | (32'(1) << 30), 0, "bits above the route");
    route_case(9, 2, route_of("WNNEE"), 1, "west first then turns");

    // random routes against the model's verdict
    for (int k = 0; k < 300; k++) begin
      int src = rnd(NumTiles);
      int dst = rnd(NumTiles);
      logic [31:0] route;
      if (rnd(2) == 0) begin
        int hops = 1 + rnd(13);
        route = 32'(rnd(4));
        for (int h = 1; h < hops; h++) route |= 32'(rnd(3)) << (2 * h);
        if (hops < 13) route |= 32'(3) << (2 * hops);
      end else begin
        route = {6'd0, 26'($urandom)};
      end
      route_case(src, dst, route, ppn_model_route_ok(src, dst, int'(route)) != 0, "random route");
    end
  endtask

  // loads one entry into bank b of every tile except skip
  task automatic load_bank(input int bank, input int skip);
    wr_ok(AddrBankSel, 32'(bank), "SCHED_BANK_SEL");
    for (int t = 0; t < NumTiles; t++) begin
      if (t == skip) continue;
      if (rnd(2) == 0) entry_write(t, bank, 8 + rnd(100), {$urandom, $urandom, $urandom});
      else wr_ok(tile_addr(t, OffWindow + 32'(4 * rnd(1024))), {$urandom}, "WINDOW load");
    end
  endtask

  task automatic status_expect(input logic [31:0] mask, input logic [31:0] value,
                               input string what);
    logic [31:0] data;
    rd_ok(AddrStatus, data, what);
    check((data & mask) == value, $sformatf("%s: STATUS 0x%08h", what, data));
  endtask

  int unsigned len0;
  int unsigned len1;

  task automatic test_unloaded();
    len0 = 64 + rnd(100);
    len1 = 64 + rnd(100);
    wr_ok(AddrBankSel, 0, "SCHED_BANK_SEL");
    wr_ok(AddrCycleLen0, len0, "CYCLE_LEN0");
    wr_ok(AddrCycleLen1, len1, "CYCLE_LEN1");
    wr_refused(AddrCommit, {$urandom}, "start of an unloaded bank");
    status_expect(32'h33F, 32'h010, "refused start");
    rd_expect(AddrIrqStatus, 32'h2, "COMMIT_REFUSED interrupt");
    wr_ok(AddrIrqStatus, 32'h2, "IRQ clear");

    // bank 0 loaded on every tile but one
    load_bank(0, 7);
    status_expect(32'h300, 32'h000, "bank 0 missing on tile 7");
    wr_refused(AddrCommit, {$urandom}, "start of a bank unloaded on one tile");
    wr_ok(AddrBankSel, 0, "SCHED_BANK_SEL");
    entry_write(7, 0, 8, {$urandom, $urandom, $urandom});
    status_expect(32'h300, 32'h100, "bank 0 loaded");
  endtask

  task automatic test_start();
    logic [31:0] data;
    int unsigned prior;
    int held;
    longint epoch;
    logic [31:0] high;
    logic [31:0] low;

    // cycle length range
    wr_ok(AddrCycleLen0, 63, "CYCLE_LEN0 too short");
    wr_refused(AddrCommit, 0, "start with a 63-tick cycle");
    wr_ok(AddrCycleLen0, (1 << 20) + 1, "CYCLE_LEN0 too long");
    wr_refused(AddrCommit, 0, "start with a cycle over 2^20");
    wr_ok(AddrCycleLen0, len0, "CYCLE_LEN0");
    wr_ok(AddrIrqStatus, '1, "IRQ clear");

    // the start, with one tile late to report
    held = 1 + rnd(NumTiles - 1);
    hold_running[held] = 1;
    prior = ctl_starts;
    start_edge = -1;
    wr_ok(AddrCommit, {$urandom}, "start of bank 0");
    start_edge = done_edge;
    cycles(Latency + 1);
    check(ctl_starts == prior + 1, "no start broadcast");
    status_expect(32'h3F, 32'h20, "starting");
    rd_expect(AddrCommit, 0, "COMMIT_AT_CYCLE after a start");
    wr_refused(AddrCommit, 1000, "commit while starting");
    status_expect(32'h3F, 32'h30, "refused commit while starting");
    wr_ok(AddrIrqStatus, '1, "IRQ clear");
    while (!sched_running) @(negedge clk);
    cycles(200);
    status_expect(32'h3F, 32'h30, "tile not reporting running");
    hold_running[held] = 0;
    cycles(4);
    status_expect(32'h3F, 32'h13, "running on bank 0");
    rd_expect(AddrIrqStatus, 32'h1, "COMMIT_DONE interrupt after start");
    wr_ok(AddrIrqStatus, '1, "IRQ clear");

    // epoch and time registers
    rd_ok(AddrEpochLo, low, "EPOCH_LO");
    rd_ok(AddrEpochHi, high, "EPOCH_HI");
    epoch = {high, low};
    check(epoch == epoch_v, $sformatf("EPOCH %0d, %0d expected", epoch, epoch_v));
    for (int k = 0; k < 30; k++) begin
      rd_ok(AddrTick, data, "TICK");
      check(longint'(data) == done_tick, $sformatf("TICK %0d, %0d expected", data, done_tick));
      rd_ok(AddrCycleLo, data, "CYCLE_LO");
      check(longint'(data) == done_cycle, $sformatf("CYCLE_LO %0d, %0d expected", data, done_cycle
            ));
      rd_ok(AddrCycleHi, data, "CYCLE_HI");
      check(data == 0, "CYCLE_HI");
      rd_ok(AddrTimeLo, data, "TIME_LO");
      check(longint'(data) == (done_now & 64'hFFFF_FFFF), "TIME_LO");
      cycles(rnd(len0));
    end

    // tile 0 without time: the next tile is shown
    force_invalid[0] = 1;
    for (int k = 0; k < 10; k++) begin
      rd_ok(AddrTick, data, "TICK from tile 1");
      check(longint'(data) == done_tick, $sformatf(
            "TICK %0d from tile 1, %0d expected", data, done_tick));
      rd_ok(AddrTimeLo, data, "TIME_LO from tile 1");
      check(longint'(data) == (done_now & 64'hFFFF_FFFF), "TIME_LO from tile 1");
    end
    force_invalid[0] = 0;
  endtask

  task automatic test_protection();
    int unsigned prior;
    int tile = rnd(NumTiles);
    logic [31:0] data;

    wr_ok(AddrBankSel, 0, "SCHED_BANK_SEL active");
    prior = cfg_requests;
    wr_refused(entry_addr(tile, 20, 0), {$urandom}, "active bank entry word 0");
    wr_refused(entry_addr(tile, 20, 1), {$urandom}, "active bank entry word 1");
    wr_refused(entry_addr(tile, 20, 2), {$urandom}, "active bank entry word 2");
    wr_refused(tile_addr(tile, OffWindow + 32'h40), {$urandom}, "active bank window");
    wr_refused(tile_addr(tile, OffRoot + 32'h4), {$urandom}, "active bank guard root");
    wr_refused(AddrCycleLen0, 200, "active bank cycle length");
    rd_expect(AddrCycleLen0, len0, "CYCLE_LEN0 unchanged");
    wr_refused(AddrEvalTick0, 40, "active bank evaluation tick");
    rd_expect(AddrEvalTick0, 0, "EVAL_TICK0 unchanged");
    wr_ok(AddrEvalTick1, 32'hFFF0_0000 | 32'(len1 - 20), "inactive bank evaluation tick");
    rd_expect(AddrEvalTick1, 32'(len1 - 20), "EVAL_TICK1");
    cycles(4);
    check(cfg_requests == prior, "a refused write reached the config bus");

    // reads of the active bank and BE routes stay open
    rd_ok(tile_addr(tile, OffWindow + 32'h40), data, "active bank window read");
    route_case(tile, tile, 0, 1, "route write while running");

    // the other bank is writable
    load_bank(1, -1);
    wr_ok(AddrCycleLen1, len1, "CYCLE_LEN1");
    status_expect(32'h300, 32'h300, "both banks loaded");
  endtask

  // starts a write so that it completes on the tick with the given cycle and tick
  task automatic write_on_tick(input longint cycle, input longint tick, input logic [31:0] addr,
                               input logic [31:0] data, output bit err);
    logic [31:0] unused;
    longint last = cycle_last_of(bank_v);
    longint prev_cycle = (tick == 0) ? cycle - 1 : cycle;
    longint prev_tick = (tick == 0) ? last : tick - 1;
    // the setup phase takes the tick prior, the access phase the wanted one
    while (!(cycle_v == prev_cycle && tick_v == prev_tick)) begin
      if (cycle_v > prev_cycle) fail("missed the tick for a timed write");
      @(negedge clk);
    end
    apb_xfer(addr, 1'b1, data, 4'hF, unused, err);
    check(done_cycle == cycle && done_tick == tick, $sformatf(
          "timed write completed in cycle %0d tick %0d, cycle %0d tick %0d wanted",
          done_cycle,
          done_tick,
          cycle,
          tick
          ));
  endtask

  task automatic test_commit();
    bit err;
    longint n;
    longint commit_before;
    int held;

    wr_ok(AddrIrqEnable, 32'h3, "IRQ_ENABLE");
    wr_ok(AddrBankSel, 1, "SCHED_BANK_SEL");

    // n = current + 1 refused anywhere in the cycle
    n = cycle_v + 2;
    write_on_tick(n - 1, rnd(len0), AddrCommit, 32'(n), err);
    check(err, "COMMIT_AT_CYCLE n = current + 1 accepted");
    status_expect(32'h1F, 32'h13, "refused commit");
    check(irq === 1'b1, "interrupt for a refused commit");
    rd_expect(AddrIrqStatus, 32'h2, "COMMIT_REFUSED interrupt");
    wr_ok(AddrIrqStatus, 32'h2, "IRQ clear");
    check(irq === 1'b0, "interrupt cleared");

    // one tick late: tick 0 of cycle n - 1
    n = cycle_v + 3;
    write_on_tick(n - 1, 0, AddrCommit, 32'(n), err);
    check(err, "COMMIT_AT_CYCLE on tick 0 of cycle n - 1 accepted");

    // the last tick of cycle n - 2 is accepted and arrives in cycle n - 1
    n = cycle_v + 3;
    commit_before = ctl_commits;
    write_on_tick(n - 2, len0 - 1, AddrCommit, 32'(n), err);
    check(!err, "COMMIT_AT_CYCLE on the last tick of cycle n - 2 refused");
    cycles(Latency + 1);
    status_expect(32'h1F, 32'h0B, "commit pending");
    check(ctl_commits == commit_before + 1, "no commit broadcast");
    check(arrival_cycle == n - 1 && arrival_tick == Latency - 1, $sformatf(
          "commit arrived in cycle %0d tick %0d, cycle %0d tick %0d expected",
          arrival_cycle,
          arrival_tick,
          n - 1,
          Latency - 1
          ));
    rd_expect(AddrCommit, 32'(n), "COMMIT_AT_CYCLE shows the pending target");
    wr_refused(AddrEvalTick0, 30, "EVAL_TICK0 of the active bank while a commit is pending");
    wr_refused(AddrEvalTick1, 30, "EVAL_TICK1 of the pending bank");
    wr_refused(AddrCycleLen1, len1, "CYCLE_LEN1 of the pending bank");

    // a second commit while pending, and a commit naming the active bank
    wr_refused(AddrCommit, 32'(n + 10), "second commit while pending");
    status_expect(32'h1F, 32'h1B, "second commit refused");
    wr_ok(AddrIrqStatus, '1, "IRQ clear");

    // one tile is slow to report the new bank
    held = 1 + rnd(NumTiles - 1);
    held_bank[held] = 0;
    hold_bank[held] = 1;
    while (cycle_v < n) @(negedge clk);
    check(bank_v == 1, "the modelled tiles did not switch at cycle n");
    for (int k = 0; k < 20; k++) begin
      status_expect(32'h0F, 32'h0B, "one tile still on bank 0");
      cycles(rnd(20));
    end
    hold_bank[held] = 0;
    cycles(3);
    status_expect(32'h0F, 32'h07, "every tile on bank 1");
    rd_expect(AddrIrqStatus, 32'h1, "COMMIT_DONE interrupt");
    check(irq === 1'b1, "interrupt for COMMIT_DONE");
    wr_ok(AddrIrqStatus, 32'h1, "IRQ clear");
    wr_refused(AddrCommit, 32'(cycle_v + 10), "commit naming the active bank");
    wr_ok(AddrIrqStatus, '1, "IRQ clear");

    // bank 0 is now the inactive one: write and commit it back mid-cycle
    wr_ok(AddrBankSel, 0, "SCHED_BANK_SEL");
    wr_ok(AddrCycleLen0, len0, "CYCLE_LEN0 now writable");
    wr_ok(AddrEvalTick0, 32'(len0 - 10), "EVAL_TICK0 now writable");
    wr_refused(AddrEvalTick1, 30, "EVAL_TICK1 of the active bank");
    entry_write(rnd(NumTiles), 0, 300, {$urandom, $urandom, $urandom});
    n = cycle_v + 3 + rnd(3);
    write_on_tick(n - 2, rnd(len1 - 1), AddrCommit, 32'(n), err);
    check(!err, "commit back to bank 0 refused");
    while (cycle_v < n) @(negedge clk);
    cycles(3);
    status_expect(32'h1F, 32'h03, "back on bank 0");

    // a target past the 2^32 wrap of the written low word
    jump_to  = 64'h1_0000_0000 - 2 - rnd(2);
    jump_req = 1;
    while (jump_req) @(negedge clk);
    wr_ok(AddrBankSel, 1, "SCHED_BANK_SEL");
    n = cycle_v + 3;
    write_on_tick(n - 2, rnd(len0 - 1), AddrCommit, 32'(n), err);
    check(!err, "commit across the 2^32 wrap refused");
    while (cycle_v < n) @(negedge clk);
    cycles(3);
    check(bank_v == 1, "the modelled tiles did not switch after the wrap");
    status_expect(32'h1F, 32'h07, "bank 1 after the wrap");
    rd_expect(AddrCycleHi, 32'(cycle_v >> 32), "CYCLE_HI after the wrap");
    wr_ok(AddrIrqStatus, '1, "IRQ clear");
    wr_ok(AddrIrqEnable, 0, "IRQ_ENABLE");
  endtask

  // per-tile events in register order from GUARD_VIOLATIONS on
  task automatic set_event(input int tile, input int index, input int amount);
    unique case (index)
      0: ev_guard[tile] = amount != 0;
      1: begin
        ev_drops[tile] = 3'(amount);
        ev_drop[tile]  = amount != 0;
      end
      2: ev_collision[tile] = amount != 0;
      // one correction in either RAM, two in both
      3: begin
        ev_ecc_entry[tile]  = amount == 2 || (amount == 1 && rnd(2) == 0);
        ev_ecc_window[tile] = amount != 0 && !(amount == 1 && ev_ecc_entry[tile]);
      end
      4: ev_mon_fail[tile] = amount != 0;
      5: ev_mon_overrun[tile] = amount != 0;
      6: ev_pwr_deny[tile] = amount != 0;
      7: ev_pwr_timeout[tile] = amount != 0;
      8: ev_decision_lost[tile] = amount != 0;
      // up to three stop causes latched on one tick
      9: ev_sched_errors[tile] = 2'(amount);
      10: ev_route_error[tile] = amount != 0;
      11: ev_be_discards[tile] = DiscardCountW'(amount);
      12: ev_be_reject[tile] = amount != 0;
      default: ev_single_copy[tile] = amount != 0;
    endcase
  endtask

  task automatic clear_events();
    for (int t = 0; t < NumTiles; t++) begin
      for (int c = 0; c < NumCounters; c++) set_event(t, c, 0);
    end
  endtask

  typedef struct {
    string name;
    logic [31:0] value;
  } header_row_t;

  function automatic logic [31:0] ones(int bits);
    return (32'(1) << bits) - 1;
  endfunction

  // software's register header against the register map of this testbench, whose addresses
  // every other test here exercises
  task automatic test_header();
    header_row_t rows[$];
    int found[string];
    int differ = 0;

    rows.push_back('{"ID", AddrId});
    rows.push_back('{"HWCFG", AddrHwcfg});
    rows.push_back('{"STATUS", AddrStatus});
    rows.push_back('{"SCHED_BANK_SEL", AddrBankSel});
    rows.push_back('{"CYCLE_LEN0", AddrCycleLen0});
    rows.push_back('{"CYCLE_LEN1", AddrCycleLen1});
    rows.push_back('{"COMMIT_AT_CYCLE", AddrCommit});
    rows.push_back('{"CYCLE_LO", AddrCycleLo});
    rows.push_back('{"CYCLE_HI", AddrCycleHi});
    rows.push_back('{"TICK", AddrTick});
    rows.push_back('{"TIME_LO", AddrTimeLo});
    rows.push_back('{"TIME_HI", AddrTimeHi});
    rows.push_back('{"RESYNC", AddrResync});
    rows.push_back('{"GUARD_CLEAR", AddrGuardClear});
    rows.push_back('{"GUARD_LIMIT", AddrGuardLimit});
    rows.push_back('{"FAULT_LOG", AddrFaultLog});
    rows.push_back('{"FAULT_LOG_COUNT", AddrFaultLogCount});
    rows.push_back('{"IRQ_STATUS", AddrIrqStatus});
    rows.push_back('{"IRQ_ENABLE", AddrIrqEnable});
    rows.push_back('{"TILE_RUNNING", AddrTileRunning});
    rows.push_back('{"TILE_STOPPED", AddrTileStopped});
    rows.push_back('{"TILE_CUTOFF", AddrTileCutoff});
    rows.push_back('{"TILE_FAILSILENT", AddrTileFailsilent});
    rows.push_back('{"BE_STALL_LIMIT", AddrBeStallLimit});
    rows.push_back('{"EPOCH_LO", AddrEpochLo});
    rows.push_back('{"EPOCH_HI", AddrEpochHi});
    rows.push_back('{"EVAL_TICK0", AddrEvalTick0});
    rows.push_back('{"EVAL_TICK1", AddrEvalTick1});
    rows.push_back('{"DIAG_WEIGHT", AddrDiagWeight});
    rows.push_back('{"DIAG_DECAY", AddrDiagDecay});
    rows.push_back('{"DIAG_THRESHOLD", AddrDiagThreshold});
    rows.push_back('{"DIAG_MARGIN", AddrDiagMargin});
    rows.push_back('{"DIAG_RECORDS", AddrDiagRecords});
    rows.push_back('{"DIAG_NAMED", AddrDiagNamed});
    rows.push_back('{"DIAG_GROUP", AddrDiagGroup});
    rows.push_back('{"DIAG_SUSP_SEL", AddrDiagSuspSel});
    rows.push_back('{"DIAG_SUSP", AddrDiagSusp});
    rows.push_back('{"FENCE_SET", AddrFenceSet});
    rows.push_back('{"FENCE_CLEAR", AddrFenceClear});
    rows.push_back('{"FENCED0", AddrFenced0});
    rows.push_back('{"FENCED1", AddrFenced1});
    rows.push_back('{"FENCED2", AddrFenced2});
    rows.push_back('{"CONTEXT", AddrContext});
    rows.push_back('{"PWR_TIMEOUT", AddrPwrTimeout});
    rows.push_back('{"SCRUB_CTRL", AddrScrubCtrl});
    rows.push_back('{"SCRUB_CORRECTED", AddrScrubCorrected});
    rows.push_back('{"SCRUB_FATAL", AddrScrubFatal});
    rows.push_back('{"SCRUB_LAST", AddrScrubLast});
    rows.push_back('{"FAULT_COUNT", AddrFaultCount});
    rows.push_back('{"FAULT_EVENT", AddrFaultEvent});
    rows.push_back('{"ID_VALUE", 32'h5050_4E01});
    rows.push_back('{"STATUS_RUNNING", 32'(1) << StRunning});
    rows.push_back('{"STATUS_ACTIVE_VALID", 32'(1) << StActiveValid});
    rows.push_back('{"STATUS_ACTIVE_BANK", 32'(1) << StActiveBank});
    rows.push_back('{"STATUS_COMMIT_PENDING", 32'(1) << StPending});
    rows.push_back('{"STATUS_COMMIT_REFUSED", 32'(1) << StRefused});
    rows.push_back('{"STATUS_STARTING", 32'(1) << StStarting});
    rows.push_back('{"STATUS_LOADED0", 32'(1) << StLoaded0});
    rows.push_back('{"STATUS_LOADED1", 32'(1) << StLoaded1});
    rows.push_back('{"IRQ_COMMIT_DONE", 32'(1) << IrqDone});
    rows.push_back('{"IRQ_COMMIT_REFUSED", 32'(1) << IrqRefused});
    rows.push_back('{"IRQ_FAULT_LOG", 32'(1) << IrqFaultLog});
    rows.push_back('{"IRQ_AMBIGUOUS", 32'(1) << IrqAmbiguous});
    rows.push_back('{"IRQ_TT_STOPPED", 32'(1) << IrqStopped});
    rows.push_back('{"IRQ_CUT_OFF", 32'(1) << IrqCutOff});
    rows.push_back('{"IRQ_FENCED", 32'(1) << IrqFenced});
    rows.push_back('{"IRQ_FENCE_REFUSED", 32'(1) << IrqFenceRefused});
    rows.push_back('{"IRQ_SCRUB_FATAL", 32'(1) << IrqScrubFatal});
    rows.push_back('{"IRQ_POWER", 32'(1) << IrqPower});
    rows.push_back('{"IRQ_MON_OVERRUN", 32'(1) << IrqMonOverrun});
    rows.push_back('{"IRQ_DECISION_LOST", 32'(1) << IrqDecisionLost});
    rows.push_back('{"IRQ_FAULT_LOG_LOST", 32'(1) << IrqFaultLogLost});
    rows.push_back('{"FAULT_LOG_DEPTH", LogDepth});
    rows.push_back('{"TILE_BASE", TileBase});
    rows.push_back('{"TILE_STRIDE", TileStride});
    rows.push_back('{"WINDOW", OffWindow});
    rows.push_back('{"BE_ROUTE", OffRoute});
    rows.push_back('{"GUARD_ROOT", OffRoot});
    rows.push_back('{"TILE_STAT", OffTileStat});
    rows.push_back('{"PWR_STATE", OffPwrState});
    begin
      string counters[NumCounters] = '{
          "GUARD_VIOLATIONS",
          "BE_DROPS",
          "COLLISIONS",
          "ECC_CORRECTED",
          "MON_FAILS",
          "MON_OVERRUNS",
          "PWR_DENIES",
          "PWR_TIMEOUTS",
          "DECISIONS_LOST",
          "SCHED_ERRORS",
          "ROUTE_ERRORS",
          "BE_DISCARDS",
          "BE_REJECTS",
          "SINGLE_COPY"
      };
      foreach (counters[i]) begin
        rows.push_back('{counters[i], counter_addr(0, i) - TileBase});
      end
    end

    // fields, masks and reset values, from the bit ranges of the specification's tables
    rows.push_back('{"HWCFG_MESH_X_SHIFT", 0});
    rows.push_back('{"HWCFG_MESH_Y_SHIFT", 4});
    rows.push_back('{"HWCFG_TIME_MASTER_SHIFT", 8});
    rows.push_back('{"HWCFG_MGR_A_SHIFT", 12});
    rows.push_back('{"HWCFG_MGR_B_SHIFT", 16});
    rows.push_back('{"HWCFG_FIELD_MASK", ones(4)});
    rows.push_back('{"CYCLE_LEN_MASK", ones(21)});
    rows.push_back('{"CYCLE_LEN_MIN", 64});
    rows.push_back('{"CYCLE_LEN_MAX", 32'(1) << 20});
    rows.push_back('{"TICK_MASK", ones(20)});
    rows.push_back('{"CYCLE_HI_MASK", ones(44 - 32)});
    rows.push_back('{"GUARD_LIMIT_MASK", ones(4)});
    rows.push_back('{"BE_STALL_LIMIT_MASK", ones(16)});

    rows.push_back('{"FAULT_LOG_VALID", 32'(1) << 31});
    rows.push_back('{"FAULT_LOG_CLASS_SHIFT", 28});
    rows.push_back('{"FAULT_LOG_CLASS_MASK", ones(3)});
    rows.push_back('{"FAULT_LOG_RES_SHIFT", 21});
    rows.push_back('{"FAULT_LOG_RES_MASK", ones(7)});
    rows.push_back('{"FAULT_LOG_CYCLE_MASK", ones(21)});
    rows.push_back('{"FAULT_LOG_WAITING_MASK", ones(5)});
    rows.push_back('{"FAULT_LOG_DROPPED_SHIFT", 16});
    rows.push_back('{"FAULT_LOG_DROPPED_MASK", ones(8)});
    rows.push_back('{"CLASS_GOOD", 0});
    rows.push_back('{"CLASS_OMISSION", 1});
    rows.push_back('{"CLASS_CORRUPTION", 2});
    rows.push_back('{"CLASS_DELAY", 3});
    rows.push_back('{"CLASS_MISROUTE", 4});
    rows.push_back('{"CLASS_AMBIGUOUS", 5});
    rows.push_back('{"CLASS_FENCE_REFUSED", 6});
    rows.push_back('{"CLASS_MANUAL_FENCE", 7});

    rows.push_back('{"EVAL_TICK_MASK", ones(20)});
    rows.push_back('{"DIAG_WEIGHT_MASK", ones(4)});
    rows.push_back('{"DIAG_DECAY_MASK", ones(4)});
    rows.push_back('{"DIAG_THRESHOLD_MASK", ones(8)});
    rows.push_back('{"DIAG_MARGIN_MASK", ones(8)});
    rows.push_back('{"DIAG_WEIGHT_RESET", 1});
    rows.push_back('{"DIAG_DECAY_RESET", 1});
    rows.push_back('{"DIAG_THRESHOLD_RESET", 4});
    rows.push_back('{"DIAG_MARGIN_RESET", 2});
    rows.push_back('{"DIAG_VALID", 32'(1) << 31});
    rows.push_back('{"DIAG_NAMED_CLASS_SHIFT", 8});
    rows.push_back('{"DIAG_NAMED_CLASS_MASK", ones(3)});
    rows.push_back('{"DIAG_NAMED_RES_MASK", ones(7)});
    rows.push_back('{"DIAG_GROUP_COUNT_SHIFT", 24});
    rows.push_back('{"DIAG_GROUP_COUNT_MASK", ones(2)});
    rows.push_back('{"DIAG_GROUP_ID_SHIFT(2)", 16});
    rows.push_back('{"DIAG_GROUP_ID_MASK", ones(7)});
    rows.push_back('{"DIAG_SUSP_MASK", ones(8)});
    rows.push_back('{"RES_ID_MASK", ones(7)});
    rows.push_back('{"RESOURCES", 80});
    rows.push_back('{"CONTEXT_CTX_MASK", ones(8)});
    rows.push_back('{"CONTEXT_MODE_SHIFT", 8});
    rows.push_back('{"CONTEXT_MODE_MASK", ones(3)});
    rows.push_back('{"FAULT_EVENT_MASK", ones(8)});
    rows.push_back('{"FAULT_COUNT_ADDR(79)", AddrFaultCount + 4 * 79});
    rows.push_back('{"FAULT_EVENT_ADDR(79)", AddrFaultEvent + 4 * 79});

    rows.push_back('{"PWR_TIMEOUT_MASK", ones(16)});
    rows.push_back('{"PWR_TIMEOUT_RESET", 256});
    rows.push_back('{"SCRUB_ENABLE", 32'(1) << 0});
    rows.push_back('{"SCRUB_INTERVAL_SHIFT", 16});
    rows.push_back('{"SCRUB_INTERVAL_MASK", ones(16)});
    rows.push_back('{"SCRUB_LAST_VALID", 32'(1) << 31});
    rows.push_back('{"SCRUB_LAST_TILE_SHIFT", 16});
    rows.push_back('{"SCRUB_LAST_TILE_MASK", ones(4)});
    rows.push_back('{"SCRUB_LAST_WINDOW", 32'(1) << 12});
    rows.push_back('{"SCRUB_LAST_BANK", 32'(1) << 10});
    rows.push_back('{"SCRUB_LAST_INDEX_MASK", ones(10)});

    rows.push_back('{"TILE(15)", tile_addr(15, 0)});
    rows.push_back('{"SCHED_ENTRY", 0});
    rows.push_back('{"SCHED_ENTRY_STRIDE", 32'h10});
    rows.push_back('{"SCHED_ENTRY_WORD0", 0});
    rows.push_back('{"SCHED_ENTRY_WORD1", 4});
    rows.push_back('{"SCHED_ENTRY_WORD2", 8});
    rows.push_back('{"SCHED_ENTRY_CHECK", 32'hC});
    rows.push_back('{"SCHED_ENTRIES", 1024});
    rows.push_back('{"SCHED_ENTRY_ADDR(15, 1023, 12)", tile_addr(15, 32'h10 * 1023 + 32'hC)});
    rows.push_back('{"WINDOWS", 1024});
    rows.push_back('{"WINDOW_ADDR(15, 1023)", tile_addr(15, OffWindow + 4 * 1023)});
    rows.push_back('{"BE_ROUTE_ADDR(15, 15)", tile_addr(15, OffRoute + 4 * 15)});
    rows.push_back('{"GUARD_ROOT_ADDR(15, 7)", tile_addr(15, OffRoot + 4 * 7)});
    rows.push_back('{"PWR_STATE_QUIESCENT", 32'(1) << 0});
    rows.push_back('{"ROUTE_MASK", ones(26)});
    rows.push_back('{"GUARD_ROOT_MASK", ones(10)});
    rows.push_back('{"COUNTER_MASK", ones(16)});

    rows.push_back('{"TILE_STATUS_RUNNING", 32'(1) << 0});
    rows.push_back('{"TILE_STATUS_BANK", 32'(1) << 1});
    rows.push_back('{"TILE_STATUS_MODE_SHIFT", 2});
    rows.push_back('{"TILE_STATUS_MODE_MASK", ones(3)});
    rows.push_back('{"TILE_STATUS_TIME_VALID", 32'(1) << 5});
    rows.push_back('{"TILE_STATUS_FAIL_SILENT", 32'(1) << 6});
    rows.push_back('{"TILE_STATUS_TT_STOPPED", 32'(1) << 7});
    rows.push_back('{"TILE_STATUS_CUT_OFF", 32'(1) << 8});

    rows.push_back('{"ENTRY_KIND_TX", 0});
    rows.push_back('{"ENTRY_KIND_RX", 1});
    rows.push_back('{"ENTRY_KIND_BRANCH", 2});
    rows.push_back('{"ENTRY_KIND_POWER", 3});
    rows.push_back('{"ENTRY_KIND_SHIFT", 0});
    rows.push_back('{"ENTRY_INSTANT_SHIFT", 2});
    rows.push_back('{"ENTRY_NEXT_SHIFT", 22});
    rows.push_back('{"ENTRY_ROUTE_SHIFT", 32});
    rows.push_back('{"ENTRY_TILE_SHIFT", 58});
    rows.push_back('{"ENTRY_PORT_SHIFT", 62});
    rows.push_back('{"ENTRY_WORDS_M1_SHIFT", 67});
    rows.push_back('{"ENTRY_MASK_SHIFT", 32});
    rows.push_back('{"ENTRY_MATCH_SHIFT", 40});
    rows.push_back('{"ENTRY_TARGET_SHIFT", 48});
    rows.push_back('{"ENTRY_POWER_OP_SHIFT", 32});
    rows.push_back('{"ENTRY_POWER_LEVEL_SHIFT", 34});
    rows.push_back('{"HEADER_TX_ROOT_SHIFT", 0});
    rows.push_back('{"HEADER_RX_ROOT_SHIFT", 10});
    rows.push_back('{"HEADER_BRANCH_ROOT_SHIFT", 20});
    rows.push_back('{"HEADER_VALID_SHIFT", 30});
    rows.push_back('{"HEADER_AGREED_SHIFT", 31});
    rows.push_back('{"HEADER_TX_PAIRS_SHIFT", 32});
    rows.push_back('{"HEADER_RX_PAIRS_SHIFT", 48});
    rows.push_back('{"WINDOW_START_SHIFT", 0});
    rows.push_back('{"WINDOW_START_MASK", ones(20)});
    rows.push_back('{"WINDOW_LENGTH_SHIFT", 20});
    rows.push_back('{"WINDOW_LENGTH_MASK", ones(11)});
    rows.push_back('{"WINDOW_LAST", 32'(1) << 31});

    // tile AXI port
    rows.push_back('{"AXI_TX_BUF", 32'h0000});
    rows.push_back('{"AXI_TX_BUF_STRIDE", 32'h40});
    rows.push_back('{"AXI_TX_BUF_ADDR(15)", 32'h40 * 15});
    rows.push_back('{"AXI_RX_BUF", 32'h0800});
    rows.push_back('{"AXI_RX_BUF_STRIDE", 32'h80});
    rows.push_back('{"AXI_RX_BUF_ADDR(15)", 32'h800 + 32'h80 * 15});
    rows.push_back('{"AXI_BE_TX", 32'h1000});
    rows.push_back('{"AXI_BE_RX", 32'h1100});
    rows.push_back('{"AXI_BE_RX_COUNT", 32'h1180});
    rows.push_back('{"AXI_EVENTS", 32'h1200});
    rows.push_back('{"AXI_IRQ_STATUS", 32'h1208});
    rows.push_back('{"AXI_IRQ_ENABLE", 32'h1210});
    rows.push_back('{"AXI_TILE_STATUS", 32'h1218});
    rows.push_back('{"AXI_TIME", 32'h1220});
    rows.push_back('{"AXI_CYCLE", 32'h1228});
    rows.push_back('{"RX_STATUS_WORD", 8});
    rows.push_back('{"RX_ARRIVAL_WORD", 9});
    rows.push_back('{"RX_STATUS_VALID", 32'(1) << 0});
    rows.push_back('{"RX_STATUS_CLASS_SHIFT", 1});
    rows.push_back('{"RX_STATUS_WORDS_SHIFT", 4});
    rows.push_back('{"RX_STATUS_SEQ_SHIFT", 8});
    rows.push_back('{"RX_STATUS_MODE_SHIFT", 16});
    rows.push_back('{"RX_STATUS_SRC_SHIFT", 20});
    rows.push_back('{"RX_STATUS_COPY", 32'(1) << 24});
    rows.push_back('{"RX_STATUS_PAIRED", 32'(1) << 25});
    rows.push_back('{"RX_STATUS_COUNT_SHIFT", 32});
    rows.push_back('{"BE_TX_DST_SHIFT", 0});
    rows.push_back('{"BE_TX_VC", 32'(1) << 4});
    rows.push_back('{"BE_TX_WORDS_SHIFT", 8});
    rows.push_back('{"BE_RX_VALID", 32'(1) << 31});
    rows.push_back('{"BE_RX_SRC_SHIFT", 0});
    rows.push_back('{"BE_RX_VC", 32'(1) << 4});
    rows.push_back('{"BE_RX_WORDS_SHIFT", 8});
    rows.push_back('{"BE_RX_POISONED", 32'(1) << 12});
    rows.push_back('{"TILE_IRQ_BE_RX", 32'(1) << 0});
    rows.push_back('{"TILE_IRQ_RX_NEW", 32'(1) << 1});
    rows.push_back('{"TILE_IRQ_TT_STOPPED", 32'(1) << 2});
    rows.push_back('{"TILE_IRQ_TIME_LOST", 32'(1) << 3});

    // every difference is listed before the test stops
    foreach (rows[i]) begin
      longint value;
      value = ppn_header_value(rows[i].name);
      if (value < 0) begin
        $display("tb_regs: sw/ppn_regs.h lacks PPN_%s", rows[i].name);
        differ++;
      end else if (value != longint'(rows[i].value)) begin
        $display("tb_regs: sw/ppn_regs.h gives PPN_%s as 0x%0h, the register map 0x%0h", rows[i].name, value,
                 rows[i].value);
        differ++;
      end
      found[rows[i].name] = 1;
    end
    check(differ == 0, $sformatf("%0d values of sw/ppn_regs.h differ from the register map", differ));
    for (int i = 0; i < ppn_header_count(); i++) begin
      check(found.exists(ppn_header_name(i)), $sformatf(
            "PPN_%s of the header is not compared", ppn_header_name(i)));
    end
    $display("tb_regs: %0d values of sw/ppn_regs.h match the register map", rows.size());
  endtask

  task automatic test_counters();
    int counts[MaxTiles][NumCounters];
    logic [31:0] data;
    int sat_tile = rnd(NumTiles);
    int sat_index = rnd(NumCounters);
    int amount;
    longint clear_edge;

    wr_ok(AddrIrqStatus, '1, "IRQ clear");
    foreach (counts[t, c]) counts[t][c] = 0;
    for (int k = 0; k < 3000; k++) begin
      @(negedge clk);
      for (int t = 0; t < NumTiles; t++) begin
        for (int c = 0; c < NumCounters; c++) begin
          amount = rnd(3 + c) == 0;
          // BE drops come as a count of up to seven per tick
          if (c == 1 && amount != 0) amount = 1 + rnd(7);
          // the two RAMs of a tile can each correct a word on one tick
          if (c == 3 && amount != 0) amount = 1 + rnd(2);
          if (c == 9 && amount != 0) amount = 1 + rnd(3);
          // a router discards up to two BE flits per input on one tick
          if (c == 11 && amount != 0) amount = 1 + rnd(10);
          set_event(t, c, amount);
          counts[t][c] += amount;
        end
      end
    end
    @(negedge clk);
    clear_events();
    cycles(3);
    for (int t = 0; t < NumTiles; t++)
      for (int c = 0; c < NumCounters; c++)
        rd_expect(counter_addr(t, c), 32'(counts[t][c]), $sformatf(
                  "counter %0d of tile %0d", c, t));
    rd_expect(AddrIrqStatus, 32'h0E00, "POWER, MON_OVERRUN and DECISION_LOST set by the events");
    wr_ok(AddrIrqStatus, '1, "IRQ clear");

    // a write clears one counter
    wr_ok(tile_addr(5, OffCounter + 8), {$urandom}, "counter clear");
    rd_expect(tile_addr(5, OffCounter + 8), 0, "cleared counter");
    rd_expect(tile_addr(5, OffCounter + 4), 32'(counts[5][1]), "neighbour counter kept");

    // SINGLE_COPY by its own offset, one count per pulse, its neighbours untouched
    begin
      int tile = rnd(NumTiles);
      int other = (tile + 1) % NumTiles;
      int pulses = 5 + rnd(20);
      logic [31:0] rejects;
      rd_expect(tile_addr(tile, OffSingleCopy), 32'(counts[tile][13]), "SINGLE_COPY of the traffic");
      wr_ok(tile_addr(tile, OffSingleCopy), {$urandom}, "SINGLE_COPY clear");
      rd_expect(tile_addr(tile, OffSingleCopy), 0, "SINGLE_COPY cleared");
      rd_ok(tile_addr(tile, OffSingleCopy - 4), rejects, "BE_REJECTS before the pulses");
      for (int k = 0; k < pulses; k++) begin
        @(negedge clk);
        set_event(tile, 13, 1);
        @(negedge clk);
        set_event(tile, 13, 0);
        cycles(rnd(3));
      end
      cycles(3);
      rd_expect(tile_addr(tile, OffSingleCopy), 32'(pulses), "SINGLE_COPY after its pulses");
      rd_expect(tile_addr(tile, OffSingleCopy - 4), rejects, "BE_REJECTS beside SINGLE_COPY");
      rd_expect(tile_addr(other, OffSingleCopy), 32'(counts[other][13]),
                "SINGLE_COPY of another tile");
      counts[tile][13] = pulses;
    end

    // events on the tick of a clear count as the first ones after it
    for (int c = 0; c < NumCounters; c++) begin
      amount = c == 1 ? 1 + rnd(7) :
          c == 3 ? 1 + rnd(2) : c == 9 ? 1 + rnd(3) : c == 11 ? 1 + rnd(10) : 1;
      @(negedge clk);
      set_event(sat_tile, c, amount);
      wr_ok(counter_addr(sat_tile, c), 0, "counter clear under events");
      clear_edge = done_edge;
      rd_ok(counter_addr(sat_tile, c), data, "counter after a clear under events");
      check(longint'(data) == amount * (done_edge - clear_edge), $sformatf(
            "counter %0d read %0d, %0d per tick for %0d ticks since the clear",
            c,
            data,
            amount,
            done_edge - clear_edge
            ));
      set_event(sat_tile, c, 0);
    end
    wr_ok(AddrIrqStatus, '1, "IRQ clear");

    // saturation, BE drops by their largest count
    wr_ok(counter_addr(sat_tile, sat_index), 0, "counter clear");
    @(negedge clk);
    set_event(sat_tile, sat_index, 7);
    cycles(65535 + 100);
    set_event(sat_tile, sat_index, 0);
    cycles(3);
    rd_expect(counter_addr(sat_tile, sat_index), 32'hFFFF, "saturated counter");
    wr_ok(counter_addr(sat_tile, sat_index), 0, "saturated counter clear");
    rd_expect(counter_addr(sat_tile, sat_index), 0, "counter cleared after saturation");
    wr_ok(tile_addr(sat_tile, OffCounter + 4), 0, "BE_DROPS clear");
    @(negedge clk);
    set_event(sat_tile, 1, 7);
    cycles(65535 / 7 + 10);
    set_event(sat_tile, 1, 0);
    cycles(3);
    rd_expect(tile_addr(sat_tile, OffCounter + 4), 32'hFFFF,
              "BE_DROPS saturated by counts of seven");

    // the counters past PWR_STATE saturate together, each by its largest count
    wr_ok(AddrIrqStatus, '1, "IRQ clear");
    for (int c = 9; c < NumCounters; c++) wr_ok(counter_addr(sat_tile, c), 0, "counter clear");
    @(negedge clk);
    for (int c = 9; c < NumCounters; c++) set_event(sat_tile, c, c == 9 ? 3 : c == 11 ? 10 : 1);
    cycles(65535 + 100);
    for (int c = 9; c < NumCounters; c++) set_event(sat_tile, c, 0);
    cycles(3);
    for (int c = 9; c < NumCounters; c++) begin
      rd_expect(counter_addr(sat_tile, c), 32'hFFFF, $sformatf("counter %0d saturated", c));
      wr_ok(counter_addr(sat_tile, c), {$urandom}, "saturated counter clear");
      rd_expect(counter_addr(sat_tile, c), 0, $sformatf("counter %0d cleared after saturation", c));
    end
    rd_expect(AddrIrqStatus, 0, "no interrupt from the schedule, route and BE discard counters");
    wr_ok(AddrIrqStatus, '1, "IRQ clear");

    // PWR_STATE follows the tile's quiescent level
    for (int k = 0; k < 4; k++) begin
      logic [MaxTiles-1:0] quiet = 16'($urandom);
      @(negedge clk);
      for (int t = 0; t < NumTiles; t++) lv_quiescent[t] = quiet[t];
      cycles(2);
      for (int t = 0; t < NumTiles; t++) begin
        rd_expect(tile_addr(t, OffPwrState), 32'(quiet[t]), $sformatf("PWR_STATE of tile %0d", t));
      end
      wr_refused(tile_addr(rnd(NumTiles), OffPwrState), 1, "PWR_STATE write");
    end
    foreach (lv_quiescent[t]) lv_quiescent[t] = 0;
  endtask

  task automatic test_levels();
    logic [MaxTiles-1:0] stopped = 16'($urandom);
    logic [MaxTiles-1:0] cut = 16'($urandom);
    logic [MaxTiles-1:0] silent = 16'($urandom);
    int tile = rnd(NumTiles);
    logic [31:0] data;

    wr_ok(AddrIrqStatus, '1, "IRQ clear");
    wr_ok(AddrIrqEnable, 32'h30, "IRQ_ENABLE");
    @(negedge clk);
    for (int t = 0; t < NumTiles; t++) begin
      lv_stopped[t] = stopped[t];
      lv_cut_off[t] = cut[t];
      lv_fail_silent[t] = silent[t];
    end
    cycles(3);
    rd_expect(AddrTileStopped, 32'(stopped), "TILE_STOPPED");
    rd_expect(AddrTileCutoff, 32'(cut), "TILE_CUTOFF");
    rd_expect(AddrTileFailsilent, 32'(silent), "TILE_FAILSILENT");
    rd_expect(AddrTileRunning, 32'hFFFF, "TILE_RUNNING");
    rd_expect(AddrIrqStatus, {26'd0, |cut, |stopped, 4'd0}, "level interrupts");
    check(irq === (|cut || |stopped), "interrupt for the levels");
    rd_ok(tile_addr(tile, OffTileStat), data, "TILE_STAT");
    check(data == {23'd0, cut[tile], stopped[tile], silent[tile], 1'b1, 3'd0, bank_v, 1'b1},
          $sformatf("TILE_STAT of tile %0d 0x%08h", tile, data));

    // a level that stays high does not set the bit again
    wr_ok(AddrIrqStatus, '1, "IRQ clear");
    cycles(10);
    rd_expect(AddrIrqStatus, 0, "no new edge");
    check(irq === 1'b0, "interrupt cleared");
    @(negedge clk);
    lv_cut_off[tile] = 0;
    cycles(2);
    lv_cut_off[tile] = 1;
    cycles(3);
    rd_expect(AddrIrqStatus, 32'h20, "CUT_OFF edge");
    wr_ok(AddrIrqEnable, 32'h10, "IRQ_ENABLE without CUT_OFF");
    check(irq === 1'b0, "masked interrupt");
    wr_ok(AddrIrqStatus, '1, "IRQ clear");
    foreach (lv_stopped[t]) begin
      lv_stopped[t] = 0;
      lv_cut_off[t] = 0;
      lv_fail_silent[t] = 0;
    end
    wr_ok(AddrIrqEnable, 0, "IRQ_ENABLE");

    // pulses and settings on the broadcast, checked by the monitor
    for (int k = 0; k < 10; k++) begin
      wr_ok(AddrResync, {$urandom}, "RESYNC");
      wr_ok(AddrGuardClear, {$urandom}, "GUARD_CLEAR");
      wr_ok(AddrGuardLimit, {$urandom}, "GUARD_LIMIT");
      wr_ok(AddrBeStallLimit, {$urandom}, "BE_STALL_LIMIT");
    end
    cycles(5);
  endtask

  // random entry and window traffic into the inactive bank
  task automatic test_random_traffic();
    int inactive = bank_v ? 0 : 1;
    wr_ok(AddrBankSel, 32'(inactive), "SCHED_BANK_SEL");
    for (int k = 0; k < 200; k++) begin
      int tile = rnd(NumTiles);
      int index = rnd(1024);
      int choice = rnd(4);
      cfg_max_delay = rnd(20);
      unique case (choice)
        0: entry_write(tile, inactive, index, {$urandom, $urandom, $urandom});
        1: if (entry_mem.exists(mem_key(tile, inactive, index))) entry_check(tile, inactive, index);
        2: begin
          logic [31:0] word = {$urandom};
          wr_ok(tile_addr(tile, OffWindow + 32'(4 * index)), word, "WINDOW");
          rd_expect(tile_addr(tile, OffWindow + 32'(4 * index)), word, "WINDOW read");
        end
        default: rd_expect(AddrId, 32'h5050_4E01, "ID between config accesses");
      endcase
    end
  endtask

  // tiles whose times disagree: the lowest-numbered valid one is shown
  // access-phase lengths with a tile that answers on the cycle after the request
  task automatic test_access_cycles();
    logic [31:0] data;
    bit err;
    cfg_max_delay = 0;
    rd_ok(AddrStatus, data, "STATUS");
    check(access_cycles == 1, $sformatf("global read took %0d access cycles", access_cycles));
    rd_ok(entry_addr(2, 9, 1), data, "entry read");
    check(access_cycles == 6, $sformatf("entry read took %0d access cycles", access_cycles));
    wr_ok(tile_addr(2, OffRoute + 32'h4), route_of("W"), "route write");
    check(access_cycles == 9, $sformatf("accepted route write took %0d access cycles", access_cycles
          ));
    wr_refused(tile_addr(2, OffRoute + 32'h4), route_of("S"), "route write");
    check(access_cycles == 5, $sformatf("refused route write took %0d access cycles", access_cycles
          ));
    wr(tile_addr(2, OffRoute + 32'h4), 0, err);
    check(err && access_cycles == 5, "refused zero route");
  endtask

  task automatic test_time_source();
    logic [31:0] data;
    int lowest;
    foreach (skew[t]) skew[t] = longint'(t) * 1000;
    for (int k = 0; k < 20; k++) begin
      @(negedge clk);
      lowest = -1;
      for (int t = 0; t < NumTiles; t++) begin
        force_invalid[t] = rnd(3) == 0 && t != NumTiles - 1;
        if (!force_invalid[t] && lowest < 0) lowest = t;
      end
      cycles(2);
      rd_ok(AddrTimeLo, data, "TIME_LO from the lowest valid tile");
      check(longint'(data) == ((done_now + skew[lowest]) & 64'hFFFF_FFFF), $sformatf(
            "TIME_LO %0d, tile %0d shows %0d", data, lowest, done_now + skew[lowest]));
    end
    foreach (skew[t]) begin
      skew[t] = 0;
      force_invalid[t] = 0;
    end
  endtask

  // a NoC reset in the middle of a config read, and accesses right after resets
  task automatic test_reset();
    logic [31:0] data;
    bit err;
    int tile = rnd(NumTiles);
    int entry = rnd(1024);
    logic [EntryW-1:0] value = {$urandom, $urandom, $urandom};
    logic [EntryW-1:0] stored;

    // a count that the NoC reset must clear
    wr_ok(tile_addr(tile, OffSingleCopy), 0, "SINGLE_COPY clear");
    @(negedge clk);
    set_event(tile, 13, 1);
    cycles(5);
    set_event(tile, 13, 0);
    cycles(3);
    rd_expect(tile_addr(tile, OffSingleCopy), 5, "SINGLE_COPY before the reset");

    wr_ok(AddrBankSel, 0, "SCHED_BANK_SEL");
    if (bank_v == 0) wr_ok(AddrBankSel, 1, "SCHED_BANK_SEL");
    entry_write(tile, bank_v ? 0 : 1, entry, value);
    cfg_min_delay = 30;
    fork
      rd(entry_addr(tile, entry, 1), data, err);
      begin
        cycles(6 + rnd(4));
        check(apb_req.psel && apb_req.penable, "the read finished before the reset");
        rst_n = 1'b0;
        start_edge = -1;
        cycles(3 + rnd(5));
        check(apb_rsp.pready === 1'b0, "PREADY high in reset");
        rst_n = 1'b1;
      end
    join
    // the bank select is back to 0 after the reset, so the held read addresses bank 0
    stored = entry_mem.exists(mem_key(tile, 0, entry)) ? entry_mem[mem_key(tile, 0, entry)].data :
        '0;
    check(!err && data == stored[63:32], $sformatf(
          "read held across the reset: 0x%08h err %0b", data, err));
    cfg_min_delay = 0;
    status_expect('1, 0, "STATUS after a reset in mid-access");
    rd_expect(AddrBankSel, 0, "SCHED_BANK_SEL after reset");
    rd_expect(AddrGuardLimit, 32'(Cfg.guard_cut_cycles), "GUARD_LIMIT after reset");
    rd_expect(tile_addr(tile, OffSingleCopy), 0, "SINGLE_COPY after reset");

    // an access in the first cycle after a reset ends
    @(negedge clk);
    rst_n = 1'b0;
    cycles(2 + rnd(3));
    rst_n = 1'b1;
    rd_expect(AddrId, 32'h5050_4E01, "ID in the first cycle after a reset");
    @(negedge clk);
    rst_n = 1'b0;
    cycles(2);
    rst_n = 1'b1;
    wr_ok(AddrDiagThreshold, 32'h1234_5678,
          "DIAG_THRESHOLD write in the first cycle after a reset");
    rd_expect(AddrDiagThreshold, 32'h78, "DIAG_THRESHOLD after the first-cycle write");
    wr_refused(AddrCommit, 0, "start after a reset without reload");
  endtask

  // manager settings: every output is compared on every edge by the monitor
  task automatic test_settings();
    int unsigned prior = fence_pulses;
    for (int k = 0; k < 20; k++) begin
      wr_ok(AddrDiagWeight, {$urandom}, "DIAG_WEIGHT");
      wr_ok(AddrDiagDecay, {$urandom}, "DIAG_DECAY");
      wr_ok(AddrDiagThreshold, {$urandom}, "DIAG_THRESHOLD");
      wr_ok(AddrDiagMargin, {$urandom}, "DIAG_MARGIN");
      wr_ok(AddrPwrTimeout, {$urandom}, "PWR_TIMEOUT");
      wr_ok(AddrFenceSet, 32'hFFFF_FF80 | 32'(rnd(MaxRes)), "FENCE_SET, bits above 6 ignored");
      wr_ok(AddrFenceClear, 32'(rnd(MaxRes)), "FENCE_CLEAR");
      wr_refused(AddrFenceSet, 32'(MaxRes + rnd(128 - MaxRes)), "FENCE_SET of an unknown resource");
      wr_refused(AddrFenceClear, 32'(MaxRes + rnd(128 - MaxRes)),
                 "FENCE_CLEAR of an unknown resource");
    end
    cycles(2);
    check(fence_pulses == prior + 40, $sformatf(
          "%0d fence pulses, 40 expected", fence_pulses - prior));
    wr_ok(AddrDiagWeight, 1, "DIAG_WEIGHT back to its reset value");
    wr_ok(AddrDiagDecay, 1, "DIAG_DECAY back to its reset value");
    wr_ok(AddrDiagThreshold, 4, "DIAG_THRESHOLD back to its reset value");
    wr_ok(AddrDiagMargin, 2, "DIAG_MARGIN back to its reset value");
    wr_ok(AddrPwrTimeout, 256, "PWR_TIMEOUT back to its reset value");
  endtask

  task automatic push_log(input logic [30:0] fields);
    log_in = {1'b1, fields};
    @(negedge clk);
    log_in = '0;
  endtask

  // a FAULT_LOG read whose completing tick also takes a new entry
  task automatic read_log_with_push(input logic [30:0] fields);
    logic [31:0] data;
    bit err;
    fork
      rd(AddrFaultLog, data, err);
      begin
        @(negedge clk);
        push_log(fields);
      end
    join
    check(!err, "FAULT_LOG read refused");
  endtask

  task automatic test_fault_log();
    logic [31:0] data;
    int unsigned reads = log_reads;

    wr_ok(AddrIrqStatus, '1, "IRQ clear");
    wr_ok(AddrIrqEnable, 32'h1 << IrqFaultLog, "IRQ_ENABLE FAULT_LOG");
    rd_expect(AddrFaultLog, 0, "empty FAULT_LOG reads zero");
    rd_expect(AddrFaultLogCount, 0, "empty FAULT_LOG_COUNT");
    check(irq === 1'b0, "interrupt with an empty log");

    // pops in order
    for (int k = 0; k < 5; k++) begin
      push_log(31'($urandom));
      cycles(rnd(3));
    end
    rd_ok(AddrFaultLogCount, data, "FAULT_LOG_COUNT with five entries");
    check(irq === 1'b1, "FAULT_LOG interrupt with entries waiting");
    rd_expect(AddrIrqStatus, 32'h1 << IrqFaultLog, "FAULT_LOG status is a level");
    wr_ok(AddrIrqStatus, '1, "FAULT_LOG status cannot be cleared");
    rd_expect(AddrIrqStatus, 32'h1 << IrqFaultLog, "FAULT_LOG status stays while entries wait");
    for (int k = 0; k < 5; k++) rd_ok(AddrFaultLog, data, "FAULT_LOG pop");
    rd_ok(AddrFaultLog, data, "FAULT_LOG read when empty again");
    check(data == 0, "empty FAULT_LOG read after pops");
    check(irq === 1'b0, "FAULT_LOG interrupt after the last pop");
    wr_refused(AddrFaultLog, 0, "FAULT_LOG write");

    // full: drops are counted and interrupt, a write of FAULT_LOG_COUNT clears only the drops
    wr_ok(AddrIrqEnable, 32'h1 << IrqFaultLogLost, "IRQ_ENABLE FAULT_LOG_LOST");
    for (int k = 0; k < LogDepth + 7; k++) push_log(31'($urandom));
    rd_ok(AddrFaultLogCount, data, "FAULT_LOG_COUNT after drops");
    check(data == {8'd0, 8'd7, 11'd0, 5'(LogDepth)}, $sformatf("FAULT_LOG_COUNT 0x%08h", data));
    check(irq === 1'b1, "FAULT_LOG_LOST interrupt");
    rd_expect(AddrIrqStatus, (32'h1 << IrqFaultLogLost) | (32'h1 << IrqFaultLog), "lost entries");
    wr_ok(AddrIrqStatus, 32'h1 << IrqFaultLogLost, "IRQ clear");
    check(irq === 1'b0, "FAULT_LOG_LOST interrupt cleared");
    wr_ok(AddrFaultLogCount, {$urandom}, "FAULT_LOG_COUNT clear");
    rd_expect(AddrFaultLogCount, {8'd0, 8'd0, 11'd0, 5'(LogDepth)}, "drops cleared, entries kept");

    // read and push on one tick, full and not full
    read_log_with_push(31'($urandom));
    rd_expect(AddrFaultLogCount, {8'd0, 8'd0, 11'd0, 5'(LogDepth)},
              "full log after a read and a push");
    rd_ok(AddrFaultLog, data, "FAULT_LOG pop");
    read_log_with_push(31'($urandom));
    rd_expect(AddrFaultLogCount, {8'd0, 8'd0, 11'd0, 5'(LogDepth - 1)}, "read and push below full");
    while (log_model.size() > 0) rd_ok(AddrFaultLog, data, "FAULT_LOG drain");
    read_log_with_push(31'($urandom));
    rd_expect(AddrFaultLogCount, 32'd1, "a push while reading an empty log stays");

    // drops saturate at 255
    for (int k = 0; k < LogDepth + 300; k++) push_log(31'($urandom));
    rd_expect(AddrFaultLogCount, {8'd0, 8'hFF, 11'd0, 5'(LogDepth)}, "drops saturate");

    // random traffic against the model
    for (int k = 0; k < 400; k++) begin
      if (rnd(3) == 0) read_log_with_push(31'($urandom));
      else if (rnd(2) == 0) push_log(31'($urandom));
      else rd_ok(AddrFaultLog, data, "FAULT_LOG random read");
      if (rnd(20) == 0) wr_ok(AddrFaultLogCount, 0, "FAULT_LOG_COUNT clear");
      if (rnd(10) == 0) rd_ok(AddrFaultLogCount, data, "FAULT_LOG_COUNT");
    end
    while (log_model.size() > 0) rd_ok(AddrFaultLog, data, "FAULT_LOG drain");
    wr_ok(AddrFaultLogCount, 0, "FAULT_LOG_COUNT clear");
    wr_ok(AddrIrqStatus, '1, "IRQ clear");
    wr_ok(AddrIrqEnable, 0, "IRQ_ENABLE");
    check(log_reads > reads + 200, "FAULT_LOG reads checked by the model");
  endtask

  // diagnosis and recovery status registers
  task automatic test_diag_status();
    logic [31:0] data;
    longint total;
    logic [ResIdW-1:0] ids[3];

    // DIAG_RECORDS: a count per tick, cleared by a write, a count on the clear tick is the first
    wr_ok(AddrDiagRecords, 0, "DIAG_RECORDS clear");
    total = 0;
    for (int k = 0; k < 500; k++) begin
      @(negedge clk);
      records = 4'(rnd(3) == 0 ? rnd(16) : 0);
      total += records;
    end
    @(negedge clk);
    records = '0;
    rd_expect(AddrDiagRecords, 32'(total), "DIAG_RECORDS");
    @(negedge clk);
    records = 4'd5;
    wr_ok(AddrDiagRecords, 0, "DIAG_RECORDS clear under records");
    total = done_edge;
    rd_ok(AddrDiagRecords, data, "DIAG_RECORDS after a clear under records");
    check(longint'(data) == 5 * (done_edge - total), $sformatf("DIAG_RECORDS %0d", data));
    records = '0;

    // last name and last group
    for (int k = 0; k < 10; k++) begin
      @(negedge clk);
      named_valid = 1;
      named_res   = 7'(rnd(MaxRes));
      named_cls   = 3'(1 + rnd(4));
      @(negedge clk);
      named_valid = 0;
      rd_expect(AddrDiagNamed, {1'b1, 20'd0, named_cls, 1'b0, named_res}, "DIAG_NAMED");
      foreach (ids[i]) ids[i] = 7'(rnd(MaxRes));
      group_valid = 1;
      group_count = 2'(2 + rnd(2));
      group_ids   = {ids[2], ids[1], ids[0]};
      @(negedge clk);
      group_valid = 0;
      rd_expect(AddrDiagGroup, {
                1'b1,
                5'd0,
                group_count,
                1'b0,
                group_count == 2'd3 ? ids[2] : 7'd0,
                1'b0,
                ids[1],
                1'b0,
                ids[0]
                }, "DIAG_GROUP");
      rd_expect(AddrDiagNamed, {1'b1, 20'd0, named_cls, 1'b0, named_res}, "DIAG_NAMED kept");
    end
    wr_refused(AddrDiagNamed, 0, "DIAG_NAMED write");
    wr_refused(AddrDiagGroup, 0, "DIAG_GROUP write");

    // suspicion readout through the selected resource
    for (int k = 0; k < 30; k++) begin
      int r = k < 2 ? 79 * k : rnd(128);
      wr_ok(AddrDiagSuspSel, 32'hFFFF_FF80 | 32'(r), "DIAG_SUSP_SEL");
      rd_expect(AddrDiagSuspSel, 32'(r), "DIAG_SUSP_SEL read");
      check(int'(susp_addr) == r, "suspicion readout address");
      rd_expect(AddrDiagSusp, r < MaxRes ? 32'(susp_table[r]) : 0, $sformatf("DIAG_SUSP of %0d", r
                ));
    end
    wr_refused(AddrDiagSusp, 0, "DIAG_SUSP write");

    // fence vector and manager context
    for (int k = 0; k < 10; k++) begin
      @(negedge clk);
      fence = {$urandom, $urandom, $urandom};
      context_in = 8'($urandom);
      mode_in = 3'($urandom);
      rd_expect(AddrFenced0, fence[31:0], "FENCED0");
      rd_expect(AddrFenced1, fence[63:32], "FENCED1");
      rd_expect(AddrFenced2, 32'(fence[MaxRes-1:64]), "FENCED2");
      rd_expect(AddrContext, {21'd0, mode_in, context_in}, "CONTEXT");
    end
    wr_refused(AddrFenced1, 0, "FENCED1 write");
    wr_refused(AddrContext, 0, "CONTEXT write");
    fence = '0;
    context_in = '0;
    mode_in = '0;
  endtask

  // per-resource fault counters and the fault event table
  task automatic test_fault_arrays();
    int counts[MaxRes];
    int r;
    longint clear_edge;
    logic [31:0] data;

    for (int k = 0; k < MaxRes; k++) wr_ok(AddrFaultCount + 32'(4 * k), 0, "FAULT_COUNT clear");
    foreach (counts[k]) counts[k] = 0;
    for (int k = 0; k < 2000; k++) begin
      @(negedge clk);
      charged_valid = rnd(4) == 0;
      charged = {$urandom, $urandom, $urandom};
      if (charged_valid) foreach (counts[i]) counts[i] += charged[i];
    end
    @(negedge clk);
    charged_valid = 0;
    for (int k = 0; k < MaxRes; k++) begin
      rd_expect(AddrFaultCount + 32'(4 * k), 32'(counts[k]), $sformatf("FAULT_COUNT[%0d]", k));
    end
    wr_refused(AddrFaultCount + 32'(4 * MaxRes), 0, "FAULT_COUNT past the last resource");

    // a clear under charges, and saturation
    r = rnd(MaxRes);
    charged = '0;
    charged[r] = 1'b1;
    charged_valid = 1;
    wr_ok(AddrFaultCount + 32'(4 * r), 0, "FAULT_COUNT clear under charges");
    clear_edge = done_edge;
    rd_ok(AddrFaultCount + 32'(4 * r), data, "FAULT_COUNT after a clear under charges");
    check(longint'(data) == done_edge - clear_edge, $sformatf("FAULT_COUNT[%0d] %0d", r, data));
    cycles(65535 + 10);
    charged_valid = 0;
    rd_expect(AddrFaultCount + 32'(4 * r), 32'hFFFF, "saturated FAULT_COUNT");
    wr_ok(AddrFaultCount + 32'(4 * r), 0, "FAULT_COUNT clear");
    rd_expect(AddrFaultCount + 32'(4 * r), 0, "FAULT_COUNT cleared after saturation");

    // fault event codes: stored, read back and driven out, as the monitor checks
    for (int k = 0; k < MaxRes; k++) begin
      wr_ok(AddrFaultEvent + 32'(4 * k), {$urandom}, "FAULT_EVENT");
    end
    for (int k = 0; k < MaxRes; k++) begin
      rd_expect(AddrFaultEvent + 32'(4 * k), 32'(m_events[k]), $sformatf("FAULT_EVENT[%0d]", k));
    end
    wr_refused(AddrFaultEvent + 32'(4 * MaxRes), 0, "FAULT_EVENT past the last resource");
  endtask

  // every new interrupt source: status, enable, the output and write-one-to-clear
  task automatic pulse_source(input int bit_index);
    int tile = rnd(NumTiles);
    @(negedge clk);
    unique case (bit_index)
      IrqAmbiguous: ambiguous = 1;
      IrqFenced: fenced = 1;
      IrqFenceRefused: fence_refused = 1;
      IrqPower: begin
        if (rnd(2) == 0) ev_pwr_deny[tile] = 1;
        else ev_pwr_timeout[tile] = 1;
      end
      IrqMonOverrun: ev_mon_overrun[tile] = 1;
      IrqDecisionLost: ev_decision_lost[tile] = 1;
      default: ;
    endcase
    @(negedge clk);
    ambiguous = 0;
    fenced = 0;
    fence_refused = 0;
    ev_pwr_deny[tile] = 0;
    ev_pwr_timeout[tile] = 0;
    ev_mon_overrun[tile] = 0;
    ev_decision_lost[tile] = 0;
    cycles(2);
  endtask

  task automatic test_irq_sources();
    int sources[$] = '{
        IrqAmbiguous,
        IrqFenced,
        IrqFenceRefused,
        IrqPower,
        IrqMonOverrun,
        IrqDecisionLost
    };
    wr_ok(AddrIrqStatus, '1, "IRQ clear");
    foreach (sources[i]) begin
      int b = sources[i];
      wr_ok(AddrIrqEnable, IrqMask & ~(32'h1 << b), "IRQ_ENABLE without the source");
      pulse_source(b);
      rd_expect(AddrIrqStatus, 32'h1 << b, $sformatf("IRQ_STATUS bit %0d", b));
      check(irq === 1'b0, $sformatf("masked interrupt bit %0d", b));
      wr_ok(AddrIrqEnable, 32'h1 << b, "IRQ_ENABLE of the source");
      check(irq === 1'b1, $sformatf("interrupt bit %0d", b));
      wr_ok(AddrIrqStatus, IrqMask & ~(32'h1 << b), "IRQ clear of the other bits");
      check(irq === 1'b1, $sformatf("interrupt bit %0d kept", b));
      wr_ok(AddrIrqStatus, 32'h1 << b, "IRQ clear of the source");
      check(irq === 1'b0, $sformatf("interrupt bit %0d cleared", b));
      rd_expect(AddrIrqStatus, 0, "IRQ_STATUS clear");
    end
    wr_ok(AddrIrqEnable, 0, "IRQ_ENABLE");
  endtask

  // the scrub walks every entry and window of every tile against injected errors
  task automatic inject_error(input bit window, input int tile, input int bank, input int index,
                              input int kind);
    inject[word_key(window, tile, bank, index)] = kind;
  endtask

  task automatic scrub_enable(input int interval);
    scrub_interval_tb = interval;
    scrub_prev_edge = -1;
    scrub_on_tb = 1;
    wr_ok(AddrScrubCtrl, {16'(interval), 15'd0, 1'b1}, "SCRUB_CTRL enable");
  endtask

  task automatic scrub_disable();
    wr_ok(AddrScrubCtrl, 0, "SCRUB_CTRL disable");
    scrub_on_tb = 0;
    scrub_off_edge = done_edge;
    cycles(20);
  endtask

  task automatic test_scrub();
    logic [31:0] data;
    int singles = 0;
    int doubles = 0;
    int pass = NumTiles * 4096;
    int max_wait = 0;
    int ecc_tile;
    int ecc_ram;
    int scrub_tile;

    inject.delete();
    walker_on_scrub_ack = 0;
    inject_error(0, 0, 0, 0, 1);
    inject_error(1, NumTiles - 1, 1, 1023, 2);
    for (int k = 0; k < 80; k++)
      inject_error(rnd(2), rnd(NumTiles), rnd(2), rnd(1024), 1 + (rnd(3) == 0));
    foreach (inject[key]) begin
      if (inject[key] == 1) singles++;
      else doubles++;
    end
    wr_ok(AddrIrqStatus, '1, "IRQ clear");
    wr_ok(AddrIrqEnable, 32'h1 << IrqScrubFatal, "IRQ_ENABLE SCRUB_FATAL");
    scrub_check_on = 1;
    cfg_max_delay  = 3;

    // a slow start with an interval, stopped and resumed where it was
    scrub_enable(37);
    while (scrub_reads < 60) @(negedge clk);
    scrub_disable();
    check(scrub_reads < 70, "the scrub kept reading after it was disabled");
    scrub_enable(1 + rnd(3));

    // the rest of a full pass at speed, while APB uses the config bus and walkers correct words
    while (scrub_reads < pass + 5) begin
      int tile = rnd(NumTiles);
      int dst = rnd(NumTiles);
      int pick = rnd(8);
      @(negedge clk);
      ecc_tile = rnd(NumTiles);
      // a walker correction elsewhere is not the scrub's; the read in flight is the one before
      // scrub_pos, which at a tile boundary belongs to the previous tile
      if (ecc_tile != int'((scrub_pos + pass - 1) % pass >> 12) && ecc_tile != int'(scrub_pos >> 12)
          && ecc_tile != int'((scrub_pos + 1) % pass >> 12)) begin
        ecc_ram = rnd(2);
        if (ecc_ram == 0) ev_ecc_entry[ecc_tile] = rnd(4) == 0;
        else ev_ecc_window[ecc_tile] = rnd(4) == 0;
      end
      // nor is one in the other RAM of the scrubbed tile, away from the turn between the RAMs
      scrub_tile = int'(scrub_pos >> 12);
      if (scrub_pos % 2048 >= 2 && scrub_pos % 2048 < 2000 && rnd(3) == 0) begin
        if (scrub_pos[11]) ev_ecc_entry[scrub_tile] = 1;
        else ev_ecc_window[scrub_tile] = 1;
      end
      unique case (pick)
        0: begin
          rd_ok(tile_addr(tile, OffRoute + 32'(4 * dst)), data, "BE_ROUTE read during the scrub");
          check(data == 32'(route_mem[tile][dst]), "BE_ROUTE read during the scrub");
          if (access_cycles > max_wait) max_wait = access_cycles;
        end
        1: begin
          rd_ok(tile_addr(tile, OffRoot + 32'(4 * rnd(8))), data,
                "GUARD_ROOT read during the scrub");
          if (access_cycles > max_wait) max_wait = access_cycles;
        end
        2: rd_expect(AddrId, 32'h5050_4E01, "ID during the scrub");
        default: ;
      endcase
      foreach (ev_ecc_entry[t]) begin
        ev_ecc_entry[t]  = 0;
        ev_ecc_window[t] = 0;
      end
    end
    scrub_disable();
    scrub_check_on = 0;
    check(walker_on_scrub_ack > 0, "no walker correction met a scrub acknowledge in its tile");
    $display("tb_regs: %0d scrub acknowledges met a walker correction in the same tile",
             walker_on_scrub_ack);

    check(exp_scrub_corrected == singles, $sformatf(
          "%0d corrections met, %0d injected", exp_scrub_corrected, singles));
    check(exp_scrub_fatal >= doubles, "double errors missed by the walk");
    rd_expect(AddrScrubCorrected, 32'(exp_scrub_corrected), "SCRUB_CORRECTED");
    rd_expect(AddrScrubFatal, 32'(exp_scrub_fatal), "SCRUB_FATAL");
    rd_expect(AddrScrubLast, exp_scrub_last, "SCRUB_LAST");
    rd_expect(AddrIrqStatus, 32'h1 << IrqScrubFatal, "SCRUB_FATAL interrupt");
    check(irq === 1'b1, "SCRUB_FATAL interrupt line");
    // 5 + d for the access and at most d + 4 behind a scrub read, d up to 1 + cfg_max_delay
    check(max_wait <= 2 * (1 + cfg_max_delay) + 9, $sformatf(
          "an APB config access waited %0d cycles behind the scrub", max_wait));
    $display("tb_regs: longest APB config access behind the scrub %0d cycles", max_wait);
    wr_ok(AddrScrubCorrected, {$urandom}, "SCRUB_CORRECTED clear");
    wr_ok(AddrScrubFatal, {$urandom}, "SCRUB_FATAL clear");
    rd_expect(AddrScrubCorrected, 0, "SCRUB_CORRECTED cleared");
    rd_expect(AddrScrubFatal, 0, "SCRUB_FATAL cleared");
    rd_expect(AddrScrubLast, exp_scrub_last, "SCRUB_LAST kept");
    wr_refused(AddrScrubLast, 0, "SCRUB_LAST write");
    wr_ok(AddrIrqStatus, '1, "IRQ clear");
    wr_ok(AddrIrqEnable, 0, "IRQ_ENABLE");
    for (int t = 0; t < NumTiles; t++)
      wr_ok(tile_addr(t, OffCounter + 12), 0, "ECC_CORRECTED clear");
    inject.delete();
    cfg_max_delay = 4;
  endtask

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    checks = 0;
    cfg_requests = 0;
    cfg_max_delay = 4;
    cfg_min_delay = 0;
    start_edge = -1;
    jump_req = 0;
    foreach (force_invalid[t]) begin
      force_invalid[t] = 0;
      skew[t] = 0;
      hold_running[t] = 0;
      hold_bank[t] = 0;
      held_bank[t] = 0;
      ev_guard[t] = 0;
      ev_drop[t] = 0;
      ev_collision[t] = 0;
      ev_ecc_entry[t] = 0;
      ev_ecc_window[t] = 0;
      ev_drops[t] = 0;
      ev_mon_fail[t] = 0;
      ev_mon_overrun[t] = 0;
      ev_pwr_deny[t] = 0;
      ev_pwr_timeout[t] = 0;
      ev_decision_lost[t] = 0;
      ev_sched_errors[t] = 0;
      ev_route_error[t] = 0;
      ev_be_discards[t] = 0;
      ev_be_reject[t] = 0;
      ev_single_copy[t] = 0;
      lv_quiescent[t] = 0;
      lv_stopped[t] = 0;
      lv_cut_off[t] = 0;
      lv_fail_silent[t] = 0;
    end
    records = '0;
    named_valid = 0;
    named_res = '0;
    named_cls = '0;
    group_valid = 0;
    group_count = '0;
    group_ids = '0;
    charged_valid = 0;
    charged = '0;
    log_in = '0;
    fence = '0;
    fenced = 0;
    fence_refused = 0;
    ambiguous = 0;
    context_in = '0;
    mode_in = '0;
    scrub_check_on = 0;
    read_wdata_moves = 0;
    wdata_moves = 0;
    scrub_on_tb = 0;
    scrub_off_edge = 0;
    scrub_interval_tb = 0;
    scrub_reads = 0;
    exp_scrub_corrected = 0;
    exp_scrub_fatal = 0;
    exp_scrub_last = '0;
    foreach (susp_table[r]) susp_table[r] = 8'($urandom);
    foreach (route_mem[s, d]) route_mem[s][d] = '0;
    foreach (root_mem[t, b, m]) root_mem[t][b][m] = '0;
    apb_idle();
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // first access right after reset
    rd_expect(AddrId, 32'h5050_4E01, "ID in the first cycle after reset");
    test_header();
    test_reset_and_access();
    $display("tb_regs: registers and bus errors done");
    test_unloaded();
    $display("tb_regs: refused starts done");
    test_config_access();
    test_read_wdata_moves();
    $display("tb_regs: config accesses done");
    test_routes();
    $display("tb_regs: route checks done");
    test_start();
    $display("tb_regs: start done");
    test_protection();
    $display("tb_regs: active bank protection done");
    test_commit();
    $display("tb_regs: commit done");
    test_counters();
    $display("tb_regs: counters done");
    test_levels();
    $display("tb_regs: levels, interrupts and broadcast fields done");
    test_random_traffic();
    test_settings();
    test_fault_log();
    $display("tb_regs: settings and fault log done");
    test_diag_status();
    test_fault_arrays();
    test_irq_sources();
    $display("tb_regs: diagnosis registers, fault arrays and interrupt sources done");
    test_scrub();
    $display("tb_regs: scrub done");
    test_time_source();
    test_access_cycles();
    test_reset();
    check(ctl_starts == 1, "exactly one start broadcast");
    $display("tb_regs: resets done");
    $display("tb_regs: %0d checks, %0d config requests, %0d commits broadcast", checks,
             cfg_requests, ctl_commits);
    $display("PASS tb_regs");
    $finish;
  end

endmodule

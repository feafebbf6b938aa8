module ppn_regs
  import ppn_pkg::*;
  import ppn_regs_pkg::*;
#(
    parameter ppn_pkg::ppn_cfg_t Cfg = ppn_pkg::PpnDefaultCfg,
    parameter type apb_req_t = ppn_pkg::ppn_apb_req_t,
    parameter type apb_rsp_t = ppn_pkg::ppn_apb_rsp_t,
    parameter int unsigned RecordsW = 4
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  apb_req_t                                  apb_req_i,
    output apb_rsp_t                                  apb_rsp_o,
    output logic                                      irq_o,
    output ppn_cfg_req_t                              cfg_req_o,
    input  ppn_cfg_rsp_t                              cfg_rsp_i,
    output ppn_ctl_t                                  ctl_o,
    input  ppn_tile_stat_t                            tile_stat_i      [MaxTiles],
    input  ppn_time_t                                 tile_time_i      [MaxTiles],
    input  logic           [MaxTiles-1:0]             tile_time_valid_i,
    // power controllers
    output logic           [        15:0]             pwr_timeout_o,
    // manager settings and fault event table
    output ppn_mgr_cfg_t                              mgr_cfg_o,
    output logic           [  MaxRes-1:0][  CtxW-1:0] event_table_o,
    // diagnosis
    input  logic           [RecordsW-1:0]             records_i,
    input  logic                                      named_valid_i,
    input  logic           [  ResIdW-1:0]             named_res_i,
    input  logic           [         2:0]             named_cls_i,
    input  logic                                      group_valid_i,
    input  logic           [         1:0]             group_count_i,
    input  logic           [         2:0][ResIdW-1:0] group_ids_i,
    output logic           [  ResIdW-1:0]             susp_addr_o,
    input  logic           [         7:0]             susp_i,
    input  logic                                      charged_valid_i,
    input  logic           [  MaxRes-1:0]             charged_i,
    // recovery and manager
    input  ppn_log_t                                  log_i,
    input  logic           [  MaxRes-1:0]             fence_i,
    input  logic                                      fenced_i,
    input  logic                                      refused_i,
    input  logic                                      ambiguous_i,
    input  logic           [    CtxW-1:0]             context_i,
    input  logic           [   ModeW-1:0]             mode_i
);

  localparam int unsigned NumTiles = num_tiles(Cfg);
  localparam int unsigned CycleLenW = TickW + 1;
  localparam int unsigned IndexW = PtrW;
  localparam int unsigned CounterIndexW = $clog2(NumTileCounters);
  localparam int unsigned LogDepth = 16;
  localparam int unsigned LogCountW = $clog2(LogDepth + 1);

  localparam logic [31:0] IdValue = 32'h5050_4E01;
  localparam logic [3:0] TileRegionTag = 4'h1;
  localparam logic [CycleLenW-1:0] MaxCycleLen = CycleLenW'(1) << TickW;
  localparam logic [CycleLenW-1:0] MinCycleLen = CycleLenW'(MinCycleTicks);

  // word index in the tile status block at 0x5100
  localparam logic [3:0] StatBlockStatus = 4'd0;
  localparam logic [3:0] StatBlockPwrState = 4'd10;

  typedef enum logic [3:0] {
    RegionNone,
    RegionGlobal,
    RegionFaultCount,
    RegionFaultEvent,
    RegionEntry,
    RegionWindow,
    RegionRoute,
    RegionRoot,
    RegionTileStat,
    RegionCounter
  } region_e;

  typedef enum logic [2:0] {
    ApbIdle,
    ApbAccess,
    ApbRoute,
    ApbWait,
    ApbCfg,
    ApbDone
  } apb_state_e;

  typedef struct packed {
    region_e            region;
    logic               write;
    logic [OffsetW-1:0] offset;
    logic [TileIdW-1:0] tile;
    logic [IndexW-1:0]  index;
    logic [1:0]         word;
  } decode_t;

  // address decode in the setup phase
  decode_t decode;
  logic [15:2] tile_offset;
  logic [3:0] stat_word;

  assign tile_offset = apb_req_i.paddr[15:2];
  assign stat_word   = tile_offset[5:2];

  always_comb begin
    decode        = '0;
    decode.write  = apb_req_i.pwrite;
    decode.offset = apb_req_i.paddr[OffsetW-1:0];
    decode.tile   = apb_req_i.paddr[16+:TileIdW];
    decode.region = RegionNone;
    if (apb_req_i.paddr[1:0] == 2'b00) begin
      if (apb_req_i.paddr[31:OffsetW] == '0) begin
        decode.index = IndexW'(apb_req_i.paddr[ResIdW+1:2]);
        if (apb_req_i.paddr[OffsetW-1:8] == '0) begin
          decode.region = RegionGlobal;
        end else if (32'(apb_req_i.paddr[ResIdW+1:2]) < MaxRes) begin
          if (apb_req_i.paddr[OffsetW-1:ResIdW+2] == ArrayFaultCount) begin
            decode.region = RegionFaultCount;
          end else if (apb_req_i.paddr[OffsetW-1:ResIdW+2] == ArrayFaultEvent) begin
            decode.region = RegionFaultEvent;
          end
        end
      end else if (apb_req_i.paddr[31:24] == '0 && apb_req_i.paddr[23:20] == TileRegionTag
                   && 32'(decode.tile) < NumTiles) begin
        if (tile_offset[15:14] == 2'b00) begin
          decode.region = RegionEntry;
          decode.index  = tile_offset[13:4];
          decode.word   = tile_offset[3:2];
        end else if (tile_offset[15:12] == 4'h4) begin
          decode.region = RegionWindow;
          decode.index  = tile_offset[11:2];
        end else if (tile_offset[15:6] == 10'h140) begin
          decode.region = RegionRoute;
          decode.index  = IndexW'(tile_offset[5:2]);
        end else if (tile_offset[15:5] == 11'h282) begin
          decode.region = RegionRoot;
          decode.index  = IndexW'(tile_offset[4:2]);
        end else if (tile_offset[15:6] == 10'h144) begin
          decode.index = IndexW'(stat_word);
          if (stat_word == StatBlockStatus || stat_word == StatBlockPwrState) begin
            decode.region = RegionTileStat;
          end else if (stat_word < StatBlockPwrState) begin
            decode.region = RegionCounter;
            decode.index  = IndexW'(stat_word - 4'd1);
          end else if (32'(stat_word) <= NumTileCounters + 1) begin
            decode.region = RegionCounter;
            decode.index  = IndexW'(stat_word - 4'd2);
          end
        end
      end
    end
  end

  // register storage
  logic                         bank_sel_q;
  logic         [CycleLenW-1:0] cycle_len_q       [2];
  logic         [          3:0] guard_limit_q;
  logic         [         15:0] be_stall_limit_q;
  logic         [         15:0] pwr_timeout_q;
  logic         [     IrqW-1:0] irq_status_q;
  logic         [     IrqW-1:0] irq_enable_q;
  logic         [         31:0] time_hi_q;
  logic                         refused_q;
  logic         [         31:0] stage_lo_q;
  logic         [         31:0] stage_hi_q;
  logic         [ NumTiles-1:0] loaded_q          [2];

  // units
  logic                         commit_write;
  logic                         commit_accept;
  logic                         commit_done;
  logic         [          1:0] bank_ready;
  logic         [          1:0] bank_busy;
  logic                         starting;
  logic                         running;
  logic                         active_bank;
  logic                         pending;
  logic         [         31:0] pending_cycle;
  logic         [   CycleW-1:0] view_cycle;
  logic         [    TickW-1:0] view_tick;
  logic         [    TimeW-1:0] view_now;
  logic         [    TimeW-1:0] epoch;
  logic         [ MaxTiles-1:0] resync_pulse;
  logic         [ MaxTiles-1:0] clear_pulse;
  logic                         route_valid;
  logic                         route_done;
  logic                         route_ok;
  logic                         counter_clear;
  logic         [         15:0] counter_value;
  logic         [         15:0] tile_status;
  logic                         tile_quiescent;
  logic         [ MaxTiles-1:0] tiles_running;
  logic         [ MaxTiles-1:0] tiles_stopped;
  logic         [ MaxTiles-1:0] tiles_cut_off;
  logic         [ MaxTiles-1:0] tiles_fail_silent;
  logic         [ MaxTiles-1:0] entries_corrected;
  logic         [ MaxTiles-1:0] windows_corrected;
  logic                         stopped_rise;
  logic                         cut_off_rise;
  logic                         power_event;
  logic                         mon_overrun;
  logic                         decision_lost;
  logic         [         31:0] log_head;
  logic         [LogCountW-1:0] log_count;
  logic         [          7:0] log_dropped;
  logic                         log_lost;
  logic         [         31:0] mgr_rdata;
  logic         [         31:0] scrub_rdata;
  logic                         scrub_issue;
  logic                         scrub_busy;
  logic                         scrub_fatal;
  ppn_cfg_req_t                 scrub_req;

  // access state
  apb_state_e                   state_q;
  decode_t                      decode_q;
  ppn_cfg_req_t                 cfg_req_q;
  logic         [         31:0] rdata_q;
  logic                         error_q;
  logic                         strobe_bad_q;
  logic                         fence_id_bad_q;

  logic                         setup;
  logic                         access;
  logic                         global_read_only;
  logic                         global_mapped;
  logic                         tile_protected;
  logic                         tile_cfg_access;
  logic                         access_error;
  logic                         access_done;
  logic         [         31:0] global_rdata;
  logic         [         31:0] wdata;

  assign setup  = state_q == ApbIdle && apb_req_i.psel;
  assign access = state_q == ApbAccess && apb_req_i.psel && apb_req_i.penable;
  assign wdata  = apb_req_i.pwdata;

  // global map
  always_comb begin
    global_mapped    = 1'b1;
    global_read_only = 1'b0;
    unique case (decode_q.offset)
      RegId, RegHwcfg, RegStatus, RegCycleLo, RegCycleHi, RegTick, RegTimeLo, RegTimeHi,
      RegFaultLog, RegTileRunning, RegTileStopped, RegTileCutoff, RegTileFailsilent, RegEpochLo,
      RegEpochHi, RegDiagNamed, RegDiagGroup, RegDiagSusp, RegFenced0, RegFenced1, RegFenced2,
      RegContext, RegScrubLast:
      global_read_only = 1'b1;
      RegResync, RegGuardClear, RegSchedBankSel, RegCycleLen0, RegCycleLen1, RegCommitAtCycle,
      RegGuardLimit, RegFaultLogCount, RegIrqStatus, RegIrqEnable, RegBeStallLimit, RegEvalTick0,
      RegEvalTick1, RegDiagWeight, RegDiagDecay, RegDiagThreshold, RegDiagMargin, RegDiagRecords,
      RegDiagSuspSel, RegFenceSet, RegFenceClear, RegPwrTimeout, RegScrubCtrl, RegScrubCorrected,
      RegScrubFatal:
      ;
      default: global_mapped = 1'b0;
    endcase
  end

  logic [IrqW-1:0] irq_view;

  always_comb begin
    global_rdata = '0;
    unique case (decode_q.offset)
      RegId: global_rdata = IdValue;
      RegHwcfg: begin
        global_rdata = {
          12'd0,
          4'(Cfg.mgr_tile_b),
          4'(Cfg.mgr_tile_a),
          4'(Cfg.time_master),
          4'(Cfg.mesh_y),
          4'(Cfg.mesh_x)
        };
      end
      RegStatus: begin
        global_rdata[0] = running;
        global_rdata[1] = running;
        global_rdata[2] = running && active_bank;
        global_rdata[3] = pending;
        global_rdata[4] = refused_q;
        global_rdata[5] = starting;
        global_rdata[8] = &loaded_q[0];
        global_rdata[9] = &loaded_q[1];
      end
      RegSchedBankSel: global_rdata = 32'(bank_sel_q);
      RegCycleLen0: global_rdata = 32'(cycle_len_q[0]);
      RegCycleLen1: global_rdata = 32'(cycle_len_q[1]);
      RegCommitAtCycle: global_rdata = pending_cycle;
      RegCycleLo: global_rdata = view_cycle[31:0];
      RegCycleHi: global_rdata = 32'(view_cycle[CycleW-1:32]);
      RegTick: global_rdata = 32'(view_tick);
      RegTimeLo: global_rdata = view_now[31:0];
      RegTimeHi: global_rdata = time_hi_q;
      RegGuardLimit: global_rdata = 32'(guard_limit_q);
      RegFaultLog: global_rdata = log_head;
      RegFaultLogCount: global_rdata = {8'd0, log_dropped, 11'd0, log_count};
      RegIrqStatus: global_rdata = 32'(irq_view);
      RegIrqEnable: global_rdata = 32'(irq_enable_q);
      RegTileRunning: global_rdata = 32'(tiles_running);
      RegTileStopped: global_rdata = 32'(tiles_stopped);
      RegTileCutoff: global_rdata = 32'(tiles_cut_off);
      RegTileFailsilent: global_rdata = 32'(tiles_fail_silent);
      RegBeStallLimit: global_rdata = 32'(be_stall_limit_q);
      RegEpochLo: global_rdata = epoch[31:0];
      RegEpochHi: global_rdata = epoch[TimeW-1:32];
      RegPwrTimeout: global_rdata = 32'(pwr_timeout_q);
      default: ;
    endcase
  end

  // access checks
  logic global_write;
  logic global_read;
  logic unit_write;

  always_comb begin
    tile_protected = 1'b0;
    if (decode_q.write && bank_busy[bank_sel_q]) begin
      tile_protected = decode_q.region inside {RegionEntry, RegionWindow, RegionRoot};
    end
  end

  assign tile_cfg_access = decode_q.region inside {RegionWindow, RegionRoute, RegionRoot}
                        || (decode_q.region == RegionEntry && (!decode_q.write || decode_q.word == 2'd2));

  always_comb begin
    access_error = strobe_bad_q;
    unique case (decode_q.region)
      RegionGlobal: begin
        access_error = access_error || !global_mapped
                    || (decode_q.write && global_read_only)
                    || (decode_q.write && decode_q.offset inside {RegCycleLen0, RegEvalTick0}
                        && bank_busy[0])
                    || (decode_q.write && decode_q.offset inside {RegCycleLen1, RegEvalTick1}
                        && bank_busy[1])
                    || (decode_q.write && decode_q.offset == RegCommitAtCycle && !commit_accept)
                    || (decode_q.write && fence_id_bad_q);
      end
      RegionEntry: begin
        access_error = access_error || tile_protected || (decode_q.write && decode_q.word == 2'd3);
      end
      RegionWindow, RegionRoot: access_error = access_error || tile_protected;
      RegionTileStat: access_error = access_error || decode_q.write;
      RegionRoute, RegionCounter, RegionFaultCount, RegionFaultEvent: ;
      default: access_error = 1'b1;
    endcase
  end

  assign global_write  = access && !access_error && decode_q.region == RegionGlobal && decode_q.write;
  assign global_read   = access && !access_error && decode_q.region == RegionGlobal && !decode_q.write;
  assign unit_write    = access && !access_error && decode_q.write
                      && decode_q.region inside {RegionGlobal, RegionFaultCount, RegionFaultEvent};
  assign commit_write  = access && !strobe_bad_q && decode_q.region == RegionGlobal && decode_q.write
                      && decode_q.offset == RegCommitAtCycle;
  assign counter_clear = access && !strobe_bad_q && decode_q.region == RegionCounter && decode_q.write;
  assign route_valid = access && !access_error && decode_q.region == RegionRoute && decode_q.write;

  // config bus: an APB request goes out now unless a scrub read is outstanding, and it blocks the scrub
  logic         apb_cfg_want;
  logic         cfg_issue;
  logic         scrub_bus_free;
  ppn_cfg_req_t cfg_next;

  assign apb_cfg_want = (access && !access_error && tile_cfg_access
                         && !(decode_q.region == RegionRoute && decode_q.write))
                     || (state_q == ApbRoute && route_done && route_ok)
                     || state_q == ApbWait;
  assign cfg_issue = apb_cfg_want && !scrub_busy;
  assign scrub_bus_free = !apb_cfg_want && state_q != ApbCfg;

  always_comb begin
    cfg_next       = '0;
    cfg_next.valid = 1'b1;
    cfg_next.write = decode_q.write;
    cfg_next.tile  = decode_q.tile;
    unique case (decode_q.region)
      RegionEntry: begin
        cfg_next.target = 3'(CfgSched);
        cfg_next.addr   = {decode_q.word == 2'd3, bank_sel_q, decode_q.index};
        cfg_next.wdata  = {wdata[EntryW-65:0], stage_hi_q, stage_lo_q};
      end
      RegionWindow: begin
        cfg_next.target = 3'(CfgWindow);
        cfg_next.addr   = {1'b0, bank_sel_q, decode_q.index};
        cfg_next.wdata  = EntryW'(wdata);
      end
      RegionRoot: begin
        cfg_next.target = 3'(CfgGuardRoot);
        cfg_next.addr   = {8'd0, bank_sel_q, decode_q.index[ModeW-1:0]};
        cfg_next.wdata  = EntryW'(wdata[PtrW-1:0]);
      end
      default: begin
        cfg_next.target = 3'(CfgRoute);
        cfg_next.addr   = 12'(decode_q.index[TileIdW-1:0]);
        cfg_next.wdata  = EntryW'(wdata[RouteW-1:0]);
      end
    endcase
  end

  // response data of a config read
  logic [31:0] cfg_rdata;

  always_comb begin
    unique case (decode_q.region)
      RegionEntry: begin
        unique case (decode_q.word)
          2'd0: cfg_rdata = cfg_rsp_i.rdata[31:0];
          2'd1: cfg_rdata = cfg_rsp_i.rdata[63:32];
          2'd2: cfg_rdata = 32'(cfg_rsp_i.rdata[EntryW-1:64]);
          default: cfg_rdata = 32'(cfg_rsp_i.rdata[EntryCheckW-1:0]);
        endcase
      end
      RegionWindow: cfg_rdata = cfg_rsp_i.rdata[WinW-1:0];
      RegionRoot: cfg_rdata = 32'(cfg_rsp_i.rdata[PtrW-1:0]);
      default: cfg_rdata = 32'(cfg_rsp_i.rdata[RouteW-1:0]);
    endcase
  end

  // access sequence
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ApbIdle;
      decode_q <= '0;
      cfg_req_q <= '0;
      rdata_q <= '0;
      error_q <= 1'b0;
      strobe_bad_q <= 1'b0;
      fence_id_bad_q <= 1'b0;
    end else begin
      cfg_req_q.valid <= 1'b0;
      if (cfg_issue) begin
        cfg_req_q <= cfg_next;
      end else if (scrub_issue) begin
        cfg_req_q <= scrub_req;
      end
      unique case (state_q)
        ApbIdle: begin
          // an access phase held across a reset is taken as its own setup phase; PWDATA and
          // PSTRB are stable from here, so their checks are registered with the decode
          if (setup) begin
            decode_q <= decode;
            state_q <= ApbAccess;
            strobe_bad_q <= decode.write && apb_req_i.pstrb != 4'hF;
            fence_id_bad_q <= decode.offset inside {RegFenceSet, RegFenceClear}
                           && 32'(apb_req_i.pwdata[ResIdW-1:0]) >= MaxRes;
          end
        end
        ApbAccess: begin
          if (access) begin
            if (apb_cfg_want) begin
              state_q <= scrub_busy ? ApbWait : ApbCfg;
            end else if (route_valid) begin
              state_q <= ApbRoute;
            end else begin
              state_q <= ApbIdle;
            end
          end
        end
        ApbRoute: begin
          if (route_done) begin
            rdata_q <= '0;
            error_q <= 1'b1;
            if (!route_ok) begin
              state_q <= ApbDone;
            end else begin
              state_q <= scrub_busy ? ApbWait : ApbCfg;
            end
          end
        end
        ApbWait: begin
          if (!scrub_busy) begin
            state_q <= ApbCfg;
          end
        end
        ApbCfg: begin
          if (cfg_rsp_i.ack) begin
            rdata_q <= decode_q.write ? '0 : cfg_rdata;
            error_q <= cfg_rsp_i.err;
            state_q <= ApbDone;
          end
        end
        default: state_q <= ApbIdle;
      endcase
    end
  end

  assign access_done = (access && !apb_cfg_want && !route_valid) || state_q == ApbDone;

  always_comb begin
    apb_rsp_o         = '0;
    apb_rsp_o.pready  = access_done;
    apb_rsp_o.pslverr = state_q == ApbDone ? error_q : access && access_error;
    if (state_q == ApbDone) begin
      apb_rsp_o.prdata = rdata_q;
    end else if (access && !decode_q.write) begin
      unique case (decode_q.region)
        RegionGlobal, RegionFaultCount, RegionFaultEvent: begin
          apb_rsp_o.prdata = global_rdata | mgr_rdata | scrub_rdata;
        end
        RegionTileStat: begin
          apb_rsp_o.prdata = decode_q.index[3:0] == StatBlockPwrState ? 32'(tile_quiescent) :
              32'(tile_status);
        end
        RegionCounter: apb_rsp_o.prdata = 32'(counter_value);
        default: ;
      endcase
    end
  end

  assign cfg_req_o = cfg_req_q;

  // register writes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_sel_q       <= 1'b0;
      cycle_len_q[0]   <= '0;
      cycle_len_q[1]   <= '0;
      guard_limit_q    <= 4'(Cfg.guard_cut_cycles);
      be_stall_limit_q <= 16'(Cfg.be_stall_limit);
      pwr_timeout_q    <= PwrTimeoutReset;
      irq_enable_q     <= '0;
      time_hi_q        <= '0;
      stage_lo_q       <= '0;
      stage_hi_q       <= '0;
    end else begin
      if (global_write) begin
        unique case (decode_q.offset)
          RegSchedBankSel: bank_sel_q <= wdata[0];
          RegCycleLen0: cycle_len_q[0] <= wdata[CycleLenW-1:0];
          RegCycleLen1: cycle_len_q[1] <= wdata[CycleLenW-1:0];
          RegGuardLimit: guard_limit_q <= wdata[3:0];
          RegIrqEnable: irq_enable_q <= wdata[IrqW-1:0];
          RegBeStallLimit: be_stall_limit_q <= wdata[15:0];
          RegPwrTimeout: pwr_timeout_q <= wdata[15:0];
          default: ;
        endcase
      end
      if (global_read && decode_q.offset == RegTimeLo) begin
        time_hi_q <= view_now[TimeW-1:32];
      end
      if (access && !access_error && decode_q.region == RegionEntry && decode_q.write) begin
        if (decode_q.word == 2'd0) begin
          stage_lo_q <= wdata;
        end
        if (decode_q.word == 2'd1) begin
          stage_hi_q <= wdata;
        end
      end
    end
  end

  assign pwr_timeout_o = pwr_timeout_q;

  // write-only pulses, masked to the tiles that exist
  localparam logic [MaxTiles-1:0] TileMask = MaxTiles'((33'd1 << NumTiles) - 1);

  assign resync_pulse = global_write && decode_q.offset == RegResync ? wdata[MaxTiles-1:0] & TileMask : '0;
  assign clear_pulse  = global_write && decode_q.offset == RegGuardClear ? wdata[MaxTiles-1:0] & TileMask : '0;

  // loaded banks: the first entry or window write acknowledged without error
  logic cfg_loads;

  assign cfg_loads = state_q == ApbCfg && cfg_rsp_i.ack && !cfg_rsp_i.err && cfg_req_q.write
                  && (cfg_req_q.target == 3'(CfgSched) || cfg_req_q.target == 3'(CfgWindow));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loaded_q[0] <= '0;
      loaded_q[1] <= '0;
    end else if (cfg_loads) begin
      loaded_q[cfg_req_q.addr[PtrW]][cfg_req_q.tile] <= 1'b1;
    end
  end

  // a bank can be started or committed when loaded everywhere with a legal cycle length
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      bank_ready[b] = &loaded_q[b] && cycle_len_q[b] >= MinCycleLen && cycle_len_q[b] <= MaxCycleLen;
    end
  end

  // commit status and interrupts; FAULT_LOG is a level and has no sticky bit
  logic refuse;
  logic [IrqW-1:0] irq_event;

  assign refuse = commit_write && !commit_accept;

  always_comb begin
    irq_event                   = '0;
    irq_event[IrqCommitDone]    = commit_done;
    irq_event[IrqCommitRefused] = refuse;
    irq_event[IrqAmbiguous]     = ambiguous_i;
    irq_event[IrqTtStopped]     = stopped_rise;
    irq_event[IrqCutOff]        = cut_off_rise;
    irq_event[IrqFenced]        = fenced_i;
    irq_event[IrqFenceRefused]  = refused_i;
    irq_event[IrqScrubFatal]    = scrub_fatal;
    irq_event[IrqPower]         = power_event;
    irq_event[IrqMonOverrun]    = mon_overrun;
    irq_event[IrqDecisionLost]  = decision_lost;
    irq_event[IrqFaultLogLost]  = log_lost;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refused_q    <= 1'b0;
      irq_status_q <= '0;
    end else begin
      if (refuse) begin
        refused_q <= 1'b1;
      end else if (commit_accept) begin
        refused_q <= 1'b0;
      end
      if (global_write && decode_q.offset == RegIrqStatus) begin
        irq_status_q <= (irq_status_q & ~wdata[IrqW-1:0]) | irq_event;
      end else begin
        irq_status_q <= irq_status_q | irq_event;
      end
    end
  end

  always_comb begin
    irq_view              = irq_status_q;
    irq_view[IrqFaultLog] = log_count != '0;
  end

  assign irq_o = |(irq_view & irq_enable_q);

  // protection attributes are not checked
  logic unused_prot;
  assign unused_prot = ^apb_req_i.pprot;

  ppn_regs_commit #(
      .Cfg(Cfg)
  ) u_commit (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .check_i           (setup),
      .check_cycle_i     (apb_req_i.pwdata),
      .commit_write_i    (commit_write),
      .commit_cycle_i    (wdata),
      .bank_sel_i        (bank_sel_q),
      .bank_ready_i      (bank_ready),
      .commit_accept_o   (commit_accept),
      .commit_done_o     (commit_done),
      .cycle_last0_i     (TickW'(cycle_len_q[0] - 1'b1)),
      .cycle_last1_i     (TickW'(cycle_len_q[1] - 1'b1)),
      .resync_i          (resync_pulse),
      .guard_clear_i     (clear_pulse),
      .guard_cut_cycles_i(guard_limit_q),
      .be_stall_limit_i  (be_stall_limit_q),
      .ctl_o             (ctl_o),
      .tile_stat_i       (tile_stat_i),
      .tile_time_i       (tile_time_i),
      .tile_time_valid_i (tile_time_valid_i),
      .starting_o        (starting),
      .running_o         (running),
      .active_bank_o     (active_bank),
      .pending_o         (pending),
      .pending_cycle_o   (pending_cycle),
      .bank_busy_o       (bank_busy),
      .cycle_o           (view_cycle),
      .tick_o            (view_tick),
      .now_o             (view_now),
      .epoch_o           (epoch)
  );

  ppn_regs_route_check #(
      .Cfg(Cfg)
  ) u_route_check (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(route_valid),
      .src_i  (decode_q.tile),
      .dst_i  (decode_q.index[TileIdW-1:0]),
      .route_i(wdata),
      .valid_o(route_done),
      .ok_o   (route_ok)
  );

  ppn_regs_counters #(
      .Cfg(Cfg)
  ) u_counters (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .tile_stat_i       (tile_stat_i),
      .clear_i           (counter_clear),
      .clear_tile_i      (decode_q.tile),
      .clear_index_i     (decode_q.index[CounterIndexW-1:0]),
      .read_tile_i       (decode_q.tile),
      .read_index_i      (decode_q.index[CounterIndexW-1:0]),
      .read_count_o      (counter_value),
      .read_status_o     (tile_status),
      .read_quiescent_o  (tile_quiescent),
      .running_o         (tiles_running),
      .stopped_o         (tiles_stopped),
      .cut_off_o         (tiles_cut_off),
      .fail_silent_o     (tiles_fail_silent),
      .stopped_rise_o    (stopped_rise),
      .cut_off_rise_o    (cut_off_rise),
      .power_event_o     (power_event),
      .mon_overrun_o     (mon_overrun),
      .decision_lost_o   (decision_lost),
      .entry_corrected_o (entries_corrected),
      .window_corrected_o(windows_corrected)
  );

  ppn_regs_fault_log #(
      .Depth(LogDepth)
  ) u_fault_log (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .log_i          (log_i),
      .pop_i          (global_read && decode_q.offset == RegFaultLog),
      .head_o         (log_head),
      .count_o        (log_count),
      .clear_dropped_i(global_write && decode_q.offset == RegFaultLogCount),
      .dropped_o      (log_dropped),
      .lost_o         (log_lost)
  );

  ppn_regs_mgr #(
      .RecordsW(RecordsW)
  ) u_mgr (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .write_i        (unit_write),
      .offset_i       (decode_q.offset),
      .wdata_i        (wdata[TickW-1:0]),
      .rdata_o        (mgr_rdata),
      .mgr_cfg_o      (mgr_cfg_o),
      .event_table_o  (event_table_o),
      .records_i      (records_i),
      .named_valid_i  (named_valid_i),
      .named_res_i    (named_res_i),
      .named_cls_i    (named_cls_i),
      .group_valid_i  (group_valid_i),
      .group_count_i  (group_count_i),
      .group_ids_i    (group_ids_i),
      .susp_addr_o    (susp_addr_o),
      .susp_i         (susp_i),
      .charged_valid_i(charged_valid_i),
      .charged_i      (charged_i),
      .fence_i        (fence_i),
      .context_i      (context_i),
      .mode_i         (mode_i)
  );

  ppn_regs_scrub #(
      .Cfg(Cfg)
  ) u_scrub (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .write_i           (global_write),
      .offset_i          (decode_q.offset),
      .wdata_i           (wdata),
      .rdata_o           (scrub_rdata),
      .bus_free_i        (scrub_bus_free),
      .issue_o           (scrub_issue),
      .req_o             (scrub_req),
      .busy_o            (scrub_busy),
      .ack_i             (cfg_rsp_i.ack),
      .err_i             (cfg_rsp_i.err),
      .entry_corrected_i (entries_corrected),
      .window_corrected_i(windows_corrected),
      .fatal_o           (scrub_fatal)
  );

`ifndef SYNTHESIS
  // the reset also disables the assertions
  /* verilator lint_off SYNCASYNCNET */
  logic cfg_outstanding_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_outstanding_q <= 1'b0;
    end else if (cfg_req_o.valid) begin
      cfg_outstanding_q <= 1'b1;
    end else if (cfg_rsp_i.ack) begin
      cfg_outstanding_q <= 1'b0;
    end
  end

  // apb protocol, against copies of the last cycle; they run through reset like $past would
  logic        apb_psel_q;
  logic        apb_penable_q;
  logic        apb_setup_q;
  logic        apb_waiting_q;
  logic [31:0] apb_paddr_q;
  logic        apb_pwrite_q;
  logic [31:0] apb_pwdata_q;
  logic [ 3:0] apb_pstrb_q;

  always_ff @(posedge clk_i) begin
    apb_psel_q    <= apb_req_i.psel;
    apb_penable_q <= apb_req_i.penable;
    apb_setup_q   <= apb_req_i.psel && !apb_req_i.penable;
    apb_waiting_q <= apb_req_i.psel && apb_req_i.penable && !apb_rsp_o.pready;
    apb_paddr_q   <= apb_req_i.paddr;
    apb_pwrite_q  <= apb_req_i.pwrite;
    apb_pwdata_q  <= apb_req_i.pwdata;
    apb_pstrb_q   <= apb_req_i.pstrb;
  end

  a_enable_needs_select :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apb_req_i.penable |-> apb_req_i.psel);
  a_setup_before_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   apb_req_i.psel && apb_req_i.penable && !apb_penable_q |-> apb_psel_q);
  a_setup_decoded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   apb_req_i.psel && !apb_req_i.penable |-> state_q == ApbIdle);
  // PWDATA is free on a read, while APB4 holds PSTRB low on a read and keeps it in the check
  a_stable_while_waiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   apb_waiting_q |-> apb_req_i.psel && apb_req_i.penable
                   && apb_req_i.paddr == apb_paddr_q && apb_req_i.pwrite == apb_pwrite_q
                   && (!apb_pwrite_q || apb_req_i.pwdata == apb_pwdata_q)
                   && apb_req_i.pstrb == apb_pstrb_q);
  a_setup_then_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   apb_setup_q |-> apb_req_i.psel && apb_req_i.penable);

  // config bus
  a_one_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cfg_req_o.valid |-> !cfg_outstanding_q);
  a_ack_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cfg_rsp_i.ack |-> cfg_outstanding_q);
  a_request_is_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cfg_req_o.valid |=> !cfg_req_o.valid);
  a_wait_on_bus :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   cfg_outstanding_q && !scrub_busy |-> !apb_rsp_o.pready);
  a_one_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(cfg_issue && scrub_issue));
  a_scrub_waits_for_apb :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   scrub_issue |-> state_q != ApbCfg && state_q != ApbWait);
  a_apb_waits_for_scrub :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q == ApbCfg |-> !scrub_busy);

  // commit
  a_commit_from_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit_accept |-> commit_write && apb_rsp_o.pready);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

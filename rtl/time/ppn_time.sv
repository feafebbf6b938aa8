module ppn_time
  import ppn_pkg::*;
#(
    parameter ppn_pkg::ppn_cfg_t Cfg    = ppn_pkg::PpnDefaultCfg,
    parameter int unsigned       TileId = 0
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */
    // the time base takes only start and its own resync bit from the broadcast
    input  ppn_ctl_t                  ctl_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          [TickW-1:0] cycle_last_i,
    input  ppn_sync_rx_t              sync_rx_i,
    input  logic                      timed_ok_i,
    output ppn_sync_cmd_t             sync_cmd_o,
    output ppn_time_t                 time_o,
    output ppn_time_t                 time_next_o,
    output logic                      time_valid_o,
    output logic                      fail_silent_o,
    output logic                      sync_mismatch_o
);

  localparam bit IsMaster = TileId == Cfg.time_master;
  localparam int unsigned NumTiles = num_tiles(Cfg);
  localparam int unsigned SyncCount = NumTiles - 1;
  localparam int unsigned CountW = $clog2(MaxTiles + 1);
  localparam int unsigned SpacingW = 16;
  localparam int unsigned DelayW = 7;
  localparam logic [TileIdW-1:0] MasterId = TileIdW'(Cfg.time_master);
  localparam logic [TileIdW-1:0] FirstDst = (Cfg.time_master == 0) ? TileIdW'(1) : '0;
  localparam logic [SpacingW-1:0] SpacingWait = SpacingW'(Cfg.sync_spacing - 1);
  localparam logic [TimeW-1:0] StartLead = TimeW'(Cfg.start_lead);
  localparam logic [DelayW-1:0] FixedDelay = DelayW'(TxDelay + RxDelay + TicksPerRouter + 1);

  if (Cfg.sync_spacing < 1 || Cfg.sync_spacing >= 2 ** SpacingW) begin : g_spacing_check
    $error("ppn_time sync_spacing out of range");
  end

  logic [TimeW-1:0] now_q;
  logic [TickW-1:0] tick_q;
  logic [CycleW-1:0] cycle_q;
  logic running_q;
  logic boundary_q;
  logic valid_q;

  logic armed_q;
  logic epoch_armed_q;
  logic [TimeW-1:0] epoch_q;

  logic sync_cmd_valid_q;
  logic [TileIdW-1:0] sync_dst_q;
  logic [CountW-1:0] sync_left_q;
  logic [SpacingW-1:0] sync_wait_q;

  logic sync_valid_q;
  logic sync_startup_q;
  logic [TimeW-1:0] sync_now_q;
  logic [DataW-1:0] sync_word1_q;
  logic [TickW:0] sync_tick_q;

  logic mismatch_seen_q;
  logic ok_seen_q;
  logic fail_q;
  logic resync_q;
  logic rejoin_q;
  logic mismatch_q;

  // receive delay of a sync message, publish tick minus injection tick
  logic [DelayW-1:0] rx_delay;
  logic rx_take;
  logic rx_from_master;

  assign rx_delay = FixedDelay + DelayW'({sync_rx_i.hops, 1'b0}) + DelayW'(sync_rx_i.words);
  assign rx_take = !IsMaster && sync_rx_i.valid;
  assign rx_from_master = sync_rx_i.src == MasterId;

  // stage one: master's now and tick on the tick after publication
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_valid_q   <= 1'b0;
      sync_startup_q <= 1'b0;
      sync_now_q     <= '0;
      sync_word1_q   <= '0;
      sync_tick_q    <= '0;
    end else begin
      // the source compare feeds the valid bit alone and stays off the wide registers' enables
      sync_valid_q <= rx_take && rx_from_master;
      if (rx_take) begin
        sync_startup_q <= sync_rx_i.startup;
        sync_now_q     <= sync_rx_i.word0 + TimeW'(rx_delay) + TimeW'(1);
        sync_word1_q   <= sync_rx_i.word1;
        sync_tick_q    <= {1'b0, sync_rx_i.word1[TickW-1:0]} + (TickW + 1)'(rx_delay) + 1'b1;
      end
    end
  end

  // stage two: what the sync does here
  logic take_startup;
  logic take_resync;
  logic take_check;
  logic set_time;
  logic mismatch_now;

  assign take_startup = sync_valid_q && sync_startup_q && armed_q;
  assign take_resync = sync_valid_q && !sync_startup_q && resync_q;
  assign take_check = sync_valid_q && !sync_startup_q && !resync_q && valid_q;
  assign set_time = take_startup || take_resync;
  assign mismatch_now = take_check && sync_now_q != now_q;

  logic [TimeW-1:0] now_base;
  logic [TimeW-1:0] now_next;
  logic epoch_hit;
  logic epoch_late;

  assign now_base   = set_time ? sync_now_q : now_q;
  assign now_next   = now_base + TimeW'(1);
  assign epoch_hit  = now_next == (take_startup ? sync_word1_q : epoch_q);
  assign epoch_late = now_next > sync_word1_q;

  // resync position, wrapped into the running cycle by one compare
  logic [TickW-1:0] resync_tick;
  logic [CycleW-1:0] resync_cycle;
  logic resync_wrap;

  assign resync_wrap = sync_tick_q >= {1'b0, cycle_last_i};
  assign resync_tick = resync_wrap ? TickW'(sync_tick_q - {1'b0, cycle_last_i})
                                   : TickW'(sync_tick_q + 1'b1);
  assign resync_cycle = sync_word1_q[DataW-1:TickW] + CycleW'(resync_wrap);

  // tick and cycle
  logic wrap;
  logic cycle_start;
  logic lost_time;

  assign wrap = running_q && tick_q >= cycle_last_i;
  assign cycle_start = epoch_hit && (take_startup || epoch_armed_q) && !take_resync;
  assign lost_time = (mismatch_seen_q || mismatch_now) && !(ok_seen_q || timed_ok_i);

  // the next tick's time is an output too, for the scheduler's registered fire
  ppn_time_t time_next;

  always_comb begin
    time_next = '{
        running: running_q,
        boundary: 1'b0,
        tick: tick_q,
        cycle: cycle_q,
        now: now_next
    };
    if (ctl_i.start) begin
      time_next.tick    = '0;
      time_next.cycle   = '0;
      time_next.running = 1'b0;
    end else if (take_resync) begin
      time_next.tick     = resync_tick;
      time_next.cycle    = resync_cycle;
      time_next.running  = 1'b1;
      time_next.boundary = resync_tick == '0;
    end else if (cycle_start) begin
      time_next.tick     = '0;
      time_next.cycle    = '0;
      time_next.running  = 1'b1;
      time_next.boundary = 1'b1;
    end else if (wrap) begin
      time_next.tick     = '0;
      time_next.cycle    = cycle_q + 1'b1;
      time_next.boundary = 1'b1;
    end else if (running_q) begin
      time_next.tick = tick_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q      <= '0;
      tick_q     <= '0;
      cycle_q    <= '0;
      running_q  <= 1'b0;
      boundary_q <= 1'b0;
    end else begin
      now_q      <= time_next.now;
      tick_q     <= time_next.tick;
      cycle_q    <= time_next.cycle;
      running_q  <= time_next.running;
      boundary_q <= time_next.boundary;
    end
  end

  // start arming and epoch
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q       <= 1'b0;
      epoch_armed_q <= 1'b0;
      epoch_q       <= '0;
      valid_q       <= IsMaster;
    end else begin
      if (ctl_i.start) begin
        armed_q       <= !IsMaster;
        epoch_armed_q <= IsMaster;
        if (IsMaster) begin
          epoch_q <= now_q + StartLead;
        end
      end else if (take_startup) begin
        // an epoch already past leaves the tile unsynced until the next start or resync
        armed_q       <= 1'b0;
        epoch_armed_q <= !epoch_hit && !epoch_late;
        epoch_q       <= sync_word1_q;
        valid_q       <= !epoch_late;
      end else begin
        if (cycle_start) begin
          epoch_armed_q <= 1'b0;
        end
        // a resync also disarms, so a start-up sync that arrives after it is ignored
        if (take_resync) begin
          armed_q       <= 1'b0;
          epoch_armed_q <= 1'b0;
          valid_q       <= 1'b1;
        end else if (wrap && lost_time && !rejoin_q && !IsMaster) begin
          valid_q <= 1'b0;
        end
      end
    end
  end

  // start-up sync requests at the master
  logic sync_issue;
  logic [TileIdW-1:0] sync_next_dst;

  assign sync_issue = IsMaster && sync_left_q != '0 && sync_wait_q == '0;
  assign sync_next_dst = (sync_dst_q + 1'b1 == MasterId) ? sync_dst_q + TileIdW'(2)
                                                         : sync_dst_q + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_cmd_valid_q <= 1'b0;
      sync_dst_q       <= '0;
      sync_left_q      <= '0;
      sync_wait_q      <= '0;
    end else begin
      sync_cmd_valid_q <= 1'b0;
      if (IsMaster && ctl_i.start) begin
        sync_cmd_valid_q <= SyncCount != 0;
        sync_dst_q       <= FirstDst;
        sync_left_q      <= (SyncCount != 0) ? CountW'(SyncCount - 1) : '0;
        sync_wait_q      <= SpacingWait;
      end else if (sync_issue) begin
        sync_cmd_valid_q <= 1'b1;
        sync_dst_q       <= sync_next_dst;
        sync_left_q      <= sync_left_q - 1'b1;
        sync_wait_q      <= SpacingWait;
      end else if (sync_wait_q != '0) begin
        sync_wait_q <= sync_wait_q - 1'b1;
      end
    end
  end

  // per-cycle check and lost time
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mismatch_seen_q <= 1'b0;
      ok_seen_q       <= 1'b0;
      fail_q          <= 1'b0;
      resync_q        <= 1'b0;
      rejoin_q        <= 1'b0;
      mismatch_q      <= 1'b0;
    end else begin
      mismatch_q <= mismatch_now;
      if (ctl_i.start) begin
        mismatch_seen_q <= 1'b0;
        ok_seen_q       <= 1'b0;
        fail_q          <= 1'b0;
        resync_q        <= 1'b0;
        rejoin_q        <= 1'b0;
      end else begin
        if (IsMaster) begin
          resync_q <= 1'b0;
        end else if (ctl_i.resync[TileId]) begin
          resync_q <= 1'b1;
        end else if (take_resync) begin
          resync_q <= 1'b0;
        end

        // a set that lands on tick 0 is itself the boundary the tile rejoins at
        if (take_resync) begin
          mismatch_seen_q <= 1'b0;
          ok_seen_q       <= 1'b0;
          rejoin_q        <= resync_tick != '0;
          if (resync_tick == '0) begin
            fail_q <= 1'b0;
          end
        end else if (wrap) begin
          mismatch_seen_q <= 1'b0;
          ok_seen_q       <= 1'b0;
          rejoin_q        <= 1'b0;
          if (rejoin_q) begin
            fail_q <= 1'b0;
          end else if (lost_time && !IsMaster) begin
            fail_q <= 1'b1;
          end
        end else begin
          if (mismatch_now && running_q) begin
            mismatch_seen_q <= 1'b1;
          end
          if (timed_ok_i && running_q) begin
            ok_seen_q <= 1'b1;
          end
        end
      end
    end
  end

  assign time_o = '{
          running: running_q,
          boundary: boundary_q,
          tick: tick_q,
          cycle: cycle_q,
          now: now_q
      };
  assign time_next_o = time_next;
  assign sync_cmd_o = '{valid: sync_cmd_valid_q, dst: sync_dst_q, epoch: epoch_q};
  assign time_valid_o = valid_q;
  assign fail_silent_o = fail_q;
  assign sync_mismatch_o = mismatch_q;

`ifndef SYNTHESIS
  // assertions sample the reset on the clock, which verilator takes for a synchronous reset
  /* verilator lint_off SYNCASYNCNET */
  assert property (@(posedge clk_i) disable iff (!rst_ni) running_q |-> tick_q <= cycle_last_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) boundary_q == (running_q && tick_q == '0));
  assert property (@(posedge clk_i) disable iff (!rst_ni) wrap && !ctl_i.start && !set_time |=> boundary_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !set_time |=> now_q == $past(
      now_q
  ) + 1'b1);
  assert property (@(posedge clk_i) disable iff (!rst_ni) sync_cmd_valid_q |-> sync_dst_q != MasterId);
  assert property (@(posedge clk_i) disable iff (!rst_ni) sync_cmd_valid_q |=> !sync_cmd_valid_q || Cfg.sync_spacing == 1);
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_resync && !ctl_i.start |=>
                   !armed_q && !epoch_armed_q && valid_q && running_q);

  // a sync from another tile neither sets nor checks local time
  logic foreign_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      foreign_q <= 1'b0;
    end else begin
      foreign_q <= sync_rx_i.valid && sync_rx_i.src != MasterId;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) foreign_q |-> !set_time && !take_check);

  if (IsMaster) begin : g_master_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q && !fail_q);
  end else begin : g_receiver_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni) !sync_cmd_valid_q);
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

module ppn_regs_commit
  import ppn_pkg::*;
#(
    parameter ppn_pkg::ppn_cfg_t Cfg = ppn_pkg::PpnDefaultCfg
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // commit check in the setup phase, then the write on the tick it completes
    input  logic                          check_i,
    input  logic           [        31:0] check_cycle_i,
    input  logic                          commit_write_i,
    input  logic           [        31:0] commit_cycle_i,
    input  logic                          bank_sel_i,
    input  logic           [         1:0] bank_ready_i,
    output logic                          commit_accept_o,
    output logic                          commit_done_o,
    // fields carried on the broadcast
    input  logic           [   TickW-1:0] cycle_last0_i,
    input  logic           [   TickW-1:0] cycle_last1_i,
    input  logic           [MaxTiles-1:0] resync_i,
    input  logic           [MaxTiles-1:0] guard_clear_i,
    input  logic           [         3:0] guard_cut_cycles_i,
    input  logic           [        15:0] be_stall_limit_i,
    output ppn_ctl_t                      ctl_o,
    // tiles
    input  ppn_tile_stat_t                tile_stat_i       [MaxTiles],
    input  ppn_time_t                     tile_time_i       [MaxTiles],
    input  logic           [MaxTiles-1:0] tile_time_valid_i,
    // status
    output logic                          starting_o,
    output logic                          running_o,
    output logic                          active_bank_o,
    output logic                          pending_o,
    output logic           [        31:0] pending_cycle_o,
    output logic           [         1:0] bank_busy_o,
    output logic           [  CycleW-1:0] cycle_o,
    output logic           [   TickW-1:0] tick_o,
    output logic           [   TimeW-1:0] now_o,
    output logic           [   TimeW-1:0] epoch_o
);

  localparam int unsigned NumTiles = num_tiles(Cfg);
  localparam int unsigned SelW = $clog2(MaxTiles);
  localparam int unsigned CtlStages = CtlLatency;

  if (CtlStages < 2) begin : g_latency_check
    $error("ppn_regs_commit: the target cycle needs two broadcast stages");
  end

  typedef enum logic [1:0] {
    NetStopped,
    NetStarting,
    NetRunning
  } net_state_e;

  // time view, one register stage from the tiles
  logic              view_valid_q;
  logic              view_running_q;
  logic [ TickW-1:0] view_tick_q;
  logic [ TickW-1:0] view_last_q;
  logic [CycleW-1:0] view_cycle_q;
  logic [CycleW-1:0] view_cycle_next_q;
  logic [ TimeW-1:0] view_now_q;
  logic              view_running_d;
  logic [ TickW-1:0] view_tick_d;
  logic [ TickW-1:0] view_last_d;
  logic [CycleW-1:0] view_cycle_d;
  logic [  SelW-1:0] select;
  logic              select_valid;

  always_comb begin
    select       = '0;
    select_valid = 1'b0;
    for (int t = NumTiles - 1; t >= 0; t--) begin
      if (tile_time_valid_i[t]) begin
        select       = SelW'(t);
        select_valid = 1'b1;
      end
    end
  end

  assign view_running_d = tile_time_i[select].running;
  assign view_tick_d    = tile_time_i[select].tick;
  assign view_last_d    = tile_stat_i[select].bank ? ctl_o.cycle_last1 : ctl_o.cycle_last0;
  assign view_cycle_d   = tile_time_i[select].cycle;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      view_valid_q      <= 1'b0;
      view_running_q    <= 1'b0;
      view_tick_q       <= '0;
      view_last_q       <= '0;
      view_cycle_q      <= '0;
      view_cycle_next_q <= CycleW'(1);
      view_now_q        <= TimeW'(1);
    end else begin
      view_valid_q      <= select_valid;
      view_running_q    <= view_running_d;
      view_tick_q       <= view_tick_d;
      view_last_q       <= view_last_d;
      view_cycle_q      <= view_cycle_d;
      view_cycle_next_q <= view_cycle_d + 1'b1;
      view_now_q        <= tile_time_i[select].now + 1'b1;
    end
  end

  // step the one-tick-old view forward the way ppn_time does
  // (now and the next cycle are stepped ahead of their registers, so that no carry follows
  // the wrap compare or reaches an output)
  logic view_wrap;

  assign view_wrap = view_running_q && view_tick_q >= view_last_q;
  assign tick_o    = view_wrap ? '0 : view_tick_q + TickW'(view_running_q);
  assign cycle_o   = view_wrap ? view_cycle_next_q : view_cycle_q;
  assign now_o     = view_now_q;

  // state of the network
  net_state_e                state_q;
  logic                      active_bank_q;
  logic                      pending_q;
  logic                      pending_bank_q;
  logic       [        31:0] pending_cycle_q;
  logic       [NumTiles-1:0] tile_on_active;
  logic       [NumTiles-1:0] tile_on_pending;
  logic                      all_on_active;
  logic                      all_on_pending;

  always_comb begin
    for (int t = 0; t < NumTiles; t++) begin
      tile_on_active[t] = tile_stat_i[t].running && tile_stat_i[t].bank_valid
                       && tile_stat_i[t].bank == active_bank_q;
      tile_on_pending[t] = tile_stat_i[t].bank_valid && tile_stat_i[t].bank == pending_bank_q;
    end
  end

  assign all_on_active  = &tile_on_active;
  assign all_on_pending = &tile_on_pending;

  // commit margin against the cycle of the next tick, which is the access tick of a write
  // whose setup phase is now; PWDATA is stable from the setup phase, so only flags reach the
  // access tick
  logic        check_wrap;
  logic [31:0] check_base;
  /* verilator lint_off UNUSEDSIGNAL */
  // only the sign of the margin is used
  logic [31:0] check_margin;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        margin_ok_q;
  logic        behind_q;

  assign check_wrap   = view_running_d && view_tick_d >= view_last_d;
  assign check_base   = view_cycle_d[31:0] + 32'(check_wrap);

  // n - 2 - cycle, signed, so a target behind the count reads negative
  assign check_margin = check_cycle_i - 32'd2 - check_base;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      margin_ok_q <= 1'b0;
      behind_q    <= 1'b0;
    end else if (check_i) begin
      margin_ok_q <= select_valid && !check_margin[31];
      behind_q    <= check_cycle_i < check_base;
    end
  end

  // commit decision on the completion tick
  logic start_accept;
  logic switch_accept;
  logic start_done;
  logic switch_done;

  assign start_accept = commit_write_i && state_q == NetStopped && bank_ready_i[bank_sel_i];
  assign switch_accept = commit_write_i && state_q == NetRunning && !pending_q
                      && bank_sel_i != active_bank_q && bank_ready_i[bank_sel_i] && margin_ok_q;
  assign commit_accept_o = start_accept || switch_accept;

  assign start_done = state_q == NetStarting && all_on_active;
  assign switch_done = state_q == NetRunning && pending_q && all_on_pending;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= NetStopped;
      active_bank_q   <= 1'b0;
      pending_q       <= 1'b0;
      pending_bank_q  <= 1'b0;
      pending_cycle_q <= '0;
      commit_done_o   <= 1'b0;
    end else begin
      commit_done_o <= start_done || switch_done;
      unique case (state_q)
        NetStopped: begin
          if (start_accept) begin
            state_q       <= NetStarting;
            active_bank_q <= bank_sel_i;
          end
        end
        NetStarting: begin
          if (start_done) begin
            state_q <= NetRunning;
          end
        end
        NetRunning: begin
          if (switch_accept) begin
            pending_q       <= 1'b1;
            pending_bank_q  <= bank_sel_i;
            pending_cycle_q <= commit_cycle_i;
          end else if (switch_done) begin
            pending_q     <= 1'b0;
            active_bank_q <= pending_bank_q;
          end
        end
        default: begin
          state_q   <= NetStopped;
          pending_q <= 1'b0;
        end
      endcase
    end
  end

  assign starting_o = state_q == NetStarting;
  assign running_o = state_q == NetRunning;
  assign active_bank_o = active_bank_q;
  assign pending_o = pending_q;
  assign pending_cycle_o = pending_cycle_q;
  assign bank_busy_o[0]  = (state_q != NetStopped && active_bank_q == 1'b0)
                        || (pending_q && pending_bank_q == 1'b0);
  assign bank_busy_o[1]  = (state_q != NetStopped && active_bank_q == 1'b1)
                        || (pending_q && pending_bank_q == 1'b1);

  // epoch: the time master's now on the tick its cycle 0 begins
  logic master_running_q;
  logic [TimeW-1:0] epoch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      master_running_q <= 1'b0;
      epoch_q          <= '0;
    end else begin
      master_running_q <= tile_time_i[Cfg.time_master].running;
      if (state_q == NetStarting && tile_time_i[Cfg.time_master].running && !master_running_q) begin
        epoch_q <= tile_time_i[Cfg.time_master].now;
      end
    end
  end

  assign epoch_o = epoch_q;

  // broadcast stages; the first keeps the target's low word and a carry for the upper bits
  ppn_ctl_t ctl_q[CtlStages];
  logic carry_q;
  ppn_ctl_t ctl_first;

  always_comb begin
    ctl_first             = ctl_q[0];
    ctl_first.start       = start_accept;
    ctl_first.commit      = switch_accept;
    ctl_first.resync      = resync_i;
    ctl_first.guard_clear = guard_clear_i;
    if (commit_accept_o) begin
      ctl_first.bank         = bank_sel_i;
      ctl_first.commit_cycle = start_accept ? '0 : {cycle_o[CycleW-1:32], commit_cycle_i};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < CtlStages; s++) begin
        ctl_q[s]                  <= '0;
        // a cycle length of zero out of reset gives an all-ones last tick
        ctl_q[s].cycle_last0      <= '1;
        ctl_q[s].cycle_last1      <= '1;
        ctl_q[s].guard_cut_cycles <= 4'(Cfg.guard_cut_cycles);
        ctl_q[s].be_stall_limit   <= 16'(Cfg.be_stall_limit);
      end
      carry_q <= 1'b0;
    end else begin
      ctl_q[0] <= ctl_first;
      if (commit_accept_o) begin
        carry_q <= switch_accept && behind_q;
      end
      ctl_q[1] <= ctl_q[0];
      ctl_q[1].commit_cycle[CycleW-1:32] <= ctl_q[0].commit_cycle[CycleW-1:32] + (CycleW - 32)'(carry_q);
      // settings are registers already, so they join one stage later and keep the same latency
      ctl_q[1].cycle_last0 <= cycle_last0_i;
      ctl_q[1].cycle_last1 <= cycle_last1_i;
      ctl_q[1].guard_cut_cycles <= guard_cut_cycles_i;
      ctl_q[1].be_stall_limit <= be_stall_limit_i;
      for (int s = 2; s < CtlStages; s++) begin
        ctl_q[s] <= ctl_q[s-1];
      end
    end
  end

  assign ctl_o = ctl_q[CtlStages-1];

`ifndef SYNTHESIS
  logic [NumTiles-1:0] tile_bank;
  always_comb begin
    for (int t = 0; t < NumTiles; t++) begin
      tile_bank[t] = tile_stat_i[t].bank;
    end
  end

  a_commit_after_accept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctl_o.commit |-> $past(
      switch_accept, CtlStages
  ));
  a_accept_reaches_tiles :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      switch_accept, CtlStages
  ) |-> ctl_o.commit);
  a_start_after_accept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctl_o.start == $past(
      start_accept, CtlStages
  ));
  a_no_start_and_commit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(ctl_o.start && ctl_o.commit));
  a_bank_change_agreed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) running_o && $past(
      running_o
  ) && $changed(
      active_bank_q
  ) |-> $past(
      all_on_pending
  ) && tile_bank == {NumTiles{active_bank_q}});
  a_running_agreed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
      running_o
  ) |-> $past(
      all_on_active
  ));
  // the flags taken in the setup phase match the check on the access tick itself
  /* verilator lint_off UNUSEDSIGNAL */
  logic [31:0] access_margin;
  /* verilator lint_on UNUSEDSIGNAL */
  assign access_margin = commit_cycle_i - 32'd2 - cycle_o[31:0];
  a_margin_from_setup :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   commit_write_i |-> margin_ok_q == (view_valid_q && !access_margin[31])
                   && behind_q == (commit_cycle_i < cycle_o[31:0]));
  a_pending_only_running :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pending_q |-> state_q == NetRunning);
  a_state_used :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   state_q inside {NetStopped, NetStarting, NetRunning});
`endif

endmodule

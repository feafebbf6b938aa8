module ppn_sched_ctl
  import ppn_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */
    // fields for the time base, guardian and NI arrive on the same broadcast
    input  ppn_ctl_t              ctl_i,
    input  ppn_time_t             time_i,
    input  ppn_time_t             time_next_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                  decide_i,
    input  logic      [ModeW-1:0] decide_mode_i,
    input  logic                  decide_skip_i,
    input  logic                  overrun_i,
    input  logic                  fatal_i,
    output logic                  restart_o,
    output logic                  cycle_start_o,
    output logic                  fetch_bank_o,
    output logic      [TickW-1:0] cycle_last_o,
    output logic                  running_o,
    output logic                  active_o,
    output logic                  waiting_o,
    output logic                  bank_o,
    output logic                  bank_valid_o,
    output logic      [ModeW-1:0] mode_o,
    output logic                  tt_stopped_o,
    output logic                  overrun_o,
    output logic                  ecc_fatal_o,
    // the next tick's values, for the registered fire
    output logic                  cycle_start_ahead_o,
    output logic                  running_ahead_o,
    output logic                  late_ahead_o,
    output logic      [ModeW-1:0] mode_ahead_o,
    output logic                  tt_stopped_ahead_o
);

  logic              bank_valid_q;
  logic              bank_q;
  logic              running_q;
  logic              restart_q;
  logic [ ModeW-1:0] mode_q;
  logic [ ModeW-1:0] mode_next_q;
  logic              skip_q;
  logic              skip_next_q;
  logic              overrun_q;
  logic              fatal_q;
  logic              tt_stopped_q;
  logic              late_q;
  logic              cycle_zero;
  logic              first_start;
  logic              late_begin;
  logic              late_next;
  logic              cycle_start;

  // commit: capture, check against the cycle count, then watch for cycle n - 1
  logic              commit_in_q;
  logic              commit_in_bank_q;
  logic [CycleW-1:0] commit_in_cycle_q;
  logic              armed_q;
  logic              armed_bank_q;
  logic [CycleW-1:0] armed_cycle_m1_q;
  logic              switch_next_q;

  // the first boundary after a start is cycle 0, or a later one when a resync set the time of a
  // tile that missed its start-up sync; such a tile waits stopped until a decision lets it join
  assign cycle_zero  = time_i.cycle == '0;
  assign first_start = bank_valid_q && !running_q && time_i.running && time_i.boundary;
  assign late_begin  = first_start && !cycle_zero;
  assign cycle_start = (running_q && time_i.boundary) || first_start;
  assign late_next   = late_begin || (late_q && skip_next_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_valid_q <= 1'b0;
      bank_q       <= 1'b0;
      running_q    <= 1'b0;
      late_q       <= 1'b0;
      restart_q    <= 1'b0;
      mode_q       <= '0;
      mode_next_q  <= '0;
      skip_q       <= 1'b0;
      skip_next_q  <= 1'b0;
      overrun_q    <= 1'b0;
      fatal_q      <= 1'b0;
    end else begin
      restart_q <= ctl_i.start;
      if (ctl_i.start) begin
        bank_valid_q <= 1'b1;
        bank_q       <= ctl_i.bank;
        running_q    <= 1'b0;
        late_q       <= 1'b0;
        mode_q       <= '0;
        mode_next_q  <= '0;
        skip_q       <= 1'b0;
        skip_next_q  <= 1'b0;
        overrun_q    <= 1'b0;
        fatal_q      <= 1'b0;
      end else begin
        if (cycle_start) begin
          running_q   <= 1'b1;
          late_q      <= late_next;
          mode_q      <= mode_next_q;
          skip_q      <= skip_next_q || late_begin;
          skip_next_q <= late_next;
          if (switch_next_q) begin
            bank_q <= armed_bank_q;
          end
        end
        // branch walk results registered on the start tick belong to the abandoned run
        if (decide_i && !restart_q) begin
          mode_next_q <= decide_mode_i;
          skip_next_q <= decide_skip_i;
        end
        if (overrun_i && !restart_q) begin
          overrun_q <= 1'b1;
        end
        if (fatal_i && !restart_q) begin
          fatal_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_in_q       <= 1'b0;
      commit_in_bank_q  <= 1'b0;
      commit_in_cycle_q <= '0;
      armed_q           <= 1'b0;
      armed_bank_q      <= 1'b0;
      armed_cycle_m1_q  <= '0;
      switch_next_q     <= 1'b0;
    end else begin
      commit_in_q <= ctl_i.commit && !ctl_i.start;
      if (ctl_i.commit) begin
        commit_in_bank_q  <= ctl_i.bank;
        commit_in_cycle_q <= ctl_i.commit_cycle;
      end
      switch_next_q <= armed_q && time_i.cycle == armed_cycle_m1_q;
      if (ctl_i.start) begin
        armed_q       <= 1'b0;
        switch_next_q <= 1'b0;
      end else if (commit_in_q && running_o && time_i.cycle < commit_in_cycle_q) begin
        armed_q          <= 1'b1;
        armed_bank_q     <= commit_in_bank_q;
        armed_cycle_m1_q <= commit_in_cycle_q - 1'b1;
      end else if (cycle_start && switch_next_q) begin
        armed_q       <= 1'b0;
        switch_next_q <= 1'b0;
      end
    end
  end

  // new bank and mode are visible on the boundary tick itself
  assign restart_o     = restart_q;
  assign cycle_start_o = cycle_start;
  assign fetch_bank_o  = switch_next_q ? armed_bank_q : bank_q;
  assign bank_o        = (cycle_start && switch_next_q) ? armed_bank_q : bank_q;
  assign mode_o        = cycle_start ? mode_next_q : mode_q;
  assign cycle_last_o  = bank_o ? ctl_i.cycle_last1 : ctl_i.cycle_last0;
  assign running_o     = running_q && !late_q;
  assign active_o      = running_q || cycle_start;
  assign waiting_o     = late_q || late_begin;
  assign bank_valid_o  = bank_valid_q;
  assign overrun_o     = overrun_q;
  assign ecc_fatal_o   = fatal_q;
  assign tt_stopped_o  = tt_stopped_q;

  // the registers above one tick ahead, with the time base's next tick
  logic             decide_take;
  logic             running_ahead;
  logic             cycle_start_ahead;
  logic             late_begin_ahead;
  logic             late_ahead;
  logic [ModeW-1:0] mode_ahead;
  logic [ModeW-1:0] mode_next_ahead;
  logic             skip_ahead;
  logic             skip_next_ahead;
  logic             overrun_ahead;
  logic             fatal_ahead;

  assign decide_take = decide_i && !restart_q;

  always_comb begin
    running_ahead   = running_q || cycle_start;
    mode_ahead      = cycle_start ? mode_next_q : mode_q;
    mode_next_ahead = decide_take ? decide_mode_i : mode_next_q;
    skip_ahead      = cycle_start ? skip_next_q || late_begin : skip_q;
    skip_next_ahead = decide_take ? decide_skip_i : (cycle_start ? late_next : skip_next_q);
    late_ahead      = cycle_start ? late_next : late_q;
    overrun_ahead   = overrun_q || (overrun_i && !restart_q);
    fatal_ahead     = fatal_q || (fatal_i && !restart_q);
    if (ctl_i.start) begin
      running_ahead   = 1'b0;
      mode_ahead      = '0;
      mode_next_ahead = '0;
      skip_ahead      = 1'b0;
      skip_next_ahead = 1'b0;
      late_ahead      = 1'b0;
      overrun_ahead   = 1'b0;
      fatal_ahead     = 1'b0;
    end
  end

  assign cycle_start_ahead = !ctl_i.start && time_next_i.boundary
                          && (running_ahead || (bank_valid_q && time_next_i.running));
  assign late_begin_ahead = cycle_start_ahead && !running_ahead && time_next_i.cycle != '0;

  // a waiting tile fires nothing, decision slots and power entries included
  assign cycle_start_ahead_o = cycle_start_ahead;
  assign running_ahead_o = running_ahead;
  assign late_ahead_o        = cycle_start_ahead ? late_begin_ahead || (late_ahead && skip_next_ahead)
                                                 : late_ahead;
  assign mode_ahead_o = cycle_start_ahead ? mode_next_ahead : mode_ahead;
  assign tt_stopped_ahead_o  = overrun_ahead || fatal_ahead
                            || (cycle_start_ahead ? skip_next_ahead || late_begin_ahead
                                                  : skip_ahead);

  // the stop status gates the injector, so it comes from a register that is loaded a tick ahead
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tt_stopped_q <= 1'b0;
    end else begin
      tt_stopped_q <= tt_stopped_ahead_o;
    end
  end

`ifndef SYNTHESIS
  // copies of the values ahead, checked on the tick they were meant for
  logic             ahead_valid_q;
  logic             cycle_start_ahead_q;
  logic             running_ahead_q;
  logic [ModeW-1:0] mode_ahead_q;
  logic             late_ahead_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ahead_valid_q       <= 1'b0;
      cycle_start_ahead_q <= 1'b0;
      running_ahead_q     <= 1'b0;
      mode_ahead_q        <= '0;
      late_ahead_q        <= 1'b0;
    end else begin
      ahead_valid_q       <= 1'b1;
      cycle_start_ahead_q <= cycle_start_ahead_o;
      running_ahead_q     <= running_ahead_o;
      mode_ahead_q        <= mode_ahead_o;
      late_ahead_q        <= late_ahead_o;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) ahead_valid_q |->
                   cycle_start == cycle_start_ahead_q && running_q == running_ahead_q
                   && mode_o == mode_ahead_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   tt_stopped_q == (overrun_q || fatal_q
                                    || (cycle_start ? skip_next_q || late_begin : skip_q)));
  assert property (@(posedge clk_i) disable iff (!rst_ni) bank_valid_o && !$past(
      ctl_i.start
  ) && $changed(
      bank_o
  ) |-> time_i.boundary);
  assert property (@(posedge clk_i) disable iff (!rst_ni) bank_valid_o && !$past(
      ctl_i.start
  ) && $changed(
      mode_o
  ) |-> time_i.boundary);
  assert property (@(posedge clk_i) disable iff (!rst_ni) running_o |-> bank_valid_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(ctl_i.start && ctl_i.commit));
  assert property (@(posedge clk_i) disable iff (!rst_ni) switch_next_q |-> armed_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni) cycle_start |-> time_i.tick == '0);
  // a waiting tile is stopped, started, never armed for a commit and leaves only on a boundary
  assert property (@(posedge clk_i) disable iff (!rst_ni) late_q |-> running_q && skip_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni) late_q && !cycle_start |-> tt_stopped_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni) late_q |-> !armed_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni) $fell(
      late_q
  ) && !$past(
      ctl_i.start
  ) |-> $past(
      cycle_start
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) late_begin |-> !running_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) ahead_valid_q |->
                   late_ahead_q == (cycle_start ? late_next : late_q));
`endif

endmodule

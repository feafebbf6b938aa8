module ppn_sched_branch
  import ppn_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        restart_i,
    input  logic                        cycle_start_i,
    input  logic                        active_i,
    input  logic                        waiting_i,
    input  logic                        stopped_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // only the tick is read
    input  ppn_time_t                   time_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [      TickW-1:0] cycle_last_i,
    input  logic      [      ModeW-1:0] mode_i,
    input  logic                        bank_i,
    input  logic                        fetch_bank_i,
    input  logic      [       CtxW-1:0] context_i,
    input  logic                        decision_ok_i,
    input  logic                        decision_heard_i,
    input  logic      [      ModeW-1:0] decision_mode_i,
    output logic                        req_o,
    output logic                        req_urgent_o,
    output logic      [  BankAddrW-1:0] addr_o,
    input  logic                        gnt_i,
    input  logic                        rsp_valid_i,
    input  logic      [     EntryW-1:0] rsp_data_i,
    input  logic                        rsp_fatal_i,
    output logic                        decide_o,
    output logic      [      ModeW-1:0] decide_mode_o,
    output logic                        decide_skip_o,
    output logic                        list_start_o,
    output logic      [       PtrW-1:0] list_root_o,
    output logic      [PortNumSync-1:0] list_pairs_o,
    output logic                        list_bank_o,
    output logic                        branch_now_o,
    output logic      [      TickW-1:0] branch_instant_o,
    output logic                        agreed_o,
    output logic                        overrun_o,
    output logic                        fatal_o
);

  typedef enum logic [3:0] {
    BrIdle,
    BrHeaderReq,
    BrHeaderWait,
    BrFirstReq,
    BrFirstWait,
    BrArmed,
    BrNextReq,
    BrNextWait,
    BrJoinReq,
    BrJoinWait
  } br_state_e;

  br_state_e                           state_q;
  br_state_e                           state_d;
  logic                                pending_q;
  logic                                drop_q;
  logic              [      ModeW-1:0] fetch_mode_q;
  logic                                fetch_bank_q;
  logic              [       PtrW-1:0] ptr_q;
  logic              [       PtrW-1:0] ptr_d;
  logic                                chain_next_q;
  logic                                join_q;
  logic              [      ModeW-1:0] join_mode_q;
  ppn_branch_entry_t                   first_q;
  logic              [       CtxW-1:0] context_q;
  logic              [      TickW-1:0] margin_tick_q;

  /* verilator lint_off UNUSEDSIGNAL */
  // the RX root and marking belong to the monitor, and spare bits are ignored
  ppn_header_entry_t                   rsp_header;
  /* verilator lint_on UNUSEDSIGNAL */
  ppn_branch_entry_t                   rsp_branch;
  logic                                rsp_use;
  logic                                rsp_branch_ok;
  logic                                current;
  logic                                watch;
  logic                                first_due;
  logic                                first_past;
  logic                                late_start;
  logic                                open_cycle;
  logic                                past_margin;
  logic                                join_go;
  logic                                hold_go;
  logic                                force_eval;

  // the tick on which context and decision_ok are sampled
  logic                                sample_armed;
  logic                                sample_join;
  logic                                sample;

  // chain evaluation, on the first entry or on a fetched entry
  logic                                eval;
  /* verilator lint_off UNUSEDSIGNAL */
  // only the first entry of a chain uses its instant
  ppn_branch_entry_t                   eval_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic              [       CtxW-1:0] eval_context;
  logic                                taken;
  logic                                chain_end;
  logic                                keep;
  logic                                join_fail;

  logic                                decide_d;
  logic              [      ModeW-1:0] decide_mode_d;
  logic                                decide_skip_d;
  logic                                list_start_d;
  logic              [       PtrW-1:0] list_root_d;
  logic              [PortNumSync-1:0] list_pairs_d;
  logic                                overrun_d;
  logic                                fatal_d;
  logic                                branch_now_q;
  logic                                branch_now_d;
  logic                                fetch_new;
  // the running mode takes its branch by agreement; a mode without decision slots never waits for one
  logic                                agreed_q;
  logic                                agreed_next_q;
  logic                                agreed;
  logic              [      ModeW-1:0] fetch_mode_d;

  assign rsp_header = ppn_header_entry_t'(rsp_data_i);
  assign rsp_branch = ppn_branch_entry_t'(rsp_data_i);
  assign rsp_use = rsp_valid_i && !drop_q;
  assign rsp_branch_ok = rsp_use && !rsp_fatal_i && rsp_branch.kind == EntryBranch;

  // a tile waiting after a late start has no mode of its own and needs a decision in any mode
  assign agreed = agreed_q || waiting_i;

  // first entry waits for its own cycle and instant; a stopped tile ignores its own chain
  assign current = !chain_next_q || cycle_start_i;
  assign watch = join_q || (!waiting_i && (!stopped_i || !agreed_q));
  assign first_due  = state_q == BrArmed && current && watch
                   && {1'b0, time_i.tick} + 1'b1 == {1'b0, first_q.instant};
  assign first_past = state_q == BrArmed && current && watch && first_q.instant <= time_i.tick;

  // the next mode's header must be read by the boundary; its first chain entry may still be on
  // its way, and counts as late only when it arrives after its instant
  assign late_start = cycle_start_i && (chain_next_q ? state_q == BrHeaderReq
                                                       || state_q == BrHeaderWait
                                                     : state_q != BrIdle);

  // no decision for the next cycle has been taken yet in this one
  assign open_cycle = active_i && !chain_next_q && !cycle_start_i;

  // latest legal branch instant: BranchMargin ticks before the cycle end
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      margin_tick_q <= '0;
    end else begin
      margin_tick_q <= cycle_last_i - TickW'(BranchMargin - 1);
    end
  end

  assign past_margin = time_i.tick >= margin_tick_q;

  // rejoin: a stopped tile that hears a decision reads that mode's header in the running bank
  assign join_go = open_cycle && stopped_i && decision_heard_i && !join_q && !pending_q
                && (state_q == BrArmed || state_q == BrIdle) && time_i.tick <= margin_tick_q;

  // no usable decision by the margin tick: keep the mode and prepare its lists
  assign hold_go = open_cycle && past_margin && !join_go
                && (state_q == BrIdle || (state_q == BrArmed && !watch));

  // a branch instant beyond the margin tick breaks source rule 4 and is taken there
  assign force_eval = open_cycle && past_margin && state_q == BrArmed && watch && !branch_now_q;

  // a restart abandons a chain due on its first tick
  assign sample_armed = active_i && state_q == BrArmed && watch && (branch_now_q || force_eval);
  assign sample_join = active_i && state_q == BrFirstWait && join_q && rsp_branch_ok
                    && rsp_branch.instant <= time_i.tick;
  assign sample = sample_armed || sample_join;

  always_comb begin
    eval         = 1'b0;
    eval_entry   = first_q;
    eval_context = context_q;
    if (sample) begin
      eval         = decision_ok_i || !agreed;
      eval_entry   = sample_join ? rsp_branch : first_q;
      eval_context = agreed ? context_i : '0;
    end else if (state_q == BrNextWait && rsp_branch_ok) begin
      eval       = 1'b1;
      eval_entry = rsp_branch;
    end
  end

  // the last entry of a chain has mask zero
  assign taken     = (eval_context & eval_entry.mask) == eval_entry.match || eval_entry.mask == '0;
  assign chain_end = eval_entry.next == PtrNull || eval_entry.next < PtrW'(FirstListEntry);

  always_comb begin
    state_d       = state_q;
    ptr_d         = ptr_q;
    decide_d      = 1'b0;
    decide_mode_d = mode_i;
    decide_skip_d = 1'b0;
    list_start_d  = 1'b0;
    list_root_d   = PtrNull;
    list_pairs_d  = '0;
    overrun_d     = (first_past && !branch_now_q && !join_q) || force_eval;
    fatal_d       = 1'b0;
    fetch_new     = 1'b0;
    fetch_mode_d  = mode_i;
    join_fail     = 1'b0;

    unique case (state_q)
      BrIdle: begin
      end
      BrHeaderReq: begin
        if (gnt_i) begin
          state_d = BrHeaderWait;
        end
      end
      BrHeaderWait: begin
        if (rsp_use) begin
          list_start_d = 1'b1;
          state_d      = BrIdle;
          if (rsp_fatal_i) begin
            fatal_d = 1'b1;
          end else if (!rsp_header.valid) begin
            overrun_d = 1'b1;
          end else begin
            // a root into the headers ends its own list, the other still runs
            if (rsp_header.tx_root != PtrNull && rsp_header.tx_root < PtrW'(FirstListEntry)) begin
              overrun_d = 1'b1;
            end else begin
              list_root_d  = rsp_header.tx_root;
              list_pairs_d = rsp_header.tx_pairs;
            end
            if (rsp_header.branch_root < PtrW'(FirstListEntry)) begin
              overrun_d = 1'b1;
            end else begin
              ptr_d   = rsp_header.branch_root;
              state_d = BrFirstReq;
            end
          end
        end
      end
      BrFirstReq: begin
        if (gnt_i) begin
          state_d = BrFirstWait;
        end
      end
      BrFirstWait: begin
        if (rsp_use) begin
          if (rsp_fatal_i) begin
            fatal_d   = 1'b1;
            state_d   = BrIdle;
            join_fail = join_q;
          end else if (rsp_branch.kind != EntryBranch) begin
            overrun_d = 1'b1;
            state_d   = BrIdle;
            join_fail = join_q;
          end else begin
            state_d = BrArmed;
          end
        end
      end
      BrArmed: begin
      end
      BrNextReq: begin
        if (gnt_i) begin
          state_d = BrNextWait;
        end
      end
      BrNextWait: begin
        if (rsp_use && (rsp_fatal_i || rsp_branch.kind != EntryBranch)) begin
          fatal_d   = rsp_fatal_i;
          overrun_d = !rsp_fatal_i;
          decide_d  = 1'b1;
          fetch_new = 1'b1;
        end
      end
      BrJoinReq: begin
        if (gnt_i) begin
          state_d = BrJoinWait;
        end
      end
      BrJoinWait: begin
        if (rsp_use) begin
          if (rsp_fatal_i) begin
            fatal_d   = 1'b1;
            join_fail = 1'b1;
          end else if (!rsp_header.valid || rsp_header.branch_root < PtrW'(FirstListEntry)) begin
            overrun_d = 1'b1;
            join_fail = 1'b1;
          end else begin
            ptr_d   = rsp_header.branch_root;
            state_d = BrFirstReq;
          end
        end
      end
      default: begin
        state_d = BrIdle;
      end
    endcase

    // a taken entry names the next mode, an exhausted chain keeps the mode
    if (eval) begin
      if (taken) begin
        decide_d      = 1'b1;
        decide_mode_d = eval_entry.target;
        fetch_new     = 1'b1;
        fetch_mode_d  = eval_entry.target;
      end else if (chain_end) begin
        decide_d  = 1'b1;
        overrun_d = 1'b1;
        fetch_new = 1'b1;
      end else begin
        ptr_d   = eval_entry.next;
        state_d = BrNextReq;
      end
    end

    // no decision applied: the mode is kept and the next cycle sends no TT message
    keep = (sample && agreed && !decision_ok_i) || hold_go || join_fail;
    if (keep) begin
      decide_d      = 1'b1;
      decide_skip_d = 1'b1;
      fetch_new     = 1'b1;
    end

    if (join_go) begin
      state_d = gnt_i ? BrJoinWait : BrJoinReq;
    end
    if (fetch_new) begin
      state_d = BrHeaderReq;
    end
  end

  // a first entry due on the next tick is taken from the response directly
  always_comb begin
    branch_now_d = 1'b0;
    if (state_d == BrArmed) begin
      if (state_q == BrFirstWait) begin
        branch_now_d = join_q && {1'b0, time_i.tick} + 1'b1 == {1'b0, rsp_branch.instant};
      end else begin
        branch_now_d = first_due || (first_past && !branch_now_q);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= BrIdle;
      pending_q     <= 1'b0;
      drop_q        <= 1'b0;
      fetch_mode_q  <= '0;
      fetch_bank_q  <= 1'b0;
      ptr_q         <= '0;
      chain_next_q  <= 1'b0;
      join_q        <= 1'b0;
      join_mode_q   <= '0;
      first_q       <= '0;
      context_q     <= '0;
      agreed_q      <= 1'b0;
      agreed_next_q <= 1'b0;
      branch_now_q  <= 1'b0;
      decide_o      <= 1'b0;
      decide_mode_o <= '0;
      decide_skip_o <= 1'b0;
      list_start_o  <= 1'b0;
      list_root_o   <= '0;
      list_pairs_o  <= '0;
      list_bank_o   <= 1'b0;
      overrun_o     <= 1'b0;
      fatal_o       <= 1'b0;
    end else begin
      if (gnt_i) begin
        pending_q <= 1'b1;
      end else if (rsp_valid_i) begin
        pending_q <= 1'b0;
      end
      if (rsp_valid_i) begin
        drop_q <= 1'b0;
      end
      if (restart_i) begin
        state_q      <= BrHeaderReq;
        fetch_mode_q <= '0;
        fetch_bank_q <= fetch_bank_i;
        chain_next_q <= 1'b1;
        join_q       <= 1'b0;
        branch_now_q <= 1'b0;
        drop_q       <= gnt_i || (pending_q && !rsp_valid_i);
        decide_o     <= 1'b0;
        list_start_o <= 1'b0;
        overrun_o    <= 1'b0;
        fatal_o      <= 1'b0;
      end else begin
        state_q       <= state_d;
        ptr_q         <= ptr_d;
        branch_now_q  <= branch_now_d;
        decide_o      <= decide_d;
        decide_mode_o <= decide_mode_d;
        decide_skip_o <= decide_skip_d;
        list_start_o  <= list_start_d;
        list_root_o   <= list_root_d;
        list_pairs_o  <= list_pairs_d;
        list_bank_o   <= fetch_bank_q;
        overrun_o     <= overrun_d || late_start;
        fatal_o       <= fatal_d;
        if (cycle_start_i) begin
          chain_next_q <= 1'b0;
        end
        if (join_go) begin
          join_q      <= 1'b1;
          join_mode_q <= decision_mode_i;
        end
        if (fetch_new) begin
          fetch_mode_q <= fetch_mode_d;
          fetch_bank_q <= fetch_bank_i;
          chain_next_q <= 1'b1;
          join_q       <= 1'b0;
        end
        if (state_q == BrFirstWait && rsp_use) begin
          first_q <= rsp_branch;
        end
        if (sample) begin
          context_q <= agreed ? context_i : '0;
        end
        if (state_q == BrHeaderWait && rsp_use) begin
          agreed_next_q <= rsp_header.agreed;
        end
        if (cycle_start_i) begin
          agreed_q <= agreed_next_q;
        end
      end
    end
  end

  // the chain being joined is read from the running bank, the next cycle's from the fetch bank
  always_comb begin
    req_o        = 1'b0;
    req_urgent_o = 1'b1;
    addr_o       = {fetch_bank_q, PtrW'(fetch_mode_q)};
    unique case (state_q)
      // a restart can leave the abandoned read in flight, so wait for its response
      BrHeaderReq: begin
        req_o = !pending_q;
      end
      BrFirstReq: begin
        req_o        = 1'b1;
        req_urgent_o = join_q;
        addr_o       = {join_q ? bank_i : fetch_bank_q, ptr_q};
      end
      BrNextReq: begin
        req_o  = 1'b1;
        addr_o = {bank_i, ptr_q};
      end
      BrJoinReq: begin
        req_o  = 1'b1;
        addr_o = {bank_i, PtrW'(join_mode_q)};
      end
      BrIdle, BrArmed: begin
        req_o  = join_go;
        addr_o = {bank_i, PtrW'(decision_mode_i)};
      end
      default: begin
      end
    endcase
  end

  assign branch_now_o = sample;
  assign branch_instant_o = state_q == BrFirstWait ? rsp_branch.instant : first_q.instant;
  assign agreed_o = agreed_q;

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) gnt_i |-> req_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_o |-> !pending_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_i |-> pending_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(decide_o && list_start_o));
  assert property (@(posedge clk_i) disable iff (!rst_ni) list_pairs_o != '0 |-> list_start_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) branch_now_q |-> state_q == BrArmed);
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({join_go, hold_go, sample}));
  assert property (@(posedge clk_i) disable iff (!rst_ni) join_q |-> state_q != BrHeaderWait);
  assert property (@(posedge clk_i) disable iff (!rst_ni) sample |-> active_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   join_go |-> stopped_i && decision_heard_i);
  // a waiting tile decides by a heard decision only, and otherwise stays out
  assert property (@(posedge clk_i) disable iff (!rst_ni) waiting_i && sample |-> join_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   waiting_i && eval && sample |-> decision_ok_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   waiting_i && decide_d && !join_q && !sample && state_q != BrNextWait
                   |-> decide_skip_d);
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q inside {
      BrIdle, BrHeaderReq, BrHeaderWait, BrFirstReq, BrFirstWait,
      BrArmed, BrNextReq, BrNextWait, BrJoinReq, BrJoinWait
  });
`endif

endmodule

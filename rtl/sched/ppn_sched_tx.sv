module ppn_sched_tx
  import ppn_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           flush_i,
    input  logic                           list_start_i,
    input  logic         [       PtrW-1:0] list_root_i,
    input  logic                           list_bank_i,
    input  logic         [PortNumSync-1:0] list_pairs_i,
    input  logic                           hold_i,
    input  logic                           cycle_start_i,
    input  logic                           cycle_start_ahead_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // now is not read, and of the next time only the cycle
    input  ppn_time_t                      time_i,
    input  ppn_time_t                      time_next_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [      ModeW-1:0] mode_i,
    input  logic         [      ModeW-1:0] mode_ahead_i,
    output logic                           req_o,
    output logic                           req_fast_o,
    output logic         [  BankAddrW-1:0] addr_o,
    input  logic                           gnt_i,
    input  logic                           rsp_valid_i,
    input  logic         [     EntryW-1:0] rsp_data_i,
    input  logic                           rsp_fatal_i,
    // fires of the next tick
    output ppn_inj_cmd_t                   inj_cmd_ahead_o,
    output logic                           power_valid_ahead_o,
    output logic         [            1:0] power_op_ahead_o,
    output logic         [            3:0] power_level_ahead_o,
    output logic                           overrun_o,
    output logic                           fatal_o
);

  // head slot plus two prefetched entries
  localparam int unsigned Slots = 3;
  localparam int unsigned CountW = $clog2(Slots + 1);
  localparam int unsigned PairIdxW = $clog2(PortNumSync);

  ppn_msg_entry_t                     slot_q          [Slots];
  ppn_msg_entry_t                     slot_d          [Slots];
  logic             [     CountW-1:0] count_q;
  logic             [     CountW-1:0] count_d;
  logic                               list_next_q;
  logic                               list_bank_q;
  logic             [       PtrW-1:0] ptr_q;
  logic                               ptr_valid_q;
  logic                               pending_q;
  logic                               drop_q;

  // next list held back while a stopped tile still hands on the running one
  logic                               defer_q;
  logic             [       PtrW-1:0] defer_root_q;
  logic                               defer_bank_q;
  logic                               drained;
  logic                               defer;
  logic                               defer_go;
  logic                               start;
  logic             [       PtrW-1:0] start_root;
  logic                               start_bank;

  // replication marking of the list, and a copy A waiting for its copy B
  logic             [PortNumSync-1:0] pairs_q;
  logic                               pair_open_q;
  logic                               ahead_paired;
  logic                               ahead_copy;

  ppn_msg_entry_t                     head;
  ppn_msg_entry_t                     rsp_entry;
  logic                               head_valid;
  logic                               current;
  logic                               zero_fire_q;
  logic                               zero_next;
  logic                               due;
  logic                               past;
  logic                               pop;
  logic                               rsp_use;
  logic                               rsp_kind_ok;
  logic                               rsp_next_bad;
  logic                               push;
  logic                               overrun_d;
  logic                               leftover;
  logic                               fast_req;

  // fire of the next tick
  logic                               fire_ahead;
  logic                               zero_fire_ahead;
  ppn_msg_entry_t                     ahead_entry;
  /* verilator lint_off UNUSEDSIGNAL */
  // power view of an entry, only op and level are read
  ppn_power_entry_t                   ahead_power;
  /* verilator lint_on UNUSEDSIGNAL */

  assign head = slot_q[0];
  assign head_valid = count_q != '0;
  assign rsp_entry = ppn_msg_entry_t'(rsp_data_i);

  // fire decision, one tick before the instant; an entry at tick 0 of the next cycle has its
  // zero fire registered on the tick before the boundary, from the time base's next tick
  assign current = !list_next_q || cycle_start_i;
  assign due       = head_valid && current && !zero_fire_q
                  && {1'b0, time_i.tick} + 1'b1 == {1'b0, head.instant};
  assign past = head_valid && current && !zero_fire_q && head.instant <= time_i.tick;
  assign pop = zero_fire_q || due || past;

  // an entry at instant 1 behind one at instant 0 is due while the head fires
  assign zero_next = zero_fire_q && count_q >= CountW'(2) && slot_q[1].instant == TickW'(1);

  // list read, one entry in flight; the next one is asked for on the response tick itself, from
  // the decoded pointer, so that the walker keeps pace with entries two ticks apart
  assign fast_req = push && !flush_i && !start && rsp_entry.next != PtrNull && !rsp_next_bad
                 && count_q < CountW'(Slots - 1);
  assign req_o = fast_req || (ptr_valid_q && !pending_q && count_q < CountW'(Slots));
  assign addr_o = {list_bank_q, fast_req ? rsp_entry.next : ptr_q};
  assign req_fast_o = fast_req;

  assign rsp_use = rsp_valid_i && !drop_q;
  assign rsp_kind_ok = rsp_entry.kind == EntryTx || rsp_entry.kind == EntryPower;
  assign rsp_next_bad = rsp_entry.next != PtrNull && rsp_entry.next < PtrW'(FirstListEntry);
  assign push = rsp_use && !rsp_fatal_i && rsp_kind_ok;
  assign leftover = !list_next_q && (head_valid || ptr_valid_q);

  // a stopped tile keeps handing on power entries until its list runs out
  assign drained = count_q == '0 && !ptr_valid_q && !pending_q;
  assign defer = list_start_i && hold_i && leftover;
  assign defer_go = defer_q && (drained || cycle_start_i);
  assign start = (list_start_i && !defer) || defer_go;
  assign start_root = defer_go ? defer_root_q : list_root_i;
  assign start_bank = defer_go ? defer_bank_q : list_bank_i;

  always_comb begin
    slot_d  = slot_q;
    count_d = count_q;
    if (zero_next) begin
      for (int unsigned i = 0; i + 2 < Slots; i++) begin
        slot_d[i] = slot_q[i+2];
      end
      count_d = count_q - CountW'(2);
    end else if (pop) begin
      for (int unsigned i = 0; i + 1 < Slots; i++) begin
        slot_d[i] = slot_q[i+1];
      end
      count_d = count_q - 1'b1;
    end
    if (push) begin
      slot_d[count_d] = rsp_entry;
      count_d         = count_d + 1'b1;
    end
  end

  assign overrun_d = past || (rsp_use && !rsp_fatal_i && (!rsp_kind_ok || rsp_next_bad))
                  || (start && leftover);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q     <= '0;
      list_next_q <= 1'b0;
      list_bank_q <= 1'b0;
      ptr_q       <= '0;
      ptr_valid_q <= 1'b0;
      pending_q   <= 1'b0;
      drop_q      <= 1'b0;
      overrun_o   <= 1'b0;
      fatal_o     <= 1'b0;
    end else begin
      overrun_o <= overrun_d && !flush_i;
      fatal_o   <= rsp_use && rsp_fatal_i && !flush_i && !start;
      if (gnt_i) begin
        pending_q <= 1'b1;
      end else if (rsp_valid_i) begin
        pending_q <= 1'b0;
      end
      if (rsp_valid_i) begin
        drop_q <= 1'b0;
      end
      if (flush_i || start) begin
        count_q     <= '0;
        list_next_q <= start && !(defer_go && cycle_start_i);
        list_bank_q <= start_bank;
        ptr_q       <= start_root;
        ptr_valid_q <= !flush_i && start && start_root != PtrNull;
        drop_q      <= gnt_i || (pending_q && !rsp_valid_i);
      end else begin
        count_q <= count_d;
        if (cycle_start_i) begin
          list_next_q <= 1'b0;
        end
        if (rsp_use) begin
          ptr_q       <= rsp_entry.next;
          ptr_valid_q <= push && rsp_entry.next != PtrNull && !rsp_next_bad;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    slot_q <= slot_d;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      defer_q      <= 1'b0;
      defer_root_q <= '0;
      defer_bank_q <= 1'b0;
    end else if (flush_i || defer_go) begin
      defer_q <= 1'b0;
    end else if (defer) begin
      defer_q      <= 1'b1;
      defer_root_q <= list_root_i;
      defer_bank_q <= list_bank_i;
    end
  end

  // A deferred list takes its marking at once, because the running list it waits for belongs to a
  // stopped tile, whose TX fires are not sent.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pairs_q <= '0;
    end else if (list_start_i) begin
      pairs_q <= list_pairs_i;
    end
  end

  // the head of the next tick at instant 0 of a list that starts with that tick
  assign zero_fire_ahead = !flush_i && !start && count_d != '0 && list_next_q && !cycle_start_i
                        && cycle_start_ahead_i && slot_d[0].instant == '0;
  assign fire_ahead = (due || zero_next) && !flush_i && !start;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      zero_fire_q <= 1'b0;
    end else begin
      zero_fire_q <= zero_fire_ahead;
    end
  end

  // outputs
  always_comb begin
    if (zero_fire_ahead) begin
      ahead_entry = slot_d[0];
    end else if (zero_next) begin
      ahead_entry = slot_q[1];
    end else begin
      ahead_entry = head;
    end
  end

  assign ahead_power = ppn_power_entry_t'(ahead_entry);

  // Copy A opens a pair, and the next TX fire closes it. Power entries leave it open. The mark of
  // each candidate entry is looked up before the entry is chosen, so that the lookup runs beside
  // the instant compare instead of behind it.
  /* verilator lint_off UNUSEDSIGNAL */
  // only kind and port are read
  function automatic logic marked(ppn_msg_entry_t entry);
    return entry.kind == EntryTx && entry.port < PortNumSync && pairs_q[entry.port[PairIdxW-1:0]];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    if (zero_fire_ahead) begin
      ahead_paired = marked(slot_d[0]);
    end else if (zero_next) begin
      ahead_paired = marked(slot_q[1]);
    end else begin
      ahead_paired = marked(head);
    end
  end

  assign ahead_copy = pair_open_q && ahead_paired;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_open_q <= 1'b0;
    end else if (flush_i || start) begin
      pair_open_q <= 1'b0;
    end else if (inj_cmd_ahead_o.valid) begin
      pair_open_q <= ahead_paired && !ahead_copy;
    end else if (cycle_start_ahead_i) begin
      pair_open_q <= 1'b0;
    end
  end

  always_comb begin
    inj_cmd_ahead_o = '0;
    inj_cmd_ahead_o.valid = (zero_fire_ahead || fire_ahead) && ahead_entry.kind == EntryTx;
    inj_cmd_ahead_o.dst = ahead_entry.tile;
    inj_cmd_ahead_o.port = ahead_entry.port;
    inj_cmd_ahead_o.route = ahead_entry.route;
    inj_cmd_ahead_o.words_m1 = ahead_entry.words_m1;
    inj_cmd_ahead_o.mode = zero_fire_ahead ? mode_ahead_i : mode_i;
    inj_cmd_ahead_o.seq = zero_fire_ahead ? time_next_i.cycle[SeqW-1:0] : time_i.cycle[SeqW-1:0];
    inj_cmd_ahead_o.paired = ahead_paired;
    inj_cmd_ahead_o.copy = ahead_copy;
  end

  assign power_valid_ahead_o = (zero_fire_ahead || fire_ahead) && ahead_entry.kind == EntryPower;
  assign power_op_ahead_o    = ahead_power.op;
  assign power_level_ahead_o = ahead_power.level;

`ifndef SYNTHESIS
  // a fire handed on one tick ahead lands on its instant
  logic             ahead_fired_q;
  logic [TickW-1:0] ahead_instant_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ahead_fired_q   <= 1'b0;
      ahead_instant_q <= '0;
    end else begin
      ahead_fired_q   <= inj_cmd_ahead_o.valid || power_valid_ahead_o;
      ahead_instant_q <= ahead_entry.instant;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ahead_fired_q |-> time_i.tick == ahead_instant_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   zero_fire_q == (head_valid && list_next_q && cycle_start_i && head.instant == '0));
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(zero_fire_ahead && fire_ahead));
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_q) <= Slots);
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> !pop || count_q != '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> pop || count_q != CountW'(Slots));
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_o |-> !pending_q || fast_req);
  assert property (@(posedge clk_i) disable iff (!rst_ni) fast_req |-> rsp_valid_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_i |-> pending_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni) gnt_i |-> req_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({zero_fire_q, due, past}));
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(list_start_i && defer_q));
  assert property (@(posedge clk_i) disable iff (!rst_ni) defer_q |-> !list_next_q);
  // a pair never reaches across a cycle boundary, except from a copy A fired on instant 0
  assert property (@(posedge clk_i) disable iff (!rst_ni) cycle_start_i && pair_open_q |-> $past(
      zero_fire_ahead
  ));
`endif

endmodule

module ppn_mon_table
  import ppn_pkg::*;
  import ppn_mon_pkg::*;
#(
    parameter int unsigned TileId = 0
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic              [TickW-1:0] tick_i,
    input  logic              [ SeqW-1:0] seq_i,
    input  logic              [ModeW-1:0] mode_i,
    input  logic                          check_i,
    input  logic                          begin_i,
    input  logic                          arm_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // kind and next pointer were checked by the walker
    input  ppn_msg_entry_t                arm_entry_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                          free_now_o,
    output logic                          free_next_o,
    input  ppn_arrival_head_t             arrival_head_i,
    input  ppn_arrival_end_t              arrival_end_i,
    input  logic                          sync_mismatch_i,
    output logic              [      2:0] rx_class_o,
    output logic                          timed_ok_o,
    output ppn_mon_result_t               result_o
);

  localparam int unsigned ArrivalW = $clog2(ArrivalDepth);
  localparam int unsigned ArrivalCountW = $clog2(ArrivalDepth + 1);
  localparam logic [TickW:0] HeadOpen = (TickW + 1)'(1 + HeadLead + OmitWindow);
  localparam logic [TickW-1:0] HeadClose = TickW'(1 + HeadLead - OmitWindow);

  if (HeadLead + 1 <= OmitWindow) begin : g_window_check
    $error("ppn_mon_table needs HeadLead + 1 above OmitWindow");
  end

  // an arrival between its head and its publish tick
  typedef struct packed {
    logic               ignore;
    logic               claimed;
    logic [SlotW-1:0]   slot;
    logic [TileIdW-1:0] src;
    logic               sync;
    logic               mode_ok;
    logic               seq_ok;
  } arrival_t;

  // oldest set bit, counting from the write pointer round the table
  function automatic logic [SlotW-1:0] oldest(input logic [Slots-1:0] set,
                                              input logic [SlotW-1:0] from);
    logic [SlotW-1:0] index;
    logic [SlotW-1:0] found;
    found = '0;
    for (int i = Slots - 1; i >= 0; i--) begin
      index = from + SlotW'(i);
      if (set[index]) begin
        found = index;
      end
    end
    return found;
  endfunction

  ppn_mon_slot_t [Slots-1:0] slot_q;
  logic [Slots-1:0] valid_q;
  logic [Slots-1:0] claimed_q;
  logic [Slots-1:0] old_q;
  logic [SlotW-1:0] wr_q;

  arrival_t arrival_q[ArrivalDepth];
  logic [ArrivalW-1:0] arr_rd_q;
  logic [ArrivalW-1:0] arr_wr_q;
  logic [ArrivalCountW-1:0] arr_count_q;

  // slot windows on the current tick, and slots left from the previous cycle
  logic [Slots-1:0] in_window;
  logic [Slots-1:0] closed;
  logic [Slots-1:0] stale;

  assign stale = old_q | {Slots{begin_i}};

  for (genvar k = 0; k < Slots; k++) begin : g_window
    assign in_window[k] = tick_i >= slot_q[k].head_lo && tick_i <= slot_q[k].head_hi;
    assign closed[k]    = tick_i > slot_q[k].head_hi;
  end

  assign free_now_o  = !valid_q[wr_q];
  assign free_next_o = !valid_q[wr_q+1'b1];

  // head window of an armed entry, its on-time head tick plus or minus the omission window
  ppn_mon_slot_t arm_slot;
  logic [TickW:0] arm_lo;
  logic [TickW-1:0] arm_hi;

  assign arm_lo = {1'b0, arm_entry_i.instant} - (TickW + 1)'(arm_entry_i.words_m1) - HeadOpen;
  // an entry is armed only ahead of its head, so the window end is never below zero
  assign arm_hi = arm_entry_i.instant - TickW'(arm_entry_i.words_m1) - HeadClose;

  always_comb begin
    arm_slot         = '0;
    arm_slot.instant = arm_entry_i.instant;
    arm_slot.head_lo = arm_lo[TickW] ? '0 : arm_lo[TickW-1:0];
    arm_slot.head_hi = arm_hi;
    arm_slot.src     = arm_entry_i.tile;
    arm_slot.port    = arm_entry_i.port;
    arm_slot.route   = arm_entry_i.route[RecordRouteW-1:0];
    arm_slot.seq     = seq_i;
    arm_slot.mode    = mode_i;
    arm_slot.tag     = seq_i[0];
  end

  // a head for this tile claims the oldest open expectation of its source and port; a head for
  // another tile claims nothing, so a misrouted message never takes the expectation of another one
  /* verilator lint_off UNUSEDSIGNAL */
  // the route is consumed on the way and the rest is only compared in part
  ppn_head_t head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic own_dst;
  logic [Slots-1:0] candidate;
  logic [SlotW-1:0] pick;
  logic claim;
  logic push;
  logic pop;
  arrival_t pushed;

  assign head    = arrival_head_i.head;
  assign own_dst = head.dst == TileIdW'(TileId);

  for (genvar k = 0; k < Slots; k++) begin : g_candidate
    assign candidate[k] = valid_q[k] && !claimed_q[k] && !stale[k] && in_window[k] && own_dst
                       && slot_q[k].src == head.src && slot_q[k].port == head.port;
  end

  assign pick  = oldest(candidate, wr_q);
  assign claim = arrival_head_i.valid && check_i && candidate != '0;
  assign push  = arrival_head_i.valid && (arr_count_q != ArrivalCountW'(ArrivalDepth) || pop);

  always_comb begin
    pushed         = '0;
    pushed.ignore  = !check_i;
    pushed.claimed = claim;
    pushed.slot    = pick;
    pushed.src     = head.src;
    pushed.sync    = head.kind == KindSync;
    pushed.mode_ok = head.mode == slot_q[pick].mode;
    pushed.seq_ok  = head.seq == slot_q[pick].seq;
  end

  // class of the oldest arrival on its publish tick
  arrival_t ending;
  logic [TickW-1:0] matched_instant;
  logic [TileIdW-1:0] matched_src;
  logic [RecordRouteW-1:0] matched_route;
  logic matched_tag;
  logic end_known;
  logic end_claimed;
  logic on_time;
  logic [2:0] end_class;

  assign ending          = arrival_q[arr_rd_q];
  assign matched_instant = slot_q[ending.slot].instant;
  assign matched_src     = slot_q[ending.slot].src;
  assign matched_route   = slot_q[ending.slot].route;
  assign matched_tag     = slot_q[ending.slot].tag;
  assign pop             = arrival_end_i.valid && arr_count_q != '0;
  assign end_known       = pop && !ending.ignore && check_i;
  assign end_claimed     = end_known && ending.claimed;
  assign on_time         = tick_i == matched_instant && !stale[ending.slot];

  always_comb begin
    end_class = 3'(ResultMisroute);
    if (!end_known) begin
      end_class = 3'(ResultGood);
    end else if (ending.claimed) begin
      if (!arrival_end_i.crc_ok) begin
        end_class = 3'(ResultCorruption);
      end else if (!ending.mode_ok) begin
        end_class = 3'(ResultMisroute);
      end else if (!on_time || !ending.seq_ok) begin
        end_class = 3'(ResultDelay);
      end else begin
        end_class = 3'(ResultGood);
      end
    end
  end

  // a sync only passes once the time base has checked it, two ticks later
  assign rx_class_o = end_class;
  assign timed_ok_o = end_known && end_class == 3'(ResultGood) && !ending.sync;

  ppn_mon_result_t end_result;
  ppn_mon_result_t stage1_q;
  ppn_mon_result_t stage2_q;
  logic stage1_sync_q;
  logic stage2_sync_q;

  always_comb begin
    end_result       = '0;
    end_result.valid = end_known;
    end_result.cls   = end_class;
    end_result.src   = ending.claimed ? matched_src : ending.src;
    end_result.route = ending.claimed ? matched_route : '0;
    end_result.tag   = ending.claimed ? matched_tag : seq_i[0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage1_q      <= '0;
      stage2_q      <= '0;
      stage1_sync_q <= 1'b0;
      stage2_sync_q <= 1'b0;
    end else begin
      stage1_q      <= end_result;
      stage2_q      <= stage1_q;
      stage1_sync_q <= ending.sync;
      stage2_sync_q <= stage1_sync_q;
    end
  end

  // omission of the oldest closed expectation, on a tick without an arrival result
  logic [Slots-1:0] expired;
  logic [SlotW-1:0] omit_pick;
  logic omit;

  for (genvar k = 0; k < Slots; k++) begin : g_expired
    assign expired[k] = valid_q[k] && !claimed_q[k] && (stale[k] || closed[k]);
  end

  assign omit_pick = oldest(expired, wr_q);
  assign omit      = check_i && expired != '0 && !stage2_q.valid;

  // the decided result is registered before it reaches the report
  ppn_mon_result_t decided;
  ppn_mon_result_t result_q;

  always_comb begin
    decided = stage2_q;
    if (stage2_q.valid && stage2_sync_q && stage2_q.cls == 3'(ResultGood) && sync_mismatch_i) begin
      decided.cls = 3'(ResultDelay);
    end
    if (omit) begin
      decided       = '0;
      decided.valid = 1'b1;
      decided.cls   = 3'(ResultOmission);
      decided.src   = slot_q[omit_pick].src;
      decided.route = slot_q[omit_pick].route;
      decided.tag   = slot_q[omit_pick].tag;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_q <= '0;
    end else begin
      result_q <= decided;
    end
  end

  assign result_o = result_q;

  // slot state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q   <= '0;
      claimed_q <= '0;
      old_q     <= '0;
      wr_q      <= '0;
    end else if (!check_i) begin
      valid_q   <= '0;
      claimed_q <= '0;
    end else begin
      if (begin_i) begin
        old_q <= '1;
      end
      if (claim) begin
        claimed_q[pick] <= 1'b1;
      end
      if (end_claimed) begin
        valid_q[ending.slot]   <= 1'b0;
        claimed_q[ending.slot] <= 1'b0;
      end
      if (omit) begin
        valid_q[omit_pick] <= 1'b0;
      end
      if (arm_i) begin
        valid_q[wr_q]   <= 1'b1;
        claimed_q[wr_q] <= 1'b0;
        old_q[wr_q]     <= 1'b0;
        wr_q            <= wr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (arm_i) begin
      slot_q[wr_q] <= arm_slot;
    end
  end

  // arrivals in flight, marked when checking stops so that each still pops on its publish tick
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arr_rd_q    <= '0;
      arr_wr_q    <= '0;
      arr_count_q <= '0;
      for (int i = 0; i < ArrivalDepth; i++) begin
        arrival_q[i] <= '0;
      end
    end else begin
      if (!check_i) begin
        for (int i = 0; i < ArrivalDepth; i++) begin
          arrival_q[i].ignore <= 1'b1;
        end
      end
      if (push) begin
        arrival_q[arr_wr_q] <= pushed;
        arr_wr_q            <= arr_wr_q + 1'b1;
      end
      if (pop) begin
        arr_rd_q <= arr_rd_q + 1'b1;
      end
      arr_count_q <= arr_count_q + ArrivalCountW'(push) - ArrivalCountW'(pop);
    end
  end

`ifndef SYNTHESIS
  a_arm_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) arm_i && check_i |-> !valid_q[wr_q]);
  a_arrival_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   arrival_head_i.valid |-> arr_count_q != ArrivalCountW'(ArrivalDepth) || pop);
  a_end_after_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) arrival_end_i.valid |-> arr_count_q != '0);
  a_claimed_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   end_claimed |-> valid_q[ending.slot] && claimed_q[ending.slot]);
  a_claim_unclaimed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) claim |-> valid_q[pick] && !claimed_q[pick]);
  a_one_result_per_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   end_claimed && omit |-> ending.slot != omit_pick);
  a_omit_not_claimed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) omit |-> !claim || pick != omit_pick);
  a_claimed_own_dst :
  assert property (@(posedge clk_i) disable iff (!rst_ni) end_claimed |-> arrival_end_i.dst_ok);
  a_claimed_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (claimed_q & ~valid_q) == '0 || !check_i);
  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {rx_class_o, timed_ok_o, decided.valid, result_o.valid, free_now_o, free_next_o}
  ));
`endif

endmodule

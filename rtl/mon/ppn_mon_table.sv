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
    input  logic                          arm_paired_i,
    input  logic                          arm_copy_i,
    output logic                          free_now_o,
    output logic                          free_next_o,
    input  ppn_arrival_head_t             arrival_head_i,
    input  ppn_arrival_end_t              arrival_end_i,
    input  logic                          sync_mismatch_i,
    output logic              [      2:0] rx_class_o,
    output logic                          rx_paired_o,
    output logic                          rx_veto_o,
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

  // copy A sits in the slot before its copy B
  function automatic logic [SlotW-1:0] partner_of(input logic [SlotW-1:0] index, input logic copy);
    return copy ? index - 1'b1 : index + 1'b1;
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
    arm_slot.paired  = arm_paired_i;
    arm_slot.copy    = arm_copy_i;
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
                       && slot_q[k].src == head.src && slot_q[k].port == head.port
                       && slot_q[k].copy == head.copy;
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
  logic end_single;
  logic omit_single;
  ppn_mon_result_t stage1_q;
  ppn_mon_result_t stage2_q;
  logic stage1_sync_q;
  logic stage2_sync_q;

  always_comb begin
    end_result        = '0;
    end_result.valid  = end_known;
    end_result.cls    = end_class;
    end_result.src    = ending.claimed ? matched_src : ending.src;
    end_result.route  = ending.claimed ? matched_route : '0;
    end_result.tag    = ending.claimed ? matched_tag : seq_i[0];
    end_result.single = end_single;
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

  // Each copy of a pair keeps the publish state of the other. A copy that is decided while its
  // partner still waits writes its outcome into the partner's slot and drops the link, so a slot
  // freed and armed again is never taken for a partner.
  ppn_mon_pair_e [Slots-1:0] pair_q;
  logic last_a_q;
  logic lone_q;
  logic lone_pub_q;
  logic [SlotW-1:0] last_slot;

  assign last_slot = wr_q - 1'b1;

  // the ending copy, decided on its publish tick
  ppn_mon_pair_e end_pair;
  logic [SlotW-1:0] end_partner;
  logic end_paired;
  logic end_partner_pub;
  logic end_pub;

  assign end_paired      = end_claimed && slot_q[ending.slot].paired;
  assign end_pair        = pair_q[ending.slot];
  assign end_partner     = partner_of(ending.slot, slot_q[ending.slot].copy);
  assign end_partner_pub = end_pair == PairLaterPub;
  assign end_pub         = end_paired && end_class == 3'(ResultGood) && !end_partner_pub;

  assign rx_paired_o     = end_paired;
  assign rx_veto_o       = end_paired && !end_pub;

  // the omitted copy
  ppn_mon_pair_e omit_pair;
  logic [SlotW-1:0] omit_partner;
  logic omit_paired;

  assign omit_paired  = omit && slot_q[omit_pick].paired;
  assign omit_pair    = pair_q[omit_pick];
  assign omit_partner = partner_of(omit_pick, slot_q[omit_pick].copy);

  // both copies of one pair on one tick, where the arrival carries the pulse
  logic meet;

  assign meet = end_paired && omit_paired && end_pair == PairLinked && end_partner == omit_pick;

  // A copy whose partner is decided is the later one. The pair counts when exactly one copy is good,
  // and a good copy is published unless its partner was.
  logic end_later;
  logic end_good;
  logic omit_later;

  assign end_later   = end_pair == PairLater || end_pair == PairLaterPub;
  assign omit_later  = omit_pair == PairLater || omit_pair == PairLaterPub;
  assign end_good    = end_class == 3'(ResultGood);
  assign end_single  = end_paired && (meet ? end_good : end_later && end_good != end_partner_pub);
  assign omit_single = omit_paired && !meet && omit_pair == PairLaterPub;

  // Copy A can be decided before its copy B is armed when the walker waits for a slot. Its outcome
  // is then held here for copy B, which is always the next entry armed.
  logic end_lone;
  logic omit_lone;
  logic lone_now;
  logic lone_pub_now;

  assign end_lone     = end_paired && end_pair == PairWait && last_a_q && ending.slot == last_slot;
  assign omit_lone    = omit_paired && omit_pair == PairWait && last_a_q && omit_pick == last_slot;
  assign lone_now     = lone_q || end_lone || omit_lone;
  assign lone_pub_now = lone_pub_q || (end_lone && end_pub);

  // state of a copy when armed
  logic arm_b;
  ppn_mon_pair_e arm_pair;

  assign arm_b = arm_i && arm_paired_i && arm_copy_i;

  always_comb begin
    arm_pair = PairWait;
    if (arm_b && lone_now) begin
      arm_pair = lone_pub_now ? PairLaterPub : PairLater;
    end else if (arm_b) begin
      arm_pair = PairLinked;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_q     <= '{default: PairWait};
      last_a_q   <= 1'b0;
      lone_q     <= 1'b0;
      lone_pub_q <= 1'b0;
    end else if (!check_i) begin
      pair_q     <= '{default: PairWait};
      last_a_q   <= 1'b0;
      lone_q     <= 1'b0;
      lone_pub_q <= 1'b0;
    end else begin
      if (end_paired && end_pair == PairLinked && !meet) begin
        pair_q[end_partner] <= end_pub ? PairLaterPub : PairLater;
      end
      if (omit_paired && omit_pair == PairLinked && !meet) begin
        pair_q[omit_partner] <= PairLater;
      end
      if (arm_i) begin
        pair_q[wr_q] <= arm_pair;
        if (arm_b && !lone_now) begin
          pair_q[last_slot] <= PairLinked;
        end
      end

      // a walk ends at the boundary, so a copy A left without its copy B stays unlinked
      if (begin_i) begin
        last_a_q   <= 1'b0;
        lone_q     <= 1'b0;
        lone_pub_q <= 1'b0;
      end else if (arm_i) begin
        last_a_q   <= arm_paired_i && !arm_copy_i;
        lone_q     <= 1'b0;
        lone_pub_q <= 1'b0;
      end else if (end_lone || omit_lone) begin
        lone_q     <= 1'b1;
        lone_pub_q <= lone_pub_now;
      end
    end
  end

  // the decided result is registered before it reaches the report
  ppn_mon_result_t decided;
  ppn_mon_result_t result_q;

  always_comb begin
    decided = stage2_q;
    if (stage2_q.valid && stage2_sync_q && stage2_q.cls == 3'(ResultGood) && sync_mismatch_i) begin
      decided.cls = 3'(ResultDelay);
    end
    if (omit) begin
      decided        = '0;
      decided.valid  = 1'b1;
      decided.cls    = 3'(ResultOmission);
      decided.src    = slot_q[omit_pick].src;
      decided.route  = slot_q[omit_pick].route;
      decided.tag    = slot_q[omit_pick].tag;
      decided.single = omit_single;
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
  a_veto_paired :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rx_veto_o |-> rx_paired_o && check_i);
  a_never_both_published :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   end_paired && end_partner_pub |-> rx_veto_o && !end_pub);
  a_published_partner_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   end_pub && end_pair == PairLinked |-> pair_q[end_partner] == PairLinked);
  a_unpaired_copy_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) arm_i && !arm_paired_i |-> !arm_copy_i);
  a_copy_b_after_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   arm_b && check_i |-> last_a_q && (lone_now || (valid_q[last_slot]
                   && pair_q[last_slot] == PairWait && slot_q[last_slot].paired
                   && !slot_q[last_slot].copy && slot_q[last_slot].port == arm_entry_i.port)));
  a_single_later :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   end_single || omit_single |-> end_later || omit_later || meet);
  a_meet_linked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   meet |-> omit_pair == PairLinked && omit_partner == ending.slot);

  // a link always points at a waiting slot that links back, so no freed slot stays linked
  for (genvar k = 0; k < Slots; k++) begin : g_link_check
    logic [SlotW-1:0] partner;
    assign partner = partner_of(SlotW'(k), slot_q[k].copy);
    a_link_partner :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     valid_q[k] && pair_q[k] == PairLinked |-> valid_q[partner]
                     && pair_q[partner] == PairLinked && slot_q[k].paired
                     && slot_q[partner].paired && slot_q[partner].copy != slot_q[k].copy);
    a_arm_not_partner :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     arm_i && check_i && valid_q[k] && pair_q[k] == PairLinked |-> partner != wr_q);
    a_later_paired :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     valid_q[k] && pair_q[k] != PairWait |-> slot_q[k].paired);
  end

  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {
        rx_class_o,
        rx_paired_o,
        rx_veto_o,
        timed_ok_o,
        decided.valid,
        result_o.valid,
        free_now_o,
        free_next_o
      }
  ));
`endif

endmodule

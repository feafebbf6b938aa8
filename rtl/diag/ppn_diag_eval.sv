module ppn_diag_eval
  import ppn_pkg::*;
  import ppn_diag_pkg::*;
#(
    parameter ppn_cfg_t Cfg = PpnDefaultCfg
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */
    // the evaluation ticks and the manual fence are used elsewhere
    input  ppn_mgr_cfg_t                               cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                       eval_i,
    input  logic            [  MaxRes-1:0]             good_i,
    input  logic            [MaxTiles-1:0]             stopped_i,
    input  logic            [MaxTiles-1:0]             silent_i,
    input  logic            [  MaxRes-1:0]             fence_i,
    input  logic            [  MaxRes-1:0]             lifted_i,
    input  logic                                       snap_i,
    output logic                                       hold_o,
    output logic                                       ready_o,
    output logic            [MaxTiles-1:0]             cand_o,
    input  logic            [  MaxRes-1:0][ SuspW-1:0] count_i,
    input  logic            [  MaxRes-1:0][ SuspW-1:0] count_cand_i,
    input  logic            [  MaxRes-1:0][       1:0] cls_i,
    input  logic            [MaxTiles-1:0][MaxRes-1:0] source_i,
    input  logic            [MaxTiles-1:0]             source_any_i,
    input  logic            [  ResIdW-1:0]             susp_addr_i,
    output logic            [   SuspW-1:0]             susp_o,
    output ppn_diag_name_t                             named_o,
    output ppn_diag_group_t                            group_o,
    output logic            [  MaxRes-1:0]             charged_o,
    output logic                                       charged_valid_o
);

  localparam logic [MaxRes-1:0] Present = res_present(Cfg);
  localparam int unsigned RowW = $clog2(WalkRows);
  localparam logic [RowW-1:0] LastRow = RowW'(WalkRows - 1);
  localparam int unsigned AgeW = $clog2(DiagEvalTicks + 1);
  localparam logic [AgeW-1:0] OutWait = AgeW'(DiagEvalTicks - 1);
  localparam int unsigned SlotPtrW = $clog2(EvalDepth) + 1;
  localparam int unsigned LaneW = $clog2(Lanes);
  localparam logic [LaneW-1:0] LastLane = LaneW'(Lanes - 1);
  localparam int unsigned SlotW = $clog2(GroupMax);
  localparam logic [SlotW-1:0] LastSlot = SlotW'(GroupMax - 1);
  localparam int unsigned WeightW = 4;
  localparam int unsigned ProdW = SuspW + WeightW;
  localparam logic [SuspW-1:0] SuspMax = '1;
  localparam int unsigned HeldW = 2;
  localparam logic [HeldW-1:0] HeldMax = HeldW'(2);

  typedef struct packed {
    logic              valid;
    logic [SuspW-1:0]  value;
    logic [ResIdW-1:0] id;
  } cand_t;

  typedef cand_t [GroupMax-1:0] rank_t;

  // ranking order: higher suspicion first, then the lower id
  function automatic logic beats(cand_t a, cand_t b);
    return a.valid && (!b.valid || {a.value, ~a.id} > {b.value, ~b.id});
  endfunction

  function automatic rank_t insert(rank_t rank, cand_t cand);
    rank_t result;
    result = rank;
    if (beats(cand, rank[0])) begin
      result = {rank[1], rank[0], cand};
    end else if (beats(cand, rank[1])) begin
      result = {rank[1], cand, rank[0]};
    end else if (beats(cand, rank[2])) begin
      result[2] = cand;
    end
    return result;
  endfunction

  // settings and vectors sampled on an evaluation tick, and its output tick
  typedef struct packed {
    logic [WeightW-1:0] weight;
    logic [WeightW-1:0] decay;
    logic [SuspW-1:0]   threshold;
    logic [SuspW-1:0]   margin;
    logic [MaxRes-1:0]  good;
    logic [MaxTiles-1:0] stopped;
    logic [MaxTiles-1:0] silent;
    logic [MaxRes-1:0]  fence;
    logic [AgeW-1:0]    due;
  } request_t;

  typedef struct packed {
    ppn_diag_name_t  name;
    ppn_diag_group_t group;
    logic [AgeW-1:0] due;
  } result_t;

  // ticks counted modulo 128 for the output tick
  logic [AgeW-1:0] now_q;

  request_t request_q[EvalDepth];
  logic [SlotPtrW-1:0] request_wr_q;
  logic [SlotPtrW-1:0] request_rd_q;
  request_t request;

  result_t result_q[EvalDepth];
  logic [SlotPtrW-1:0] result_wr_q;
  logic [SlotPtrW-1:0] result_rd_q;
  result_t result_head;
  logic result_out;

  // the evaluation being walked
  logic [WeightW-1:0] weight_q;
  logic [WeightW-1:0] decay_q;
  logic [SuspW-1:0] threshold_q;
  logic [SuspW-1:0] margin_q;
  logic [MaxRes-1:0] good_q;
  logic [MaxRes-1:0] fence_q;
  logic [AgeW-1:0] due_q;

  // counts and classes handed over once every record of the cycle is counted
  logic [MaxRes-1:0][SuspW-1:0] count_q;
  logic [MaxRes-1:0][1:0] cls_q;
  logic [MaxRes-1:0] charged_q;
  logic charged_valid_q;

  logic [MaxRes-1:0][SuspW-1:0] susp_q;
  logic [MaxRes-1:0] zero_q;
  logic settle;
  logic [SuspW-1:0] susp_read_q;

  logic walk_q;
  logic [RowW-1:0] row_q;
  logic merge_q;
  logic [LaneW-1:0] merge_lane_q;
  logic [SlotW-1:0] merge_slot_q;
  logic decide_q;
  logic clear_q;
  logic [ResIdW-1:0] keep_q;

  // walk stages: read, multiply, add and write back, rank
  logic w1_valid_q;
  logic [RowW-1:0] w1_row_q;
  logic [Lanes-1:0][SuspW-1:0] w1_susp_q;
  logic [Lanes-1:0][SuspW-1:0] w1_count_q;
  logic [Lanes-1:0] w1_rise_q;
  logic [Lanes-1:0] w1_skip_q;
  logic [Lanes-1:0] w1_zero_q;

  logic w2_valid_q;
  logic [RowW-1:0] w2_row_q;
  logic [Lanes-1:0][SuspW-1:0] w2_susp_q;
  logic [Lanes-1:0][ProdW-1:0] w2_prod_q;
  logic [Lanes-1:0] w2_rise_q;
  logic [Lanes-1:0] w2_skip_q;
  logic [Lanes-1:0] w2_zero_q;

  logic w3_valid_q;
  logic w3_last_q;
  cand_t [Lanes-1:0] w3_cand_q;

  rank_t [Lanes-1:0] rank_q;

  ppn_diag_name_t named_q;
  ppn_diag_group_t group_q;

  // new suspicion of the lanes in the write-back stage
  logic [Lanes-1:0][SuspW-1:0] susp_new;

  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      logic [ProdW:0] sum;
      sum = {1'b0, ProdW'(w2_susp_q[l])} + {1'b0, w2_prod_q[l]};
      if (w2_rise_q[l]) begin
        susp_new[l] = (sum > (ProdW + 1)'(SuspMax)) ? SuspMax : sum[SuspW-1:0];
      end else begin
        susp_new[l] = (w2_susp_q[l] > SuspW'(decay_q)) ? w2_susp_q[l] - SuspW'(decay_q) : '0;
      end
    end
  end

  // decision on the merged top three
  rank_t top;
  logic [SuspW-1:0] lead2;
  logic [SuspW-1:0] lead3;
  logic above;
  logic name_now;
  logic group_now;
  logic three;

  assign top = rank_q[0];
  assign lead2 = top[0].value - top[1].value;
  assign lead3 = top[0].value - top[2].value;
  assign above = top[0].valid && top[0].value >= threshold_q;
  assign name_now = above && (!top[1].valid || lead2 >= margin_q);
  assign group_now = above && top[1].valid && lead2 < margin_q;
  assign three = top[2].valid && lead3 < margin_q;

  ppn_diag_name_t  result_name;
  ppn_diag_group_t result_group;

  always_comb begin
    result_name = '0;
    result_name.valid = name_now;
    result_name.cls = {1'b0, cls_q[top[0].id]} + 3'd1;
    result_name.resource = top[0].id;
    result_group = '0;
    result_group.valid = group_now;
    result_group.count = three ? 2'd3 : 2'd2;
    result_group.ids[0] = top[0].id;
    result_group.ids[1] = top[1].id;
    result_group.ids[2] = three ? top[2].id : '0;
  end

  // evaluation requests, taken off when their counts are handed over
  assign request = request_q[request_rd_q[SlotPtrW-2:0]];

  always_ff @(posedge clk_i) begin
    if (eval_i) begin
      request_q[request_wr_q[SlotPtrW-2:0]] <= '{
          weight: cfg_i.weight,
          decay: cfg_i.decay,
          threshold: cfg_i.threshold,
          margin: cfg_i.margin,
          good: good_i,
          stopped: stopped_i,
          silent: silent_i,
          fence: fence_i,
          due: now_q + OutWait
      };
    end
  end

  // good vector and stopped sources of held evaluations, added to the next one
  logic [MaxRes-1:0] carry_good_q;
  logic [MaxTiles-1:0] carry_stopped_q;
  logic [HeldW-1:0] held_q;
  logic [MaxRes-1:0] good_all;
  logic [MaxTiles-1:0] stopped_all;
  logic [MaxTiles-1:0] waiting;
  logic apply;

  assign good_all = request.good | carry_good_q;
  assign stopped_all = request.stopped | carry_stopped_q;

  // held while a silent tile has charges and has not reported a stopped cycle
  assign waiting = request.silent & Present[MaxTiles-1:0] & source_any_i & ~stopped_all;
  assign hold_o = snap_i && waiting != '0 && held_q != HeldMax;
  assign apply = snap_i && !hold_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carry_good_q    <= '0;
      carry_stopped_q <= '0;
      held_q          <= '0;
    end else if (hold_o) begin
      carry_good_q    <= good_all;
      carry_stopped_q <= stopped_all;
      held_q          <= held_q + 1'b1;
    end else if (apply) begin
      carry_good_q    <= '0;
      carry_stopped_q <= '0;
      held_q          <= '0;
    end
  end

  // candidates: tiles silent on the last evaluation tick, or on a held one since the last applied
  logic [MaxTiles-1:0] cand_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_q <= '0;
    end else if (hold_o) begin
      cand_q <= cand_q | (request.silent & Present[MaxTiles-1:0]);
    end else if (apply) begin
      cand_q <= request.silent & Present[MaxTiles-1:0];
    end
  end

  // the candidates' records are taken out of the counts only when every candidate with a charge
  // has reported a stopped cycle. Any stopped source whose records stay in vouches for what they
  // charged.
  logic discount;
  logic [MaxTiles-1:0] vouch_src;
  logic [MaxRes-1:0] vouched;

  assign discount  = (cand_q & source_any_i & ~stopped_all) == '0;
  assign vouch_src = discount ? stopped_all & ~cand_q : stopped_all;

  always_comb begin
    vouched = '0;
    for (int t = 0; t < MaxTiles; t++) begin
      if (vouch_src[t]) begin
        vouched = vouched | source_i[t];
      end
    end
  end

  // fences lifted after each pending evaluation's tick, and after the walked one's
  logic [EvalDepth-1:0][MaxRes-1:0] late_request_q;
  logic [MaxRes-1:0] late_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_request_q <= '0;
      late_q         <= '0;
    end else begin
      for (int e = 0; e < EvalDepth; e++) begin
        late_request_q[e] <= late_request_q[e] | lifted_i;
      end
      if (eval_i) begin
        late_request_q[request_wr_q[SlotPtrW-2:0]] <= '0;
      end
      if (apply) begin
        late_q <= late_request_q[request_rd_q[SlotPtrW-2:0]] | lifted_i;
      end else begin
        late_q <= late_q | lifted_i;
      end
    end
  end

  // results wait for their output tick, exactly DiagEvalTicks after the evaluation tick
  assign result_head = result_q[result_rd_q[SlotPtrW-2:0]];
  assign result_out  = result_rd_q != result_wr_q && result_head.due == now_q;

  always_ff @(posedge clk_i) begin
    if (decide_q) begin
      result_q[result_wr_q[SlotPtrW-2:0]] <= '{
          name: result_name,
          group: result_group,
          due: due_q
      };
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q           <= '0;
      request_wr_q    <= '0;
      request_rd_q    <= '0;
      result_wr_q     <= '0;
      result_rd_q     <= '0;
      weight_q        <= '0;
      decay_q         <= '0;
      threshold_q     <= '0;
      margin_q        <= '0;
      good_q          <= '0;
      fence_q         <= '0;
      due_q           <= '0;
      count_q         <= '0;
      cls_q           <= '0;
      charged_q       <= '0;
      charged_valid_q <= 1'b0;
      walk_q          <= 1'b0;
      row_q           <= '0;
      merge_q         <= 1'b0;
      merge_lane_q    <= '0;
      merge_slot_q    <= '0;
      decide_q        <= 1'b0;
      clear_q         <= 1'b0;
      keep_q          <= '0;
      named_q         <= '0;
      group_q         <= '0;
    end else begin
      now_q <= now_q + 1'b1;
      request_wr_q <= request_wr_q + SlotPtrW'(eval_i);
      request_rd_q <= request_rd_q + SlotPtrW'(snap_i);
      result_wr_q <= result_wr_q + SlotPtrW'(decide_q);
      result_rd_q <= result_rd_q + SlotPtrW'(result_out);

      charged_valid_q <= apply;
      if (apply) begin
        weight_q    <= request.weight;
        decay_q     <= request.decay;
        threshold_q <= request.threshold;
        margin_q    <= request.margin;
        good_q      <= good_all | vouched;
        fence_q     <= request.fence;
        due_q       <= request.due;
        for (int r = 0; r < MaxRes; r++) begin
          count_q[r] <= discount ? count_i[r] - count_cand_i[r] : count_i[r];
        end
        cls_q <= cls_i;
        for (int r = 0; r < MaxRes; r++) begin
          charged_q[r] <= count_i[r] != '0;
        end
        walk_q <= 1'b1;
        row_q  <= '0;
      end else if (walk_q) begin
        row_q <= (row_q == LastRow) ? '0 : row_q + 1'b1;
        if (row_q == LastRow) begin
          walk_q <= 1'b0;
        end
      end

      // merge lanes 1 to 3 into lane 0, one entry per tick
      if (w3_valid_q && w3_last_q) begin
        merge_q      <= 1'b1;
        merge_lane_q <= LaneW'(1);
        merge_slot_q <= '0;
      end else if (merge_q) begin
        merge_slot_q <= (merge_slot_q == LastSlot) ? '0 : merge_slot_q + 1'b1;
        if (merge_slot_q == LastSlot) begin
          merge_lane_q <= merge_lane_q + 1'b1;
          if (merge_lane_q == LastLane) begin
            merge_q <= 1'b0;
          end
        end
      end
      decide_q <= merge_q && merge_lane_q == LastLane && merge_slot_q == LastSlot;

      clear_q  <= decide_q && name_now;
      if (decide_q) begin
        keep_q <= top[0].id;
      end

      named_q <= '0;
      group_q <= '0;
      if (result_out) begin
        named_q <= result_head.name;
        group_q <= result_head.group;
      end
    end
  end

  // walk pipeline
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w1_valid_q <= 1'b0;
      w1_row_q   <= '0;
      w1_susp_q  <= '0;
      w1_count_q <= '0;
      w1_rise_q  <= '0;
      w1_skip_q  <= '0;
      w1_zero_q  <= '0;
      w2_valid_q <= 1'b0;
      w2_row_q   <= '0;
      w2_susp_q  <= '0;
      w2_prod_q  <= '0;
      w2_rise_q  <= '0;
      w2_skip_q  <= '0;
      w2_zero_q  <= '0;
      w3_valid_q <= 1'b0;
      w3_last_q  <= 1'b0;
      w3_cand_q  <= '0;
      rank_q     <= '0;
    end else begin
      w1_valid_q <= walk_q;
      w1_row_q   <= row_q;
      for (int l = 0; l < Lanes; l++) begin
        int unsigned r;
        r = Lanes * int'(row_q) + l;
        w1_susp_q[l]  <= (zero_q[r] && !late_q[r]) ? '0 : susp_q[r];
        w1_count_q[l] <= count_q[r];
        w1_rise_q[l]  <= count_q[r] != '0 && !good_q[r];
        w1_skip_q[l]  <= fence_q[r] || !Present[r];
        w1_zero_q[l]  <= zero_q[r] && !late_q[r];
      end

      w2_valid_q <= w1_valid_q;
      w2_row_q   <= w1_row_q;
      w2_susp_q  <= w1_susp_q;
      w2_rise_q  <= w1_rise_q;
      w2_skip_q  <= w1_skip_q;
      w2_zero_q  <= w1_zero_q;
      for (int l = 0; l < Lanes; l++) begin
        w2_prod_q[l] <= ProdW'(weight_q) * ProdW'(w1_count_q[l]);
      end

      w3_valid_q <= w2_valid_q;
      w3_last_q  <= w2_row_q == LastRow;
      for (int l = 0; l < Lanes; l++) begin
        w3_cand_q[l].valid <= !w2_skip_q[l];
        w3_cand_q[l].value <= susp_new[l];
        w3_cand_q[l].id    <= ResIdW'(Lanes * int'(w2_row_q) + l);
      end

      if (apply) begin
        rank_q <= '0;
      end else if (w3_valid_q) begin
        for (int l = 0; l < Lanes; l++) begin
          rank_q[l] <= insert(rank_q[l], w3_cand_q[l]);
        end
      end else if (merge_q) begin
        rank_q[0] <= insert(rank_q[0], rank_q[merge_lane_q][merge_slot_q]);
      end
    end
  end

  // a lifted fence zeroes the suspicion at once for the readout, but an evaluation from before
  // the lift still walks the old value, so the zero reaches the counter only through a later
  // walk or once no evaluation is pending
  assign settle = ready_o && request_wr_q == request_rd_q;

  // suspicion: written back by the walk, cleared around a named resource
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      susp_q      <= '0;
      zero_q      <= '0;
      susp_read_q <= '0;
    end else begin
      if (w2_valid_q) begin
        for (int l = 0; l < Lanes; l++) begin
          int unsigned r;
          r = Lanes * int'(w2_row_q) + l;
          if (!w2_skip_q[l]) begin
            susp_q[r] <= susp_new[l];
          end else if (w2_zero_q[l]) begin
            susp_q[r] <= '0;
          end
          if (w2_zero_q[l] && !late_q[r]) begin
            zero_q[r] <= 1'b0;
          end
        end
      end
      if (clear_q) begin
        for (int r = 0; r < MaxRes; r++) begin
          if (ResIdW'(r) != keep_q && !fence_q[r]) begin
            susp_q[r] <= '0;
          end
        end
      end
      if (settle) begin
        for (int r = 0; r < MaxRes; r++) begin
          if (zero_q[r]) begin
            susp_q[r] <= '0;
            zero_q[r] <= 1'b0;
          end
        end
      end
      for (int r = 0; r < MaxRes; r++) begin
        if (lifted_i[r]) begin
          zero_q[r] <= 1'b1;
        end
      end
      if (int'(susp_addr_i) < MaxRes && !zero_q[susp_addr_i]) begin
        susp_read_q <= susp_q[susp_addr_i];
      end else begin
        susp_read_q <= '0;
      end
    end
  end

  assign ready_o = !(walk_q || w1_valid_q || w2_valid_q || w3_valid_q || merge_q || decide_q
      || clear_q);
  assign cand_o = cand_q;
  assign susp_o = susp_read_q;
  assign named_o = named_q;
  assign group_o = group_q;
  assign charged_o = charged_q;
  assign charged_valid_o = charged_valid_q;

`ifndef SYNTHESIS
  a_request_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      eval_i |-> (request_wr_q - request_rd_q) < SlotPtrW'(EvalDepth));
  a_snap_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      snap_i |-> ready_o && request_wr_q != request_rd_q);
  a_result_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      decide_q |-> (result_wr_q - result_rd_q) < SlotPtrW'(EvalDepth));
  a_result_in_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      decide_q |-> due_q - now_q != '0 && due_q - now_q <= OutWait);
  a_result_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(named_o.valid && group_o.valid));
  a_walk_stages :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(w3_valid_q && merge_q));
  a_held_at_most_two :
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_q <= HeldMax);
  a_third_applied :
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_q == HeldMax && snap_i |-> apply);
  a_held_no_walk :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_o |=> !walk_q && !charged_valid_q);
  a_masked_not_named :
  assert property (@(posedge clk_i) disable iff (!rst_ni) decide_q && name_now |-> !fence_q[top[0].id]);

  logic [Lanes-1:0] cand_blocked;

  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      cand_blocked[l] = w3_cand_q[l].valid && fence_q[w3_cand_q[l].id];
    end
  end

  a_masked_not_ranked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w3_valid_q |-> cand_blocked == '0);
`endif

endmodule

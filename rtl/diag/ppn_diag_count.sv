module ppn_diag_count
  import ppn_pkg::*;
  import ppn_diag_pkg::*;
#(
    parameter ppn_cfg_t Cfg = PpnDefaultCfg
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               push_a_i,
    input  logic                               push_b_i,
    input  ppn_diag_entry_t                    entry_a_i,
    input  ppn_diag_entry_t                    entry_b_i,
    output logic            [  QueueFreeW-1:0] free_o,
    input  logic                               eval_i,
    input  logic                               ready_i,
    input  logic                               hold_i,
    input  logic            [    MaxTiles-1:0] cand_i,
    output logic                               snap_o,
    output logic            [MaxRes-1:0][SuspW-1:0] count_o,
    output logic            [MaxRes-1:0][SuspW-1:0] count_cand_o,
    output logic            [MaxRes-1:0][     1:0] cls_o,
    output logic            [MaxTiles-1:0][MaxRes-1:0] source_o,
    output logic            [MaxTiles-1:0]     source_any_o
);

  localparam int unsigned IndexW = $clog2(QueueDepth);
  localparam int unsigned QueuePtrW = IndexW + 1;
  localparam int unsigned GroupW = $clog2(RecordGroups);
  localparam logic [GroupW-1:0] LastGroup = GroupW'(RecordGroups - 1);
  localparam int unsigned IncW = $clog2(Lanes + 1);
  localparam logic [SuspW-1:0] CountMax = '1;

  typedef struct packed {
    logic                  valid;
    logic [MaxRes-1:0]     fence;
    logic [Lanes-1:0][1:0] cls;
    logic [Lanes-1:0][TileIdW-1:0] src;
  } side_t;

  // report queue; the fence vector travels on with the records
  ppn_diag_entry_t mem_q[QueueDepth];
  logic [QueuePtrW-1:0] wr_q;
  logic [QueuePtrW-1:0] rd_q;
  logic [GroupW-1:0] group_q;
  localparam int unsigned PendingW = $clog2(EvalDepth + 1);

  logic [GenW-1:0] cnt_gen_q;
  logic [PendingW-1:0] pending_q;

  ppn_diag_entry_t head;
  logic [QueuePtrW-1:0] used;
  logic avail;
  logic issue;
  logic pop;
  logic clear;

  assign used   = wr_q - rd_q;
  assign free_o = QueueFreeW'(QueueDepth) - QueueFreeW'(used);
  assign head   = mem_q[rd_q[IndexW-1:0]];
  assign avail  = rd_q != wr_q;

  // entries taken after an evaluation tick wait until the counts before it are handed over
  assign issue  = avail && head.gen == cnt_gen_q;
  assign pop    = issue && group_q == LastGroup;

  always_ff @(posedge clk_i) begin
    if (push_a_i) begin
      mem_q[wr_q[IndexW-1:0]] <= entry_a_i;
    end
    if (push_b_i) begin
      mem_q[wr_q[IndexW-1:0]+IndexW'(push_a_i)] <= entry_b_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_q    <= '0;
      rd_q    <= '0;
      group_q <= '0;
    end else begin
      wr_q <= wr_q + QueuePtrW'(push_a_i) + QueuePtrW'(push_b_i);
      if (issue) begin
        group_q <= pop ? '0 : group_q + 1'b1;
        rd_q    <= rd_q + QueuePtrW'(pop);
      end
    end
  end

  // records of the head entry, registered in front of the decoders
  localparam int unsigned SideStages = PathDecLatency + 1;

  ppn_record_t [Lanes-1:0] lane_record;
  ppn_record_t [Lanes-1:0] lane_q;
  logic [Lanes-1:0] lane_valid_q;

  for (genvar l = 0; l < Lanes; l++) begin : g_select
    assign lane_record[l] = head.records[Lanes*int'(group_q)+l];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_q       <= '0;
      lane_valid_q <= '0;
    end else begin
      for (int l = 0; l < Lanes; l++) begin
        lane_valid_q[l] <= issue && lane_record[l].route != '0;
        if (issue) begin
          lane_q[l] <= lane_record[l];
        end
      end
    end
  end

  // path decode, four records per tick
  logic [Lanes-1:0] path_valid;
  logic [Lanes-1:0][MaxRes-1:0] path;

  for (genvar l = 0; l < Lanes; l++) begin : g_lane
    ppn_path_dec #(
        .Cfg(Cfg)
    ) u_path_dec (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(lane_valid_q[l]),
        .src_i  (lane_q[l].src),
        .route_i({TurnEject, lane_q[l].route}),
        .valid_o(path_valid[l]),
        .path_o (path[l])
    );
  end

  // side data travelling with the records
  side_t [SideStages-1:0] side_q;
  side_t side_in;

  always_comb begin
    side_in = '0;
    side_in.valid = issue;
    side_in.fence = head.fence;
    for (int l = 0; l < Lanes; l++) begin
      side_in.cls[l] = lane_record[l].cls;
      side_in.src[l] = lane_record[l].src;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      side_q <= '0;
    end else begin
      side_q <= {side_q[SideStages-2:0], side_in};
    end
  end

  // drop paths through a resource fenced when the report was taken
  side_t side_out;
  logic [Lanes-1:0][MaxRes-1:0] charge_q;
  logic [Lanes-1:0][1:0] charge_cls_q;
  logic [Lanes-1:0][TileIdW-1:0] charge_src_q;
  logic charge_valid_q;

  assign side_out = side_q[SideStages-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      charge_q       <= '0;
      charge_cls_q   <= '0;
      charge_src_q   <= '0;
      charge_valid_q <= 1'b0;
    end else begin
      charge_valid_q <= side_out.valid;
      charge_cls_q   <= side_out.cls;
      charge_src_q   <= side_out.src;
      for (int l = 0; l < Lanes; l++) begin
        charge_q[l] <= (path_valid[l] && (path[l] & side_out.fence) == '0) ? path[l] : '0;
      end
    end
  end

  // per-resource counts and the class of the latest record that charged each. The second count
  // adds only the records of candidate sources, so that a stopped candidate's charges can be taken
  // back at the hand-over.
  logic [MaxRes-1:0][SuspW-1:0] count_q;
  logic [MaxRes-1:0][SuspW-1:0] count_cand_q;
  logic [MaxRes-1:0][1:0] cls_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q      <= '0;
      count_cand_q <= '0;
      cls_q        <= '0;
    end else begin
      for (int r = 0; r < MaxRes; r++) begin
        logic [IncW-1:0] inc;
        logic [IncW-1:0] inc_cand;
        logic [SuspW:0] sum;
        logic [SuspW:0] sum_cand;
        inc = '0;
        inc_cand = '0;
        for (int l = 0; l < Lanes; l++) begin
          inc = inc + IncW'(charge_q[l][r]);
          inc_cand = inc_cand + IncW'(charge_q[l][r] && cand_i[charge_src_q[l]]);
          if (charge_q[l][r]) begin
            cls_q[r] <= charge_cls_q[l];
          end
        end
        sum = {1'b0, count_q[r]} + (SuspW + 1)'(inc);
        sum_cand = {1'b0, count_cand_q[r]} + (SuspW + 1)'(inc_cand);
        if (clear) begin
          count_q[r]      <= '0;
          count_cand_q[r] <= '0;
        end else begin
          count_q[r]      <= sum[SuspW] ? CountMax : sum[SuspW-1:0];
          count_cand_q[r] <= sum_cand[SuspW] ? CountMax : sum_cand[SuspW-1:0];
        end
      end
    end
  end

  // hand-over: every entry taken before the oldest pending evaluation has been counted
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_gen_q <= '0;
      pending_q <= '0;
    end else begin
      pending_q <= pending_q + PendingW'(eval_i) - PendingW'(snap_o);
      if (snap_o) begin
        cnt_gen_q <= cnt_gen_q + 1'b1;
      end
    end
  end

  always_comb begin
    snap_o = pending_q != '0 && ready_i && !issue && !charge_valid_q;
    for (int s = 0; s < SideStages; s++) begin
      snap_o = snap_o && !side_q[s].valid;
    end
  end

  // a held evaluation keeps the counts, so the next one adds to them
  assign clear = snap_o && !hold_i;

  // resources charged by each source tile, for the sources that report a stopped cycle
  logic [MaxTiles-1:0][MaxRes-1:0] source_q;
  logic [MaxTiles-1:0][MaxRes-1:0] source_next;

  always_comb begin
    source_next = source_q;
    for (int l = 0; l < Lanes; l++) begin
      source_next[charge_src_q[l]] = source_next[charge_src_q[l]] | charge_q[l];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      source_q <= '0;
    end else if (clear) begin
      source_q <= '0;
    end else begin
      source_q <= source_next;
    end
  end

  // sources with a charge, registered for the hold decision at the hand-over
  logic [MaxTiles-1:0] source_any_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      source_any_q <= '0;
    end else if (clear) begin
      source_any_q <= '0;
    end else begin
      for (int t = 0; t < MaxTiles; t++) begin
        source_any_q[t] <= source_next[t] != '0;
      end
    end
  end

  assign count_o      = count_q;
  assign count_cand_o = count_cand_q;
  assign cls_o        = cls_q;
  assign source_o     = source_q;
  assign source_any_o = source_any_q;

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */
  a_queue_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (QueuePtrW'(push_a_i) + QueuePtrW'(push_b_i)) <= QueuePtrW'(free_o));
  a_queue_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) used <= QueuePtrW'(QueueDepth));
  a_evals_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      eval_i |-> pending_q < PendingW'(EvalDepth));
  a_snap_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) snap_o |-> charge_q == '0);

  // the per-source vectors together hold exactly the resources with a count
  logic [MaxRes-1:0] source_any;
  logic [MaxRes-1:0] counted;

  always_comb begin
    source_any = '0;
    for (int t = 0; t < MaxTiles; t++) begin
      source_any = source_any | source_q[t];
    end
    for (int r = 0; r < MaxRes; r++) begin
      counted[r] = count_q[r] != '0;
    end
  end

  a_source_counted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) source_any == counted);

  logic [MaxTiles-1:0] source_seen;

  always_comb begin
    for (int t = 0; t < MaxTiles; t++) begin
      source_seen[t] = source_q[t] != '0;
    end
  end

  a_source_any :
  assert property (@(posedge clk_i) disable iff (!rst_ni) source_any_q == source_seen);

  logic [MaxRes-1:0] cand_over;

  always_comb begin
    for (int r = 0; r < MaxRes; r++) begin
      cand_over[r] = count_cand_q[r] > count_q[r];
    end
  end

  a_cand_within_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cand_over == '0);

  a_hold_at_snap :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_i |-> snap_o);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

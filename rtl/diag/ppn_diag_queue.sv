module ppn_diag_queue
  import ppn_pkg::*;
  import ppn_diag_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             push_a_i,
    input  logic                             push_b_i,
    input  ppn_diag_entry_t                  entry_a_i,
    input  ppn_diag_entry_t                  entry_b_i,
    output logic            [QueueFreeW-1:0] free_o,
    input  logic                             eval_i,
    input  logic                             ready_i,
    output logic                             snap_o,
    output logic            [     Lanes-1:0] lane_valid_o,
    output ppn_record_t     [     Lanes-1:0] lane_o,
    output logic            [    MaxRes-1:0] fence_o
);

  localparam int unsigned IndexW = $clog2(QueueDepth);
  localparam int unsigned QueuePtrW = IndexW + 1;
  localparam int unsigned GroupW = $clog2(RecordGroups);
  localparam logic [GroupW-1:0] LastGroup = GroupW'(RecordGroups - 1);
  localparam int unsigned PendingW = $clog2(EvalDepth + 1);
  localparam int unsigned BusyStages = ChargeLatency + 1;

  // report queue; the fence vector travels on with the records
  ppn_diag_entry_t mem_q[QueueDepth];
  logic [QueuePtrW-1:0] wr_q;
  logic [QueuePtrW-1:0] rd_q;
  logic [GroupW-1:0] group_q;

  logic [GenW-1:0] cnt_gen_q;
  logic [PendingW-1:0] pending_q;

  ppn_diag_entry_t head;
  logic [QueuePtrW-1:0] used;
  logic avail;
  logic issue;
  logic pop;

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
  ppn_record_t [Lanes-1:0] lane_record;
  ppn_record_t [Lanes-1:0] lane_q;
  logic [Lanes-1:0] lane_valid_q;
  logic [MaxRes-1:0] fence_q;

  for (genvar l = 0; l < Lanes; l++) begin : g_select
    assign lane_record[l] = head.records[Lanes*int'(group_q)+l];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_q       <= '0;
      lane_valid_q <= '0;
      fence_q      <= '0;
    end else begin
      for (int l = 0; l < Lanes; l++) begin
        lane_valid_q[l] <= issue && lane_record[l].route != '0;
        if (issue) begin
          lane_q[l] <= lane_record[l];
        end
      end
      if (issue) begin
        fence_q <= head.fence;
      end
    end
  end

  // records still in the lane registers, the decoders or the charge registers
  logic [BusyStages-1:0] busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
    end else begin
      busy_q <= {busy_q[BusyStages-2:0], issue};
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

  assign snap_o       = pending_q != '0 && ready_i && !issue && busy_q == '0;

  assign lane_valid_o = lane_valid_q;
  assign lane_o       = lane_q;
  assign fence_o      = fence_q;

`ifndef SYNTHESIS
  a_queue_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (QueuePtrW'(push_a_i) + QueuePtrW'(push_b_i)) <= QueuePtrW'(free_o));
  a_queue_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) used <= QueuePtrW'(QueueDepth));
  a_evals_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      eval_i |-> pending_q < PendingW'(EvalDepth));
`endif

endmodule

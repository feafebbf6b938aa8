module ppn_regs_fault_log
  import ppn_pkg::*;
#(
    parameter  int unsigned Depth  = 16,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  ppn_log_t              log_i,
    // a FAULT_LOG read completing now
    input  logic                  pop_i,
    output logic     [      31:0] head_o,
    output logic     [CountW-1:0] count_o,
    // entries dropped while full
    input  logic                  clear_dropped_i,
    output logic     [       7:0] dropped_o,
    output logic                  lost_o
);

  localparam int unsigned LogPtrW = $clog2(Depth);
  localparam int unsigned StoredW = $bits(ppn_log_t) - 1;
  localparam logic [CountW-1:0] FullCount = CountW'(Depth);

  if (Depth < 2 || Depth != 2 ** LogPtrW) begin : g_depth_check
    $error("ppn_regs_fault_log depth must be a power of two");
  end

  if ($bits(ppn_log_t) != 32) begin : g_width_check
    $error("ppn_regs_fault_log reads a log entry as one 32-bit word");
  end

  // the valid bit is not stored: every stored entry is valid
  logic [StoredW-1:0] mem_q[Depth];
  logic [LogPtrW-1:0] wptr_q;
  logic [LogPtrW-1:0] rptr_q;
  logic [CountW-1:0] count_q;
  logic [7:0] dropped_q;
  logic empty;
  logic full;
  logic push;
  logic pop;
  logic drop;

  assign empty = count_q == '0;
  assign full  = count_q == FullCount;
  assign pop   = pop_i && !empty;

  // a read frees the head on the tick a new entry arrives, so a full queue takes it
  assign push  = log_i.valid && (!full || pop);
  assign drop  = log_i.valid && full && !pop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wptr_q  <= '0;
      rptr_q  <= '0;
      count_q <= '0;
    end else begin
      if (push) begin
        wptr_q <= wptr_q + 1'b1;
      end
      if (pop) begin
        rptr_q <= rptr_q + 1'b1;
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      mem_q[wptr_q] <= log_i[StoredW-1:0];
    end
  end

  // drops, saturating; a drop on the tick of a clear counts as the first
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dropped_q <= '0;
      lost_o    <= 1'b0;
    end else begin
      lost_o <= drop;
      if (clear_dropped_i) begin
        dropped_q <= 8'(drop);
      end else if (drop && dropped_q != '1) begin
        dropped_q <= dropped_q + 1'b1;
      end
    end
  end

  assign head_o    = empty ? '0 : {1'b1, mem_q[rptr_q]};
  assign count_o   = count_q;
  assign dropped_o = dropped_q;

`ifndef SYNTHESIS
  a_count_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= FullCount);
  a_pointers_agree :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   LogPtrW'(wptr_q - rptr_q) == LogPtrW'(count_q));
  a_push_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> !full || pop);
  a_entry_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) log_i.valid |-> !$isunknown(log_i));
  a_drop_only_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drop |-> full);
`endif

endmodule

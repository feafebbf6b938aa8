module ppn_regs_mgr
  import ppn_pkg::*;
  import ppn_regs_pkg::*;
#(
    parameter int unsigned RecordsW = 4
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    // register access, a write accepted on this tick
    input  logic                                    write_i,
    input  logic         [ OffsetW-1:0]             offset_i,
    input  logic         [   TickW-1:0]             wdata_i,
    output logic         [        31:0]             rdata_o,
    // settings toward diagnosis and recovery
    output ppn_mgr_cfg_t                            mgr_cfg_o,
    output logic         [  MaxRes-1:0][  CtxW-1:0] event_table_o,
    // diagnosis
    input  logic         [RecordsW-1:0]             records_i,
    input  logic                                    named_valid_i,
    input  logic         [  ResIdW-1:0]             named_res_i,
    input  logic         [         2:0]             named_cls_i,
    input  logic                                    group_valid_i,
    input  logic         [         1:0]             group_count_i,
    input  logic         [         2:0][ResIdW-1:0] group_ids_i,
    output logic         [  ResIdW-1:0]             susp_addr_o,
    input  logic         [         7:0]             susp_i,
    input  logic                                    charged_valid_i,
    input  logic         [  MaxRes-1:0]             charged_i,
    // recovery and manager
    input  logic         [  MaxRes-1:0]             fence_i,
    input  logic         [    CtxW-1:0]             context_i,
    input  logic         [   ModeW-1:0]             mode_i
);

  localparam int unsigned RecordCountW = 32;
  localparam int unsigned FaultCountW = 16;
  localparam int unsigned GroupIds = 3;

  typedef struct packed {
    logic              valid;
    logic [2:0]        cls;
    logic [ResIdW-1:0] resource;
  } named_t;

  typedef struct packed {
    logic                            valid;
    logic [1:0]                      count;
    logic [GroupIds-1:0][ResIdW-1:0] ids;
  } group_t;

  // array access
  logic              count_access;
  logic              event_access;
  logic [ResIdW-1:0] index;
  logic              index_ok;

  assign index        = offset_i[ResIdW+1:2];
  assign index_ok     = 32'(index) < MaxRes;
  assign count_access = offset_i[OffsetW-1:ResIdW+2] == ArrayFaultCount && index_ok;
  assign event_access = offset_i[OffsetW-1:ResIdW+2] == ArrayFaultEvent && index_ok;

  // settings
  logic [ TickW-1:0] eval_tick_q   [     2];
  logic [       3:0] weight_q;
  logic [       3:0] decay_q;
  logic [       7:0] threshold_q;
  logic [       7:0] margin_q;
  logic [ResIdW-1:0] susp_sel_q;
  logic              fence_set_q;
  logic              fence_clear_q;
  logic [ResIdW-1:0] fence_id_q;
  logic [  CtxW-1:0] event_q       [MaxRes];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eval_tick_q[0] <= '0;
      eval_tick_q[1] <= '0;
      weight_q       <= DiagWeightReset;
      decay_q        <= DiagDecayReset;
      threshold_q    <= DiagThresholdReset;
      margin_q       <= DiagMarginReset;
      susp_sel_q     <= '0;
      fence_set_q    <= 1'b0;
      fence_clear_q  <= 1'b0;
      fence_id_q     <= '0;
    end else begin
      fence_set_q   <= 1'b0;
      fence_clear_q <= 1'b0;
      if (write_i) begin
        unique case (offset_i)
          RegEvalTick0: eval_tick_q[0] <= wdata_i[TickW-1:0];
          RegEvalTick1: eval_tick_q[1] <= wdata_i[TickW-1:0];
          RegDiagWeight: weight_q <= wdata_i[3:0];
          RegDiagDecay: decay_q <= wdata_i[3:0];
          RegDiagThreshold: threshold_q <= wdata_i[7:0];
          RegDiagMargin: margin_q <= wdata_i[7:0];
          RegDiagSuspSel: susp_sel_q <= wdata_i[ResIdW-1:0];
          RegFenceSet: begin
            fence_set_q <= 1'b1;
            fence_id_q  <= wdata_i[ResIdW-1:0];
          end
          RegFenceClear: begin
            fence_clear_q <= 1'b1;
            fence_id_q    <= wdata_i[ResIdW-1:0];
          end
          default: ;
        endcase
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int r = 0; r < MaxRes; r++) begin
        event_q[r] <= '0;
      end
    end else if (write_i && event_access) begin
      event_q[index] <= wdata_i[CtxW-1:0];
    end
  end

  always_comb begin
    mgr_cfg_o             = '0;
    mgr_cfg_o.weight      = weight_q;
    mgr_cfg_o.decay       = decay_q;
    mgr_cfg_o.threshold   = threshold_q;
    mgr_cfg_o.margin      = margin_q;
    mgr_cfg_o.eval_tick0  = eval_tick_q[0];
    mgr_cfg_o.eval_tick1  = eval_tick_q[1];
    mgr_cfg_o.fence_set   = fence_set_q;
    mgr_cfg_o.fence_clear = fence_clear_q;
    mgr_cfg_o.fence_id    = fence_id_q;
    for (int r = 0; r < MaxRes; r++) begin
      event_table_o[r] = event_q[r];
    end
  end

  assign susp_addr_o = susp_sel_q;

  // diagnosis results
  logic   [RecordCountW-1:0] records_q;
  logic   [  RecordCountW:0] records_sum;
  named_t                    named_q;
  group_t                    group_q;
  logic                      clear_records;

  assign clear_records = write_i && offset_i == RegDiagRecords;
  assign records_sum   = {1'b0, records_q} + (RecordCountW + 1)'(records_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      records_q <= '0;
      named_q   <= '0;
      group_q   <= '0;
    end else begin
      if (clear_records) begin
        records_q <= RecordCountW'(records_i);
      end else if (records_sum[RecordCountW]) begin
        records_q <= '1;
      end else begin
        records_q <= records_sum[RecordCountW-1:0];
      end
      if (named_valid_i) begin
        named_q <= '{valid: 1'b1, cls: named_cls_i, resource: named_res_i};
      end
      if (group_valid_i) begin
        group_q.valid  <= 1'b1;
        group_q.count  <= group_count_i;
        group_q.ids[0] <= group_ids_i[0];
        group_q.ids[1] <= group_ids_i[1];
        group_q.ids[2] <= group_count_i == 2'd3 ? group_ids_i[2] : '0;
      end
    end
  end

  // per-resource fault counters; a charge on the tick of a clear counts as the first
  logic [FaultCountW-1:0] fault_count_q[MaxRes];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int r = 0; r < MaxRes; r++) begin
        fault_count_q[r] <= '0;
      end
    end else begin
      for (int r = 0; r < MaxRes; r++) begin
        if (write_i && count_access && index == ResIdW'(r)) begin
          fault_count_q[r] <= FaultCountW'(charged_valid_i && charged_i[r]);
        end else if (charged_valid_i && charged_i[r] && fault_count_q[r] != '1) begin
          fault_count_q[r] <= fault_count_q[r] + 1'b1;
        end
      end
    end
  end

  // read data, zero for offsets owned elsewhere
  always_comb begin
    rdata_o = '0;
    if (count_access) begin
      rdata_o = 32'(fault_count_q[index]);
    end else if (event_access) begin
      rdata_o = 32'(event_q[index]);
    end else begin
      unique case (offset_i)
        RegEvalTick0: rdata_o = 32'(eval_tick_q[0]);
        RegEvalTick1: rdata_o = 32'(eval_tick_q[1]);
        RegDiagWeight: rdata_o = 32'(weight_q);
        RegDiagDecay: rdata_o = 32'(decay_q);
        RegDiagThreshold: rdata_o = 32'(threshold_q);
        RegDiagMargin: rdata_o = 32'(margin_q);
        RegDiagRecords: rdata_o = records_q;
        RegDiagNamed: begin
          rdata_o = {named_q.valid, 20'd0, named_q.cls, 1'b0, named_q.resource};
        end
        RegDiagGroup: begin
          rdata_o = {
            group_q.valid,
            5'd0,
            group_q.count,
            1'b0,
            group_q.ids[2],
            1'b0,
            group_q.ids[1],
            1'b0,
            group_q.ids[0]
          };
        end
        RegDiagSuspSel: rdata_o = 32'(susp_sel_q);
        RegDiagSusp: rdata_o = 32'(susp_i) & {32{32'(susp_sel_q) < MaxRes}};
        RegFenced0: rdata_o = fence_i[31:0];
        RegFenced1: rdata_o = fence_i[63:32];
        RegFenced2: rdata_o = 32'(fence_i[MaxRes-1:64]);
        RegContext: rdata_o = {21'd0, mode_i, context_i};
        default: ;
      endcase
    end
  end

`ifndef SYNTHESIS
  a_fence_pulses_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(fence_set_q && fence_clear_q));
  a_fence_id_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   fence_set_q || fence_clear_q |-> 32'(fence_id_q) < MaxRes);
  a_group_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   group_valid_i |-> group_count_i inside {2'd2, 2'd3});
  a_results_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {named_valid_i, group_valid_i, charged_valid_i, records_i}
  ));
`endif

endmodule

module ppn_mon_report
  import ppn_pkg::*;
  import ppn_mon_pkg::*;
#(
    parameter ppn_cfg_t    Cfg    = PpnDefaultCfg,
    parameter int unsigned TileId = 0
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       active_i,
    input  logic                       record_i,
    input  logic                       stopped_i,
    input  logic                       begin_i,
    input  logic                       tag_i,
    input  ppn_mon_result_t            result_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // only valid and port mark the cut-off
    input  ppn_inj_cmd_t               inj_cmd_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic            [CtxW-1:0] events_i,
    output ppn_payload_t               report_o,
    output ppn_msg_rx_t                report_local_o,
    output logic                       fail_o,
    output logic                       single_copy_o
);

  localparam int unsigned CountW = $clog2(ReportRecords + 1);
  localparam int unsigned OverflowW = 8;
  localparam int unsigned CountLsb = CtxW + OverflowW;
  localparam int unsigned StoppedBit = CountLsb + CountW;
  localparam int unsigned GoodLsb = DataW;

  if (RecordFieldLsb + ReportRecords * RecordW > MaxWords * DataW) begin : g_layout_check
    $error("ppn_mon_report records do not fit the payload");
  end

  // one cycle of results
  typedef struct packed {
    logic [MaxRes-1:0]                     good;
    logic [ReportRecords-1:0][RecordW-1:0] records;
    logic [CountW-1:0]                     count;
    logic [OverflowW-1:0]                  overflow;
    logic                                  stopped;
  } ppn_mon_cycle_t;

  function automatic ppn_mon_cycle_t add_failure(input ppn_mon_cycle_t base, input logic add,
                                                 input ppn_record_t record);
    ppn_mon_cycle_t result;
    result = base;
    if (add) begin
      if (base.count < CountW'(ReportRecords)) begin
        result.records[base.count] = record;
        result.count               = base.count + 1'b1;
      end else if (base.overflow != '1) begin
        result.overflow = base.overflow + 1'b1;
      end
    end
    return result;
  endfunction

  ppn_mon_cycle_t acc_q;
  ppn_mon_cycle_t rep_q;
  logic [CtxW-1:0] events_q;
  logic cut_done_q;
  logic fail_q;
  logic single_q;

  // failures go to the record list of their cycle
  ppn_record_t record;
  logic failure;
  logic good;
  logic result_old;

  assign failure    = result_i.valid && record_i && result_i.cls != 3'(ResultGood);
  assign good       = result_i.valid && record_i && result_i.cls == 3'(ResultGood);
  assign result_old = result_i.tag != tag_i;

  always_comb begin
    record       = '0;
    record.route = result_i.route;
    record.src   = result_i.src;
    record.cls   = 2'(result_i.cls - 1'b1);
  end

  // good paths through the shared decoder
  logic path_valid;
  logic [MaxRes-1:0] path;
  logic [PathDecLatency-1:0] path_tag_q;
  logic path_old;

  ppn_path_dec #(
      .Cfg(Cfg)
  ) u_path_dec (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(good),
      .src_i  (result_i.src),
      .route_i({2'(TurnEject), result_i.route}),
      .valid_o(path_valid),
      .path_o (path)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      path_tag_q <= '0;
    end else begin
      path_tag_q <= {path_tag_q[PathDecLatency-2:0], result_i.tag};
    end
  end

  assign path_old = path_tag_q[PathDecLatency-1] != tag_i;

  // swap at the boundary, where a late result of the previous cycle still lands in its report
  ppn_mon_cycle_t rep_base;
  ppn_mon_cycle_t acc_base;
  ppn_mon_cycle_t rep_next;
  ppn_mon_cycle_t acc_next;

  always_comb begin
    rep_base = begin_i ? acc_q : rep_q;
    acc_base = begin_i ? '0 : acc_q;
    rep_next = add_failure(rep_base, failure && result_old, record);
    acc_next = add_failure(acc_base, failure && !result_old, record);
    if (path_valid && path_old) begin
      rep_next.good = rep_next.good | path;
    end
    if (path_valid && !path_old) begin
      acc_next.good = acc_next.good | path;
    end
    if (stopped_i) begin
      acc_next.stopped = 1'b1;
    end
  end

  // the first report command of the cycle is the cut-off and samples the events
  logic cut_now;

  assign cut_now = active_i && inj_cmd_i.valid && inj_cmd_i.port == PortNumReport
                && (!cut_done_q || begin_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q      <= '0;
      rep_q      <= '0;
      events_q   <= '0;
      cut_done_q <= 1'b0;
      fail_q     <= 1'b0;
      single_q   <= 1'b0;
    end else begin
      fail_q   <= failure;
      single_q <= result_i.valid && record_i && result_i.single;
      if (!active_i) begin
        acc_q      <= '0;
        rep_q      <= '0;
        events_q   <= '0;
        cut_done_q <= 1'b0;
      end else begin
        acc_q      <= acc_next;
        rep_q      <= rep_next;
        cut_done_q <= cut_now || (cut_done_q && !begin_i);
        if (cut_now) begin
          events_q <= events_i;
        end else if (begin_i) begin
          events_q <= '0;
        end
      end
    end
  end

  // payload
  logic [MaxWords*DataW-1:0] flat;

  always_comb begin
    flat                   = '0;
    flat[CtxW-1:0]         = cut_now ? events_i : events_q;
    flat[CtxW+:OverflowW]  = rep_q.overflow;
    flat[CountLsb+:CountW] = rep_q.count;
    flat[StoppedBit]       = rep_q.stopped;
    flat[GoodLsb+:MaxRes]  = rep_q.good;
    for (int i = 0; i < ReportRecords; i++) begin
      flat[RecordFieldLsb+i*RecordW+:RecordW] = rep_q.records[i];
    end
  end

  assign report_o             = ppn_payload_t'(flat);
  assign report_local_o.valid = cut_now;
  assign report_local_o.src   = TileIdW'(TileId);
  assign report_local_o.words = report_o;
  assign fail_o               = fail_q;
  assign single_copy_o        = single_q;

`ifndef SYNTHESIS
  a_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   acc_q.count <= CountW'(ReportRecords) && rep_q.count <= CountW'(ReportRecords));
  a_unused_records_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rep_q.count < CountW'(ReportRecords) |-> rep_q.records[rep_q.count] == '0);
  a_overflow_after_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   acc_q.overflow != '0 |-> acc_q.count == CountW'(ReportRecords));
  a_failure_class :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   failure |-> result_i.cls inside {3'(ResultOmission), 3'(ResultCorruption),
                                                    3'(ResultDelay), 3'(ResultMisroute)});
  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {report_o, report_local_o.valid, fail_o, single_copy_o}
  ));
`endif

endmodule

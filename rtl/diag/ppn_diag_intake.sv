module ppn_diag_intake
  import ppn_pkg::*;
  import ppn_diag_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  ppn_msg_rx_t                         report_a_i,
    input  ppn_msg_rx_t                         report_b_i,
    input  logic                                open_i,
    input  logic                                boundary_i,
    input  logic                                eval_i,
    input  logic             [      MaxRes-1:0] fence_i,
    input  logic             [  QueueFreeW-1:0] free_i,
    output logic                                push_a_o,
    output logic                                push_b_o,
    output ppn_diag_entry_t                     entry_a_o,
    output ppn_diag_entry_t                     entry_b_o,
    output logic             [      MaxRes-1:0] good_o,
    output logic             [    MaxTiles-1:0] stopped_o,
    output logic             [    MaxTiles-1:0] silent_o,
    output ppn_diag_events_t                    events_o,
    output logic             [RecordCountW-1:0] records_o
);

  localparam int unsigned FieldW = 4;
  localparam logic [FieldW-1:0] MaxRecords = FieldW'(ReportRecords);

  typedef struct packed {
    logic [DataW-22:0] spare;
    logic              stopped;
    logic [FieldW-1:0] records;
    logic [7:0]        overflow;
    logic [CtxW-1:0]   events;
  } word0_t;

  logic [MaxTiles-1:0] taken_q;
  logic [MaxTiles-1:0] taken_now;
  logic [MaxRes-1:0] good_q;
  logic [MaxTiles-1:0] stopped_q;
  logic [GenW-1:0] gen_q;
  ppn_diag_events_t events_q;
  logic [RecordCountW-1:0] records_q;

  /* verilator lint_off UNUSEDSIGNAL */
  // the overflow count is for firmware only
  word0_t word0_a;
  word0_t word0_b;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [MaxRes-1:0] good_a;
  logic [MaxRes-1:0] good_b;
  logic [FieldW-1:0] count_a;
  logic [FieldW-1:0] count_b;
  logic want_a;
  logic want_b;
  logic take_a;
  logic take_b;

  assign word0_a = word0_t'(report_a_i.words[0]);
  assign word0_b = word0_t'(report_b_i.words[0]);
  assign good_a = {report_a_i.words[2][MaxRes-DataW-1:0], report_a_i.words[1]};
  assign good_b = {report_b_i.words[2][MaxRes-DataW-1:0], report_b_i.words[1]};
  assign count_a = (word0_a.records > MaxRecords) ? MaxRecords : word0_a.records;
  assign count_b = (word0_b.records > MaxRecords) ? MaxRecords : word0_b.records;

  // first copy per tile and cycle; on one tick attachment A goes first
  assign taken_now = boundary_i ? '0 : taken_q;
  assign want_a = report_a_i.valid && open_i && !taken_now[report_a_i.src];
  assign want_b = report_b_i.valid && open_i && !taken_now[report_b_i.src]
      && !(want_a && report_a_i.src == report_b_i.src);
  assign take_a = want_a && free_i != '0;
  assign take_b = want_b && free_i > QueueFreeW'(take_a);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q   <= '0;
      good_q    <= '0;
      stopped_q <= '0;
      gen_q     <= '0;
      events_q  <= '0;
      records_q <= '0;
    end else begin
      taken_q <= taken_now;
      if (take_a) begin
        taken_q[report_a_i.src] <= 1'b1;
      end
      if (take_b) begin
        taken_q[report_b_i.src] <= 1'b1;
      end

      // the evaluation samples the good vector and the stopped sources on its tick, when nothing
      // is taken
      if (eval_i) begin
        good_q    <= '0;
        stopped_q <= '0;
        gen_q     <= gen_q + 1'b1;
      end else begin
        good_q <= good_q | (take_a ? good_a : '0) | (take_b ? good_b : '0);
        if (take_a && word0_a.stopped) begin
          stopped_q[report_a_i.src] <= 1'b1;
        end
        if (take_b && word0_b.stopped) begin
          stopped_q[report_b_i.src] <= 1'b1;
        end
      end

      events_q.valid <= take_a || take_b;
      events_q.events <= (take_a ? word0_a.events : '0) | (take_b ? word0_b.events : '0);
      records_q <= RecordCountW'(take_a ? count_a : '0) + RecordCountW'(take_b ? count_b : '0);
    end
  end

  // queue entries: the record field of the payload and the fence vector of the take tick
  /* verilator lint_off UNUSEDSIGNAL */
  logic [MaxWords*DataW-1:0] payload_a;
  logic [MaxWords*DataW-1:0] payload_b;
  /* verilator lint_on UNUSEDSIGNAL */

  assign payload_a = report_a_i.words;
  assign payload_b = report_b_i.words;
  assign entry_a_o.gen = gen_q;
  assign entry_a_o.fence = fence_i;
  assign entry_a_o.records = payload_a[RecordFieldLsb+:ReportRecords*RecordW];
  assign entry_b_o.gen = gen_q;
  assign entry_b_o.fence = fence_i;
  assign entry_b_o.records = payload_b[RecordFieldLsb+:ReportRecords*RecordW];

  assign push_a_o  = take_a;
  assign push_b_o  = take_b;
  assign good_o    = good_q;
  assign stopped_o = stopped_q;
  assign silent_o  = ~taken_now;
  assign events_o  = events_q;
  assign records_o = records_q;

`ifndef SYNTHESIS
  a_take_before_eval :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (take_a || take_b) |-> !eval_i);
  a_one_copy_per_tile :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (take_a && take_b) |-> report_a_i.src != report_b_i.src);
  a_events_only_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !events_o.valid |-> events_o.events == '0);
`endif

endmodule

module ppn_mon
  import ppn_pkg::*;
  import ppn_mon_pkg::*;
#(
    parameter ppn_cfg_t    Cfg    = PpnDefaultCfg,
    parameter int unsigned TileId = 0
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */
    // the tick and cycle are read, not now
    input  ppn_time_t                         time_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                              running_i,
    input  logic                              bank_i,
    input  logic              [    ModeW-1:0] mode_i,
    input  logic                              tt_stopped_i,
    input  ppn_inj_cmd_t                      inj_cmd_i,
    input  logic              [     CtxW-1:0] events_i,
    output logic                              rx_req_o,
    output logic              [BankAddrW-1:0] rx_addr_o,
    input  logic                              rx_gnt_i,
    input  logic                              rx_rsp_valid_i,
    input  logic              [   EntryW-1:0] rx_rsp_data_i,
    input  logic                              rx_rsp_fatal_i,
    input  ppn_arrival_head_t                 arrival_head_i,
    input  ppn_arrival_end_t                  arrival_end_i,
    input  logic                              sync_mismatch_i,
    output logic              [          2:0] rx_class_o,
    output logic                              rx_paired_o,
    output logic                              rx_veto_o,
    output logic                              single_copy_o,
    output logic                              timed_ok_o,
    output ppn_payload_t                      report_o,
    output ppn_msg_rx_t                       report_local_o,
    output logic                              fail_o,
    output logic                              overrun_o
);

  // cycle control
  logic cycle_begin;
  logic active_q;
  logic active;
  logic suspend_q;
  logic check;
  logic record;
  logic walk_start;
  logic walk_abort;
  logic walk_overrun;
  logic walk_busy;
  logic overrun_q;

  // the scheduler's running flag rises one tick after cycle 0 begins
  assign cycle_begin = time_i.running && time_i.boundary && (running_i || time_i.cycle == '0);
  assign active      = time_i.running && (active_q || cycle_begin);
  assign check       = active && !tt_stopped_i && !(suspend_q && !cycle_begin);
  assign record      = active && !tt_stopped_i;
  assign walk_start  = cycle_begin && !tt_stopped_i;
  assign walk_abort  = !check && !walk_start;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q  <= 1'b0;
      suspend_q <= 1'b0;
      overrun_q <= 1'b0;
    end else begin
      if (!time_i.running) begin
        active_q <= 1'b0;
      end else if (cycle_begin) begin
        active_q <= 1'b1;
      end
      if (cycle_begin || !active) begin
        suspend_q <= 1'b0;
      end
      if (walk_overrun && check) begin
        suspend_q <= 1'b1;
      end
      // a list still being read at the boundary left expectations unarmed
      overrun_q <= (walk_overrun && check) || (cycle_begin && walk_busy && active_q);
    end
  end

  // RX list walker
  logic free_now;
  logic free_next;
  logic arm;
  ppn_msg_entry_t arm_entry;
  logic arm_paired;
  logic arm_copy;

  ppn_mon_walk u_walk (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (walk_start),
      .abort_i       (walk_abort),
      .bank_i        (bank_i),
      .mode_i        (mode_i),
      .tick_i        (time_i.tick),
      .free_now_i    (free_now),
      .free_next_i   (free_next),
      .rx_req_o      (rx_req_o),
      .rx_addr_o     (rx_addr_o),
      .rx_gnt_i      (rx_gnt_i),
      .rx_rsp_valid_i(rx_rsp_valid_i),
      .rx_rsp_data_i (rx_rsp_data_i),
      .rx_rsp_fatal_i(rx_rsp_fatal_i),
      .arm_o         (arm),
      .arm_entry_o   (arm_entry),
      .arm_paired_o  (arm_paired),
      .arm_copy_o    (arm_copy),
      .overrun_o     (walk_overrun),
      .busy_o        (walk_busy)
  );

  // expectations, arrivals and classes
  ppn_mon_result_t result;

  ppn_mon_table #(
      .TileId(TileId)
  ) u_table (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .tick_i         (time_i.tick),
      .seq_i          (time_i.cycle[SeqW-1:0]),
      .mode_i         (mode_i),
      .check_i        (check),
      .begin_i        (cycle_begin),
      .arm_i          (arm && check),
      .arm_entry_i    (arm_entry),
      .arm_paired_i   (arm_paired),
      .arm_copy_i     (arm_copy),
      .free_now_o     (free_now),
      .free_next_o    (free_next),
      .arrival_head_i (arrival_head_i),
      .arrival_end_i  (arrival_end_i),
      .sync_mismatch_i(sync_mismatch_i),
      .rx_class_o     (rx_class_o),
      .rx_paired_o    (rx_paired_o),
      .rx_veto_o      (rx_veto_o),
      .timed_ok_o     (timed_ok_o),
      .result_o       (result)
  );

  // accumulated cycle and report
  ppn_mon_report #(
      .Cfg   (Cfg),
      .TileId(TileId)
  ) u_report (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .active_i      (active),
      .record_i      (record),
      .stopped_i     (tt_stopped_i),
      .begin_i       (cycle_begin),
      .tag_i         (time_i.cycle[0]),
      .result_i      (result),
      .inj_cmd_i     (inj_cmd_i),
      .events_i      (events_i),
      .report_o      (report_o),
      .report_local_o(report_local_o),
      .fail_o        (fail_o),
      .single_copy_o (single_copy_o)
  );

  assign overrun_o = overrun_q;

`ifndef SYNTHESIS
  // assertions sample the reset on the clock, which verilator takes for a synchronous reset
  /* verilator lint_off SYNCASYNCNET */
  a_idle_before_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !active |-> !rx_req_o && !timed_ok_o);
  a_stopped_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   tt_stopped_i |-> !timed_ok_o && rx_class_o == 3'(ResultGood) && !rx_req_o);
  a_cut_off_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   report_local_o.valid |-> inj_cmd_i.valid && inj_cmd_i.port == PortNumReport);
  a_pair_checked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rx_paired_o |-> check);
  a_veto_only_paired :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rx_veto_o |-> rx_paired_o);
  a_single_with_result :
  assert property (@(posedge clk_i) disable iff (!rst_ni) single_copy_o |-> $past(result.valid));
  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {
        rx_req_o,
        rx_class_o,
        rx_paired_o,
        rx_veto_o,
        single_copy_o,
        timed_ok_o,
        report_local_o.valid,
        fail_o,
        overrun_o
      }
  ));
  a_addr_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rx_req_o |-> !$isunknown(rx_addr_o));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

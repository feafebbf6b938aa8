module ppn_diag
  import ppn_pkg::*;
  import ppn_diag_pkg::*;
#(
    parameter ppn_cfg_t Cfg = PpnDefaultCfg
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  ppn_msg_rx_t                         report_a_i,
    input  ppn_msg_rx_t                         report_b_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // only running, boundary and tick are needed
    input  ppn_time_t                           time_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                bank_i,
    input  ppn_mgr_cfg_t                        cfg_i,
    input  logic             [      MaxRes-1:0] fence_i,
    output ppn_diag_name_t                      named_o,
    output ppn_diag_group_t                     group_o,
    output ppn_diag_events_t                    report_events_o,
    output logic             [      MaxRes-1:0] charged_o,
    output logic                                charged_valid_o,
    output logic             [RecordCountW-1:0] records_o,
    input  logic             [      ResIdW-1:0] susp_addr_i,
    output logic             [       SuspW-1:0] susp_o
);

  // intake window and evaluation tick of the running bank
  logic [TickW-1:0] eval_tick;
  logic open;
  logic boundary;
  logic eval;

  assign eval_tick = bank_i ? cfg_i.eval_tick1 : cfg_i.eval_tick0;
  assign open = time_i.running && time_i.tick < eval_tick;
  assign boundary = time_i.running && time_i.boundary;
  assign eval = time_i.running && time_i.tick == eval_tick;

  logic push_a;
  logic push_b;
  ppn_diag_entry_t entry_a;
  ppn_diag_entry_t entry_b;
  logic [QueueFreeW-1:0] free;
  logic [MaxRes-1:0] good;
  logic [MaxTiles-1:0] stopped;
  logic [MaxTiles-1:0][MaxRes-1:0] source;
  logic snap;
  logic ready;
  logic [MaxRes-1:0][SuspW-1:0] count;
  logic [MaxRes-1:0][1:0] cls;

  ppn_diag_intake u_intake (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .report_a_i(report_a_i),
      .report_b_i(report_b_i),
      .open_i    (open),
      .boundary_i(boundary),
      .eval_i    (eval),
      .fence_i   (fence_i),
      .free_i    (free),
      .push_a_o  (push_a),
      .push_b_o  (push_b),
      .entry_a_o (entry_a),
      .entry_b_o (entry_b),
      .good_o    (good),
      .stopped_o (stopped),
      .events_o  (report_events_o),
      .records_o (records_o)
  );

  ppn_diag_count #(
      .Cfg(Cfg)
  ) u_count (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .push_a_i (push_a),
      .push_b_i (push_b),
      .entry_a_i(entry_a),
      .entry_b_i(entry_b),
      .free_o   (free),
      .eval_i   (eval),
      .ready_i  (ready),
      .snap_o   (snap),
      .count_o  (count),
      .cls_o    (cls),
      .source_o (source)
  );

  ppn_diag_eval #(
      .Cfg(Cfg)
  ) u_eval (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg_i),
      .eval_i         (eval),
      .good_i         (good),
      .stopped_i      (stopped),
      .fence_i        (fence_i),
      .snap_i         (snap),
      .ready_o        (ready),
      .count_i        (count),
      .cls_i          (cls),
      .source_i       (source),
      .susp_addr_i    (susp_addr_i),
      .susp_o         (susp_o),
      .named_o        (named_o),
      .group_o        (group_o),
      .charged_o      (charged_o),
      .charged_valid_o(charged_valid_o)
  );

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */
  a_inputs_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !$isunknown({report_a_i.valid, report_b_i.valid, time_i.running}));
  a_charged_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) charged_valid_o |=> !charged_valid_o);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

module ppn_sched
  import ppn_pkg::*;
#(
    parameter ppn_cfg_t    Cfg    = PpnDefaultCfg,
    parameter int unsigned TileId = 0
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  ppn_ctl_t                 ctl_i,
    input  ppn_time_t                time_i,
    input  logic         [ CtxW-1:0] context_i,
    input  logic                     decision_ok_i,
    input  ppn_cfg_req_t             cfg_req_i,
    output ppn_cfg_rsp_t             cfg_rsp_o,
    output ppn_inj_cmd_t             inj_cmd_o,
    output logic         [TickW-1:0] cycle_last_o,
    output logic                     running_o,
    output logic                     bank_o,
    output logic                     bank_valid_o,
    output logic         [ModeW-1:0] mode_o,
    output logic                     tt_stopped_o,
    output logic                     overrun_o,
    output logic                     ecc_corrected_o,
    output logic                     ecc_fatal_o,
    output logic                     power_valid_o,
    output logic         [      1:0] power_op_o,
    output logic         [      3:0] power_level_o
);

  // one walker port today; the monitor's RX walker becomes the second
  localparam int unsigned Walkers = 1;
  localparam int unsigned TagW = 1;
  localparam logic [TagW-1:0] TagTx = 1'b0;
  localparam logic [TagW-1:0] TagBranch = 1'b1;

  logic                                        restart;
  logic                                        cycle_start;
  logic                                        fetch_bank;

  logic         [  Walkers-1:0]                walk_req;
  logic         [  Walkers-1:0][BankAddrW-1:0] walk_addr;
  logic         [  Walkers-1:0][     TagW-1:0] walk_tag;
  logic         [  Walkers-1:0]                walk_gnt;
  logic         [  Walkers-1:0]                walk_rsp_valid;
  logic         [     TagW-1:0]                walk_rsp_tag;
  logic         [   EntryW-1:0]                walk_rsp_data;
  logic                                        walk_rsp_fatal;

  logic                                        tx_req;
  logic         [BankAddrW-1:0]                tx_addr;
  logic                                        tx_gnt;
  logic                                        tx_rsp_valid;
  logic                                        br_req;
  logic         [BankAddrW-1:0]                br_addr;
  logic                                        br_gnt;
  logic                                        br_rsp_valid;

  logic                                        decide;
  logic         [    ModeW-1:0]                decide_mode;
  logic                                        decide_skip;
  logic                                        list_start;
  logic         [     PtrW-1:0]                list_root;
  logic                                        list_bank;
  logic                                        tx_overrun;
  logic                                        tx_fatal;
  logic                                        br_overrun;
  logic                                        br_fatal;
  ppn_inj_cmd_t                                tx_inj_cmd;
  logic                                        tx_power_valid;

  ppn_sched_ctl u_ctl (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .ctl_i        (ctl_i),
      .time_i       (time_i),
      .decide_i     (decide),
      .decide_mode_i(decide_mode),
      .decide_skip_i(decide_skip),
      .overrun_i    (tx_overrun || br_overrun),
      .fatal_i      (tx_fatal || br_fatal),
      .restart_o    (restart),
      .cycle_start_o(cycle_start),
      .fetch_bank_o (fetch_bank),
      .cycle_last_o (cycle_last_o),
      .running_o    (running_o),
      .bank_o       (bank_o),
      .bank_valid_o (bank_valid_o),
      .mode_o       (mode_o),
      .tt_stopped_o (tt_stopped_o),
      .overrun_o    (overrun_o),
      .ecc_fatal_o  (ecc_fatal_o)
  );

  ppn_sched_branch u_branch (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .restart_i    (restart),
      .cycle_start_i(cycle_start),
      .time_i       (time_i),
      .mode_i       (mode_o),
      .bank_i       (bank_o),
      .fetch_bank_i (fetch_bank),
      .context_i    (context_i),
      .decision_ok_i(decision_ok_i),
      .req_o        (br_req),
      .addr_o       (br_addr),
      .gnt_i        (br_gnt),
      .rsp_valid_i  (br_rsp_valid),
      .rsp_data_i   (walk_rsp_data),
      .rsp_fatal_i  (walk_rsp_fatal),
      .decide_o     (decide),
      .decide_mode_o(decide_mode),
      .decide_skip_o(decide_skip),
      .list_start_o (list_start),
      .list_root_o  (list_root),
      .list_bank_o  (list_bank),
      .overrun_o    (br_overrun),
      .fatal_o      (br_fatal)
  );

  ppn_sched_tx u_tx (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (ctl_i.start),
      .list_start_i (list_start && !restart),
      .list_root_i  (list_root),
      .list_bank_i  (list_bank),
      .cycle_start_i(cycle_start),
      .time_i       (time_i),
      .mode_i       (mode_o),
      .req_o        (tx_req),
      .addr_o       (tx_addr),
      .gnt_i        (tx_gnt),
      .rsp_valid_i  (tx_rsp_valid),
      .rsp_data_i   (walk_rsp_data),
      .rsp_fatal_i  (walk_rsp_fatal),
      .inj_cmd_o    (tx_inj_cmd),
      .power_valid_o(tx_power_valid),
      .power_op_o   (power_op_o),
      .power_level_o(power_level_o),
      .overrun_o    (tx_overrun),
      .fatal_o      (tx_fatal)
  );

  // branch walk first, it runs against the cycle end
  assign walk_req[0]  = br_req || tx_req;
  assign walk_addr[0] = br_req ? br_addr : tx_addr;
  assign walk_tag[0]  = br_req ? TagBranch : TagTx;
  assign br_gnt       = walk_gnt[0] && br_req;
  assign tx_gnt       = walk_gnt[0] && !br_req;
  assign br_rsp_valid = walk_rsp_valid[0] && walk_rsp_tag == TagBranch;
  assign tx_rsp_valid = walk_rsp_valid[0] && walk_rsp_tag == TagTx;

  ppn_sched_ram #(
      .Cfg    (Cfg),
      .TileId (TileId),
      .Walkers(Walkers),
      .TagW   (TagW)
  ) u_ram (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .walk_req_i      (walk_req),
      .walk_addr_i     (walk_addr),
      .walk_tag_i      (walk_tag),
      .walk_gnt_o      (walk_gnt),
      .walk_rsp_valid_o(walk_rsp_valid),
      .walk_rsp_tag_o  (walk_rsp_tag),
      .walk_rsp_data_o (walk_rsp_data),
      .walk_rsp_fatal_o(walk_rsp_fatal),
      .cfg_req_i       (cfg_req_i),
      .cfg_rsp_o       (cfg_rsp_o),
      .ecc_corrected_o (ecc_corrected_o)
  );

  // a stopped tile starts no TT message, and a restart cancels a fire already registered
  always_comb begin
    inj_cmd_o       = tx_inj_cmd;
    inj_cmd_o.valid = tx_inj_cmd.valid && !tt_stopped_o && (running_o || cycle_start);
    power_valid_o   = tx_power_valid && (running_o || cycle_start);
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */
  assert property (@(posedge clk_i) disable iff (!rst_ni) inj_cmd_o.valid |-> tx_inj_cmd.valid);
  assert property (@(posedge clk_i) disable iff (!rst_ni) inj_cmd_o.valid |-> time_i.running);
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({br_gnt, tx_gnt}));
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(inj_cmd_o.valid && tt_stopped_o));
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {inj_cmd_o.valid, power_valid_o, running_o, bank_valid_o}
  ));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

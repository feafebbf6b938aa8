module ppn_sched
  import ppn_pkg::*;
#(
    parameter ppn_cfg_t    Cfg    = PpnDefaultCfg,
    parameter int unsigned TileId = 0
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  ppn_ctl_t                     ctl_i,
    input  ppn_time_t                    time_i,
    input  ppn_time_t                    time_next_i,
    input  logic         [     CtxW-1:0] context_i,
    input  logic                         decision_ok_i,
    input  logic                         decision_heard_i,
    input  logic         [    ModeW-1:0] decision_mode_i,
    output logic                         branch_now_o,
    output logic         [    TickW-1:0] branch_instant_o,
    output logic                         mode_agreed_o,
    input  ppn_cfg_req_t                 cfg_req_i,
    output ppn_cfg_rsp_t                 cfg_rsp_o,
    input  logic                         rx_req_i,
    input  logic         [BankAddrW-1:0] rx_addr_i,
    output logic                         rx_gnt_o,
    output logic                         rx_rsp_valid_o,
    output logic         [   EntryW-1:0] rx_rsp_data_o,
    output logic                         rx_rsp_fatal_o,
    output ppn_inj_cmd_t                 inj_cmd_o,
    output logic                         decision_slot_o,
    output logic         [    TickW-1:0] cycle_last_o,
    output logic                         running_o,
    output logic                         active_o,
    output logic                         waiting_o,
    output logic                         bank_o,
    output logic                         bank_valid_o,
    output logic         [    ModeW-1:0] mode_o,
    output logic                         tt_stopped_o,
    output logic                         overrun_o,
    output logic                         ecc_corrected_o,
    output logic                         ecc_fatal_o,
    output logic                         power_valid_o,
    output logic         [          1:0] power_op_o,
    output logic         [          3:0] power_level_o
);

  // the scheduler's own walks on port 0, the monitor's RX walker on port 1
  localparam int unsigned Walkers = 2;
  localparam int unsigned PortSched = 0;
  localparam int unsigned PortRx = 1;
  localparam int unsigned TagW = 1;
  localparam logic [TagW-1:0] TagTx = 1'b0;
  localparam logic [TagW-1:0] TagBranch = 1'b1;

  logic                                          restart;
  logic                                          cycle_start;
  logic                                          fetch_bank;

  logic         [    Walkers-1:0]                walk_req;
  logic         [    Walkers-1:0]                walk_prio;
  logic         [    Walkers-1:0][BankAddrW-1:0] walk_addr;
  logic         [    Walkers-1:0][     TagW-1:0] walk_tag;
  logic         [    Walkers-1:0]                walk_gnt;
  logic         [    Walkers-1:0]                walk_rsp_valid;
  logic         [       TagW-1:0]                walk_rsp_tag;
  logic         [     EntryW-1:0]                walk_rsp_data;
  logic                                          walk_rsp_fatal;

  logic                                          tx_req;
  logic                                          tx_fast;
  logic         [  BankAddrW-1:0]                tx_addr;
  logic                                          tx_gnt;
  logic                                          tx_rsp_valid;
  logic                                          br_req;
  logic                                          br_urgent;
  logic                                          br_first;
  logic         [  BankAddrW-1:0]                br_addr;
  logic                                          br_gnt;
  logic                                          br_rsp_valid;

  logic                                          decide;
  logic         [      ModeW-1:0]                decide_mode;
  logic                                          decide_skip;
  logic                                          list_start;
  logic         [       PtrW-1:0]                list_root;
  logic         [PortNumSync-1:0]                list_pairs;
  logic                                          list_bank;
  logic                                          tx_overrun;
  logic                                          tx_fatal;
  logic                                          br_overrun;
  logic                                          br_fatal;
  logic                                          cycle_start_ahead;
  logic                                          running_ahead;
  logic                                          late_ahead;
  logic                                          active;
  logic                                          waiting;
  logic                                          agreed;
  logic         [      ModeW-1:0]                mode_ahead;
  logic                                          tt_stopped_ahead;
  ppn_inj_cmd_t                                  tx_inj_cmd;
  logic                                          tx_power_valid;
  logic         [            1:0]                tx_power_op;
  logic         [            3:0]                tx_power_level;
  logic                                          fire_open;
  logic                                          rx_fatal_q;

  ppn_sched_ctl u_ctl (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .ctl_i              (ctl_i),
      .time_i             (time_i),
      .time_next_i        (time_next_i),
      .decide_i           (decide),
      .decide_mode_i      (decide_mode),
      .decide_skip_i      (decide_skip),
      .overrun_i          (tx_overrun || br_overrun),
      .fatal_i            (tx_fatal || br_fatal || rx_fatal_q),
      .restart_o          (restart),
      .cycle_start_o      (cycle_start),
      .fetch_bank_o       (fetch_bank),
      .cycle_last_o       (cycle_last_o),
      .running_o          (running_o),
      .active_o           (active),
      .waiting_o          (waiting),
      .bank_o             (bank_o),
      .bank_valid_o       (bank_valid_o),
      .mode_o             (mode_o),
      .tt_stopped_o       (tt_stopped_o),
      .overrun_o          (overrun_o),
      .ecc_fatal_o        (ecc_fatal_o),
      .cycle_start_ahead_o(cycle_start_ahead),
      .running_ahead_o    (running_ahead),
      .late_ahead_o       (late_ahead),
      .mode_ahead_o       (mode_ahead),
      .tt_stopped_ahead_o (tt_stopped_ahead)
  );

  ppn_sched_branch u_branch (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .restart_i       (restart),
      .cycle_start_i   (cycle_start),
      .active_i        (running_o || waiting),
      .waiting_i       (waiting),
      .stopped_i       (tt_stopped_o),
      .time_i          (time_i),
      .cycle_last_i    (cycle_last_o),
      .mode_i          (mode_o),
      .bank_i          (bank_o),
      .fetch_bank_i    (fetch_bank),
      .context_i       (context_i),
      .decision_ok_i   (decision_ok_i),
      .decision_heard_i(decision_heard_i),
      .decision_mode_i (decision_mode_i),
      .req_o           (br_req),
      .req_urgent_o    (br_urgent),
      .addr_o          (br_addr),
      .gnt_i           (br_gnt),
      .rsp_valid_i     (br_rsp_valid),
      .rsp_data_i      (walk_rsp_data),
      .rsp_fatal_i     (walk_rsp_fatal),
      .decide_o        (decide),
      .decide_mode_o   (decide_mode),
      .decide_skip_o   (decide_skip),
      .list_start_o    (list_start),
      .list_root_o     (list_root),
      .list_pairs_o    (list_pairs),
      .list_bank_o     (list_bank),
      .branch_now_o    (branch_now_o),
      .branch_instant_o(branch_instant_o),
      .agreed_o        (agreed),
      .overrun_o       (br_overrun),
      .fatal_o         (br_fatal)
  );

  ppn_sched_tx u_tx (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .flush_i            (ctl_i.start),
      .list_start_i       (list_start && !restart),
      .list_root_i        (list_root),
      .list_bank_i        (list_bank),
      .list_pairs_i       (list_pairs),
      .hold_i             (tt_stopped_o),
      .cycle_start_i      (cycle_start),
      .cycle_start_ahead_i(cycle_start_ahead),
      .time_i             (time_i),
      .time_next_i        (time_next_i),
      .mode_i             (mode_o),
      .mode_ahead_i       (mode_ahead),
      .req_o              (tx_req),
      .req_fast_o         (tx_fast),
      .addr_o             (tx_addr),
      .gnt_i              (tx_gnt),
      .rsp_valid_i        (tx_rsp_valid),
      .rsp_data_i         (walk_rsp_data),
      .rsp_fatal_i        (walk_rsp_fatal),
      .inj_cmd_ahead_o    (tx_inj_cmd),
      .power_valid_ahead_o(tx_power_valid),
      .power_op_ahead_o   (tx_power_op),
      .power_level_ahead_o(tx_power_level),
      .overrun_o          (tx_overrun),
      .fatal_o            (tx_fatal)
  );

  // branch walk first, it runs against the cycle end; the next chain's first entry waits for
  // the TX root, which is needed sooner; a TX read asked for on its predecessor's response tick
  // goes ahead of the RX walker, which keeps the TX walker at one entry every two ticks
  assign br_first             = br_req && (br_urgent || !tx_req);
  assign walk_req[PortSched]  = br_req || tx_req;
  assign walk_prio[PortSched] = tx_fast && !br_first;
  assign walk_addr[PortSched] = br_first ? br_addr : tx_addr;
  assign walk_tag[PortSched]  = br_first ? TagBranch : TagTx;
  assign br_gnt               = walk_gnt[PortSched] && br_first;
  assign tx_gnt               = walk_gnt[PortSched] && !br_first;
  assign br_rsp_valid         = walk_rsp_valid[PortSched] && walk_rsp_tag == TagBranch;
  assign tx_rsp_valid         = walk_rsp_valid[PortSched] && walk_rsp_tag == TagTx;

  // monitor's RX walker
  assign walk_req[PortRx]     = rx_req_i;
  assign walk_prio[PortRx]    = 1'b0;
  assign walk_addr[PortRx]    = rx_addr_i;
  assign walk_tag[PortRx]     = TagTx;
  assign rx_gnt_o             = walk_gnt[PortRx];
  assign rx_rsp_valid_o       = walk_rsp_valid[PortRx];
  assign rx_rsp_data_o        = walk_rsp_data;
  assign rx_rsp_fatal_o       = walk_rsp_fatal;

  // an uncorrectable RX entry stops TT like one of the scheduler's own
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_fatal_q <= 1'b0;
    end else begin
      rx_fatal_q <= rx_rsp_valid_o && rx_rsp_fatal_o;
    end
  end

  ppn_sched_ram #(
      .Cfg    (Cfg),
      .TileId (TileId),
      .Walkers(Walkers),
      .TagW   (TagW)
  ) u_ram (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .walk_req_i      (walk_req),
      .walk_prio_i     (walk_prio),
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

  // fires are registered a tick ahead of their instant, so the injector starts from a register;
  // a stopped tile starts no TT message, and a restart cancels a fire
  ppn_inj_cmd_t       inj_cmd_q;
  logic               decision_slot_q;
  logic               power_valid_q;
  logic         [1:0] power_op_q;
  logic         [3:0] power_level_q;

  assign fire_open = (running_ahead || cycle_start_ahead) && !late_ahead;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inj_cmd_q       <= '0;
      decision_slot_q <= 1'b0;
      power_valid_q   <= 1'b0;
      power_op_q      <= '0;
      power_level_q   <= '0;
    end else begin
      inj_cmd_q       <= tx_inj_cmd;
      inj_cmd_q.valid <= tx_inj_cmd.valid && !tt_stopped_ahead && fire_open;
      // decision slots count on a stopped tile too
      decision_slot_q <= tx_inj_cmd.valid && tx_inj_cmd.port == PortNumDecision && fire_open;
      power_valid_q   <= tx_power_valid && fire_open;
      if (tx_power_valid) begin
        power_op_q    <= tx_power_op;
        power_level_q <= tx_power_level;
      end
    end
  end

  // a waiting tile has no mode of its own yet, so it counts no lost decision
  assign active_o        = active;
  assign waiting_o       = waiting;
  assign mode_agreed_o   = agreed && running_o;
  assign inj_cmd_o       = inj_cmd_q;
  assign decision_slot_o = decision_slot_q;
  assign power_valid_o   = power_valid_q;
  assign power_op_o      = power_op_q;
  assign power_level_o   = power_level_q;

`ifndef SYNTHESIS
  logic rx_pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_pending_q <= 1'b0;
    end else if (rx_gnt_o) begin
      rx_pending_q <= 1'b1;
    end else if (rx_rsp_valid_o) begin
      rx_pending_q <= 1'b0;
    end
  end

  // assertions sample the reset on the clock, which verilator takes for a synchronous reset
  /* verilator lint_off SYNCASYNCNET */
  // the RX walker keeps one read in flight and may ask again on its response tick
  assert property (@(posedge clk_i) disable iff (!rst_ni) rx_req_i |-> !rx_pending_q || rx_rsp_valid_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) rx_rsp_valid_o |-> rx_pending_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni) inj_cmd_o.valid |-> time_i.running);
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({br_gnt, tx_gnt}));
  assert property (@(posedge clk_i) disable iff (!rst_ni) decision_slot_o |-> time_i.running);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {decision_slot_o, rx_gnt_o, rx_rsp_valid_o, branch_now_o}
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(inj_cmd_o.valid && tt_stopped_o));
  assert property (@(posedge clk_i) disable iff (!rst_ni) waiting && !cycle_start |->
                   !inj_cmd_o.valid && !decision_slot_o && !power_valid_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) waiting && !cycle_start |->
                   tt_stopped_o && active_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) running_o |-> active_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {inj_cmd_o.valid, power_valid_o, running_o, bank_valid_o}
  ));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

module ppn_pwr
  import ppn_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */
    // the configuration is taken for the uniform tile parameter list; nothing here depends on it
    parameter ppn_cfg_t    Cfg    = PpnDefaultCfg,
    /* verilator lint_on UNUSEDPARAM */
    parameter int unsigned TileId = 0
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    // power entry on its instant
    input  logic        power_valid_i,
    input  logic [ 1:0] power_op_i,
    input  logic [ 3:0] power_level_i,
    input  logic        tile_idle_i,
    input  logic [15:0] timeout_i,
    // Q-channel toward the tile clock controller
    output logic        qreqn_o,
    input  logic        qacceptn_i,
    input  logic        qdeny_i,
    input  logic        qactive_i,
    // performance level
    output logic        perf_req_o,
    output logic [ 3:0] perf_level_o,
    input  logic        perf_ack_i,
    // status
    output logic        quiescent_o,
    output logic        deny_o,
    output logic        timeout_o,
    output logic [ 3:0] state_o
);

  localparam int unsigned LevelW = 4;
  localparam int unsigned WaitW = 16;

  typedef enum logic [2:0] {
    QRun      = 3'd0,
    QRequest  = 3'd1,
    QStopped  = 3'd2,
    QExit     = 3'd3,
    QContinue = 3'd4
  } q_state_e;

  typedef enum logic [1:0] {
    PerfIdle    = 2'd0,
    PerfSetup   = 2'd1,
    PerfRequest = 2'd2,
    PerfRelease = 2'd3
  } perf_state_e;

  // input synchronizers
  logic qacceptn_s;
  logic qdeny_s;
  logic qactive_s;
  logic perf_ack_s;

  ppn_sync #(
      .Width     (1),
      .ResetValue(1'b1)
  ) u_sync_qacceptn (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (qacceptn_i),
      .q_o   (qacceptn_s)
  );

  ppn_sync #(
      .Width(1)
  ) u_sync_qdeny (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (qdeny_i),
      .q_o   (qdeny_s)
  );

  ppn_sync #(
      .Width(1)
  ) u_sync_qactive (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (qactive_i),
      .q_o   (qactive_s)
  );

  ppn_sync #(
      .Width(1)
  ) u_sync_perf_ack (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (perf_ack_i),
      .q_o   (perf_ack_s)
  );

  // entry decode
  logic quiesce_cmd;
  logic wake_cmd;
  logic perf_cmd;

  assign quiesce_cmd = power_valid_i && power_op_i == 2'(PowerQuiesce);
  assign wake_cmd    = power_valid_i && power_op_i == 2'(PowerWake);
  assign perf_cmd    = power_valid_i && power_op_i == 2'(PowerPerf);

  // Q-channel
  q_state_e             q_state_q;
  logic                 qreqn_q;
  logic                 wake_pend_q;
  logic     [WaitW-1:0] q_wait_q;
  logic                 q_fired_q;
  logic                 q_waiting;
  logic                 q_finish;
  logic                 q_timeout;
  logic                 q_may_request;
  logic                 q_deny;

  assign q_may_request = tile_idle_i && !qactive_s && qacceptn_s && !qdeny_s;
  assign q_waiting = q_state_q inside {QRequest, QExit, QContinue};

  always_comb begin
    unique case (q_state_q)
      QRequest: q_finish = !qacceptn_s || qdeny_s;
      QExit: q_finish = qacceptn_s;
      QContinue: q_finish = !qdeny_s;
      default: q_finish = 1'b0;
    endcase
  end

  // a quiesce entry that finds the channel outside Q_RUN cannot start a request either
  assign q_deny = (quiesce_cmd && q_state_q == QRun && !q_may_request)
               || (quiesce_cmd && q_state_q inside {QExit, QContinue})
               || (q_state_q == QRequest && qacceptn_s && qdeny_s);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      q_state_q   <= QRun;
      qreqn_q     <= 1'b1;
      wake_pend_q <= 1'b0;
    end else begin
      wake_pend_q <= q_state_q == QRequest && (wake_pend_q || wake_cmd);
      unique case (q_state_q)
        // a NoC reset that left the clock controller in Q_STOPPED or Q_DENIED shows up here as an
        // exit or a continue, because qreqn is already high; wait for it like any other
        QRun: begin
          if (quiesce_cmd && q_may_request) begin
            q_state_q <= QRequest;
            qreqn_q   <= 1'b0;
          end else if (!qacceptn_s) begin
            q_state_q <= QExit;
          end else if (qdeny_s) begin
            q_state_q <= QContinue;
          end
        end
        QRequest: begin
          if (!qacceptn_s) begin
            q_state_q <= QStopped;
          end else if (qdeny_s) begin
            q_state_q <= QContinue;
            qreqn_q   <= 1'b1;
          end
        end
        QStopped: begin
          if (wake_cmd || wake_pend_q || qactive_s) begin
            q_state_q <= QExit;
            qreqn_q   <= 1'b1;
          end
        end
        QExit: begin
          if (qacceptn_s) begin
            q_state_q <= QRun;
          end
        end
        QContinue: begin
          if (!qdeny_s) begin
            q_state_q <= QRun;
          end
        end
        default: begin
          q_state_q <= QRun;
          qreqn_q   <= 1'b1;
        end
      endcase
    end
  end

  // performance level
  perf_state_e              perf_state_q;
  logic                     perf_req_q;
  logic        [LevelW-1:0] level_q;
  logic                     pend_q;
  logic        [LevelW-1:0] pend_level_q;
  logic        [ WaitW-1:0] perf_wait_q;
  logic                     perf_fired_q;
  logic                     perf_waiting;
  logic                     perf_finish;
  logic                     perf_timeout;

  assign perf_waiting = perf_state_q inside {PerfRequest, PerfRelease};
  assign perf_finish  = perf_state_q == PerfRequest ? perf_ack_s : !perf_ack_s;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      perf_state_q <= PerfIdle;
      perf_req_q   <= 1'b0;
      level_q      <= '0;
      pend_q       <= 1'b0;
      pend_level_q <= '0;
    end else begin
      unique case (perf_state_q)
        // an acknowledge still high from a handshake cut by a NoC reset must fall first
        PerfIdle: begin
          if ((perf_cmd || pend_q) && !perf_ack_s) begin
            perf_state_q <= PerfSetup;
            level_q      <= perf_cmd ? power_level_i : pend_level_q;
            pend_q       <= 1'b0;
          end
        end
        PerfSetup: begin
          perf_state_q <= PerfRequest;
          perf_req_q   <= 1'b1;
        end
        PerfRequest: begin
          if (perf_ack_s) begin
            perf_state_q <= PerfRelease;
            perf_req_q   <= 1'b0;
          end
        end
        default: begin
          if (!perf_ack_s) begin
            perf_state_q <= PerfIdle;
          end
        end
      endcase
      // an entry during a handshake waits for its end, and the latest level wins
      if (perf_cmd && (perf_state_q != PerfIdle || perf_ack_s)) begin
        pend_q       <= 1'b1;
        pend_level_q <= power_level_i;
      end
    end
  end

  // handshake timeouts, each phase reported once
  assign q_timeout = q_waiting && !q_finish && !q_fired_q && timeout_i != '0
                  && q_wait_q >= timeout_i - 1'b1;
  assign perf_timeout = perf_waiting && !perf_finish && !perf_fired_q && timeout_i != '0
                     && perf_wait_q >= timeout_i - 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      q_wait_q     <= '0;
      q_fired_q    <= 1'b0;
      perf_wait_q  <= '0;
      perf_fired_q <= 1'b0;
    end else begin
      if (!q_waiting || q_finish) begin
        q_wait_q  <= '0;
        q_fired_q <= 1'b0;
      end else begin
        if (q_wait_q != '1) begin
          q_wait_q <= q_wait_q + 1'b1;
        end
        if (q_timeout) begin
          q_fired_q <= 1'b1;
        end
      end
      if (!perf_waiting || perf_finish) begin
        perf_wait_q  <= '0;
        perf_fired_q <= 1'b0;
      end else begin
        if (perf_wait_q != '1) begin
          perf_wait_q <= perf_wait_q + 1'b1;
        end
        if (perf_timeout) begin
          perf_fired_q <= 1'b1;
        end
      end
    end
  end

  // status pulses; a second timeout on one tick is owed to the next, so each one is counted
  logic owed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      deny_o    <= 1'b0;
      timeout_o <= 1'b0;
      owed_q    <= 1'b0;
    end else begin
      deny_o    <= q_deny;
      timeout_o <= q_timeout || perf_timeout || owed_q;
      owed_q    <= q_timeout && perf_timeout;
    end
  end

  assign qreqn_o      = qreqn_q;
  assign perf_req_o   = perf_req_q;
  assign perf_level_o = level_q;
  assign quiescent_o  = q_state_q == QStopped;
  assign state_o      = {perf_state_q != PerfIdle, q_state_q};

`ifndef SYNTHESIS
  // assertions sample the reset on the clock, which verilator takes for a synchronous reset
  /* verilator lint_off SYNCASYNCNET */
  logic qreqn_past_q;
  logic qacceptn_past_q;
  logic qdeny_past_q;
  logic perf_req_past_q;
  logic perf_ack_past_q;
  logic [LevelW-1:0] level_past_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      qreqn_past_q    <= 1'b1;
      qacceptn_past_q <= 1'b1;
      qdeny_past_q    <= 1'b0;
      perf_req_past_q <= 1'b0;
      perf_ack_past_q <= 1'b0;
      level_past_q    <= '0;
    end else begin
      qreqn_past_q    <= qreqn_o;
      qacceptn_past_q <= qacceptn_s;
      qdeny_past_q    <= qdeny_s;
      perf_req_past_q <= perf_req_o;
      perf_ack_past_q <= perf_ack_s;
      level_past_q    <= perf_level_o;
    end
  end

  // qreqn falls only in Q_RUN, and rises only from Q_STOPPED or Q_DENIED
  a_request_from_run :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   qreqn_past_q && !qreqn_o |-> qacceptn_past_q && !qdeny_past_q)
  else $error("ppn_pwr %0d: qreqn fell outside Q_RUN", TileId);
  a_release_answered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !qreqn_past_q && qreqn_o |-> !qacceptn_past_q || qdeny_past_q)
  else $error("ppn_pwr %0d: qreqn rose before an answer", TileId);
  a_request_only_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   q_state_q == QRun && quiesce_cmd && !tile_idle_i |=> qreqn_o)
  else $error("ppn_pwr %0d: quiescence requested for a busy tile", TileId);

  // four-phase handshake with a stable level
  a_perf_req_rises_after_release :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !perf_req_past_q && perf_req_o |-> !perf_ack_past_q)
  else $error("ppn_pwr %0d: perf_req rose while perf_ack was high", TileId);
  a_perf_req_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   perf_req_past_q && !perf_req_o |-> perf_ack_past_q)
  else $error("ppn_pwr %0d: perf_req fell before perf_ack", TileId);
  a_level_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   perf_req_past_q || perf_state_q inside {PerfRequest, PerfRelease}
                   |-> perf_level_o == level_past_q)
  else $error("ppn_pwr %0d: perf_level changed during a handshake", TileId);

  a_owed_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) owed_q |-> !(q_timeout || perf_timeout))
  else $error("ppn_pwr %0d: a timeout would be lost", TileId);
  a_q_state_used :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   q_state_q inside {QRun, QRequest, QStopped, QExit, QContinue})
  else $error("ppn_pwr %0d: Q-channel state 0x%0h is not used", TileId, q_state_q);
  a_outputs_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {qreqn_o, perf_req_o, perf_level_o, quiescent_o, deny_o, timeout_o}
  ));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

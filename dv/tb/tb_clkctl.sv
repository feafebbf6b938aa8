// Clock controller of one tile on the far side of the Q-channel and the performance handshake. It runs on the
// tile's free-running clock and gates the tile clock while the channel is stopped.
module tb_clkctl
  import ppn_tb_pkg::*;
#(
    // outputs never change on a rising edge of clk_noc, so the block and the testbench sample the same edge
    parameter int NocPeriod = 3000,
    parameter int NocRisePhase = 1500
) (
    input  logic       clk_i,
    input  logic       rst_ni,
    input  int         tile_i,

    // policy, set by the test
    input  bit         deny_i,
    input  int         answer_min_i,
    input  int         answer_max_i,
    input  int         release_max_i,
    input  int         ack_min_i,
    input  int         ack_max_i,
    input  bit         qactive_i,
    input  bit         gate_i,

    input  logic       qreqn_i,
    output logic       qacceptn_o,
    output logic       qdeny_o,
    output logic       qactive_o,
    input  logic       perf_req_i,
    input  logic [3:0] perf_level_i,
    output logic       perf_ack_o,

    output logic       clock_o,
    output bit         stopped_o,
    output int         requests_o,
    output int         accepts_o,
    output int         denies_o,
    output int         handshakes_o,
    output logic [3:0] level_o
);

  typedef enum int {
    DevRun,
    DevAnswer,
    DevStopped,
    DevExit,
    DevDenied,
    DevContinue
  } dev_state_e;

  dev_state_e state;
  logic       qreqn_meta;
  logic       qreqn_sync;
  logic       req_meta;
  logic       req_sync;
  int         wait_left;
  int         ack_left;
  bit         clock_on;
  bit         clock_enable;
  bit         armed;

  task automatic settle();
    if (($time % NocPeriod) == NocRisePhase) #1;
  endtask

  task automatic set_accept(logic value);
    settle();
    qacceptn_o = value;
  endtask

  task automatic set_deny(logic value);
    settle();
    qdeny_o = value;
  endtask

  task automatic set_ack(logic value);
    settle();
    perf_ack_o = value;
  endtask

  function automatic int draw(int low, int high);
    if (high <= low) return low;
    return low + int'(rnd(high - low + 1));
  endfunction

  // Q-channel, device side
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state = DevRun;
      qreqn_meta = 1'b1;
      qreqn_sync = 1'b1;
      qacceptn_o = 1'b1;
      qdeny_o = 1'b0;
      clock_on = 1'b1;
      wait_left = 0;
    end else begin
      qreqn_sync = qreqn_meta;
      qreqn_meta = qreqn_i;
      case (state)
        DevRun:
        if (!qreqn_sync) begin
          requests_o++;
          wait_left = draw(answer_min_i, answer_max_i);
          state = DevAnswer;
        end
        DevAnswer:
        if (wait_left > 0) wait_left--;
        else if (deny_i) begin
          set_deny(1'b1);
          denies_o++;
          state = DevDenied;
        end else begin
          set_accept(1'b0);
          accepts_o++;
          if (gate_i) clock_on = 1'b0;
          state = DevStopped;
        end
        DevStopped:
        if (qreqn_sync) begin
          clock_on = 1'b1;
          wait_left = draw(1, release_max_i);
          state = DevExit;
        end
        DevExit:
        if (wait_left > 0) wait_left--;
        else begin
          set_accept(1'b1);
          state = DevRun;
        end
        DevDenied:
        if (qreqn_sync) begin
          wait_left = draw(1, release_max_i);
          state = DevContinue;
        end
        default:
        if (wait_left > 0) wait_left--;
        else begin
          set_deny(1'b0);
          state = DevRun;
        end
      endcase
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) qactive_o = 1'b0;
    else if (qactive_o != qactive_i) begin
      settle();
      qactive_o = qactive_i;
    end
  end

  // performance level acknowledge
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_meta = 1'b0;
      req_sync = 1'b0;
      perf_ack_o = 1'b0;
      ack_left = -1;
    end else begin
      req_sync = req_meta;
      req_meta = perf_req_i;
      if (req_sync != perf_ack_o) begin
        if (ack_left < 0) ack_left = draw(ack_min_i, ack_max_i);
        if (ack_left > 0) ack_left--;
        else begin
          set_ack(req_sync);
          ack_left = -1;
          if (!req_sync) handshakes_o++;
        end
      end
    end
  end

  // glitch-free gate: the enable changes only while the clock is low
  always @(negedge clk_i or negedge rst_ni)
    if (!rst_ni) clock_enable <= 1'b1;
    else clock_enable <= clock_on;

  assign clock_o   = clk_i & clock_enable;
  assign stopped_o = !clock_enable;

  initial begin
    requests_o = 0;
    accepts_o = 0;
    denies_o = 0;
    handshakes_o = 0;
    level_o = '0;
  end

  // protocol checks on the block's side of both channels, from the first reset on
  always @(negedge rst_ni) armed = 1'b1;

  always @(qreqn_i)
    if (armed && rst_ni === 1'b1) begin
      if (qreqn_i === 1'b0 && !(qacceptn_o && !qdeny_o))
        fail($sformatf("tile %0d: qreqn fell outside Q_RUN (qacceptn %0b qdeny %0b)", tile_i, qacceptn_o, qdeny_o));
      if (qreqn_i === 1'b1 && qacceptn_o && !qdeny_o)
        fail($sformatf("tile %0d: qreqn rose before the request was accepted or denied", tile_i));
      if ($isunknown(qreqn_i)) fail($sformatf("tile %0d: qreqn unknown", tile_i));
    end

  always @(perf_req_i)
    if (armed && rst_ni === 1'b1) begin
      if (perf_req_i === 1'b1 && perf_ack_o) fail($sformatf("tile %0d: perf_req rose with perf_ack high", tile_i));
      if (perf_req_i === 1'b0 && !perf_ack_o) fail($sformatf("tile %0d: perf_req fell before perf_ack rose", tile_i));
      if (perf_req_i === 1'b1) level_o = perf_level_i;
      if ($isunknown(perf_req_i)) fail($sformatf("tile %0d: perf_req unknown", tile_i));
    end

  always @(perf_level_i)
    if (armed && rst_ni === 1'b1 && (perf_req_i === 1'b1 || perf_ack_o))
      fail($sformatf("tile %0d: perf_level changed to %0d between the request and the fall of the acknowledge",
                     tile_i, perf_level_i));

endmodule

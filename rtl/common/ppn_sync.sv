module ppn_sync #(
    parameter int unsigned             Width      = 1,
    parameter int unsigned             Stages     = 2,
    parameter logic        [Width-1:0] ResetValue = '0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [Width-1:0] d_i,
    output logic [Width-1:0] q_o
);

  if (Stages < 2) begin : g_stages_check
    $error("ppn_sync needs at least two stages");
  end

  logic [Stages-1:0][Width-1:0] stage_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= {Stages{ResetValue}};
    end else begin
      stage_q[0] <= d_i;
      for (int unsigned i = 1; i < Stages; i++) begin
        stage_q[i] <= stage_q[i-1];
      end
    end
  end

  assign q_o = stage_q[Stages-1];

`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking

  // A reset can come and go while the clock is stopped, so the sampled history of the
  // next edges would reach back across it. The stage check waits for Stages edges of its own.
  localparam int unsigned HistoryW = $clog2(Stages + 1);

  logic [HistoryW-1:0] history_q;
  logic                settled;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_q <= '0;
    end else if (history_q != HistoryW'(Stages)) begin
      history_q <= history_q + 1'b1;
    end
  end

  assign settled = history_q == HistoryW'(Stages);

  assert property (!rst_ni |=> q_o == ResetValue);
  assert property (disable iff (!rst_ni) settled && $changed(q_o) |-> q_o == $past(d_i, Stages));
`endif

endmodule

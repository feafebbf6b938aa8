module ppn_clk_gate (
    input  logic clk_i,
    input  logic en_i,
    input  logic test_en_i,
    output logic clk_o
);

  logic en_latch;

  // intended latch: it holds the enable through the high phase so that clk_o cannot glitch
  always_latch begin
    if (!clk_i) begin
      en_latch = en_i | test_en_i;
    end
  end

  assign clk_o = clk_i & en_latch;

`ifndef SYNTHESIS
  logic en_sampled_q;

  always_ff @(posedge clk_i) begin
    en_sampled_q <= en_i | test_en_i;
  end

  // a high phase passes exactly when the enable was set at its rising edge
  assert property (@(negedge clk_i) clk_o == en_sampled_q);
`endif

endmodule

module ppn_rst_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  // assertions in the modules this reset clears sample it on their clock
  /* verilator lint_off SYNCASYNCNET */
  logic [1:0] stage_q;
  /* verilator lint_on SYNCASYNCNET */

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
    end else begin
      stage_q <= {stage_q[0], 1'b1};
    end
  end

  assign rst_no = stage_q[1];

`ifndef SYNTHESIS
  // assertions sample the reset on the clock, which verilator takes for a synchronous reset
  /* verilator lint_off SYNCASYNCNET */
  assert property (@(posedge clk_i) !rst_ni |=> !rst_no);
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(rst_no) |-> $past(rst_ni));
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(rst_no) |-> $past(rst_ni, 2));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

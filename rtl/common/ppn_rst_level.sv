module ppn_rst_level (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic req_ni,
    output logic up_o
);

  // assertions in the modules this level clears sample it on their clock
  /* verilator lint_off SYNCASYNCNET */
  logic       catch_q;
  logic [1:0] stage_q;
  /* verilator lint_on SYNCASYNCNET */

  // the first flop holds any pulse of the other reset until an edge has seen it
  always_ff @(posedge clk_i or negedge req_ni) begin
    if (!req_ni) begin
      catch_q <= 1'b0;
    end else begin
      catch_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
    end else begin
      stage_q <= {stage_q[0], catch_q};
    end
  end

  assign up_o = stage_q[1];

`ifndef SYNTHESIS
  // assertions sample the resets on the clock, which verilator takes for a synchronous reset
  /* verilator lint_off SYNCASYNCNET */
  assert property (@(posedge clk_i) !rst_ni |=> !up_o);
  // the third edge allows for a metastable second flop that settles to its old value
  assert property (@(posedge clk_i) disable iff (!rst_ni) !req_ni |-> ##3 !up_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) $fell(catch_q) |-> ##[1:3] !up_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(up_o) |-> $past(rst_ni));
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(up_o) |-> $past(req_ni));
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(up_o) |-> $past(req_ni, 2));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

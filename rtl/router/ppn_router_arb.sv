module ppn_router_arb #(
    parameter int unsigned Width = 5
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [Width-1:0] req_i,
    input  logic             advance_i,
    output logic [Width-1:0] grant_o
);

  logic [Width-1:0] above_q;
  logic [Width-1:0] masked_req;
  logic [Width-1:0] pick_from;

  // requests above the last winner go first, then wrap to the lowest
  assign masked_req = req_i & above_q;
  assign pick_from  = (masked_req != '0) ? masked_req : req_i;
  assign grant_o    = pick_from & (~pick_from + 1'b1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      above_q <= '1;
    end else if (advance_i && (grant_o != '0)) begin
      above_q <= ~((grant_o << 1) - 1'b1);
    end
  end

`ifndef SYNTHESIS
  a_grant_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant_o));

  a_grant_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant_o & ~req_i) == '0);

  a_grant_when_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (req_i != '0) |-> (grant_o != '0));
`endif

endmodule

module ppn_ram_1r1w #(
    parameter  int unsigned Depth = 256,
    parameter  int unsigned Width = 64,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] waddr_i,
    input  logic [Width-1:0] wdata_i,
    input  logic             re_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [Width-1:0] rdata_o
);

  logic [Width-1:0] mem_q[Depth];
  logic [Width-1:0] rdata_q;

  // a read of the word written in the same cycle returns the old word
  always_ff @(posedge clk_i) begin
    if (we_i) begin
      mem_q[waddr_i] <= wdata_i;
    end
    if (re_i) begin
      rdata_q <= mem_q[raddr_i];
    end
  end

  assign rdata_o = rdata_q;

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) we_i |-> !$isunknown(waddr_i));
  assert property (@(posedge clk_i) re_i |-> !$isunknown(raddr_i));
  assert property (@(posedge clk_i) we_i |-> 32'(waddr_i) < Depth);
  assert property (@(posedge clk_i) re_i |-> 32'(raddr_i) < Depth);
`endif

endmodule

module ppn_ram_sp #(
    parameter  int unsigned Depth = 256,
    parameter  int unsigned Width = 64,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             req_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

  // read data is a free value every cycle, so no property may depend on the contents
  (* anyseq *) logic [Width-1:0] free_rdata;

  assign rdata_o = free_rdata;

  logic unused_inputs;
  assign unused_inputs = ^{clk_i, req_i, we_i, addr_i, wdata_i};

endmodule

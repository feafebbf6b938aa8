// Simulation model of the single-port macro, from the pins of its Liberty view. The
// platform's Verilog file ORs a write into the old word, so it cannot carry data. A write
// returns the old word, and rd_out turns to noise on every clock without ce_in.
module fakeram_256x64 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [63:0] wd_in,
    output logic [63:0] rd_out
);

  logic [63:0] mem[256];

  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= 64'({$urandom, $urandom});
    end
  end

endmodule

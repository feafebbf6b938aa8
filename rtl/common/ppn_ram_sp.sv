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

  // shapes with an ASAP7 macro
`ifdef PPN_ASAP7_MACROS
  localparam bit Macro2048x39 = Depth == 2048 && Width == 39;
  localparam bit Macro256x64 = Depth == 256 && Width == 64;
`else
  localparam bit Macro2048x39 = 1'b0;
  localparam bit Macro256x64 = 1'b0;
`endif

  logic [Width-1:0] mem_q[Depth];
  logic [Width-1:0] rdata_q;

  if (!Macro2048x39 && !Macro256x64) begin : g_model
    // a write leaves the read register unchanged
    always_ff @(posedge clk_i) begin
      if (req_i) begin
        if (we_i) begin
          mem_q[addr_i] <= wdata_i;
        end else begin
          rdata_q <= mem_q[addr_i];
        end
      end
    end

    assign rdata_o = rdata_q;
  end

`ifdef PPN_ASAP7_MACROS
  // The macro drives rd_out with the old word on a write and is undefined while ce_in is
  // low, so the word of the last read is kept in a hold register and selected after
  // any cycle that was not a read.
  if (Macro2048x39 || Macro256x64) begin : g_macro
    logic [Width-1:0] macro_rdata;
    logic             read_q;
    logic [Width-1:0] hold_q;

    if (Macro2048x39) begin : g_fakeram7_2048x39
      fakeram7_2048x39 u_macro (
          .clk    (clk_i),
          .ce_in  (req_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (macro_rdata)
      );
    end else begin : g_fakeram_256x64
      fakeram_256x64 u_macro (
          .clk    (clk_i),
          .ce_in  (req_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (macro_rdata)
      );
    end

    // read_q is loaded every clock, so it needs no reset of its own
    always_ff @(posedge clk_i) begin
      read_q <= req_i && !we_i;
    end

    always_ff @(posedge clk_i) begin
      if (read_q) begin
        hold_q <= macro_rdata;
      end
    end

    assign rdata_o = read_q ? macro_rdata : hold_q;
  end
`endif

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) req_i |-> !$isunknown({we_i, addr_i}));
  assert property (@(posedge clk_i) req_i |-> 32'(addr_i) < Depth);
`endif

endmodule

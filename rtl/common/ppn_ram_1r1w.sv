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

  // shapes with ASAP7 macros
`ifdef PPN_ASAP7_MACROS
  localparam bit MacroPair128x64 = Depth == 256 && Width == 64;
`else
  localparam bit MacroPair128x64 = 1'b0;
`endif

  logic [Width-1:0] mem_q[Depth];
  logic [Width-1:0] rdata_q;

  if (!MacroPair128x64) begin : g_model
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
  end

`ifdef PPN_ASAP7_MACROS
  // Two register files split on the top address bit. A half that is not read may change
  // rdata_out, so the word of the last read is kept in a hold register and selected
  // after any cycle without a read. Read and write of one address in the same cycle
  // must give the old word, as in the model above.
  if (MacroPair128x64) begin : g_fakeregfile_128x64
    localparam int unsigned HalfAddrW = AddrW - 1;

    logic [      1:0][Width-1:0] half_rdata;
    logic                        read_q;
    logic                        read_upper_q;
    logic [Width-1:0]            read_word;
    logic [Width-1:0]            hold_q;

    for (genvar half = 0; half < 2; half++) begin : g_half
      fakeregfile_128x64 u_macro (
          .wclk     (clk_i),
          .wen_in   (we_i && waddr_i[AddrW-1] == 1'(half)),
          .waddr_in (waddr_i[HalfAddrW-1:0]),
          .wdata_in (wdata_i),
          .wmask_in ({Width{1'b1}}),
          .rclk     (clk_i),
          .ren_in   (re_i && raddr_i[AddrW-1] == 1'(half)),
          .raddr_in (raddr_i[HalfAddrW-1:0]),
          .rdata_out(half_rdata[half])
      );
    end

    // read_q is loaded every clock, so it needs no reset of its own
    always_ff @(posedge clk_i) begin
      read_q <= re_i;
      if (re_i) begin
        read_upper_q <= raddr_i[AddrW-1];
      end
    end

    assign read_word = half_rdata[read_upper_q];

    always_ff @(posedge clk_i) begin
      if (read_q) begin
        hold_q <= read_word;
      end
    end

    assign rdata_o = read_q ? read_word : hold_q;
  end
`endif

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) we_i |-> !$isunknown(waddr_i));
  assert property (@(posedge clk_i) re_i |-> !$isunknown(raddr_i));
  assert property (@(posedge clk_i) we_i |-> 32'(waddr_i) < Depth);
  assert property (@(posedge clk_i) re_i |-> 32'(raddr_i) < Depth);
`endif

endmodule

module ppn_fifo #(
    parameter type         T     = logic [63:0],
    parameter int unsigned Depth = 4
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       wvalid_i,
    output logic                       wready_o,
    input  T                           wdata_i,
    output logic                       rvalid_o,
    input  logic                       rready_i,
    output T                           rdata_o,
    output logic                       full_o,
    output logic                       empty_o,
    output logic [$clog2(Depth+1)-1:0] count_o
);

  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam logic [AddrW-1:0] LastAddr = AddrW'(Depth - 1);
  localparam logic [CountW-1:0] FullCount = CountW'(Depth);

  if (Depth < 1) begin : g_depth_check
    $error("ppn_fifo depth must be at least 1");
  end

  T                  mem_q   [Depth];
  logic [ AddrW-1:0] wptr_q;
  logic [ AddrW-1:0] rptr_q;
  logic [CountW-1:0] count_q;
  logic              push;
  logic              pop;

  // ready does not depend on rready_i, so a full queue takes no write in the cycle it is read
  assign full_o   = count_q == FullCount;
  assign empty_o  = count_q == '0;
  assign count_o  = count_q;
  assign wready_o = ~full_o;
  assign rvalid_o = ~empty_o;
  assign push     = wvalid_i & wready_o;
  assign pop      = rvalid_o & rready_i;
  assign rdata_o  = mem_q[rptr_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wptr_q  <= '0;
      rptr_q  <= '0;
      count_q <= '0;
    end else begin
      if (push) begin
        wptr_q <= (wptr_q == LastAddr) ? '0 : wptr_q + 1'b1;
      end
      if (pop) begin
        rptr_q <= (rptr_q == LastAddr) ? '0 : rptr_q + 1'b1;
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // storage
  always_ff @(posedge clk_i) begin
    if (push) begin
      mem_q[wptr_q] <= wdata_i;
    end
  end

`ifndef SYNTHESIS
  logic stall;

  assign stall = rvalid_o & ~rready_i;

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  assert property (32'(count_q) <= Depth);
  assert property (push |-> count_q < FullCount);
  assert property (pop |-> count_q != '0);
  assert property ((count_q == '0 || full_o) == (wptr_q == rptr_q));
  assert property (32'(wptr_q) < Depth && 32'(rptr_q) < Depth);
  assert property (stall |=> rvalid_o && $stable(rdata_o));
  assert property (wvalid_i |-> !$isunknown(wdata_i));
`endif

endmodule

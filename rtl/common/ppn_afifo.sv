module ppn_afifo #(
    parameter type         T     = logic [63:0],
    parameter int unsigned Depth = 16
) (
    input  logic wclk_i,
    input  logic wrst_ni,
    input  logic wvalid_i,
    output logic wready_o,
    input  T     wdata_i,
    input  logic rclk_i,
    input  logic rrst_ni,
    output logic rvalid_o,
    input  logic rready_i,
    output T     rdata_o
);

  localparam int unsigned AddrW = $clog2(Depth);
  localparam int unsigned PtrW = AddrW + 1;

  typedef logic [PtrW-1:0] ptr_t;

  // turns a gray pointer into the one a full lap ahead
  localparam ptr_t LapMask = ptr_t'(3) << (PtrW - 2);

  if (Depth < 2 || (Depth & (Depth - 1)) != 0) begin : g_depth_check
    $error("ppn_afifo depth must be a power of two of at least 2");
  end

  function automatic ptr_t bin_to_gray(ptr_t bin);
    return bin ^ (bin >> 1);
  endfunction

  // Each side is cleared at once by its own reset and on an edge of its own clock by the
  // other side's reset, so nothing it drives toward its own clock moves between edges.
  logic w_own_rst_n;
  logic w_peer_up;
  logic r_own_rst_n;
  logic r_peer_up;
  // the assertions below sample these resets on the clock, which verilator takes for a
  // synchronous reset
  /* verilator lint_off SYNCASYNCNET */
  logic w_rst_n;
  logic r_rst_n;
  /* verilator lint_on SYNCASYNCNET */

  ppn_rst_sync u_w_rst_sync (
      .clk_i (wclk_i),
      .rst_ni(wrst_ni),
      .rst_no(w_own_rst_n)
  );

  ppn_rst_level u_w_peer_level (
      .clk_i (wclk_i),
      .rst_ni(wrst_ni),
      .req_ni(rrst_ni),
      .up_o  (w_peer_up)
  );

  ppn_rst_sync u_r_rst_sync (
      .clk_i (rclk_i),
      .rst_ni(rrst_ni),
      .rst_no(r_own_rst_n)
  );

  ppn_rst_level u_r_peer_level (
      .clk_i (rclk_i),
      .rst_ni(rrst_ni),
      .req_ni(wrst_ni),
      .up_o  (r_peer_up)
  );

  assign w_rst_n = w_own_rst_n & w_peer_up;
  assign r_rst_n = r_own_rst_n & r_peer_up;

  // the write side opens once it has seen the read side out of reset, and the read side
  // presents only words written after that
  logic r_up_q;
  logic w_open;

  always_ff @(posedge rclk_i or negedge r_rst_n) begin
    if (!r_rst_n) begin
      r_up_q <= 1'b0;
    end else begin
      r_up_q <= 1'b1;
    end
  end

  ppn_sync u_w_open_sync (
      .clk_i (wclk_i),
      .rst_ni(w_rst_n),
      .d_i   (r_up_q),
      .q_o   (w_open)
  );

  // pointers
  ptr_t wptr_bin_q;
  ptr_t wptr_gray_q;
  ptr_t rptr_bin_q;
  ptr_t rptr_gray_q;
  ptr_t w_rptr_gray;
  ptr_t r_wptr_gray;
  ptr_t wptr_bin_d;
  ptr_t rptr_bin_d;
  logic full;
  logic empty;
  logic push;
  logic pop;

  // Either side's reset clears its pointer at once. The third stage of each copy keeps that
  // step from coming out on the other side before that side's reset level, which falls on
  // the second or third edge of its clock.
  ppn_sync #(
      .Width (PtrW),
      .Stages(3)
  ) u_w_rptr_sync (
      .clk_i (wclk_i),
      .rst_ni(w_rst_n),
      .d_i   (rptr_gray_q),
      .q_o   (w_rptr_gray)
  );

  ppn_sync #(
      .Width (PtrW),
      .Stages(3)
  ) u_r_wptr_sync (
      .clk_i (rclk_i),
      .rst_ni(r_rst_n),
      .d_i   (wptr_gray_q),
      .q_o   (r_wptr_gray)
  );

  // write side
  assign full = wptr_gray_q == (w_rptr_gray ^ LapMask);
  assign wready_o = w_open & ~full;
  assign push = wvalid_i & wready_o;
  assign wptr_bin_d = wptr_bin_q + ptr_t'(push);

  always_ff @(posedge wclk_i or negedge w_rst_n) begin
    if (!w_rst_n) begin
      wptr_bin_q  <= '0;
      wptr_gray_q <= '0;
    end else begin
      wptr_bin_q  <= wptr_bin_d;
      wptr_gray_q <= bin_to_gray(wptr_bin_d);
    end
  end

  // The storage address comes from its own copy of the pointer, which no reset clears. A
  // reset that clears the pointer close to a write edge then leaves the address alone, so
  // that write can only spoil the free slot it was aimed at and never a slot still shown.
  logic [AddrW-1:0] waddr_q;

  always_ff @(posedge wclk_i) begin
    waddr_q <= wptr_bin_d[AddrW-1:0];
  end

  // storage
  T mem_q[Depth];

  always_ff @(posedge wclk_i) begin
    if (push) begin
      mem_q[waddr_q] <= wdata_i;
    end
  end

  // read side
  assign empty = rptr_gray_q == r_wptr_gray;
  assign rvalid_o = ~empty;
  assign pop = rvalid_o & rready_i;
  assign rptr_bin_d = rptr_bin_q + ptr_t'(pop);
  assign rdata_o = mem_q[rptr_bin_q[AddrW-1:0]];

  always_ff @(posedge rclk_i or negedge r_rst_n) begin
    if (!r_rst_n) begin
      rptr_bin_q  <= '0;
      rptr_gray_q <= '0;
    end else begin
      rptr_bin_q  <= rptr_bin_d;
      rptr_gray_q <= bin_to_gray(rptr_bin_d);
    end
  end

`ifndef SYNTHESIS
  function automatic ptr_t gray_to_bin(ptr_t gray);
    ptr_t bin;
    bin[PtrW-1] = gray[PtrW-1];
    for (int i = int'(PtrW) - 2; i >= 0; i--) begin
      bin[i] = bin[i+1] ^ gray[i];
    end
    return bin;
  endfunction

  // fill level as each side sees it
  ptr_t w_fill;
  ptr_t r_fill;

  assign w_fill = wptr_bin_q - gray_to_bin(w_rptr_gray);
  assign r_fill = gray_to_bin(r_wptr_gray) - rptr_bin_q;

  // pointer steps and stalled reads
  ptr_t wptr_gray_last;
  ptr_t rptr_gray_last;
  ptr_t w_gray_step;
  ptr_t r_gray_step;
  logic r_stall;

  always_ff @(posedge wclk_i) begin
    wptr_gray_last <= wptr_gray_q;
  end

  always_ff @(posedge rclk_i) begin
    rptr_gray_last <= rptr_gray_q;
  end

  assign w_gray_step = wptr_gray_q ^ wptr_gray_last;
  assign r_gray_step = rptr_gray_q ^ rptr_gray_last;
  assign r_stall = rvalid_o & ~rready_i;

  // checked from the edge after reset is seen, since a reset held low from time zero
  // reaches the flops only at their first clock edge in simulation
  assert property (@(posedge wclk_i) !w_rst_n |=> !wready_o);
  assert property (@(posedge rclk_i) !r_rst_n |=> !rvalid_o);

  // no write when full, no read when empty
  assert property (@(posedge wclk_i) disable iff (!w_rst_n) 32'(w_fill) <= Depth);
  assert property (@(posedge rclk_i) disable iff (!r_rst_n) 32'(r_fill) <= Depth);
  assert property (@(posedge wclk_i) disable iff (!w_rst_n) push |-> 32'(w_fill) < Depth);
  assert property (@(posedge rclk_i) disable iff (!r_rst_n) pop |-> r_fill != '0);

  // storage address follows the pointer outside reset
  assert property (@(posedge wclk_i) disable iff (!w_rst_n) waddr_q == wptr_bin_q[AddrW-1:0]);

  // gray pointers
  assert property (@(posedge wclk_i) disable iff (!w_rst_n) $onehot0(w_gray_step));
  assert property (@(posedge rclk_i) disable iff (!r_rst_n) $onehot0(r_gray_step));
  assert property (@(posedge wclk_i) disable iff (!w_rst_n) wptr_gray_q == bin_to_gray(wptr_bin_q));
  assert property (@(posedge rclk_i) disable iff (!r_rst_n) rptr_gray_q == bin_to_gray(rptr_bin_q));

  // handshake
  assert property (@(posedge rclk_i) disable iff (!r_rst_n) r_stall |=> rvalid_o);
  assert property (@(posedge rclk_i) disable iff (!r_rst_n) r_stall |=> $stable(rdata_o));
  assert property (@(posedge wclk_i) disable iff (!w_rst_n) wvalid_i |-> !$isunknown(wdata_i));
`endif

endmodule

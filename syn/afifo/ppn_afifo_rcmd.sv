module ppn_afifo_rcmd (
    input logic wclk_i,
    input logic wrst_ni,
    input logic wvalid_i,
    output logic wready_o,
    input ppn_ni_pkg::ppn_ni_rcmd_t wdata_i,
    input logic rclk_i,
    input logic rrst_ni,
    output logic rvalid_o,
    input logic rready_i,
    output ppn_ni_pkg::ppn_ni_rcmd_t rdata_o
);

  ppn_afifo #(
      .T    (ppn_ni_pkg::ppn_ni_rcmd_t),
      .Depth(ppn_pkg::PpnDefaultCfg.afifo_depth)
  ) u_fifo (
      .wclk_i  (wclk_i),
      .wrst_ni (wrst_ni),
      .wvalid_i(wvalid_i),
      .wready_o(wready_o),
      .wdata_i (wdata_i),
      .rclk_i  (rclk_i),
      .rrst_ni (rrst_ni),
      .rvalid_o(rvalid_o),
      .rready_i(rready_i),
      .rdata_o (rdata_o)
  );

endmodule

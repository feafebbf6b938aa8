module ppn_ni_txbuf (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               inj_req_i,
    input  logic [ppn_ni_pkg::BufRamAddrW-1:0] inj_addr_i,
    input  logic                               exec_req_i,
    input  logic                               exec_write_i,
    input  logic [ppn_ni_pkg::BufRamAddrW-1:0] exec_addr_i,
    input  logic [         ppn_pkg::DataW-1:0] exec_wdata_i,
    output logic                               exec_gnt_o,
    output logic [         ppn_pkg::DataW-1:0] rdata_o,
    input  logic                               publish_i,
    input  logic [    ppn_ni_pkg::BufIdxW-1:0] publish_buf_i,
    output logic [    ppn_ni_pkg::NumBufs-1:0] published_o
);

  import ppn_pkg::*;
  import ppn_ni_pkg::*;

  logic                   ram_req;
  logic                   ram_write;
  logic [BufRamAddrW-1:0] ram_addr;
  logic [    NumBufs-1:0] published_q;

  // injector first
  assign exec_gnt_o = exec_req_i & ~inj_req_i;
  assign ram_req    = inj_req_i | exec_req_i;
  assign ram_write  = ~inj_req_i & exec_write_i;
  assign ram_addr   = inj_req_i ? inj_addr_i : exec_addr_i;

  ppn_ram_sp #(
      .Depth(BufRamDepth),
      .Width(DataW)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .we_i   (ram_write),
      .addr_i (ram_addr),
      .wdata_i(exec_wdata_i),
      .rdata_o(rdata_o)
  );

  // published copy per buffer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      published_q <= '0;
    end else if (publish_i) begin
      published_q[publish_buf_i] <= ~published_q[publish_buf_i];
    end
  end

  assign published_o = published_q;

`ifndef SYNTHESIS
  // an executor write never lands on the copy the injector may be reading
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   exec_gnt_o && exec_write_i |->
                   exec_addr_i[3] != published_q[exec_addr_i[7:4]]);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(exec_gnt_o && inj_req_i));
`endif

endmodule

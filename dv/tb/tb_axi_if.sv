interface tb_axi_if
  import ppn_pkg::*;
(
    input logic aclk
);

  logic         aresetn;
  ppn_axi_req_t req;
  ppn_axi_req_t req_out;
  ppn_axi_rsp_t rsp;

  // handshakes as the slave saw them on the last rising edge
  logic         aw_fire;
  logic         w_fire;
  logic         b_fire;
  logic         ar_fire;
  logic         r_fire;
  ppn_axi_rsp_t rsp_seen;

  // a master drives every valid low while its port is in reset
  always_comb begin
    req_out = req;
    if (aresetn !== 1'b1) begin
      req_out.aw_valid = 1'b0;
      req_out.w_valid  = 1'b0;
      req_out.ar_valid = 1'b0;
    end
  end

  always_ff @(posedge aclk) begin
    aw_fire  <= req_out.aw_valid && rsp.aw_ready;
    w_fire   <= req_out.w_valid && rsp.w_ready;
    b_fire   <= rsp.b_valid && req_out.b_ready;
    ar_fire  <= req_out.ar_valid && rsp.ar_ready;
    r_fire   <= rsp.r_valid && req_out.r_ready;
    rsp_seen <= rsp;
  end

endinterface

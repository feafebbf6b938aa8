interface tb_apb_if
  import ppn_pkg::*;
(
    input logic pclk
);

  ppn_apb_req_t req;
  ppn_apb_rsp_t rsp;

  logic         done;
  ppn_apb_rsp_t rsp_seen;

  always_ff @(posedge pclk) begin
    done     <= req.psel && req.penable && rsp.pready;
    rsp_seen <= rsp;
  end

endinterface

module ppn_guard_walk
  import ppn_pkg::*;
#(
    parameter ppn_pkg::ppn_cfg_t Cfg    = ppn_pkg::PpnDefaultCfg,
    parameter int unsigned       TileId = 0
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  ppn_time_t                time_i,
    input  logic         [ModeW-1:0] mode_i,
    input  logic                     bank_i,
    input  ppn_cfg_req_t             cfg_req_i,
    output ppn_cfg_rsp_t             cfg_rsp_o,
    output logic                     window_open_o,
    output logic                     ecc_corrected_o,
    output logic                     ecc_fatal_o
);

  // every output is a free value every cycle, which covers every window and every uncorrectable
  // read, so only properties that hold for any window decision may use this model
  (* anyseq *) ppn_cfg_rsp_t free_rsp;
  (* anyseq *) logic         free_open;
  (* anyseq *) logic         free_corrected;
  (* anyseq *) logic         free_fatal;

  assign cfg_rsp_o       = free_rsp;
  assign window_open_o   = free_open;
  assign ecc_corrected_o = free_corrected;
  assign ecc_fatal_o     = free_fatal;

  logic unused_inputs;
  assign unused_inputs = ^{clk_i, rst_ni, time_i, mode_i, bank_i, cfg_req_i};

endmodule

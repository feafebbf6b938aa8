module ppn_sched_ram
  import ppn_pkg::*;
#(
    parameter ppn_cfg_t    Cfg     = PpnDefaultCfg,
    parameter int unsigned TileId  = 0,
    parameter int unsigned Walkers = 1,
    parameter int unsigned TagW    = 1
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic         [Walkers-1:0]                walk_req_i,
    input  logic         [Walkers-1:0]                walk_prio_i,
    input  logic         [Walkers-1:0][BankAddrW-1:0] walk_addr_i,
    input  logic         [Walkers-1:0][     TagW-1:0] walk_tag_i,
    output logic         [Walkers-1:0]                walk_gnt_o,
    output logic         [Walkers-1:0]                walk_rsp_valid_o,
    output logic         [   TagW-1:0]                walk_rsp_tag_o,
    output logic         [ EntryW-1:0]                walk_rsp_data_o,
    output logic                                      walk_rsp_fatal_o,
    input  ppn_cfg_req_t                              cfg_req_i,
    output ppn_cfg_rsp_t                              cfg_rsp_o,
    output logic                                      ecc_corrected_o
);

  localparam int unsigned Depth = 2 * Cfg.bank_entries;
  localparam int unsigned HalfW = EntryCodeW / 2;
  localparam int unsigned WalkerIdxW = (Walkers > 1) ? $clog2(Walkers) : 1;
  localparam int unsigned RawBit = 11;

  if (Depth != 2 ** BankAddrW || EntryCodeW != 2 * HalfW) begin : g_shape_check
    $error("ppn_sched_ram expects two banks of 2**PtrW entries in two equal macros");
  end

  typedef enum logic [1:0] {
    SrcNone = 2'd0,
    SrcWalk = 2'd1,
    SrcCfg  = 2'd2
  } src_e;

  // config request held until served
  logic                           cfg_hit;
  logic                           cfg_pend_q;
  logic                           cfg_write_q;
  logic                           cfg_raw_q;
  logic         [  BankAddrW-1:0] cfg_addr_q;
  logic         [ EntryCodeW-1:0] cfg_code_q;
  logic         [ EntryCodeW-1:0] cfg_code;

  // scrub write-back buffer
  logic                           wb_valid_q;
  logic         [  BankAddrW-1:0] wb_addr_q;
  logic         [ EntryCodeW-1:0] wb_code_q;
  logic         [ EntryCodeW-1:0] wb_code;
  logic                           wb_load;

  // arbitration
  logic         [    Walkers-1:0] walk_gnt;
  logic         [ WalkerIdxW-1:0] walk_port;
  logic         [ WalkerIdxW-1:0] rr_q;
  logic                           walk_any;
  logic                           cfg_bad;
  logic                           cfg_gnt;
  logic                           cfg_write_gnt;
  logic                           wb_gnt;

  // macro port
  logic                           ram_req;
  logic                           ram_we;
  logic         [  BankAddrW-1:0] ram_addr;
  logic         [ EntryCodeW-1:0] ram_wdata;
  logic         [ EntryCodeW-1:0] ram_rdata;

  // read pipeline
  src_e                           s1_src_q;
  logic         [ WalkerIdxW-1:0] s1_port_q;
  logic         [       TagW-1:0] s1_tag_q;
  logic         [  BankAddrW-1:0] s1_addr_q;
  logic                           s1_raw_q;
  logic                           s1_wb_ok_q;
  src_e                           s2_src_q;
  logic         [ WalkerIdxW-1:0] s2_port_q;
  logic         [       TagW-1:0] s2_tag_q;
  logic         [  BankAddrW-1:0] s2_addr_q;
  logic                           s2_raw_q;
  logic                           s2_wb_ok_q;
  logic         [     EntryW-1:0] s2_data_q;
  logic         [EntryCheckW-1:0] s2_check_q;
  logic                           s2_single_q;
  logic                           s2_double_q;
  logic         [     EntryW-1:0] dec_data;
  logic                           dec_single;
  logic                           dec_double;
  /* verilator lint_off UNUSEDSIGNAL */
  // the syndrome is only of use to a diagnostic read, which returns the stored check bits instead
  logic         [EntryCheckW-1:0] dec_syndrome;
  /* verilator lint_on UNUSEDSIGNAL */

  ppn_cfg_rsp_t                   rsp_q;
  logic                           corrected_q;

  // config request capture
  assign cfg_hit = cfg_req_i.valid && cfg_req_i.tile == TileIdW'(TileId)
                && cfg_req_i.target == 3'(CfgSched);

  ppn_secded_enc #(
      .DataW(EntryW)
  ) u_cfg_enc (
      .data_i(cfg_req_i.wdata),
      .code_o(cfg_code)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_pend_q  <= 1'b0;
      cfg_write_q <= 1'b0;
      cfg_raw_q   <= 1'b0;
      cfg_addr_q  <= '0;
      cfg_code_q  <= '0;
    end else if (cfg_hit) begin
      cfg_pend_q  <= 1'b1;
      cfg_write_q <= cfg_req_i.write;
      cfg_raw_q   <= cfg_req_i.addr[RawBit];
      cfg_addr_q  <= cfg_req_i.addr[BankAddrW-1:0];
      cfg_code_q  <= cfg_code;
    end else if (cfg_gnt || cfg_bad) begin
      cfg_pend_q <= 1'b0;
    end
  end

  // a priority request first, then the walkers round robin, then config, then write-back
  always_comb begin
    walk_gnt  = '0;
    walk_port = '0;
    walk_any  = 1'b0;
    for (int unsigned port = 0; port < Walkers; port++) begin
      if (!walk_any && walk_req_i[port] && walk_prio_i[port]) begin
        walk_any       = 1'b1;
        walk_port      = WalkerIdxW'(port);
        walk_gnt[port] = 1'b1;
      end
    end
    for (int unsigned n = 0; n < Walkers; n++) begin
      int unsigned port;
      port = 32'(rr_q) + n;
      if (port >= Walkers) begin
        port = port - Walkers;
      end
      if (!walk_any && walk_req_i[port]) begin
        walk_any       = 1'b1;
        walk_port      = WalkerIdxW'(port);
        walk_gnt[port] = 1'b1;
      end
    end
  end

  // check bits are never written from the bus
  assign cfg_bad       = cfg_pend_q && cfg_write_q && cfg_raw_q;
  assign cfg_gnt       = cfg_pend_q && !cfg_bad && !walk_any;
  assign cfg_write_gnt = cfg_gnt && cfg_write_q;
  assign wb_gnt        = wb_valid_q && !walk_any && !(cfg_pend_q && !cfg_bad);
  assign walk_gnt_o    = walk_gnt;

  always_comb begin
    ram_req   = walk_any || cfg_gnt || wb_gnt;
    ram_we    = 1'b0;
    ram_addr  = walk_addr_i[walk_port];
    ram_wdata = cfg_code_q;
    if (!walk_any && cfg_gnt) begin
      ram_we   = cfg_write_q;
      ram_addr = cfg_addr_q;
    end else if (!walk_any && wb_gnt) begin
      ram_we    = 1'b1;
      ram_addr  = wb_addr_q;
      ram_wdata = wb_code_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rr_q <= '0;
    end else if (walk_any && Walkers > 1) begin
      rr_q <= (32'(walk_port) == Walkers - 1) ? '0 : walk_port + 1'b1;
    end
  end

  // two macros side by side, check bits in the upper one
  ppn_ram_sp #(
      .Depth(Depth),
      .Width(HalfW)
  ) u_macro_lo (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata[HalfW-1:0]),
      .rdata_o(ram_rdata[HalfW-1:0])
  );

  ppn_ram_sp #(
      .Depth(Depth),
      .Width(HalfW)
  ) u_macro_hi (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata[EntryCodeW-1:HalfW]),
      .rdata_o(ram_rdata[EntryCodeW-1:HalfW])
  );

  // read stage one: macro output
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_src_q   <= SrcNone;
      s1_port_q  <= '0;
      s1_tag_q   <= '0;
      s1_addr_q  <= '0;
      s1_raw_q   <= 1'b0;
      s1_wb_ok_q <= 1'b0;
    end else begin
      s1_src_q   <= SrcNone;
      s1_wb_ok_q <= 1'b1;
      if (walk_any) begin
        s1_src_q  <= SrcWalk;
        s1_port_q <= walk_port;
        s1_tag_q  <= walk_tag_i[walk_port];
        s1_addr_q <= walk_addr_i[walk_port];
        s1_raw_q  <= 1'b0;
      end else if (cfg_gnt && !cfg_write_q) begin
        s1_src_q  <= SrcCfg;
        s1_addr_q <= cfg_addr_q;
        s1_raw_q  <= cfg_raw_q;
      end
    end
  end

  ppn_secded_dec #(
      .DataW(EntryW)
  ) u_dec (
      .code_i        (ram_rdata),
      .data_o        (dec_data),
      .single_error_o(dec_single),
      .double_error_o(dec_double),
      .syndrome_o    (dec_syndrome)
  );

  // read stage two: corrected entry
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_src_q    <= SrcNone;
      s2_port_q   <= '0;
      s2_tag_q    <= '0;
      s2_addr_q   <= '0;
      s2_raw_q    <= 1'b0;
      s2_wb_ok_q  <= 1'b0;
      s2_data_q   <= '0;
      s2_check_q  <= '0;
      s2_single_q <= 1'b0;
      s2_double_q <= 1'b0;
    end else begin
      s2_src_q <= s1_src_q;
      if (s1_src_q != SrcNone) begin
        s2_port_q   <= s1_port_q;
        s2_tag_q    <= s1_tag_q;
        s2_addr_q   <= s1_addr_q;
        s2_raw_q    <= s1_raw_q;
        s2_wb_ok_q  <= s1_wb_ok_q && !(cfg_write_gnt && cfg_addr_q == s1_addr_q);
        s2_data_q   <= dec_data;
        s2_check_q  <= ram_rdata[EntryCodeW-1:EntryW];
        s2_single_q <= dec_single;
        s2_double_q <= dec_double;
      end
    end
  end

  always_comb begin
    walk_rsp_valid_o = '0;
    if (s2_src_q == SrcWalk) begin
      walk_rsp_valid_o[s2_port_q] = 1'b1;
    end
  end

  assign walk_rsp_tag_o   = s2_tag_q;
  assign walk_rsp_data_o  = s2_data_q;
  assign walk_rsp_fatal_o = s2_double_q;

  // write-back of a corrected entry, dropped if the bus wrote that entry since
  ppn_secded_enc #(
      .DataW(EntryW)
  ) u_wb_enc (
      .data_i(s2_data_q),
      .code_o(wb_code)
  );

  assign wb_load = s2_src_q != SrcNone && s2_single_q && !s2_raw_q && s2_wb_ok_q
                && !(cfg_write_gnt && cfg_addr_q == s2_addr_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_valid_q <= 1'b0;
      wb_addr_q  <= '0;
      wb_code_q  <= '0;
    end else if (wb_load && (!wb_valid_q || wb_gnt)) begin
      wb_valid_q <= 1'b1;
      wb_addr_q  <= s2_addr_q;
      wb_code_q  <= wb_code;
    end else if (wb_gnt || (cfg_write_gnt && cfg_addr_q == wb_addr_q)) begin
      wb_valid_q <= 1'b0;
    end
  end

  // config response, one pulse per request
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q       <= '0;
      corrected_q <= 1'b0;
    end else begin
      rsp_q       <= '0;
      corrected_q <= s2_src_q != SrcNone && s2_single_q && !s2_raw_q;
      if (cfg_bad) begin
        rsp_q.ack <= 1'b1;
        rsp_q.err <= 1'b1;
      end else if (cfg_write_gnt) begin
        rsp_q.ack <= 1'b1;
      end else if (s2_src_q == SrcCfg) begin
        rsp_q.ack   <= 1'b1;
        rsp_q.err   <= !s2_raw_q && s2_double_q;
        rsp_q.rdata <= s2_raw_q ? EntryW'(s2_check_q) : s2_data_q;
      end
    end
  end

  assign cfg_rsp_o       = rsp_q;
  assign ecc_corrected_o = corrected_q;

`ifndef SYNTHESIS
  logic [Walkers-1:0][7:0] wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      for (int unsigned i = 0; i < Walkers; i++) begin
        wait_q[i] <= (walk_req_i[i] && !walk_gnt[i]) ? wait_q[i] + 1'b1 : '0;
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({walk_any, cfg_gnt, wb_gnt}));
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(walk_gnt));
  assert property (@(posedge clk_i) disable iff (!rst_ni) (walk_gnt & ~walk_req_i) == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(walk_prio_i & walk_req_i));
  assert property (@(posedge clk_i) disable iff (!rst_ni) cfg_hit |-> !cfg_pend_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(cfg_bad && s2_src_q == SrcCfg));
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(cfg_write_gnt && s2_src_q == SrcCfg));
  for (genvar i = 0; i < Walkers; i++) begin : g_starve
    assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(wait_q[i]) < Walkers);
  end
`endif

endmodule

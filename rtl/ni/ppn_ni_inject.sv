module ppn_ni_inject #(
    parameter ppn_pkg::ppn_cfg_t Cfg = ppn_pkg::PpnDefaultCfg,
    parameter int unsigned TileId = 0,
    localparam int unsigned BeAddrW = $clog2(Cfg.be_send_flits),
    localparam int unsigned BePtrW = BeAddrW + 1
) (
    input logic clk_i,
    input logic rst_ni,
    // running is not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input ppn_pkg::ppn_time_t time_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input ppn_pkg::ppn_inj_cmd_t inj_cmd_i,
    input ppn_pkg::ppn_sync_cmd_t sync_cmd_i,
    input logic tt_enable_i,
    input ppn_pkg::ppn_payload_t report_i,
    input logic [ppn_pkg::DataW-1:0] decision_word_i,
    input logic [ppn_pkg::RouteW-1:0] route_table_i[ppn_ni_pkg::NumBufs],
    output logic ram_req_o,
    output logic [ppn_ni_pkg::BufRamAddrW-1:0] ram_addr_o,
    input logic [ppn_pkg::DataW-1:0] ram_rdata_i,
    input logic [ppn_ni_pkg::NumBufs-1:0] published_i,
    output logic hold_o,
    output logic [ppn_ni_pkg::BufIdxW-1:0] hold_buf_o,
    input logic [BePtrW-1:0] be_packets_i,
    output logic [BeAddrW-1:0] be_offset_o,
    input logic [ppn_pkg::DataW-1:0] be_data_i,
    output logic be_pop_o,
    output logic [BePtrW-1:0] be_pop_count_o,
    output ppn_pkg::ppn_flit_t out_flit_o,
    input ppn_pkg::ppn_credit_t out_credit_i
);

  import ppn_pkg::*;
  import ppn_ni_pkg::*;

  localparam int unsigned CreditW = $clog2(Cfg.vc_depth + 1);
  localparam logic [CreditW-1:0] CreditFull = CreditW'(Cfg.vc_depth);
  localparam int unsigned IdleW = $clog2(CreditResyncIdle + 1);
  localparam logic [31:0] CrcInit = 32'hFFFFFFFF;

  // payload sources
  typedef enum logic [1:0] {
    SourceRam,
    SourceHeld,
    SourceReport,
    SourceDecision
  } source_e;

  // command decode
  source_e                start_source;
  logic                   tt_busy;
  logic                   inj_start;
  logic                   sync_start;
  logic                   tt_start;
  logic                   port_known;
  ppn_head_t              start_head;
  logic      [       2:0] start_kind;
  logic                   start_from_ram;
  logic      [ DataW-1:0] start_word0;
  logic      [ DataW-1:0] start_word1;
  logic      [WordsW-1:0] start_words;

  assign port_known = inj_cmd_i.port <= PortNumDecision;
  assign inj_start  = inj_cmd_i.valid & tt_enable_i & port_known & ~tt_busy;
  assign sync_start = sync_cmd_i.valid & ~inj_cmd_i.valid & ~tt_busy;
  assign tt_start   = inj_start | sync_start;

  always_comb begin
    unique case (inj_cmd_i.port)
      PortNumSync:     start_kind = KindSync;
      PortNumProbe:    start_kind = KindProbe;
      PortNumReport:   start_kind = KindReport;
      PortNumDecision: start_kind = KindDecision;
      default:         start_kind = KindData;
    endcase
  end

  always_comb begin
    start_head = '0;
    if (inj_cmd_i.valid) begin
      start_head.route   = inj_cmd_i.route;
      start_head.dst     = inj_cmd_i.dst;
      start_head.port    = inj_cmd_i.port;
      start_head.seq     = inj_cmd_i.seq;
      start_head.mode    = inj_cmd_i.mode;
      start_head.words   = WordsW'(inj_cmd_i.words_m1) + 1'b1;
      start_head.kind    = start_kind;
      start_head.startup = 1'b0;
      start_head.copy    = inj_cmd_i.copy;
      start_word1        = {time_i.cycle, time_i.tick};
    end else begin
      start_head.route   = route_table_i[sync_cmd_i.dst];
      start_head.dst     = sync_cmd_i.dst;
      start_head.port    = PortNumSync;
      start_head.seq     = time_i.cycle[SeqW-1:0];
      start_head.mode    = '0;
      start_head.words   = WordsW'(2);
      start_head.kind    = KindSync;
      start_head.startup = 1'b1;
      start_word1        = sync_cmd_i.epoch;
    end
    start_head.src  = TileIdW'(TileId);
    start_head.hops = route_hops(start_head.route);
  end

  assign start_from_ram = inj_cmd_i.valid && inj_cmd_i.port < PortW'(NumBufs);
  assign start_words    = start_head.words;

  always_comb begin
    if (start_from_ram) begin
      start_source = SourceRam;
    end else if (start_head.kind == KindReport) begin
      start_source = SourceReport;
    end else if (start_head.kind == KindDecision) begin
      start_source = SourceDecision;
    end else begin
      start_source = SourceHeld;
    end
  end

  // sync and probe carry now of the command's tick
  assign start_word0 = (start_head.kind == KindSync || start_head.kind == KindProbe) ?
      time_i.now : '0;

  // TT message state
  logic                  tt_active_q;
  source_e               tt_source_q;
  logic    [BufIdxW-1:0] tt_buffer_q;
  logic                  tt_copy_q;
  logic    [ WordsW-1:0] tt_words_q;
  logic    [ WordsW-1:0] tt_count_q;
  logic    [  DataW-1:0] tt_word0_q;
  logic    [  DataW-1:0] tt_word1_q;
  logic    [       31:0] tt_crc_q;
  logic    [  DataW-1:0] tt_payload;
  logic                  tt_payload_step;
  logic                  tt_tail_step;
  logic                  tt_flit;

  assign tt_busy         = tt_active_q;
  assign tt_payload_step = tt_active_q && tt_count_q != tt_words_q;
  assign tt_tail_step    = tt_active_q && tt_count_q == tt_words_q;
  assign tt_flit         = tt_start | tt_active_q;

  // report and decision words are read live on the tick their flit is formed: word k of a
  // message fired on tick i on tick i + 1 + k, after the monitor and manager have latched them
  always_comb begin
    tt_payload = '0;
    unique case (tt_source_q)
      SourceRam: tt_payload = ram_rdata_i;
      SourceReport: tt_payload = report_i[tt_count_q[2:0]];
      SourceDecision: begin
        if (tt_count_q == '0) begin
          tt_payload = decision_word_i;
        end
      end
      default: begin
        if (tt_count_q == '0) begin
          tt_payload = tt_word0_q;
        end else if (tt_count_q == WordsW'(1)) begin
          tt_payload = tt_word1_q;
        end
      end
    endcase
  end

  // TX buffer reads, one word ahead of the link
  always_comb begin
    ram_req_o  = 1'b0;
    ram_addr_o = '0;
    if (tt_start && start_from_ram) begin
      ram_req_o  = 1'b1;
      ram_addr_o = {inj_cmd_i.port[BufIdxW-1:0], published_i[inj_cmd_i.port[BufIdxW-1:0]], 3'd0};
    end else if (tt_payload_step && tt_source_q == SourceRam &&
                 tt_count_q + 1'b1 != tt_words_q) begin
      ram_req_o  = 1'b1;
      ram_addr_o = {tt_buffer_q, tt_copy_q, 3'(tt_count_q + 1'b1)};
    end
  end

  // The buffer of a replicated pair is held from copy A's start until copy B's last RAM read, so
  // both copies read the half that was published when copy A started. Once copy B has started,
  // only its last read ends the hold, to keep the half it reads from being written.
  logic               hold_q;
  logic [BufIdxW-1:0] hold_buf_q;
  logic               hold_b_q;
  logic               hold_set;
  logic               hold_b_start;
  logic               hold_b_done;
  logic               hold_drop;

  assign hold_set = inj_start && start_from_ram && inj_cmd_i.paired && !inj_cmd_i.copy;
  assign hold_b_start = inj_start && start_from_ram && inj_cmd_i.copy && hold_q && !hold_b_q &&
                        inj_cmd_i.port[BufIdxW-1:0] == hold_buf_q;
  assign hold_b_done = (hold_b_start && start_words == WordsW'(1)) ||
                       (hold_b_q && tt_payload_step && tt_count_q + WordsW'(2) == tt_words_q);

  // copy B did not come
  assign hold_drop = !hold_b_q && ((tt_start && !hold_b_start) || (inj_cmd_i.valid && !inj_start) ||
                                   !tt_enable_i || time_i.boundary);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q     <= 1'b0;
      hold_buf_q <= '0;
      hold_b_q   <= 1'b0;
    end else if (hold_set) begin
      hold_q     <= 1'b1;
      hold_buf_q <= inj_cmd_i.port[BufIdxW-1:0];
      hold_b_q   <= 1'b0;
    end else if (hold_b_done || hold_drop) begin
      hold_q   <= 1'b0;
      hold_b_q <= 1'b0;
    end else if (hold_b_start) begin
      hold_b_q <= 1'b1;
    end
  end

  // the executor sees the hold from copy A's start tick on
  assign hold_o     = hold_q || hold_set;
  assign hold_buf_o = hold_set ? inj_cmd_i.port[BufIdxW-1:0] : hold_buf_q;

  // BE packet state
  logic               [ NumVc-1:0][CreditW-1:0] credit_q;
  logic               [ NumVc-1:0][  IdleW-1:0] idle_q;
  logic                                         be_active_q;
  logic                                         be_vc_q;
  logic               [WordsW-1:0]              be_words_q;
  logic               [WordsW-1:0]              be_count_q;
  logic               [      31:0]              be_crc_q;
  // spare descriptor bits are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  ppn_ni_be_tx_desc_t                           be_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  ppn_head_t                                    be_head;
  logic                                         be_vc;
  logic                                         be_ready;
  logic                                         be_send;
  logic                                         be_head_step;
  logic                                         be_tail_step;

  assign be_desc        = ppn_ni_be_tx_desc_t'(be_data_i);
  assign be_vc          = be_active_q ? be_vc_q : be_desc.vc;
  assign be_ready       = (be_active_q || be_packets_i != '0) && credit_q[be_vc] != '0;
  assign be_send        = be_ready & ~tt_flit;
  assign be_head_step   = be_send & ~be_active_q;
  assign be_tail_step   = be_send & be_active_q & (be_count_q == be_words_q);
  assign be_offset_o    = be_active_q ? BeAddrW'(be_count_q) + 1'b1 : '0;
  assign be_pop_o       = be_tail_step;
  assign be_pop_count_o = BePtrW'(be_words_q) + 1'b1;

  always_comb begin
    be_head       = '0;
    be_head.route = route_table_i[be_desc.dst];
    be_head.src   = TileIdW'(TileId);
    be_head.dst   = be_desc.dst;
    be_head.words = be_desc.words;
    be_head.kind  = KindBe;
    be_head.hops  = route_hops(be_head.route);
  end

  // one CRC step per cycle, shared by TT and BE
  logic [     31:0] crc_in;
  logic [DataW-1:0] crc_data;
  logic [     31:0] crc_out;

  always_comb begin
    crc_in   = CrcInit;
    crc_data = '0;
    if (tt_start) begin
      crc_data = crc_head(start_head);
    end else if (tt_active_q) begin
      crc_in   = tt_crc_q;
      crc_data = tt_payload;
    end else if (be_head_step) begin
      crc_data = crc_head(be_head);
    end else begin
      crc_in   = be_crc_q;
      crc_data = be_data_i;
    end
  end

  ppn_crc32 u_crc (
      .crc_i (crc_in),
      .data_i(crc_data),
      .crc_o (crc_out)
  );

  // link register
  ppn_flit_t flit_d;

  always_comb begin
    flit_d = FlitIdle;
    if (tt_start) begin
      flit_d.valid = 1'b1;
      flit_d.cls   = ClassTt;
      flit_d.head  = 1'b1;
      flit_d.data  = start_head;
    end else if (tt_active_q) begin
      flit_d.valid = 1'b1;
      flit_d.cls   = ClassTt;
      flit_d.tail  = tt_tail_step;
      flit_d.data  = tt_tail_step ? {32'd0, ~tt_crc_q} : tt_payload;
    end else if (be_send) begin
      flit_d.valid = 1'b1;
      flit_d.cls   = ClassBe;
      flit_d.vc    = be_vc;
      flit_d.head  = be_head_step;
      flit_d.tail  = be_tail_step;
      if (be_head_step) begin
        flit_d.data = be_head;
      end else if (be_tail_step) begin
        flit_d.data = {32'd0, ~be_crc_q};
      end else begin
        flit_d.data = be_data_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_flit_o  <= FlitIdle;
      tt_active_q <= 1'b0;
      tt_source_q <= SourceHeld;
      tt_buffer_q <= '0;
      tt_copy_q   <= 1'b0;
      tt_words_q  <= '0;
      tt_count_q  <= '0;
      tt_word0_q  <= '0;
      tt_word1_q  <= '0;
      tt_crc_q    <= '0;
      be_active_q <= 1'b0;
      be_vc_q     <= 1'b0;
      be_words_q  <= '0;
      be_count_q  <= '0;
      be_crc_q    <= '0;
    end else begin
      out_flit_o <= flit_d;

      if (tt_start) begin
        tt_active_q <= 1'b1;
        tt_source_q <= start_source;
        tt_buffer_q <= inj_cmd_i.port[BufIdxW-1:0];
        tt_copy_q   <= published_i[inj_cmd_i.port[BufIdxW-1:0]];
        tt_words_q  <= start_words;
        tt_count_q  <= '0;
        tt_word0_q  <= start_word0;
        tt_word1_q  <= (start_head.kind == KindSync) ? start_word1 : '0;
        tt_crc_q    <= crc_out;
      end else if (tt_payload_step) begin
        tt_count_q <= tt_count_q + 1'b1;
        tt_crc_q   <= crc_out;
      end else if (tt_tail_step) begin
        tt_active_q <= 1'b0;
      end

      if (be_head_step) begin
        be_active_q <= 1'b1;
        be_vc_q     <= be_desc.vc;
        be_words_q  <= be_desc.words;
        be_count_q  <= '0;
        be_crc_q    <= crc_out;
      end else if (be_tail_step) begin
        be_active_q <= 1'b0;
      end else if (be_send) begin
        be_count_q <= be_count_q + 1'b1;
        be_crc_q   <= crc_out;
      end
    end
  end

  // credits toward the router local input, restored after an idle spell on an empty VC
  for (genvar v = 0; v < int'(NumVc); v++) begin : g_vc
    logic sent;
    logic resync;

    assign sent = be_send && be_vc == 1'(v);
    // a head sent on the restoring cycle would go uncounted, so that cycle does not restore
    assign resync = idle_q[v] == IdleW'(CreditResyncIdle) && out_credit_i.empty[v] &&
                    !(be_active_q && be_vc_q == 1'(v)) && !sent;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        credit_q[v] <= CreditFull;
        idle_q[v]   <= '0;
      end else begin
        if (resync) begin
          credit_q[v] <= CreditFull;
        end else begin
          credit_q[v] <= credit_q[v] - CreditW'(sent) + CreditW'(out_credit_i.credit[v]);
        end
        if (sent) begin
          idle_q[v] <= '0;
        end else if (idle_q[v] != IdleW'(CreditResyncIdle)) begin
          idle_q[v] <= idle_q[v] + 1'b1;
        end
      end
    end
  end

`ifndef SYNTHESIS
  // one TT message at a time, head on the tick after its start, then one flit per tick
  assert property (@(posedge clk_i) disable iff (!rst_ni) tt_start |-> !tt_active_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   tt_start |=> out_flit_o.valid && out_flit_o.cls && out_flit_o.head);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   out_flit_o.valid && out_flit_o.cls && !out_flit_o.tail |=>
                   out_flit_o.valid && out_flit_o.cls && !out_flit_o.head);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   out_flit_o.valid && out_flit_o.cls && out_flit_o.head |-> $past(
      tt_start
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   out_flit_o.valid && out_flit_o.cls |-> $past(
      tt_flit
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(be_send && tt_flit));
  assert property (@(posedge clk_i) disable iff (!rst_ni) be_send |-> credit_q[be_vc] != '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   credit_q[0] <= CreditFull && credit_q[1] <= CreditFull);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(out_credit_i.credit[0] && credit_q[0] == CreditFull && !g_vc[0].sent));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(out_credit_i.credit[1] && credit_q[1] == CreditFull && !g_vc[1].sent));

  // half that copy A of the held buffer reads
  logic hold_half_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_half_q <= 1'b0;
    end else if (hold_set) begin
      hold_half_q <= published_i[inj_cmd_i.port[BufIdxW-1:0]];
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   hold_q |-> published_i[hold_buf_q] == hold_half_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   hold_b_start |-> ram_req_o && ram_addr_o == {hold_buf_q, hold_half_q, 3'd0});
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   hold_b_q |-> tt_active_q && tt_source_q == SourceRam && tt_buffer_q == hold_buf_q);
  // a hold outlives no cycle boundary but the one copy B may run across
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   hold_q && time_i.boundary && !hold_set && !hold_b_q |=> !hold_q);
`endif

endmodule

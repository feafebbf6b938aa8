module ppn_formal_pair
  import ppn_pkg::*;
  import ppn_ni_pkg::*;
#(
    parameter ppn_cfg_t    Cfg    = PpnFormalCfg,
    parameter int unsigned TileId = 1
) (
    input logic                                                    clk_i,
    input logic                                                    rst_ni,
    input logic                                                    wbeat_valid_i,
    input ppn_ni_wbeat_t                                           wbeat_i,
    input logic                                                    rcmd_valid_i,
    input ppn_ni_rcmd_t                                            rcmd_i,
    input logic                                                    b_ready_i,
    input logic                                                    r_ready_i,
    input ppn_inj_cmd_t                                            inj_cmd_i,
    input ppn_sync_cmd_t                                           sync_cmd_i,
    input logic                                                    tt_enable_i,
    input ppn_payload_t                                            report_i,
    input logic          [                  DataW-1:0]             decision_word_i,
    input logic          [                NumBufs-1:0][RouteW-1:0] routes_i,
    input logic          [$clog2(Cfg.be_send_flits):0]             be_packets_i,
    input logic          [                  DataW-1:0]             be_data_i,
    input ppn_credit_t                                             out_credit_i,
    input logic          [                  DataW-1:0]             rx_rdata_i,
    input logic                                                    rx_status_copy_i,
    input logic          [                  DataW-1:0]             rx_status_word8_i,
    input logic          [                  DataW-1:0]             rx_status_word9_i,
    input logic                                                    rx_new_i,
    input logic          [$clog2(Cfg.be_send_flits):0]             sq_free_i,
    input logic          [                  DataW-1:0]             rq_data_i,
    input logic          [                  DataW-1:0]             rq_head_i,
    input logic          [$clog2(Cfg.be_recv_flits):0]             rq_packets_i,
    input ppn_time_t                                               time_i,
    input logic          [                       15:0]             tile_status_i
);

  localparam int unsigned RecvAddrW = $clog2(Cfg.be_recv_flits);

  logic                                          wbeat_ready;
  logic                                          b_valid;
  logic          [                          1:0] b_resp;
  logic                                          tx_req;
  logic                                          tx_write;
  logic          [              BufRamAddrW-1:0] tx_addr;
  logic          [                    DataW-1:0] tx_wdata;
  logic                                          tx_gnt;
  logic          [                    DataW-1:0] tx_rdata;
  logic                                          tx_publish;
  logic          [                  BufIdxW-1:0] tx_publish_buf;
  logic          [                  NumBufs-1:0] tx_published;
  logic                                          inj_req;
  logic          [              BufRamAddrW-1:0] inj_addr;
  logic                                          hold;
  logic          [                  BufIdxW-1:0] hold_buf;
  logic          [                   RouteW-1:0] route_table    [NumBufs];

  // outputs that no property here reads
  logic                                          rcmd_ready;
  logic                                          r_valid;
  ppn_ni_rbeat_t                                 r_beat;
  logic                                          rx_read;
  logic          [              BufRamAddrW-1:0] rx_read_addr;
  logic          [                  BufIdxW-1:0] rx_status_buf;
  logic                                          sq_push;
  logic          [                    DataW-1:0] sq_data;
  logic                                          sq_commit;
  logic                                          sq_abort;
  logic          [                RecvAddrW-1:0] rq_offset;
  logic                                          rq_pop;
  logic          [                  RecvAddrW:0] rq_pop_count;
  logic          [                     CtxW-1:0] events;
  logic                                          irq;
  logic                                          be_room;
  logic          [$clog2(Cfg.be_send_flits)-1:0] be_offset;
  logic                                          be_pop;
  logic          [  $clog2(Cfg.be_send_flits):0] be_pop_count;
  ppn_flit_t                                     out_flit;

  for (genvar b = 0; b < NumBufs; b++) begin : g_route
    assign route_table[b] = routes_i[b];
  end

  ppn_ni_inject #(
      .Cfg   (Cfg),
      .TileId(TileId)
  ) u_inject (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .time_i         (time_i),
      .inj_cmd_i      (inj_cmd_i),
      .sync_cmd_i     (sync_cmd_i),
      .tt_enable_i    (tt_enable_i),
      .report_i       (report_i),
      .decision_word_i(decision_word_i),
      .route_table_i  (route_table),
      .ram_req_o      (inj_req),
      .ram_addr_o     (inj_addr),
      .ram_rdata_i    (tx_rdata),
      .published_i    (tx_published),
      .hold_o         (hold),
      .hold_buf_o     (hold_buf),
      .be_packets_i   (be_packets_i),
      .be_offset_o    (be_offset),
      .be_data_i      (be_data_i),
      .be_pop_o       (be_pop),
      .be_pop_count_o (be_pop_count),
      .out_flit_o     (out_flit),
      .out_credit_i   (out_credit_i)
  );

  ppn_ni_exec #(
      .Cfg   (Cfg),
      .TileId(TileId)
  ) u_exec (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .wbeat_valid_i    (wbeat_valid_i),
      .wbeat_i          (wbeat_i),
      .wbeat_ready_o    (wbeat_ready),
      .rcmd_valid_i     (rcmd_valid_i),
      .rcmd_i           (rcmd_i),
      .rcmd_ready_o     (rcmd_ready),
      .b_valid_o        (b_valid),
      .b_resp_o         (b_resp),
      .b_ready_i        (b_ready_i),
      .r_valid_o        (r_valid),
      .r_beat_o         (r_beat),
      .r_ready_i        (r_ready_i),
      .tx_req_o         (tx_req),
      .tx_write_o       (tx_write),
      .tx_addr_o        (tx_addr),
      .tx_wdata_o       (tx_wdata),
      .tx_gnt_i         (tx_gnt),
      .tx_rdata_i       (tx_rdata),
      .tx_published_i   (tx_published),
      .tx_publish_o     (tx_publish),
      .tx_publish_buf_o (tx_publish_buf),
      .tx_hold_i        (hold),
      .tx_hold_buf_i    (hold_buf),
      .rx_read_o        (rx_read),
      .rx_read_addr_o   (rx_read_addr),
      .rx_rdata_i       (rx_rdata_i),
      .rx_status_buf_o  (rx_status_buf),
      .rx_status_copy_i (rx_status_copy_i),
      .rx_status_word8_i(rx_status_word8_i),
      .rx_status_word9_i(rx_status_word9_i),
      .rx_new_i         (rx_new_i),
      .sq_push_o        (sq_push),
      .sq_data_o        (sq_data),
      .sq_commit_o      (sq_commit),
      .sq_abort_o       (sq_abort),
      .sq_free_i        (sq_free_i),
      .rq_offset_o      (rq_offset),
      .rq_data_i        (rq_data_i),
      .rq_head_i        (rq_head_i),
      .rq_pop_o         (rq_pop),
      .rq_pop_count_o   (rq_pop_count),
      .rq_packets_i     (rq_packets_i),
      .time_i           (time_i),
      .tile_status_i    (tile_status_i),
      .events_o         (events),
      .irq_o            (irq),
      .be_room_o        (be_room)
  );

  ppn_ni_txbuf u_txbuf (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .inj_req_i    (inj_req),
      .inj_addr_i   (inj_addr),
      .exec_req_i   (tx_req),
      .exec_write_i (tx_write),
      .exec_addr_i  (tx_addr),
      .exec_wdata_i (tx_wdata),
      .exec_gnt_o   (tx_gnt),
      .rdata_o      (tx_rdata),
      .publish_i    (tx_publish),
      .publish_buf_i(tx_publish_buf),
      .published_o  (tx_published)
  );

  logic unused_outputs;
  assign unused_outputs = ^{rcmd_ready, r_valid, r_beat, rx_read, rx_read_addr, rx_status_buf,
                            sq_push, sq_data, sq_commit, sq_abort, rq_offset, rq_pop, rq_pop_count,
                            events, irq, be_room, be_offset, be_pop, be_pop_count, out_flit,
                            wbeat_ready, b_valid, b_resp};

  // the pair as the specification bounds it: from copy A's fire while copy B is awaited, then
  // copy B's reads
  logic               inj_fire;
  logic               sync_fire;
  logic               a_fire;
  logic               b_fire;
  logic               pair_end;
  logic               ram_write;
  logic               wait_q;
  logic [BufIdxW-1:0] pair_buf_q;
  logic               pair_half_q;
  logic [        2:0] b_reads_q;

  // a command in flight is the one state of the injector this model reads
  assign inj_fire = inj_cmd_i.valid && tt_enable_i && inj_cmd_i.port <= PortNumDecision &&
                    !u_inject.tt_busy;
  assign sync_fire = sync_cmd_i.valid && !inj_cmd_i.valid && !u_inject.tt_busy;
  assign a_fire = inj_fire && inj_cmd_i.port < PortW'(NumBufs) && inj_cmd_i.paired &&
                  !inj_cmd_i.copy;
  // a copy B on the first tick of the next cycle belongs to no pair of this one
  assign b_fire = inj_fire && wait_q && inj_cmd_i.copy && inj_cmd_i.port == PortW'(pair_buf_q) &&
                  !time_i.boundary;
  assign pair_end = wait_q && (inj_cmd_i.valid || sync_fire || !tt_enable_i || time_i.boundary);
  assign ram_write = tx_req && tx_write && tx_gnt;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q      <= 1'b0;
      pair_buf_q  <= '0;
      pair_half_q <= 1'b0;
      b_reads_q   <= '0;
    end else begin
      if (a_fire) begin
        wait_q      <= 1'b1;
        pair_buf_q  <= inj_cmd_i.port[BufIdxW-1:0];
        pair_half_q <= tx_published[inj_cmd_i.port[BufIdxW-1:0]];
      end else if (b_fire || pair_end) begin
        wait_q <= 1'b0;
      end
      if (b_fire) begin
        b_reads_q <= inj_cmd_i.words_m1;
      end else if (b_reads_q != '0 && inj_req) begin
        b_reads_q <= b_reads_q - 1'b1;
      end
    end
  end

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
  end

  always_comb begin
    if (rst_ni && started_q) begin
      // copy B starts on the half that copy A read, and reads only that half
      if (b_fire) begin
        assert (inj_req && inj_addr == {pair_buf_q, pair_half_q, 3'd0});
      end
      if (b_reads_q != '0 && inj_req) begin
        assert (inj_addr[7:3] == {pair_buf_q, pair_half_q});
      end

      // the hold covers exactly that span
      if (a_fire) begin
        assert (hold && hold_buf == inj_cmd_i.port[BufIdxW-1:0]);
      end else if (wait_q || b_reads_q != '0) begin
        assert (hold && hold_buf == pair_buf_q);
      end else begin
        assert (!hold);
      end

      // that half stays published and unwritten until copy B's last read
      if (wait_q || b_reads_q != '0) begin
        assert (tx_published[pair_buf_q] == pair_half_q);
        assert (!(ram_write && tx_addr[7:3] == {pair_buf_q, pair_half_q}));
      end
    end
  end
`endif

endmodule

module ppn_formal_hold
  import ppn_pkg::*;
  import ppn_ni_pkg::*;
#(
    parameter ppn_cfg_t    Cfg    = PpnFormalCfg,
    parameter int unsigned TileId = 1
) (
    input logic                                        clk_i,
    input logic                                        rst_ni,
    input logic                                        wbeat_valid_i,
    input ppn_ni_wbeat_t                               wbeat_i,
    input logic                                        rcmd_valid_i,
    input ppn_ni_rcmd_t                                rcmd_i,
    input logic                                        b_ready_i,
    input logic                                        r_ready_i,
    input logic                                        inj_req_i,
    input logic          [            BufRamAddrW-1:0] inj_addr_i,
    input logic                                        hold_i,
    input logic          [                BufIdxW-1:0] hold_buf_i,
    input logic          [                  DataW-1:0] rx_rdata_i,
    input logic                                        rx_status_copy_i,
    input logic          [                  DataW-1:0] rx_status_word8_i,
    input logic          [                  DataW-1:0] rx_status_word9_i,
    input logic                                        rx_new_i,
    input logic          [$clog2(Cfg.be_send_flits):0] sq_free_i,
    input logic          [                  DataW-1:0] rq_data_i,
    input logic          [                  DataW-1:0] rq_head_i,
    input logic          [$clog2(Cfg.be_recv_flits):0] rq_packets_i,
    input ppn_time_t                                   time_i,
    input logic          [                       15:0] tile_status_i
);

  localparam int unsigned RecvAddrW = $clog2(Cfg.be_recv_flits);

  logic                            wbeat_ready;
  logic                            b_valid;
  logic          [            1:0] b_resp;
  logic                            tx_req;
  logic                            tx_write;
  logic          [BufRamAddrW-1:0] tx_addr;
  logic          [      DataW-1:0] tx_wdata;
  logic                            tx_gnt;
  logic          [      DataW-1:0] tx_rdata;
  logic                            tx_publish;
  logic          [    BufIdxW-1:0] tx_publish_buf;
  logic          [    NumBufs-1:0] tx_published;

  // outputs that no property here reads
  logic                            rcmd_ready;
  logic                            r_valid;
  ppn_ni_rbeat_t                   r_beat;
  logic                            rx_read;
  logic          [BufRamAddrW-1:0] rx_read_addr;
  logic          [    BufIdxW-1:0] rx_status_buf;
  logic                            sq_push;
  logic          [      DataW-1:0] sq_data;
  logic                            sq_commit;
  logic                            sq_abort;
  logic          [  RecvAddrW-1:0] rq_offset;
  logic                            rq_pop;
  logic          [    RecvAddrW:0] rq_pop_count;
  logic          [       CtxW-1:0] events;
  logic                            irq;
  logic                            be_room;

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
      .tx_hold_i        (hold_i),
      .tx_hold_buf_i    (hold_buf_i),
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
      .inj_req_i    (inj_req_i),
      .inj_addr_i   (inj_addr_i),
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
                            events, irq, be_room};

  // the last beat of a burst owes one B response, and a TX publish waits with it
  logic               last_taken;
  logic               ram_write;
  logic               owed_q;
  logic [BufIdxW-1:0] owed_buf_q;
  logic               hold_q;
  logic [BufIdxW-1:0] hold_buf_q;
  logic [NumBufs-1:0] published_q;

  assign last_taken = wbeat_valid_i && wbeat_ready && wbeat_i.last;
  assign ram_write  = tx_req && tx_write && tx_gnt;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q      <= 1'b0;
      owed_buf_q  <= '0;
      hold_q      <= 1'b0;
      hold_buf_q  <= '0;
      published_q <= '0;
    end else begin
      if (last_taken && !b_valid) begin
        owed_q     <= 1'b1;
        owed_buf_q <= wbeat_i.index;
      end else if (b_valid) begin
        owed_q <= 1'b0;
      end
      hold_q      <= hold_i;
      hold_buf_q  <= hold_buf_i;
      published_q <= tx_published;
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
      // a held buffer keeps its published half
      if (hold_q) begin
        assert (tx_published[hold_buf_q] == published_q[hold_buf_q]);
      end

      // a write never lands on the published half, the one the injector reads
      if (ram_write) begin
        assert (tx_addr[3] != tx_published[tx_addr[7:4]]);
      end

      // a publish goes out with its OKAY response
      if (tx_publish) begin
        assert (b_valid && b_resp == AxiRespOkay);
      end

      // a burst waits for its response only behind the hold on its own buffer
      if (last_taken && !b_valid) begin
        assert (hold_i && hold_buf_i == wbeat_i.index);
      end

      // while a publish waits no write beat is taken and no other response leaves, and it
      // leaves on the first tick that its buffer is free and the response can be taken
      if (owed_q) begin
        assert (!(wbeat_valid_i && wbeat_ready));
        if (tx_publish) begin
          assert (tx_publish_buf == owed_buf_q);
        end
        if (b_valid) begin
          assert (tx_publish);
        end
        if (!(hold_i && hold_buf_i == owed_buf_q) && b_ready_i) begin
          assert (b_valid);
        end
      end else if (b_valid) begin
        assert (last_taken);
      end
    end
  end
`endif

endmodule

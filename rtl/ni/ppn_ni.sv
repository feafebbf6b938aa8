module ppn_ni #(
    parameter ppn_pkg::ppn_cfg_t Cfg = ppn_pkg::PpnDefaultCfg,
    parameter int unsigned TileId = 0,
    parameter bit CollectReports = 1'b0,
    parameter type axi_req_t = ppn_pkg::ppn_axi_req_t,
    parameter type axi_rsp_t = ppn_pkg::ppn_axi_rsp_t
) (
    input  logic                                            clk_i,
    // the assertions use the resets as disable conditions
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                            rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                            aclk_i,
    input  logic                                            aresetn_i,
    input  axi_req_t                                        axi_req_i,
    output axi_rsp_t                                        axi_rsp_o,
    output logic                                            irq_o,
    input  ppn_pkg::ppn_time_t                              time_i,
    input  ppn_pkg::ppn_inj_cmd_t                           inj_cmd_i,
    input  ppn_pkg::ppn_sync_cmd_t                          sync_cmd_i,
    output ppn_pkg::ppn_flit_t                              out_flit_o,
    input  ppn_pkg::ppn_credit_t                            out_credit_i,
    input  ppn_pkg::ppn_flit_t                              in_flit_i,
    output ppn_pkg::ppn_credit_t                            in_credit_o,
    output ppn_pkg::ppn_sync_rx_t                           sync_rx_o,
    output ppn_pkg::ppn_arrival_head_t                      arrival_head_o,
    output ppn_pkg::ppn_arrival_end_t                       arrival_end_o,
    input  logic                       [               2:0] rx_class_i,
    input  logic                                            rx_paired_i,
    input  logic                                            rx_veto_i,
    input  ppn_pkg::ppn_payload_t                           report_i,
    input  logic                       [ppn_pkg::DataW-1:0] decision_word_i,
    output ppn_pkg::ppn_msg_rx_t                            report_rx_o,
    output ppn_pkg::ppn_msg_rx_t                            decision_rx_o,
    input  ppn_pkg::ppn_cfg_req_t                           cfg_req_i,
    output ppn_pkg::ppn_cfg_rsp_t                           cfg_rsp_o,
    input  logic                       [              15:0] tile_status_i,
    output logic                       [ ppn_pkg::CtxW-1:0] events_o,
    output logic                                            be_drop_o,
    output logic                                            be_reject_o,
    input  logic                                            tt_enable_i,
    input  logic                       [              15:0] be_stall_limit_i,
    output logic                                            tile_idle_o
);

  import ppn_pkg::*;
  import ppn_ni_pkg::*;

  localparam int unsigned SendAddrW = $clog2(Cfg.be_send_flits);
  localparam int unsigned SendPtrW = SendAddrW + 1;
  localparam int unsigned RecvAddrW = $clog2(Cfg.be_recv_flits);
  localparam int unsigned RecvPtrW = RecvAddrW + 1;

  // reset views across the crossing
  logic noc_up;
  logic tile_up;
  // the executor's assertions sample this reset on the clock, which verilator takes
  // for a synchronous reset
  /* verilator lint_off SYNCASYNCNET */
  logic core_rst_n;
  /* verilator lint_on SYNCASYNCNET */

  ppn_rst_level u_noc_up (
      .clk_i (aclk_i),
      .rst_ni(aresetn_i),
      .req_ni(rst_ni),
      .up_o  (noc_up)
  );

  ppn_rst_level u_tile_up (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .req_ni(aresetn_i),
      .up_o  (tile_up)
  );

  // the command executor restarts with the tile side, buffers and queues do not
  assign core_rst_n = rst_ni & tile_up;

  // crossing FIFOs
  logic                wbeat_push_valid;
  logic                wbeat_push_ready;
  ppn_ni_wbeat_t       wbeat_push;
  logic                wbeat_pop_valid;
  logic                wbeat_pop_ready;
  ppn_ni_wbeat_t       wbeat_pop;
  logic                rcmd_push_valid;
  logic                rcmd_push_ready;
  ppn_ni_rcmd_t        rcmd_push;
  logic                rcmd_pop_valid;
  logic                rcmd_pop_ready;
  ppn_ni_rcmd_t        rcmd_pop;
  logic                b_push_valid;
  logic                b_push_ready;
  logic          [1:0] b_push;
  logic                b_pop_valid;
  logic                b_pop_ready;
  logic          [1:0] b_pop;
  logic                r_push_valid;
  logic                r_push_ready;
  ppn_ni_rbeat_t       r_push;
  logic                r_pop_valid;
  logic                r_pop_ready;
  ppn_ni_rbeat_t       r_pop;

  ppn_afifo #(
      .T    (ppn_ni_wbeat_t),
      .Depth(Cfg.afifo_depth)
  ) u_wbeat_fifo (
      .wclk_i  (aclk_i),
      .wrst_ni (aresetn_i),
      .wvalid_i(wbeat_push_valid),
      .wready_o(wbeat_push_ready),
      .wdata_i (wbeat_push),
      .rclk_i  (clk_i),
      .rrst_ni (rst_ni),
      .rvalid_o(wbeat_pop_valid),
      .rready_i(wbeat_pop_ready),
      .rdata_o (wbeat_pop)
  );

  ppn_afifo #(
      .T    (ppn_ni_rcmd_t),
      .Depth(Cfg.afifo_depth)
  ) u_rcmd_fifo (
      .wclk_i  (aclk_i),
      .wrst_ni (aresetn_i),
      .wvalid_i(rcmd_push_valid),
      .wready_o(rcmd_push_ready),
      .wdata_i (rcmd_push),
      .rclk_i  (clk_i),
      .rrst_ni (rst_ni),
      .rvalid_o(rcmd_pop_valid),
      .rready_i(rcmd_pop_ready),
      .rdata_o (rcmd_pop)
  );

  ppn_afifo #(
      .T    (logic [1:0]),
      .Depth(Cfg.afifo_depth)
  ) u_b_fifo (
      .wclk_i  (clk_i),
      .wrst_ni (rst_ni),
      .wvalid_i(b_push_valid),
      .wready_o(b_push_ready),
      .wdata_i (b_push),
      .rclk_i  (aclk_i),
      .rrst_ni (aresetn_i),
      .rvalid_o(b_pop_valid),
      .rready_i(b_pop_ready),
      .rdata_o (b_pop)
  );

  ppn_afifo #(
      .T    (ppn_ni_rbeat_t),
      .Depth(Cfg.afifo_depth)
  ) u_r_fifo (
      .wclk_i  (clk_i),
      .wrst_ni (rst_ni),
      .wvalid_i(r_push_valid),
      .wready_o(r_push_ready),
      .wdata_i (r_push),
      .rclk_i  (aclk_i),
      .rrst_ni (aresetn_i),
      .rvalid_o(r_pop_valid),
      .rready_i(r_pop_ready),
      .rdata_o (r_pop)
  );

  // levels across the crossing
  logic be_room;
  logic be_room_tile;
  logic irq_noc;
  logic idle_tile;
  logic idle_noc;

  ppn_sync u_be_room_sync (
      .clk_i (aclk_i),
      .rst_ni(aresetn_i),
      .d_i   (be_room),
      .q_o   (be_room_tile)
  );

  ppn_sync u_irq_sync (
      .clk_i (aclk_i),
      .rst_ni(aresetn_i),
      .d_i   (irq_noc),
      .q_o   (irq_o)
  );

  ppn_sync u_idle_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (idle_tile),
      .q_o   (idle_noc)
  );

  assign tile_idle_o = idle_noc & ~wbeat_pop_valid & ~rcmd_pop_valid;

  // The FIFO ends and tile_up take a tile reset through separate levels that can fall one
  // edge apart. The executor therefore sees a head only while tile_up is high, so it never
  // acts on one from inside its reset.
  logic exec_wbeat_valid;
  logic exec_rcmd_valid;

  assign exec_wbeat_valid = wbeat_pop_valid & tile_up;
  assign exec_rcmd_valid  = rcmd_pop_valid & tile_up;

  // tile side
  ppn_ni_axi #(
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_axi (
      .aclk_i       (aclk_i),
      .aresetn_i    (aresetn_i),
      .noc_up_i     (noc_up),
      .be_room_i    (be_room_tile),
      .axi_req_i    (axi_req_i),
      .axi_rsp_o    (axi_rsp_o),
      .wbeat_valid_o(wbeat_push_valid),
      .wbeat_o      (wbeat_push),
      .wbeat_ready_i(wbeat_push_ready),
      .rcmd_valid_o (rcmd_push_valid),
      .rcmd_o       (rcmd_push),
      .rcmd_ready_i (rcmd_push_ready),
      .b_valid_i    (b_pop_valid),
      .b_resp_i     (b_pop),
      .b_ready_o    (b_pop_ready),
      .r_valid_i    (r_pop_valid),
      .r_beat_i     (r_pop),
      .r_ready_o    (r_pop_ready),
      .idle_o       (idle_tile)
  );

  // BE route table on the config bus
  logic [RouteW-1:0] route_q [NumBufs];
  logic              cfg_hit;
  logic              cfg_bad;

  assign cfg_hit = cfg_req_i.valid && cfg_req_i.tile == TileIdW'(TileId) &&
                   cfg_req_i.target == 3'(CfgRoute);
  assign cfg_bad = cfg_req_i.addr[11:4] != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_rsp_o <= '0;
      for (int i = 0; i < int'(NumBufs); i++) begin
        route_q[i] <= '0;
      end
    end else begin
      cfg_rsp_o <= '0;
      if (cfg_hit) begin
        cfg_rsp_o.ack   <= 1'b1;
        cfg_rsp_o.err   <= cfg_bad;
        cfg_rsp_o.rdata <= cfg_bad ? '0 : EntryW'(route_q[cfg_req_i.addr[3:0]]);
        if (cfg_req_i.write && !cfg_bad) begin
          route_q[cfg_req_i.addr[3:0]] <= cfg_req_i.wdata[RouteW-1:0];
        end
      end
    end
  end

  // tile status, registered once on the NoC clock
  logic [15:0] tile_status_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tile_status_q <= '0;
    end else begin
      tile_status_q <= tile_status_i;
    end
  end

  // TX buffers
  logic                   inj_ram_req;
  logic [BufRamAddrW-1:0] inj_ram_addr;
  logic                   tx_req;
  logic                   tx_write;
  logic [BufRamAddrW-1:0] tx_addr;
  logic [      DataW-1:0] tx_wdata;
  logic                   tx_gnt;
  logic [      DataW-1:0] tx_rdata;
  logic                   tx_publish;
  logic [    BufIdxW-1:0] tx_publish_buf;
  logic [    NumBufs-1:0] tx_published;
  logic                   tx_hold;
  logic [    BufIdxW-1:0] tx_hold_buf;

  ppn_ni_txbuf u_txbuf (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .inj_req_i    (inj_ram_req),
      .inj_addr_i   (inj_ram_addr),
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

  // RX buffers
  logic                              rx_write;
  logic            [    BufIdxW-1:0] rx_write_buf;
  logic            [            2:0] rx_write_word;
  logic            [      DataW-1:0] rx_write_data;
  logic                              rx_complete;
  logic                              rx_class_ok;
  logic                              rx_publish;
  logic            [    BufIdxW-1:0] rx_publish_buf;
  ppn_ni_rx_info_t                   rx_publish_info;
  ppn_ni_rx_info_t                   rx_eject_info;
  logic                              rx_read;
  logic            [BufRamAddrW-1:0] rx_read_addr;
  logic            [      DataW-1:0] rx_rdata;
  logic            [    BufIdxW-1:0] rx_status_buf;
  logic                              rx_status_copy;
  logic            [      DataW-1:0] rx_status_word8;
  logic            [      DataW-1:0] rx_status_word9;

  // the monitor classifies an arrival combinationally on its publish tick
  assign rx_class_ok = rx_class_i == 3'(ResultGood) || rx_class_i == 3'(ResultDelay);
  assign rx_publish  = rx_complete && rx_class_ok && !rx_veto_i;

  always_comb begin
    rx_publish_info        = rx_eject_info;
    rx_publish_info.paired = rx_paired_i;
  end

  ppn_ni_rxbuf u_rxbuf (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .write_i        (rx_write),
      .write_buf_i    (rx_write_buf),
      .write_word_i   (rx_write_word),
      .write_data_i   (rx_write_data),
      .publish_i      (rx_publish),
      .publish_buf_i  (rx_publish_buf),
      .publish_info_i (rx_publish_info),
      .publish_class_i(rx_class_i),
      .arrival_i      (time_i.now),
      .read_i         (rx_read),
      .read_addr_i    (rx_read_addr),
      .read_data_o    (rx_rdata),
      .status_buf_i   (rx_status_buf),
      .status_copy_o  (rx_status_copy),
      .status_word8_o (rx_status_word8),
      .status_word9_o (rx_status_word9)
  );

  // BE queues
  logic                 sq_push;
  logic [    DataW-1:0] sq_data;
  logic                 sq_commit;
  logic                 sq_abort;
  logic [ SendPtrW-1:0] sq_free;
  logic [ SendPtrW-1:0] sq_packets;
  logic [SendAddrW-1:0] sq_offset;
  logic [    DataW-1:0] sq_rdata;
  logic                 sq_pop;
  logic [ SendPtrW-1:0] sq_pop_count;
  logic                 rq_push;
  logic [    DataW-1:0] rq_data;
  logic                 rq_commit;
  logic [ RecvPtrW-1:0] rq_free;
  logic [ RecvPtrW-1:0] rq_packets;
  logic [RecvAddrW-1:0] rq_offset;
  logic [    DataW-1:0] rq_rdata;
  logic [    DataW-1:0] rq_head;
  logic                 rq_pop;
  logic [ RecvPtrW-1:0] rq_pop_count;

  // a packet half written when the tile side resets is thrown away; the injector reads the
  // descriptor through the offset port
  /* verilator lint_off PINCONNECTEMPTY */
  ppn_ni_beq #(
      .Depth(Cfg.be_send_flits)
  ) u_send_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (sq_push),
      .push_data_i(sq_data),
      .commit_i   (sq_commit),
      .abort_i    (sq_abort | ~tile_up),
      .free_o     (sq_free),
      .packets_o  (sq_packets),
      .offset_i   (sq_offset),
      .data_o     (sq_rdata),
      .head_o     (),
      .pop_i      (sq_pop),
      .pop_count_i(sq_pop_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  ppn_ni_beq #(
      .Depth(Cfg.be_recv_flits)
  ) u_recv_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (rq_push),
      .push_data_i(rq_data),
      .commit_i   (rq_commit),
      .abort_i    (1'b0),
      .free_o     (rq_free),
      .packets_o  (rq_packets),
      .offset_i   (rq_offset),
      .data_o     (rq_rdata),
      .head_o     (rq_head),
      .pop_i      (rq_pop),
      .pop_count_i(rq_pop_count)
  );

  // command executor
  ppn_ni_exec #(
      .Cfg   (Cfg),
      .TileId(TileId)
  ) u_exec (
      .clk_i            (clk_i),
      .rst_ni           (core_rst_n),
      .wbeat_valid_i    (exec_wbeat_valid),
      .wbeat_i          (wbeat_pop),
      .wbeat_ready_o    (wbeat_pop_ready),
      .rcmd_valid_i     (exec_rcmd_valid),
      .rcmd_i           (rcmd_pop),
      .rcmd_ready_o     (rcmd_pop_ready),
      .b_valid_o        (b_push_valid),
      .b_resp_o         (b_push),
      .b_ready_i        (b_push_ready),
      .r_valid_o        (r_push_valid),
      .r_beat_o         (r_push),
      .r_ready_i        (r_push_ready),
      .tx_req_o         (tx_req),
      .tx_write_o       (tx_write),
      .tx_addr_o        (tx_addr),
      .tx_wdata_o       (tx_wdata),
      .tx_gnt_i         (tx_gnt),
      .tx_rdata_i       (tx_rdata),
      .tx_published_i   (tx_published),
      .tx_publish_o     (tx_publish),
      .tx_publish_buf_o (tx_publish_buf),
      .tx_hold_i        (tx_hold),
      .tx_hold_buf_i    (tx_hold_buf),
      .rx_read_o        (rx_read),
      .rx_read_addr_o   (rx_read_addr),
      .rx_rdata_i       (rx_rdata),
      .rx_status_buf_o  (rx_status_buf),
      .rx_status_copy_i (rx_status_copy),
      .rx_status_word8_i(rx_status_word8),
      .rx_status_word9_i(rx_status_word9),
      .rx_new_i         (rx_publish),
      .sq_push_o        (sq_push),
      .sq_data_o        (sq_data),
      .sq_commit_o      (sq_commit),
      .sq_abort_o       (sq_abort),
      .sq_free_i        (sq_free),
      .rq_offset_o      (rq_offset),
      .rq_data_i        (rq_rdata),
      .rq_head_i        (rq_head),
      .rq_pop_o         (rq_pop),
      .rq_pop_count_o   (rq_pop_count),
      .rq_packets_i     (rq_packets),
      .time_i           (time_i),
      .tile_status_i    (tile_status_q),
      .events_o         (events_o),
      .irq_o            (irq_noc),
      .be_room_o        (be_room)
  );

  // injector and ejector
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
      .route_table_i  (route_q),
      .ram_req_o      (inj_ram_req),
      .ram_addr_o     (inj_ram_addr),
      .ram_rdata_i    (tx_rdata),
      .published_i    (tx_published),
      .hold_o         (tx_hold),
      .hold_buf_o     (tx_hold_buf),
      .be_packets_i   (sq_packets),
      .be_offset_o    (sq_offset),
      .be_data_i      (sq_rdata),
      .be_pop_o       (sq_pop),
      .be_pop_count_o (sq_pop_count),
      .out_flit_o     (out_flit_o),
      .out_credit_i   (out_credit_i)
  );

  ppn_ni_eject #(
      .Cfg           (Cfg),
      .TileId        (TileId),
      .CollectReports(CollectReports)
  ) u_eject (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .in_flit_i        (in_flit_i),
      .in_credit_o      (in_credit_o),
      .tile_up_i        (tile_up),
      .be_stall_limit_i (be_stall_limit_i),
      .rx_write_o       (rx_write),
      .rx_write_buf_o   (rx_write_buf),
      .rx_write_word_o  (rx_write_word),
      .rx_write_data_o  (rx_write_data),
      .rx_publish_o     (rx_complete),
      .rx_publish_buf_o (rx_publish_buf),
      .rx_publish_info_o(rx_eject_info),
      .sync_rx_o        (sync_rx_o),
      .report_rx_o      (report_rx_o),
      .decision_rx_o    (decision_rx_o),
      .arrival_head_o   (arrival_head_o),
      .arrival_end_o    (arrival_end_o),
      .rq_push_o        (rq_push),
      .rq_data_o        (rq_data),
      .rq_commit_o      (rq_commit),
      .rq_free_i        (rq_free),
      .be_drop_o        (be_drop_o),
      .be_reject_o      (be_reject_o)
  );

`ifndef SYNTHESIS
  // no pop by the executor in a tile reset, and a held read beat
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !tile_up |-> !wbeat_pop_ready && !rcmd_pop_ready);
  assert property (@(posedge clk_i) disable iff (!core_rst_n) r_push_valid && !r_push_ready |=>
                   r_push_valid);
  assert property (@(posedge aclk_i) disable iff (!aresetn_i)
                   !noc_up |-> !axi_rsp_o.aw_ready && !axi_rsp_o.w_ready && !axi_rsp_o.ar_ready);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(cfg_hit && cfg_rsp_o.ack));
`endif

endmodule

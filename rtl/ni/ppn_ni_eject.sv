module ppn_ni_eject #(
    parameter ppn_pkg::ppn_cfg_t Cfg = ppn_pkg::PpnDefaultCfg,
    parameter int unsigned TileId = 0,
    parameter bit CollectReports = 1'b0,
    localparam int unsigned RecvPtrW = $clog2(Cfg.be_recv_flits) + 1
) (
    input  logic                                                  clk_i,
    input  logic                                                  rst_ni,
    input  ppn_pkg::ppn_flit_t                                    in_flit_i,
    output ppn_pkg::ppn_credit_t                                  in_credit_o,
    input  logic                                                  tile_up_i,
    input  logic                        [                   15:0] be_stall_limit_i,
    output logic                                                  rx_write_o,
    output logic                        [ppn_ni_pkg::BufIdxW-1:0] rx_write_buf_o,
    output logic                        [                    2:0] rx_write_word_o,
    output logic                        [     ppn_pkg::DataW-1:0] rx_write_data_o,
    output logic                                                  rx_publish_o,
    output logic                        [ppn_ni_pkg::BufIdxW-1:0] rx_publish_buf_o,
    output ppn_ni_pkg::ppn_ni_rx_info_t                           rx_publish_info_o,
    output ppn_pkg::ppn_sync_rx_t                                 sync_rx_o,
    output ppn_pkg::ppn_msg_rx_t                                  report_rx_o,
    output ppn_pkg::ppn_msg_rx_t                                  decision_rx_o,
    output ppn_pkg::ppn_arrival_head_t                            arrival_head_o,
    output ppn_pkg::ppn_arrival_end_t                             arrival_end_o,
    output logic                                                  rq_push_o,
    output logic                        [     ppn_pkg::DataW-1:0] rq_data_o,
    output logic                                                  rq_commit_o,
    input  logic                        [           RecvPtrW-1:0] rq_free_i,
    output logic                                                  be_drop_o,
    output logic                                                  be_reject_o
);

  import ppn_pkg::*;
  import ppn_ni_pkg::*;

  localparam logic [31:0] CrcInit = 32'hFFFFFFFF;
  localparam int unsigned PublishDelay = 4;

  typedef struct packed {
    logic               to_buffer;
    logic               to_sync;
    logic               to_report;
    logic               to_decision;
    logic [BufIdxW-1:0] buffer;
    ppn_ni_rx_info_t    info;
    logic [3:0]         hops;
    logic               startup;
    logic [DataW-1:0]   word0;
    logic [DataW-1:0]   word1;
  } decided_t;

  // one tick of the receive delay line
  typedef struct packed {
    logic ended;
    logic crc_ok;
    logic dst_ok;
    logic publish;
    logic slot;
  } delay_t;

  // TT receive
  logic                   tt_flit;
  logic                   rx_active_q;
  // the route is consumed on the way and spare bits are zero
  /* verilator lint_off UNUSEDSIGNAL */
  ppn_head_t              rx_head_q;
  /* verilator lint_on UNUSEDSIGNAL */
  ppn_head_t              in_head;
  logic      [WordsW-1:0] rx_count_q;
  logic      [      31:0] rx_crc_q;
  logic      [ DataW-1:0] rx_word0_q;
  logic      [ DataW-1:0] rx_word1_q;
  logic      [      31:0] crc_in;
  logic      [ DataW-1:0] crc_data;
  logic      [      31:0] crc_out;
  logic                   rx_head;
  logic                   rx_payload;
  logic                   rx_tail;
  logic                   rx_end;
  logic                   rx_crc_ok;
  logic                   rx_dst_ok;
  logic                   rx_good;
  logic                   rx_is_data;
  logic                   rx_is_sync;
  logic                   rx_is_report;
  logic                   rx_is_decision;

  assign tt_flit = in_flit_i.valid & (in_flit_i.cls == ClassTt);
  assign in_head = ppn_head_t'(in_flit_i.data);
  assign rx_head = tt_flit & in_flit_i.head & ~in_flit_i.poison;
  assign rx_payload = rx_active_q & tt_flit & ~in_flit_i.head & ~in_flit_i.tail & ~in_flit_i.poison &
                      rx_count_q != rx_head_q.words;
  assign rx_tail = rx_active_q & tt_flit & ~in_flit_i.head & in_flit_i.tail;
  assign rx_is_data = rx_head_q.kind == KindData && rx_head_q.port < PortW'(NumBufs);
  assign rx_is_sync = rx_head_q.kind == KindSync && rx_head_q.port == PortNumSync;
  assign rx_is_report = rx_head_q.kind == KindReport && rx_head_q.port == PortNumReport;
  assign rx_is_decision = rx_head_q.kind == KindDecision && rx_head_q.port == PortNumDecision;

  // a tail, a gap, a poisoned flit, an extra word or the next head ends the message
  assign rx_end = rx_active_q & ~rx_payload;
  assign rx_crc_ok = rx_tail && !in_flit_i.poison && in_flit_i.data == {32'd0, ~rx_crc_q} &&
                     rx_count_q == rx_head_q.words && rx_head_q.words != '0 &&
                     rx_head_q.words <= WordsW'(MaxWords);
  assign rx_dst_ok = rx_head_q.dst == TileIdW'(TileId);
  assign rx_good = rx_crc_ok && rx_dst_ok &&
                   (rx_is_data || rx_is_sync || rx_is_decision || (rx_is_report && CollectReports));

  assign crc_in = rx_head ? CrcInit : rx_crc_q;
  assign crc_data = rx_head ? crc_head(in_flit_i.data) : in_flit_i.data;

  ppn_crc32 u_crc (
      .crc_i (crc_in),
      .data_i(crc_data),
      .crc_o (crc_out)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_active_q <= 1'b0;
      rx_head_q   <= '0;
      rx_count_q  <= '0;
      rx_crc_q    <= '0;
      rx_word0_q  <= '0;
      rx_word1_q  <= '0;
    end else if (rx_head) begin
      rx_active_q <= 1'b1;
      rx_head_q   <= in_head;
      rx_count_q  <= '0;
      rx_crc_q    <= crc_out;
      rx_word0_q  <= '0;
      rx_word1_q  <= '0;
    end else if (rx_payload) begin
      rx_count_q <= rx_count_q + 1'b1;
      rx_crc_q   <= crc_out;
      if (rx_count_q == '0) begin
        rx_word0_q <= in_flit_i.data;
      end
      if (rx_count_q == WordsW'(1)) begin
        rx_word1_q <= in_flit_i.data;
      end
    end else begin
      rx_active_q <= 1'b0;
    end
  end

  assign arrival_head_o  = '{valid: rx_head, head: in_head};

  // payload into the unpublished copy as it arrives
  assign rx_write_o      = rx_payload & rx_is_data;
  assign rx_write_buf_o  = rx_head_q.port[BufIdxW-1:0];
  assign rx_write_word_o = rx_count_q[2:0];
  assign rx_write_data_o = in_flit_i.data;

  // end and publication on the fourth tick after the last flit
  decided_t decided_q  [           2];
  delay_t   delay_q    [PublishDelay];
  delay_t   delay_out;
  logic     slot_q;
  // the report flag is unused where reports are not collected
  /* verilator lint_off UNUSEDSIGNAL */
  decided_t publishing;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= 1'b0;
      for (int i = 0; i < 2; i++) begin
        decided_q[i] <= '0;
      end
      for (int i = 0; i < int'(PublishDelay); i++) begin
        delay_q[i] <= '0;
      end
    end else begin
      delay_q[0] <= '{
          ended: rx_end,
          crc_ok: rx_crc_ok,
          dst_ok: rx_dst_ok,
          publish: rx_good,
          slot: slot_q
      };
      for (int i = 1; i < int'(PublishDelay); i++) begin
        delay_q[i] <= delay_q[i-1];
      end
      if (rx_good) begin
        slot_q <= ~slot_q;
        decided_q[slot_q] <= '{
            to_buffer: rx_is_data,
            to_sync: rx_is_sync,
            to_report: rx_is_report,
            to_decision: rx_is_decision,
            buffer: rx_head_q.port[BufIdxW-1:0],
            info: '{
                paired: 1'b0,
                copy: rx_head_q.copy,
                words: rx_head_q.words,
                seq: rx_head_q.seq,
                mode: rx_head_q.mode,
                src: rx_head_q.src
            },
            hops: rx_head_q.hops,
            startup: rx_head_q.startup,
            word0: rx_word0_q,
            word1: rx_word1_q
        };
      end
    end
  end

  assign delay_out = delay_q[PublishDelay-1];
  assign publishing = decided_q[delay_out.slot];
  assign rx_publish_o = delay_out.publish & publishing.to_buffer;
  assign rx_publish_buf_o = publishing.buffer;
  assign rx_publish_info_o = publishing.info;

  assign arrival_end_o = '{
          valid: delay_out.ended,
          crc_ok: delay_out.ended & delay_out.crc_ok,
          dst_ok: delay_out.ended & delay_out.dst_ok
      };

  always_comb begin
    sync_rx_o         = '0;
    sync_rx_o.valid   = delay_out.publish & publishing.to_sync;
    sync_rx_o.startup = publishing.startup;
    sync_rx_o.src     = publishing.info.src;
    sync_rx_o.hops    = publishing.hops;
    sync_rx_o.words   = publishing.info.words;
    sync_rx_o.word0   = publishing.word0;
    sync_rx_o.word1   = publishing.word1;
  end

  always_comb begin
    decision_rx_o          = '0;
    decision_rx_o.valid    = delay_out.publish & publishing.to_decision;
    decision_rx_o.src      = publishing.info.src;
    decision_rx_o.words[0] = publishing.word0;
  end

  // report words 2 to 7 are collected in place: the next message's word 2 is written on the
  // publish tick at the earliest, so only words 0 and 1 need a place in the publication slot
  if (CollectReports) begin : g_collect
    logic [MaxWords-1:2][DataW-1:0] collect_q;
    logic                           collect_write;

    assign collect_write = rx_payload && rx_is_report && rx_count_q >= WordsW'(2) &&
                           rx_count_q < WordsW'(MaxWords);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        collect_q <= '0;
      end else begin
        for (int k = 2; k < int'(MaxWords); k++) begin
          if (collect_write && rx_count_q == WordsW'(k)) begin
            collect_q[k] <= in_flit_i.data;
          end
        end
      end
    end

    always_comb begin
      report_rx_o          = '0;
      report_rx_o.valid    = delay_out.publish & publishing.to_report;
      report_rx_o.src      = publishing.info.src;
      report_rx_o.words[0] = publishing.word0;
      report_rx_o.words[1] = publishing.word1;
      for (int k = 2; k < int'(MaxWords); k++) begin
        if (WordsW'(k) < publishing.info.words) begin
          report_rx_o.words[k] = collect_q[k];
        end
      end
    end

`ifndef SYNTHESIS
    // no report word is overwritten before its publication
    logic [PublishDelay-2:0] report_pending;

    for (genvar i = 0; i < int'(PublishDelay) - 1; i++) begin : g_pending
      assign report_pending[i] = delay_q[i].publish && decided_q[delay_q[i].slot].to_report;
    end

    assert property (@(posedge clk_i) disable iff (!rst_ni) collect_write |-> report_pending == '0);
`endif
  end else begin : g_no_collect
    assign report_rx_o = '0;
  end

  // BE virtual channel buffers
  logic      [NumVc-1:0] vc_push;
  logic      [NumVc-1:0] vc_ready;
  logic      [NumVc-1:0] vc_valid;
  logic      [NumVc-1:0] vc_pop;
  ppn_flit_t             vc_flit  [NumVc];
  logic                  overflow;

  for (genvar v = 0; v < int'(NumVc); v++) begin : g_vc
    assign vc_push[v] = in_flit_i.valid && in_flit_i.cls == ClassBe && in_flit_i.vc == 1'(v);

    // FIFO status outputs not needed here
    /* verilator lint_off PINCONNECTEMPTY */
    ppn_fifo #(
        .T    (ppn_flit_t),
        .Depth(Cfg.vc_depth)
    ) u_fifo (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .wvalid_i(vc_push[v]),
        .wready_o(vc_ready[v]),
        .wdata_i (in_flit_i),
        .rvalid_o(vc_valid[v]),
        .rready_i(vc_pop[v]),
        .rdata_o (vc_flit[v]),
        .full_o  (),
        .empty_o (in_credit_o.empty[v]),
        .count_o ()
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end

  assign overflow = |(vc_push & ~vc_ready);

  // BE reassembly, one packet per VC
  typedef enum logic [1:0] {
    BeIdle,
    BeAccept,
    BeDrop
  } be_state_e;

  localparam int unsigned RoomW = RecvPtrW + 1;

  be_state_e                         be_state_q       [NumVc];
  ppn_head_t                         be_head_q        [NumVc];
  logic      [WordsW-1:0]            be_count_q       [NumVc];
  logic      [      31:0]            be_crc_q         [NumVc];
  logic      [MaxWords:0][DataW-1:0] be_words_q       [NumVc];
  logic      [ NumVc-1:0]            pending_q;
  logic                              pending_first_q;
  logic      [ RoomW-1:0]            reserved_q;
  logic                              be_last_vc_q;
  logic                              drop_mode_q;
  logic      [      16:0]            stall_q;

  logic      [ NumVc-1:0]            take;
  logic      [ NumVc-1:0]            drop_head;
  logic      [ NumVc-1:0]            waiting;
  logic      [ NumVc-1:0]            blocked;
  logic      [ NumVc-1:0]            act;
  logic      [ NumVc-1:0]            grant;
  logic      [ NumVc-1:0]            complete;
  logic      [ NumVc-1:0]            unreserve;
  logic      [ NumVc-1:0]            store;
  logic      [ NumVc-1:0]            reject;
  logic      [ NumVc-1:0]            drop_flit;
  logic      [WordsW-1:0]            head_words       [NumVc];
  logic      [WordsW-1:0]            open_words       [NumVc];
  logic                              stall_over;

  // copy of whole packets into the receive queue
  logic                              copy_start;
  logic                              copy_start_vc;
  logic      [WordsW-1:0]            copy_start_words;
  logic                              copy_last;
  logic                              copy_busy_q;
  logic                              copy_vc_q;
  logic      [WordsW-1:0]            copy_index_q;
  logic      [WordsW-1:0]            copy_words_q;

  assign stall_over = stall_q > {1'b0, be_stall_limit_i};

  for (genvar v = 0; v < int'(NumVc); v++) begin : g_be
    // class and VC of a queued flit are known from the VC it sits in
    /* verilator lint_off UNUSEDSIGNAL */
    ppn_flit_t             flit;
    /* verilator lint_on UNUSEDSIGNAL */
    ppn_head_t             flit_head;
    logic      [RoomW-1:0] need;
    logic                  idle;
    logic                  good;
    logic                  past_end;
    logic      [     31:0] crc_next;

    assign flit = vc_flit[v];
    assign flit_head = ppn_head_t'(flit.data);
    assign idle = be_state_q[v] == BeIdle;
    assign need = RoomW'(flit_head.words) + RoomW'(1) + reserved_q;
    assign head_words[v] = flit_head.words;
    assign open_words[v] = be_head_q[v].words;

    // a VC whose complete packet still waits for the copy takes no flit, except on the cycle its
    // copy reads the descriptor, since every later word is read before the next packet writes it
    assign blocked[v] = pending_q[v] && !(copy_start && copy_start_vc == 1'(v));

    assign take[v] = idle && vc_valid[v] && flit.head && tile_up_i && RoomW'(rq_free_i) >= need;
    assign drop_head[v] = idle && vc_valid[v] && flit.head && !take[v] &&
                          (!tile_up_i || drop_mode_q || stall_over);
    assign waiting[v] = idle && vc_valid[v] && flit.head && !take[v] && !drop_head[v];
    assign act[v] = vc_valid[v] && !blocked[v] && !waiting[v];

    ppn_crc32 u_be_crc (
        .crc_i (idle ? CrcInit : be_crc_q[v]),
        .data_i(idle ? crc_head(flit.data) : flit.data),
        .crc_o (crc_next)
    );

    assign good = !flit.poison && flit.data == {32'd0, ~be_crc_q[v]} &&
                  be_count_q[v] == be_head_q[v].words && be_head_q[v].dst == TileIdW'(TileId);

    // a packet longer than the storage ends like one past its length
    assign past_end = be_count_q[v] == be_head_q[v].words ||
                      be_count_q[v] == WordsW'(MaxWords) || flit.poison;

    always_comb begin
      vc_pop[v]    = 1'b0;
      reject[v]    = 1'b0;
      drop_flit[v] = 1'b0;
      complete[v]  = 1'b0;
      unreserve[v] = 1'b0;
      store[v]     = 1'b0;
      if (grant[v]) begin
        unique case (be_state_q[v])
          BeIdle: begin
            vc_pop[v]    = 1'b1;
            drop_flit[v] = !take[v];
          end
          BeAccept: begin
            if (flit.head) begin
              reject[v] = 1'b1;
              unreserve[v] = 1'b1;
            end else if (flit.tail) begin
              vc_pop[v] = 1'b1;
              reject[v] = !good;
              unreserve[v] = !good;
              complete[v] = good;
            end else if (past_end) begin
              vc_pop[v]    = 1'b1;
              drop_flit[v] = 1'b1;
              unreserve[v]   = 1'b1;
            end else begin
              vc_pop[v] = 1'b1;
              store[v]  = 1'b1;
            end
          end
          BeDrop: begin
            vc_pop[v]    = 1'b1;
            drop_flit[v] = 1'b1;
          end
          default: ;
        endcase
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        be_state_q[v] <= BeIdle;
        be_head_q[v]  <= '0;
        be_count_q[v] <= '0;
        be_crc_q[v]   <= '0;
        be_words_q[v] <= '0;
      end else if (grant[v]) begin
        unique case (be_state_q[v])
          BeIdle: begin
            if (take[v]) begin
              be_state_q[v] <= BeAccept;
              be_head_q[v] <= flit_head;
              be_count_q[v] <= '0;
              be_crc_q[v] <= crc_next;
              be_words_q[v][0] <= {
                32'd0, 1'b1, 18'd0, 1'b0, flit_head.words, 3'd0, 1'(v), flit_head.src
              };
            end else if (drop_head[v] && !flit.tail) begin
              be_state_q[v] <= BeDrop;
            end
          end
          BeAccept: begin
            if (flit.head || flit.tail) begin
              be_state_q[v] <= BeIdle;
            end else if (past_end) begin
              be_state_q[v] <= BeDrop;
            end else begin
              be_count_q[v] <= be_count_q[v] + 1'b1;
              be_crc_q[v]   <= crc_next;
              for (int k = 1; k <= int'(MaxWords); k++) begin
                if (be_count_q[v] == WordsW'(k - 1)) begin
                  be_words_q[v][k] <= flit.data;
                end
              end
            end
          end
          BeDrop: begin
            if (flit.tail) begin
              be_state_q[v] <= BeIdle;
            end
          end
          // the flit waits for the idle state, which holds no room and no open packet
          default: be_state_q[v] <= BeIdle;
        endcase
      end
    end

    assign in_credit_o.credit[v] = vc_pop[v];
  end

  // one VC acts per tick, alternating when both can
  always_comb begin
    grant = '0;
    if (act[0] && act[1]) begin
      grant[~be_last_vc_q] = 1'b1;
    end else begin
      grant = act;
    end
  end

  // stall limit and drop mode are shared by the two VCs
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      be_last_vc_q <= 1'b0;
      drop_mode_q  <= 1'b0;
      stall_q      <= '0;
    end else begin
      if (|grant) begin
        be_last_vc_q <= grant[1];
      end
      if (|(grant & take)) begin
        drop_mode_q <= 1'b0;
        stall_q     <= '0;
      end else if (|(grant & drop_head)) begin
        drop_mode_q <= tile_up_i;
        stall_q     <= '0;
      end else if (|waiting && !stall_over) begin
        stall_q <= stall_q + 1'b1;
      end
    end
  end

  // room held for open, complete and copying packets
  logic [RoomW-1:0] reserve_add;
  logic [RoomW-1:0] reserve_sub;

  always_comb begin
    reserve_add = '0;
    reserve_sub = RoomW'(rq_push_o);
    for (int v = 0; v < int'(NumVc); v++) begin
      if (grant[v] && take[v]) begin
        reserve_add = RoomW'(head_words[v]) + RoomW'(1);
      end
      if (unreserve[v]) begin
        reserve_sub = reserve_sub + RoomW'(open_words[v]) + RoomW'(1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q <= '0;
    end else begin
      reserved_q <= reserved_q + reserve_add - reserve_sub;
    end
  end

  // complete packets wait for the copy in the order their tails arrived
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q       <= '0;
      pending_first_q <= 1'b0;
    end else begin
      for (int v = 0; v < int'(NumVc); v++) begin
        if (complete[v]) begin
          pending_q[v] <= 1'b1;
          if (!pending_q[1-v] || (copy_start && copy_start_vc == 1'(1 - v))) begin
            pending_first_q <= 1'(v);
          end
        end else if (copy_start && copy_start_vc == 1'(v)) begin
          pending_q[v] <= 1'b0;
        end
      end
    end
  end

  // the descriptor goes out on the start cycle and the payload follows without a gap
  assign copy_start = !copy_busy_q && |pending_q;
  assign copy_start_vc = &pending_q ? pending_first_q : pending_q[1];
  assign copy_start_words = be_head_q[copy_start_vc].words;
  assign copy_last = copy_busy_q && copy_index_q == copy_words_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_busy_q  <= 1'b0;
      copy_vc_q    <= 1'b0;
      copy_index_q <= '0;
      copy_words_q <= '0;
    end else if (copy_start) begin
      copy_busy_q  <= copy_start_words != '0;
      copy_vc_q    <= copy_start_vc;
      copy_index_q <= WordsW'(1);
      copy_words_q <= copy_start_words;
    end else if (copy_busy_q) begin
      copy_busy_q  <= !copy_last;
      copy_index_q <= copy_index_q + 1'b1;
    end
  end

  assign rq_push_o = copy_start || copy_busy_q;
  assign rq_data_o = copy_start ? be_words_q[copy_start_vc][0] :
                                  be_words_q[copy_vc_q][copy_index_q];
  assign rq_commit_o = copy_last || (copy_start && copy_start_words == '0);

  assign be_drop_o = |drop_flit || overflow;

  // a queued packet discarded whole: bad tail, or a head in place of its tail
  assign be_reject_o = |reject;

`ifndef SYNTHESIS
  // RX publish only after a good tail four ticks earlier
  assert property (@(posedge clk_i) disable iff (!rst_ni) rx_publish_o || sync_rx_o.valid |-> $past(
      rx_good, PublishDelay
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) rx_good |-> rx_tail && !in_flit_i.poison);
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {rx_publish_o, sync_rx_o.valid, report_rx_o.valid, decision_rx_o.valid}
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   delay_out.publish |-> arrival_end_o.crc_ok && arrival_end_o.dst_ok);

  // one end per head, never before it
  int unsigned open_arrivals;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_arrivals <= 0;
    end else begin
      open_arrivals <= open_arrivals + 32'(arrival_head_o.valid) - 32'(arrival_end_o.valid);
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   arrival_end_o.valid |-> open_arrivals != 0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) open_arrivals <= PublishDelay + 1);
  assert property (@(posedge clk_i) disable iff (!rst_ni) rx_end |=> ##(PublishDelay - 1)
                   arrival_end_o.valid);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !overflow);
  assert property (@(posedge clk_i) disable iff (!rst_ni) rq_push_o |-> rq_free_i != '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) RoomW'(rq_free_i) >= reserved_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant));
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(complete | unreserve));

  // a packet reaches the queue only after its good tail, and only once
  for (genvar v = 0; v < int'(NumVc); v++) begin : g_be_check
    assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
        pending_q[v]
    ) |-> $past(
        complete[v]
    ));
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     complete[v] |-> !pending_q[v] && be_state_q[v] == BeAccept);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     pending_q[v] |-> be_state_q[v] == BeIdle);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     pending_q[v] && !(copy_start && copy_start_vc == 1'(v)) |-> !grant[v]);

    // a staged word is overwritten only after the copy has read it
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     grant[v] && take[v] && pending_q[v] |-> copy_start && copy_start_vc == 1'(v));
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     store[v] && copy_busy_q && copy_vc_q == 1'(v) |-> be_count_q[v] < copy_index_q);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     be_state_q[v] inside {BeIdle, BeAccept, BeDrop});
  end

  // the copy owns the write port, one word per cycle, and commits exactly words + 1 entries
  logic [WordsW:0] copy_pushed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_pushed <= '0;
    end else if (rq_commit_o) begin
      copy_pushed <= '0;
    end else begin
      copy_pushed <= copy_pushed + (WordsW + 1)'(rq_push_o);
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) rq_commit_o |-> rq_push_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rq_commit_o |-> copy_pushed == (WordsW + 1)'(copy_busy_q ? copy_words_q : 0));
  assert property (@(posedge clk_i) disable iff (!rst_ni) copy_start |-> copy_pushed == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   copy_busy_q |-> copy_words_q != '0 && copy_words_q <= WordsW'(MaxWords));
`endif

endmodule

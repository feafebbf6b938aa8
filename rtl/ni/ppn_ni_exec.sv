module ppn_ni_exec #(
    parameter ppn_pkg::ppn_cfg_t Cfg = ppn_pkg::PpnDefaultCfg,
    parameter int unsigned TileId = 0,
    localparam int unsigned SendPtrW = $clog2(Cfg.be_send_flits) + 1,
    localparam int unsigned RecvAddrW = $clog2(Cfg.be_recv_flits),
    localparam int unsigned RecvPtrW = RecvAddrW + 1
) (
    input  logic                                                    clk_i,
    input  logic                                                    rst_ni,
    input  logic                                                    wbeat_valid_i,
    input  ppn_ni_pkg::ppn_ni_wbeat_t                               wbeat_i,
    output logic                                                    wbeat_ready_o,
    input  logic                                                    rcmd_valid_i,
    input  ppn_ni_pkg::ppn_ni_rcmd_t                                rcmd_i,
    output logic                                                    rcmd_ready_o,
    output logic                                                    b_valid_o,
    output logic                      [                        1:0] b_resp_o,
    input  logic                                                    b_ready_i,
    output logic                                                    r_valid_o,
    output ppn_ni_pkg::ppn_ni_rbeat_t                               r_beat_o,
    input  logic                                                    r_ready_i,
    output logic                                                    tx_req_o,
    output logic                                                    tx_write_o,
    output logic                      [ppn_ni_pkg::BufRamAddrW-1:0] tx_addr_o,
    output logic                      [         ppn_pkg::DataW-1:0] tx_wdata_o,
    input  logic                                                    tx_gnt_i,
    input  logic                      [         ppn_pkg::DataW-1:0] tx_rdata_i,
    input  logic                      [    ppn_ni_pkg::NumBufs-1:0] tx_published_i,
    output logic                                                    tx_publish_o,
    output logic                      [    ppn_ni_pkg::BufIdxW-1:0] tx_publish_buf_o,
    input  logic                                                    tx_hold_i,
    input  logic                      [    ppn_ni_pkg::BufIdxW-1:0] tx_hold_buf_i,
    output logic                                                    rx_read_o,
    output logic                      [ppn_ni_pkg::BufRamAddrW-1:0] rx_read_addr_o,
    input  logic                      [         ppn_pkg::DataW-1:0] rx_rdata_i,
    output logic                      [    ppn_ni_pkg::BufIdxW-1:0] rx_status_buf_o,
    input  logic                                                    rx_status_copy_i,
    input  logic                      [         ppn_pkg::DataW-1:0] rx_status_word8_i,
    input  logic                      [         ppn_pkg::DataW-1:0] rx_status_word9_i,
    input  logic                                                    rx_new_i,
    output logic                                                    sq_push_o,
    output logic                      [         ppn_pkg::DataW-1:0] sq_data_o,
    output logic                                                    sq_commit_o,
    output logic                                                    sq_abort_o,
    input  logic                      [               SendPtrW-1:0] sq_free_i,
    output logic                      [              RecvAddrW-1:0] rq_offset_o,
    input  logic                      [         ppn_pkg::DataW-1:0] rq_data_i,
    // only the packet length of the descriptor is needed
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                      [         ppn_pkg::DataW-1:0] rq_head_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                                    rq_pop_o,
    output logic                      [               RecvPtrW-1:0] rq_pop_count_o,
    input  logic                      [               RecvPtrW-1:0] rq_packets_i,
    // running and boundary are not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input  ppn_pkg::ppn_time_t                                      time_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                      [                       15:0] tile_status_i,
    output logic                      [          ppn_pkg::CtxW-1:0] events_o,
    output logic                                                    irq_o,
    output logic                                                    be_room_o
);

  import ppn_pkg::*;
  import ppn_ni_pkg::*;

  localparam int unsigned RespDepth = 16;
  localparam int unsigned RespCountW = $clog2(RespDepth + 1);
  localparam int unsigned LowWords = TxWords - 1;

  // registers
  logic [CtxW-1:0] events_q;
  logic [IrqW-1:0] irq_sticky_q;
  logic [IrqW-1:0] irq_enable_q;
  logic [    15:0] status_prev_q;
  logic [IrqW-1:0] irq_status;
  logic [IrqW-1:0] irq_set;
  logic [IrqW-1:0] irq_clear;
  logic            reg_write;

  assign irq_status = {irq_sticky_q[IrqW-1:1], rq_packets_i != '0};
  assign irq_set[IrqBeRx] = 1'b0;
  assign irq_set[IrqRxNew] = rx_new_i;
  assign irq_set[IrqTtStopped] = tile_status_i[StatusTtStopped] & ~status_prev_q[StatusTtStopped];
  assign irq_set[IrqTimeLost] = tile_status_i[StatusFailSilent] & ~status_prev_q[StatusFailSilent];

  function automatic logic [DataW-1:0] reg_value(logic [BufIdxW-1:0] index);
    unique case (ppn_ni_reg_e'(index))
      RegBeRxCount:  return DataW'(rq_packets_i);
      RegEvents:     return DataW'(events_q);
      RegIrqStatus:  return DataW'(irq_status);
      RegIrqEnable:  return DataW'(irq_enable_q);
      RegTileStatus: return DataW'(tile_status_i);
      RegTime:       return time_i.now;
      RegCycle:      return {time_i.cycle, time_i.tick};
      default:       return '0;
    endcase
  endfunction

  // publish of a TX burst that ended on a held buffer, waiting with its B response
  logic                        defer_q;
  logic         [ BufIdxW-1:0] defer_buf_q;
  logic                        defer_start;
  logic                        defer_go;

  // read run state
  logic                        run_q;
  ppn_ni_rcmd_t                run_cmd_q;
  logic         [         7:0] run_beat_q;
  logic         [WordIdxW-1:0] run_word_q;
  logic                        run_copy_q;
  logic                        run_packet_q;
  logic         [   DataW-1:0] run_word8_q;
  logic         [   DataW-1:0] run_word9_q;
  logic                        read_turn_q;
  logic                        run_start;
  logic                        run_issue;
  logic                        run_last;
  logic                        run_fixed_repeat;
  logic                        run_from_tx;
  logic                        run_from_rx;
  logic         [   DataW-1:0] run_data;
  logic         [WordIdxW-1:0] run_word_next;
  logic         [WordIdxW-1:0] wrap_mask;
  logic         [         4:0] run_need;
  logic                        run_fill_q;
  logic                        run_split;
  logic                        run_low_beat;
  logic                        split_start;
  logic         [WordIdxW-1:0] start_mask;
  logic         [   DataW-1:0] wrap_low_q       [LowWords];

  // A WRAP run from the RX RAM that starts above its wrap boundary reads the RAM upward from the
  // boundary and keeps the words below the start until their beats are due. Reading the low
  // words last would let the next arrival overwrite them when the run's copy stops being the
  // published one during the run.
  function automatic logic split_wrap(ppn_ni_region_e region, logic [WordIdxW-1:0] word,
                                      logic [WordIdxW-1:0] mask, logic [1:0] burst,
                                      logic [1:0] resp);
    return resp == AxiRespOkay && region == RegionRx && burst == AxiBurstWrap && !word[3] &&
           (word & mask) != '0;
  endfunction

  // beat on its way into the response FIFO
  typedef enum logic [1:0] {
    SourceData,
    SourceTx,
    SourceRx,
    SourceHeld
  } source_e;

  logic                           stage_valid_q;
  source_e                        stage_source_q;
  ppn_ni_rbeat_t                  stage_beat_q;
  logic          [     DataW-1:0] held_q;
  logic                           stage_fill_q;
  logic          [           2:0] stage_fill_word_q;
  ppn_ni_rbeat_t                  push_beat;
  logic                           resp_wready;
  logic          [RespCountW-1:0] resp_count;
  logic          [  RespCountW:0] resp_room;

  assign resp_room = (RespCountW + 1)'(RespDepth) - (RespCountW + 1)'(resp_count) -
                     (RespCountW + 1)'(stage_valid_q);

  // run start only when the response FIFO holds every beat that reads a buffer RAM
  assign run_need = (rcmd_i.resp == AxiRespOkay &&
                     (rcmd_i.region == RegionTx || rcmd_i.region == RegionRx) &&
                     rcmd_i.burst != AxiBurstFixed) ? 5'(rcmd_i.len) + 1'b1 : 5'd1;
  assign run_start = !run_q && rcmd_valid_i && !stage_valid_q &&
                     (read_turn_q || !wbeat_valid_i || defer_q) &&
                     (RespCountW + 1)'(run_need) <= resp_room;
  assign rcmd_ready_o = run_start;
  assign rx_status_buf_o = rcmd_i.index;
  assign start_mask = rcmd_i.len[WordIdxW-1:0];
  assign split_start = split_wrap(
      rcmd_i.region, rcmd_i.word, start_mask, rcmd_i.burst, rcmd_i.resp
  );
  assign run_split = split_wrap(
      run_cmd_q.region, run_cmd_q.word, wrap_mask, run_cmd_q.burst, run_cmd_q.resp
  );
  assign run_low_beat = run_split && !run_fill_q && run_word_q < run_cmd_q.word;

  assign wrap_mask = run_cmd_q.len[WordIdxW-1:0];
  always_comb begin
    unique case (run_cmd_q.burst)
      AxiBurstFixed: run_word_next = run_word_q;
      AxiBurstWrap:  run_word_next = (run_word_q & ~wrap_mask) | ((run_word_q + 1'b1) & wrap_mask);
      default:       run_word_next = run_word_q + 1'b1;
    endcase
  end

  assign run_last = !run_fill_q && run_beat_q == run_cmd_q.len;
  assign run_fixed_repeat = run_cmd_q.burst == AxiBurstFixed && run_beat_q != '0;
  assign run_from_tx = run_cmd_q.resp == AxiRespOkay && run_cmd_q.region == RegionTx &&
                       !run_fixed_repeat;
  assign run_from_rx = run_cmd_q.resp == AxiRespOkay && run_cmd_q.region == RegionRx &&
                       !run_fixed_repeat && !run_low_beat && run_word_q < WordIdxW'(TxWords);
  assign rq_offset_o = RecvAddrW'(run_beat_q);

  always_comb begin
    run_data = '0;
    if (run_cmd_q.resp == AxiRespOkay) begin
      unique case (run_cmd_q.region)
        RegionRx: begin
          if (run_low_beat) begin
            run_data = wrap_low_q[run_word_q[2:0]];
          end else begin
            run_data = (run_word_q == WordIdxW'(8)) ? run_word8_q : run_word9_q;
          end
        end
        RegionReg: run_data = reg_value(run_cmd_q.index);
        RegionBeRx: begin
          if (run_packet_q && run_beat_q <= {4'd0, rq_head_i[11:8]}) begin
            run_data = rq_data_i;
          end
        end
        default:   run_data = '0;
      endcase
    end
  end

  // write beats
  logic               [1:0] write_resp_q;
  logic               [3:0] be_words_q;
  logic               [3:0] be_beats_q;
  logic                     be_active_q;
  logic                     write_go;
  logic                     write_step;
  logic               [1:0] beat_resp;
  logic               [1:0] burst_resp;
  logic                     be_desc_ok;
  // spare descriptor bits are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  ppn_ni_be_tx_desc_t       be_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                     tx_write_need;
  logic                     tx_last_ok;

  assign be_desc = ppn_ni_be_tx_desc_t'(wbeat_i.data);
  assign be_desc_ok = be_desc.words != '0 && be_desc.words <= 4'(MaxWords) &&
                      be_desc.dst != TileIdW'(TileId) && 32'(be_desc.dst) < num_tiles(
      Cfg
  );
  assign beat_resp = (!wbeat_i.first && write_resp_q != AxiRespOkay) ? write_resp_q : wbeat_i.resp;
  assign tx_write_need = wbeat_i.region == RegionTx && beat_resp == AxiRespOkay;
  assign write_go = wbeat_valid_i && !run_q && !run_start && !defer_q &&
                    (!wbeat_i.last || b_ready_i);
  assign write_step = write_go && (!tx_write_need || tx_gnt_i);
  assign wbeat_ready_o = write_step;

  always_comb begin
    burst_resp = beat_resp;
    if (beat_resp == AxiRespOkay && wbeat_i.region == RegionBeTx) begin
      if (wbeat_i.first ? !be_desc_ok : (wbeat_i.last && be_beats_q != be_words_q)) begin
        burst_resp = AxiRespSlverr;
      end else if (wbeat_i.first && wbeat_i.last) begin
        burst_resp = AxiRespSlverr;
      end else if (sq_free_i == '0) begin
        burst_resp = AxiRespSlverr;
      end
    end
  end

  // TX RAM: run reads or write beats
  always_comb begin
    tx_req_o   = 1'b0;
    tx_write_o = 1'b0;
    tx_addr_o  = '0;
    tx_wdata_o = wbeat_i.data;
    if (run_q) begin
      tx_req_o  = run_from_tx;
      tx_addr_o = {run_cmd_q.index, run_copy_q, run_word_q[2:0]};
    end else if (write_go && tx_write_need) begin
      tx_req_o   = 1'b1;
      tx_write_o = 1'b1;
      tx_addr_o  = {wbeat_i.index, ~tx_published_i[wbeat_i.index], wbeat_i.word[2:0]};
    end
  end

  assign run_issue = run_q && (RespCountW + 1)'(1) <= resp_room && (!run_from_tx || tx_gnt_i);
  assign rx_read_o = run_issue && run_from_rx;
  assign rx_read_addr_o = {run_cmd_q.index, run_copy_q, run_word_q[2:0]};
  assign rq_pop_o = run_issue && run_last && run_cmd_q.region == RegionBeRx &&
                    run_cmd_q.resp == AxiRespOkay && run_packet_q;
  assign rq_pop_count_o = RecvPtrW'(rq_head_i[11:8]) + 1'b1;

  // The last beat of a burst to a held buffer is written into the unpublished half, and the flip
  // and B response wait for the hold to end. No write beat is taken meanwhile, so the next burst
  // cannot write into the half that is about to be published.
  assign tx_last_ok = wbeat_i.region == RegionTx && wbeat_i.last && burst_resp == AxiRespOkay;
  assign defer_start = write_step && tx_last_ok && tx_hold_i && tx_hold_buf_i == wbeat_i.index;
  assign defer_go = defer_q && !(tx_hold_i && tx_hold_buf_i == defer_buf_q) && b_ready_i;

  assign tx_publish_o = (write_step && tx_last_ok && !defer_start) || defer_go;
  assign tx_publish_buf_o = defer_q ? defer_buf_q : wbeat_i.index;
  assign b_valid_o = (write_step && wbeat_i.last && !defer_start) || defer_go;
  assign b_resp_o = defer_q ? AxiRespOkay : burst_resp;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      defer_q     <= 1'b0;
      defer_buf_q <= '0;
    end else if (defer_start) begin
      defer_q     <= 1'b1;
      defer_buf_q <= wbeat_i.index;
    end else if (defer_go) begin
      defer_q <= 1'b0;
    end
  end

  assign sq_push_o = write_step && wbeat_i.region == RegionBeTx && burst_resp == AxiRespOkay;
  assign sq_data_o = wbeat_i.data;
  assign sq_commit_o = sq_push_o && wbeat_i.last;
  assign sq_abort_o  = write_step && wbeat_i.region == RegionBeTx && burst_resp != AxiRespOkay &&
                       be_active_q;

  assign reg_write = write_step && wbeat_i.region == RegionReg && burst_resp == AxiRespOkay;
  assign irq_clear = (reg_write && wbeat_i.index == BufIdxW'(RegIrqStatus)) ?
                     wbeat_i.data[IrqW-1:0] : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_resp_q  <= AxiRespOkay;
      be_words_q    <= '0;
      be_beats_q    <= '0;
      be_active_q   <= 1'b0;
      events_q      <= '0;
      irq_sticky_q  <= '0;
      irq_enable_q  <= '0;
      // a status bit already high when a tile reset ends has not risen, so it sets nothing
      status_prev_q <= '1;
      be_room_o     <= 1'b0;
      irq_o         <= 1'b0;
    end else begin
      status_prev_q <= tile_status_i;
      irq_sticky_q  <= (irq_sticky_q & ~irq_clear) | irq_set;
      be_room_o     <= 32'(sq_free_i) >= BeMaxFlits && !be_active_q && !sq_push_o;
      // the tile clock samples this level, so it leaves on a flop and never as a glitch
      irq_o         <= |(irq_status & irq_enable_q);
      if (write_step) begin
        write_resp_q <= wbeat_i.last ? AxiRespOkay : burst_resp;
        if (wbeat_i.region == RegionBeTx) begin
          be_active_q <= !wbeat_i.last && burst_resp == AxiRespOkay;
          be_beats_q  <= wbeat_i.first ? 4'd1 : be_beats_q + 1'b1;
          if (wbeat_i.first) begin
            be_words_q <= be_desc.words;
          end
        end
      end
      if (reg_write) begin
        unique case (ppn_ni_reg_e'(wbeat_i.index))
          RegEvents:    events_q <= wbeat_i.data[CtxW-1:0];
          RegIrqEnable: irq_enable_q <= wbeat_i.data[IrqW-1:0];
          default:      ;
        endcase
      end
    end
  end

  // read runs
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q             <= 1'b0;
      run_cmd_q         <= '0;
      run_beat_q        <= '0;
      run_word_q        <= '0;
      run_copy_q        <= 1'b0;
      run_packet_q      <= 1'b0;
      run_word8_q       <= '0;
      run_word9_q       <= '0;
      read_turn_q       <= 1'b0;
      stage_valid_q     <= 1'b0;
      stage_source_q    <= SourceData;
      stage_beat_q      <= '0;
      held_q            <= '0;
      run_fill_q        <= 1'b0;
      stage_fill_q      <= 1'b0;
      stage_fill_word_q <= '0;
      for (int i = 0; i < int'(LowWords); i++) begin
        wrap_low_q[i] <= '0;
      end
    end else begin
      if (run_start) begin
        run_q <= 1'b1;
        run_cmd_q <= rcmd_i;
        run_beat_q <= '0;
        run_word_q <= split_start ? rcmd_i.word & ~start_mask : rcmd_i.word;
        run_fill_q <= split_start;
        run_copy_q <= (rcmd_i.region == RegionTx) ? tx_published_i[rcmd_i.index] : rx_status_copy_i;
        run_word8_q <= rx_status_word8_i;
        run_word9_q <= rx_status_word9_i;
        // a BE_RX run serves the packet at the front when it starts, or none at all, so a
        // packet committed during an empty read is neither shown in part nor removed
        run_packet_q <= rq_packets_i != '0;
        read_turn_q <= 1'b0;
      end else if (run_issue && run_fill_q) begin
        run_word_q <= run_word_q + 1'b1;
        run_fill_q <= run_word_q + 1'b1 != run_cmd_q.word;
      end else if (run_issue) begin
        run_beat_q <= run_beat_q + 1'b1;
        run_word_q <= run_word_next;
        if (run_last) begin
          run_q <= 1'b0;
        end
      end
      if (write_step && wbeat_i.last) begin
        read_turn_q <= 1'b1;
      end

      stage_valid_q <= run_issue && !run_fill_q;
      if (run_issue && !run_fill_q) begin
        stage_source_q <= run_from_tx ? SourceTx : run_from_rx ? SourceRx :
                          (run_fixed_repeat && run_cmd_q.region != RegionBeRx) ? SourceHeld :
                          SourceData;
        stage_beat_q <= '{resp: run_cmd_q.resp, last: run_last, data: run_data};
      end
      if (stage_valid_q) begin
        held_q <= push_beat.data;
      end

      // words below the wrap start
      stage_fill_q <= run_issue && run_fill_q;
      if (run_issue && run_fill_q) begin
        stage_fill_word_q <= run_word_q[2:0];
      end
      if (stage_fill_q) begin
        wrap_low_q[stage_fill_word_q] <= rx_rdata_i;
      end
    end
  end

  always_comb begin
    push_beat = stage_beat_q;
    unique case (stage_source_q)
      SourceTx:   push_beat.data = tx_rdata_i;
      SourceRx:   push_beat.data = rx_rdata_i;
      SourceHeld: push_beat.data = held_q;
      default:    ;
    endcase
  end

  // FIFO status outputs not needed here
  /* verilator lint_off PINCONNECTEMPTY */
  ppn_fifo #(
      .T    (ppn_ni_rbeat_t),
      .Depth(RespDepth)
  ) u_resp (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .wvalid_i(stage_valid_q),
      .wready_o(resp_wready),
      .wdata_i (push_beat),
      .rvalid_o(r_valid_o),
      .rready_i(r_ready_i),
      .rdata_o (r_beat_o),
      .full_o  (),
      .empty_o (),
      .count_o (resp_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign events_o = events_q;

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) stage_valid_q |-> resp_wready);
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_valid_o |-> b_ready_i);
  // a held TX buffer is never published, and a waiting publish stops the write stream
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   tx_publish_o |-> !(tx_hold_i && tx_hold_buf_i == tx_publish_buf_o));
  assert property (@(posedge clk_i) disable iff (!rst_ni) defer_q |-> !write_step);
  // an RX read run is never paused once it has started
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   run_q && run_cmd_q.region == RegionRx && run_cmd_q.resp == AxiRespOkay &&
                   run_cmd_q.burst != AxiBurstFixed |-> run_issue);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(run_q && write_step));
  // RX RAM reads of a run climb one word per cycle, as the next arrival writes its copy
  assert property (@(posedge clk_i) disable iff (!rst_ni) rx_read_o && $past(
      rx_read_o
  ) |-> rx_read_addr_o == $past(
      rx_read_addr_o
  ) + 1'b1);
  assert property (@(posedge clk_i) disable iff (!rst_ni) run_fill_q |-> run_q && run_split);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   run_fill_q |-> run_word_q < run_cmd_q.word && run_from_rx);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   run_q && run_low_beat |-> 32'(run_word_q) < LowWords);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   stage_fill_q |-> 32'(stage_fill_word_q) < LowWords && !stage_valid_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni) run_q && run_packet_q |-> rq_packets_i != '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) sq_push_o |-> sq_free_i != '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   tx_req_o && tx_write_o |-> tx_addr_o[3] != tx_published_i[tx_addr_o[7:4]]);
`endif

endmodule

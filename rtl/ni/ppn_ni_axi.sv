module ppn_ni_axi #(
    parameter type axi_req_t = ppn_pkg::ppn_axi_req_t,
    parameter type axi_rsp_t = ppn_pkg::ppn_axi_rsp_t
) (
    input  logic                            aclk_i,
    input  logic                            aresetn_i,
    input  logic                            noc_up_i,
    input  logic                            be_room_i,
    input  axi_req_t                        axi_req_i,
    output axi_rsp_t                        axi_rsp_o,
    output logic                            wbeat_valid_o,
    output ppn_ni_pkg::ppn_ni_wbeat_t       wbeat_o,
    input  logic                            wbeat_ready_i,
    output logic                            rcmd_valid_o,
    output ppn_ni_pkg::ppn_ni_rcmd_t        rcmd_o,
    input  logic                            rcmd_ready_i,
    input  logic                            b_valid_i,
    input  logic                      [1:0] b_resp_i,
    output logic                            b_ready_o,
    input  logic                            r_valid_i,
    input  ppn_ni_pkg::ppn_ni_rbeat_t       r_beat_i,
    output logic                            r_ready_o,
    output logic                            idle_o
);

  import ppn_pkg::*;
  import ppn_ni_pkg::*;

  localparam int unsigned IdW = $bits(axi_req_i.aw.id);
  localparam int unsigned AddrW = $bits(axi_req_i.aw.addr);
  localparam int unsigned MaxWrites = 8;
  localparam int unsigned MaxReads = 8;
  localparam int unsigned CountW = $clog2(MaxWrites + 1);
  localparam int unsigned MaxOpen = MaxWrites + MaxReads + 2;
  localparam int unsigned OpenW = $clog2(MaxOpen + 1);
  localparam int unsigned SettleCycles = 3;

  typedef logic [IdW-1:0] id_t;

  typedef struct packed {
    ppn_ni_region_e      region;
    logic [BufIdxW-1:0]  index;
    logic [WordIdxW-1:0] word;
    logic [1:0]          resp;
  } decode_t;

  typedef struct packed {
    logic be;
    id_t  id;
  } write_id_t;

  typedef struct packed {
    logic [7:0] len;
    id_t        id;
  } read_id_t;

  // address decode and burst rules
  function automatic decode_t decode(logic [AddrW-1:0] addr, logic [7:0] len, logic [2:0] size,
                                     logic [1:0] burst, logic write);
    decode_t        result;
    logic    [15:0] offset;
    logic    [ 4:0] first;
    logic    [ 4:0] final_word;
    logic           single;
    logic           wrap_ok;
    offset     = addr[15:0];
    result     = '{region: RegionError, index: '0, word: '0, resp: AxiRespDecerr};
    single     = len == '0;
    wrap_ok    = len == 8'd1 || len == 8'd3 || len == 8'd7 || len == 8'd15;
    first      = '0;
    final_word = '0;

    if (AddrW > 16 && (addr >> 16) != '0) begin
      result.resp = AxiRespDecerr;
    end else if (offset < 16'h0400) begin
      result = '{
          region: RegionTx,
          index: offset[9:6],
          word: {1'b0, offset[5:3]},
          resp: AxiRespOkay
      };
    end else if (offset >= RxBase && offset < BeTxAddr) begin
      result = '{region: RegionRx, index: offset[10:7], word: offset[6:3], resp: AxiRespOkay};
    end else if (offset >= BeTxAddr && offset < 16'h1080) begin
      result = '{region: RegionBeTx, index: '0, word: '0, resp: AxiRespOkay};
    end else if (offset >= BeRxAddr && offset < BeRxCountAddr) begin
      result = '{region: RegionBeRx, index: '0, word: '0, resp: AxiRespOkay};
    end else if (offset == BeRxCountAddr) begin
      result = '{region: RegionReg, index: BufIdxW'(RegBeRxCount), word: '0, resp: AxiRespOkay};
    end else if (offset >= EventsAddr && offset <= CycleAddr) begin
      result = '{region: RegionReg, index: '0, word: '0, resp: AxiRespOkay};
      unique case (offset)
        EventsAddr:     result.index = BufIdxW'(RegEvents);
        IrqStatusAddr:  result.index = BufIdxW'(RegIrqStatus);
        IrqEnableAddr:  result.index = BufIdxW'(RegIrqEnable);
        TileStatusAddr: result.index = BufIdxW'(RegTileStatus);
        TimeAddr:       result.index = BufIdxW'(RegTime);
        CycleAddr:      result.index = BufIdxW'(RegCycle);
        default:        result.resp = (offset[2:0] == '0) ? AxiRespDecerr : AxiRespSlverr;
      endcase
    end

    if (result.resp == AxiRespOkay) begin
      // words a burst touches, relative to its buffer
      first = {1'b0, result.word};
      if (burst == AxiBurstWrap) begin
        first = {1'b0, result.word & ~len[3:0]};
        final_word = first + 5'(len[3:0]);
      end else if (burst == AxiBurstFixed) begin
        final_word = first;
      end else begin
        final_word = (len > 8'd15) ? 5'd31 : first + 5'(len[3:0]);
      end

      if (size != 3'd3 || burst == 2'b11 || offset[2:0] != '0 ||
          (burst == AxiBurstWrap && !wrap_ok)) begin
        result.resp = AxiRespSlverr;
      end else begin
        unique case (result.region)
          RegionTx: begin
            if (write ? (result.word != '0 || len > 8'd7 || (burst == AxiBurstWrap && len > 8'd7))
                      : final_word > 5'(TxWords - 1)) begin
              result.resp = AxiRespSlverr;
            end
          end
          RegionRx: begin
            if (write || final_word > 5'(RxWords - 1)) begin
              result.resp = AxiRespSlverr;
            end
          end
          RegionBeTx: begin
            if (!write) begin
              result = '{
                  region: RegionReg,
                  index: BufIdxW'(RegZero),
                  word: '0,
                  resp: AxiRespOkay
              };
              if (!single) begin
                result.resp = AxiRespSlverr;
              end
            end else if (offset != BeTxAddr || burst == AxiBurstWrap || len > 8'(MaxWords)) begin
              result.resp = AxiRespSlverr;
            end
          end
          RegionBeRx: begin
            if (write || offset != BeRxAddr || burst == AxiBurstWrap ||
                (burst == AxiBurstIncr && len > 8'd15)) begin
              result.resp = AxiRespSlverr;
            end
          end
          RegionReg: begin
            if (!single) begin
              result.resp = AxiRespSlverr;
            end else if (write && !(result.index == BufIdxW'(RegEvents) ||
                                    result.index == BufIdxW'(RegIrqStatus) ||
                                    result.index == BufIdxW'(RegIrqEnable))) begin
              result.resp = AxiRespSlverr;
            end
          end
          default: ;
        endcase
      end
    end
    return result;
  endfunction

  // ready only once both sides are out of reset
  logic alive_q;
  logic port_up;

  always_ff @(posedge aclk_i or negedge aresetn_i) begin
    if (!aresetn_i) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  assign port_up = noc_up_i & alive_q;

  // write address and beats
  logic                   cur_valid_q;
  decode_t                cur_q;
  logic      [       1:0] cur_burst_q;
  logic      [       7:0] cur_len_q;
  logic      [       7:0] cur_beat_q;
  logic                   cur_doomed_q;
  decode_t                aw_decode;
  logic                   aw_is_be;
  logic                   aw_ready;
  logic                   aw_accept;
  logic                   be_pending_q;
  logic      [       1:0] settle_q;
  logic                   w_ready;
  logic                   w_accept;
  logic                   w_last;
  logic                   w_swallow;
  logic      [       1:0] w_resp;

  logic                   wid_push;
  logic                   wid_pop;
  logic                   wid_ready;
  logic                   wid_valid;
  write_id_t              wid_head;
  logic      [CountW-1:0] wid_count;
  logic      [CountW-1:0] doomed_w_q;

  assign aw_decode = decode(
      axi_req_i.aw.addr, axi_req_i.aw.len, axi_req_i.aw.size, axi_req_i.aw.burst, 1'b1
  );
  assign aw_is_be = aw_decode.region == RegionBeTx && aw_decode.resp == AxiRespOkay;
  assign aw_ready  = port_up && !cur_valid_q && wid_ready &&
                     (!aw_is_be || (!be_pending_q && be_room_i && settle_q == '0));
  assign aw_accept = axi_req_i.aw_valid && aw_ready;
  assign wid_push = aw_accept;

  assign w_last = cur_beat_q == cur_len_q;
  assign w_swallow = cur_doomed_q || cur_q.resp != AxiRespOkay;
  assign w_ready   = port_up && cur_valid_q &&
                     (cur_doomed_q || wbeat_ready_i || (w_swallow && !w_last));
  assign w_accept = axi_req_i.w_valid && w_ready;

  always_comb begin
    w_resp = cur_q.resp;
    if (cur_q.resp == AxiRespOkay && (axi_req_i.w_strb != '1 || axi_req_i.w_last != w_last)) begin
      w_resp = AxiRespSlverr;
    end
  end

  assign wbeat_valid_o = axi_req_i.w_valid && port_up && cur_valid_q && !cur_doomed_q &&
                         (!w_swallow || w_last);
  always_comb begin
    wbeat_o = '{
        region: cur_q.region,
        index: cur_q.index,
        word: (cur_burst_q == AxiBurstFixed) ? cur_q.word : cur_q.word + cur_beat_q[3:0],
        first: cur_beat_q == '0 || w_swallow,
        last: w_last,
        resp: w_resp,
        data: axi_req_i.w_data
    };
  end

  always_ff @(posedge aclk_i or negedge aresetn_i) begin
    if (!aresetn_i) begin
      cur_valid_q  <= 1'b0;
      cur_q        <= '0;
      cur_burst_q  <= '0;
      cur_len_q    <= '0;
      cur_beat_q   <= '0;
      cur_doomed_q <= 1'b0;
    end else begin
      if (aw_accept) begin
        cur_valid_q  <= 1'b1;
        cur_q        <= aw_decode;
        cur_burst_q  <= axi_req_i.aw.burst;
        cur_len_q    <= axi_req_i.aw.len;
        cur_beat_q   <= '0;
        cur_doomed_q <= 1'b0;
      end else if (w_accept) begin
        cur_beat_q <= cur_beat_q + 1'b1;
        if (w_last) begin
          cur_valid_q <= 1'b0;
        end
      end
      if (!noc_up_i && cur_valid_q) begin
        cur_doomed_q <= 1'b1;
      end
    end
  end

  // FIFO status outputs not needed here
  /* verilator lint_off PINCONNECTEMPTY */
  ppn_fifo #(
      .T    (write_id_t),
      .Depth(MaxWrites)
  ) u_write_ids (
      .clk_i   (aclk_i),
      .rst_ni  (aresetn_i),
      .wvalid_i(wid_push),
      .wready_o(wid_ready),
      .wdata_i ('{be: aw_is_be, id: axi_req_i.aw.id}),
      .rvalid_o(wid_valid),
      .rready_i(wid_pop),
      .rdata_o (wid_head),
      .full_o  (),
      .empty_o (),
      .count_o (wid_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // write responses; a NoC reset turns every write accepted before it into SLVERR
  logic       b_out_valid_q;
  id_t        b_out_id_q;
  logic [1:0] b_out_resp_q;
  logic       b_load;
  logic       b_free;
  logic       b_doomed;
  logic       head_complete;

  assign head_complete = wid_count > CountW'(cur_valid_q);
  assign b_doomed  = doomed_w_q != '0;
  assign b_free    = !b_out_valid_q || axi_req_i.b_ready;
  assign b_load    = b_free && wid_valid && (b_doomed ? head_complete : b_valid_i);
  assign b_ready_o = b_free && wid_valid && !b_doomed;
  assign wid_pop   = b_load;

  always_ff @(posedge aclk_i or negedge aresetn_i) begin
    if (!aresetn_i) begin
      b_out_valid_q <= 1'b0;
      b_out_id_q    <= '0;
      b_out_resp_q  <= '0;
      doomed_w_q    <= '0;
      be_pending_q  <= 1'b0;
      settle_q      <= '0;
    end else begin
      if (b_load) begin
        b_out_valid_q <= 1'b1;
        b_out_id_q    <= wid_head.id;
        b_out_resp_q  <= b_doomed ? AxiRespSlverr : b_resp_i;
      end else if (axi_req_i.b_ready) begin
        b_out_valid_q <= 1'b0;
      end
      if (!noc_up_i) begin
        doomed_w_q <= wid_count - CountW'(b_load);
      end else if (b_load && b_doomed) begin
        doomed_w_q <= doomed_w_q - 1'b1;
      end
      if (aw_accept && aw_is_be) begin
        be_pending_q <= 1'b1;
      end else if (b_load && wid_head.be) begin
        be_pending_q <= 1'b0;
      end
      // the room level lags the response, so wait for it to settle
      if (b_load && wid_head.be) begin
        settle_q <= 2'(SettleCycles);
      end else if (settle_q != '0) begin
        settle_q <= settle_q - 1'b1;
      end
    end
  end

  // read commands
  decode_t               ar_decode;
  logic                  ar_ready;
  logic                  ar_accept;
  logic                  rid_ready;
  logic                  rid_valid;
  logic                  rid_pop;
  read_id_t              rid_head;
  logic     [CountW-1:0] rid_count;
  logic     [CountW-1:0] doomed_r_q;

  assign ar_decode = decode(
      axi_req_i.ar.addr, axi_req_i.ar.len, axi_req_i.ar.size, axi_req_i.ar.burst, 1'b0
  );
  assign ar_ready = port_up && rid_ready && rcmd_ready_i;
  assign ar_accept = axi_req_i.ar_valid && ar_ready;
  assign rcmd_valid_o = axi_req_i.ar_valid && port_up && rid_ready;
  assign rcmd_o = '{
          region: ar_decode.region,
          index: ar_decode.index,
          word: ar_decode.word,
          len: axi_req_i.ar.len,
          burst: axi_req_i.ar.burst,
          resp: ar_decode.resp
      };

  // FIFO status outputs not needed here
  /* verilator lint_off PINCONNECTEMPTY */
  ppn_fifo #(
      .T    (read_id_t),
      .Depth(MaxReads)
  ) u_read_ids (
      .clk_i   (aclk_i),
      .rst_ni  (aresetn_i),
      .wvalid_i(ar_accept),
      .wready_o(rid_ready),
      .wdata_i ('{len: axi_req_i.ar.len, id: axi_req_i.ar.id}),
      .rvalid_o(rid_valid),
      .rready_i(rid_pop),
      .rdata_o (rid_head),
      .full_o  (),
      .empty_o (),
      .count_o (rid_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // read beats
  logic             r_out_valid_q;
  id_t              r_out_id_q;
  logic [DataW-1:0] r_out_data_q;
  logic [      1:0] r_out_resp_q;
  logic             r_out_last_q;
  logic [      7:0] r_beat_q;
  logic             r_free;
  logic             r_load;
  logic             r_doomed;
  logic             r_last;

  assign r_doomed  = doomed_r_q != '0;
  assign r_free    = !r_out_valid_q || axi_req_i.r_ready;
  assign r_load    = r_free && rid_valid && (r_doomed || r_valid_i);
  assign r_ready_o = r_free && rid_valid && !r_doomed;
  assign r_last    = r_beat_q == rid_head.len;
  assign rid_pop   = r_load && r_last;

  always_ff @(posedge aclk_i or negedge aresetn_i) begin
    if (!aresetn_i) begin
      r_out_valid_q <= 1'b0;
      r_out_id_q    <= '0;
      r_out_data_q  <= '0;
      r_out_resp_q  <= '0;
      r_out_last_q  <= 1'b0;
      r_beat_q      <= '0;
      doomed_r_q    <= '0;
    end else begin
      if (r_load) begin
        r_out_valid_q <= 1'b1;
        r_out_id_q    <= rid_head.id;
        r_out_data_q  <= r_doomed ? '0 : r_beat_i.data;
        r_out_resp_q  <= r_doomed ? AxiRespSlverr : r_beat_i.resp;
        r_out_last_q  <= r_last;
        r_beat_q      <= r_last ? '0 : r_beat_q + 1'b1;
      end else if (axi_req_i.r_ready) begin
        r_out_valid_q <= 1'b0;
      end
      if (!noc_up_i) begin
        doomed_r_q <= rid_count - CountW'(rid_pop);
      end else if (rid_pop && r_doomed) begin
        doomed_r_q <= doomed_r_q - 1'b1;
      end
    end
  end

  // open transactions, from the AW or AR handshake to the B or last R handshake
  logic [OpenW-1:0] open_q;
  logic [OpenW-1:0] open_d;
  logic             b_done;
  logic             r_done;

  assign b_done = b_out_valid_q && axi_req_i.b_ready;
  assign r_done = r_out_valid_q && r_out_last_q && axi_req_i.r_ready;
  assign open_d = open_q + OpenW'(aw_accept) + OpenW'(ar_accept) - OpenW'(b_done) - OpenW'(r_done);

  // a flop straight from the next count, so the level feeds a synchronizer glitch-free and
  // falls on the handshake edge itself
  always_ff @(posedge aclk_i or negedge aresetn_i) begin
    if (!aresetn_i) begin
      open_q <= '0;
      idle_o <= 1'b1;
    end else begin
      open_q <= open_d;
      idle_o <= open_d == '0;
    end
  end

  // response port
  always_comb begin
    axi_rsp_o          = '0;
    axi_rsp_o.aw_ready = aw_ready;
    axi_rsp_o.w_ready  = w_ready;
    axi_rsp_o.b_valid  = b_out_valid_q;
    axi_rsp_o.b_id     = b_out_id_q;
    axi_rsp_o.b_resp   = b_out_resp_q;
    axi_rsp_o.ar_ready = ar_ready;
    axi_rsp_o.r_valid  = r_out_valid_q;
    axi_rsp_o.r_id     = r_out_id_q;
    axi_rsp_o.r_data   = r_out_data_q;
    axi_rsp_o.r_resp   = r_out_resp_q;
    axi_rsp_o.r_last   = r_out_last_q;
  end

`ifndef SYNTHESIS
  // master side: valid held until ready, payload stable
  assert property (@(posedge aclk_i) disable iff (!aresetn_i)
                   axi_req_i.aw_valid && !axi_rsp_o.aw_ready |=>
                   axi_req_i.aw_valid && $stable(
      axi_req_i.aw
  ));
  assert property (@(posedge aclk_i) disable iff (!aresetn_i)
                   axi_req_i.w_valid && !axi_rsp_o.w_ready |=>
                   axi_req_i.w_valid && $stable(
      axi_req_i.w_data
  ) && $stable(
      axi_req_i.w_last
  ));
  assert property (@(posedge aclk_i) disable iff (!aresetn_i)
                   axi_req_i.ar_valid && !axi_rsp_o.ar_ready |=>
                   axi_req_i.ar_valid && $stable(
      axi_req_i.ar
  ));

  // slave side
  assert property (@(posedge aclk_i) disable iff (!aresetn_i)
                   axi_rsp_o.b_valid && !axi_req_i.b_ready |=>
                   axi_rsp_o.b_valid && $stable(
      axi_rsp_o.b_id
  ) && $stable(
      axi_rsp_o.b_resp
  ));
  assert property (@(posedge aclk_i) disable iff (!aresetn_i)
                   axi_rsp_o.r_valid && !axi_req_i.r_ready |=>
                   axi_rsp_o.r_valid && $stable(
      axi_rsp_o.r_id
  ) && $stable(
      axi_rsp_o.r_data
  ) && $stable(
      axi_rsp_o.r_resp
  ) && $stable(
      axi_rsp_o.r_last
  ));

  // one response per burst, in order, with its own ID and RLAST on the last beat
  assert property (@(posedge aclk_i) disable iff (!aresetn_i) b_load |-> wid_valid && head_complete);
  assert property (@(posedge aclk_i) disable iff (!aresetn_i)
                   r_load && !r_doomed |-> r_beat_i.last == r_last);
  assert property (@(posedge aclk_i) disable iff (!aresetn_i) b_valid_i && !b_doomed |-> wid_valid);
  assert property (@(posedge aclk_i) disable iff (!aresetn_i) r_valid_i && !r_doomed |-> rid_valid);

  // no transfer while the NoC side is in reset, no FIFO overflow
  assert property (@(posedge aclk_i) disable iff (!aresetn_i)
                   !noc_up_i |-> !axi_rsp_o.aw_ready && !axi_rsp_o.w_ready && !axi_rsp_o.ar_ready);
  assert property (@(posedge aclk_i) disable iff (!aresetn_i) wid_push |-> wid_ready);
  assert property (@(posedge aclk_i) disable iff (!aresetn_i) ar_accept |-> rcmd_ready_i);
  assert property (@(posedge aclk_i) disable iff (!aresetn_i)
                   w_accept && wbeat_valid_o |-> wbeat_ready_i);

  // the open count matches the ID FIFOs and output registers
  assert property (@(posedge aclk_i) disable iff (!aresetn_i)
                   32'(open_q) == 32'(wid_count) + 32'(rid_count) + 32'(b_out_valid_q) +
                   32'(r_out_valid_q && r_out_last_q));
  assert property (@(posedge aclk_i) disable iff (!aresetn_i) idle_o == (open_q == '0));
  assert property (@(posedge aclk_i) disable iff (!aresetn_i) 32'(open_q) <= MaxOpen);
`endif

endmodule

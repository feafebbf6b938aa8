module ppn_mon_walk
  import ppn_pkg::*;
  import ppn_mon_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           start_i,
    input  logic                           abort_i,
    input  logic                           bank_i,
    input  logic           [    ModeW-1:0] mode_i,
    input  logic           [    TickW-1:0] tick_i,
    input  logic                           free_now_i,
    input  logic                           free_next_i,
    output logic                           rx_req_o,
    output logic           [BankAddrW-1:0] rx_addr_o,
    input  logic                           rx_gnt_i,
    input  logic                           rx_rsp_valid_i,
    input  logic           [   EntryW-1:0] rx_rsp_data_i,
    input  logic                           rx_rsp_fatal_i,
    output logic                           arm_o,
    output ppn_msg_entry_t                 arm_entry_o,
    output logic                           arm_paired_o,
    output logic                           arm_copy_o,
    output logic                           overrun_o,
    output logic                           busy_o
);

  logic                              want_q;
  logic                              hdr_q;
  logic              [BankAddrW-1:0] addr_q;
  logic                              bank_q;
  logic                              pend_q;
  logic                              pend_hdr_q;
  logic                              drop_q;

  /* verilator lint_off UNUSEDSIGNAL */
  // only the valid bit, the RX root and the RX marking of a header are read
  ppn_header_entry_t                 rsp_header;
  /* verilator lint_on UNUSEDSIGNAL */
  ppn_msg_entry_t                    rsp_entry;
  logic                              rsp_take;
  logic                              port_free;

  assign rsp_header = ppn_header_entry_t'(rx_rsp_data_i);
  assign rsp_entry  = ppn_msg_entry_t'(rx_rsp_data_i);

  // a response of an abandoned walk is dropped, and so is one on a start or abort tick
  assign rsp_take   = rx_rsp_valid_i && pend_q && !drop_q && !start_i && !abort_i;
  assign port_free  = !pend_q || rx_rsp_valid_i;

  // header root or list entry
  logic           root_null;
  logic           root_bad;
  logic           next_null;
  logic           next_bad;
  logic [TickW:0] head_due;
  logic           late;
  logic           bad;

  assign root_null = !rsp_header.valid || rsp_header.rx_root == PtrNull;
  assign root_bad  = rsp_header.rx_root < PtrW'(FirstListEntry);
  assign next_null = rsp_entry.next == PtrNull;
  assign next_bad  = rsp_entry.next < PtrW'(FirstListEntry);

  // armed on or after the tick its head is due on time is too late to match it
  assign head_due  = {1'b0, tick_i} + (TickW + 1)'(rsp_entry.words_m1) + (TickW + 1)'(1 + HeadLead);
  assign late      = head_due >= {1'b0, rsp_entry.instant};

  always_comb begin
    bad   = 1'b0;
    arm_o = 1'b0;
    if (rsp_take && pend_hdr_q) begin
      bad = rx_rsp_fatal_i || (!root_null && root_bad);
    end else if (rsp_take) begin
      if (rx_rsp_fatal_i || rsp_entry.kind != EntryRx || late || (!next_null && next_bad)) begin
        bad = 1'b1;
      end else begin
        arm_o = 1'b1;
      end
    end
  end

  assign arm_entry_o = rsp_entry;
  assign overrun_o   = bad;

  // copies of marked RX buffers
  logic [MarkBufs-1:0] pairs_q;
  logic                last_a_q;
  logic [MarkBufW-1:0] last_buf_q;
  logic [MarkBufW-1:0] rsp_buf;

  assign rsp_buf      = rsp_entry.port[MarkBufW-1:0];
  assign arm_paired_o = rsp_entry.port < PortW'(MarkBufs) && pairs_q[rsp_buf];
  assign arm_copy_o   = arm_paired_o && last_a_q && last_buf_q == rsp_buf;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pairs_q    <= '0;
      last_a_q   <= 1'b0;
      last_buf_q <= '0;
    end else begin
      if (start_i) begin
        pairs_q  <= '0;
        last_a_q <= 1'b0;
      end else if (rsp_take && pend_hdr_q) begin
        pairs_q <= rsp_header.valid ? rsp_header.rx_pairs : '0;
      end else if (arm_o) begin
        last_a_q   <= arm_paired_o && !arm_copy_o;
        last_buf_q <= rsp_buf;
      end
    end
  end

  // The next read is asked for from the response's pointer alone, because the RAM's read data
  // has no time left for the entry checks before the port arbiter. A bad entry drops that read
  // and stops the walk.
  logic                 go_next;
  logic [     PtrW-1:0] next_ptr;
  logic                 want_ask;
  logic                 want;
  logic                 hdr;
  logic [BankAddrW-1:0] addr;
  logic                 room;

  assign go_next  = pend_hdr_q ? !root_null : !next_null;
  assign next_ptr = pend_hdr_q ? rsp_header.rx_root : rsp_entry.next;

  always_comb begin
    want_ask = want_q;
    hdr      = hdr_q;
    addr     = addr_q;
    if (start_i) begin
      want_ask = 1'b1;
      hdr      = 1'b1;
      addr     = {bank_i, PtrW'(mode_i)};
    end else if (abort_i) begin
      want_ask = 1'b0;
    end else if (rsp_take) begin
      want_ask = go_next;
      hdr      = 1'b0;
      addr     = {bank_q, next_ptr};
    end
  end

  assign want = want_ask && !bad;

  // An entry is read only when the slot it will fill is free. On an entry's response tick that
  // is the slot after the write pointer, since a good entry is written there on the same tick
  // and a bad one drops the read.
  always_comb begin
    if (rsp_take) begin
      room = pend_hdr_q ? free_now_i : free_next_i;
    end else begin
      room = hdr || free_now_i;
    end
  end

  assign rx_req_o  = want_ask && port_free && room;
  assign rx_addr_o = addr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      want_q     <= 1'b0;
      hdr_q      <= 1'b0;
      addr_q     <= '0;
      bank_q     <= 1'b0;
      pend_q     <= 1'b0;
      pend_hdr_q <= 1'b0;
      drop_q     <= 1'b0;
    end else begin
      hdr_q  <= hdr;
      addr_q <= addr;
      if (start_i) begin
        bank_q <= bank_i;
      end
      if (rx_gnt_i) begin
        want_q     <= 1'b0;
        pend_q     <= 1'b1;
        pend_hdr_q <= hdr;
        drop_q     <= bad;
      end else begin
        want_q <= want;
        if (rx_rsp_valid_i) begin
          pend_q <= 1'b0;
          drop_q <= 1'b0;
        end else if (start_i || abort_i) begin
          drop_q <= pend_q;
        end
      end
    end
  end

  assign busy_o = want_q || (pend_q && !drop_q);

`ifndef SYNTHESIS
  a_gnt_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rx_gnt_i |-> rx_req_o);
  a_one_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rx_req_o |-> !pend_q || rx_rsp_valid_i);
  a_rsp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rx_rsp_valid_i |-> pend_q);
  a_arm_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) arm_o |-> free_now_i);
  a_req_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rx_req_o && !rx_gnt_i && !start_i && !abort_i && !overrun_o |=> want_q && addr_q == $past(
      rx_addr_o
  ));
  a_bad_stops :
  assert property (@(posedge clk_i) disable iff (!rst_ni) overrun_o |=> !want_q);
  a_bad_read_dropped :
  assert property (@(posedge clk_i) disable iff (!rst_ni) overrun_o && rx_gnt_i |=> pend_q && drop_q);
  a_dropped_ignored :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rx_rsp_valid_i && drop_q |-> !arm_o && !overrun_o);
  a_copy_marked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) arm_copy_o |-> arm_paired_o);
  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {rx_req_o, arm_o, arm_paired_o, arm_copy_o, overrun_o, busy_o}
  ));
`endif

endmodule

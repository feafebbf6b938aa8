module ppn_ni_rxbuf (
    input  logic                                                      clk_i,
    input  logic                                                      rst_ni,
    input  logic                                                      write_i,
    input  logic                        [    ppn_ni_pkg::BufIdxW-1:0] write_buf_i,
    input  logic                        [                        2:0] write_word_i,
    input  logic                        [         ppn_pkg::DataW-1:0] write_data_i,
    input  logic                                                      publish_i,
    input  logic                        [    ppn_ni_pkg::BufIdxW-1:0] publish_buf_i,
    input  ppn_ni_pkg::ppn_ni_rx_info_t                               publish_info_i,
    input  logic                        [                        2:0] publish_class_i,
    input  logic                        [         ppn_pkg::TimeW-1:0] arrival_i,
    input  logic                                                      read_i,
    input  logic                        [ppn_ni_pkg::BufRamAddrW-1:0] read_addr_i,
    output logic                        [         ppn_pkg::DataW-1:0] read_data_o,
    input  logic                        [    ppn_ni_pkg::BufIdxW-1:0] status_buf_i,
    output logic                                                      status_copy_o,
    output logic                        [         ppn_pkg::DataW-1:0] status_word8_o,
    output logic                        [         ppn_pkg::DataW-1:0] status_word9_o
);

  import ppn_pkg::*;
  import ppn_ni_pkg::*;

  localparam int unsigned WriteDelay = 3;
  localparam int unsigned CountW = 32;

  typedef struct packed {
    logic               valid;
    logic [BufIdxW-1:0] buffer;
    logic [2:0]         word;
    logic [DataW-1:0]   data;
  } write_t;

  // payload writes wait three cycles, so the previous message to the same buffer has been
  // published or discarded before a new message picks its copy
  write_t                        write_pipe_q[WriteDelay];
  write_t                        write_now;
  logic                          copy_q;
  logic                          write_copy;
  logic            [NumBufs-1:0] published_q;
  logic            [NumBufs-1:0] valid_q;
  ppn_ni_rx_info_t               info_q      [   NumBufs];
  logic            [        2:0] class_q     [   NumBufs];
  logic            [ CountW-1:0] count_q     [   NumBufs];
  logic            [  TimeW-1:0] arrival_q   [   NumBufs];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < int'(WriteDelay); i++) begin
        write_pipe_q[i] <= '0;
      end
    end else begin
      write_pipe_q[0] <= '{
          valid: write_i,
          buffer: write_buf_i,
          word: write_word_i,
          data: write_data_i
      };
      for (int i = 1; i < int'(WriteDelay); i++) begin
        write_pipe_q[i] <= write_pipe_q[i-1];
      end
    end
  end

  assign write_now  = write_pipe_q[WriteDelay-1];
  assign write_copy = (write_now.word == '0) ? ~published_q[write_now.buffer] : copy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_q <= 1'b0;
    end else if (write_now.valid) begin
      copy_q <= write_copy;
    end
  end

  ppn_ram_1r1w #(
      .Depth(BufRamDepth),
      .Width(DataW)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (write_now.valid),
      .waddr_i({write_now.buffer, write_copy, write_now.word}),
      .wdata_i(write_now.data),
      .re_i   (read_i),
      .raddr_i(read_addr_i),
      .rdata_o(read_data_o)
  );

  // publication and status
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      published_q <= '0;
      valid_q     <= '0;
      for (int i = 0; i < int'(NumBufs); i++) begin
        info_q[i]    <= '0;
        class_q[i]   <= '0;
        count_q[i]   <= '0;
        arrival_q[i] <= '0;
      end
    end else if (publish_i) begin
      published_q[publish_buf_i] <= ~published_q[publish_buf_i];
      valid_q[publish_buf_i]     <= 1'b1;
      info_q[publish_buf_i]      <= publish_info_i;
      class_q[publish_buf_i]     <= publish_class_i;
      count_q[publish_buf_i]     <= count_q[publish_buf_i] + 1'b1;
      arrival_q[publish_buf_i]   <= arrival_i;
    end
  end

  assign status_copy_o = published_q[status_buf_i];
  assign status_word9_o = arrival_q[status_buf_i];
  assign status_word8_o = {
    count_q[status_buf_i],
    6'd0,
    info_q[status_buf_i].paired,
    info_q[status_buf_i].copy,
    info_q[status_buf_i].src,
    1'b0,
    info_q[status_buf_i].mode,
    info_q[status_buf_i].seq,
    info_q[status_buf_i].words,
    class_q[status_buf_i],
    valid_q[status_buf_i]
  };

`ifndef SYNTHESIS
  // payload of a message never lands on its buffer's published copy
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   write_now.valid |-> write_copy != published_q[write_now.buffer]);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   write_now.valid && write_now.word != '0 |->
                   $past(
      write_now.valid
  ) && $past(
      write_now.buffer
  ) == write_now.buffer);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {write_i, publish_i, read_i}
  ));
`endif

endmodule

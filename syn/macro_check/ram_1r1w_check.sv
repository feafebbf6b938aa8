module ram_1r1w_check #(
    parameter  int unsigned Depth  = 256,
    parameter  int unsigned Width  = 64,
    parameter  int unsigned Salt   = 3,
    parameter  string       Name   = "1r1w",
    parameter  int unsigned Cycles = 20000,
    localparam int unsigned AddrW  = $clog2(Depth)
) (
    input  logic        clk_i,
    input  int          trace_fd_i,
    output logic        done_o,
    output int unsigned errors_o
);

  localparam int unsigned WritePercent = 40;
  localparam int unsigned ReadPercent = 50;
  localparam int unsigned SameAddrPercent = 30;

  logic                    we;
  logic        [AddrW-1:0] waddr;
  logic        [Width-1:0] wdata;
  logic                    re;
  logic        [AddrW-1:0] raddr;
  logic        [Width-1:0] rdata;

  logic        [Width-1:0] ref_mem          [int unsigned];
  bit                      expect_known;
  logic        [Width-1:0] expect_word;
  bit                      last_was_read;
  bit                      last_same_addr;
  int unsigned             cycle;
  int unsigned             checks;
  int unsigned             held_checks;
  int unsigned             same_addr_checks;
  int unsigned             upper_checks;

  ppn_ram_1r1w #(
      .Depth(Depth),
      .Width(Width)
  ) u_dut (
      .clk_i  (clk_i),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata),
      .re_i   (re),
      .raddr_i(raddr),
      .rdata_o(rdata)
  );

  `include "random_stream.svh"

  initial begin
    if (!$value$plusargs("seed=%d", rng_state)) begin
      rng_state = 1;
    end
    rng_state = rng_state * 32'h9E3779B1 + Salt;
    if (rng_state == 0) begin
      rng_state = 1;
    end
    we = 1'b0;
    re = 1'b0;
    waddr = '0;
    raddr = '0;
    wdata = '0;
    done_o = 1'b0;
    errors_o = 0;
    expect_known = 1'b0;
    last_was_read = 1'b0;
    last_same_addr = 1'b0;
    cycle = 0;
    checks = 0;
    held_checks = 0;
    same_addr_checks = 0;
    upper_checks = 0;
  end

  // check the last edge, then drive the next
  always @(negedge clk_i) begin
    if (!done_o) begin
      if (expect_known) begin
        checks++;
        if (!last_was_read) begin
          held_checks++;
        end
        if (last_was_read && last_same_addr) begin
          same_addr_checks++;
        end
        if (last_was_read && raddr[AddrW-1]) begin
          upper_checks++;
        end
        $fdisplay(trace_fd_i, "%s %0d %h", Name, cycle, rdata);
        if (rdata !== expect_word) begin
          errors_o++;
          $display("FAIL tb_ram_macro: %s cycle %0d rdata %h, expected %h", Name, cycle, rdata,
                   expect_word);
        end
      end

      cycle++;
      if (cycle > Cycles) begin
        we = 1'b0;
        re = 1'b0;
        done_o = 1'b1;
        $display("%s: %0d cycles, %0d checks, %0d held, %0d same-address, %0d upper half", Name,
                 Cycles, checks, held_checks, same_addr_checks, upper_checks);
        if (held_checks == 0 || same_addr_checks == 0 || upper_checks == 0) begin
          errors_o++;
          $display("FAIL tb_ram_macro: %s left a case unchecked", Name);
        end
      end else begin
        we = 1'(random_below(100) < WritePercent);
        re = 1'(random_below(100) < ReadPercent);
        waddr = AddrW'(next_random());
        raddr = AddrW'(next_random());
        wdata = random_word();
        if (we && re && random_below(100) < SameAddrPercent) begin
          raddr = waddr;
        end
      end
    end
  end

  // reference: a read returns the word before a write in the same cycle, one clock
  // later, and holds until the next read
  always @(posedge clk_i) begin
    if (!done_o) begin
      last_was_read  = re;
      last_same_addr = we && re && waddr == raddr;
      if (re) begin
        expect_known = ref_mem.exists(raddr);
        if (expect_known) begin
          expect_word = ref_mem[raddr];
        end
      end
      if (we) begin
        ref_mem[waddr] = wdata;
      end
    end
  end

endmodule

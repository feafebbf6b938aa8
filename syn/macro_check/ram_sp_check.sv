// Every address is written at most once: the platform's model ORs a write into the old
// word, which a real memory does not, so overwrites are left out of the stimulus.
module ram_sp_check #(
    parameter  int unsigned Depth  = 256,
    parameter  int unsigned Width  = 64,
    parameter  int unsigned Salt   = 1,
    parameter  string       Name   = "sp",
    localparam int unsigned AddrW  = $clog2(Depth),
    localparam int unsigned Cycles = 4 * Depth
) (
    input  logic        clk_i,
    input  int          trace_fd_i,
    output logic        done_o,
    output int unsigned errors_o
);

  localparam int unsigned WritePercent = 20;
  localparam int unsigned ReadPercent = 50;

  logic                    req;
  logic                    we;
  logic        [AddrW-1:0] addr;
  logic        [Width-1:0] wdata;
  logic        [Width-1:0] rdata;

  int unsigned             free_addrs    [$];
  int unsigned             written_addrs [$];
  logic        [Width-1:0] ref_mem       [int unsigned];
  bit                      expect_known;
  logic        [Width-1:0] expect_word;
  bit                      last_was_read;
  int unsigned             cycle;
  int unsigned             checks;
  int unsigned             held_checks;

  ppn_ram_sp #(
      .Depth(Depth),
      .Width(Width)
  ) u_dut (
      .clk_i  (clk_i),
      .req_i  (req),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
      .rdata_o(rdata)
  );

  `include "random_stream.svh"

  // shuffled write order
  initial begin
    int unsigned swap;
    int unsigned tmp;
    if (!$value$plusargs("seed=%d", rng_state)) begin
      rng_state = 1;
    end
    rng_state = rng_state * 32'h9E3779B1 + Salt;
    if (rng_state == 0) begin
      rng_state = 1;
    end
    req = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    done_o = 1'b0;
    errors_o = 0;
    expect_known = 1'b0;
    last_was_read = 1'b0;
    cycle = 0;
    checks = 0;
    held_checks = 0;
    for (int unsigned a = 0; a < Depth; a++) begin
      free_addrs.push_back(a);
    end
    for (int unsigned a = Depth - 1; a > 0; a--) begin
      swap = random_below(a + 1);
      tmp = free_addrs[a];
      free_addrs[a] = free_addrs[swap];
      free_addrs[swap] = tmp;
    end
  end

  // check the last edge, then drive the next
  always @(negedge clk_i) begin
    int unsigned kind;
    int unsigned pick;
    if (!done_o) begin
      if (expect_known) begin
        checks++;
        if (!last_was_read) begin
          held_checks++;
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
        req = 1'b0;
        done_o = 1'b1;
        $display("%s: %0d cycles, %0d checks, %0d after a cycle without a read", Name, Cycles,
                 checks, held_checks);
        if (held_checks == 0) begin
          errors_o++;
          $display("FAIL tb_ram_macro: %s never checked a held word", Name);
        end
      end else begin
        kind = random_below(100);
        addr = AddrW'(next_random());
        wdata = random_word();
        we = 1'(kind < WritePercent);
        req = kind < WritePercent + ReadPercent;
        if (we && free_addrs.size() == 0) begin
          we = 1'b0;
        end
        if (req && we) begin
          addr = AddrW'(free_addrs.pop_front());
        end else if (req && written_addrs.size() > 0 && random_below(4) != 0) begin
          pick = random_below(written_addrs.size());
          addr = AddrW'(written_addrs[pick]);
        end
      end
    end
  end

  // reference: a read shows one clock later and holds until the next read
  always @(posedge clk_i) begin
    if (!done_o) begin
      last_was_read = req && !we;
      if (req && we) begin
        ref_mem[addr] = wdata;
        written_addrs.push_back(addr);
      end else if (req) begin
        expect_known = ref_mem.exists(addr);
        if (expect_known) begin
          expect_word = ref_mem[addr];
        end
      end
    end
  end

endmodule

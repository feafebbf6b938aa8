module tb_crc;

  import "DPI-C" function void crc_ref_clear();
  import "DPI-C" function void crc_ref_push(input longint unsigned word);
  import "DPI-C" function int unsigned crc_ref_value();

  localparam int unsigned NumMessages = 4000;
  localparam int unsigned MaxWords = 10;
  localparam int unsigned WatchdogCycles = 200_000;
  localparam logic [31:0] CrcInit = 32'hFFFFFFFF;

  logic        [31:0] crc_in;
  logic        [63:0] data_in;
  logic        [31:0] crc_out;
  logic               clk;
  int unsigned        cycles;
  int unsigned        checks;

  ppn_crc32 u_dut (
      .crc_i (crc_in),
      .data_i(data_in),
      .crc_o (crc_out)
  );

  task automatic fail(input string msg);
    $display("FAIL tb_crc: %s", msg);
    $fatal(1, "tb_crc failed");
  endtask

  // watchdog
  initial begin
    clk = 1'b0;
    cycles = 0;
    forever begin
      #5 clk = ~clk;
      if (clk) begin
        cycles++;
        if (cycles > WatchdogCycles) begin
          fail("watchdog expired");
        end
      end
    end
  end

  // one word per cycle through the design, zlib over the same bytes
  task automatic run_message(input logic [63:0] words[$], input logic [31:0] expected,
                             input bit known);
    logic [31:0] running;
    logic [31:0] reference;
    running = CrcInit;
    crc_ref_clear();
    foreach (words[i]) begin
      @(negedge clk);
      crc_in  = running;
      data_in = words[i];
      @(posedge clk);
      running = crc_out;
      crc_ref_push(words[i]);
    end
    reference = crc_ref_value();
    checks++;
    if (~running !== reference) begin
      fail($sformatf("%0d words: design %08h, zlib %08h", words.size(), ~running, reference));
    end
    if (known && reference !== expected) begin
      fail($sformatf("known vector: zlib %08h, listed %08h", reference, expected));
    end
  endtask

  function automatic logic [63:0] word_of(input string text, input int unsigned offset);
    logic [63:0] word;
    for (int unsigned i = 0; i < 8; i++) begin
      word[8*i+:8] = text[offset+i];
    end
    return word;
  endfunction

  initial begin
    int unsigned seed;
    logic [63:0] words[$];
    string text;
    int unsigned num_words;

    if (!$value$plusargs("SEED=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    checks = 0;

    // known vectors, values from zlib crc32
    text   = "12345678";
    words  = {word_of(text, 0)};
    run_message(words, 32'h9AE0DAAF, 1'b1);

    words = {64'h0};
    run_message(words, 32'h6522DF69, 1'b1);

    words = {64'hFFFFFFFF_FFFFFFFF, 64'hFFFFFFFF_FFFFFFFF};
    run_message(words, 32'h3FB3C61A, 1'b1);

    text  = "0123456789abcdef";
    words = {word_of(text, 0), word_of(text, 8)};
    run_message(words, 32'h68C4F033, 1'b1);

    words = {};
    for (int unsigned w = 0; w < MaxWords; w++) begin
      logic [63:0] word;
      for (int unsigned b = 0; b < 8; b++) begin
        word[8*b+:8] = 8'(8 * w + b);
      end
      words.push_back(word);
    end
    run_message(words, 32'hCA26C3E1, 1'b1);

    // random messages
    for (int unsigned m = 0; m < NumMessages; m++) begin
      num_words = $urandom_range(1, MaxWords);
      words = {};
      for (int unsigned w = 0; w < num_words; w++) begin
        words.push_back({$urandom(), $urandom()});
      end
      run_message(words, 32'h0, 1'b0);
    end

    $display("tb_crc: seed %0d, %0d messages checked against zlib", seed, checks);
    $display("PASS tb_crc");
    $finish;
  end

endmodule

module tb_secded_lane #(
    parameter int unsigned DataW = 32,
    parameter int unsigned CheckW = 7,
    parameter int unsigned NumWords = 300,
    parameter int unsigned FullPairWords = 4,
    parameter int unsigned RandomPairs = 64,
    parameter int unsigned RandomTriples = 32
) (
    input  logic clk_i,
    output logic done_o
);

  localparam int unsigned CodeW = DataW + CheckW;
  localparam int unsigned HammingW = CheckW - 1;

  typedef logic [DataW-1:0] data_t;
  typedef logic [CodeW-1:0] code_t;

  data_t                    enc_data;
  code_t                    enc_code;
  code_t                    dec_code;
  data_t                    dec_data;
  logic                     dec_single;
  logic                     dec_double;
  logic        [CheckW-1:0] dec_syndrome;
  int unsigned              checks;
  int unsigned              triples_flagged;

  ppn_secded_enc #(
      .DataW(DataW)
  ) u_enc (
      .data_i(enc_data),
      .code_o(enc_code)
  );

  ppn_secded_dec #(
      .DataW(DataW)
  ) u_dec (
      .code_i        (dec_code),
      .data_o        (dec_data),
      .single_error_o(dec_single),
      .double_error_o(dec_double),
      .syndrome_o    (dec_syndrome)
  );

  task automatic fail(input string msg);
    $display("FAIL tb_secded (DataW %0d): %s", DataW, msg);
    $fatal(1, "tb_secded failed");
  endtask

  // reference model in hamming positions, 1 upward
  function automatic int unsigned position_of_bit(int unsigned bit_index);
    int unsigned position;
    int unsigned data_seen;
    if (bit_index >= DataW + HammingW) begin
      return 0;
    end
    if (bit_index >= DataW) begin
      return 1 << (bit_index - DataW);
    end
    data_seen = 0;
    for (position = 1;; position++) begin
      if ((position & (position - 1)) != 0) begin
        if (data_seen == bit_index) begin
          return position;
        end
        data_seen++;
      end
    end
  endfunction

  function automatic code_t model_encode(data_t data);
    code_t code;
    logic [HammingW-1:0] checks_acc;
    checks_acc = '0;
    for (int unsigned j = 0; j < DataW; j++) begin
      if (data[j]) begin
        checks_acc ^= HammingW'(position_of_bit(j));
      end
    end
    code = {1'b0, checks_acc, data};
    code[CodeW-1] = ^code[CodeW-2:0];
    return code;
  endfunction

  // syndrome is the xor of the positions of all set bits, plus overall parity
  function automatic logic [CheckW-1:0] model_syndrome(code_t code);
    logic [HammingW-1:0] position;
    position = '0;
    for (int unsigned b = 0; b < CodeW - 1; b++) begin
      if (code[b]) begin
        position ^= HammingW'(position_of_bit(b));
      end
    end
    return {^code, position};
  endfunction

  function automatic data_t random_data();
    logic [127:0] wide;
    wide = {$urandom(), $urandom(), $urandom(), $urandom()};
    return wide[DataW-1:0];
  endfunction

  task automatic check_encode(data_t data);
    enc_data = data;
    @(posedge clk_i);
    checks++;
    if (enc_code !== model_encode(data)) begin
      fail($sformatf("encode %h: design %h, model %h", data, enc_code, model_encode(data)));
    end
  endtask

  // a syndrome that names no bit of the codeword cannot be corrected
  function automatic bit model_correctable(logic [CheckW-1:0] syndrome);
    logic [HammingW-1:0] position;
    position = syndrome[HammingW-1:0];
    for (int unsigned b = 0; b < CodeW; b++) begin
      if (position_of_bit(b) == position) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // kind 0 clean, 1 single, 2 uncorrectable, 3 miscorrected odd error
  task automatic check_decode(code_t code, data_t data, int unsigned kind);
    dec_code = code;
    @(posedge clk_i);
    checks++;
    if (dec_syndrome !== model_syndrome(code)) begin
      fail($sformatf("syndrome of %h: design %h, model %h", code, dec_syndrome, model_syndrome(code)
           ));
    end
    if (kind < 2 && dec_data !== data) begin
      fail($sformatf("data of %h: design %h, expected %h", code, dec_data, data));
    end
    if (kind == 2 && dec_data !== code[DataW-1:0]) begin
      fail($sformatf("uncorrectable %h: data %h changed", code, dec_data));
    end
    if (dec_single !== (kind == 1 || kind == 3) || dec_double !== (kind == 2)) begin
      fail($sformatf(
           "flags of %h: single %b double %b, expected kind %0d", code, dec_single, dec_double, kind
           ));
    end
  endtask

  task automatic check_word(data_t data, bit all_pairs);
    code_t code;
    int unsigned first;
    int unsigned second;
    check_encode(data);
    code = model_encode(data);
    check_decode(code, data, 0);

    // every single-bit error
    for (int unsigned b = 0; b < CodeW; b++) begin
      check_decode(code ^ (code_t'(1) << b), data, 1);
    end

    // double errors
    if (all_pairs) begin
      for (int unsigned a = 0; a < CodeW; a++) begin
        for (int unsigned b = a + 1; b < CodeW; b++) begin
          check_decode(code ^ (code_t'(1) << a) ^ (code_t'(1) << b), data, 2);
        end
      end
    end else begin
      for (int unsigned p = 0; p < RandomPairs; p++) begin
        first  = $urandom_range(0, CodeW - 1);
        second = (first + $urandom_range(1, CodeW - 1)) % CodeW;
        check_decode(code ^ (code_t'(1) << first) ^ (code_t'(1) << second), data, 2);
      end
    end

    // triple errors look like a single error unless the syndrome names no bit
    for (int unsigned t = 0; t < RandomTriples; t++) begin
      code_t flips;
      code_t received;
      flips = '0;
      while ($countones(
          flips
      ) < 3) begin
        flips[$urandom_range(0, CodeW-1)] = 1'b1;
      end
      received = code ^ flips;
      if (model_correctable(model_syndrome(received))) begin
        check_decode(received, data, 3);
      end else begin
        check_decode(received, data, 2);
        triples_flagged++;
      end
    end
  endtask

  initial begin
    int unsigned seed;
    done_o = 1'b0;
    checks = 0;
    triples_flagged = 0;
    enc_data = '0;
    dec_code = '0;
    if (!$value$plusargs("SEED=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed * 131 + DataW));
    if ($bits(u_enc.code_o) != CodeW || $bits(u_dec.syndrome_o) != CheckW) begin
      fail($sformatf("codeword width %0d, expected %0d", $bits(u_enc.code_o), CodeW));
    end

    // all-zero codeword
    check_encode('0);
    if (enc_code !== '0) begin
      fail("zero data does not give the zero codeword");
    end
    check_decode('0, '0, 0);

    // walking ones and all ones
    for (int unsigned j = 0; j < DataW; j++) begin
      check_word(data_t'(1) << j, 1'b0);
    end
    check_word('1, 1'b1);

    for (int unsigned w = 0; w < NumWords; w++) begin
      check_word(random_data(), w < FullPairWords);
    end

    $display("tb_secded: DataW %0d CheckW %0d, %0d checks, %0d triple errors flagged uncorrectable",
             DataW, CheckW, checks, triples_flagged);
    done_o = 1'b1;
  end

endmodule

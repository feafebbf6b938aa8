module ppn_crc32 (
    input  logic [31:0] crc_i,
    input  logic [63:0] data_i,
    output logic [31:0] crc_o
);

  localparam int unsigned CrcW = 32;
  localparam int unsigned WordW = 64;
  localparam int unsigned InW = CrcW + WordW;
  localparam logic [CrcW-1:0] Poly = 32'hEDB88320;

  // reflected bit-serial reference, data bit 0 first
  function automatic logic [CrcW-1:0] crc_serial(logic [CrcW-1:0] crc, logic [WordW-1:0] data);
    logic [CrcW-1:0] state = crc;
    for (int unsigned i = 0; i < WordW; i++) begin
      if (state[0] ^ data[i]) begin
        state = (state >> 1) ^ Poly;
      end else begin
        state = state >> 1;
      end
    end
    return state;
  endfunction

  // row n lists the inputs {data_i, crc_i} that feed crc_o[n]
  function automatic logic [CrcW-1:0][InW-1:0] crc_matrix();
    logic [CrcW-1:0][InW-1:0] matrix;
    logic [ InW-1:0]          unit;
    logic [CrcW-1:0]          column;
    for (int unsigned k = 0; k < InW; k++) begin
      unit   = InW'(1) << k;
      column = crc_serial(unit[CrcW-1:0], unit[InW-1:CrcW]);
      for (int unsigned n = 0; n < CrcW; n++) begin
        matrix[n][k] = column[n];
      end
    end
    return matrix;
  endfunction

  localparam logic [CrcW-1:0][InW-1:0] Matrix = crc_matrix();

  for (genvar n = 0; n < CrcW; n++) begin : g_bit
    assign crc_o[n] = ^({data_i, crc_i} & Matrix[n]);
  end

`ifndef SYNTHESIS
  always_comb begin
    assert final ($isunknown({crc_i, data_i}) || crc_o == crc_serial(crc_i, data_i));
  end
`endif

endmodule

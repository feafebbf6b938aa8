module ppn_secded_enc #(
    parameter  int unsigned DataW  = 32,
    localparam int unsigned CheckW = $clog2(DataW + $clog2(DataW) + 1) + 1,
    localparam int unsigned CodeW  = DataW + CheckW
) (
    input  logic [DataW-1:0] data_i,
    output logic [CodeW-1:0] code_o
);

  localparam int unsigned HammingW = CheckW - 1;

  if (DataW < 4 || 2 ** HammingW < DataW + CheckW) begin : g_width_check
    $error("ppn_secded_enc data width out of range");
  end

  // hamming position of data bit index: 3, 5, 6, 7, 9, ...
  function automatic int unsigned data_position(int unsigned index);
    int unsigned position = 3;
    for (int unsigned n = 0; n < index; n++) begin
      position++;
      if ((position & (position - 1)) == 0) begin
        position++;
      end
    end
    return position;
  endfunction

  function automatic logic [DataW-1:0] check_mask(int unsigned check);
    logic [DataW-1:0] mask;
    for (int unsigned j = 0; j < DataW; j++) begin
      mask[j] = ((data_position(j) >> check) & 1) != 0;
    end
    return mask;
  endfunction

  logic [CheckW-1:0] check;

  for (genvar i = 0; i < HammingW; i++) begin : g_check
    localparam logic [DataW-1:0] Mask = check_mask(i);
    assign check[i] = ^(data_i & Mask);
  end

  // overall parity
  assign check[HammingW] = ^{data_i, check[HammingW-1:0]};

  assign code_o = {check, data_i};

`ifndef SYNTHESIS
  always_comb begin
    assert final ($isunknown(data_i) || ^code_o == 1'b0);
  end
`endif

endmodule

module ppn_secded_dec #(
    parameter  int unsigned DataW  = 32,
    localparam int unsigned CheckW = $clog2(DataW + $clog2(DataW) + 1) + 1,
    localparam int unsigned CodeW  = DataW + CheckW
) (
    input  logic [ CodeW-1:0] code_i,
    output logic [ DataW-1:0] data_o,
    output logic              single_error_o,
    output logic              double_error_o,
    output logic [CheckW-1:0] syndrome_o
);

  localparam int unsigned HammingW = CheckW - 1;

  if (DataW < 4 || 2 ** HammingW < DataW + CheckW) begin : g_width_check
    $error("ppn_secded_dec data width out of range");
  end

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

  localparam logic [HammingW-1:0] LastPosition = HammingW'(data_position(DataW - 1));

  logic [   DataW-1:0] data;
  logic [HammingW-1:0] position;
  logic                parity_error;
  logic                position_valid;

  assign data = code_i[DataW-1:0];

  // error position and overall parity
  for (genvar i = 0; i < HammingW; i++) begin : g_position
    localparam logic [DataW-1:0] Mask = check_mask(i);
    assign position[i] = code_i[DataW+i] ^ (^(data & Mask));
  end

  assign parity_error = ^code_i;
  assign syndrome_o = {parity_error, position};

  // zero names the overall parity bit and powers of two name check bits
  assign position_valid = position <= LastPosition || (position & (position - 1'b1)) == '0;
  assign single_error_o = parity_error & position_valid;
  assign double_error_o = parity_error ? ~position_valid : position != '0;

  for (genvar j = 0; j < DataW; j++) begin : g_correct
    localparam logic [HammingW-1:0] Position = HammingW'(data_position(j));
    assign data_o[j] = data[j] ^ (parity_error & (position == Position));
  end

`ifndef SYNTHESIS
  always_comb begin
    assert final ($isunknown(code_i) || !(single_error_o && double_error_o));
    assert final ($isunknown(code_i) || syndrome_o != '0 || data_o == data);
  end
`endif

endmodule

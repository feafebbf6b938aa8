module ppn_ni_beq #(
    parameter  int unsigned Depth = 32,
    localparam int unsigned AddrW = $clog2(Depth),
    localparam int unsigned PtrW  = AddrW + 1
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      push_i,
    input  logic [ppn_pkg::DataW-1:0] push_data_i,
    input  logic                      commit_i,
    input  logic                      abort_i,
    output logic [          PtrW-1:0] free_o,
    output logic [          PtrW-1:0] packets_o,
    input  logic [         AddrW-1:0] offset_i,
    output logic [ppn_pkg::DataW-1:0] data_o,
    output logic [ppn_pkg::DataW-1:0] head_o,
    input  logic                      pop_i,
    input  logic [          PtrW-1:0] pop_count_i
);

  import ppn_pkg::*;

  if (Depth < 2 || (Depth & (Depth - 1)) != 0) begin : g_depth_check
    $error("ppn_ni_beq depth must be a power of two");
  end

  logic [DataW-1:0] mem_q[Depth];
  logic [PtrW-1:0] write_q;
  logic [PtrW-1:0] commit_q;
  logic [PtrW-1:0] read_q;
  logic [PtrW-1:0] packets_q;
  logic [PtrW-1:0] write_next;
  logic [PtrW-1:0] used;

  assign used = write_q - read_q;
  assign free_o = PtrW'(Depth) - used;
  assign packets_o = packets_q;
  assign data_o = mem_q[AddrW'(read_q)+offset_i];
  assign head_o = mem_q[AddrW'(read_q)];
  assign write_next = write_q + PtrW'(push_i);

  // pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q   <= '0;
      commit_q  <= '0;
      read_q    <= '0;
      packets_q <= '0;
    end else begin
      if (abort_i) begin
        write_q <= commit_q;
      end else begin
        write_q <= write_next;
        if (commit_i) begin
          commit_q <= write_next;
        end
      end
      if (pop_i) begin
        read_q <= read_q + pop_count_i;
      end
      packets_q <= packets_q + PtrW'(commit_i && !abort_i) - PtrW'(pop_i);
    end
  end

  // storage
  always_ff @(posedge clk_i) begin
    if (push_i && !abort_i) begin
      mem_q[AddrW'(write_q)] <= push_data_i;
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> free_o != '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(used) <= Depth);
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> packets_q != '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pop_i |-> pop_count_i <= commit_q - read_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(commit_i && abort_i));
`endif

endmodule

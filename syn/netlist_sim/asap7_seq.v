// The platform's flip-flop models clock their UDPs through the delayed signals of
// $setuphold. Verilator can then update one register before the next one samples it,
// so a value crosses two registers on one edge. These models of the flip-flops that
// synthesis uses replace them in make netlist-test. Set wins over reset, as in the
// platform's table.

module DFFASRHQNx1_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      RESETN,
    input      SETN,
    input      CLK
);
  always @(posedge CLK or negedge RESETN or negedge SETN)
    if (!SETN) QN <= 1'b0;
    else if (!RESETN) QN <= 1'b1;
    else QN <= ~D;
endmodule

module DFFHQx4_ASAP7_75t_R (
    output reg Q,
    input      D,
    input      CLK
);
  always @(posedge CLK) Q <= D;
endmodule

module tb_mon_dense;

  tb_mon #(
      .DenseContended(1'b1),
      .Name          ("tb_mon_dense")
  ) u_tb ();

endmodule

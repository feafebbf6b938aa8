module tb_secded;

  localparam int unsigned WatchdogCycles = 2_000_000;

  logic        clk;
  logic        done_entry;
  logic        done_window;
  int unsigned cycles;

  // schedule entry width
  tb_secded_lane #(
      .DataW (70),
      .CheckW(8)
  ) u_entry (
      .clk_i (clk),
      .done_o(done_entry)
  );

  // guard window width
  tb_secded_lane #(
      .DataW (32),
      .CheckW(7)
  ) u_window (
      .clk_i (clk),
      .done_o(done_window)
  );

  initial begin
    clk = 1'b0;
    cycles = 0;
    forever begin
      #5 clk = ~clk;
      if (clk) begin
        cycles++;
        if (cycles > WatchdogCycles) begin
          $display("FAIL tb_secded: watchdog expired");
          $fatal(1, "tb_secded failed");
        end
      end
    end
  end

  initial begin
    wait (done_entry && done_window);
    $display("PASS tb_secded");
    $finish;
  end

endmodule

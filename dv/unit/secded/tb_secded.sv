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

  // the done flags start random; each lane clears its own at time zero
  initial begin
    #1;
    wait (done_entry && done_window);
    if (u_entry.checks == 0 || u_window.checks == 0) begin
      $display("FAIL tb_secded: a lane finished without checks");
      $fatal(1, "tb_secded failed");
    end
    $display("tb_secded: %0d checks at 70 bits, %0d at 32 bits", u_entry.checks, u_window.checks);
    $display("PASS tb_secded");
    $finish;
  end

endmodule

module tb_ram_macro;

  localparam int unsigned WatchdogCycles = 40_000;
  localparam int unsigned NumChecks = 3;

  logic                        clk;
  int                          trace_fd;
  string                       trace_file;
  logic        [NumChecks-1:0] done;
  int unsigned                 errors     [NumChecks];
  int unsigned                 cycles;

  initial begin
    if (!$value$plusargs("trace=%s", trace_file)) begin
      trace_file = "trace.txt";
    end
    trace_fd = $fopen(trace_file, "w");
    if (trace_fd == 0) begin
      $display("FAIL tb_ram_macro: cannot open %s", trace_file);
      $fatal(1, "tb_ram_macro failed");
    end
  end

  // clock and watchdog
  initial begin
    clk = 1'b0;
    cycles = 0;
    forever begin
      #5 clk = ~clk;
      if (clk) begin
        cycles++;
        if (cycles > WatchdogCycles) begin
          $display("FAIL tb_ram_macro: watchdog expired");
          $fatal(1, "tb_ram_macro failed");
        end
      end
    end
  end

  ram_sp_check #(
      .Depth(2048),
      .Width(39),
      .Name ("sp_2048x39")
  ) u_sp_2048x39 (
      .clk_i     (clk),
      .trace_fd_i(trace_fd),
      .done_o    (done[0]),
      .errors_o  (errors[0])
  );

  ram_sp_check #(
      .Depth(256),
      .Width(64),
      .Salt (2),
      .Name ("sp_256x64")
  ) u_sp_256x64 (
      .clk_i     (clk),
      .trace_fd_i(trace_fd),
      .done_o    (done[1]),
      .errors_o  (errors[1])
  );

  ram_1r1w_check #(
      .Depth(256),
      .Width(64),
      .Name ("1r1w_256x64")
  ) u_1r1w_256x64 (
      .clk_i     (clk),
      .trace_fd_i(trace_fd),
      .done_o    (done[2]),
      .errors_o  (errors[2])
  );

  initial begin
    int unsigned total;
    wait (&done);
    @(posedge clk);
    $fclose(trace_fd);
    total = 0;
    foreach (errors[i]) begin
      total += errors[i];
    end
    if (total != 0) begin
      $display("FAIL tb_ram_macro: %0d mismatches", total);
      $fatal(1, "tb_ram_macro failed");
    end
    $display("PASS tb_ram_macro");
    $finish;
  end

endmodule

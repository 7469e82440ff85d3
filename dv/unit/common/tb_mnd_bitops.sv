// ============================================================================
// tb_mnd_bitops.sv : priority encoder and popcount testbench
// ============================================================================

module tb_mnd_bitops;

  localparam int unsigned WATCHDOG_CYCLES = 20000;
  localparam int unsigned HARNESSES = 5;

  logic                        clk;
  logic        [HARNESSES-1:0] done;
  int unsigned                 errors[HARNESSES];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Sizes
  mnd_bitops_harness #(
      .N(1)
  ) u_n1 (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0])
  );

  mnd_bitops_harness #(
      .N(5)
  ) u_n5 (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1])
  );

  mnd_bitops_harness #(
      .N(8)
  ) u_n8 (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2])
  );

  mnd_bitops_harness #(
      .N(16)
  ) u_n16 (
      .clk   (clk),
      .done  (done[3]),
      .errors(errors[3])
  );

  mnd_bitops_harness #(
      .N(33)
  ) u_n33 (
      .clk   (clk),
      .done  (done[4]),
      .errors(errors[4])
  );

  // Watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: bit operation test still running after %0d cycles", WATCHDOG_CYCLES);
  end

  // Verdict
  initial begin
    int unsigned total;
    wait (&done);
    total = 0;
    foreach (errors[i]) total += errors[i];
    if (total != 0) begin
      $fatal(1, "bit operation test failed with %0d errors", total);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule

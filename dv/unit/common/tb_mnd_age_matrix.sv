// ============================================================================
// tb_mnd_age_matrix.sv : age matrix testbench
// ============================================================================

module tb_mnd_age_matrix;

  localparam int unsigned CYCLES = 20000;
  localparam int unsigned WATCHDOG_CYCLES = 2 * CYCLES;
  localparam int unsigned HARNESSES = 4;

  logic                        clk;
  logic        [HARNESSES-1:0] done;
  int unsigned                 errors[HARNESSES];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Sizes
  mnd_age_matrix_harness #(
      .N     (2),
      .CYCLES(CYCLES)
  ) u_n2 (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0])
  );

  mnd_age_matrix_harness #(
      .N     (3),
      .CYCLES(CYCLES)
  ) u_n3 (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1])
  );

  mnd_age_matrix_harness #(
      .N     (5),
      .CYCLES(CYCLES)
  ) u_n5 (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2])
  );

  mnd_age_matrix_harness #(
      .N     (16),
      .CYCLES(CYCLES)
  ) u_n16 (
      .clk   (clk),
      .done  (done[3]),
      .errors(errors[3])
  );

  // Watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: age matrix test still running after %0d cycles", WATCHDOG_CYCLES);
  end

  // Verdict
  initial begin
    int unsigned total;
    wait (&done);
    total = 0;
    foreach (errors[i]) total += errors[i];
    if (total != 0) begin
      $fatal(1, "age matrix test failed with %0d errors", total);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule

// ============================================================================
// tb_mnd_rr_arb.sv : round-robin arbiter testbench
// ============================================================================

module tb_mnd_rr_arb;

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
  mnd_rr_arb_harness #(
      .N     (2),
      .CYCLES(CYCLES)
  ) u_n2 (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0])
  );

  mnd_rr_arb_harness #(
      .N     (4),
      .CYCLES(CYCLES)
  ) u_n4 (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1])
  );

  mnd_rr_arb_harness #(
      .N     (5),
      .CYCLES(CYCLES)
  ) u_n5 (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2])
  );

  mnd_rr_arb_harness #(
      .N     (8),
      .CYCLES(CYCLES)
  ) u_n8 (
      .clk   (clk),
      .done  (done[3]),
      .errors(errors[3])
  );

  // Watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: arbiter test still running after %0d cycles", WATCHDOG_CYCLES);
  end

  // Verdict
  initial begin
    int unsigned total;
    wait (&done);
    total = 0;
    foreach (errors[i]) total += errors[i];
    if (total != 0) begin
      $fatal(1, "arbiter test failed with %0d errors", total);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule

// ============================================================================
// tb_mnd_fifo.sv : FIFO testbench over several depths
// ============================================================================

module tb_mnd_fifo;

  localparam int unsigned CYCLES = 20000;
  localparam int unsigned WATCHDOG_CYCLES = 2 * CYCLES;
  localparam int unsigned HARNESSES = 6;

  logic                        clk;
  logic        [HARNESSES-1:0] done;
  int unsigned                 errors[HARNESSES];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Depths
  mnd_fifo_harness #(
      .DEPTH (1),
      .WIDTH (8),
      .CYCLES(CYCLES)
  ) u_depth1 (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0])
  );

  mnd_fifo_harness #(
      .DEPTH (2),
      .WIDTH (16),
      .CYCLES(CYCLES)
  ) u_depth2 (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1])
  );

  mnd_fifo_harness #(
      .DEPTH (3),
      .WIDTH (33),
      .CYCLES(CYCLES)
  ) u_depth3 (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2])
  );

  mnd_fifo_harness #(
      .DEPTH (4),
      .WIDTH (1),
      .CYCLES(CYCLES)
  ) u_depth4 (
      .clk   (clk),
      .done  (done[3]),
      .errors(errors[3])
  );

  mnd_fifo_harness #(
      .DEPTH (7),
      .WIDTH (64),
      .CYCLES(CYCLES)
  ) u_depth7 (
      .clk   (clk),
      .done  (done[4]),
      .errors(errors[4])
  );

  mnd_fifo_harness #(
      .DEPTH (16),
      .WIDTH (12),
      .CYCLES(CYCLES)
  ) u_depth16 (
      .clk   (clk),
      .done  (done[5]),
      .errors(errors[5])
  );

  // Watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: FIFO test still running after %0d cycles", WATCHDOG_CYCLES);
  end

  // Verdict
  initial begin
    int unsigned total;
    wait (&done);
    total = 0;
    foreach (errors[i]) total += errors[i];
    if (total != 0) begin
      $fatal(1, "FIFO test failed with %0d errors", total);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule

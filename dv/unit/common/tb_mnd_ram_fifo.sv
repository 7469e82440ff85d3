// ============================================================================
// tb_mnd_ram_fifo.sv : RAM-body FIFO testbench over several depths
// ============================================================================

module tb_mnd_ram_fifo;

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

  // Depths; the last two pass the flop limit of the RAM wrapper
  mnd_fifo_harness #(
      .DEPTH (2),
      .WIDTH (16),
      .CYCLES(CYCLES),
      .RAM   (1'b1)
  ) u_depth2 (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0])
  );

  mnd_fifo_harness #(
      .DEPTH (5),
      .WIDTH (33),
      .CYCLES(CYCLES),
      .RAM   (1'b1)
  ) u_depth5 (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1])
  );

  mnd_fifo_harness #(
      .DEPTH (8),
      .WIDTH (644),
      .CYCLES(CYCLES),
      .RAM   (1'b1)
  ) u_depth8_macro (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2])
  );

  mnd_fifo_harness #(
      .DEPTH (13),
      .WIDTH (400),
      .CYCLES(CYCLES),
      .RAM   (1'b1)
  ) u_depth13_macro (
      .clk   (clk),
      .done  (done[3]),
      .errors(errors[3])
  );

  // Watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: RAM FIFO test still running after %0d cycles", WATCHDOG_CYCLES);
  end

  // Verdict
  initial begin
    int unsigned total;
    wait (&done);
    total = 0;
    foreach (errors[i]) total += errors[i];
    if (total != 0) begin
      $fatal(1, "RAM FIFO test failed with %0d errors", total);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule

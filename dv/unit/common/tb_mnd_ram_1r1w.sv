// ============================================================================
// tb_mnd_ram_1r1w.sv : one-read one-write RAM wrapper testbench
// ============================================================================

module tb_mnd_ram_1r1w;

  localparam int unsigned CYCLES = 20000;
  localparam int unsigned WATCHDOG_CYCLES = 2 * CYCLES;
  localparam int unsigned HARNESSES = 7;

  logic                        clk;
  logic        [HARNESSES-1:0] done;
  int unsigned                 errors[HARNESSES];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Flop size
  mnd_ram_1r1w_harness #(
      .DEPTH       (32),
      .WIDTH       (100),
      .EXPECT_TILES(0),
      .CYCLES      (CYCLES)
  ) u_flop_32x100 (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0])
  );

  // Tag row, full size and layout size
  mnd_ram_1r1w_harness #(
      .DEPTH       (512),
      .WIDTH       (640),
      .EXPECT_TILES(40),
      .CYCLES      (CYCLES)
  ) u_tag_512x640 (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1])
  );

  mnd_ram_1r1w_harness #(
      .DEPTH       (64),
      .WIDTH       (640),
      .EXPECT_TILES(10),
      .CYCLES      (CYCLES)
  ) u_tag_64x640 (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2])
  );

  // State row, layout size
  mnd_ram_1r1w_harness #(
      .DEPTH       (64),
      .WIDTH       (240),
      .EXPECT_TILES(4),
      .CYCLES      (CYCLES)
  ) u_state_64x240 (
      .clk   (clk),
      .done  (done[3]),
      .errors(errors[3])
  );

  // MSHR line buffer
  mnd_ram_1r1w_harness #(
      .DEPTH       (32),
      .WIDTH       (576),
      .EXPECT_TILES(9),
      .CYCLES      (CYCLES)
  ) u_line_32x576 (
      .clk   (clk),
      .done  (done[4]),
      .errors(errors[4])
  );

  // Reorder buffer
  mnd_ram_1r1w_harness #(
      .DEPTH       (128),
      .WIDTH       (258),
      .EXPECT_TILES(5),
      .CYCLES      (CYCLES)
  ) u_rob_128x258 (
      .clk   (clk),
      .done  (done[5]),
      .errors(errors[5])
  );

  // Partial last row and column
  mnd_ram_1r1w_harness #(
      .DEPTH       (100),
      .WIDTH       (70),
      .EXPECT_TILES(8),
      .CYCLES      (CYCLES)
  ) u_odd_100x70 (
      .clk   (clk),
      .done  (done[6]),
      .errors(errors[6])
  );

  // Watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: RAM test still running after %0d cycles", WATCHDOG_CYCLES);
  end

  // Verdict
  initial begin
    int unsigned total;
    wait (&done);
    total = 0;
    foreach (errors[i]) total += errors[i];
    if (total != 0) begin
      $fatal(1, "RAM test failed with %0d errors", total);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule

// ============================================================================
// tb_mnd_ram_1rw.sv : single-port RAM wrapper testbench
// ============================================================================

module tb_mnd_ram_1rw;

  localparam int unsigned CYCLES = 20000;
  localparam int unsigned WATCHDOG_CYCLES = 2 * CYCLES;
  localparam int unsigned HARNESSES = 5;

  logic                        clk;
  logic        [HARNESSES-1:0] done;
  int unsigned                 errors[HARNESSES];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Flop sizes
  mnd_ram_1rw_harness #(
      .DEPTH       (64),
      .WIDTH       (64),
      .EXPECT_TILES(0),
      .CYCLES      (CYCLES)
  ) u_flop_64x64 (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0])
  );

  mnd_ram_1rw_harness #(
      .DEPTH       (13),
      .WIDTH       (9),
      .EXPECT_TILES(0),
      .CYCLES      (CYCLES)
  ) u_flop_13x9 (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1])
  );

  // Data bank, full size and layout size
  mnd_ram_1rw_harness #(
      .DEPTH       (4096),
      .WIDTH       (288),
      .EXPECT_TILES(16),
      .CYCLES      (CYCLES)
  ) u_bank_4096x288 (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2])
  );

  mnd_ram_1rw_harness #(
      .DEPTH       (512),
      .WIDTH       (288),
      .EXPECT_TILES(4),
      .CYCLES      (CYCLES)
  ) u_bank_512x288 (
      .clk   (clk),
      .done  (done[3]),
      .errors(errors[3])
  );

  // Partial last row and column
  mnd_ram_1rw_harness #(
      .DEPTH       (300),
      .WIDTH       (50),
      .EXPECT_TILES(3),
      .CYCLES      (CYCLES)
  ) u_odd_300x50 (
      .clk   (clk),
      .done  (done[4]),
      .errors(errors[4])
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

// ============================================================================
// tb_mnd_secded.sv : SECDED encoder and decoder testbench
// ============================================================================

module tb_mnd_secded;

  localparam int unsigned PATTERNS = 6;
  localparam int unsigned WATCHDOG_CYCLES = 40000;
  localparam int unsigned HARNESSES = 4;

  logic                        clk;
  logic        [HARNESSES-1:0] done;
  int unsigned                 errors[HARNESSES];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Widths: data word, tag entry, state entry, and one odd size
  mnd_secded_harness #(
      .DATA_W  (64),
      .PATTERNS(PATTERNS)
  ) u_data64 (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0])
  );

  mnd_secded_harness #(
      .DATA_W  (33),
      .PATTERNS(PATTERNS)
  ) u_data33 (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1])
  );

  mnd_secded_harness #(
      .DATA_W  (10),
      .PATTERNS(PATTERNS)
  ) u_data10 (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2])
  );

  mnd_secded_harness #(
      .DATA_W  (11),
      .PATTERNS(PATTERNS)
  ) u_data11 (
      .clk   (clk),
      .done  (done[3]),
      .errors(errors[3])
  );

  // Code sizes
  initial begin
    if (mnd_secded_pkg::check_width(
            64
        ) != 8 || mnd_secded_pkg::check_width(
            33
        ) != 7 || mnd_secded_pkg::check_width(
            10
        ) != 5) begin
      $fatal(1, "check widths %0d %0d %0d, expected 8 7 5", mnd_secded_pkg::check_width(64),
             mnd_secded_pkg::check_width(33), mnd_secded_pkg::check_width(10));
    end
  end

  // Watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: SECDED test still running after %0d cycles", WATCHDOG_CYCLES);
  end

  // Verdict
  initial begin
    int unsigned total;
    wait (&done);
    total = 0;
    foreach (errors[i]) total += errors[i];
    if (total != 0) begin
      $fatal(1, "SECDED test failed with %0d errors", total);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule

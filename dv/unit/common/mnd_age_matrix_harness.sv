// ============================================================================
// mnd_age_matrix_harness.sv : oldest-first pick against allocation stamps
// ============================================================================

module mnd_age_matrix_harness #(
    parameter int unsigned N      = 8,
    parameter int unsigned CYCLES = 20000
) (
    input  logic        clk,
    output logic        done,
    output int unsigned errors
);

  logic         rst_n;
  logic [N-1:0] alloc;
  logic [N-1:0] eligible;
  logic [N-1:0] oldest;

  mnd_age_matrix #(
      .N(N)
  ) dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .alloc   (alloc),
      .eligible(eligible),
      .oldest  (oldest)
  );

  // ==========================================================================
  // Reference
  // ==========================================================================
  // Every allocation takes the next stamp, lower index first within a cycle.
  // Out of reset the entries are ordered by index.
  longint unsigned stamp       [N];
  longint unsigned next_stamp;
  int unsigned     picks;
  int unsigned     multi_alloc;

  task automatic reset_order();
    for (int unsigned i = 0; i < N; i++) stamp[i] = longint'(i);
    next_stamp = longint'(N);
  endtask

  function automatic logic [N-1:0] expected_oldest();
    int best;
    best = -1;
    for (int unsigned i = 0; i < N; i++) begin
      if (eligible[i] && (best < 0 || stamp[i] < stamp[best])) best = int'(i);
    end
    return (best < 0) ? '0 : (N'(1) << best);
  endfunction

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  initial begin
    int unsigned alloc_rate;
    int unsigned eligible_rate;
    logic [N-1:0] expected;

    errors        = 0;
    done          = 1'b0;
    picks         = 0;
    multi_alloc   = 0;
    rst_n         = 1'b0;
    alloc         = '0;
    eligible      = '0;
    alloc_rate    = 10;
    eligible_rate = 50;
    reset_order();

    // Instances start from one seed, so each mixes in its own parameters.
    process::self().srandom($urandom ^ (N << 8));

    repeat (3) @(posedge clk);
    rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      if (cycle % 300 == 0) begin
        alloc_rate    = $urandom_range(0, 40);
        eligible_rate = 5 * $urandom_range(1, 20);
      end

      for (int unsigned i = 0; i < N; i++) begin
        alloc[i]    = ($urandom_range(0, 99) < alloc_rate);
        eligible[i] = ($urandom_range(0, 99) < eligible_rate);
      end
      rst_n = ($urandom_range(0, 1999) != 0);

      // Pick from the order held before this edge
      #1;
      expected = expected_oldest();
      if (oldest !== expected) begin
        errors++;
        $error("N %0d: eligible %b oldest %b, expected %b", N, eligible, oldest, expected);
      end
      if (expected != '0) picks++;

      // Model update at the edge
      @(posedge clk);
      if (!rst_n) begin
        reset_order();
      end else begin
        if ($countones(alloc) > 1) multi_alloc++;
        for (int unsigned i = 0; i < N; i++) begin
          if (alloc[i]) stamp[i] = next_stamp++;
        end
      end
    end

    if (picks < CYCLES / 4 || (N > 1 && multi_alloc == 0)) begin
      errors++;
      $error("N %0d: weak stimulus, %0d picks, %0d multiple allocations", N, picks, multi_alloc);
    end
    $display("age_matrix N %0d: %0d picks, %0d multiple allocations, errors %0d", N, picks,
             multi_alloc, errors);
    done = 1'b1;
  end

endmodule

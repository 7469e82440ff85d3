// ============================================================================
// mnd_rr_arb_harness.sv : round-robin order and fairness checks
// ============================================================================

module mnd_rr_arb_harness #(
    parameter int unsigned N      = 4,
    parameter int unsigned CYCLES = 20000
) (
    input  logic        clk,
    output logic        done,
    output int unsigned errors
);

  localparam int unsigned INDEX_W = (N > 1) ? $clog2(N) : 1;

  logic               rst_n;
  logic [      N-1:0] req;
  logic               advance;
  logic [      N-1:0] grant;
  logic [INDEX_W-1:0] grant_index;
  logic               any;

  mnd_rr_arb #(
      .N(N)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (req),
      .advance    (advance),
      .grant      (grant),
      .grant_index(grant_index),
      .any        (any)
  );

  // ==========================================================================
  // Reference
  // ==========================================================================
  // The requester after the last accepted grant goes first, wrapping around.
  int unsigned last_winner;
  int unsigned waited      [N];
  int unsigned worst_wait;
  int unsigned grants;

  function automatic int expected_winner();
    for (int unsigned step = 1; step <= N; step++) begin
      int unsigned candidate;
      candidate = (last_winner + step) % N;
      if (req[candidate]) return int'(candidate);
    end
    return -1;
  endfunction

  task automatic check_outputs();
    int winner;
    winner = expected_winner();
    if (any !== (winner >= 0)) begin
      errors++;
      $error("N %0d: any %b with req %b", N, any, req);
    end
    if (winner >= 0) begin
      if (grant !== (N'(1) << winner) || grant_index !== INDEX_W'(winner)) begin
        errors++;
        $error("N %0d: req %b grant %b index %0d, expected %0d", N, req, grant, grant_index,
               winner);
      end
    end else if (grant !== '0) begin
      errors++;
      $error("N %0d: grant %b without requests", N, grant);
    end
  endtask

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  // A requester keeps its request up until it is granted, except for rare
  // withdrawals. Fairness is counted in accepted grants to other requesters.
  initial begin
    int unsigned raise_rate;
    int          winner;
    int          served;

    errors      = 0;
    done        = 1'b0;
    worst_wait  = 0;
    grants      = 0;
    rst_n       = 1'b0;
    req         = '0;
    advance     = 1'b0;
    last_winner = N - 1;
    raise_rate  = 50;
    served      = -1;
    foreach (waited[i]) waited[i] = 0;

    // Instances start from one seed, so each mixes in its own parameters.
    process::self().srandom($urandom ^ (N << 8));

    repeat (3) @(posedge clk);
    rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      if (cycle % 500 == 0) begin
        raise_rate = 10 * $urandom_range(1, 10);
      end

      // Requests: served ones may go again, the rest hold or rarely withdraw
      for (int unsigned i = 0; i < N; i++) begin
        if (i == served) begin
          req[i] = ($urandom_range(0, 3) == 0);
        end else if (!req[i]) begin
          req[i] = ($urandom_range(0, 99) < raise_rate);
          waited[i] = 0;
        end else if ($urandom_range(0, 199) == 0) begin
          req[i] = 1'b0;
          waited[i] = 0;
        end
      end
      advance = ($urandom_range(0, 99) < 70);
      rst_n   = ($urandom_range(0, 999) != 0);

      #1;
      check_outputs();

      // Model update at the edge
      @(posedge clk);
      winner = expected_winner();
      served = -1;
      if (!rst_n) begin
        last_winner = N - 1;
        foreach (waited[i]) waited[i] = 0;
      end else if (advance && winner >= 0) begin
        grants++;
        for (int unsigned i = 0; i < N; i++) begin
          if (req[i] && i != winner) begin
            waited[i]++;
            if (waited[i] > worst_wait) worst_wait = waited[i];
            if (waited[i] >= N) begin
              errors++;
              $error("N %0d: requester %0d passed over %0d times", N, i, waited[i]);
            end
          end
        end
        last_winner = winner;
        waited[winner] = 0;
        served = winner;
      end
    end

    if (grants < CYCLES / 4 || worst_wait != N - 1) begin
      errors++;
      $error("N %0d: weak stimulus, %0d grants, worst wait %0d", N, grants, worst_wait);
    end
    $display("rr_arb N %0d: %0d grants, worst wait %0d grants, errors %0d", N, grants, worst_wait,
             errors);
    done = 1'b1;
  end

endmodule

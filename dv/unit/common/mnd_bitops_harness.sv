// ============================================================================
// mnd_bitops_harness.sv : priority encoder, index and popcount checks
// ============================================================================

module mnd_bitops_harness #(
    parameter int unsigned N       = 16,
    parameter int unsigned VECTORS = 4000
) (
    input  logic        clk,
    output logic        done,
    output int unsigned errors
);

  localparam int unsigned INDEX_W = (N > 1) ? $clog2(N) : 1;
  localparam int unsigned COUNT_W = $clog2(N + 1);

  logic [      N-1:0] bits;
  logic [      N-1:0] onehot;
  logic [INDEX_W-1:0] index;
  logic               valid;
  logic [INDEX_W-1:0] decoded;
  logic [COUNT_W-1:0] count;

  mnd_prio_enc #(
      .N(N)
  ) dut_prio (
      .bits  (bits),
      .onehot(onehot),
      .index (index),
      .valid (valid)
  );

  mnd_onehot_to_bin #(
      .N(N)
  ) dut_index (
      .onehot(onehot),
      .index (decoded)
  );

  mnd_popcount #(
      .N(N)
  ) dut_count (
      .bits (bits),
      .count(count)
  );

  // ==========================================================================
  // Reference
  // ==========================================================================
  task automatic check_vector();
    int lowest;
    int ones;
    lowest = -1;
    ones   = 0;
    for (int i = N - 1; i >= 0; i--) begin
      if (bits[i]) begin
        lowest = i;
        ones++;
      end
    end
    if (valid !== (lowest >= 0)) begin
      errors++;
      $error("N %0d: bits %b valid %b", N, bits, valid);
    end
    if (lowest >= 0 && (onehot !== (N'(1) << lowest) || index !== INDEX_W'(lowest) ||
                        decoded !== INDEX_W'(lowest))) begin
      errors++;
      $error("N %0d: bits %b onehot %b index %0d decoded %0d, expected bit %0d", N, bits, onehot,
             index, decoded, lowest);
    end
    if (lowest < 0 && onehot !== '0) begin
      errors++;
      $error("N %0d: onehot %b for an empty vector", N, onehot);
    end
    if (count !== COUNT_W'(ones)) begin
      errors++;
      $error("N %0d: bits %b count %0d, expected %0d", N, bits, count, ones);
    end
  endtask

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  // Every vector when N is small, otherwise single bits, all ones and random
  // vectors of varied density.
  initial begin
    errors = 0;
    done   = 1'b0;
    bits   = '0;

    // Instances start from one seed, so each mixes in its own parameters.
    process::self().srandom($urandom ^ N);

    if (N <= 10) begin
      for (longint unsigned value = 0; value < (64'd1 << N); value++) begin
        @(negedge clk);
        bits = N'(value);
        #1;
        check_vector();
      end
    end else begin
      for (int unsigned position = 0; position < N; position++) begin
        @(negedge clk);
        bits = N'(1) << position;
        #1;
        check_vector();
      end
      @(negedge clk);
      bits = '1;
      #1;
      check_vector();
      for (int unsigned vector = 0; vector < VECTORS; vector++) begin
        int unsigned density;
        density = $urandom_range(1, 99);
        @(negedge clk);
        for (int unsigned i = 0; i < N; i++) bits[i] = ($urandom_range(0, 99) < density);
        #1;
        check_vector();
      end
    end

    $display("bitops N %0d: errors %0d", N, errors);
    done = 1'b1;
  end

endmodule

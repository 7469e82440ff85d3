// ============================================================================
// mnd_age_matrix.sv : age matrix for oldest-first selection
// ============================================================================

module mnd_age_matrix #(
    parameter int unsigned N = 8
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [N-1:0] alloc,
    input  logic [N-1:0] eligible,
    output logic [N-1:0] oldest
);

  // ==========================================================================
  // Order matrix
  // ==========================================================================
  // One flop per pair i < j holds "i is older than j"; the lower triangle is
  // its complement. Entries allocated in the same cycle are ordered by index.
  logic [N-1:0] older_than[N];

  for (genvar i = 0; i < N; i++) begin : g_row

    assign older_than[i][i] = 1'b0;

    for (genvar j = i + 1; j < N; j++) begin : g_col
      logic i_before_j_q;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          i_before_j_q <= 1'b1;
        end else if (alloc[i] || alloc[j]) begin
          i_before_j_q <= alloc[j];
        end
      end

      assign older_than[i][j] = i_before_j_q;
      assign older_than[j][i] = ~i_before_j_q;
    end

  end

  // ==========================================================================
  // Oldest eligible
  // ==========================================================================
  // older_than[j][i] set means entry j blocks entry i.
  for (genvar i = 0; i < N; i++) begin : g_pick
    logic [N-1:0] blocker;

    for (genvar j = 0; j < N; j++) begin : g_blocker
      assign blocker[j] = eligible[j] & older_than[j][i];
    end

    assign oldest[i] = eligible[i] & ~|blocker;
  end

endmodule

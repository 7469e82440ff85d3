// ============================================================================
// mnd_prio_enc.sv : lowest-set-bit priority encoder
// ============================================================================

module mnd_prio_enc #(
    parameter  int unsigned N       = 8,
    localparam int unsigned INDEX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic [      N-1:0] bits,
    output logic [      N-1:0] onehot,
    output logic [INDEX_W-1:0] index,
    output logic               valid
);

  // Lowest set bit wins
  assign onehot[0] = bits[0];

  for (genvar i = 1; i < N; i++) begin : g_bit
    assign onehot[i] = bits[i] & ~|bits[i-1:0];
  end

  assign valid = |bits;

  mnd_onehot_to_bin #(
      .N(N)
  ) u_index (
      .onehot(onehot),
      .index (index)
  );

endmodule

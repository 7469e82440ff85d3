// ============================================================================
// mnd_onehot_to_bin.sv : one-hot to binary index
// ============================================================================

module mnd_onehot_to_bin #(
    parameter  int unsigned N       = 8,
    localparam int unsigned INDEX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic [      N-1:0] onehot,
    output logic [INDEX_W-1:0] index
);

  // OR of the set bit's index
  always_comb begin
    index = '0;
    for (int i = 0; i < N; i++) begin
      index = index | ({INDEX_W{onehot[i]}} & INDEX_W'(i));
    end
  end

endmodule

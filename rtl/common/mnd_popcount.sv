// ============================================================================
// mnd_popcount.sv : population count as a balanced adder tree
// ============================================================================

module mnd_popcount #(
    parameter  int unsigned N       = 16,
    localparam int unsigned COUNT_W = $clog2(N + 1)
) (
    input  logic [      N-1:0] bits,
    output logic [COUNT_W-1:0] count
);

  localparam int unsigned LEAVES = 1 << $clog2(N);

  // Heap-ordered tree: node k sums nodes 2k+1 and 2k+2
  logic [COUNT_W-1:0] node[2*LEAVES-1];

  // Leaves
  for (genvar leaf = 0; leaf < LEAVES; leaf++) begin : g_leaf
    if (leaf < N) begin : g_used
      assign node[LEAVES-1+leaf] = COUNT_W'(bits[leaf]);
    end else begin : g_pad
      assign node[LEAVES-1+leaf] = '0;
    end
  end

  // Inner sums
  for (genvar inner = 0; inner < LEAVES - 1; inner++) begin : g_inner
    assign node[inner] = node[2*inner+1] + node[2*inner+2];
  end

  assign count = node[0];

endmodule

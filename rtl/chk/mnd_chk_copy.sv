// ============================================================================
// mnd_chk_copy.sv : rule of a register kept as a copy of another
// ============================================================================

module mnd_chk_copy #(
    parameter int unsigned N        = 1,
    // The copy holds the complement of the original
    parameter bit          INVERTED = 1'b0
) (
    input logic         clk,
    input logic         rst_n,
    input logic [N-1:0] original,
    input logic [N-1:0] copy
);

  // Reset alone, so that a wrong reset value is caught at the first edge out
  // of reset
  logic reset;

  mnd_chk_reset_window #(
      .EDGES_AFTER(0)
  ) u_reset_window (
      .clk  (clk),
      .rst_n(rst_n),
      .reset(reset)
  );

  a_copy_equal :
  assert property (@(posedge clk) disable iff (reset) copy == (INVERTED ? ~original : original))
  else $error("copy %b of register %b (inverted %0d)", copy, original, INVERTED);

endmodule

// ============================================================================
// mnd_chk_reset_window.sv : checker reset and the two edges after it
// ============================================================================

module mnd_chk_reset_window (
    input  logic clk,
    input  logic rst_n,
    output logic reset
);

  // An unknown reset counts as asserted, because the reset stages start
  // unknown in a four-state run. The two edges after a reset are left out
  // too, so that no property compares the reset state with values from
  // before a one-cycle reset, whether the simulator reads the disable
  // condition before or after the register updates of an edge.
  logic [1:0] reset_q;

  always_ff @(posedge clk) begin
    reset_q <= {reset_q[0], rst_n !== 1'b1};
  end

  assign reset = (rst_n !== 1'b1) | (|reset_q);

endmodule

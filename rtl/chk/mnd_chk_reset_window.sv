// ============================================================================
// mnd_chk_reset_window.sv : checker reset and the edges after it
// ============================================================================

module mnd_chk_reset_window #(
    parameter int unsigned EDGES_AFTER = 2
) (
    input  logic clk,
    input  logic rst_n,
    output logic reset
);

  // ==========================================================================
  // First reset seen
  // ==========================================================================
  // The flags start at zero by their declarations, which is the one place a
  // checker relies on an initial value. A random start state can hold the
  // reset stages high for the first edges, and no register of that state
  // tells whether a reset has arrived, so every rule is held off until one
  // has. The second flag also leaves out the edge that first samples the
  // reset low, because its sampled values are still the start state when the
  // disable condition is read after the register updates. Both flags stay
  // set after the first reset, so later resets see the window alone.
  logic seen_q = 1'b0;
  logic settled_q = 1'b0;
  logic in_reset;

  always_ff @(posedge clk) begin
    if (rst_n === 1'b0) begin
      seen_q <= 1'b1;
    end
    settled_q <= seen_q;
  end

  // An unknown reset counts as asserted, because the reset stages start
  // unknown in a four-state run
  assign in_reset = (rst_n !== 1'b1) | ~settled_q;

  // ==========================================================================
  // Edges after reset
  // ==========================================================================
  // The default leaves out the two edges after a reset, so that no property
  // compares the reset state with values from before a one-cycle reset,
  // whether the simulator reads the disable condition before or after the
  // register updates of an edge. Rules on one cycle's values take zero, so
  // that a wrong reset value is caught at the first edge out of reset.
  if (EDGES_AFTER == 0) begin : g_level
    assign reset = in_reset;
  end else begin : g_edges
    logic [EDGES_AFTER-1:0] reset_q;

    always_ff @(posedge clk) begin
      reset_q <= EDGES_AFTER'({reset_q, rst_n !== 1'b1});
    end

    assign reset = in_reset | (|reset_q);
  end

  // A run that never reset this checker has checked none of its rules, so it
  // fails rather than pass on silence
  final begin
    if (!settled_q) begin
      $error("%m saw no reset, so its rules never ran");
    end
  end

endmodule

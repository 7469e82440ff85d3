// ============================================================================
// mnd_chk_reset_seen.sv : checker reset until a first reset is seen
// ============================================================================

module mnd_chk_reset_seen (
    input  logic clk,
    input  logic rst_n,
    output logic reset
);

  // The flags start at zero by their declarations, which is the one place a
  // checker relies on an initial value. A random start state can hold the
  // reset stages high for the first edges, and no register of that state
  // tells whether a reset has arrived. The second flag also leaves out the
  // edge that first samples the reset low, because its sampled values are
  // still the start state when the disable condition is read after the
  // register updates.
  logic seen_q = 1'b0;
  logic settled_q = 1'b0;

  always_ff @(posedge clk) begin
    if (rst_n === 1'b0) begin
      seen_q <= 1'b1;
    end
    settled_q <= seen_q;
  end

  assign reset = (rst_n !== 1'b1) | ~settled_q;

endmodule

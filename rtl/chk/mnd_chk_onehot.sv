// ============================================================================
// mnd_chk_onehot.sv : one-hot vector rule
// ============================================================================

module mnd_chk_onehot #(
    parameter int unsigned N          = 4,
    parameter bit          ALLOW_ZERO = 1'b0
) (
    input logic         clk,
    input logic         rst_n,
    input logic         valid,
    input logic [N-1:0] bits
);

  // An unknown reset counts as asserted, because the reset stages start
  // unknown in a four-state run. The two edges after a reset are left out
  // too, so that no property compares the reset state with values from
  // before a one-cycle reset, whether the simulator reads the disable
  // condition before or after the register updates of an edge.
  logic       reset;
  logic [1:0] reset_q;

  always_ff @(posedge clk) begin
    reset_q <= {reset_q[0], rst_n !== 1'b1};
  end

  assign reset = (rst_n !== 1'b1) | (|reset_q);

  a_bits_known :
  assert property (@(posedge clk) disable iff (reset) valid |-> !$isunknown(bits))
  else $error("vector is unknown");

  if (ALLOW_ZERO) begin : g_onehot0
    a_onehot0 :
    assert property (@(posedge clk) disable iff (reset) valid |-> $onehot0(bits))
    else $error("vector %b has more than one bit set", bits);
  end else begin : g_onehot
    a_onehot :
    assert property (@(posedge clk) disable iff (reset) valid |-> $onehot(bits))
    else $error("vector %b is not one-hot", bits);
  end

endmodule

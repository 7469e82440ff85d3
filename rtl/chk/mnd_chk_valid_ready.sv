// ============================================================================
// mnd_chk_valid_ready.sv : valid/ready handshake rules
// ============================================================================

module mnd_chk_valid_ready #(
    parameter int unsigned WIDTH = 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic             valid,
    input logic             ready,
    input logic [WIDTH-1:0] payload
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

  // Valid known out of reset
  a_valid_known :
  assert property (@(posedge clk) disable iff (reset) !$isunknown(valid))
  else $error("valid is unknown");

  // Ready known while offered
  a_ready_known :
  assert property (@(posedge clk) disable iff (reset) valid |-> !$isunknown(ready))
  else $error("ready is unknown while valid is asserted");

  // Offer held until taken
  a_valid_held :
  assert property (@(posedge clk) disable iff (reset) valid && !ready |=> valid)
  else $error("valid dropped before ready");

  // Payload stable while stalled
  a_payload_stable :
  assert property (@(posedge clk) disable iff (reset) valid && !ready |=> $stable(payload))
  else $error("payload changed while valid and not ready");

endmodule

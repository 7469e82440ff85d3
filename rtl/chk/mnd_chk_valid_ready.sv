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

  // Reset and the two edges after it
  logic reset;

  mnd_chk_reset_window u_reset_window (
      .clk  (clk),
      .rst_n(rst_n),
      .reset(reset)
  );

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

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

  // Reset and the two edges after it
  logic reset;

  mnd_chk_reset_window u_reset_window (
      .clk  (clk),
      .rst_n(rst_n),
      .reset(reset)
  );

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

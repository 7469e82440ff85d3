// ============================================================================
// mnd_rr_arb.sv : round-robin arbiter with explicit advance
// ============================================================================

module mnd_rr_arb #(
    parameter  int unsigned N       = 4,
    localparam int unsigned INDEX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic [      N-1:0] req,
    input  logic               advance,
    output logic [      N-1:0] grant,
    output logic [INDEX_W-1:0] grant_index,
    output logic               any
);

  // ==========================================================================
  // Pointer
  // ==========================================================================
  // upper_mask_q marks the requesters ranked ahead of the rest: every index
  // above the last accepted grant.
  logic [N-1:0] upper_mask_q;
  logic [N-1:0] above_grant;

  // Formed from the grant index, because an OR over every lower grant bit
  // builds a chain as long as the arbiter is wide.
  for (genvar i = 0; i < N; i++) begin : g_above
    assign above_grant[i] = (int'(grant_index) < i);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      upper_mask_q <= '1;
    end else if (advance && any) begin
      upper_mask_q <= above_grant;
    end
  end

  // ==========================================================================
  // Two-pass pick
  // ==========================================================================
  logic [      N-1:0] upper_onehot;
  logic [INDEX_W-1:0] upper_index;
  logic               upper_valid;
  logic [      N-1:0] base_onehot;
  logic [INDEX_W-1:0] base_index;

  mnd_prio_enc #(
      .N(N)
  ) u_upper (
      .bits  (req & upper_mask_q),
      .onehot(upper_onehot),
      .index (upper_index),
      .valid (upper_valid)
  );

  mnd_prio_enc #(
      .N(N)
  ) u_base (
      .bits  (req),
      .onehot(base_onehot),
      .index (base_index),
      .valid (any)
  );

  assign grant       = upper_valid ? upper_onehot : base_onehot;
  assign grant_index = upper_valid ? upper_index : base_index;

endmodule

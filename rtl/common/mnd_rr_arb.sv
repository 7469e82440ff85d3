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
  // Two-pass pick
  // ==========================================================================
  // upper_mask marks the requesters ranked ahead of the rest: every index
  // above the last accepted grant. With no grant yet the mask is empty, and
  // the base pick then gives the same grant as a full mask would.
  logic [      N-1:0] upper_mask;
  logic [      N-1:0] upper_bits;
  logic [      N-1:0] upper_onehot;
  logic [INDEX_W-1:0] upper_index;
  logic               upper_valid;
  logic [      N-1:0] base_onehot;
  logic [INDEX_W-1:0] base_index;

  assign upper_bits = req & upper_mask;

  mnd_prio_enc #(
      .N(N)
  ) u_upper (
      .bits  (upper_bits),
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

  // ==========================================================================
  // Pointer
  // ==========================================================================
  // The mask itself is registered. Below a one-hot grant lie exactly the
  // bits below the lowest request it was picked from, so the next mask is
  // that request vector's prefix OR, built beside the pick rather than from
  // the grant. This keeps a prefix tree off the path from the register
  // through the pick. The prefix is a tree of log2(N) steps, because written
  // bit by bit it becomes a chain as long as the arbiter is wide. The lowest
  // bit has nothing below it, so it is not kept.
  if (N == 1) begin : g_single
    logic unused_advance;

    assign upper_mask     = 1'b0;
    assign unused_advance = advance;
  end else begin : g_prefix
    localparam int unsigned STEPS = $clog2(N);

    logic [N-1:1] upper_mask_q;
    logic [N-1:1] grant_lower;

    for (genvar step = 0; step <= STEPS; step++) begin : g_step
      logic [N-1:1] upper_reach;
      logic [N-1:1] base_reach;

      if (step == 0) begin : g_first
        assign upper_reach = upper_bits[N-2:0];
        assign base_reach  = req[N-2:0];
      end else begin : g_next
        localparam int unsigned SPAN = 1 << (step - 1);

        for (genvar i = 1; i < N; i++) begin : g_bit
          if (i > SPAN) begin : g_join
            assign upper_reach[i] = g_step[step-1].upper_reach[i] |
                g_step[step-1].upper_reach[i-SPAN];
            assign base_reach[i] = g_step[step-1].base_reach[i] | g_step[step-1].base_reach[i-SPAN];
          end else begin : g_keep
            assign upper_reach[i] = g_step[step-1].upper_reach[i];
            assign base_reach[i]  = g_step[step-1].base_reach[i];
          end
        end
      end
    end

    assign grant_lower = upper_valid ? g_step[STEPS].upper_reach : g_step[STEPS].base_reach;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        upper_mask_q <= '0;
      end else if (advance && any) begin
        upper_mask_q <= grant_lower;
      end
    end

    assign upper_mask = {upper_mask_q, 1'b0};
  end

endmodule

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
  // upper_mask marks the requesters ranked ahead of the rest: every index
  // above the last accepted grant. The grant itself is registered and the
  // mask is built from it in the next cycle, which keeps the prefix tree off
  // the path from the requests to the register. With no grant yet the mask is
  // empty, and the base pick then gives the same grant as a full mask would.
  logic [N-1:0] upper_mask;

  // The OR of every lower grant bit is built as a prefix tree of log2(N)
  // steps, because written bit by bit it becomes a chain as long as the
  // arbiter is wide. The top grant bit has nothing above it, so it is not
  // kept.
  if (N == 1) begin : g_single
    logic unused_advance;

    assign upper_mask     = 1'b0;
    assign unused_advance = advance;
  end else begin : g_prefix
    localparam int unsigned PREFIX_W = N - 1;
    localparam int unsigned STEPS = (PREFIX_W > 1) ? $clog2(PREFIX_W) : 0;

    logic [PREFIX_W-1:0] last_grant_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        last_grant_q <= '0;
      end else if (advance && any) begin
        last_grant_q <= grant[PREFIX_W-1:0];
      end
    end

    for (genvar step = 0; step <= STEPS; step++) begin : g_step
      logic [PREFIX_W-1:0] reach;

      if (step == 0) begin : g_first
        assign reach = last_grant_q[PREFIX_W-1:0];
      end else begin : g_next
        localparam int unsigned SPAN = 1 << (step - 1);

        for (genvar i = 0; i < PREFIX_W; i++) begin : g_bit
          if (i >= SPAN) begin : g_join
            assign reach[i] = g_step[step-1].reach[i] | g_step[step-1].reach[i-SPAN];
          end else begin : g_keep
            assign reach[i] = g_step[step-1].reach[i];
          end
        end
      end
    end

    assign upper_mask = {g_step[STEPS].reach, 1'b0};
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
      .bits  (req & upper_mask),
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

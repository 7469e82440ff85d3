// ============================================================================
// mnd_prio_enc.sv : lowest-set-bit priority encoder
// ============================================================================

module mnd_prio_enc #(
    parameter  int unsigned N       = 8,
    localparam int unsigned INDEX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic [      N-1:0] bits,
    output logic [      N-1:0] onehot,
    output logic [INDEX_W-1:0] index,
    output logic               valid
);

  // Lowest set bit wins. The OR of every lower bit is built as a prefix tree
  // of log2(N) steps, because written bit by bit it is shared into a chain as
  // long as the encoder is wide.
  logic [N-1:0] below;

  if (N == 1) begin : g_single
    assign below = 1'b0;
  end else begin : g_prefix
    localparam int unsigned STEPS = $clog2(N);

    for (genvar step = 0; step <= STEPS; step++) begin : g_step
      logic [N-1:0] reach;

      if (step == 0) begin : g_first
        assign reach = {bits[N-2:0], 1'b0};
      end else begin : g_next
        localparam int unsigned SPAN = 1 << (step - 1);

        for (genvar i = 0; i < N; i++) begin : g_bit
          if (i >= SPAN) begin : g_join
            assign reach[i] = g_step[step-1].reach[i] | g_step[step-1].reach[i-SPAN];
          end else begin : g_keep
            assign reach[i] = g_step[step-1].reach[i];
          end
        end
      end
    end

    assign below = g_step[STEPS].reach;
  end

  assign onehot = bits & ~below;

  assign valid  = |bits;

  mnd_onehot_to_bin #(
      .N(N)
  ) u_index (
      .onehot(onehot),
      .index (index)
  );

endmodule

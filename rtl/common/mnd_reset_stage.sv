// ============================================================================
// mnd_reset_stage.sv : registered copies of the synchronous reset
// ============================================================================

module mnd_reset_stage #(
    parameter int unsigned COPIES = 1
) (
    input  logic              clk,
    input  logic              rst_in_n,
    output logic [COPIES-1:0] rst_n
);

  // The copies are equal registers, so keep tells synthesis not to join them
  // back into one net that drives every load.
  (* keep *)
  logic [COPIES-1:0] stage_n_q;

  always_ff @(posedge clk) begin
    stage_n_q <= {COPIES{rst_in_n}};
  end

  assign rst_n = stage_n_q;

endmodule

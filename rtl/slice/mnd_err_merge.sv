// ============================================================================
// mnd_err_merge.sv : slice error events merged for counting and logging
// ============================================================================

module mnd_err_merge
  import mnd_pkg::*;
#(
    parameter int unsigned SOURCES = ERR_SOURCES
) (
    input logic clk,
    input logic rst_n,

    input mnd_err_evt_t [SOURCES-1:0] err_in,

    // Lowest source with an event, for the error log
    output mnd_err_evt_t err,
    // Every event of the cycle, counted by partition and marked by kind
    output mnd_err_sum_t sum
);

  localparam int unsigned SOURCE_W = (SOURCES > 1) ? $clog2(SOURCES) : 1;

  if (SOURCES >= (1 << ERR_COUNT_W)) begin : g_bad_sources
    $error("error sources exceed the per-slice count width");
  end

  // ==========================================================================
  // First event
  // ==========================================================================
  logic [ SOURCES-1:0] valid;
  logic [ SOURCES-1:0] first_onehot;
  logic [SOURCE_W-1:0] first_index;
  logic                any;

  for (genvar source = 0; source < SOURCES; source++) begin : g_valid
    assign valid[source] = err_in[source].valid;
  end

  mnd_prio_enc #(
      .N(SOURCES)
  ) u_first (
      .bits  (valid),
      .onehot(first_onehot),
      .index (first_index),
      .valid (any)
  );

  // ==========================================================================
  // Counts and kinds
  // ==========================================================================
  mnd_err_sum_t sum_next;

  always_comb begin
    sum_next         = '0;
    sum_next.several = |(valid & ~first_onehot);
    for (int unsigned source = 0; source < SOURCES; source++) begin
      if (valid[source]) begin
        sum_next.kinds[err_in[source].kind] = 1'b1;
      end
    end
    for (int unsigned part = 0; part < NUM_PARTS; part++) begin
      for (int unsigned source = 0; source < SOURCES; source++) begin
        if (valid[source] && err_in[source].part == PART_W'(part)) begin
          if (err_is_corrected(err_in[source].kind)) begin
            sum_next.corrected[part] += 1'b1;
          end
          if (err_is_uncorrectable(err_in[source].kind)) begin
            sum_next.uncorrectable[part] += 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err <= '0;
      sum <= '0;
    end else begin
      err       <= err_in[first_index];
      err.valid <= any;
      sum       <= sum_next;
    end
  end

endmodule

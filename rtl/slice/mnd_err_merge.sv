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


  if (SOURCES >= (1 << ERR_COUNT_W)) begin : g_bad_sources
    $error("error sources exceed the per-slice count width");
  end

  // ==========================================================================
  // First event
  // ==========================================================================
  logic [SOURCES-1:0] valid;
  logic [SOURCES-1:0] first_onehot;
  logic               any;

  for (genvar source = 0; source < SOURCES; source++) begin : g_valid
    assign valid[source] = err_in[source].valid;
  end

  /* verilator lint_off PINCONNECTEMPTY */
  mnd_prio_enc #(
      .N(SOURCES)
  ) u_first (
      .bits  (valid),
      .onehot(first_onehot),
      .index (),
      .valid (any)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // An AND-OR select, since SOURCES need not be a power of two
  mnd_err_evt_t first_record;

  always_comb begin
    first_record = '0;
    for (int unsigned source = 0; source < SOURCES; source++) begin
      first_record |= {$bits(mnd_err_evt_t) {first_onehot[source]}} & err_in[source];
    end
  end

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
      err       <= first_record;
      err.valid <= any;
      sum       <= sum_next;
    end
  end

endmodule

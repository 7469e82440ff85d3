// ============================================================================
// mnd_victim_select.sv : RRIP victim pick over the candidate mask
// ============================================================================

module mnd_victim_select
  import mnd_pkg::*;
#(
    parameter int unsigned NUM_WAYS = DEF_WAYS
) (
    input  logic [NUM_WAYS-1:0]             candidates,
    input  logic [NUM_WAYS-1:0]             valid,
    input  logic [NUM_WAYS-1:0][RRPV_W-1:0] rrpv,
    output logic                            found,
    output logic [NUM_WAYS-1:0]             victim_onehot,
    output logic [   WAY_W-1:0]             victim_way,
    output logic [  RRPV_W-1:0]             age_step
);

  localparam int unsigned INDEX_W = (NUM_WAYS > 1) ? $clog2(NUM_WAYS) : 1;

  // ==========================================================================
  // Candidate classes
  // ==========================================================================
  // Invalid candidates go first, then the highest RRPV present. When the
  // highest present is below the maximum, every candidate is aged by the gap
  // in the same row write, which is what a search loop would have done.
  logic [NUM_WAYS-1:0] empty_ways;
  logic [NUM_WAYS-1:0] rrpv_is[4];

  assign empty_ways = candidates & ~valid;

  for (genvar level = 0; level < 4; level++) begin : g_rrpv_class
    for (genvar w = 0; w < NUM_WAYS; w++) begin : g_way
      assign rrpv_is[level][w] = candidates[w] & valid[w] & (rrpv[w] == RRPV_W'(level));
    end
  end

  logic [NUM_WAYS-1:0] pool;

  always_comb begin
    if (|empty_ways) begin
      pool     = empty_ways;
      age_step = '0;
    end else if (|rrpv_is[3]) begin
      pool     = rrpv_is[3];
      age_step = '0;
    end else if (|rrpv_is[2]) begin
      pool     = rrpv_is[2];
      age_step = RRPV_W'(1);
    end else if (|rrpv_is[1]) begin
      pool     = rrpv_is[1];
      age_step = RRPV_W'(2);
    end else begin
      pool     = rrpv_is[0];
      age_step = RRPV_W'(3);
    end
  end

  // ==========================================================================
  // Lowest way of the chosen class
  // ==========================================================================
  logic [INDEX_W-1:0] victim_index;

  mnd_prio_enc #(
      .N(NUM_WAYS)
  ) u_pick (
      .bits  (pool),
      .onehot(victim_onehot),
      .index (victim_index),
      .valid (found)
  );

  assign victim_way = WAY_W'(victim_index);

endmodule

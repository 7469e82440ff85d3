// ============================================================================
// mnd_fv_victim_props.sv : victim choice and eviction rules
// ============================================================================

module mnd_fv_victim_props
  import mnd_pkg::*;
#(
    parameter int unsigned NUM_WAYS = DEF_WAYS
) (
    // Request and its set
    input mnd_op_e                   op,
    input logic       [  PART_W-1:0] part,
    input logic                      part_en,
    input logic       [NUM_WAYS-1:0] way_mask,
    input mnd_tag_t   [NUM_WAYS-1:0] tags,
    input mnd_state_t [NUM_WAYS-1:0] states,
    input logic       [NUM_WAYS-1:0] inflight_busy_ways,

    // S4 outcome and the row written in S5
    input mnd_ser_outcome_e                outcome,
    input logic             [   WAY_W-1:0] way,
    input mnd_tag_t         [NUM_WAYS-1:0] next_tags,

    // Victim select unit
    input logic [NUM_WAYS-1:0]             select_candidates,
    input logic [NUM_WAYS-1:0]             select_valid,
    input logic [NUM_WAYS-1:0][RRPV_W-1:0] select_rrpv,
    input logic                            select_found,
    input logic [NUM_WAYS-1:0]             select_onehot,
    input logic [   WAY_W-1:0]             select_way
);

  // ==========================================================================
  // Ways the request may replace
  // ==========================================================================
  logic [NUM_WAYS-1:0] allowed;
  logic                request;
  logic                allocate;

  for (genvar w = 0; w < NUM_WAYS; w++) begin : g_allowed
    assign allowed[w] = way_mask[w] & ~states[w].pending & ~states[w].prot &
        ~inflight_busy_ways[w] & (~part_en | ~tags[w].valid | (tags[w].owner == part));
  end

  assign request  = (op == OP_READ) | (op == OP_WRITE);
  assign allocate = request & (outcome == SER_MISS_ALLOC);

  // ==========================================================================
  // Pipeline rules
  // ==========================================================================
  // A request replaces only an allowed way, and a way it may not replace
  // keeps its line whatever the outcome.
  always_comb begin
    if (allocate) begin
      a_victim_allowed : assert (allowed[way]);
      a_victim_in_range : assert (32'(way) < NUM_WAYS);
    end
  end

  for (genvar w = 0; w < NUM_WAYS; w++) begin : g_kept
    always_comb begin
      if (request && !allowed[w]) begin
        a_line_kept :
        assert (next_tags[w].valid == tags[w].valid &&
                              next_tags[w].tag == tags[w].tag &&
                              next_tags[w].owner == tags[w].owner);
      end
    end
  end

  // ==========================================================================
  // Victim select rules
  // ==========================================================================
  logic [NUM_WAYS-1:0] empty_candidates;
  logic [  RRPV_W-1:0] top_rrpv;

  assign empty_candidates = select_candidates & ~select_valid;

  always_comb begin
    top_rrpv = '0;
    for (int w = 0; w < NUM_WAYS; w++) begin
      if (select_candidates[w] && select_valid[w] && select_rrpv[w] > top_rrpv) begin
        top_rrpv = select_rrpv[w];
      end
    end
  end

  always_comb begin
    a_select_found : assert (select_found == |select_candidates);
    a_select_onehot : assert ((select_onehot & (select_onehot - 1'b1)) == '0);
    a_select_candidate : assert ((select_onehot & ~select_candidates) == '0);
    if (select_found) begin
      a_select_way : assert (select_onehot[select_way]);
      a_select_empty_first : assert (|(select_onehot & empty_candidates) || !(|empty_candidates));
      a_select_oldest : assert (!select_valid[select_way] || select_rrpv[select_way] == top_rrpv);
    end
  end

endmodule

// ============================================================================
// mnd_chk_formal_victim.sv : victim choice and eviction rules
// ============================================================================

module mnd_chk_formal_victim
  import mnd_pkg::*;
#(
    parameter int unsigned NUM_WAYS = DEF_WAYS
) (
    input logic clk,
    input logic rst_n,

    // Operation in S4 and its set
    input logic                      valid,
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

  // An unknown reset counts as asserted, because the reset stages start
  // unknown in a four-state run.
  logic reset;

  assign reset = rst_n !== 1'b1;

  // ==========================================================================
  // Ways the request may replace
  // ==========================================================================
  logic [NUM_WAYS-1:0] allowed;
  logic [NUM_WAYS-1:0] kept;
  logic                request;
  logic                allocate;

  for (genvar w = 0; w < NUM_WAYS; w++) begin : g_way
    assign allowed[w] = way_mask[w] & ~states[w].pending & ~states[w].prot &
        ~inflight_busy_ways[w] & (~part_en | ~tags[w].valid | (tags[w].owner == part));
    assign kept[w] = (next_tags[w].valid == tags[w].valid) & (next_tags[w].tag == tags[w].tag) &
        (next_tags[w].owner == tags[w].owner);
  end

  assign request  = valid & ((op == OP_READ) | (op == OP_WRITE));
  assign allocate = request & (outcome == SER_MISS_ALLOC);

  // ==========================================================================
  // Pipeline rules
  // ==========================================================================
  a_victim_allowed :
  assert property (@(posedge clk) disable iff (reset)
      allocate |-> 32'(way) < NUM_WAYS && allowed[way])
  else
    $error("way %0d replaced although pending, protected, in flight or not the requester's", way);

  a_line_kept :
  assert property (@(posedge clk) disable iff (reset) request |-> (~allowed & ~kept) == '0)
  else $error("line of a way the request may not replace was changed (%b)", ~allowed & ~kept);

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

  a_select_found :
  assert property (@(posedge clk) disable iff (reset)
      request |-> select_found == |select_candidates)
  else $error("victim found flag disagrees with the candidates");

  a_select_candidate :
  assert property (@(posedge clk) disable iff (reset) request |-> $onehot0(
      select_onehot
  ) && (select_onehot & ~select_candidates) == '0)
  else $error("victim is not one candidate way");

  a_select_way :
  assert property (@(posedge clk) disable iff (reset)
      request && select_found |-> select_onehot[select_way])
  else $error("victim way number disagrees with its one-hot select");

  a_select_empty_first :
  assert property (@(posedge clk) disable iff (reset)
      request && |empty_candidates |-> |(select_onehot & empty_candidates))
  else $error("valid victim chosen over an invalid candidate");

  a_select_oldest :
  assert property (@(posedge clk) disable iff (reset)
      request && select_found && select_valid[select_way] |-> select_rrpv[select_way] == top_rrpv)
  else $error("victim does not have the highest RRPV among the candidates");

endmodule

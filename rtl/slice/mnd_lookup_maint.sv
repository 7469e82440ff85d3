// ============================================================================
// mnd_lookup_maint.sv : S4 outcome and row update of a maintenance visit
// ============================================================================

module mnd_lookup_maint
  import mnd_pkg::*;
#(
    parameter int unsigned NUM_SETS = DEF_SETS,
    parameter int unsigned NUM_WAYS = DEF_WAYS
) (
    // Maintenance operation in S4
    input  logic                            active,
    input  mnd_maint_op_e                   maint_op,
    input  logic          [      WAY_W-1:0] first_way,
    /* verilator lint_off UNUSEDSIGNAL */
    // Set bits above log2(NUM_SETS) are zero.
    input  logic          [      SET_W-1:0] set,
    /* verilator lint_on UNUSEDSIGNAL */
    input  mnd_tag_t      [   NUM_WAYS-1:0] tags,
    input  mnd_state_t    [   NUM_WAYS-1:0] states,
    // Ways that the walk's selection takes, before the valid bit
    input  logic          [   NUM_WAYS-1:0] selected,
    // Resources
    input  logic          [   NUM_WAYS-1:0] inflight_busy_ways,
    input  logic                            hold_full,
    input  logic                            mshr_alloc_ok,
    // Outcome
    output logic                            replay,
    output logic                            park,
    output logic                            park_mshr,
    output logic                            writeback,
    output logic          [      WAY_W-1:0] writeback_way,
    output logic          [LINE_ADDR_W-1:0] writeback_line,
    output logic          [     PART_W-1:0] writeback_owner,
    output logic                            again,
    output logic          [      WAY_W-1:0] next_way,
    // Rows written in S5
    output mnd_tag_t      [   NUM_WAYS-1:0] next_tags,
    output mnd_state_t    [   NUM_WAYS-1:0] next_states
);

  localparam int unsigned SET_BITS = $clog2(NUM_SETS);
  localparam int unsigned INDEX_W = (NUM_WAYS > 1) ? $clog2(NUM_WAYS) : 1;

  // ==========================================================================
  // Selected ways
  // ==========================================================================
  // A visit that comes back for further write-backs looks only at the ways
  // from first_way on, so a line written again after its write-back cannot
  // hold the set forever.
  logic [NUM_WAYS-1:0] window;
  logic [NUM_WAYS-1:0] valid_ways;
  logic [NUM_WAYS-1:0] dirty_ways;
  logic [NUM_WAYS-1:0] pending_ways;
  logic [NUM_WAYS-1:0] chosen;
  logic [NUM_WAYS-1:0] chosen_dirty;
  logic [NUM_WAYS-1:0] changed;
  logic [NUM_WAYS-1:0] written_back;

  assign window = {NUM_WAYS{1'b1}} << first_way;

  for (genvar w = 0; w < NUM_WAYS; w++) begin : g_way
    assign valid_ways[w]   = tags[w].valid;
    assign dirty_ways[w]   = tags[w].dirty;
    assign pending_ways[w] = states[w].pending;
  end

  assign chosen       = selected & valid_ways & window;
  assign chosen_dirty = chosen & dirty_ways & ~pending_ways;
  assign written_back = (maint_op == MAINT_INVALIDATE) ? '0 : chosen_dirty;
  assign changed      = (maint_op == MAINT_CLEAN) ? chosen_dirty : chosen;

  // ==========================================================================
  // First write-back
  // ==========================================================================
  logic [NUM_WAYS-1:0] first_onehot;
  logic [ INDEX_W-1:0] first_index;

  mnd_prio_enc #(
      .N(NUM_WAYS)
  ) u_first (
      .bits  (written_back),
      .onehot(first_onehot),
      .index (first_index),
      .valid (writeback)
  );

  always_comb begin
    logic [ TAG_W-1:0] first_tag;
    logic [PART_W-1:0] first_owner;
    first_tag   = '0;
    first_owner = '0;
    for (int w = 0; w < NUM_WAYS; w++) begin
      if (first_onehot[w]) begin
        first_tag   = tags[w].tag;
        first_owner = tags[w].owner;
      end
    end
    writeback_line  = (LINE_ADDR_W'(first_tag) << SET_BITS) | LINE_ADDR_W'(set[SET_BITS-1:0]);
    writeback_owner = first_owner;
  end

  assign writeback_way = WAY_W'(first_index);
  assign again         = |(written_back & ~first_onehot);
  assign next_way      = WAY_W'(first_index) + 1'b1;

  // ==========================================================================
  // Outcome
  // ==========================================================================
  // A selected line with its fill pending waits for the MSHR to retire, and
  // a line with a hit in progress is tried again once the hit completes.
  logic wait_fill;
  logic wait_hit;

  assign wait_fill = |(chosen & pending_ways);
  assign wait_hit  = |(changed & inflight_busy_ways) | (writeback & hold_full);
  assign park      = active & (wait_fill | (~wait_hit & writeback & ~mshr_alloc_ok));
  assign replay    = active & ~wait_fill & wait_hit;
  assign park_mshr = active & ~wait_fill & ~wait_hit & writeback & ~mshr_alloc_ok;

  // ==========================================================================
  // Row update
  // ==========================================================================
  // Clean and clean-invalidate leave the further dirty lines for the next
  // visit. The written-back way stays in the in-flight table until the data
  // array has read it out.
  logic [NUM_WAYS-1:0] drop;
  logic [NUM_WAYS-1:0] cleaned;

  always_comb begin
    case (maint_op)
      MAINT_CLEAN: begin
        drop    = '0;
        cleaned = first_onehot;
      end
      MAINT_INVALIDATE: begin
        drop    = chosen;
        cleaned = '0;
      end
      default: begin
        drop    = (chosen & ~written_back) | first_onehot;
        cleaned = '0;
      end
    endcase
  end

  always_comb begin
    next_tags   = tags;
    next_states = states;
    for (int w = 0; w < NUM_WAYS; w++) begin
      if (drop[w]) begin
        next_tags[w].valid        = 1'b0;
        next_tags[w].dirty        = 1'b0;
        next_states[w].pending    = 1'b0;
        next_states[w].prot       = 1'b0;
        next_states[w].readers    = '0;
        next_states[w].age        = '0;
        next_states[w].prefetched = 1'b0;
      end else if (cleaned[w]) begin
        next_tags[w].dirty = 1'b0;
      end
    end
  end

endmodule

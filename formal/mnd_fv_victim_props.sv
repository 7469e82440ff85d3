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

    // Protection inputs of the operation
    input logic                           go,
    input logic                           write,
    input logic                           stash,
    input logic       [   PROT_CAP_W-1:0] prot_cap,
    input logic       [     NUM_WAYS-1:0] match,
    input logic                           full,
    input mnd_fixup_e                     inject_fixup,
    input logic       [        WAY_W-1:0] inject_way,
    input logic       [MERGE_COUNT_W-1:0] merged_reads,
    input logic       [    NUM_PARTS-1:0] sweep_parts,
    input logic       [        AGE_W-1:0] max_age     [NUM_PARTS],

    // S4 outcome and the rows written in S5
    input mnd_ser_outcome_e                outcome,
    input logic             [   WAY_W-1:0] way,
    input mnd_tag_t         [NUM_WAYS-1:0] next_tags,
    input mnd_state_t       [NUM_WAYS-1:0] next_states,

    // Dispatch of the operation
    input logic          inflight_full,
    input logic          mshr_cmd_valid,
    input mnd_mshr_cmd_e mshr_cmd,

    // Victim select unit
    input logic [NUM_WAYS-1:0]             select_candidates,
    input logic [NUM_WAYS-1:0]             select_valid,
    input logic [NUM_WAYS-1:0][RRPV_W-1:0] select_rrpv,
    input logic                            select_found,
    input logic [NUM_WAYS-1:0]             select_onehot,
    input logic [   WAY_W-1:0]             select_way,

    // Prefetch: the S4 answers it is decided on, its holds and its event
    input logic                     replay,
    input logic                     park,
    input logic                     read_alloc,
    input logic                     inflight_line_busy,
    input logic                     replay_marker,
    input logic                     park_marker,
    input logic                     mshr_match,
    input logic                     mshr_waiter,
    input logic                     waiter_ahead,
    input logic                     poisoned,
    input logic                     pf_free_ok,
    input logic                     pf_slice_room,
    input logic     [NUM_PARTS-1:0] pf_part_room,
    input logic                     pf_valid,
    input mnd_pf_evt_e              pf_kind,
    input mnd_pf_drop_e             pf_reason,
    input logic                     inject_prefetched,
    input logic                     useful_hit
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

  // A prefetch allocates under the victim rules of a read
  assign request  = (op == OP_READ) | (op == OP_WRITE) | (op == OP_PREFETCH);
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
  // Protection and reader counts
  // ==========================================================================
  // Protection starts only by a stash, ends only by the rules of the
  // specification, and the reader count is zero exactly when a line is
  // unprotected.
  localparam int unsigned COUNT_W = $clog2(NUM_WAYS + 1);
  localparam logic [AGE_W-1:0] AGE_LIMIT = '1;

  logic [NUM_WAYS-1:0] owner_is_part;
  logic [NUM_WAYS-1:0] restash;
  logic [NUM_WAYS-1:0] foreign_read;
  logic [NUM_WAYS-1:0] may_end;
  logic [NUM_WAYS-1:0] may_rise;
  logic [NUM_WAYS-1:0] held_before;
  logic [NUM_WAYS-1:0] held_after;
  logic [ COUNT_W-1:0] held_before_count;
  logic [ COUNT_W-1:0] held_after_count;
  logic [ COUNT_W-1:0] cap;
  logic                stash_go;

  assign stash_go = go & request & write & stash;
  assign cap = (32'(prot_cap) > MAX_PROT_CAP) ? COUNT_W'(MAX_PROT_CAP) : COUNT_W'(prot_cap);

  for (genvar w = 0; w < NUM_WAYS; w++) begin : g_protection
    logic             fixup_here;
    logic             swept;
    logic [AGE_W-1:0] aged;

    assign owner_is_part[w] = (tags[w].owner == part);
    assign restash[w] = stash_go & match[w] & owner_is_part[w] &
        ((outcome == SER_HIT) | (outcome == SER_MISS_MERGE));
    assign foreign_read[w] = go & request & ~write & (outcome == SER_HIT) & match[w] &
        ~owner_is_part[w];
    assign fixup_here = go & (op == OP_FIXUP) & (inject_way == WAY_W'(w));
    assign aged = (states[w].age == AGE_LIMIT) ? AGE_LIMIT : states[w].age + 1'b1;
    assign swept = go & (op == OP_SWEEP) & sweep_parts[tags[w].owner] &
        (aged >= max_age[tags[w].owner]);

    assign may_end[w] = (foreign_read[w] & (states[w].readers == READERS_W'(1))) | restash[w] |
        (fixup_here & (inject_fixup == FIXUP_FILL_DONE) &
         (MERGE_COUNT_W'(states[w].readers) <= merged_reads)) |
        (fixup_here & ((inject_fixup == FIXUP_FILL_ERROR) | (inject_fixup == FIXUP_INVALIDATE) |
                       (inject_fixup == FIXUP_REFETCH))) |
        swept | (go & (op == OP_MAINT));
    assign may_rise[w] = restash[w] | (stash_go & (outcome == SER_MISS_ALLOC) &
                                       (way == WAY_W'(w)));

    assign held_before[w] = tags[w].valid & states[w].prot & owner_is_part[w];
    assign held_after[w] = next_tags[w].valid & next_states[w].prot &
        (next_tags[w].owner == part);
  end

  always_comb begin
    held_before_count = '0;
    held_after_count  = '0;
    for (int w = 0; w < NUM_WAYS; w++) begin
      held_before_count = held_before_count + COUNT_W'(held_before[w]);
      held_after_count  = held_after_count + COUNT_W'(held_after[w]);
    end
  end

  for (genvar w = 0; w < NUM_WAYS; w++) begin : g_protection_rules
    always_comb begin
      a_readers_iff_protected : assert (next_states[w].prot == (next_states[w].readers != '0));
      if (go && states[w].prot && !next_states[w].prot) begin
        a_protection_ends_by_rule : assert (may_end[w]);
      end
      if (go && next_states[w].readers > states[w].readers) begin
        a_readers_rise_by_stash : assert (may_rise[w]);
      end
      if (foreign_read[w] && states[w].prot) begin
        a_foreign_read_counts : assert (next_states[w].readers == states[w].readers - 1'b1);
      end
    end
  end

  always_comb begin
    if (stash_go) begin
      a_cap_kept : assert (held_after_count <= cap || held_after_count <= held_before_count);
    end
  end

  // ==========================================================================
  // Allocation without a fill
  // ==========================================================================
  // A whole-line write that allocates leaves its way valid, dirty and not
  // pending, takes an in-flight entry, and takes an MSHR only to write a
  // dirty victim back. Every other allocation leaves its way pending.
  logic nofill;
  logic victim_dirty;

  assign nofill       = allocate & write & full;
  assign victim_dirty = tags[way].valid & tags[way].dirty;

  always_comb begin
    if (allocate && nofill) begin
      a_nofill_settled :
      assert (next_tags[way].valid && next_tags[way].dirty && !next_states[way].pending);
    end
    if (allocate && !nofill) begin
      a_fill_pending : assert (next_states[way].pending);
    end
    if (go && nofill) begin
      a_nofill_entry : assert (!inflight_full);
      a_nofill_writeback : assert (mshr_cmd_valid == victim_dirty);
      a_nofill_writeback_kind : assert (!mshr_cmd_valid || mshr_cmd == MSHR_WRITEBACK);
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

  // ==========================================================================
  // Prefetch
  // ==========================================================================
  // A prefetch is present, dropped by the first rule that applies, or
  // allocated. Only an allocation writes the row or sends an MSHR command,
  // and a prefetch never replays or parks.
  logic [NUM_WAYS-1:0] prefetched_ways;
  logic [NUM_WAYS-1:0] pending_ways;
  logic         prefetch;
  logic         pf_present;
  logic         pf_allocate;
  mnd_pf_drop_e pf_drop;

  assign prefetch = pf_valid & (op == OP_PREFETCH);

  for (genvar w = 0; w < NUM_WAYS; w++) begin : g_prefetched_way
    assign prefetched_ways[w] = states[w].prefetched;
    assign pending_ways[w]    = states[w].pending;
  end
  assign pf_present = (|match) | mshr_match | inflight_line_busy | replay_marker | park_marker;
  assign pf_allocate = prefetch & (outcome == SER_MISS_ALLOC);

  always_comb begin
    if (poisoned) begin
      pf_drop = PF_DROP_POISON;
    end else if (!read_alloc) begin
      pf_drop = PF_DROP_NO_ALLOC;
    end else if (!(|allowed)) begin
      pf_drop = PF_DROP_NO_VICTIM;
    end else if (!pf_free_ok) begin
      pf_drop = PF_DROP_MSHR_FREE;
    end else if (mshr_waiter || waiter_ahead) begin
      pf_drop = PF_DROP_MSHR_WAITER;
    end else if (!pf_slice_room) begin
      pf_drop = PF_DROP_SLICE_CAP;
    end else if (!pf_part_room[part]) begin
      pf_drop = PF_DROP_PART_CAP;
    end else begin
      pf_drop = PF_DROP_NONE;
    end
  end

  always_comb begin
    if (prefetch) begin
      a_pf_never_held : assert (!replay && !park);
      a_pf_present : assert ((pf_kind == PF_EVT_PRESENT) == pf_present);
      a_pf_allocated : assert (pf_allocate == (!pf_present && pf_drop == PF_DROP_NONE));
      a_pf_event : assert (pf_kind == (pf_present ? PF_EVT_PRESENT :
                                       pf_allocate ? PF_EVT_FILLED : PF_EVT_DROPPED));
      a_pf_reason : assert (pf_reason == (pf_present ? PF_DROP_NONE : pf_drop));
    end
    if (prefetch && !pf_allocate) begin
      a_pf_idle : assert (!go && !mshr_cmd_valid);
    end
    if (pf_allocate) begin
      a_pf_victim_allowed : assert (allowed[way]);
      a_pf_alloc_row :
      assert (go && next_tags[way].valid && !next_tags[way].dirty &&
              next_tags[way].owner == part && next_states[way].pending &&
              !next_states[way].prot && !next_states[way].prefetched);
      a_pf_alloc_cmd : assert (mshr_cmd_valid && mshr_cmd == MSHR_ALLOC_FILL);
    end
  end

  // An unused prefetch's line is filled as the set's first victim, and a
  // demand read hit on it counts as useful and clears the bit
  for (genvar w = 0; w < NUM_WAYS; w++) begin : g_prefetched
    always_comb begin
      if (go && op == OP_FIXUP && inject_fixup == FIXUP_FILL_DONE && inject_way == WAY_W'(w)) begin
        a_pf_fill_mark : assert (next_states[w].prefetched == inject_prefetched);
        if (inject_prefetched) begin
          a_pf_fill_rrpv : assert (next_states[w].rrpv == '1);
        end
      end
      if (go && request && op != OP_PREFETCH && outcome == SER_HIT && match[w]) begin
        a_pf_hit_clears : assert (!next_states[w].prefetched);
      end
    end
  end

  always_comb begin
    a_pf_useful_hit :
    assert (useful_hit == (go && (op == OP_READ || op == OP_WRITE) && !write && !mshr_match &&
                           (|(match & ~pending_ways & prefetched_ways))));
  end

endmodule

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

    // Prefetch: the S4 answers it is decided on, its holds and its event.
    // The rules are off until the bind connects them and sets pf_bound.
    input logic                 pf_bound           = 1'b0,
    input logic                 replay             = 1'b0,
    input logic                 park               = 1'b0,
    input logic                 read_alloc         = 1'b0,
    input logic                 inflight_line_busy = 1'b0,
    input logic                 replay_marker      = 1'b0,
    input logic                 park_marker        = 1'b0,
    input logic                 mshr_match         = 1'b0,
    input logic                 mshr_waiter        = 1'b0,
    input logic                 waiter_ahead       = 1'b0,
    input logic                 poisoned           = 1'b0,
    input logic                 pf_free_ok         = 1'b0,
    input logic                 pf_slice_room      = 1'b0,
    input logic [NUM_PARTS-1:0] pf_part_room       = '0,
    input logic                 pf_valid           = 1'b0,
    input mnd_pf_evt_e          pf_kind            = PF_EVT_DROPPED,
    input mnd_pf_drop_e         pf_reason          = PF_DROP_NONE,
    input logic                 inject_prefetched  = 1'b0,
    input logic                 useful_hit         = 1'b0
);

  // Reset and the two edges after it
  logic reset;

  mnd_chk_reset_window u_reset_window (
      .clk  (clk),
      .rst_n(rst_n),
      .reset(reset)
  );

  // Reset alone, for the rules on one cycle's values
  logic in_reset;

  mnd_chk_reset_window #(
      .EDGES_AFTER(0)
  ) u_reset_level (
      .clk  (clk),
      .rst_n(rst_n),
      .reset(in_reset)
  );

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

  // A prefetch allocates under the victim rules of a read
  assign request  = valid & ((op == OP_READ) | (op == OP_WRITE) | (op == OP_PREFETCH));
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

  assign stash_go = request & go & write & stash;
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
    assign may_rise[w] = restash[w] | (stash_go & (outcome == SER_MISS_ALLOC) & (way == WAY_W'(w)));

    assign held_before[w] = tags[w].valid & states[w].prot & owner_is_part[w];
    assign held_after[w] = next_tags[w].valid & next_states[w].prot & (next_tags[w].owner == part);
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
    a_readers_iff_protected :
    assert property (@(posedge clk) disable iff (in_reset)
        go |-> next_states[w].prot == (next_states[w].readers != '0))
    else
      $error(
          "way %0d: reader count %0d with protection %0d",
          w,
          next_states[w].readers,
          next_states[w].prot
      );

    a_protection_ends_by_rule :
    assert property (@(posedge clk) disable iff (in_reset)
        go && states[w].prot && !next_states[w].prot |-> may_end[w])
    else $error("way %0d lost its protection outside the rules", w);

    a_readers_rise_by_stash :
    assert property (@(posedge clk) disable iff (in_reset)
        go && next_states[w].readers > states[w].readers |-> may_rise[w])
    else $error("way %0d reader count rose without a stash", w);

    a_foreign_read_counts :
    assert property (@(posedge clk) disable iff (in_reset)
        foreign_read[w] && states[w].prot |-> next_states[w].readers == states[w].readers - 1'b1)
    else $error("way %0d read by another partition without decrementing its count", w);
  end

  a_cap_kept :
  assert property (@(posedge clk) disable iff (in_reset)
      stash_go |-> held_after_count <= cap || held_after_count <= held_before_count)
  else
    $error(
        "stash left %0d protected lines of partition %0d in the set, cap %0d",
        held_after_count,
        part,
        cap
    );

  c_foreign_read :
  cover property (@(posedge clk) disable iff (in_reset) |foreign_read);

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

  a_nofill_settled :
  assert property (@(posedge clk) disable iff (reset)
      nofill |-> next_tags[way].valid && next_tags[way].dirty && !next_states[way].pending)
  else $error("way %0d allocated without a fill is not left valid, dirty and settled", way);

  a_fill_pending :
  assert property (@(posedge clk) disable iff (reset)
      allocate && !nofill |-> next_states[way].pending)
  else $error("way %0d allocated for a fill is not pending", way);

  a_nofill_entry :
  assert property (@(posedge clk) disable iff (reset) go && nofill |-> !inflight_full)
  else $error("no-fill allocation serialized with the in-flight table full");

  a_nofill_writeback :
  assert property (@(posedge clk) disable iff (reset)
      go && nofill |-> mshr_cmd_valid == victim_dirty &&
                       (!mshr_cmd_valid || mshr_cmd == MSHR_WRITEBACK))
  else $error("no-fill allocation's MSHR command does not follow its victim");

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

  // ==========================================================================
  // Prefetch
  // ==========================================================================
  // A prefetch is present, dropped by the first rule that applies, or
  // allocated. Only an allocation writes the row or sends an MSHR command,
  // and a prefetch never replays or parks.
  logic         prefetch;
  logic         pf_present;
  logic         pf_allocate;
  mnd_pf_drop_e pf_drop;
  logic         fill_fixup;
  logic [NUM_WAYS-1:0] pending_ways;
  logic [NUM_WAYS-1:0] prefetched_ways;
  logic [NUM_WAYS-1:0] next_prefetched_ways;

  assign prefetch    = pf_bound & valid & pf_valid & (op == OP_PREFETCH);
  assign pf_present  = (|match) | mshr_match | inflight_line_busy | replay_marker | park_marker;
  assign pf_allocate = prefetch & (outcome == SER_MISS_ALLOC);
  assign fill_fixup  = pf_bound & go & (op == OP_FIXUP) & (inject_fixup == FIXUP_FILL_DONE);

  for (genvar w = 0; w < NUM_WAYS; w++) begin : g_prefetched_way
    assign pending_ways[w]    = states[w].pending;
    assign prefetched_ways[w]      = states[w].prefetched;
    assign next_prefetched_ways[w] = next_states[w].prefetched;
  end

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

  a_pf_never_held :
  assert property (@(posedge clk) disable iff (reset) prefetch |-> !replay && !park)
  else $error("prefetch replayed or parked");

  a_pf_present :
  assert property (@(posedge clk) disable iff (reset)
      prefetch |-> (pf_kind == PF_EVT_PRESENT) == pf_present)
  else $error("prefetch presence misjudged");

  a_pf_allocated :
  assert property (@(posedge clk) disable iff (reset)
      prefetch |-> pf_allocate == (!pf_present && pf_drop == PF_DROP_NONE))
  else $error("prefetch allocated against its limits, or dropped within them");

  a_pf_event :
  assert property (@(posedge clk) disable iff (reset)
      prefetch |-> pf_kind == (pf_present ? PF_EVT_PRESENT :
                               pf_allocate ? PF_EVT_FILLED : PF_EVT_DROPPED))
  else $error("prefetch event %s does not match its outcome", pf_kind.name());

  a_pf_reason :
  assert property (@(posedge clk) disable iff (reset)
      prefetch |-> pf_reason == (pf_present ? PF_DROP_NONE : pf_drop))
  else $error("prefetch drop reason %s, expected %s", pf_reason.name(), pf_drop.name());

  a_pf_idle :
  assert property (@(posedge clk) disable iff (reset)
      prefetch && !pf_allocate |-> !go && !mshr_cmd_valid)
  else $error("present or dropped prefetch wrote the row or sent an MSHR command");

  a_pf_victim_allowed :
  assert property (@(posedge clk) disable iff (reset) pf_allocate |-> allowed[way])
  else $error("prefetch replaced way %0d, pending, protected, in flight or not its own", way);

  a_pf_alloc_row :
  assert property (@(posedge clk) disable iff (reset)
      pf_allocate |-> go && next_tags[way].valid && !next_tags[way].dirty &&
                      next_tags[way].owner == part && next_states[way].pending &&
                      !next_states[way].prot && !next_states[way].prefetched)
  else $error("prefetch allocation wrote way %0d wrongly", way);

  a_pf_alloc_cmd :
  assert property (@(posedge clk) disable iff (reset)
      pf_allocate |-> mshr_cmd_valid && mshr_cmd == MSHR_ALLOC_FILL)
  else $error("prefetch allocation without MSHR_ALLOC_FILL");

  // An unused prefetch's line is filled as the set's first victim, and a
  // demand read hit on it counts as useful and clears the bit
  a_pf_fill_mark :
  assert property (@(posedge clk) disable iff (reset)
      fill_fixup |-> next_states[inject_way].prefetched == inject_prefetched &&
                     (!inject_prefetched || next_states[inject_way].rrpv == '1))
  else $error("fill-done fix-up of way %0d wrote the prefetched state wrongly", inject_way);

  a_pf_hit_clears :
  assert property (@(posedge clk) disable iff (reset)
      pf_bound && go && valid && (op == OP_READ || op == OP_WRITE) && outcome == SER_HIT |->
          (match & next_prefetched_ways) == '0)
  else $error("demand hit left the prefetched state of its way set");

  a_pf_useful_hit :
  assert property (@(posedge clk) disable iff (reset)
      pf_bound && valid |-> useful_hit == (go && (op == OP_READ || op == OP_WRITE) && !write &&
                                           !mshr_match && |(match & ~pending_ways & prefetched_ways)))
  else $error("useful hit misreported");

  // ==========================================================================
  // Reach of the antecedents
  // ==========================================================================
  // With +FORMAL_REACH a run prints how often each property's antecedent
  // held, so the test that exercises a property can be told.
  int unsigned reach_request;
  int unsigned reach_allocate;
  int unsigned reach_blocked;
  int unsigned reach_protection_end;
  int unsigned reach_readers_rise;
  int unsigned reach_foreign_read;
  int unsigned reach_stash;
  int unsigned reach_nofill;
  int unsigned reach_nofill_dirty;
  int unsigned reach_fill;
  int unsigned reach_empty_first;
  int unsigned reach_oldest;
  int unsigned reach_prefetch;
  int unsigned reach_pf_allocate;
  int unsigned reach_pf_fill;

  logic [NUM_WAYS-1:0] states_prot;
  logic [NUM_WAYS-1:0] next_states_prot;
  logic [NUM_WAYS-1:0] readers_rise;

  for (genvar w = 0; w < NUM_WAYS; w++) begin : g_reach
    assign states_prot[w]      = states[w].prot;
    assign next_states_prot[w] = next_states[w].prot;
    assign readers_rise[w]     = next_states[w].readers > states[w].readers;
  end

  always_ff @(posedge clk) begin
    if (reset) begin
      reach_request        <= 0;
      reach_allocate       <= 0;
      reach_blocked        <= 0;
      reach_protection_end <= 0;
      reach_readers_rise   <= 0;
      reach_foreign_read   <= 0;
      reach_stash          <= 0;
      reach_nofill         <= 0;
      reach_nofill_dirty   <= 0;
      reach_fill           <= 0;
      reach_empty_first    <= 0;
      reach_oldest         <= 0;
      reach_prefetch       <= 0;
      reach_pf_allocate    <= 0;
      reach_pf_fill        <= 0;
    end else begin
      reach_request <= reach_request + 32'(request);
      reach_allocate <= reach_allocate + 32'(allocate);
      reach_blocked <= reach_blocked + 32'(request && !(&allowed));
      reach_protection_end <= reach_protection_end + 32'(go && |(states_prot & ~next_states_prot));
      reach_readers_rise <= reach_readers_rise + 32'(go && |readers_rise);
      reach_foreign_read <= reach_foreign_read + 32'(|(foreign_read & states_prot));
      reach_stash <= reach_stash + 32'(stash_go);
      reach_nofill <= reach_nofill + 32'(go && nofill);
      reach_nofill_dirty <= reach_nofill_dirty + 32'(go && nofill && victim_dirty);
      reach_fill <= reach_fill + 32'(allocate && !nofill);
      reach_empty_first <= reach_empty_first + 32'(request && |empty_candidates);
      reach_prefetch <= reach_prefetch + 32'(prefetch);
      reach_pf_allocate <= reach_pf_allocate + 32'(pf_allocate);
      reach_pf_fill <= reach_pf_fill + 32'(fill_fixup && inject_prefetched);
      reach_oldest <= reach_oldest +
          32'(request && select_found && select_valid[select_way] && !(&select_candidates));
    end
  end

  final begin
    if ($test$plusargs("FORMAL_REACH")) begin
      $display("formal reach %m a_victim_allowed %0d", reach_allocate);
      $display("formal reach %m a_line_kept %0d", reach_blocked);
      $display("formal reach %m a_readers_iff_protected %0d", reach_request);
      $display("formal reach %m a_protection_ends_by_rule %0d", reach_protection_end);
      $display("formal reach %m a_readers_rise_by_stash %0d", reach_readers_rise);
      $display("formal reach %m a_foreign_read_counts %0d", reach_foreign_read);
      $display("formal reach %m a_cap_kept %0d", reach_stash);
      $display("formal reach %m a_nofill_settled %0d", reach_nofill);
      $display("formal reach %m a_fill_pending %0d", reach_fill);
      $display("formal reach %m a_nofill_entry %0d", reach_nofill);
      $display("formal reach %m a_nofill_writeback %0d", reach_nofill_dirty);
      $display("formal reach %m a_select_found %0d", reach_request);
      $display("formal reach %m a_select_candidate %0d", reach_request);
      $display("formal reach %m a_select_way %0d", reach_allocate);
      $display("formal reach %m a_select_empty_first %0d", reach_empty_first);
      $display("formal reach %m a_select_oldest %0d", reach_oldest);
      $display("formal reach %m a_pf_never_held %0d", reach_prefetch);
      $display("formal reach %m a_pf_present %0d", reach_prefetch);
      $display("formal reach %m a_pf_allocated %0d", reach_prefetch);
      $display("formal reach %m a_pf_event %0d", reach_prefetch);
      $display("formal reach %m a_pf_reason %0d", reach_prefetch);
      $display("formal reach %m a_pf_idle %0d", reach_prefetch);
      $display("formal reach %m a_pf_victim_allowed %0d", reach_pf_allocate);
      $display("formal reach %m a_pf_alloc_row %0d", reach_pf_allocate);
      $display("formal reach %m a_pf_alloc_cmd %0d", reach_pf_allocate);
      $display("formal reach %m a_pf_fill_mark %0d", reach_pf_fill);
    end
  end

endmodule

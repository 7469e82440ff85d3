// ============================================================================
// mnd_lookup_s4.sv : lookup S4 conflict checks, outcome and row update
// ============================================================================

module mnd_lookup_s4
  import mnd_pkg::*;
#(
    parameter int unsigned NUM_SETS = DEF_SETS,
    parameter int unsigned NUM_WAYS = DEF_WAYS
) (
    // Operation in S4
    input  logic                               valid,
    input  mnd_op_e                            op,
    /* verilator lint_off UNUSEDSIGNAL */
    // Records are passed whole; S4 reads the fields that steer its outcome.
    // Set bits above log2(NUM_SETS) are zero.
    input  mnd_req_t                           req,
    input  mnd_inject_t                        inject,
    input  logic             [      SET_W-1:0] set,
    /* verilator lint_on UNUSEDSIGNAL */
    input  mnd_tag_t         [   NUM_WAYS-1:0] tags,
    input  mnd_state_t       [   NUM_WAYS-1:0] states,
    input  logic             [   NUM_WAYS-1:0] match,
    // Conflicts
    input  logic                               inflight_line_busy,
    input  logic             [   NUM_WAYS-1:0] inflight_busy_ways,
    input  logic                               inflight_full,
    input  logic                               replay_marker,
    input  logic                               park_marker,
    input  logic                               mshr_waiter,
    // MSHR file answers
    input  logic                               mshr_match,
    input  logic             [     MSHR_W-1:0] mshr_match_id,
    input  logic                               mshr_match_bypass,
    input  logic                               mshr_merge_ok,
    input  logic                               mshr_alloc_ok,
    input  logic                               mshr_alloc_spare,
    // Poison table answer
    input  logic                               poisoned,
    // Prefetch limits of the MSHR file, and the op in S5 parks as an MSHR
    // waiter
    input  logic                               pf_free_ok,
    input  logic                               pf_slice_room,
    input  logic             [  NUM_PARTS-1:0] pf_part_room,
    input  logic                               waiter_ahead,
    // Protected lines of the requester's partition in the set are below
    // the cap, and at most at the cap
    input  logic                               cap_room,
    input  logic                               cap_room_held,
    // Protection age limit per partition, for the aging sweep
    input  logic             [      AGE_W-1:0] max_age            [NUM_PARTS],
    // Ways taken by the walk's selection, and the in-flight hold limit
    input  logic             [   NUM_WAYS-1:0] maint_selected,
    input  logic                               maint_hold_full,
    // Outcome
    output logic                               go,
    output logic                               replay,
    output logic                               park,
    output logic                               park_mshr,
    output logic                               hit,
    output logic                               nofill,
    output mnd_ser_outcome_e                   outcome,
    output logic             [      WAY_W-1:0] way,
    output logic                               line_dirty,
    // Dispatch
    output logic                               mshr_cmd_valid,
    output mnd_mshr_cmd_e                      mshr_cmd,
    output logic             [     MSHR_W-1:0] mshr_id,
    output logic                               victim_dirty,
    output logic             [LINE_ADDR_W-1:0] victim_line,
    output logic             [     PART_W-1:0] victim_owner,
    output logic                               rsp_give,
    output logic                               wack,
    // Prefetch outcome, and a demand read hit on a prefetched line
    output logic                               pf_valid,
    output mnd_pf_evt_e                        pf_kind,
    output mnd_pf_drop_e                       pf_reason,
    output logic                               useful_hit,
    // Maintenance write-back and revisit
    output logic                               maint_hold,
    output logic             [LINE_ADDR_W-1:0] maint_line,
    output logic                               maint_again,
    output logic             [      WAY_W-1:0] maint_next_way,
    // Rows written in S5
    output mnd_tag_t         [   NUM_WAYS-1:0] next_tags,
    output mnd_state_t       [   NUM_WAYS-1:0] next_states,
    // Counter event
    output logic                               count_valid,
    output logic                               count_hit,
    output logic                               count_miss,
    output logic                               count_bypass,
    output logic                               count_prot_overflow
);

  localparam int unsigned SET_BITS = $clog2(NUM_SETS);
  localparam int unsigned INDEX_W = (NUM_WAYS > 1) ? $clog2(NUM_WAYS) : 1;
  localparam logic [RRPV_W-1:0] INSERT_RRPV = RRPV_W'(2);
  localparam logic [RRPV_W-1:0] MAX_RRPV = '1;
  localparam logic [AGE_W-1:0] MAX_AGE = '1;

  // ==========================================================================
  // Way vectors
  // ==========================================================================
  logic [NUM_WAYS-1:0]             valid_ways;
  logic [NUM_WAYS-1:0]             dirty_ways;
  logic [NUM_WAYS-1:0]             pending_ways;
  logic [NUM_WAYS-1:0]             protected_ways;
  logic [NUM_WAYS-1:0]             owned_ways;
  logic [NUM_WAYS-1:0][RRPV_W-1:0] rrpv_ways;
  logic [NUM_WAYS-1:0]             prefetched_ways;

  for (genvar w = 0; w < NUM_WAYS; w++) begin : g_way_vector
    assign valid_ways[w]      = tags[w].valid;
    assign dirty_ways[w]      = tags[w].dirty;
    assign pending_ways[w]    = states[w].pending;
    assign protected_ways[w]  = states[w].prot;
    assign owned_ways[w]      = (tags[w].owner == req.stamp.part);
    assign rrpv_ways[w]       = states[w].rrpv;
    assign prefetched_ways[w] = states[w].prefetched;
  end

  // ==========================================================================
  // Hit
  // ==========================================================================
  logic                is_request;
  logic                is_prefetch;
  logic                is_write;
  logic [NUM_WAYS-1:0] hit_onehot;
  logic [ INDEX_W-1:0] hit_index;
  logic                tag_match;
  logic                match_pending;
  logic                tag_hit;

  assign is_request = (op == OP_READ) | (op == OP_WRITE);
  assign is_prefetch = (op == OP_PREFETCH);
  assign is_write = req.write;

  mnd_prio_enc #(
      .N(NUM_WAYS)
  ) u_hit (
      .bits  (match),
      .onehot(hit_onehot),
      .index (hit_index),
      .valid (tag_match)
  );

  assign match_pending = |(match & pending_ways);
  assign tag_hit       = tag_match & ~match_pending;
  assign line_dirty    = |(hit_onehot & dirty_ways);

  // ==========================================================================
  // Victim
  // ==========================================================================
  // A candidate is in the request's way mask, owned by its partition or
  // invalid when partitioning is on, and neither pending, protected nor in
  // flight.
  logic [NUM_WAYS-1:0] candidates;
  logic                victim_found;
  logic [NUM_WAYS-1:0] victim_onehot;
  logic [   WAY_W-1:0] victim_way;
  logic [  RRPV_W-1:0] age_step;

  for (genvar w = 0; w < NUM_WAYS; w++) begin : g_candidate
    assign candidates[w] = req.stamp.cfg.way_mask[w] &
        (~req.stamp.part_en | ~valid_ways[w] | owned_ways[w]) &
        ~pending_ways[w] & ~protected_ways[w] & ~inflight_busy_ways[w];
  end

  mnd_victim_select #(
      .NUM_WAYS(NUM_WAYS)
  ) u_victim (
      .candidates   (candidates),
      .valid        (valid_ways),
      .rrpv         (rrpv_ways),
      .found        (victim_found),
      .victim_onehot(victim_onehot),
      .victim_way   (victim_way),
      .age_step     (age_step)
  );

  logic [LINE_ADDR_W-1:0] alloc_victim_line;
  logic [     PART_W-1:0] alloc_victim_owner;

  always_comb begin
    logic [TAG_W-1:0] victim_tag;
    victim_tag         = '0;
    alloc_victim_owner = '0;
    for (int w = 0; w < NUM_WAYS; w++) begin
      if (victim_onehot[w]) begin
        victim_tag         = tags[w].tag;
        alloc_victim_owner = tags[w].owner;
      end
    end
    alloc_victim_line = (LINE_ADDR_W'(victim_tag) << SET_BITS) | LINE_ADDR_W'(set[SET_BITS-1:0]);
  end

  // ==========================================================================
  // Maintenance visit
  // ==========================================================================
  logic                      is_maint;
  logic                      maint_replay;
  logic                      maint_park;
  logic                      maint_park_mshr;
  logic                      maint_writeback;
  logic       [  PART_W-1:0] maint_owner;
  logic       [   WAY_W-1:0] maint_way;
  mnd_tag_t   [NUM_WAYS-1:0] maint_tags;
  mnd_state_t [NUM_WAYS-1:0] maint_states;

  assign is_maint = (op == OP_MAINT);

  mnd_lookup_maint #(
      .NUM_SETS(NUM_SETS),
      .NUM_WAYS(NUM_WAYS)
  ) u_maint (
      .active            (valid & is_maint),
      .maint_op          (inject.maint_op),
      .first_way         (inject.way),
      .set               (set),
      .tags              (tags),
      .states            (states),
      .selected          (maint_selected),
      .inflight_busy_ways(inflight_busy_ways),
      .hold_full         (maint_hold_full),
      .mshr_alloc_ok     (mshr_alloc_spare & ~mshr_waiter),
      .replay            (maint_replay),
      .park              (maint_park),
      .park_mshr         (maint_park_mshr),
      .writeback         (maint_writeback),
      .writeback_way     (maint_way),
      .writeback_line    (maint_line),
      .writeback_owner   (maint_owner),
      .again             (maint_again),
      .next_way          (maint_next_way),
      .next_tags         (maint_tags),
      .next_states       (maint_states)
  );

  logic alloc_victim_dirty;

  assign alloc_victim_dirty = |(victim_onehot & valid_ways & dirty_ways);

  assign maint_hold = go & is_maint & maint_writeback;
  assign victim_dirty = is_maint ? maint_writeback : alloc_victim_dirty;
  assign victim_line = is_maint ? maint_line : alloc_victim_line;
  assign victim_owner = is_maint ? maint_owner : alloc_victim_owner;

  // ==========================================================================
  // Protection
  // ==========================================================================
  // A stash by the owner of the matched way, whether it hits or merges into
  // the owner's fill, sets the line's protection as an allocation would.
  logic stash;
  logic stash_protect;
  logic match_owned;
  logic match_held;
  logic restash_fits;

  assign stash = is_write & req.stash & req.stamp.cfg.stash_en;
  assign stash_protect = stash & (req.readers != '0) & (req.stamp.cfg.max_age != '0);
  assign match_owned = |(hit_onehot & owned_ways);

  // The matched way itself does not count against the cap when it is
  // already protected
  assign match_held = |(hit_onehot & protected_ways & owned_ways);
  assign restash_fits = match_held ? cap_room_held : cap_room;

  // ==========================================================================
  // Decision
  // ==========================================================================
  // The MSHR answers arrive late in the cycle, so they only steer the final
  // selects below; everything else is prepared from registered inputs.
  logic allocate_policy;
  logic full_write;
  logic nofill_ready;
  logic needs_mshr;
  logic replay_request;
  logic park_request;
  logic new_miss;
  logic merge;
  logic allocate;
  logic bypass;
  logic poisoned_read;
  logic scrub_go;
  logic refetch_fixup;
  logic refetch_wait;

  assign allocate_policy = is_write ? (req.stamp.cfg.write_alloc |
                                       (req.stash & req.stamp.cfg.stash_en)) :
      req.stamp.cfg.read_alloc;

  // A write of the whole line allocates without a fill. It takes an
  // in-flight entry as a write hit does, and an MSHR only for a dirty
  // victim's write-back.
  assign full_write = is_write & req.full;
  assign nofill_ready = ~tag_match & full_write & allocate_policy & victim_found;
  assign needs_mshr = ~nofill_ready | alloc_victim_dirty;

  assign replay_request = inflight_line_busy | replay_marker |
      (~mshr_match & (match_pending | ((tag_hit | nofill_ready) & inflight_full)));

  assign new_miss = ~mshr_match & ~tag_match;

  assign park_request = ~replay_request & (park_marker | (mshr_match & ~mshr_merge_ok) |
                                           (new_miss & needs_mshr &
                                            (~mshr_alloc_spare | mshr_waiter)));

  // A refetch fix-up needs an MSHR for the line and waits in the replay
  // queue until one is free. It may take the entry that requests and visits
  // leave free, and it ignores the MSHR waiters, so it gets an MSHR within
  // one MSHR lifetime. The in-flight entry of its read keeps every other
  // request of the line behind it meanwhile.
  assign refetch_fixup = (op == OP_FIXUP) & (inject.fixup == FIXUP_REFETCH);
  assign refetch_wait = refetch_fixup & ~mshr_alloc_ok;

  // A prefetch is decided by the first rule that applies and never replays
  // or parks. The rules after the poison check come from registers, so the
  // late answers only steer the last two selects.
  logic         pf_present;
  logic         pf_early_ok;
  mnd_pf_drop_e pf_early_reason;
  logic         pf_alloc;

  assign pf_present = tag_match | mshr_match | inflight_line_busy | replay_marker | park_marker;

  always_comb begin
    pf_early_ok     = 1'b0;
    pf_early_reason = PF_DROP_NONE;
    if (!req.stamp.cfg.read_alloc) begin
      pf_early_reason = PF_DROP_NO_ALLOC;
    end else if (!victim_found) begin
      pf_early_reason = PF_DROP_NO_VICTIM;
    end else if (!pf_free_ok) begin
      pf_early_reason = PF_DROP_MSHR_FREE;
    end else if (mshr_waiter || waiter_ahead) begin
      pf_early_reason = PF_DROP_MSHR_WAITER;
    end else if (!pf_slice_room) begin
      pf_early_reason = PF_DROP_SLICE_CAP;
    end else if (!pf_part_room[req.stamp.part]) begin
      pf_early_reason = PF_DROP_PART_CAP;
    end else begin
      pf_early_ok = 1'b1;
    end
  end

  assign pf_alloc = is_prefetch & ~pf_present & ~poisoned & pf_early_ok;
  assign pf_valid = valid & is_prefetch;

  always_comb begin
    pf_kind   = PF_EVT_DROPPED;
    pf_reason = PF_DROP_NONE;
    if (pf_present) begin
      pf_kind = PF_EVT_PRESENT;
    end else if (poisoned) begin
      pf_reason = PF_DROP_POISON;
    end else if (pf_early_ok) begin
      pf_kind = PF_EVT_FILLED;
    end else begin
      pf_reason = pf_early_reason;
    end
  end

  assign go = valid & (is_request ? (~replay_request & ~park_request) :
                       is_prefetch ? pf_alloc : ~(maint_replay | maint_park | refetch_wait));
  assign replay = (valid & is_request & replay_request) | maint_replay | (valid & refetch_wait);
  assign park = (valid & is_request & park_request) | maint_park;
  assign park_mshr = (valid & is_request & park_request & ~park_marker & new_miss & needs_mshr) |
      maint_park_mshr;

  // A read of a poisoned line is served as a miss whose fill answers SLVERR
  assign poisoned_read = is_request & ~is_write & poisoned;

  // A scrub rewrites its row only while the line is still in the way it was
  // read from and no hit of the line is in flight, so it never overwrites a
  // newer write. Otherwise it is a no-op.
  assign scrub_go = (op == OP_SCRUB) & tag_hit & (WAY_W'(hit_index) == inject.way) &
      ~inflight_line_busy & ~inflight_full;

  assign merge = is_request & mshr_match;
  assign hit = (is_request & ~mshr_match & tag_hit) | scrub_go;
  assign allocate = is_request & new_miss & allocate_policy & victim_found;
  assign nofill = allocate & full_write;
  assign bypass = is_request & new_miss & ~allocate;

  always_comb begin
    if (is_prefetch) begin
      outcome = pf_alloc ? SER_MISS_ALLOC : SER_OTHER;
      way     = pf_alloc ? victim_way : '0;
    end else if (!is_request) begin
      outcome = scrub_go ? SER_HIT : SER_OTHER;
      way     = is_maint ? maint_way : inject.way;
    end else if (merge) begin
      outcome = SER_MISS_MERGE;
      way     = WAY_W'(hit_index);
    end else if (hit) begin
      outcome = SER_HIT;
      way     = WAY_W'(hit_index);
    end else if (allocate) begin
      outcome = SER_MISS_ALLOC;
      way     = victim_way;
    end else begin
      outcome = SER_BYPASS;
      way     = '0;
    end
    if (poisoned_read) begin
      outcome = SER_POISONED;
    end
  end

  // ==========================================================================
  // MSHR command
  // ==========================================================================
  logic fill_fixup;

  assign fill_fixup = (op == OP_FIXUP) &&
      (inject.fixup == FIXUP_FILL_DONE || inject.fixup == FIXUP_FILL_ERROR);

  always_comb begin
    mshr_cmd_valid = go & ((is_request & ~hit & ~(nofill & ~alloc_victim_dirty)) | fill_fixup |
                           refetch_fixup | (is_maint & maint_writeback) | is_prefetch);
    mshr_id = '0;
    if (is_prefetch) begin
      mshr_cmd = MSHR_ALLOC_FILL;
    end else if (is_maint) begin
      mshr_cmd = MSHR_CLEAN;
    end else if (!is_request) begin
      mshr_cmd = refetch_fixup ? MSHR_REFETCH : MSHR_RETIRE;
      mshr_id  = inject.mshr;
    end else if (merge) begin
      mshr_cmd = MSHR_MERGE;
      mshr_id  = mshr_match_id;
    end else if (allocate) begin
      mshr_cmd = nofill ? MSHR_WRITEBACK : MSHR_ALLOC_FILL;
    end else begin
      mshr_cmd = is_write ? MSHR_BYPASS_WRITE : MSHR_BYPASS_READ;
    end
  end

  // Reads that do not hit get their data from the MSHR file, so their
  // response space goes back; a write keeps it for its acknowledgement. A
  // refetched store was acknowledged as a hit and has no space left.
  assign rsp_give = (is_request & (replay | park | (go & ~is_write & ~hit))) |
      (go & refetch_fixup & ~inject.dirty);
  assign wack = go & is_request & is_write;

  // ==========================================================================
  // Row updates
  // ==========================================================================
  mnd_tag_t   [NUM_WAYS-1:0] hit_tags;
  mnd_state_t [NUM_WAYS-1:0] hit_states;
  mnd_state_t [NUM_WAYS-1:0] merge_states;
  mnd_tag_t   [NUM_WAYS-1:0] alloc_tags;
  mnd_state_t [NUM_WAYS-1:0] alloc_states;
  mnd_tag_t   [NUM_WAYS-1:0] inject_tags;
  mnd_state_t [NUM_WAYS-1:0] inject_states;
  logic                      restash;
  logic                      restash_protect;
  logic                      restash_overflow;
  logic                      alloc_protect;
  logic                      alloc_overflow;

  // A stash protects its line unless the partition already holds the cap
  assign restash          = stash & match_owned;
  assign restash_protect  = stash_protect & match_owned & restash_fits;
  assign restash_overflow = stash_protect & match_owned & ~restash_fits;
  assign alloc_protect    = stash_protect & cap_room;
  assign alloc_overflow   = stash_protect & ~cap_room;

  // Owner's stash on its own line: new count and age 0, or unprotected
  function automatic mnd_state_t restashed(input mnd_state_t state, input logic protect,
                                           input logic [READERS_W-1:0] readers);
    mnd_state_t next;
    next         = state;
    next.prot    = protect;
    next.readers = protect ? readers : '0;
    next.age     = '0;
    return next;
  endfunction

  // Hit: RRPV to zero, dirty on a write, reader count on another partition's
  // read, protection on a stash write by the owner. A read of a poisoned line
  // delivers no data, so it takes no reader.
  always_comb begin
    hit_tags   = tags;
    hit_states = states;
    for (int w = 0; w < NUM_WAYS; w++) begin
      if (hit_onehot[w]) begin
        hit_states[w].rrpv       = '0;
        hit_states[w].prefetched = 1'b0;
        if (is_write) begin
          hit_tags[w].dirty = 1'b1;
          if (restash) begin
            hit_states[w] = restashed(hit_states[w], restash_protect, req.readers);
          end
        end else if (!poisoned_read && states[w].prot && !owned_ways[w] &&
                     states[w].readers != '0) begin
          hit_states[w].readers = states[w].readers - 1'b1;
          if (states[w].readers == READERS_W'(1)) begin
            hit_states[w].prot = 1'b0;
          end
        end
      end
    end
  end

  // Merge: a stash by the owner protects the pending way. Reads merged after
  // it are counted by the MSHR file and applied by the fill-done fix-up.
  always_comb begin
    merge_states = states;
    for (int w = 0; w < NUM_WAYS; w++) begin
      if (hit_onehot[w] && restash) begin
        merge_states[w] = restashed(states[w], restash_protect, req.readers);
      end
    end
  end

  // Allocation: the victim takes the new line, with its fill pending unless
  // the write covers it whole, and the other valid candidates age by the
  // step the victim choice needed
  always_comb begin
    alloc_tags   = tags;
    alloc_states = states;
    for (int w = 0; w < NUM_WAYS; w++) begin
      if (victim_onehot[w]) begin
        alloc_tags[w].valid        = 1'b1;
        alloc_tags[w].dirty        = full_write;
        alloc_tags[w].owner        = req.stamp.part;
        alloc_tags[w].tag          = line_tag(req.line, SET_BITS);
        alloc_states[w].rrpv       = INSERT_RRPV;
        alloc_states[w].pending    = ~full_write;
        alloc_states[w].prot       = alloc_protect;
        alloc_states[w].readers    = alloc_protect ? req.readers : '0;
        alloc_states[w].age        = '0;
        alloc_states[w].prefetched = 1'b0;
      end else if (candidates[w] && valid_ways[w]) begin
        alloc_states[w].rrpv = ((MAX_RRPV - states[w].rrpv) < age_step) ? MAX_RRPV :
            states[w].rrpv + age_step;
      end
    end
  end

  // Injected operations
  always_comb begin
    inject_tags   = tags;
    inject_states = states;
    for (int w = 0; w < NUM_WAYS; w++) begin
      case (op)
        OP_FIXUP: begin
          if (inject.way == WAY_W'(w)) begin
            case (inject.fixup)
              // An unused prefetch's line goes in as the set's first victim
              FIXUP_FILL_DONE: begin
                inject_states[w].pending    = 1'b0;
                inject_states[w].prefetched = inject.prefetched;
                if (inject.prefetched) begin
                  inject_states[w].rrpv = MAX_RRPV;
                end
                inject_tags[w].dirty = tags[w].dirty | inject.dirty;
                if (MERGE_COUNT_W'(states[w].readers) <= inject.merged_reads) begin
                  inject_states[w].prot    = 1'b0;
                  inject_states[w].readers = '0;
                end else begin
                  inject_states[w].readers = states[w].readers - READERS_W'(inject.merged_reads);
                end
              end
              // The way keeps its line with the fill pending, so requests of
              // the line merge into the refetch's MSHR. A refetched store's
              // bytes ride in that MSHR, and its fill-done fix-up sets dirty.
              // The refetch drops any stash hint, so protection that a stash
              // hit set before the error was found is cleared here.
              FIXUP_REFETCH: begin
                inject_tags[w].dirty        = 1'b0;
                inject_states[w].prefetched = 1'b0;
                inject_states[w].pending    = 1'b1;
                inject_states[w].prot       = 1'b0;
                inject_states[w].readers    = '0;
              end
              FIXUP_FILL_ERROR, FIXUP_INVALIDATE: begin
                inject_tags[w].valid        = 1'b0;
                inject_states[w].prefetched = 1'b0;
                inject_tags[w].dirty        = 1'b0;
                inject_states[w].pending    = 1'b0;
                inject_states[w].prot       = 1'b0;
                inject_states[w].readers    = '0;
              end
              default: begin
              end
            endcase
          end
        end
        OP_SWEEP: begin
          if (valid_ways[w] && states[w].prot && inject.sweep_parts[tags[w].owner]) begin
            logic [AGE_W-1:0] next_age;
            next_age = (states[w].age == MAX_AGE) ? MAX_AGE : states[w].age + 1'b1;
            inject_states[w].age = next_age;
            if (next_age >= max_age[tags[w].owner]) begin
              inject_states[w].prot    = 1'b0;
              inject_states[w].readers = '0;
            end
          end
        end
        default: begin
        end
      endcase
    end
  end

  // Late select
  always_comb begin
    if (is_maint) begin
      next_tags   = maint_tags;
      next_states = maint_states;
    end else if (is_prefetch) begin
      next_tags   = pf_alloc ? alloc_tags : tags;
      next_states = pf_alloc ? alloc_states : states;
    end else if (!is_request) begin
      next_tags   = inject_tags;
      next_states = inject_states;
    end else if (hit) begin
      next_tags   = hit_tags;
      next_states = hit_states;
    end else if (merge) begin
      next_tags   = tags;
      next_states = merge_states;
    end else if (allocate) begin
      next_tags   = alloc_tags;
      next_states = alloc_states;
    end else begin
      next_tags   = tags;
      next_states = states;
    end
  end

  // ==========================================================================
  // Counter event
  // ==========================================================================
  // A merge into a bypass MSHR is served without allocating, so it counts
  // as a bypass
  assign count_valid         = go & is_request;

  // A demand read hit on a line a prefetch brought in, before any other
  // demand request used it
  assign useful_hit          = go & hit & is_request & ~is_write & |(hit_onehot & prefetched_ways);
  assign count_hit           = hit & ~poisoned_read;
  assign count_miss          = (merge & ~mshr_match_bypass) | allocate | poisoned_read;
  assign count_bypass        = ((merge & mshr_match_bypass) | bypass) & ~poisoned_read;
  assign count_prot_overflow = ((hit | merge) & restash_overflow) | (allocate & alloc_overflow);

endmodule

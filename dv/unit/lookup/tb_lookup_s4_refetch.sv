// ============================================================================
// tb_lookup_s4_refetch.sv : S4 rules of refetches and prefetches
// ============================================================================

module tb_lookup_s4_refetch;
  import mnd_pkg::*;

  // ==========================================================================
  // Geometry and settings
  // ==========================================================================
  localparam int unsigned NUM_SETS = 64;
  localparam int unsigned NUM_WAYS = 16;
  localparam int unsigned SET_BITS = $clog2(NUM_SETS);
  localparam int unsigned SET = 21;
  localparam int unsigned OWNER = 5;
  localparam int unsigned OTHER = 6;
  localparam int unsigned READERS = 3;

  logic        clk;
  int unsigned errors;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ==========================================================================
  // S4 under test
  // ==========================================================================
  logic                               valid;
  mnd_op_e                            op;
  mnd_req_t                           req;
  mnd_inject_t                        inject;
  logic             [      SET_W-1:0] set;
  mnd_tag_t         [   NUM_WAYS-1:0] tags;
  mnd_state_t       [   NUM_WAYS-1:0] states;
  logic             [   NUM_WAYS-1:0] match;
  logic             [      AGE_W-1:0] max_age             [NUM_PARTS];
  logic                               go;
  logic                               replay;
  logic                               park;
  logic                               park_mshr;
  logic                               hit;
  logic                               nofill;
  mnd_ser_outcome_e                   outcome;
  logic             [      WAY_W-1:0] way;
  logic                               line_dirty;
  logic                               mshr_cmd_valid;
  mnd_mshr_cmd_e                      mshr_cmd;
  logic             [     MSHR_W-1:0] mshr_id;
  logic                               victim_dirty;
  logic             [LINE_ADDR_W-1:0] victim_line;
  logic             [     PART_W-1:0] victim_owner;
  logic                               rsp_give;
  logic                               wack;
  logic                               maint_hold;
  logic             [LINE_ADDR_W-1:0] maint_line;
  logic                               maint_again;
  logic             [      WAY_W-1:0] maint_next_way;
  mnd_tag_t         [   NUM_WAYS-1:0] next_tags;
  mnd_state_t       [   NUM_WAYS-1:0] next_states;
  logic                               count_valid;
  logic                               count_hit;
  logic                               count_miss;
  logic                               count_bypass;
  logic                               count_prot_overflow;
  logic             [   PROT_CAP_W:0] owned_protected;
  logic                               pf_valid;
  mnd_pf_evt_e                        pf_kind;
  mnd_pf_drop_e                       pf_reason;
  logic                               useful_hit;

  // Conflict and MSHR answers, quiet unless a round sets them
  logic                               inflight_line_busy;
  logic             [   NUM_WAYS-1:0] inflight_busy_ways;
  logic                               replay_marker;
  logic                               park_marker;
  logic                               mshr_waiter;
  logic                               mshr_match;
  logic                               poisoned;
  logic                               pf_free_ok;
  logic                               pf_slice_room;
  logic             [  NUM_PARTS-1:0] pf_part_room;
  logic                               waiter_ahead;
  logic             [   NUM_WAYS-1:0] maint_selected;

  mnd_lookup_s4 #(
      .NUM_SETS(NUM_SETS),
      .NUM_WAYS(NUM_WAYS)
  ) u_s4 (
      .valid              (valid),
      .op                 (op),
      .req                (req),
      .inject             (inject),
      .set                (set),
      .tags               (tags),
      .states             (states),
      .match              (match),
      .inflight_line_busy (inflight_line_busy),
      .inflight_busy_ways (inflight_busy_ways),
      .inflight_full      (1'b0),
      .replay_marker      (replay_marker),
      .park_marker        (park_marker),
      .mshr_waiter        (mshr_waiter),
      .mshr_match         (mshr_match),
      .mshr_match_id      ('0),
      .mshr_match_bypass  (1'b0),
      .mshr_merge_ok      (1'b1),
      .mshr_alloc_ok      (1'b1),
      .mshr_alloc_spare   (1'b1),
      .poisoned           (poisoned),
      .pf_free_ok         (pf_free_ok),
      .pf_slice_room      (pf_slice_room),
      .pf_part_room       (pf_part_room),
      .waiter_ahead       (waiter_ahead),
      .cap_room           (owned_protected < req.stamp.cfg.prot_cap),
      .cap_room_held      (owned_protected <= req.stamp.cfg.prot_cap),
      .max_age            (max_age),
      .maint_selected     (maint_selected),
      .maint_hold_full    (1'b0),
      .go                 (go),
      .replay             (replay),
      .park               (park),
      .park_mshr          (park_mshr),
      .hit                (hit),
      .nofill             (nofill),
      .outcome            (outcome),
      .way                (way),
      .line_dirty         (line_dirty),
      .mshr_cmd_valid     (mshr_cmd_valid),
      .mshr_cmd           (mshr_cmd),
      .mshr_id            (mshr_id),
      .victim_dirty       (victim_dirty),
      .victim_line        (victim_line),
      .victim_owner       (victim_owner),
      .rsp_give           (rsp_give),
      .wack               (wack),
      .pf_valid           (pf_valid),
      .pf_kind            (pf_kind),
      .pf_reason          (pf_reason),
      .useful_hit         (useful_hit),
      .maint_hold         (maint_hold),
      .maint_line         (maint_line),
      .maint_again        (maint_again),
      .maint_next_way     (maint_next_way),
      .next_tags          (next_tags),
      .next_states        (next_states),
      .count_valid        (count_valid),
      .count_hit          (count_hit),
      .count_miss         (count_miss),
      .count_bypass       (count_bypass),
      .count_prot_overflow(count_prot_overflow)
  );

  // Row compare and cap count, as S3 would give them
  always_comb begin
    owned_protected = '0;
    for (int w = 0; w < NUM_WAYS; w++) begin
      match[w] = tags[w].valid & (tags[w].tag == line_tag(req.line, SET_BITS));
      if (tags[w].valid && states[w].prot && tags[w].owner == req.stamp.part) begin
        owned_protected = owned_protected + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Stimulus helpers
  // ==========================================================================
  function automatic logic [LINE_ADDR_W-1:0] make_line(input int unsigned tag);
    return (LINE_ADDR_W'(tag) << SET_BITS) | LINE_ADDR_W'(SET);
  endfunction

  // Partition 5 owns way 0 alone and stashes, partition 6 holds ways 8 to 15
  function automatic mnd_stamp_t stamp_of(input int unsigned part);
    mnd_stamp_t stamp;
    stamp                 = '0;
    stamp.part            = PART_W'(part);
    stamp.part_en         = 1'b1;
    stamp.cfg.read_alloc  = 1'b1;
    stamp.cfg.write_alloc = (part == OWNER);
    stamp.cfg.stash_en    = (part == OWNER);
    stamp.cfg.prot_cap    = PROT_CAP_W'(8);
    stamp.cfg.max_age     = AGE_W'(15);
    stamp.cfg.way_mask    = (part == OWNER) ? MAX_WAYS'(16'h0001) : MAX_WAYS'(16'hFF00);
    return stamp;
  endfunction

  // Row of the set: way 0 holds a clean line of partition 5, ways 8 to 15
  // hold lines of partition 6
  task automatic load_row(input logic [LINE_ADDR_W-1:0] line);
    for (int w = 0; w < NUM_WAYS; w++) begin
      tags[w]        = '0;
      states[w]      = '0;
      states[w].rrpv = RRPV_W'(2);
      if (w >= 8) begin
        tags[w].valid = 1'b1;
        tags[w].owner = PART_W'(OTHER);
        tags[w].tag   = line_tag(make_line(100 + w), SET_BITS);
      end
    end
    tags[0].valid = 1'b1;
    tags[0].owner = PART_W'(OWNER);
    tags[0].tag   = line_tag(line, SET_BITS);
  endtask

  // One operation through S4; the row written in S5 becomes the set's row
  logic          step_cmd_valid;
  mnd_mshr_cmd_e step_cmd;

  task automatic step(input mnd_op_e step_op, input mnd_req_t step_req,
                      input mnd_inject_t step_inject);
    valid  = 1'b1;
    op     = step_op;
    req    = step_req;
    inject = step_inject;
    #1;
    if (!go) begin
      $error("%s did not go", step_op.name());
      errors++;
    end
    step_cmd_valid = mshr_cmd_valid;
    step_cmd       = mshr_cmd;
    @(posedge clk);
    tags   = next_tags;
    states = next_states;
    valid  = 1'b0;
  endtask

  function automatic mnd_req_t request(input logic [LINE_ADDR_W-1:0] line, input bit write,
                                       input bit stash);
    mnd_req_t value;
    value            = '0;
    value.line       = line;
    value.write      = write;
    value.beats      = 2'b01;
    value.first_beat = 1'b0;
    value.stash      = stash;
    value.readers    = stash ? READERS_W'(READERS) : '0;
    value.stamp      = stamp_of(OWNER);
    return value;
  endfunction

  function automatic mnd_inject_t fixup(input mnd_fixup_e kind, input logic [LINE_ADDR_W-1:0] line,
                                        input bit store);
    mnd_inject_t value;
    value       = '0;
    value.op    = OP_FIXUP;
    value.fixup = kind;
    value.line  = line;
    value.set   = SET_W'(SET);
    value.way   = '0;
    value.dirty = store;
    value.part  = PART_W'(OWNER);
    return value;
  endfunction

  task automatic expect_way0(input bit prot, input int unsigned readers, input bit pending,
                             input string why);
    if (states[0].prot != prot || states[0].readers != READERS_W'(readers) ||
        states[0].pending != pending) begin
      $error("%s: way 0 prot %0d readers %0d pending %0d, expected %0d %0d %0d", why,
             states[0].prot, states[0].readers, states[0].pending, prot, readers, pending);
      errors++;
    end
  endtask

  // ==========================================================================
  // Rounds
  // ==========================================================================
  // A store with the stash hint hits clean line A, or an owner's read hits A
  // while an earlier stash keeps it protected. The access finds an
  // uncorrectable word, the refetch fills A, and the owner then misses on
  // line B of the set: B must evict A, as the refetch drops protection.
  task automatic refetch_round(input bit store, input bit stash);
    logic  [LINE_ADDR_W-1:0] line_a;
    logic  [LINE_ADDR_W-1:0] line_b;
    string                   name;
    name   = $sformatf("%s%s", store ? "store" : "read", stash ? " of a stashed line" : "");
    line_a = make_line(7);
    line_b = make_line(9);
    load_row(line_a);

    // Hit on A
    if (store) begin
      step(OP_WRITE, request(line_a, 1'b1, stash), '0);
      expect_way0(stash, stash ? READERS : 0, 1'b0, {name, ": store hit"});
    end else begin
      states[0].prot    = stash;
      states[0].readers = stash ? READERS_W'(READERS) : '0;
      step(OP_READ, request(line_a, 1'b0, 1'b0), '0);
      expect_way0(stash, stash ? READERS : 0, 1'b0, {name, ": owner read hit"});
    end

    // Refetch fix-up and the refill
    step(OP_FIXUP, '0, fixup(FIXUP_REFETCH, line_a, store));
    if (!step_cmd_valid || step_cmd != MSHR_REFETCH) begin
      $error("%s: refetch fix-up sent no MSHR_REFETCH", name);
      errors++;
    end
    expect_way0(1'b0, 0, 1'b1, {name, ": refetch fix-up"});
    step(OP_FIXUP, '0, fixup(FIXUP_FILL_DONE, line_a, store));
    expect_way0(1'b0, 0, 1'b0, {name, ": fill done"});
    if (tags[0].dirty != store) begin
      $error("%s: refilled line dirty %0d", name, tags[0].dirty);
      errors++;
    end

    // Owner's miss on B
    valid  = 1'b1;
    op     = OP_READ;
    req    = request(line_b, 1'b0, 1'b0);
    inject = '0;
    #1;
    if (outcome != SER_MISS_ALLOC || way != '0 || victim_dirty != store) begin
      $error("%s: read of B %s in way %0d with victim dirty %0d, expected SER_MISS_ALLOC in way 0",
             name, outcome.name(), way, victim_dirty);
      errors++;
    end
    @(posedge clk);
    valid = 1'b0;
  endtask

  // ==========================================================================
  // Prefetch rules
  // ==========================================================================
  // The expected outcome follows the rule table of the lookup, first rule
  // that applies, and the victim follows the demand-miss rules: the lowest
  // invalid candidate, else the lowest candidate with the highest RRPV.
  int unsigned pf_checks;
  int unsigned pf_filled;
  int unsigned pf_reason_seen  [mnd_pf_drop_e];
  int unsigned pf_present_seen;

  function automatic logic [NUM_WAYS-1:0] model_candidates();
    logic [NUM_WAYS-1:0] result;
    for (int w = 0; w < NUM_WAYS; w++) begin
      result[w] = req.stamp.cfg.way_mask[w] && !states[w].pending && !states[w].prot &&
          !inflight_busy_ways[w] &&
          (!req.stamp.part_en || !tags[w].valid || tags[w].owner == req.stamp.part);
    end
    return result;
  endfunction

  function automatic int model_victim(input logic [NUM_WAYS-1:0] candidates);
    int best;
    best = -1;
    for (int w = 0; w < NUM_WAYS; w++) begin
      if (candidates[w] && !tags[w].valid) return w;
    end
    for (int w = 0; w < NUM_WAYS; w++) begin
      if (candidates[w] && (best < 0 || states[w].rrpv > states[best].rrpv)) best = w;
    end
    return best;
  endfunction

  task automatic model_prefetch(output mnd_pf_evt_e kind, output mnd_pf_drop_e reason);
    kind   = PF_EVT_DROPPED;
    reason = PF_DROP_NONE;
    if ((|match) || mshr_match || inflight_line_busy || replay_marker || park_marker) begin
      kind = PF_EVT_PRESENT;
    end else if (poisoned) begin
      reason = PF_DROP_POISON;
    end else if (!req.stamp.cfg.read_alloc) begin
      reason = PF_DROP_NO_ALLOC;
    end else if (model_candidates() == '0) begin
      reason = PF_DROP_NO_VICTIM;
    end else if (!pf_free_ok) begin
      reason = PF_DROP_MSHR_FREE;
    end else if (mshr_waiter || waiter_ahead) begin
      reason = PF_DROP_MSHR_WAITER;
    end else if (!pf_slice_room) begin
      reason = PF_DROP_SLICE_CAP;
    end else if (!pf_part_room[req.stamp.part]) begin
      reason = PF_DROP_PART_CAP;
    end else begin
      kind = PF_EVT_FILLED;
    end
  endtask

  task automatic pf_fail(input string what);
    $error("prefetch %0d: %s", pf_checks, what);
    errors++;
  endtask

  function automatic mnd_req_t prefetch_req(input logic [LINE_ADDR_W-1:0] line,
                                            input int unsigned part);
    mnd_req_t value;
    value           = '0;
    value.line      = line;
    value.port      = PORT_W'($urandom_range(MAX_PORTS - 1));
    value.stamp     = stamp_of(part);
    value.stamp.gen = 1'($urandom);
    return value;
  endfunction

  // One random prefetch against a random row and random answers
  task automatic prefetch_rule_round();
    int unsigned                    part;
    logic         [LINE_ADDR_W-1:0] line;
    mnd_pf_evt_e                    kind;
    mnd_pf_drop_e                   reason;
    int                             victim;
    mnd_tag_t     [   NUM_WAYS-1:0] pf_tags;
    mnd_state_t   [   NUM_WAYS-1:0] pf_states;
    logic         [      WAY_W-1:0] pf_way;
    logic                           pf_victim_dirty;
    logic         [LINE_ADDR_W-1:0] pf_victim_line;

    part = $urandom_range(NUM_PARTS - 1);
    for (int w = 0; w < NUM_WAYS; w++) begin
      tags[w]   = '0;
      states[w] = '0;
      if ($urandom_range(99) < 80) begin
        tags[w].valid = 1'b1;
        tags[w].dirty = 1'($urandom);
        tags[w].owner = PART_W'($urandom_range(NUM_PARTS - 1));
        tags[w].tag = line_tag(make_line(200 + w), SET_BITS);
        states[w].rrpv = RRPV_W'($urandom);
        states[w].pending = ($urandom_range(99) < 10);
        states[w].prefetched = 1'($urandom);
        if ($urandom_range(99) < 15) begin
          states[w].prot    = 1'b1;
          states[w].readers = READERS_W'($urandom_range(1, 3));
        end
      end
    end
    line = make_line(($urandom_range(99) < 25) ? 200 + $urandom_range(NUM_WAYS - 1) : 300);

    valid = 1'b1;
    op = OP_PREFETCH;
    inject = '0;
    req = prefetch_req(line, part);
    req.stamp.part_en = 1'($urandom);
    req.stamp.cfg.read_alloc = ($urandom_range(99) < 90);
    req.stamp.cfg.way_mask = ($urandom_range(99) < 10) ? '0 : MAX_WAYS'($urandom);
    inflight_line_busy = ($urandom_range(99) < 8);
    inflight_busy_ways = ($urandom_range(99) < 30) ? NUM_WAYS'($urandom) : '0;
    replay_marker = ($urandom_range(99) < 8);
    park_marker = ($urandom_range(99) < 8);
    mshr_match = ($urandom_range(99) < 8);
    poisoned = ($urandom_range(99) < 10);
    pf_free_ok = ($urandom_range(99) < 85);
    mshr_waiter = ($urandom_range(99) < 8);
    waiter_ahead = ($urandom_range(99) < 8);
    pf_slice_room = ($urandom_range(99) < 85);
    pf_part_room = NUM_PARTS'($urandom) | NUM_PARTS'($urandom);
    #1;

    pf_checks++;
    model_prefetch(kind, reason);
    if (kind == PF_EVT_PRESENT) pf_present_seen++;
    else pf_reason_seen[reason]++;
    if (!pf_valid || pf_kind != kind || pf_reason != reason) begin
      pf_fail($sformatf(
              "outcome %s %s, expected %s %s",
              pf_kind.name(),
              pf_reason.name(),
              kind.name(),
              reason.name()
              ));
    end
    if (replay || park || rsp_give || wack || count_valid || useful_hit) begin
      pf_fail("replayed, parked, gave response space, acknowledged or counted");
    end
    if (go != (kind == PF_EVT_FILLED) || mshr_cmd_valid != (kind == PF_EVT_FILLED)) begin
      pf_fail($sformatf("go %b command %b for %s", go, mshr_cmd_valid, kind.name()));
    end
    if (outcome != ((kind == PF_EVT_FILLED) ? SER_MISS_ALLOC : SER_OTHER)) begin
      pf_fail($sformatf("record outcome %s for %s", outcome.name(), kind.name()));
    end

    if (kind == PF_EVT_FILLED) begin
      pf_filled++;
      victim = model_victim(model_candidates());
      if (mshr_cmd != MSHR_ALLOC_FILL || int'(way) != victim) begin
        pf_fail($sformatf(
                "command %s way %0d, expected MSHR_ALLOC_FILL way %0d", mshr_cmd.name(), way, victim
                ));
      end
      if (!next_tags[way].valid || next_tags[way].dirty || next_tags[way].owner != req.stamp.part ||
          next_tags[way].tag != line_tag(
              line, SET_BITS
          ) || !next_states[way].pending || next_states[way].prefetched || next_states[way].prot ||
              next_states[way].rrpv != RRPV_W'(2)) begin
        pf_fail("allocated way not left pending with the line, owner and RRPV 2");
      end

      // A demand read miss under the same stamp takes the same way and row
      pf_tags         = next_tags;
      pf_states       = next_states;
      pf_way          = way;
      pf_victim_dirty = victim_dirty;
      pf_victim_line  = victim_line;
      op              = OP_READ;
      req.tag         = ROB_W'($urandom);
      #1;
      if (outcome != SER_MISS_ALLOC || way != pf_way || next_tags != pf_tags ||
          next_states != pf_states || victim_dirty != pf_victim_dirty ||
          (pf_victim_dirty && victim_line != pf_victim_line)) begin
        pf_fail("allocation differs from that of a demand read miss");
      end
    end

    @(posedge clk);
    valid = 1'b0;
    quiet_answers();
  endtask

  task automatic quiet_answers();
    inflight_line_busy = 1'b0;
    inflight_busy_ways = '0;
    replay_marker      = 1'b0;
    park_marker        = 1'b0;
    mshr_waiter        = 1'b0;
    mshr_match         = 1'b0;
    poisoned           = 1'b0;
    pf_free_ok         = 1'b1;
    pf_slice_room      = 1'b1;
    pf_part_room       = '1;
    waiter_ahead       = 1'b0;
    maint_selected     = '0;
  endtask

  task automatic expect_way(input int unsigned w, input int unsigned rrpv, input bit prefetched,
                            input string why);
    if (states[w].rrpv != RRPV_W'(rrpv) || states[w].prefetched != prefetched ||
        states[w].pending) begin
      $error("%s: way %0d RRPV %0d prefetched %0d pending %0d, expected %0d %0d 0", why, w,
             states[w].rrpv, states[w].prefetched, states[w].pending, rrpv, prefetched);
      errors++;
    end
  endtask

  // A prefetch fills way 0 of partition 5's mask, then demand requests use
  // the line, and every way-clearing operation drops the mark
  task automatic prefetch_life_round(input bit used_in_mshr);
    logic        [LINE_ADDR_W-1:0] line;
    mnd_inject_t                   done;
    string                         name;
    name = used_in_mshr ? "merged prefetch" : "unused prefetch";
    line = make_line(11);
    load_row(make_line(7));

    step(OP_PREFETCH, prefetch_req(line, OWNER), '0);
    if (!step_cmd_valid || step_cmd != MSHR_ALLOC_FILL || !states[0].pending) begin
      $error("%s: no allocation in way 0", name);
      errors++;
    end

    done = fixup(FIXUP_FILL_DONE, line, 1'b0);
    done.prefetched = ~used_in_mshr;
    step(OP_FIXUP, '0, done);
    expect_way(0, used_in_mshr ? 2 : 3, ~used_in_mshr, {name, ": fill done"});

    // A prefetch of the line now finds it present and writes nothing
    valid = 1'b1;
    op    = OP_PREFETCH;
    req   = prefetch_req(line, OWNER);
    #1;
    if (go || pf_kind != PF_EVT_PRESENT || mshr_cmd_valid) begin
      $error("%s: prefetch of a present line goes or is not present", name);
      errors++;
    end
    @(posedge clk);
    valid     = 1'b0;

    // A demand read of another partition uses the line once
    valid     = 1'b1;
    op        = OP_READ;
    req       = request(line, 1'b0, 1'b0);
    req.stamp = stamp_of(OTHER);
    inject    = '0;
    #1;
    if (!go || !hit || useful_hit != ~used_in_mshr) begin
      $error("%s: read hit go %b hit %b useful %b", name, go, hit, useful_hit);
      errors++;
    end
    @(posedge clk);
    tags   = next_tags;
    states = next_states;
    valid  = 1'b0;
    expect_way(0, 0, 1'b0, {name, ": read hit"});

    step(OP_READ, request(line, 1'b0, 1'b0), '0);
    if (useful_hit) begin
      $error("%s: second read hit counted as useful", name);
      errors++;
    end
  endtask

  // A demand write hit clears the mark without an event, and so do the
  // fix-ups and visits that drop or refetch the line
  task automatic prefetch_clear_round();
    logic        [LINE_ADDR_W-1:0] line;
    mnd_inject_t                   clean;
    line = make_line(7);

    load_row(line);
    states[0].prefetched = 1'b1;
    states[0].rrpv       = RRPV_W'(3);
    valid                = 1'b1;
    op                   = OP_WRITE;
    req                  = request(line, 1'b1, 1'b0);
    inject               = '0;
    #1;
    if (!go || !hit || useful_hit) begin
      $error("write hit on a prefetched line: go %b hit %b useful %b", go, hit, useful_hit);
      errors++;
    end
    @(posedge clk);
    tags   = next_tags;
    states = next_states;
    valid  = 1'b0;
    expect_way(0, 0, 1'b0, "write hit");

    load_row(line);
    states[0].prefetched = 1'b1;
    step(OP_FIXUP, '0, fixup(FIXUP_REFETCH, line, 1'b0));
    if (states[0].prefetched) begin
      $error("refetch fix-up kept the prefetched mark");
      errors++;
    end
    step(OP_FIXUP, '0, fixup(FIXUP_FILL_DONE, line, 1'b0));
    expect_way(0, 2, 1'b0, "refetch fill");

    for (int kind = 0; kind < 2; kind++) begin
      load_row(line);
      states[0].prefetched = 1'b1;
      step(OP_FIXUP, '0, fixup((kind == 0) ? FIXUP_FILL_ERROR : FIXUP_INVALIDATE, line, 1'b0));
      if (states[0].prefetched || tags[0].valid) begin
        $error("invalidating fix-up kept the line or its prefetched mark");
        errors++;
      end
    end

    // A clean keeps the line and its mark, an invalidation drops both
    for (int kind = 0; kind < 2; kind++) begin
      load_row(line);
      states[0].prefetched = 1'b1;
      clean                = '0;
      clean.op             = OP_MAINT;
      clean.maint_op       = (kind == 0) ? MAINT_CLEAN : MAINT_INVALIDATE;
      clean.set            = SET_W'(SET);
      maint_selected       = NUM_WAYS'(1);
      step(OP_MAINT, '0, clean);
      if (states[0].prefetched != (kind == 0) || tags[0].valid != (kind == 0)) begin
        $error("%s visit left valid %0d prefetched %0d", clean.maint_op.name(), tags[0].valid,
               states[0].prefetched);
        errors++;
      end
      maint_selected = '0;
    end
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================
  initial begin
    errors = 0;
    valid  = 1'b0;
    op     = OP_READ;
    req    = '0;
    inject = '0;
    set    = SET_W'(SET);
    for (int p = 0; p < NUM_PARTS; p++) max_age[p] = AGE_W'(15);
    quiet_answers();
    load_row(make_line(7));
    repeat (2) @(posedge clk);

    refetch_round(1'b1, 1'b1);
    refetch_round(1'b1, 1'b0);
    refetch_round(1'b0, 1'b1);
    refetch_round(1'b0, 1'b0);

    pf_checks       = 0;
    pf_filled       = 0;
    pf_present_seen = 0;
    repeat (4000) prefetch_rule_round();
    $display("prefetch rules: %0d checked, %0d filled, %0d present", pf_checks, pf_filled,
             pf_present_seen);
    for (int reason = PF_DROP_POISON; reason <= PF_DROP_PART_CAP; reason++) begin
      if (!pf_reason_seen.exists(mnd_pf_drop_e'(reason))) begin
        $error("prefetch drop %s never reached", mnd_pf_drop_e'(reason));
        errors++;
      end
    end
    if (pf_filled == 0 || pf_present_seen == 0) begin
      $error("prefetch allocation or presence never reached");
      errors++;
    end
    prefetch_life_round(1'b0);
    prefetch_life_round(1'b1);
    prefetch_clear_round();

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule

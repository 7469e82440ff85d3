// ============================================================================
// tb_lookup_s4_refetch.sv : S4 row rules of a refetch after a stash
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
      .inflight_line_busy (1'b0),
      .inflight_busy_ways ('0),
      .inflight_full      (1'b0),
      .replay_marker      (1'b0),
      .park_marker        (1'b0),
      .mshr_waiter        (1'b0),
      .mshr_match         (1'b0),
      .mshr_match_id      ('0),
      .mshr_match_bypass  (1'b0),
      .mshr_merge_ok      (1'b0),
      .mshr_alloc_ok      (1'b1),
      .poisoned           (1'b0),
      .cap_room           (owned_protected < req.stamp.cfg.prot_cap),
      .cap_room_held      (owned_protected <= req.stamp.cfg.prot_cap),
      .max_age            (max_age),
      .maint_selected     ('0),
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
    load_row(make_line(7));
    repeat (2) @(posedge clk);

    refetch_round(1'b1, 1'b1);
    refetch_round(1'b1, 1'b0);
    refetch_round(1'b0, 1'b1);
    refetch_round(1'b0, 1'b0);

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule

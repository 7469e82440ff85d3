// ============================================================================
// mnd_lookup_pipe.sv : slice lookup pipeline S1 to S5
// ============================================================================

module mnd_lookup_pipe
  import mnd_pkg::*;
#(
    parameter int unsigned NUM_SETS = DEF_SETS,
    parameter int unsigned NUM_WAYS = DEF_WAYS
) (
    input  logic                        clk,
    input  logic                        rst_n,
           mnd_sched_pipe_if.pipe       sched,
           mnd_mshr_if.pipe             mshr,
           mnd_darray_if.pipe           darray,
           mnd_wack_if.src              wack,
           mnd_rsp_credit_if.pipe       rsp_credit,
           mnd_ser_if.pipe              ser,
           mnd_cfg_if.unit              cfg,
           mnd_walk_if.pipe             walk,
    output mnd_count_evt_t              count_evt,
    output mnd_err_evt_t                err_evt,
    output logic                        init_done,
    // Generations of the prefetches in the stage registers, and the S5
    // outcome of a prefetch or a demand read's useful event
    output logic                  [1:0] pf_gen_held,
    output mnd_pf_evt_t                 pf_evt
);

  localparam int unsigned SET_BITS = $clog2(NUM_SETS);
  localparam int unsigned SLOT_W = sched.SLOT_W;
  localparam int unsigned INFLIGHT_ENTRIES = 8;
  localparam int unsigned INFLIGHT_W = $clog2(INFLIGHT_ENTRIES);
  localparam int unsigned PROT_COUNT_W = $clog2(NUM_WAYS + 1);

  if (NUM_WAYS > MAX_WAYS || NUM_SETS > MAX_SETS || NUM_SETS < MIN_SETS) begin : g_bad_geometry
    $error("lookup pipeline geometry out of range");
  end

  // Row compare of one operation against a row
  function automatic logic [NUM_WAYS-1:0] row_match(input mnd_tag_t [NUM_WAYS-1:0] row,
                                                    input logic [TAG_W-1:0] tag);
    logic [NUM_WAYS-1:0] hits;
    for (int w = 0; w < NUM_WAYS; w++) begin
      hits[w] = row[w].valid & (row[w].tag == tag);
    end
    return hits;
  endfunction

  function automatic logic [PROT_COUNT_W-1:0] cap_of(input logic [PROT_CAP_W-1:0] prot_cap);
    return (32'(prot_cap) > MAX_PROT_CAP) ? PROT_COUNT_W'(MAX_PROT_CAP) : PROT_COUNT_W'(prot_cap);
  endfunction

  // ==========================================================================
  // S5 row write, forwarded to every younger op of the same set
  // ==========================================================================
  logic                          s5_valid;
  logic        [      SET_W-1:0] s5_set;
  mnd_tag_t    [   NUM_WAYS-1:0] s5_tags;
  mnd_state_t  [   NUM_WAYS-1:0] s5_states;

  // ==========================================================================
  // S1 to S3
  // ==========================================================================
  logic                          s3_forward_q;
  logic        [      SET_W-1:0] s2_set;
  logic                          s3_valid;
  logic        [     SLOT_W-1:0] s3_slot;
  mnd_op_e                       s3_op;
  mnd_req_t                      s3_req;
  mnd_inject_t                   s3_inject;
  logic        [LINE_ADDR_W-1:0] s3_line;
  logic        [      SET_W-1:0] s3_set;
  mnd_tag_t    [   NUM_WAYS-1:0] s3_tags;
  mnd_state_t  [   NUM_WAYS-1:0] s3_states;
  logic        [   NUM_WAYS-1:0] s3_match;
  logic        [   NUM_WAYS-1:0] s3_maint_sel;
  logic        [   NUM_WAYS-1:0] s3_own_sel;
  logic                          s3_cap_room;
  logic                          s3_cap_room_held;
  logic                          s3_row_error;
  logic        [            1:0] s2_pf_gen;

  mnd_lookup_read #(
      .NUM_SETS(NUM_SETS),
      .NUM_WAYS(NUM_WAYS),
      .SLOT_W  (SLOT_W)
  ) u_read (
      .clk             (clk),
      .rst_n           (rst_n),
      .sched           (sched),
      .cfg             (cfg),
      .walk            (walk),
      .s5_valid        (s5_valid),
      .s5_set          (s5_set),
      .s5_tags         (s5_tags),
      .s5_states       (s5_states),
      .s3_forward_q    (s3_forward_q),
      .s2_set          (s2_set),
      .s3_valid        (s3_valid),
      .s3_slot         (s3_slot),
      .s3_op           (s3_op),
      .s3_req          (s3_req),
      .s3_inject       (s3_inject),
      .s3_line         (s3_line),
      .s3_set          (s3_set),
      .s3_tags         (s3_tags),
      .s3_states       (s3_states),
      .s3_match        (s3_match),
      .s3_maint_sel    (s3_maint_sel),
      .s3_own_sel      (s3_own_sel),
      .s3_cap_room     (s3_cap_room),
      .s3_cap_room_held(s3_cap_room_held),
      .s3_row_error    (s3_row_error),
      .s2_pf_gen       (s2_pf_gen),
      .err_evt         (err_evt),
      .init_done       (init_done)
  );

  assign sched.wake = mshr.wake;

  // ==========================================================================
  // S4 conflict check and serialization
  // ==========================================================================
  logic                          s4_valid;
  logic        [     SLOT_W-1:0] s4_slot;
  mnd_op_e                       s4_op;
  mnd_req_t                      s4_req;
  mnd_inject_t                   s4_inject;
  logic        [LINE_ADDR_W-1:0] s4_line;
  logic        [LINE_ADDR_W-1:0] s4_line_mshr;
  logic        [      SET_W-1:0] s4_set;
  mnd_tag_t    [   NUM_WAYS-1:0] s4_tags_q;
  mnd_state_t  [   NUM_WAYS-1:0] s4_states_q;
  logic        [   NUM_WAYS-1:0] s4_match_q;
  logic                          s4_cap_room_q;
  logic                          s4_cap_room_held_q;
  logic                          s4_row_error_q;
  logic                          s4_row_error;
  logic                          s4_pf_repair;
  logic                          s4_forward;
  logic                          s4_forward_q;
  mnd_tag_t    [   NUM_WAYS-1:0] s4_tags;
  mnd_state_t  [   NUM_WAYS-1:0] s4_states;
  logic        [   NUM_WAYS-1:0] s4_match;
  logic                          s4_request;
  logic                          s4_prefetch;
  logic        [   NUM_WAYS-1:0] s4_maint_sel_q;
  logic        [   NUM_WAYS-1:0] s4_own_sel_q;
  logic        [   NUM_WAYS-1:0] s4_maint_sel;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s4_valid       <= 1'b0;
      s4_row_error_q <= 1'b0;
    end else begin
      s4_valid       <= s3_valid;
      s4_row_error_q <= s3_row_error;
    end
  end

  always_ff @(posedge clk) begin
    s4_slot            <= s3_slot;
    s4_op              <= s3_op;
    s4_req             <= s3_req;
    s4_inject          <= s3_inject;
    s4_line            <= s3_line;
    s4_set             <= s3_set;
    s4_tags_q          <= s3_tags;
    s4_states_q        <= s3_states;
    s4_match_q         <= s3_match;
    s4_cap_room_q      <= s3_cap_room;
    s4_cap_room_held_q <= s3_cap_room_held;
  end

  always_ff @(posedge clk) begin
    s4_maint_sel_q <= s3_maint_sel;
    s4_own_sel_q   <= s3_own_sel;
  end

  // The MSHR and poison compares take their own copy of the line, so that
  // neither copy drives every line compare of S4.
  (* keep *)
  always_ff @(posedge clk) begin
    s4_line_mshr <= s3_line;
  end

  // The op in S5 wrote its rows after this op's compare, so the compare is
  // repeated on the written row. Whether S5 will hold the same set is known
  // a cycle ahead, so the select leaves a flop.
  assign s4_forward = s4_forward_q;
  assign s4_tags    = s4_forward ? s5_tags : s4_tags_q;
  assign s4_states  = s4_forward ? s5_states : s4_states_q;
  assign s4_match   = s4_forward ? row_match(s5_tags, line_tag(s4_line, SET_BITS)) : s4_match_q;
  assign s4_request = (s4_op == OP_READ) | (s4_op == OP_WRITE);
  assign s4_prefetch = (s4_op == OP_PREFETCH);
  assign s4_row_error = s4_row_error_q & ~s4_forward;

  // A present or dropped prefetch writes back a row in which its S2 found an
  // error, as every lookup does, so the error is reported once. S4 hands it
  // the row as found and S5 dispatches nothing for it.
  assign s4_pf_repair = s4_valid & s4_prefetch & s4_row_error;

  // The only tag that S5 changes is the one it allocates, so the walk
  // selection of that way is the one the allocating op carried.
  logic [NUM_WAYS-1:0] s5_own_sel;
  logic [NUM_WAYS-1:0] s5_alloc_ways;

  assign s4_maint_sel = s4_forward ? ((s5_alloc_ways & s5_own_sel) | (~s5_alloc_ways & s4_maint_sel_q)) :
      s4_maint_sel_q;

  // The cap check comes from S3, except when S5 rewrites the set: then it
  // is redone on the S5 row, which starts at flops.
  logic [    NUM_WAYS-1:0] s5_owned_protected_bits;
  logic [PROT_COUNT_W-1:0] s5_owned_protected;
  logic [PROT_COUNT_W-1:0] s4_cap;
  logic                    s4_cap_room;
  logic                    s4_cap_room_held;

  for (genvar w = 0; w < NUM_WAYS; w++) begin : g_s5_owned_protected
    assign s5_owned_protected_bits[w] = s5_tags[w].valid & s5_states[w].prot &
        (s5_tags[w].owner == s4_req.stamp.part);
  end

  mnd_popcount #(
      .N(NUM_WAYS)
  ) u_s5_owned_protected (
      .bits (s5_owned_protected_bits),
      .count(s5_owned_protected)
  );

  assign s4_cap           = cap_of(s4_req.stamp.cfg.prot_cap);
  assign s4_cap_room      = s4_forward ? (s5_owned_protected < s4_cap) : s4_cap_room_q;
  assign s4_cap_room_held = s4_forward ? (s5_owned_protected <= s4_cap) : s4_cap_room_held_q;

  // S5 registers
  mnd_op_e                            s5_op;
  mnd_req_t                           s5_req;
  logic             [     PART_W-1:0] s5_inject_part;
  logic             [  NUM_PARTS-1:0] s5_sweep_parts;
  logic             [LINE_ADDR_W-1:0] s5_line;
  logic                               s5_hit;
  logic                               s5_nofill;
  logic                               s5_scrub;
  logic                               s5_poisoned;
  mnd_ser_outcome_e                   s5_outcome;
  logic             [      WAY_W-1:0] s5_way;
  logic                               s5_line_dirty;
  logic                               s5_cmd_valid;
  mnd_mshr_cmd_e                      s5_cmd;
  logic             [     MSHR_W-1:0] s5_cmd_id;
  logic                               s5_victim_dirty;
  logic             [LINE_ADDR_W-1:0] s5_victim_line;
  logic             [     PART_W-1:0] s5_victim_owner;
  logic                               s5_give;
  logic                               s5_wack;
  mnd_count_evt_t                     s5_count;
  logic             [     PART_W-1:0] s4_owner;
  logic             [     PART_W-1:0] s5_owner;
  logic                               s5_pf_valid;
  mnd_pf_evt_e                        s5_pf_kind;
  mnd_pf_drop_e                       s5_pf_reason;
  logic                               s5_useful_hit;
  mnd_pf_evt_t                        s5_pf_evt;

  // In-flight table
  logic                               s4_refetch;
  logic             [ INFLIGHT_W-1:0] s4_refetch_index;
  mnd_req_t                           s4_refetch_req;
  logic                               s5_refetch;
  logic             [ INFLIGHT_W-1:0] s5_refetch_index;
  mnd_wdata_t                         s5_refetch_wdata;
  logic                               inflight_line_busy;
  logic             [   MAX_WAYS-1:0] inflight_busy_ways;
  logic                               inflight_full;
  logic                               inflight_hold_full;
  logic                               s5_inflight_alloc;
  logic             [LINE_ADDR_W-1:0] s5_inflight_line;

  // S4 outcome
  logic                               s4_go;
  logic                               s4_replay;
  logic                               s4_park;
  logic                               s4_park_mshr;
  logic                               s4_hit;
  logic                               s4_nofill;
  mnd_ser_outcome_e                   s4_outcome;
  logic             [      WAY_W-1:0] s4_way;
  logic                               s4_line_dirty;
  logic                               s4_cmd_valid;
  mnd_mshr_cmd_e                      s4_cmd;
  logic             [     MSHR_W-1:0] s4_cmd_id;
  logic                               s4_victim_dirty;
  logic             [LINE_ADDR_W-1:0] s4_victim_line;
  logic             [     PART_W-1:0] s4_victim_owner;
  logic                               s4_give;
  logic                               s4_wack;
  mnd_tag_t         [   NUM_WAYS-1:0] s4_next_tags;
  mnd_state_t       [   NUM_WAYS-1:0] s4_next_states;
  logic                               s4_count_valid;
  logic                               s4_count_hit;
  logic                               s4_count_miss;
  logic                               s4_count_bypass;
  logic                               s4_count_overflow;
  logic                               s4_maint_hold;
  logic                               s4_pf_valid;
  mnd_pf_evt_e                        s4_pf_kind;
  mnd_pf_drop_e                       s4_pf_reason;
  logic                               s4_useful_hit;
  logic                               s5_waiter;
  logic             [LINE_ADDR_W-1:0] s4_maint_line;
  logic                               s4_maint_again;
  logic             [      WAY_W-1:0] s4_maint_next_way;
  logic                               s5_maint_hold;
  logic                               s5_maint_again;
  logic             [      WAY_W-1:0] s5_maint_next_way;
  logic             [ INFLIGHT_W-1:0] s5_inflight;

  // The entry of an op that leaves S4 is taken in S5, and S4 counts it
  // from the S5 registers meanwhile.
  mnd_inflight_table #(
      .ENTRIES(INFLIGHT_ENTRIES)
  ) u_inflight (
      .clk                  (clk),
      .rst_n                (rst_n),
      .lookup_line          (s4_line),
      .lookup_set           (s4_set),
      .lookup_same_set      (s4_forward_q),
      .line_busy            (inflight_line_busy),
      .busy_ways            (inflight_busy_ways),
      .full                 (inflight_full),
      .hold_full            (inflight_hold_full),
      .alloc_valid          (s5_inflight_alloc),
      .alloc_line           (s5_inflight_line),
      .alloc_set            (s5_set),
      .alloc_way            (s5_way),
      .alloc_hold           (s5_maint_hold),
      .alloc_mshr           (mshr.alloc_id),
      .alloc_index          (s5_inflight),
      .release_valid        (darray.done_valid),
      .release_index        (darray.done_inflight),
      .refetch_release_valid(s5_refetch),
      .refetch_release_index(s5_refetch_index),
      .readout_valid        (darray.victim_valid),
      .readout_mshr         (darray.victim.mshr)
  );

  // MSHR lookup
  assign mshr.s4_valid = s4_valid & (s4_request | s4_prefetch);
  assign mshr.s4_line  = s4_line_mshr;
  assign mshr.s4_write = s4_req.write;
  assign mshr.s4_full  = s4_req.full;

  mnd_lookup_s4 #(
      .NUM_SETS(NUM_SETS),
      .NUM_WAYS(NUM_WAYS)
  ) u_s4 (
      .valid              (s4_valid),
      .op                 (s4_op),
      .req                (s4_req),
      .inject             (s4_inject),
      .set                (s4_set),
      .tags               (s4_tags),
      .states             (s4_states),
      .match              (s4_match),
      .inflight_line_busy (inflight_line_busy),
      .inflight_busy_ways (inflight_busy_ways[NUM_WAYS-1:0]),
      .inflight_full      (inflight_full),
      .replay_marker      (sched.replay_marker),
      .park_marker        (sched.park_marker),
      .mshr_waiter        (sched.mshr_waiter),
      .mshr_match         (mshr.s4_match),
      .mshr_match_id      (mshr.s4_match_id),
      .mshr_match_bypass  (mshr.s4_match_bypass),
      .mshr_merge_ok      (mshr.s4_merge_ok),
      .mshr_alloc_ok      (mshr.s4_alloc_ok),
      .mshr_alloc_spare   (mshr.s4_alloc_spare),
      .poisoned           (mshr.s4_poisoned),
      .pf_free_ok         (mshr.s4_pf_free_ok),
      .pf_slice_room      (mshr.s4_pf_slice_room),
      .pf_part_room       (mshr.s4_pf_part_room),
      .waiter_ahead       (s5_waiter),
      .cap_room           (s4_cap_room),
      .cap_room_held      (s4_cap_room_held),
      .max_age            (cfg.max_age),
      .maint_selected     (s4_maint_sel),
      .maint_hold_full    (inflight_hold_full),
      .go                 (s4_go),
      .replay             (s4_replay),
      .park               (s4_park),
      .park_mshr          (s4_park_mshr),
      .hit                (s4_hit),
      .nofill             (s4_nofill),
      .outcome            (s4_outcome),
      .way                (s4_way),
      .line_dirty         (s4_line_dirty),
      .mshr_cmd_valid     (s4_cmd_valid),
      .mshr_cmd           (s4_cmd),
      .mshr_id            (s4_cmd_id),
      .victim_dirty       (s4_victim_dirty),
      .victim_line        (s4_victim_line),
      .victim_owner       (s4_victim_owner),
      .rsp_give           (s4_give),
      .wack               (s4_wack),
      .pf_valid           (s4_pf_valid),
      .pf_kind            (s4_pf_kind),
      .pf_reason          (s4_pf_reason),
      .useful_hit         (s4_useful_hit),
      .maint_hold         (s4_maint_hold),
      .maint_line         (s4_maint_line),
      .maint_again        (s4_maint_again),
      .maint_next_way     (s4_maint_next_way),
      .next_tags          (s4_next_tags),
      .next_states        (s4_next_states),
      .count_valid        (s4_count_valid),
      .count_hit          (s4_count_hit),
      .count_miss         (s4_count_miss),
      .count_bypass       (s4_count_bypass),
      .count_prot_overflow(s4_count_overflow)
  );

  // Slot pool update, applied from S5
  logic              s5_decide_valid;
  logic [SLOT_W-1:0] s5_decide_slot;
  logic              s5_decide_replay;
  logic              s5_decide_park;
  logic              s5_decide_park_mshr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s5_decide_valid <= 1'b0;
    end else begin
      s5_decide_valid <= s4_valid & ~s4_prefetch;
    end
  end

  always_ff @(posedge clk) begin
    s5_decide_slot      <= s4_slot;
    s5_decide_replay    <= s4_replay;
    s5_decide_park      <= s4_park;
    s5_decide_park_mshr <= s4_park_mshr;
  end

  assign sched.decide_valid     = s5_decide_valid;
  assign sched.decide_slot      = s5_decide_slot;
  assign sched.decide_replay    = s5_decide_replay;
  assign sched.decide_park      = s5_decide_park;
  assign sched.decide_park_mshr = s5_decide_park_mshr;

  // The op in S5 parks as an MSHR waiter, which a prefetch in S4 yields to
  assign s5_waiter              = s5_decide_valid & s5_decide_park & s5_decide_park_mshr;

  // ==========================================================================
  // S5 write and dispatch
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s3_forward_q <= 1'b0;
      s4_forward_q <= 1'b0;
    end else begin
      s3_forward_q <= (s4_go | s4_pf_repair) & (s4_set == s2_set);
      s4_forward_q <= (s4_go | s4_pf_repair) & (s4_set == s3_set);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s5_valid          <= 1'b0;
      s5_inflight_alloc <= 1'b0;
      s5_hit            <= 1'b0;
      s5_nofill         <= 1'b0;
      s5_scrub          <= 1'b0;
      s5_refetch        <= 1'b0;
      s5_cmd_valid      <= 1'b0;
      s5_give           <= 1'b0;
      s5_wack           <= 1'b0;
      s5_count          <= '0;
      s5_pf_valid       <= 1'b0;
      s5_useful_hit     <= 1'b0;
    end else begin
      s5_pf_valid            <= s4_pf_valid;
      s5_useful_hit          <= s4_useful_hit;
      s5_valid               <= s4_go | s4_pf_repair;
      s5_inflight_alloc      <= s4_go & (s4_hit | s4_nofill | s4_maint_hold);
      s5_hit                 <= s4_go & s4_hit;
      s5_nofill              <= s4_go & s4_nofill;
      s5_scrub               <= s4_go & s4_hit & (s4_op == OP_SCRUB);
      s5_refetch             <= s4_go & s4_refetch;
      s5_cmd_valid           <= s4_cmd_valid;
      s5_give                <= s4_give;
      s5_wack                <= s4_wack;
      s5_count.valid         <= s4_count_valid;
      s5_count.part          <= s4_req.stamp.part;
      s5_count.hit           <= s4_count_hit;
      s5_count.miss          <= s4_count_miss;
      s5_count.bypass        <= s4_count_bypass;
      s5_count.prot_overflow <= s4_count_overflow;
    end
  end

  always_ff @(posedge clk) begin
    s5_op            <= s4_op;
    s5_req           <= s4_refetch ? s4_refetch_req : s4_req;
    s5_refetch_index <= s4_refetch_index;
    s5_inject_part   <= s4_inject.part;
    s5_sweep_parts   <= (s4_op == OP_SWEEP) ? s4_inject.sweep_parts : '0;
    s5_line          <= s4_line;
    s5_set           <= s4_set;
    s5_tags          <= s4_next_tags;
    s5_states        <= s4_next_states;
    s5_outcome       <= s4_outcome;
    s5_way           <= s4_way;
    s5_line_dirty    <= s4_line_dirty;
    s5_inflight_line <= s4_maint_hold ? s4_maint_line : s4_line;
    s5_cmd           <= s4_cmd;
    s5_cmd_id        <= s4_cmd_id;
    s5_victim_dirty  <= s4_victim_dirty;
    s5_victim_line   <= s4_victim_line;
    s5_victim_owner  <= s4_victim_owner;
    s5_owner         <= s4_owner;
    s5_poisoned      <= mshr.s4_poisoned & s4_request & ~s4_req.write;
    s5_pf_kind       <= s4_pf_kind;
    s5_pf_reason     <= s4_pf_reason;
  end

  // Targets of hits in flight
  // A clean-line hit that finds an uncorrectable word becomes a refetch. Its
  // fix-up names the hit's in-flight entry, and the hit's target, with a
  // store's bytes, is taken from here into the MSHR command, so the hit
  // keeps its place.
  assign s4_refetch = (s4_op == OP_FIXUP) && (s4_inject.fixup == FIXUP_REFETCH);
  assign s4_refetch_index = s4_inject.mshr[INFLIGHT_W-1:0];

  mnd_refetch_targets #(
      .ENTRIES(INFLIGHT_ENTRIES)
  ) u_refetch_targets (
      .clk        (clk),
      .hit_valid  (s5_hit),
      .hit_index  (s5_inflight),
      .hit_req    (s5_req),
      .fixup      (s4_inject),
      .refetch_req(s4_refetch_req)
  );

  // A refetched store's bytes wait in the data array's store rows
  assign darray.store_index = s4_refetch_index;
  assign darray.store_release_valid = s5_refetch & s5_req.write;
  assign darray.store_release_index = s5_refetch_index;

  always_ff @(posedge clk) begin
    s5_refetch_wdata <= darray.store_bytes;
  end

  // Data errors of a hit count for the owner of the line
  always_comb begin
    s4_owner = '0;
    for (int w = 0; w < NUM_WAYS; w++) begin
      if (s4_match[w]) begin
        s4_owner |= s4_tags[w].owner;
      end
    end
  end

  // Maintenance visit
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s5_maint_hold <= 1'b0;
    end else begin
      s5_maint_hold <= s4_maint_hold;
    end
  end

  always_ff @(posedge clk) begin
    s5_own_sel        <= s4_own_sel_q;
    s5_maint_again    <= s4_maint_again;
    s5_maint_next_way <= s4_maint_next_way;
  end

  for (genvar w = 0; w < NUM_WAYS; w++) begin : g_alloc_way
    assign s5_alloc_ways[w] = (s5_outcome == SER_MISS_ALLOC) & (s5_way == WAY_W'(w));
  end

  // Data array hit. A no-fill allocation writes its line as a write hit
  // does, and reads a dirty victim out for its write-back MSHR first.
  assign darray.hit_valid = s5_hit | s5_nofill;
  assign darray.hit.write = s5_req.write | s5_scrub;
  assign darray.hit.scrub = s5_scrub;
  assign darray.hit.poisoned = s5_poisoned;
  assign darray.hit.set = s5_set;
  assign darray.hit.way = s5_way;
  assign darray.hit.beats = s5_req.beats;
  assign darray.hit.first_beat = s5_req.first_beat;
  assign darray.hit.port = s5_req.port;
  assign darray.hit.tag = s5_req.tag;
  assign darray.hit.line = s5_line;
  assign darray.hit.part = s5_owner;
  assign darray.hit.dirty = s5_line_dirty;
  assign darray.hit.inflight = s5_inflight;
  assign darray.hit.replace = s5_nofill & s5_victim_dirty;
  assign darray.hit.mshr = mshr.alloc_id;
  assign darray.hit.wdata = sched.wdata;

  // MSHR command
  assign mshr.cmd_valid = s5_cmd_valid;
  assign mshr.cmd.cmd = s5_cmd;
  assign mshr.cmd.id = s5_cmd_id;
  assign mshr.cmd.line = s5_line;
  assign mshr.cmd.set = s5_set;
  assign mshr.cmd.way = s5_way;
  assign mshr.cmd.victim_dirty = s5_victim_dirty;
  assign mshr.cmd.victim_line = s5_victim_line;
  assign mshr.cmd.victim_owner = s5_victim_owner;
  assign mshr.cmd.prefetch = s5_pf_valid;

  // A write-back of a maintenance visit is logged against the line's owner
  always_comb begin
    mshr.cmd.req = s5_req;
    if (s5_op == OP_MAINT) begin
      mshr.cmd.req.stamp.part = s5_victim_owner;
    end
  end
  assign mshr.cmd.wdata = (s5_refetch & s5_req.write) ? s5_refetch_wdata : sched.wdata;

  // Write acknowledgement, space reserved at issue
  assign wack.valid = s5_wack;
  assign wack.ack.port = s5_req.port;
  assign wack.ack.tag = s5_req.tag;
  assign wack.ack.resp = RESP_OKAY;

  // Response space not used
  assign rsp_credit.give_valid = s5_give;
  assign rsp_credit.give_port = s5_req.port;
  assign rsp_credit.give_read = ~s5_req.write;

  // Serialization record
  // Every prefetch is recorded
  assign ser.valid = s5_valid | s5_pf_valid;
  assign ser.rec.op = s5_op;
  assign ser.rec.outcome = s5_outcome;
  // A maintenance visit that writes a line back names it, with write set
  assign ser.rec.line = s5_maint_hold ? s5_victim_line : s5_line;
  assign ser.rec.write = (s5_req.write & ~s5_pf_valid) | s5_maint_hold;
  assign ser.rec.full = s5_req.full & ~s5_pf_valid;
  assign ser.rec.stash = s5_req.write & ~s5_pf_valid & s5_req.stash & s5_req.stamp.cfg.stash_en;
  assign ser.rec.port = s5_req.port;
  assign ser.rec.axi_id = s5_pf_valid ? '0 : s5_req.axi_id;
  assign ser.rec.tag = s5_pf_valid ? '0 : s5_req.tag;
  assign ser.rec.part          = ((s5_op == OP_READ) || (s5_op == OP_WRITE) || s5_pf_valid) ?
      s5_req.stamp.part : s5_inject_part;
  assign ser.rec.way = s5_way;
  assign ser.rec.sweep_parts = s5_sweep_parts;

  assign count_evt = s5_count;

  // ==========================================================================
  // Prefetch generations and events
  // ==========================================================================
  // A prefetch counts as held from the register loaded by its S1 until it
  // leaves S5, so a prefetch is never missing from the flags between the
  // scheduler's FIFO and its S5 event.
  logic [1:0] s3_pf_gen;
  logic [1:0] s4_pf_gen;
  logic [1:0] s5_pf_gen;

  assign s3_pf_gen = {2{s3_valid & (s3_op == OP_PREFETCH)}} & {s3_req.stamp.gen, ~s3_req.stamp.gen};
  assign s4_pf_gen = {2{s4_valid & (s4_op == OP_PREFETCH)}} & {s4_req.stamp.gen, ~s4_req.stamp.gen};
  assign s5_pf_gen = {2{s5_pf_valid}} & {s5_req.stamp.gen, ~s5_req.stamp.gen};

  // One op is in S5, so at most one of these applies
  always_comb begin
    s5_pf_evt = '0;
    if (s5_pf_valid) begin
      s5_pf_evt.valid  = 1'b1;
      s5_pf_evt.kind   = s5_pf_kind;
      s5_pf_evt.reason = s5_pf_reason;
      s5_pf_evt.part   = s5_req.stamp.part;
    end else if (s5_useful_hit) begin
      s5_pf_evt.valid = 1'b1;
      s5_pf_evt.kind  = PF_EVT_USEFUL_HIT;
      s5_pf_evt.part  = s5_owner;
    end else if (mshr.cmd_pf_useful) begin
      s5_pf_evt.valid = 1'b1;
      s5_pf_evt.kind  = PF_EVT_USEFUL_MERGE;
      s5_pf_evt.part  = mshr.cmd_pf_part;
    end
  end

  assign pf_gen_held = s2_pf_gen | s3_pf_gen | s4_pf_gen | s5_pf_gen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pf_evt <= '0;
    end else begin
      pf_evt <= s5_pf_evt;
    end
  end

  // Walk results
  assign walk.result_valid = s5_valid & (s5_op == OP_MAINT);
  assign walk.result_set = s5_set;
  assign walk.result_again = s5_maint_again;
  assign walk.result_next_way = s5_maint_next_way;

endmodule

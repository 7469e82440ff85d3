// ============================================================================
// mnd_fv_victim.sv : victim selection proof harness
// ============================================================================

module mnd_fv_victim
  import mnd_pkg::*;
#(
    parameter int unsigned NUM_SETS = 4,
    parameter int unsigned NUM_WAYS = 4
) (
    input logic                                 valid,
    input mnd_op_e                              op,
    input mnd_req_t                             req,
    input mnd_inject_t                          inject,
    input logic        [             SET_W-1:0] set,
    input mnd_tag_t    [          NUM_WAYS-1:0] tags,
    input mnd_state_t  [          NUM_WAYS-1:0] states,
    input logic        [          NUM_WAYS-1:0] match,
    input logic                                 inflight_line_busy,
    input logic        [          NUM_WAYS-1:0] inflight_busy_ways,
    input logic                                 inflight_full,
    input logic                                 replay_marker,
    input logic                                 park_marker,
    input logic                                 mshr_waiter,
    input logic                                 mshr_match,
    input logic        [            MSHR_W-1:0] mshr_match_id,
    input logic                                 mshr_merge_ok,
    input logic                                 mshr_alloc_ok,
    input logic                                 mshr_alloc_spare,
    input logic                                 cap_room,
    input logic                                 cap_room_held,
    input logic        [             AGE_W-1:0] max_age           [NUM_PARTS],
    input logic                                 mshr_match_bypass,
    input logic                                 poisoned,
    input logic                                 pf_free_ok,
    input logic                                 pf_slice_room,
    input logic        [         NUM_PARTS-1:0] pf_part_room,
    input logic                                 waiter_ahead,
    input logic        [          NUM_WAYS-1:0] maint_selected,
    input logic                                 maint_hold_full
);

  // ==========================================================================
  // Unit under proof
  // ==========================================================================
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
  logic                               rsp_give;
  logic                               wack;
  mnd_tag_t         [   NUM_WAYS-1:0] next_tags;
  mnd_state_t       [   NUM_WAYS-1:0] next_states;
  logic                               count_valid;
  logic                               count_hit;
  logic                               count_miss;
  logic                               count_bypass;
  logic                               count_prot_overflow;
  logic             [     PART_W-1:0] victim_owner;
  logic                               maint_hold;
  logic             [LINE_ADDR_W-1:0] maint_line;
  logic                               maint_again;
  logic             [      WAY_W-1:0] maint_next_way;
  logic                               pf_valid;
  mnd_pf_evt_e                        pf_kind;
  mnd_pf_drop_e                       pf_reason;
  logic                               useful_hit;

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
      .inflight_full      (inflight_full),
      .replay_marker      (replay_marker),
      .park_marker        (park_marker),
      .mshr_waiter        (mshr_waiter),
      .mshr_match         (mshr_match),
      .mshr_match_id      (mshr_match_id),
      .mshr_merge_ok      (mshr_merge_ok),
      .mshr_alloc_ok      (mshr_alloc_ok),
      .mshr_alloc_spare   (mshr_alloc_spare),
      .cap_room           (cap_room),
      .cap_room_held      (cap_room_held),
      .max_age            (max_age),
      .mshr_match_bypass  (mshr_match_bypass),
      .poisoned           (poisoned),
      .pf_free_ok         (pf_free_ok),
      .pf_slice_room      (pf_slice_room),
      .pf_part_room       (pf_part_room),
      .waiter_ahead       (waiter_ahead),
      .pf_valid           (pf_valid),
      .pf_kind            (pf_kind),
      .pf_reason          (pf_reason),
      .useful_hit         (useful_hit),
      .maint_selected     (maint_selected),
      .maint_hold_full    (maint_hold_full),
      .victim_owner       (victim_owner),
      .maint_hold         (maint_hold),
      .maint_line         (maint_line),
      .maint_again        (maint_again),
      .maint_next_way     (maint_next_way),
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
      .rsp_give           (rsp_give),
      .wack               (wack),
      .next_tags          (next_tags),
      .next_states        (next_states),
      .count_valid        (count_valid),
      .count_hit          (count_hit),
      .count_miss         (count_miss),
      .count_bypass       (count_bypass),
      .count_prot_overflow(count_prot_overflow)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================
  // The tag compare and the in-flight table give one match per line, and a
  // match exists only on a valid way.
  always_comb begin
    assume ((match & (match - 1'b1)) == '0);
    // A prefetch carries a read request
    assume (op != OP_PREFETCH || (!req.write && !req.full && !req.stash));
    for (int w = 0; w < NUM_WAYS; w++) begin
      assume (!match[w] || tags[w].valid);
    end
  end

  // Rows keep the reader count at zero exactly when unprotected, and the
  // cap answers come from the count of the partition's protected lines
  localparam int unsigned COUNT_W = $clog2(NUM_WAYS + 1);

  logic [COUNT_W-1:0] held;
  logic [COUNT_W-1:0] cap;

  always_comb begin
    held = '0;
    for (int w = 0; w < NUM_WAYS; w++) begin
      assume (states[w].prot == (states[w].readers != '0));
      held = held + COUNT_W'(tags[w].valid & states[w].prot & (tags[w].owner == req.stamp.part));
    end
    cap = (32'(req.stamp.cfg.prot_cap) > MAX_PROT_CAP) ? COUNT_W'(MAX_PROT_CAP) :
        COUNT_W'(req.stamp.cfg.prot_cap);
    assume (cap_room == (held < cap));
    assume (cap_room_held == (held <= cap));
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  mnd_fv_victim_props #(
      .NUM_WAYS(NUM_WAYS)
  ) u_props (
      .op                (op),
      .part              (req.stamp.part),
      .part_en           (req.stamp.part_en),
      .way_mask          (req.stamp.cfg.way_mask[NUM_WAYS-1:0]),
      .tags              (tags),
      .states            (states),
      .inflight_busy_ways(inflight_busy_ways),
      .go                (go),
      .write             (req.write),
      .stash             (req.stash & req.stamp.cfg.stash_en),
      .prot_cap          (req.stamp.cfg.prot_cap),
      .match             (match),
      .full              (req.full),
      .inject_fixup      (inject.fixup),
      .inject_way        (inject.way),
      .merged_reads      (inject.merged_reads),
      .sweep_parts       (inject.sweep_parts),
      .max_age           (max_age),
      .outcome           (outcome),
      .way               (way),
      .next_tags         (next_tags),
      .next_states       (next_states),
      .inflight_full     (inflight_full),
      .mshr_cmd_valid    (mshr_cmd_valid),
      .mshr_cmd          (mshr_cmd),
      .select_candidates (u_s4.u_victim.candidates),
      .select_valid      (u_s4.u_victim.valid),
      .select_rrpv       (u_s4.u_victim.rrpv),
      .select_found      (u_s4.u_victim.found),
      .select_onehot     (u_s4.u_victim.victim_onehot),
      .select_way        (u_s4.u_victim.victim_way),
      .replay            (replay),
      .park              (park),
      .read_alloc        (req.stamp.cfg.read_alloc),
      .inflight_line_busy(inflight_line_busy),
      .replay_marker     (replay_marker),
      .park_marker       (park_marker),
      .mshr_match        (mshr_match),
      .mshr_waiter       (mshr_waiter),
      .waiter_ahead      (waiter_ahead),
      .poisoned          (poisoned),
      .pf_free_ok        (pf_free_ok),
      .pf_slice_room     (pf_slice_room),
      .pf_part_room      (pf_part_room),
      .pf_valid          (pf_valid),
      .pf_kind           (pf_kind),
      .pf_reason         (pf_reason),
      .inject_prefetched (inject.prefetched),
      .useful_hit        (useful_hit)
  );

endmodule

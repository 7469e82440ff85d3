// ============================================================================
// mnd_chk_lookup.sv : lookup pipeline and in-flight table rules
// ============================================================================

module mnd_chk_lookup
  import mnd_pkg::*;
#(
    parameter  int unsigned NUM_WAYS         = DEF_WAYS,
    parameter  int unsigned INFLIGHT_ENTRIES = 8,
    localparam int unsigned INFLIGHT_W       = $clog2(INFLIGHT_ENTRIES)
) (
    input logic                                                     clk,
    input logic                                                     rst_n,
    // S4
    input logic                                                     s4_valid,
    input logic                                                     s4_request,
    input logic                                                     s4_maint,
    input logic                                                     s4_maint_hold,
    input logic                                                     s4_go,
    input logic                                                     s4_replay,
    input logic                                                     s4_park,
    input logic                                                     s4_hit,
    input logic                                                     s4_nofill,
    input mnd_ser_outcome_e                                         s4_outcome,
    input logic             [           WAY_W-1:0]                  s4_way,
    input logic             [           SET_W-1:0]                  s4_set,
    input logic             [        NUM_WAYS-1:0]                  s4_match,
    input mnd_tag_t         [        NUM_WAYS-1:0]                  s4_tags,
    input mnd_state_t       [        NUM_WAYS-1:0]                  s4_states,
    input mnd_tag_t         [        NUM_WAYS-1:0]                  s4_next_tags,
    input mnd_state_t       [        NUM_WAYS-1:0]                  s4_next_states,
    input logic             [        MAX_WAYS-1:0]                  s4_way_mask,
    input logic                                                     s4_part_en,
    input logic             [          PART_W-1:0]                  s4_part,
    input logic             [        NUM_WAYS-1:0]                  busy_ways,
    input logic                                                     line_busy,
    // In-flight table, with its entry taken in S5 and no entry free
    input logic                                                     inflight_full,
    input logic                                                     inflight_alloc,
    input logic             [INFLIGHT_ENTRIES-1:0]                  inflight_valid,
    input logic             [INFLIGHT_ENTRIES-1:0][LINE_ADDR_W-1:0] inflight_line,
    input logic                                                     release_valid,
    input logic             [      INFLIGHT_W-1:0]                  release_index,
    // S5
    input logic                                                     s5_valid,
    input logic                                                     ser_valid,
    input logic                                                     wack_valid,
    input logic                                                     wack_ready,
    input logic                                                     hit_valid,
    input logic                                                     hit_nofill,
    input logic             [      INFLIGHT_W-1:0]                  hit_inflight,
    input logic             [           SET_W-1:0]                  hit_set,
    input logic             [           WAY_W-1:0]                  hit_way,
    input logic                                                     cmd_valid,
    input logic                                                     tag_write,
    input logic                                                     init_done,
    // Prefetch in S4 and in S5, the slot decision, and the record's op
    input logic                                                     s4_prefetch,
    input logic                                                     s5_prefetch,
    input logic                                                     decide_valid,
    input logic                                                     rsp_give,
    input mnd_op_e                                                  ser_op
);

  // Reset and the two edges after it
  logic reset;

  mnd_chk_reset_window u_reset_window (
      .clk  (clk),
      .rst_n(rst_n),
      .reset(reset)
  );

  logic                allocate;
  logic [NUM_WAYS-1:0] victim;

  assign allocate = s4_go & (s4_request | s4_prefetch) & (s4_outcome == SER_MISS_ALLOC);

  for (genvar w = 0; w < NUM_WAYS; w++) begin : g_victim
    assign victim[w] = allocate & (s4_way == WAY_W'(w));
  end

  // ==========================================================================
  // Outcome
  // ==========================================================================
  a_one_outcome :
  assert property (@(posedge clk) disable iff (reset) s4_valid && !s4_prefetch |-> $onehot(
      {s4_go, s4_replay, s4_park}
  ))
  else $error("S4 op has not exactly one of go, replay, park");

  a_injected_never_refused :
  assert property (@(posedge clk) disable iff (reset)
      s4_valid && !s4_request && !s4_maint && !s4_prefetch |-> s4_go)
  else $error("injected operation replayed or parked");

  // A maintenance write-back takes a dirty line with no fill or hit in progress
  a_maint_writeback_usable :
  assert property (@(posedge clk) disable iff (reset)
      s4_maint_hold |-> s4_go && s4_maint && s4_tags[s4_way].valid && s4_tags[s4_way].dirty &&
                        !s4_states[s4_way].pending && !busy_ways[s4_way])
  else $error("maintenance write-back of way %0d that is not a settled dirty line", s4_way);

  a_match_onehot :
  assert property (@(posedge clk) disable iff (reset) s4_valid && s4_request |-> $onehot0(s4_match))
  else $error("line matched %b, more than one way", s4_match);

  a_hit_way_usable :
  assert property (@(posedge clk) disable iff (reset)
      s4_go && s4_hit |-> s4_tags[s4_way].valid && !s4_states[s4_way].pending)
  else $error("hit in way %0d that is invalid or pending", s4_way);

  a_go_not_in_flight :
  assert property (@(posedge clk) disable iff (reset)
      s4_go && (s4_request || s4_prefetch) |-> !line_busy)
  else $error("request serialized while its line is in flight");

  // ==========================================================================
  // Victim
  // ==========================================================================
  for (genvar w = 0; w < NUM_WAYS; w++) begin : g_victim_rules
    a_victim_not_in_flight :
    assert property (@(posedge clk) disable iff (reset) victim[w] |-> !busy_ways[w])
    else $error("way %0d chosen as victim while in flight", w);

    a_victim_not_pending :
    assert property (@(posedge clk) disable iff (reset) victim[w] |-> !s4_states[w].pending)
    else $error("way %0d chosen as victim with a fill pending", w);

    a_victim_not_protected :
    assert property (@(posedge clk) disable iff (reset) victim[w] |-> !s4_states[w].prot)
    else $error("way %0d chosen as victim while protected", w);

    a_victim_in_mask :
    assert property (@(posedge clk) disable iff (reset) victim[w] |-> s4_way_mask[w])
    else $error("way %0d chosen as victim outside the way mask", w);

    a_victim_owned :
    assert property (@(posedge clk) disable iff (reset)
        victim[w] && s4_part_en |-> !s4_tags[w].valid || s4_tags[w].owner == s4_part)
    else $error("way %0d of another partition chosen as victim", w);

    a_victim_marked_pending :
    assert property (@(posedge clk) disable iff (reset)
        victim[w] && !s4_nofill |-> s4_next_states[w].pending)
    else $error("allocated way %0d not marked pending", w);

    a_nofill_settled :
    assert property (@(posedge clk) disable iff (reset)
        victim[w] && s4_nofill |-> !s4_next_states[w].pending && s4_next_tags[w].valid &&
                                   s4_next_tags[w].dirty)
    else $error("way %0d allocated without a fill is not left valid, dirty and settled", w);
  end

  a_nofill_is_write_allocation :
  assert property (@(posedge clk) disable iff (reset)
      s4_go && s4_nofill |-> allocate ##1 inflight_alloc)
  else $error("no-fill allocation that is no allocation or takes no in-flight entry in S5");

  // ==========================================================================
  // No-fill allocations in flight
  // ==========================================================================
  // From S5 until the array releases the entry, which it does only after
  // the line's write (data array checker), the way is no victim and no other
  // operation of the pipeline reaches it.
  logic [INFLIGHT_ENTRIES-1:0] nofill_q;
  logic [           SET_W-1:0] nofill_set_q     [INFLIGHT_ENTRIES];
  logic [           WAY_W-1:0] nofill_way_q     [INFLIGHT_ENTRIES];
  logic                        nofill_victim;
  logic                        nofill_overtaken;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      nofill_q <= '0;
    end else begin
      for (int entry = 0; entry < INFLIGHT_ENTRIES; entry++) begin
        if (hit_valid && hit_inflight == INFLIGHT_W'(entry)) begin
          nofill_q[entry] <= hit_nofill;
        end else if (release_valid && release_index == INFLIGHT_W'(entry)) begin
          nofill_q[entry] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (hit_valid) begin
      nofill_set_q[hit_inflight] <= hit_set;
      nofill_way_q[hit_inflight] <= hit_way;
    end
  end

  always_comb begin
    nofill_victim    = 1'b0;
    nofill_overtaken = 1'b0;
    for (int entry = 0; entry < INFLIGHT_ENTRIES; entry++) begin
      if (nofill_q[entry] && allocate && s4_set == nofill_set_q[entry] &&
          s4_way == nofill_way_q[entry]) begin
        nofill_victim = 1'b1;
      end
      if (nofill_q[entry] && hit_valid && hit_set == nofill_set_q[entry] &&
          hit_way == nofill_way_q[entry]) begin
        nofill_overtaken = 1'b1;
      end
    end
  end

  a_nofill_not_victim :
  assert property (@(posedge clk) disable iff (reset) !nofill_victim)
  else $error("set %0d way %0d chosen as victim before its no-fill write", s4_set, s4_way);

  a_nofill_not_overtaken :
  assert property (@(posedge clk) disable iff (reset) !nofill_overtaken)
  else $error("set %0d way %0d sent to the array ahead of its no-fill write", hit_set, hit_way);

  // With +FORMAL_REACH a run prints how often a request met a set with a
  // no-fill write still owed, the antecedent of the two checks above.
  logic        nofill_set_met;
  int unsigned reach_nofill_alloc;
  int unsigned reach_nofill_hit;

  always_comb begin
    nofill_set_met = 1'b0;
    for (int entry = 0; entry < INFLIGHT_ENTRIES; entry++) begin
      if (nofill_q[entry] && s4_valid && s4_set == nofill_set_q[entry]) begin
        nofill_set_met = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (reset) begin
      reach_nofill_alloc <= 0;
      reach_nofill_hit   <= 0;
    end else begin
      reach_nofill_alloc <= reach_nofill_alloc + 32'(nofill_set_met && allocate);
      reach_nofill_hit   <= reach_nofill_hit + 32'(|nofill_q && hit_valid);
    end
  end

  final begin
    if ($test$plusargs("FORMAL_REACH")) begin
      $display("formal reach %m a_nofill_not_victim %0d", reach_nofill_alloc);
      $display("formal reach %m a_nofill_not_overtaken %0d", reach_nofill_hit);
    end
  end

  // ==========================================================================
  // In-flight table
  // ==========================================================================
  a_alloc_not_full :
  assert property (@(posedge clk) disable iff (reset) inflight_alloc |-> !inflight_full)
  else $error("in-flight entry taken while the table is full");

  a_release_valid_entry :
  assert property (@(posedge clk) disable iff (reset)
      release_valid |-> inflight_valid[release_index])
  else $error("in-flight entry %0d released while free", release_index);

  for (genvar i = 0; i < INFLIGHT_ENTRIES; i++) begin : g_unique
    for (genvar j = i + 1; j < INFLIGHT_ENTRIES; j++) begin : g_pair
      a_unique_line :
      assert property (@(posedge clk) disable iff (reset)
          !(inflight_valid[i] && inflight_valid[j] && inflight_line[i] == inflight_line[j]))
      else $error("in-flight entries %0d and %0d hold one line", i, j);
    end
  end

  // ==========================================================================
  // S5 never refused
  // ==========================================================================
  a_wack_taken :
  assert property (@(posedge clk) disable iff (reset) wack_valid |-> wack_ready)
  else $error("write acknowledgement refused");

  a_ser_every_go :
  assert property (@(posedge clk) disable iff (reset) ser_valid == (s5_valid || s5_prefetch))
  else $error("serialization record missing or extra");

  a_dispatch_on_go :
  assert property (@(posedge clk) disable iff (reset)
      (hit_valid || cmd_valid || wack_valid) |-> s5_valid)
  else $error("dispatch from S5 without a serialized operation");

  a_no_write_before_init :
  assert property (@(posedge clk) disable iff (reset) tag_write |-> init_done)
  else $error("row written from S5 during the initialization sweep");

  // ==========================================================================
  // Prefetch
  // ==========================================================================
  // A prefetch leaves S4 in its cycle and holds no slot. Unless it allocates,
  // it takes nothing in S5, and the only row it writes is the one it found,
  // which it writes back when S2 found an error in it.
  a_prefetch_not_held :
  assert property (@(posedge clk) disable iff (reset)
      s4_valid && s4_prefetch |-> !s4_replay && !s4_park)
  else $error("prefetch replayed or parked");

  a_prefetch_no_slot :
  assert property (@(posedge clk) disable iff (reset)
      s4_valid && s4_prefetch |=> !decide_valid && !rsp_give && !wack_valid)
  else $error("prefetch decided a slot or returned response space");

  a_prefetch_allocates :
  assert property (@(posedge clk) disable iff (reset)
      s4_go && s4_prefetch |-> allocate && !s4_hit && !s4_nofill ##1 cmd_valid && !hit_valid &&
                               !inflight_alloc)
  else $error("prefetch that goes is no allocation with a fill");

  a_prefetch_quiet :
  assert property (@(posedge clk) disable iff (reset)
      s4_valid && s4_prefetch && !s4_go |=> !cmd_valid && !hit_valid && !inflight_alloc)
  else $error("present or dropped prefetch dispatched");

  a_prefetch_row_as_found :
  assert property (@(posedge clk) disable iff (reset)
      s4_valid && s4_prefetch && !s4_go |-> s4_next_tags == s4_tags &&
                                            s4_next_states == s4_states)
  else $error("present or dropped prefetch changed its row");

  a_prefetch_recorded :
  assert property (@(posedge clk) disable iff (reset)
      s5_prefetch |-> ser_valid && ser_op == OP_PREFETCH)
  else $error("prefetch left S4 without its record");

endmodule

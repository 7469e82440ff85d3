// ============================================================================
// mnd_chk_formal_darray.sv : data array hit hold and miss-path bounds
// ============================================================================

module mnd_chk_formal_darray
  import mnd_pkg::*;
#(
    parameter  int unsigned MISS_WAIT_LIMIT = 8,
    parameter  int unsigned HIT_BOUND       = 24,
    parameter  int unsigned MISS_BOUND      = MISS_WAIT_LIMIT + 2,
    localparam int unsigned ENTRIES         = 8,
    localparam int unsigned INDEX_W         = $clog2(ENTRIES),
    localparam int unsigned PAIRS           = 2
) (
    input logic               clk,
    input logic               rst_n,
    input logic               hit_valid,
    input logic [INDEX_W-1:0] hit_inflight,
    input logic               done_valid,
    input logic [INDEX_W-1:0] done_inflight,
    // A read handed to the refetch fix-up leaves the array's care
    input logic               refetch_valid,
    input logic [INDEX_W-1:0] refetch_inflight,
    input logic               miss_valid,
    input logic               miss_ready,

    // Completed hits waiting for their release
    input logic [ENTRIES-1:0] release_pending,

    // Whole-line write of a no-fill allocation, and its way
    input logic             hit_nofill,
    input logic [SET_W-1:0] hit_set,
    input logic [WAY_W-1:0] hit_way,

    // Bank accesses of each pair in their issue cycle
    input logic [PAIRS-1:0]              issue_read,
    input logic [PAIRS-1:0]              issue_write,
    input logic [PAIRS-1:0]              issue_replace,
    input logic [PAIRS-1:0][  SET_W-1:0] issue_set,
    input logic [PAIRS-1:0][  WAY_W-1:0] issue_way,
    input logic [PAIRS-1:0][INDEX_W-1:0] issue_inflight
);

  // Reset and the two edges after it
  logic reset;

  mnd_chk_reset_window u_reset_window (
      .clk  (clk),
      .rst_n(rst_n),
      .reset(reset)
  );

  // ==========================================================================
  // Hits in flight and their age
  // ==========================================================================
  logic        [ENTRIES-1:0] held_q;
  int unsigned               age_q         [ENTRIES];
  int unsigned               miss_wait_q;
  int unsigned               release_wait_q[ENTRIES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q      <= '0;
      miss_wait_q <= 0;
      for (int entry = 0; entry < ENTRIES; entry++) begin
        age_q[entry]          <= 0;
        release_wait_q[entry] <= 0;
      end
    end else begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (hit_valid && hit_inflight == INDEX_W'(entry)) begin
          held_q[entry] <= 1'b1;
          age_q[entry]  <= 1;
        end else if ((done_valid && done_inflight == INDEX_W'(entry)) ||
                     (refetch_valid && refetch_inflight == INDEX_W'(entry))) begin
          held_q[entry] <= 1'b0;
          age_q[entry]  <= 0;
        end else if (held_q[entry]) begin
          age_q[entry] <= age_q[entry] + 1;
        end
      end
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (release_pending[entry] && !(done_valid && done_inflight == INDEX_W'(entry))) begin
          release_wait_q[entry] <= release_wait_q[entry] + 1;
        end else begin
          release_wait_q[entry] <= 0;
        end
      end
      miss_wait_q <= (miss_valid && !miss_ready) ? miss_wait_q + 1 : 0;
    end
  end

  // ==========================================================================
  // No-fill allocations not yet written
  // ==========================================================================
  logic [ENTRIES-1:0] nofill_owed_q;
  logic [  SET_W-1:0] nofill_set_q  [ENTRIES];
  logic [  WAY_W-1:0] nofill_way_q  [ENTRIES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      nofill_owed_q <= '0;
    end else begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (hit_valid && hit_inflight == INDEX_W'(entry)) begin
          nofill_owed_q[entry] <= hit_nofill;
        end else begin
          for (int p = 0; p < PAIRS; p++) begin
            if (issue_write[p] && issue_inflight[p] == INDEX_W'(entry)) begin
              nofill_owed_q[entry] <= 1'b0;
            end
          end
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

  // The entry keeps the way in the in-flight table, so it is no victim and
  // its line replays, until the line is written. Only the allocation's own
  // read-out reads the way before that.
  a_nofill_held :
  assert property (@(posedge clk) disable iff (reset) done_valid |-> !nofill_owed_q[done_inflight])
  else
    $error("in-flight entry %0d of a no-fill allocation released before its write", done_inflight);

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_nofill
    for (genvar p = 0; p < PAIRS; p++) begin : g_pair
      a_nofill_not_read_ahead :
      assert property (@(posedge clk) disable iff (reset)
          nofill_owed_q[entry] && issue_read[p] && issue_set[p] == nofill_set_q[entry] &&
          issue_way[p] == nofill_way_q[entry] |->
          issue_replace[p] && issue_inflight[p] == INDEX_W'(entry))
      else
        $error(
            "set %0d way %0d read ahead of its no-fill allocation's write",
            nofill_set_q[entry],
            nofill_way_q[entry]
        );
    end
  end

  // ==========================================================================
  // Bounds
  // ==========================================================================
  a_done_owed :
  assert property (@(posedge clk) disable iff (reset) done_valid |-> held_q[done_inflight])
  else $error("in-flight entry %0d released twice", done_inflight);

  a_miss_bound :
  assert property (@(posedge clk) disable iff (reset) miss_wait_q <= MISS_BOUND)
  else $error("miss-path operation waited %0d cycles", miss_wait_q);

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_hit
    a_release_bound :
    assert property (@(posedge clk) disable iff (reset) release_wait_q[entry] < ENTRIES)
    else
      $error(
          "completed hit on in-flight entry %0d waited %0d cycles for its release",
          entry,
          release_wait_q[entry]
      );

    a_hit_bound :
    assert property (@(posedge clk) disable iff (reset) age_q[entry] <= HIT_BOUND)
    else $error("hit held in-flight entry %0d for %0d cycles", entry, age_q[entry]);
  end

endmodule

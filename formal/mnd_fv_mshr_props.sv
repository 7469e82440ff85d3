// ============================================================================
// mnd_fv_mshr_props.sv : MSHR ownership, completion and S4 answers
// ============================================================================

module mnd_fv_mshr_props
  import mnd_pkg::*;
#(
    parameter  int unsigned NUM_MSHRS = 4,
    localparam int unsigned INDEX_W   = $clog2(NUM_MSHRS),
    localparam int unsigned TARGETS   = 4,
    localparam int unsigned COUNT_W   = 3
) (
    input logic clk,
    input logic rst_n,

    // S4 lookup and its answers
    input logic                   s4_valid,
    input logic [LINE_ADDR_W-1:0] s4_line,
    input logic                   s4_write,
    input logic                   s4_match,
    input logic [     MSHR_W-1:0] s4_match_id,
    input logic                   s4_merge_ok,
    input logic                   s4_alloc_ok,

    // S5 command and the entry it allocates
    input logic                            cmd_valid,
    input mnd_mshr_cmd_e                   cmd_kind,
    input logic          [     MSHR_W-1:0] cmd_id,
    input logic          [LINE_ADDR_W-1:0] cmd_line,
    input logic                            cmd_write,
    input logic                            cmd_victim_dirty,
    input logic          [    INDEX_W-1:0] alloc_entry,

    // Entries that are free, and the read targets each one holds
    input logic [NUM_MSHRS-1:0]              entry_free,
    input logic [NUM_MSHRS-1:0][COUNT_W-1:0] entry_targets,

    // Data array and memory events of each entry
    input logic                 fill_done,
    input logic [   MSHR_W-1:0] fill_done_mshr,
    input logic                 mem_r_valid,
    input logic [   MSHR_W-1:0] mem_r_id,
    input logic                 mem_r_last,
    input logic                 mem_r_error,
    input logic                 xfer_valid,
    input logic                 xfer_ready,
    input logic [  INDEX_W-1:0] xfer_entry,
    input logic [NUM_MSHRS-1:0] write_busy,
    // Fills whose line-out found an uncorrectable word
    input logic [NUM_MSHRS-1:0] fill_spoiled,

    // Prefetch allocations, their limits, hold and mark, and fill-done fix-ups
    input logic                    cmd_prefetch,
    input logic [      PART_W-1:0] cmd_part,
    input logic                    cmd_pf_useful,
    input logic                    s4_pf_free_ok,
    input logic [   NUM_MSHRS-1:0] pf_hold,
    input logic [   NUM_MSHRS-1:0] pf_mark,
    input logic                    inject_valid,
    input mnd_fixup_e              inject_fixup,
    input logic [      MSHR_W-1:0] inject_mshr,
    input logic                    inject_prefetched
);

  // ==========================================================================
  // Command decode
  // ==========================================================================
  logic alloc;
  logic alloc_writeback;
  logic alloc_kind;
  logic alloc_fill_read;
  logic alloc_write;
  logic merge;
  logic retire;

  // A write-back-only entry carries the dirty victim of a whole-line write
  // and never holds a line.
  assign alloc = cmd_valid & (cmd_kind == MSHR_ALLOC_FILL || cmd_kind == MSHR_BYPASS_READ ||
                              cmd_kind == MSHR_BYPASS_WRITE || cmd_kind == MSHR_WRITEBACK);
  assign alloc_writeback = cmd_valid & (cmd_kind == MSHR_WRITEBACK);
  assign alloc_kind = cmd_kind == MSHR_ALLOC_FILL || cmd_kind == MSHR_WRITEBACK;
  assign alloc_fill_read = alloc & (cmd_kind == MSHR_ALLOC_FILL || cmd_kind == MSHR_BYPASS_READ);
  assign alloc_write = alloc & ((alloc_kind & cmd_victim_dirty) | (cmd_kind == MSHR_BYPASS_WRITE));
  assign merge = cmd_valid & (cmd_kind == MSHR_MERGE);
  assign retire = cmd_valid & (cmd_kind == MSHR_RETIRE);

  // ==========================================================================
  // Shadow entries, built from commands and completions only
  // ==========================================================================
  typedef enum logic [1:0] {
    SHADOW_ALLOC        = 2'd0,
    SHADOW_BYPASS_READ  = 2'd1,
    SHADOW_BYPASS_WRITE = 2'd2
  } shadow_kind_e;

  logic         [NUM_MSHRS-1:0]                  busy_q;
  logic         [NUM_MSHRS-1:0]                  matching_q;
  shadow_kind_e [NUM_MSHRS-1:0]                  kind_q;
  logic         [NUM_MSHRS-1:0][LINE_ADDR_W-1:0] line_q;
  logic         [NUM_MSHRS-1:0]                  has_write_q;
  logic         [NUM_MSHRS-1:0]                  read_after_write_q;
  logic         [NUM_MSHRS-1:0]                  fill_owed_q;
  logic         [NUM_MSHRS-1:0]                  fill_error_q;
  logic         [NUM_MSHRS-1:0]                  fill_written_q;
  logic         [NUM_MSHRS-1:0]                  write_owed_q;
  logic         [NUM_MSHRS-1:0]                  retired_q;

  logic         [NUM_MSHRS-1:0]                  write_busy_q;
  logic         [NUM_MSHRS-1:0]                  freed;

  assign freed = entry_free & busy_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q             <= '0;
      write_busy_q       <= '0;
      matching_q         <= '0;
      has_write_q        <= '0;
      read_after_write_q <= '0;
      fill_owed_q        <= '0;
      fill_error_q       <= '0;
      fill_written_q     <= '0;
      write_owed_q       <= '0;
      retired_q          <= '0;
    end else begin
      write_busy_q <= write_busy;
      for (int entry = 0; entry < NUM_MSHRS; entry++) begin
        if (freed[entry]) begin
          busy_q[entry]     <= 1'b0;
          matching_q[entry] <= 1'b0;
        end
        if (retire && INDEX_W'(cmd_id) == INDEX_W'(entry)) begin
          retired_q[entry]  <= 1'b1;
          matching_q[entry] <= 1'b0;
        end
        if (merge && INDEX_W'(cmd_id) == INDEX_W'(entry)) begin
          if (cmd_write) begin
            has_write_q[entry] <= 1'b1;
          end else if (has_write_q[entry]) begin
            read_after_write_q[entry] <= 1'b1;
          end
        end

        if (mem_r_valid && INDEX_W'(mem_r_id) == INDEX_W'(entry)) begin
          if (mem_r_error) begin
            fill_error_q[entry] <= 1'b1;
          end
          if (mem_r_last) begin
            fill_owed_q[entry] <= 1'b0;
          end
        end
        if (fill_spoiled[entry]) begin
          fill_error_q[entry] <= 1'b1;
        end
        if (fill_done && INDEX_W'(fill_done_mshr) == INDEX_W'(entry)) begin
          fill_written_q[entry] <= 1'b1;
        end
        if (xfer_valid && xfer_ready && xfer_entry == INDEX_W'(entry)) begin
          write_owed_q[entry] <= 1'b1;
        end
        if (write_busy_q[entry] && !write_busy[entry]) begin
          write_owed_q[entry] <= 1'b0;
        end

        if (alloc && alloc_entry == INDEX_W'(entry)) begin
          busy_q[entry] <= 1'b1;
          matching_q[entry] <= ~alloc_writeback;
          kind_q[entry] <= (cmd_kind == MSHR_BYPASS_READ) ? SHADOW_BYPASS_READ :
                           (cmd_kind == MSHR_BYPASS_WRITE) ? SHADOW_BYPASS_WRITE : SHADOW_ALLOC;
          line_q[entry] <= cmd_line;
          has_write_q[entry] <= cmd_write & alloc_kind & ~alloc_writeback;
          read_after_write_q[entry] <= 1'b0;
          fill_owed_q[entry] <= alloc_fill_read;
          fill_error_q[entry] <= 1'b0;
          fill_written_q[entry] <= 1'b0;
          write_owed_q[entry] <= alloc_write;
          retired_q[entry] <= alloc_writeback;
        end
      end
    end
  end

  // An entry closes to merges with its last fill beat, whether it allocates
  // or bypasses, so no merge reaches S5 from the second cycle after that beat
  // on. The same rule runs in simulation as a_no_merge_after_fill of the MSHR
  // checker.
  logic [NUM_MSHRS-1:0] fill_read_q;
  logic [NUM_MSHRS-1:0] closed_before_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_read_q     <= '0;
      closed_before_q <= '0;
    end else begin
      for (int entry = 0; entry < NUM_MSHRS; entry++) begin
        closed_before_q[entry] <= busy_q[entry] & fill_read_q[entry] & ~fill_owed_q[entry] &
            ~(alloc && alloc_entry == INDEX_W'(entry));
        if (alloc && alloc_entry == INDEX_W'(entry)) begin
          fill_read_q[entry] <= alloc_fill_read;
        end
      end
    end
  end

  a_no_merge_after_fill :
  assert property (@(posedge clk) disable iff (!rst_n)
      !merge || !closed_before_q[INDEX_W'(cmd_id)]);

  // S4 answers held for a check against the entries one cycle later
  logic                   s4_valid_q;
  logic [LINE_ADDR_W-1:0] s4_line_q;
  logic                   s4_write_q;
  logic                   s4_match_q;
  logic [    INDEX_W-1:0] s4_match_id_q;
  logic                   s4_merge_ok_q;
  logic                   s4_alloc_ok_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s4_valid_q <= 1'b0;
    end else begin
      s4_valid_q <= s4_valid;
    end
    s4_line_q     <= s4_line;
    s4_write_q    <= s4_write;
    s4_match_q    <= s4_match;
    s4_match_id_q <= INDEX_W'(s4_match_id);
    s4_merge_ok_q <= s4_merge_ok;
    s4_alloc_ok_q <= s4_alloc_ok;
  end

  // ==========================================================================
  // Nothing lost or duplicated
  // ==========================================================================
  logic [NUM_MSHRS-1:0] line_taken;

  always_comb begin
    line_taken = '0;
    for (int first = 0; first < NUM_MSHRS; first++) begin
      for (int second = first + 1; second < NUM_MSHRS; second++) begin
        if (matching_q[first] && matching_q[second] && line_q[first] == line_q[second]) begin
          line_taken[first] = 1'b1;
        end
      end
    end
  end

  a_alloc_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) !alloc || entry_free[alloc_entry]);

  a_idle_free :
  assert property (@(posedge clk) disable iff (!rst_n) (~busy_q & ~entry_free) == '0);

  a_unique_line :
  assert property (@(posedge clk) disable iff (!rst_n) line_taken == '0);

  a_retire_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      !retire || (matching_q[INDEX_W'(cmd_id)] && kind_q[INDEX_W'(cmd_id)] == SHADOW_ALLOC &&
                  !fill_owed_q[INDEX_W'(cmd_id)] &&
                  (fill_written_q[INDEX_W'(cmd_id)] || fill_error_q[INDEX_W'(cmd_id)])));

  a_merge_owned :
  assert property (@(posedge clk) disable iff (!rst_n) !merge || matching_q[INDEX_W'(cmd_id)]);

  for (genvar entry = 0; entry < NUM_MSHRS; entry++) begin : g_entry
    // An entry leaves only with its fill in, its write answered, every read
    // target sent and, when it allocated, its line handed back to the tags.
    a_free_complete :
    assert property (@(posedge clk) disable iff (!rst_n)
        !freed[entry] || (!fill_owed_q[entry] && !write_owed_q[entry] &&
                          entry_targets[entry] == '0 &&
                          (kind_q[entry] != SHADOW_ALLOC || retired_q[entry])));

    a_targets_fit :
    assert property (@(posedge clk) disable iff (!rst_n) entry_targets[entry] <= COUNT_W'(TARGETS));
  end

  // ==========================================================================
  // S4 answers include the S5 command of the same cycle
  // ==========================================================================
  logic [NUM_MSHRS-1:0] holds_line;

  for (genvar entry = 0; entry < NUM_MSHRS; entry++) begin : g_holds
    assign holds_line[entry] = matching_q[entry] & (line_q[entry] == s4_line_q);
  end

  a_no_match_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      !s4_valid_q || s4_match_q || holds_line == '0);

  a_match_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      !s4_valid_q || !s4_match_q || !s4_merge_ok_q || holds_line[s4_match_id_q]);

  a_merge_read_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      !s4_valid_q || !s4_match_q || !s4_merge_ok_q || s4_write_q ||
      (entry_targets[s4_match_id_q] < COUNT_W'(TARGETS) &&
       kind_q[s4_match_id_q] != SHADOW_BYPASS_WRITE));

  a_merge_write_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      !s4_valid_q || !s4_match_q || !s4_merge_ok_q || !s4_write_q ||
      (kind_q[s4_match_id_q] == SHADOW_ALLOC && !read_after_write_q[s4_match_id_q] &&
       !fill_written_q[s4_match_id_q]));

  a_alloc_room :
  assert property (@(posedge clk) disable iff (!rst_n) !s4_valid_q || !s4_alloc_ok_q || !(&busy_q));

  // ==========================================================================
  // Prefetch entries
  // ==========================================================================
  // A prefetch holds its entry against the caps from its allocation until
  // the entry frees. Its mark stays until the first demand merge, and until
  // then the entry owes no read target.
  localparam int unsigned PF_MIN_FREE = pf_min_free(NUM_MSHRS);
  localparam int unsigned PF_SLICE_CAP = pf_slice_cap(NUM_MSHRS);
  localparam int unsigned PF_PART_CAP = pf_part_cap(NUM_MSHRS);
  localparam int unsigned HOLD_W = $clog2(NUM_MSHRS + 1);

  logic                                 alloc_prefetch;
  logic [NUM_MSHRS-1:0]                 pf_hold_q;
  logic [NUM_MSHRS-1:0]                 pf_mark_q;
  logic [NUM_MSHRS-1:0][    PART_W-1:0] pf_part_q;
  logic                                 s4_pf_free_ok_q;
  logic [   HOLD_W-1:0]                 free_count;
  logic [   HOLD_W-1:0]                 hold_count;
  logic [NUM_PARTS-1:0][    HOLD_W-1:0] part_hold_count;

  logic                                 merge_q;
  logic [   INDEX_W-1:0]                 merge_entry_q;
  logic [NUM_MSHRS-1:0]                 free_due_q;

  assign alloc_prefetch = alloc & (cmd_kind == MSHR_ALLOC_FILL) & cmd_prefetch;

  // A merge and a retire that frees are checked on the entry a cycle later
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      merge_q    <= 1'b0;
      free_due_q <= '0;
    end else begin
      merge_q <= merge;
      for (int entry = 0; entry < NUM_MSHRS; entry++) begin
        free_due_q[entry] <= retire && INDEX_W'(cmd_id) == INDEX_W'(entry) &&
            pf_mark_q[entry] && !write_busy[entry];
      end
    end
    merge_entry_q <= INDEX_W'(cmd_id);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pf_hold_q       <= '0;
      pf_mark_q       <= '0;
      s4_pf_free_ok_q <= 1'b0;
    end else begin
      s4_pf_free_ok_q <= s4_pf_free_ok;
      for (int entry = 0; entry < NUM_MSHRS; entry++) begin
        if (freed[entry]) begin
          pf_hold_q[entry] <= 1'b0;
          pf_mark_q[entry] <= 1'b0;
        end
        if (merge && INDEX_W'(cmd_id) == INDEX_W'(entry)) begin
          pf_mark_q[entry] <= 1'b0;
        end
        if (alloc && alloc_entry == INDEX_W'(entry)) begin
          pf_hold_q[entry] <= alloc_prefetch;
          pf_mark_q[entry] <= alloc_prefetch;
          pf_part_q[entry] <= cmd_part;
        end
      end
    end
  end

  always_comb begin
    free_count = '0;
    hold_count = '0;
    part_hold_count = '0;
    for (int entry = 0; entry < NUM_MSHRS; entry++) begin
      free_count = free_count + HOLD_W'(~busy_q[entry]);
      hold_count = hold_count + HOLD_W'(pf_hold_q[entry]);
      for (int part = 0; part < NUM_PARTS; part++) begin
        part_hold_count[part] = part_hold_count[part] +
            HOLD_W'(pf_hold_q[entry] && pf_part_q[entry] == PART_W'(part));
      end
    end
  end

  // The file drops the hold and the mark as the entry frees, a cycle before
  // the shadow sees the entry free
  a_pf_hold_kept :
  assert property (@(posedge clk) disable iff (!rst_n) pf_hold == (pf_hold_q & ~freed));

  a_pf_mark_kept :
  assert property (@(posedge clk) disable iff (!rst_n) pf_mark == (pf_mark_q & ~freed));

  a_pf_merge_clears :
  assert property (@(posedge clk) disable iff (!rst_n) !merge_q || !pf_mark[merge_entry_q]);

  a_pf_useful :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_pf_useful == (merge && !cmd_write && pf_mark_q[INDEX_W'(cmd_id)]));

  a_pf_slice_cap :
  assert property (@(posedge clk) disable iff (!rst_n) hold_count <= HOLD_W'(PF_SLICE_CAP));

  for (genvar part = 0; part < NUM_PARTS; part++) begin : g_pf_part
    a_pf_part_cap :
    assert property (@(posedge clk) disable iff (!rst_n)
        part_hold_count[part] <= HOLD_W'(PF_PART_CAP));
  end

  a_pf_free_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      !s4_valid_q || !s4_pf_free_ok_q || free_count >= HOLD_W'(PF_MIN_FREE));

  a_pf_fixup_mark :
  assert property (@(posedge clk) disable iff (!rst_n)
      !inject_valid ||
      inject_prefetched == (inject_fixup == FIXUP_FILL_DONE && pf_mark_q[INDEX_W'(inject_mshr)]));

  for (genvar entry = 0; entry < NUM_MSHRS; entry++) begin : g_pf_entry
    a_pf_no_target :
    assert property (@(posedge clk) disable iff (!rst_n)
        !pf_mark_q[entry] || entry_targets[entry] == '0);

    // With no target to deliver, a prefetch entry frees at its retire once
    // its victim's write has left, as a fill with its targets sent does
    a_pf_retire_frees :
    assert property (@(posedge clk) disable iff (!rst_n) !free_due_q[entry] || entry_free[entry]);
  end

  // A prefetch's whole life, from its allocation to its entry's free, fits
  // the proof's depth. Entry 0 is the first that an allocation takes.
  c_pf_life :
  cover property (@(posedge clk) disable iff (!rst_n) freed[0] && pf_hold_q[0] && fill_written_q[0]);

endmodule

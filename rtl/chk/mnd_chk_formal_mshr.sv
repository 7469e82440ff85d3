// ============================================================================
// mnd_chk_formal_mshr.sv : MSHR ownership, completion and S4 answers
// ============================================================================

module mnd_chk_formal_mshr
  import mnd_pkg::*;
#(
    parameter  int unsigned NUM_MSHRS = DEF_MSHRS,
    localparam int unsigned INDEX_W   = (NUM_MSHRS > 1) ? $clog2(NUM_MSHRS) : 1,
    localparam int unsigned KEY_W     = PORT_W + ROB_W,
    localparam int unsigned KEYS      = 1 << KEY_W,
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
    input logic          [      BEATS-1:0] cmd_beats,
    input logic          [     PORT_W-1:0] cmd_port,
    input logic          [      ROB_W-1:0] cmd_tag,
    input logic                            cmd_victim_dirty,
    input logic                            cmd_prefetch,
    input logic          [    INDEX_W-1:0] alloc_entry,

    // Entries that are free, and the read targets each one holds
    input logic [NUM_MSHRS-1:0]              entry_free,
    input logic [NUM_MSHRS-1:0][COUNT_W-1:0] entry_targets,

    // Read beats handed to the slice response unit
    input logic              rdata_valid,
    input logic              rdata_ready,
    input logic [PORT_W-1:0] rdata_port,
    input logic [ ROB_W-1:0] rdata_tag,
    input logic              rdata_beat,
    input logic              rdata_last,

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

    // Prefetch limits, hold and mark, and fill-done fix-ups. They read as no
    // prefetch until the bind connects them.
    input logic [   PART_W-1:0] cmd_part          = '0,
    input logic                 cmd_pf_useful     = 1'b0,
    input logic                 s4_pf_free_ok     = 1'b0,
    input logic [NUM_MSHRS-1:0] pf_hold           = '0,
    input logic [NUM_MSHRS-1:0] pf_mark           = '0,
    input logic                 inject_valid      = 1'b0,
    input mnd_fixup_e           inject_fixup      = FIXUP_FILL_DONE,
    input logic [   MSHR_W-1:0] inject_mshr       = '0,
    input logic                 inject_prefetched = 1'b0
);

  // Reset and the two edges after it
  logic reset;

  mnd_chk_reset_window u_reset_window (
      .clk  (clk),
      .rst_n(rst_n),
      .reset(reset)
  );

  // ==========================================================================
  // Command decode
  // ==========================================================================
  logic               alloc;
  logic               alloc_clean;
  logic               alloc_kind;
  logic               alloc_fill_read;
  logic               alloc_write;
  logic               merge;
  logic               retire;
  logic               read_target;
  logic [  KEY_W-1:0] cmd_key;
  logic [  KEY_W-1:0] rdata_key;
  logic [INDEX_W-1:0] cmd_entry;

  // A refetch allocates like a fill of its own way, with no victim. A clean's
  // entry only carries its write-back and never holds a line.
  assign alloc = cmd_valid & (cmd_kind inside {MSHR_ALLOC_FILL, MSHR_BYPASS_READ,
                                              MSHR_BYPASS_WRITE, MSHR_REFETCH, MSHR_CLEAN,
                                              MSHR_WRITEBACK});
  assign alloc_clean = cmd_valid & (cmd_kind inside {MSHR_CLEAN, MSHR_WRITEBACK});
  assign alloc_kind = cmd_kind inside {MSHR_ALLOC_FILL, MSHR_REFETCH, MSHR_CLEAN, MSHR_WRITEBACK};
  assign alloc_fill_read = alloc & (cmd_kind inside {MSHR_ALLOC_FILL, MSHR_BYPASS_READ,
                                                     MSHR_REFETCH});
  assign alloc_write = alloc & ((alloc_kind & cmd_victim_dirty & (cmd_kind != MSHR_REFETCH)) |
                                (cmd_kind == MSHR_BYPASS_WRITE));
  assign merge = cmd_valid & (cmd_kind == MSHR_MERGE);
  assign retire = cmd_valid & (cmd_kind == MSHR_RETIRE);
  // A prefetch allocates with no target
  assign read_target = ~cmd_write & ((alloc_fill_read & ~cmd_prefetch) | merge);
  assign cmd_key = {cmd_port, cmd_tag};
  assign rdata_key = {rdata_port, rdata_tag};
  assign cmd_entry = INDEX_W'(cmd_id);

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
  logic         [NUM_MSHRS-1:0]                  fill_read_q;
  logic         [NUM_MSHRS-1:0]                  fill_owed_q;
  logic         [NUM_MSHRS-1:0]                  fill_error_q;
  logic         [NUM_MSHRS-1:0]                  fill_written_q;
  logic         [NUM_MSHRS-1:0]                  write_owed_q;
  logic         [NUM_MSHRS-1:0]                  retired_q;
  logic         [NUM_MSHRS-1:0][      BEATS-1:0] arrived_q;

  // Read targets by port and tag: beats still owed, the entry that owes them
  // and which of them memory has returned
  logic         [     KEYS-1:0][      BEATS-1:0] owed_beats_q;
  logic         [     KEYS-1:0][    INDEX_W-1:0] owner_q;
  logic         [     KEYS-1:0]                  needs_fill_q;
  logic         [     KEYS-1:0][      BEATS-1:0] filled_q;

  logic         [NUM_MSHRS-1:0]                  write_busy_q;
  logic         [NUM_MSHRS-1:0]                  freed;
  logic                                          answer;
  logic         [    BEATS-1:0]                  answer_left;
  logic         [    BEATS-1:0]                  arriving;
  logic         [  INDEX_W-1:0]                  target_entry;

  assign freed = entry_free & busy_q;
  assign answer = rdata_valid & rdata_ready;
  assign arriving = (mem_r_valid && INDEX_W'(mem_r_id) == target_entry) ?
      (BEATS'(1) << mem_r_last) : '0;
  assign answer_left = owed_beats_q[rdata_key] & ~(BEATS'(1) << rdata_beat);
  assign target_entry = merge ? cmd_entry : alloc_entry;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q             <= '0;
      write_busy_q       <= '0;
      matching_q         <= '0;
      has_write_q        <= '0;
      read_after_write_q <= '0;
      fill_read_q        <= '0;
      fill_owed_q        <= '0;
      fill_error_q       <= '0;
      fill_written_q     <= '0;
      write_owed_q       <= '0;
      retired_q          <= '0;
      arrived_q          <= '0;
      owed_beats_q       <= '0;
      filled_q           <= '0;
    end else begin
      write_busy_q <= write_busy;
      for (int entry = 0; entry < NUM_MSHRS; entry++) begin
        if (freed[entry]) begin
          busy_q[entry]     <= 1'b0;
          matching_q[entry] <= 1'b0;
        end
        if (retire && cmd_entry == INDEX_W'(entry)) begin
          retired_q[entry]  <= 1'b1;
          matching_q[entry] <= 1'b0;
        end
        if (merge && cmd_entry == INDEX_W'(entry)) begin
          if (cmd_write) begin
            has_write_q[entry] <= 1'b1;
          end else if (has_write_q[entry]) begin
            read_after_write_q[entry] <= 1'b1;
          end
        end

        if (mem_r_valid && INDEX_W'(mem_r_id) == INDEX_W'(entry)) begin
          arrived_q[entry][mem_r_last] <= 1'b1;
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
          matching_q[entry] <= ~alloc_clean;
          kind_q[entry]             <= (cmd_kind == MSHR_BYPASS_READ) ? SHADOW_BYPASS_READ :
                                       (cmd_kind == MSHR_BYPASS_WRITE) ? SHADOW_BYPASS_WRITE :
                                       SHADOW_ALLOC;
          line_q[entry] <= cmd_line;
          has_write_q[entry] <= cmd_write & alloc_kind & ~alloc_clean;
          read_after_write_q[entry] <= 1'b0;
          fill_read_q[entry] <= alloc_fill_read;
          fill_owed_q[entry] <= alloc_fill_read;
          fill_error_q[entry] <= 1'b0;
          fill_written_q[entry] <= 1'b0;
          write_owed_q[entry] <= alloc_write;
          retired_q[entry] <= alloc_clean;
          arrived_q[entry] <= '0;
        end
      end

      for (int key = 0; key < KEYS; key++) begin
        if (mem_r_valid && INDEX_W'(mem_r_id) == owner_q[key]) begin
          filled_q[key][mem_r_last] <= 1'b1;
        end
      end
      if (answer) begin
        owed_beats_q[rdata_key] <= answer_left;
      end
      if (read_target) begin
        owed_beats_q[cmd_key] <= cmd_beats;
        filled_q[cmd_key]     <= (merge ? arrived_q[target_entry] : '0) | arriving;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_target) begin
      owner_q[cmd_key]      <= target_entry;
      needs_fill_q[cmd_key] <= merge ? fill_read_q[target_entry] : alloc_fill_read;
    end
  end

  // ==========================================================================
  // Nothing lost or duplicated
  // ==========================================================================
  logic line_taken;

  always_comb begin
    line_taken = 1'b0;
    for (int first = 0; first < NUM_MSHRS; first++) begin
      for (int second = first + 1; second < NUM_MSHRS; second++) begin
        if (matching_q[first] && matching_q[second] && line_q[first] == line_q[second]) begin
          line_taken = 1'b1;
        end
      end
    end
  end

  a_alloc_fresh :
  assert property (@(posedge clk) disable iff (reset) alloc |-> entry_free[alloc_entry])
  else $error("MSHR %0d allocated while in use", alloc_entry);

  a_idle_free :
  assert property (@(posedge clk) disable iff (reset) (~busy_q & ~entry_free) == '0)
  else $error("MSHR taken without an allocation (%b)", ~busy_q & ~entry_free);

  a_unique_line :
  assert property (@(posedge clk) disable iff (reset) !line_taken)
  else $error("two MSHRs match the same line");

  a_retire_owned :
  assert property (@(posedge clk) disable iff (reset)
      retire |-> matching_q[cmd_entry] && kind_q[cmd_entry] == SHADOW_ALLOC &&
                 !fill_owed_q[cmd_entry] && (fill_written_q[cmd_entry] || fill_error_q[cmd_entry]))
  else $error("MSHR %0d retired before its fill was written", cmd_entry);

  a_merge_owned :
  assert property (@(posedge clk) disable iff (reset) merge |-> matching_q[cmd_entry])
  else $error("merge into MSHR %0d, which holds no line", cmd_entry);

  for (genvar entry = 0; entry < NUM_MSHRS; entry++) begin : g_entry
    a_free_complete :
    assert property (@(posedge clk) disable iff (reset)
        freed[entry] |-> !fill_owed_q[entry] && !write_owed_q[entry] &&
                         entry_targets[entry] == '0 &&
                         (kind_q[entry] != SHADOW_ALLOC || retired_q[entry]))
    else $error("MSHR %0d freed with work outstanding", entry);

    a_targets_fit :
    assert property (@(posedge clk) disable iff (reset) entry_targets[entry] <= COUNT_W'(TARGETS))
    else $error("MSHR %0d holds more than %0d read targets", entry, TARGETS);
  end

  // ==========================================================================
  // Every read answered exactly once
  // ==========================================================================
  a_answer_owed :
  assert property (@(posedge clk) disable iff (reset) answer |-> owed_beats_q[rdata_key][rdata_beat])
  else $error("read beat %0d of port %0d tag %0d not owed", rdata_beat, rdata_port, rdata_tag);

  a_answer_last :
  assert property (@(posedge clk) disable iff (reset) answer |-> rdata_last == (answer_left == '0))
  else $error("last flag wrong on port %0d tag %0d", rdata_port, rdata_tag);

  a_answer_filled :
  assert property (@(posedge clk) disable iff (reset)
      answer && needs_fill_q[rdata_key] |-> filled_q[rdata_key][rdata_beat])
  else
    $error("read beat of port %0d tag %0d sent before memory returned it", rdata_port, rdata_tag);

  // ==========================================================================
  // S4 answers include the S5 command of the same cycle
  // ==========================================================================
  logic [LINE_ADDR_W-1:0] s4_line_q;
  logic [  NUM_MSHRS-1:0] holds_line;

  always_ff @(posedge clk) begin
    s4_line_q <= s4_line;
  end

  for (genvar entry = 0; entry < NUM_MSHRS; entry++) begin : g_holds
    assign holds_line[entry] = matching_q[entry] & (line_q[entry] == s4_line_q);
  end

  a_no_match_free :
  assert property (@(posedge clk) disable iff (reset) s4_valid && !s4_match |=> holds_line == '0)
  else $error("S4 missed an MSHR of its line");

  a_match_entry :
  assert property (@(posedge clk) disable iff (reset)
      s4_valid && s4_match && s4_merge_ok |=> holds_line[$past(
      INDEX_W'(s4_match_id)
  )])
  else $error("S4 merge answer names an MSHR without the line");

  a_merge_read_room :
  assert property (@(posedge clk) disable iff (reset)
      s4_valid && s4_match && s4_merge_ok && !s4_write |=>
          entry_targets[$past(
      INDEX_W'(s4_match_id)
  )] < COUNT_W'(TARGETS) && kind_q[$past(
      INDEX_W'(s4_match_id)
  )] != SHADOW_BYPASS_WRITE)
  else $error("S4 read merge answer without room");

  a_merge_write_order :
  assert property (@(posedge clk) disable iff (reset)
      s4_valid && s4_match && s4_merge_ok && s4_write |=>
          kind_q[$past(
      INDEX_W'(s4_match_id)
  )] == SHADOW_ALLOC && !read_after_write_q[$past(
      INDEX_W'(s4_match_id)
  )] && !fill_written_q[$past(
      INDEX_W'(s4_match_id)
  )])
  else $error("S4 write merge answer breaks the merge order");

  a_alloc_room :
  assert property (@(posedge clk) disable iff (reset) s4_valid && s4_alloc_ok |=> !(&busy_q))
  else $error("S4 allocation answer with every MSHR taken");

  // ==========================================================================
  // Prefetch entries
  // ==========================================================================
  localparam int unsigned PF_MIN_FREE = pf_min_free(NUM_MSHRS);
  localparam int unsigned PF_SLICE_CAP = pf_slice_cap(NUM_MSHRS);
  localparam int unsigned PF_PART_CAP = pf_part_cap(NUM_MSHRS);
  localparam int unsigned HOLD_W = $clog2(NUM_MSHRS + 1);

  logic                                 alloc_prefetch;
  logic [NUM_MSHRS-1:0]                 pf_hold_q;
  logic [NUM_MSHRS-1:0]                 pf_mark_q;
  logic [   PART_W-1:0]                 pf_part_q      [NUM_MSHRS];
  logic [   HOLD_W-1:0]                 free_count;
  logic [   HOLD_W-1:0]                 hold_count;
  logic [NUM_PARTS-1:0][    HOLD_W-1:0] part_hold_count;

  assign alloc_prefetch = alloc & (cmd_kind == MSHR_ALLOC_FILL) & cmd_prefetch;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pf_hold_q <= '0;
      pf_mark_q <= '0;
    end else begin
      for (int entry = 0; entry < NUM_MSHRS; entry++) begin
        if (freed[entry]) begin
          pf_hold_q[entry] <= 1'b0;
          pf_mark_q[entry] <= 1'b0;
        end
        if (merge && cmd_entry == INDEX_W'(entry)) begin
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
  assert property (@(posedge clk) disable iff (reset) pf_hold == (pf_hold_q & ~freed))
  else $error("prefetch hold lost or duplicated (%b, shadow %b)", pf_hold, pf_hold_q);

  a_pf_mark_kept :
  assert property (@(posedge clk) disable iff (reset) pf_mark == (pf_mark_q & ~freed))
  else $error("prefetch mark lost or duplicated (%b, shadow %b)", pf_mark, pf_mark_q);

  a_pf_merge_clears :
  assert property (@(posedge clk) disable iff (reset) merge |=> !pf_mark[$past(cmd_entry)])
  else $error("demand merge left the prefetch mark set");

  a_pf_useful :
  assert property (@(posedge clk) disable iff (reset)
      cmd_pf_useful == (merge && !cmd_write && pf_mark_q[cmd_entry]))
  else $error("useful merge of a prefetch misreported");

  a_pf_slice_cap :
  assert property (@(posedge clk) disable iff (reset) hold_count <= HOLD_W'(PF_SLICE_CAP))
  else $error("%0d MSHRs hold prefetches, above the slice cap", hold_count);

  for (genvar part = 0; part < NUM_PARTS; part++) begin : g_pf_part
    a_pf_part_cap :
    assert property (@(posedge clk) disable iff (reset)
        part_hold_count[part] <= HOLD_W'(PF_PART_CAP))
    else $error("partition %0d holds %0d prefetch MSHRs", part, part_hold_count[part]);
  end

  a_pf_free_kept :
  assert property (@(posedge clk) disable iff (reset)
      s4_valid && s4_pf_free_ok |=> free_count >= HOLD_W'(PF_MIN_FREE))
  else $error("prefetch allowed with %0d MSHRs free", free_count);

  a_pf_fixup_mark :
  assert property (@(posedge clk) disable iff (reset)
      inject_valid |->
      inject_prefetched == (inject_fixup == FIXUP_FILL_DONE && pf_mark_q[INDEX_W'(inject_mshr)]))
  else $error("fix-up of MSHR %0d carries a wrong prefetched flag", inject_mshr);

  for (genvar entry = 0; entry < NUM_MSHRS; entry++) begin : g_pf_entry
    a_pf_no_target :
    assert property (@(posedge clk) disable iff (reset) pf_mark_q[entry] |-> entry_targets[entry] == '0)
    else $error("prefetch MSHR %0d holds a read target before any merge", entry);

    // With no target to deliver, a prefetch entry frees at its retire once
    // its victim's write has left, as a fill with its targets sent does
    a_pf_retire_frees :
    assert property (@(posedge clk) disable iff (reset)
        retire && cmd_entry == INDEX_W'(entry) && pf_mark_q[entry] && !write_busy[entry] |=>
            entry_free[entry])
    else $error("prefetch MSHR %0d held past its retire", entry);
  end

  // ==========================================================================
  // Reach of the antecedents
  // ==========================================================================
  // With +FORMAL_REACH a run prints how often each property's antecedent
  // held.
  int unsigned reach_alloc;
  int unsigned reach_busy;
  int unsigned reach_matching;
  int unsigned reach_retire;
  int unsigned reach_merge;
  int unsigned reach_freed;
  int unsigned reach_targets;
  int unsigned reach_answer;
  int unsigned reach_answer_fill;
  int unsigned reach_no_match;
  int unsigned reach_merge_ok;
  int unsigned reach_merge_read;
  int unsigned reach_merge_write;
  int unsigned reach_alloc_ok;
  int unsigned reach_pf_hold;
  int unsigned reach_pf_merge;
  int unsigned reach_pf_free_ok;
  int unsigned reach_pf_fixup;
  int unsigned reach_pf_retire;

  always_ff @(posedge clk) begin
    if (reset) begin
      reach_alloc       <= 0;
      reach_busy        <= 0;
      reach_matching    <= 0;
      reach_retire      <= 0;
      reach_merge       <= 0;
      reach_freed       <= 0;
      reach_targets     <= 0;
      reach_answer      <= 0;
      reach_answer_fill <= 0;
      reach_no_match    <= 0;
      reach_merge_ok    <= 0;
      reach_merge_read  <= 0;
      reach_merge_write <= 0;
      reach_alloc_ok    <= 0;
      reach_pf_hold     <= 0;
      reach_pf_merge    <= 0;
      reach_pf_free_ok  <= 0;
      reach_pf_fixup    <= 0;
      reach_pf_retire   <= 0;
    end else begin
      reach_alloc <= reach_alloc + 32'(alloc);
      reach_busy <= reach_busy + 32'(|busy_q);
      reach_matching <= reach_matching + 32'($countones(matching_q) > 1);
      reach_retire <= reach_retire + 32'(retire);
      reach_merge <= reach_merge + 32'(merge);
      reach_freed <= reach_freed + 32'(|freed);
      reach_targets <= reach_targets + 32'(entry_targets != '0);
      reach_answer <= reach_answer + 32'(answer);
      reach_answer_fill <= reach_answer_fill + 32'(answer && needs_fill_q[rdata_key]);
      reach_no_match <= reach_no_match + 32'(s4_valid && !s4_match);
      reach_merge_ok <= reach_merge_ok + 32'(s4_valid && s4_match && s4_merge_ok);
      reach_merge_read <= reach_merge_read + 32'(s4_valid && s4_match && s4_merge_ok && !s4_write);
      reach_merge_write <= reach_merge_write + 32'(s4_valid && s4_match && s4_merge_ok && s4_write);
      reach_alloc_ok <= reach_alloc_ok + 32'(s4_valid && s4_alloc_ok);
      reach_pf_hold <= reach_pf_hold + 32'(pf_hold_q != '0);
      reach_pf_merge <= reach_pf_merge + 32'(merge && pf_mark_q[cmd_entry]);
      reach_pf_free_ok <= reach_pf_free_ok + 32'(s4_valid && s4_pf_free_ok);
      reach_pf_fixup <= reach_pf_fixup + 32'(inject_valid && inject_prefetched);
      reach_pf_retire <= reach_pf_retire + 32'(retire && pf_mark_q[cmd_entry]);
    end
  end

  final begin
    if ($test$plusargs("FORMAL_REACH")) begin
      $display("formal reach %m a_alloc_fresh %0d", reach_alloc);
      $display("formal reach %m a_idle_free %0d", reach_busy);
      $display("formal reach %m a_unique_line %0d", reach_matching);
      $display("formal reach %m a_retire_owned %0d", reach_retire);
      $display("formal reach %m a_merge_owned %0d", reach_merge);
      $display("formal reach %m a_free_complete %0d", reach_freed);
      $display("formal reach %m a_targets_fit %0d", reach_targets);
      $display("formal reach %m a_answer_owed %0d", reach_answer);
      $display("formal reach %m a_answer_last %0d", reach_answer);
      $display("formal reach %m a_answer_filled %0d", reach_answer_fill);
      $display("formal reach %m a_no_match_free %0d", reach_no_match);
      $display("formal reach %m a_match_entry %0d", reach_merge_ok);
      $display("formal reach %m a_merge_read_room %0d", reach_merge_read);
      $display("formal reach %m a_merge_write_order %0d", reach_merge_write);
      $display("formal reach %m a_alloc_room %0d", reach_alloc_ok);
      $display("formal reach %m a_pf_hold_kept %0d", reach_pf_hold);
      $display("formal reach %m a_pf_mark_kept %0d", reach_pf_hold);
      $display("formal reach %m a_pf_slice_cap %0d", reach_pf_hold);
      $display("formal reach %m a_pf_part_cap %0d", reach_pf_hold);
      $display("formal reach %m a_pf_no_target %0d", reach_pf_hold);
      $display("formal reach %m a_pf_merge_clears %0d", reach_pf_merge);
      $display("formal reach %m a_pf_useful %0d", reach_pf_merge);
      $display("formal reach %m a_pf_free_kept %0d", reach_pf_free_ok);
      $display("formal reach %m a_pf_fixup_mark %0d", reach_pf_fixup);
      $display("formal reach %m a_pf_retire_frees %0d", reach_pf_retire);
    end
  end

endmodule

// ============================================================================
// mnd_chk_mshr.sv : MSHR ownership, victim order and memory order rules
// ============================================================================

module mnd_chk_mshr
  import mnd_pkg::*;
#(
    parameter  int unsigned NUM_MSHRS   = DEF_MSHRS,
    parameter  int unsigned WRITE_SLOTS = DEF_WSLOTS,
    // Cycles an entry may stay allocated before it counts as lost
    parameter  int unsigned FREE_BOUND  = 20000,
    localparam int unsigned INDEX_W     = (NUM_MSHRS > 1) ? $clog2(NUM_MSHRS) : 1,
    localparam int unsigned SLOT_W      = (WRITE_SLOTS > 1) ? $clog2(WRITE_SLOTS) : 1,
    localparam int unsigned TARGET_W    = 3
) (
    input logic clk,
    input logic rst_n,

    // S5 commands and the entry they allocate
    input logic                            cmd_valid,
    input mnd_mshr_cmd_e                   cmd_kind,
    input logic          [     MSHR_W-1:0] cmd_id,
    input logic                            cmd_write,
    input logic          [LINE_ADDR_W-1:0] cmd_line,
    input logic          [      SET_W-1:0] cmd_set,
    input logic          [      WAY_W-1:0] cmd_way,
    input logic                            cmd_victim_dirty,
    input logic          [LINE_ADDR_W-1:0] cmd_victim_line,
    input logic          [    INDEX_W-1:0] alloc_entry,

    // Entry state
    input logic [  NUM_MSHRS-1:0] entry_free,
    input logic [  NUM_MSHRS-1:0] entry_active,
    input logic [LINE_ADDR_W-1:0] entry_line  [NUM_MSHRS],

    // Data array fill and victim read ports
    input logic                 miss_valid,
    input logic                 miss_ready,
    input logic [   MSHR_W-1:0] miss_mshr,
    input logic [    SET_W-1:0] miss_set,
    input logic [    WAY_W-1:0] miss_way,
    input logic                 vread_valid,
    input logic                 vread_ready,
    input logic [   MSHR_W-1:0] vread_mshr,
    input logic [    SET_W-1:0] vread_set,
    input logic [    WAY_W-1:0] vread_way,
    input logic                 victim_valid,
    input logic [   MSHR_W-1:0] victim_mshr,
    input logic [NUM_MSHRS-1:0] victim_waiting,
    input logic                 fill_done,
    input logic [   MSHR_W-1:0] fill_done_mshr,

    // Fill beats into the MSHR file
    input logic              r_valid,
    input logic [MSHR_W-1:0] r_id,
    input logic              r_last,

    // Fix-ups leaving the MSHR file
    input logic                    fixup_valid,
    input logic                    fixup_ready,
    input mnd_fixup_e              fixup_kind,
    input logic       [MSHR_W-1:0] fixup_mshr,

    // Rows handed to the write-back unit
    input logic                   xfer_valid,
    input logic                   xfer_ready,
    input logic [    INDEX_W-1:0] xfer_entry,
    input logic [LINE_ADDR_W-1:0] xfer_line,

    // Slice memory channels
    input logic                   ar_valid,
    input logic                   ar_ready,
    input logic [LINE_ADDR_W-1:0] ar_line,
    input logic [     MSHR_W-1:0] ar_id,
    input logic                   aw_valid,
    input logic                   aw_ready,
    input logic [LINE_ADDR_W-1:0] aw_line,
    input logic [    WSLOT_W-1:0] aw_id,
    input logic [    INDEX_W-1:0] aw_entry,
    input logic                   b_valid,
    input logic                   b_ready,
    input logic [    WSLOT_W-1:0] b_id,

    // Line buffer read-outs and their errors
    input logic                      buffer_modify_check,
    input logic                      buffer_deliver_check,
    input logic                      buffer_line_out,
    input logic                      deliver_uncorrectable,
    input mnd_resp_e                 deliver_resp,
    input logic      [NUM_MSHRS-1:0] fill_spoiled,
    input logic                      xfer_uncorrectable,
    input logic      [NUM_MSHRS-1:0] written_uncorrectable,
    input logic                      buffer_err_valid,

    // Walk snapshot, and entries whose failed fill or bypass write still owes a write
    input logic                 walk_snapshot,
    input logic                 walk_pending,
    input logic [NUM_MSHRS-1:0] write_owed,
    input logic [NUM_MSHRS-1:0] entry_leave,

    // Writes recorded in the write-back unit, ready for a slot, and loaded
    input logic [NUM_MSHRS-1:0] write_recorded,
    input logic [NUM_MSHRS-1:0] write_candidate,
    input logic [NUM_MSHRS-1:0] write_issue,

    // Whether the pipeline keeps one entry free for refetch fix-ups
    input logic spare_kept,

    // Prefetch allocations, the entries that hold a prefetch or still carry
    // its mark, their partitions and their read targets
    input logic                               cmd_prefetch,
    input logic [NUM_MSHRS-1:0]               pf_hold,
    input logic [NUM_MSHRS-1:0]               pf_mark,
    input logic [   PART_W-1:0]               entry_part   [NUM_MSHRS],
    input logic [NUM_MSHRS-1:0][TARGET_W-1:0] entry_targets
);

  // Reset and the two edges after it
  logic reset;

  mnd_chk_reset_window u_reset_window (
      .clk  (clk),
      .rst_n(rst_n),
      .reset(reset)
  );

  localparam int unsigned COUNT_W = $clog2(FREE_BOUND + 1);

  // ==========================================================================
  // Command decode
  // ==========================================================================
  logic alloc;
  logic alloc_fill;
  logic alloc_victim;
  logic alloc_bypass_write;

  assign alloc = cmd_valid & (cmd_kind inside {MSHR_ALLOC_FILL, MSHR_BYPASS_READ, MSHR_BYPASS_WRITE,
                                              MSHR_REFETCH, MSHR_CLEAN, MSHR_WRITEBACK});
  assign alloc_fill = cmd_valid & (cmd_kind inside {MSHR_ALLOC_FILL, MSHR_BYPASS_READ,
                                                   MSHR_REFETCH});
  assign alloc_victim = cmd_valid & cmd_victim_dirty &
      (cmd_kind inside {MSHR_ALLOC_FILL, MSHR_CLEAN, MSHR_WRITEBACK});
  assign alloc_bypass_write = cmd_valid & (cmd_kind == MSHR_BYPASS_WRITE);

  // ==========================================================================
  // Shadow state
  // ==========================================================================
  longint unsigned                   now_q;
  logic            [  NUM_MSHRS-1:0] victim_owed_q;
  logic            [      SET_W-1:0] alloc_set_q    [  NUM_MSHRS];
  logic            [      WAY_W-1:0] alloc_way_q    [  NUM_MSHRS];
  logic            [  NUM_MSHRS-1:0] read_owed_q;
  longint unsigned                   read_serial_q  [  NUM_MSHRS];
  logic            [  NUM_MSHRS-1:0] write_open_q;
  logic            [LINE_ADDR_W-1:0] write_line_q   [  NUM_MSHRS];
  longint unsigned                   write_serial_q [  NUM_MSHRS];
  logic            [WRITE_SLOTS-1:0] flight_q;
  logic            [LINE_ADDR_W-1:0] flight_line_q  [WRITE_SLOTS];
  longint unsigned                   flight_serial_q[WRITE_SLOTS];
  logic            [    COUNT_W-1:0] busy_cycles_q  [  NUM_MSHRS];
  logic            [  NUM_MSHRS-1:0] walk_entry_q;
  longint unsigned                   record_serial_q[  NUM_MSHRS];
  logic            [WRITE_SLOTS-1:0] walk_flight_q;

  logic                              ar_fire;
  logic                              aw_fire;
  logic                              b_fire;
  logic                              xfer_fire;
  logic                              miss_fire;
  logic                              vread_fire;
  logic                              fixup_fire;

  assign ar_fire   = ar_valid & ar_ready;
  assign aw_fire   = aw_valid & aw_ready;
  assign b_fire    = b_valid & b_ready;
  assign xfer_fire = xfer_valid & xfer_ready;
  assign miss_fire = miss_valid & miss_ready;
  assign vread_fire = vread_valid & vread_ready;
  assign fixup_fire = fixup_valid & fixup_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now_q         <= '0;
      victim_owed_q <= '0;
      read_owed_q   <= '0;
      write_open_q  <= '0;
      flight_q      <= '0;
      walk_entry_q  <= '0;
      walk_flight_q <= '0;
      for (int unsigned entry = 0; entry < NUM_MSHRS; entry++) begin
        busy_cycles_q[entry] <= '0;
      end
    end else begin
      now_q <= now_q + 1;

      for (int unsigned entry = 0; entry < NUM_MSHRS; entry++) begin
        if (entry_free[entry]) begin
          busy_cycles_q[entry] <= '0;
        end else if (busy_cycles_q[entry] != COUNT_W'(FREE_BOUND)) begin
          busy_cycles_q[entry] <= busy_cycles_q[entry] + 1'b1;
        end
      end

      if (victim_valid) begin
        victim_owed_q[INDEX_W'(victim_mshr)] <= 1'b0;
      end
      if (ar_fire) begin
        read_owed_q[INDEX_W'(ar_id)] <= 1'b0;
      end
      // A write moves from its entry to its write ID when it leaves
      if (aw_fire) begin
        write_open_q[aw_entry]          <= 1'b0;
        flight_q[SLOT_W'(aw_id)]        <= 1'b1;
        flight_line_q[SLOT_W'(aw_id)]   <= aw_line;
        flight_serial_q[SLOT_W'(aw_id)] <= write_serial_q[aw_entry];
      end
      if (b_fire) begin
        flight_q[SLOT_W'(b_id)] <= 1'b0;
      end

      for (int unsigned entry = 0; entry < NUM_MSHRS; entry++) begin
        if (write_recorded[entry]) begin
          record_serial_q[entry] <= now_q;
        end
      end

      // Every MSHR in use at a walk's drain point, and every write it sends
      // from then on, until that write's response
      if (walk_snapshot) begin
        walk_entry_q <= ~entry_free;
      end else begin
        walk_entry_q <= walk_entry_q & ~entry_free;
      end
      if (b_fire) begin
        walk_flight_q[SLOT_W'(b_id)] <= 1'b0;
      end
      if (walk_snapshot) begin
        for (int unsigned slot = 0; slot < WRITE_SLOTS; slot++) begin
          if (flight_q[slot] && !(b_fire && SLOT_W'(b_id) == SLOT_W'(slot))) begin
            walk_flight_q[slot] <= 1'b1;
          end
        end
      end
      if (aw_fire && (walk_entry_q[aw_entry] || (walk_snapshot && !entry_free[aw_entry]))) begin
        walk_flight_q[SLOT_W'(aw_id)] <= 1'b1;
      end

      if (alloc) begin
        victim_owed_q[alloc_entry] <= alloc_victim;
        alloc_set_q[alloc_entry]   <= cmd_set;
        alloc_way_q[alloc_entry]   <= cmd_way;
      end
      if (alloc_fill) begin
        read_owed_q[alloc_entry]   <= 1'b1;
        read_serial_q[alloc_entry] <= now_q;
      end
      if (alloc_victim || alloc_bypass_write) begin
        write_open_q[alloc_entry]   <= 1'b1;
        write_line_q[alloc_entry]   <= alloc_victim ? cmd_victim_line : cmd_line;
        write_serial_q[alloc_entry] <= now_q;
      end

      // Merged bytes of a failed fill are a write that no command announced
      if (xfer_fire && !write_open_q[xfer_entry]) begin
        write_open_q[xfer_entry]   <= 1'b1;
        write_line_q[xfer_entry]   <= xfer_line;
        write_serial_q[xfer_entry] <= now_q;
      end
    end
  end

  // ==========================================================================
  // Rule evaluation
  // ==========================================================================
  logic same_line_active;
  logic read_before_write;
  logic write_before_write;
  logic stuck_entry;
  logic older_write_passed;

  always_comb begin
    older_write_passed = 1'b0;
    for (int unsigned picked = 0; picked < NUM_MSHRS; picked++) begin
      for (int unsigned other = 0; other < NUM_MSHRS; other++) begin
        if (write_issue[picked] && write_candidate[other] &&
            record_serial_q[other] < record_serial_q[picked]) begin
          older_write_passed = 1'b1;
        end
      end
    end
  end

  always_comb begin
    same_line_active = 1'b0;
    for (int unsigned first = 0; first < NUM_MSHRS; first++) begin
      for (int unsigned second = first + 1; second < NUM_MSHRS; second++) begin
        if (entry_active[first] && entry_active[second] &&
            entry_line[first] == entry_line[second]) begin
          same_line_active = 1'b1;
        end
      end
    end
  end

  always_comb begin
    read_before_write  = 1'b0;
    write_before_write = 1'b0;
    stuck_entry        = 1'b0;
    for (int unsigned slot = 0; slot < WRITE_SLOTS; slot++) begin
      if (ar_fire && flight_q[slot] && flight_line_q[slot] == ar_line &&
          flight_serial_q[slot] < read_serial_q[INDEX_W'(ar_id)]) begin
        read_before_write = 1'b1;
      end
      if (aw_fire && flight_q[slot] && flight_line_q[slot] == aw_line &&
          flight_serial_q[slot] < write_serial_q[aw_entry]) begin
        write_before_write = 1'b1;
      end
    end
    for (int unsigned slot = 0; slot < NUM_MSHRS; slot++) begin
      if (ar_fire && write_open_q[slot] && write_line_q[slot] == ar_line &&
          write_serial_q[slot] < read_serial_q[INDEX_W'(ar_id)]) begin
        read_before_write = 1'b1;
      end
      if (aw_fire && slot != int'(aw_entry) && write_open_q[slot] &&
          write_line_q[slot] == aw_line && write_serial_q[slot] < write_serial_q[aw_entry]) begin
        write_before_write = 1'b1;
      end
      if (busy_cycles_q[slot] == COUNT_W'(FREE_BOUND)) begin
        stuck_entry = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  a_alloc_free :
  assert property (@(posedge clk) disable iff (reset) alloc |-> entry_free[alloc_entry])
  else $error("MSHR %0d allocated while in use", alloc_entry);

  // The registered pick names the lowest free entry in every cycle
  a_alloc_lowest_free :
  assert property (@(posedge clk) disable iff (reset)
      entry_free != '0 |->
      entry_free[alloc_entry] && (entry_free & ((NUM_MSHRS'(1) << alloc_entry) - 1'b1)) == '0)
  else $error("MSHR %0d picked for allocation, not the lowest free entry", alloc_entry);

  a_alloc_taken :
  assert property (@(posedge clk) disable iff (reset) alloc |=> !entry_free[$past(alloc_entry)])
  else $error("MSHR allocation did not take the entry");

  a_one_line_one_entry :
  assert property (@(posedge clk) disable iff (reset) !same_line_active)
  else $error("two active MSHRs hold the same line");

  a_victim_before_fill :
  assert property (@(posedge clk) disable iff (reset)
      miss_fire |-> !victim_owed_q[INDEX_W'(miss_mshr)])
  else $error("MSHR %0d fill written before its victim was read", miss_mshr);

  a_fill_to_own_way :
  assert property (@(posedge clk) disable iff (reset)
      miss_fire |-> miss_set == alloc_set_q[INDEX_W'(miss_mshr)] &&
                    miss_way == alloc_way_q[INDEX_W'(miss_mshr)])
  else $error("MSHR %0d fill on a way it does not own", miss_mshr);

  // The victim port takes a read in every cycle while victims wait
  a_victim_reads_back_to_back :
  assert property (@(posedge clk) disable iff (reset)
      vread_valid && vread_ready && (|victim_waiting) |=> vread_valid)
  else $error("victim read port idle while a victim waits");

  a_victim_read_own_way :
  assert property (@(posedge clk) disable iff (reset)
      vread_fire |-> vread_set == alloc_set_q[INDEX_W'(vread_mshr)] &&
                     vread_way == alloc_way_q[INDEX_W'(vread_mshr)] &&
                     victim_owed_q[INDEX_W'(vread_mshr)])
  else $error("MSHR %0d victim read on a way it does not own or twice", vread_mshr);

  a_read_owed :
  assert property (@(posedge clk) disable iff (reset) ar_fire |-> read_owed_q[INDEX_W'(ar_id)])
  else $error("fill read for MSHR %0d that has none outstanding", ar_id);

  a_read_after_writes :
  assert property (@(posedge clk) disable iff (reset) !read_before_write)
  else $error("fill read of line %h passed an earlier write of the line", ar_line);

  a_write_after_writes :
  assert property (@(posedge clk) disable iff (reset) !write_before_write)
  else $error("write of line %h passed an earlier write of the line", aw_line);

  a_write_announced :
  assert property (@(posedge clk) disable iff (reset) aw_fire |-> write_open_q[aw_entry])
  else $error("write from MSHR %0d with no write outstanding", aw_entry);

  a_write_id_unused :
  assert property (@(posedge clk) disable iff (reset) aw_fire |-> !flight_q[SLOT_W'(aw_id)])
  else $error("write ID %0d reused before its response", aw_id);

  a_response_owed :
  assert property (@(posedge clk) disable iff (reset) b_fire |-> flight_q[SLOT_W'(b_id)])
  else $error("write response for ID %0d with no write outstanding", b_id);

  // The line buffer has one read port, so one error record covers a cycle
  a_buffer_one_read_out :
  assert property (@(posedge clk) disable iff (reset) $onehot0(
      {buffer_modify_check, buffer_deliver_check, buffer_line_out}
  ))
  else $error("two line buffer read-outs in one cycle");

  a_buffer_error_read :
  assert property (@(posedge clk) disable iff (reset) buffer_err_valid |-> $past(
      buffer_modify_check | buffer_deliver_check | buffer_line_out
  ))
  else $error("line buffer error reported without a read-out");

  a_uncorrectable_not_okay :
  assert property (@(posedge clk) disable iff (reset)
      buffer_deliver_check && deliver_uncorrectable |-> deliver_resp != RESP_OKAY)
  else $error("uncorrectable line buffer word delivered with OKAY");

  a_spoiled_fill_not_written :
  assert property (@(posedge clk) disable iff (reset)
      miss_valid |-> !fill_spoiled[INDEX_W'(miss_mshr)])
  else $error("MSHR %0d wrote an uncorrectable fill to the array", miss_mshr);

  a_uncorrectable_row_poisons :
  assert property (@(posedge clk) disable iff (reset)
      xfer_fire && xfer_uncorrectable |=> written_uncorrectable[$past(
      xfer_entry
  )])
  else $error("uncorrectable row of MSHR %0d left without its error", $past(xfer_entry));

  // Only a refetch fix-up takes the last free entry
  a_spare_for_refetch :
  assert property (@(posedge clk) disable iff (reset)
      spare_kept && alloc && cmd_kind != MSHR_REFETCH |->
      |(entry_free & ~(NUM_MSHRS'(1) << alloc_entry)))
  else $error("%s took the MSHR kept for refetch fix-ups", cmd_kind.name());

  // Waiting writes take write slots oldest first
  a_write_oldest_first :
  assert property (@(posedge clk) disable iff (reset) $onehot0(write_issue) && !older_write_passed)
  else $error("a write took a write slot ahead of an older waiting write");

  // A write that a walk waits for keeps the walk open until its response
  a_walk_waits_for_write :
  assert property (@(posedge clk) disable iff (reset)
      (|walk_flight_q) || (|(walk_entry_q & write_open_q)) |-> walk_pending)
  else $error("walk stopped waiting while a write of its snapshot awaits its response");

  // A failed fill's merged bytes, or a bypass write, are sent before the
  // entry retires, so a request of the line parks behind the entry until then
  a_owed_write_holds_entry :
  assert property (@(posedge clk) disable iff (reset) !(|(write_owed & entry_leave)))
  else $error("MSHR retired or freed before the write it owes was sent");

  a_entry_freed :
  assert property (@(posedge clk) disable iff (reset) !stuck_entry)
  else $error("an MSHR stayed allocated for %0d cycles", FREE_BOUND);

  // ==========================================================================
  // Release of allocating fills
  // ==========================================================================
  // An allocating entry closes with its last fill beat, writes its line into
  // the array, and only then sends its fill-done fix-up, whose S5 releases it.
  logic [NUM_MSHRS-1:0][BEATS-1:0] beat_seen_q;
  logic [NUM_MSHRS-1:0]            fill_kind_q;
  logic [NUM_MSHRS-1:0]            written_q;
  logic [NUM_MSHRS-1:0]            fixup_sent_q;
  logic [NUM_MSHRS-1:0]            filled;
  logic [NUM_MSHRS-1:0]            filled_before_q;

  for (genvar entry = 0; entry < NUM_MSHRS; entry++) begin : g_filled
    assign filled[entry] = &beat_seen_q[entry];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_seen_q  <= '0;
      fill_kind_q  <= '0;
      written_q    <= '0;
      fixup_sent_q <= '0;
      filled_before_q <= '0;
    end else begin
      filled_before_q <= filled & ~(alloc ? NUM_MSHRS'(1) << alloc_entry : '0);
      if (r_valid) begin
        beat_seen_q[INDEX_W'(r_id)] <= beat_seen_q[INDEX_W'(r_id)] | (r_last ? 2'b10 : 2'b01);
      end
      if (fill_done) begin
        written_q[INDEX_W'(fill_done_mshr)] <= 1'b1;
      end
      if (fixup_fire) begin
        fixup_sent_q[INDEX_W'(fixup_mshr)] <= 1'b1;
      end
      if (alloc) begin
        beat_seen_q[alloc_entry]  <= '0;
        fill_kind_q[alloc_entry]  <= cmd_kind inside {MSHR_ALLOC_FILL, MSHR_REFETCH};
        written_q[alloc_entry]    <= 1'b0;
        fixup_sent_q[alloc_entry] <= 1'b0;
      end
    end
  end

  // Every entry that fills closes with its last beat, a bypass read too, so
  // only a merge decided in S4 in the cycle of that beat still reaches S5
  a_no_merge_after_fill :
  assert property (@(posedge clk) disable iff (reset)
      cmd_valid && cmd_kind == MSHR_MERGE |-> !filled_before_q[INDEX_W'(cmd_id)])
  else $error("request merged into MSHR %0d after its last fill beat", cmd_id);

  a_fill_done_after_write :
  assert property (@(posedge clk) disable iff (reset)
      fixup_fire && fixup_kind == FIXUP_FILL_DONE |->
      written_q[INDEX_W'(fixup_mshr)] || (fill_done && fill_done_mshr == fixup_mshr))
  else $error("fill-done fix-up of MSHR %0d sent before its fill write", fixup_mshr);

  a_fill_leaves_after_fixup :
  assert property (@(posedge clk) disable iff (reset)
      !(|(entry_leave & fill_kind_q & ~fixup_sent_q)))
  else $error("allocating MSHR released before its fix-up");

  // ==========================================================================
  // Life of read-miss MSHRs
  // ==========================================================================
  // Cycles from the S5 of a read miss that allocates to the first cycle its
  // entry is free, summed for the tests that report the average life
  longint unsigned                 read_life_sum_q;
  longint unsigned                 read_life_count_q;
  longint unsigned                 life_start_q      [NUM_MSHRS];
  logic            [NUM_MSHRS-1:0] life_open_q;

  longint unsigned                 life_ended_sum;
  longint unsigned                 life_ended_count;

  always_comb begin
    life_ended_sum   = 0;
    life_ended_count = 0;
    for (int unsigned entry = 0; entry < NUM_MSHRS; entry++) begin
      if (life_open_q[entry] && entry_free[entry]) begin
        life_ended_sum += now_q - life_start_q[entry];
        life_ended_count += 1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_life_sum_q   <= 0;
      read_life_count_q <= 0;
      life_open_q       <= '0;
    end else begin
      read_life_sum_q   <= read_life_sum_q + life_ended_sum;
      read_life_count_q <= read_life_count_q + life_ended_count;
      life_open_q       <= life_open_q & ~entry_free;
      if (alloc) begin
        life_open_q[alloc_entry]  <= (cmd_kind == MSHR_ALLOC_FILL) && !cmd_write;
        life_start_q[alloc_entry] <= now_q;
      end
    end
  end

  // ==========================================================================
  // Prefetch entries
  // ==========================================================================
  // A prefetch allocates only with pf_min_free entries free in its S4 cycle,
  // counting the command in S5 then, and entries freed since only add to it.
  localparam int unsigned PF_MIN_FREE = pf_min_free(NUM_MSHRS);
  localparam int unsigned PF_SLICE_CAP = pf_slice_cap(NUM_MSHRS);
  localparam int unsigned PF_PART_CAP = pf_part_cap(NUM_MSHRS);

  int unsigned pf_part_held[NUM_PARTS];

  always_comb begin
    for (int part = 0; part < NUM_PARTS; part++) begin
      pf_part_held[part] = 0;
      for (int entry = 0; entry < NUM_MSHRS; entry++) begin
        if (pf_hold[entry] && entry_part[entry] == PART_W'(part)) begin
          pf_part_held[part]++;
        end
      end
    end
  end

  a_pf_min_free :
  assert property (@(posedge clk) disable iff (reset)
      cmd_valid && cmd_prefetch |-> cmd_kind == MSHR_ALLOC_FILL &&
                                    $countones(
      entry_free
  ) >= PF_MIN_FREE)
  else $error("prefetch allocated with %0d entries free", $countones(entry_free));

  a_pf_slice_cap :
  assert property (@(posedge clk) disable iff (reset) $countones(pf_hold) <= PF_SLICE_CAP)
  else $error("%0d entries hold prefetches", $countones(pf_hold));

  for (genvar part = 0; part < NUM_PARTS; part++) begin : g_pf_part_cap
    a_pf_part_cap :
    assert property (@(posedge clk) disable iff (reset) pf_part_held[part] <= PF_PART_CAP)
    else $error("%0d entries hold prefetches of partition %0d", pf_part_held[part], part);
  end

  for (genvar entry = 0; entry < NUM_MSHRS; entry++) begin : g_pf_entry
    a_pf_mark_no_target :
    assert property (@(posedge clk) disable iff (reset)
        pf_mark[entry] |-> entry_targets[entry] == '0)
    else $error("prefetch entry %0d holds a target before a demand merge", entry);

    a_pf_mark_held :
    assert property (@(posedge clk) disable iff (reset) pf_mark[entry] |-> pf_hold[entry])
    else $error("prefetch mark of entry %0d without its hold", entry);

    a_pf_hold_in_use :
    assert property (@(posedge clk) disable iff (reset) pf_hold[entry] |-> !entry_free[entry])
    else $error("free entry %0d counted as holding a prefetch", entry);
  end

endmodule

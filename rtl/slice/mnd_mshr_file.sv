// ============================================================================
// mnd_mshr_file.sv : miss status holding registers of one slice
// ============================================================================

module mnd_mshr_file
  import mnd_pkg::*;
#(
    parameter  int unsigned NUM_MSHRS = DEF_MSHRS,
    parameter  int unsigned NUM_PORTS = DEF_PORTS,
    localparam int unsigned INDEX_W   = (NUM_MSHRS > 1) ? $clog2(NUM_MSHRS) : 1
) (
    input logic clk,
    input logic rst_n,

    mnd_mshr_if.mshr    mshr,
    mnd_darray_if.missq darray,
    mnd_inject_if.src   inject,
    mnd_rdata_if.src    rdata,
    mnd_miss_wb_if.mshr wb,

    // Poison table answer for the S4 line
    input logic line_poisoned,

    // Fill error events and line buffer data errors
    output mnd_err_evt_t err,
    output mnd_err_evt_t buffer_err
);

  localparam int unsigned COUNT_W = 3;

  typedef enum logic [1:0] {
    ENTRY_FREE    = 2'd0,
    ENTRY_ACTIVE  = 2'd1,
    ENTRY_RETIRED = 2'd2
  } entry_state_e;

  typedef enum logic [1:0] {
    KIND_ALLOC        = 2'd0,
    KIND_BYPASS_READ  = 2'd1,
    KIND_BYPASS_WRITE = 2'd2
  } entry_kind_e;

  // ==========================================================================
  // Entry state
  // ==========================================================================
  entry_state_e                                  state_q            [NUM_MSHRS];
  entry_kind_e                                   kind_q             [NUM_MSHRS];
  logic         [  LINE_ADDR_W-1:0]              line_q             [NUM_MSHRS];
  logic         [        SET_W-1:0]              set_q              [NUM_MSHRS];
  logic         [        WAY_W-1:0]              way_q              [NUM_MSHRS];
  logic         [       PART_W-1:0]              part_q             [NUM_MSHRS];
  mnd_resp_e                                     resp_q             [NUM_MSHRS] [BEATS];
  logic         [    NUM_MSHRS-1:0][  BEATS-1:0] beats_q;
  logic         [    NUM_MSHRS-1:0]              has_write_q;
  logic         [    NUM_MSHRS-1:0]              read_after_write_q;
  logic         [    NUM_MSHRS-1:0]              victim_read_q;
  logic         [    NUM_MSHRS-1:0]              victim_wait_q;
  logic         [    NUM_MSHRS-1:0]              closed_q;
  logic         [    NUM_MSHRS-1:0]              fill_started_q;
  logic         [    NUM_MSHRS-1:0]              fill_spoiled_q;
  logic         [    NUM_MSHRS-1:0]              fill_written_q;
  logic         [    NUM_MSHRS-1:0]              injected_q;
  logic         [    NUM_MSHRS-1:0]              send_started_q;
  logic         [    NUM_MSHRS-1:0]              send_done_q;
  logic         [    NUM_MSHRS-1:0]              stash_q;
  logic         [    NUM_MSHRS-1:0]              poisoned_q;
  logic         [MERGE_COUNT_W-1:0]              merged_reads_q     [NUM_MSHRS];
  logic         [    NUM_MSHRS-1:0]              pf_hold_q;
  logic         [    NUM_MSHRS-1:0]              pf_mark_q;

  logic         [    NUM_MSHRS-1:0]              active;
  logic         [    NUM_MSHRS-1:0]              retired;
  logic         [    NUM_MSHRS-1:0]              free;
  logic         [    NUM_MSHRS-1:0]              kind_alloc;
  logic         [    NUM_MSHRS-1:0]              kind_bypass_read;
  logic         [    NUM_MSHRS-1:0]              kind_bypass_write;
  logic         [    NUM_MSHRS-1:0]              fill_complete;
  logic         [    NUM_MSHRS-1:0]              fill_error;
  logic         [    NUM_MSHRS-1:0]              send_needed;
  logic         [    NUM_MSHRS-1:0][COUNT_W-1:0] target_count;
  logic         [    NUM_MSHRS-1:0]              targets_empty;

  for (genvar entry = 0; entry < NUM_MSHRS; entry++) begin : g_status
    assign active[entry] = (state_q[entry] == ENTRY_ACTIVE);
    assign retired[entry] = (state_q[entry] == ENTRY_RETIRED);
    assign free[entry] = (state_q[entry] == ENTRY_FREE);
    assign kind_alloc[entry] = (kind_q[entry] == KIND_ALLOC);
    assign kind_bypass_read[entry] = (kind_q[entry] == KIND_BYPASS_READ);
    assign kind_bypass_write[entry] = (kind_q[entry] == KIND_BYPASS_WRITE);
    assign fill_complete[entry] = &beats_q[entry];
    // SLVERR and DECERR both have bit 1 set. A fill whose buffered line
    // turned out uncorrectable fails the same way.
    assign fill_error[entry] = fill_complete[entry] &
        (resp_q[entry][0][1] | resp_q[entry][1][1] | fill_spoiled_q[entry]);
    assign send_needed[entry]       = active[entry] & ~send_done_q[entry] &
        (kind_bypass_write[entry] | (kind_alloc[entry] & fill_error[entry] & has_write_q[entry]));
    assign targets_empty[entry] = (target_count[entry] == '0);
  end

  // ==========================================================================
  // S5 command decode
  // ==========================================================================
  mnd_mshr_cmd_t                 command;
  logic                          command_fill;
  logic                          command_bypass_read;
  logic                          command_bypass_write;
  logic                          command_alloc;
  logic                          command_merge;
  logic                          command_retire;
  logic                          command_clean;
  logic                          command_writeback;
  logic                          command_take;
  logic                          command_write;
  logic                          command_stash;
  logic                          command_prefetch;
  logic          [  INDEX_W-1:0] command_entry;
  logic          [NUM_MSHRS-1:0] command_onehot;

  assign command = mshr.cmd;
  assign command_fill = mshr.cmd_valid &
      ((command.cmd == MSHR_ALLOC_FILL) | (command.cmd == MSHR_REFETCH));
  assign command_bypass_read = mshr.cmd_valid & (command.cmd == MSHR_BYPASS_READ);
  assign command_bypass_write = mshr.cmd_valid & (command.cmd == MSHR_BYPASS_WRITE);
  assign command_alloc = command_fill | command_bypass_read | command_bypass_write;
  assign command_merge = mshr.cmd_valid & (command.cmd == MSHR_MERGE);
  assign command_retire = mshr.cmd_valid & (command.cmd == MSHR_RETIRE);
  // A clean takes an entry only for its write-back, so the entry starts
  // retired and never matches a request.
  assign command_clean = mshr.cmd_valid & (command.cmd == MSHR_CLEAN);
  // The dirty victim of a whole-line write is read out by the array's replace
  // operation, so its entry only waits for it.
  assign command_writeback = mshr.cmd_valid & (command.cmd == MSHR_WRITEBACK);
  assign command_take = command_alloc | command_clean | command_writeback;
  assign command_write = command.req.write;
  assign command_stash = command_write & command.req.stash & command.req.stamp.cfg.stash_en;
  assign command_prefetch = command_fill & (command.cmd == MSHR_ALLOC_FILL) & command.prefetch;
  assign command_entry = INDEX_W'(command.id);
  assign command_onehot = NUM_MSHRS'(1) << command_entry;

  // Free entry for the next allocation, the lowest one. Its index is picked
  // a cycle early and registered (see Entry updates), and the one-hot form is
  // decoded from that register, so the two never disagree. With no entry
  // free both are zero, as an unregistered pick would give.
  logic [  INDEX_W-1:0] alloc_entry_q;
  logic [NUM_MSHRS-1:0] alloc_onehot;
  logic [  INDEX_W-1:0] alloc_entry;
  logic                 free_any;
  logic                 free_two;

  assign free_any     = |free;
  assign alloc_entry  = alloc_entry_q;
  assign alloc_onehot = free_any ? (NUM_MSHRS'(1) << alloc_entry_q) : '0;
  assign free_two     = |(free & ~alloc_onehot);

  // One entry is kept for refetch fix-ups. A refetch holds the in-flight
  // entry, and for a store also a store row, of an operation already
  // serialized, so it must not wait behind the MSHR waiters.
  localparam int unsigned FREE_COUNT_W = $clog2(NUM_MSHRS + 1);

  logic [FREE_COUNT_W-1:0] free_count;

  mnd_popcount #(
      .N(NUM_MSHRS)
  ) u_free_count (
      .bits (free),
      .count(free_count)
  );

  // One-hot events of this cycle
  logic [NUM_MSHRS-1:0] alloc_event;
  logic [NUM_MSHRS-1:0] merge_event;
  logic [NUM_MSHRS-1:0] retire_event;

  assign alloc_event  = command_take ? alloc_onehot : '0;
  assign merge_event  = command_merge ? command_onehot : '0;
  assign retire_event = command_retire ? command_onehot : '0;

  // ==========================================================================
  // S4 lookup
  // ==========================================================================
  mnd_mshr_lookup #(
      .NUM_MSHRS(NUM_MSHRS)
  ) u_lookup (
      .s4_valid              (mshr.s4_valid),
      .s4_line               (mshr.s4_line),
      .s4_write              (mshr.s4_write),
      .active                (active),
      .closed                (closed_q),
      .kind_alloc            (kind_alloc),
      .kind_bypass_write     (kind_bypass_write),
      .has_write             (has_write_q),
      .read_after_write      (read_after_write_q),
      .target_count          (target_count),
      .line                  (line_q),
      .command_alloc         (command_alloc),
      .command_alloc_read_ok (command_fill | command_bypass_read),
      .command_alloc_write_ok(command_fill),
      .command_alloc_bypass  (command_bypass_read | command_bypass_write),
      .command_write         (command_write),
      .command_line          (command.line),
      .merge_event           (merge_event),
      .retire_event          (retire_event),
      .alloc_entry           (alloc_entry),
      .match                 (mshr.s4_match),
      .match_id              (mshr.s4_match_id),
      .match_bypass          (mshr.s4_match_bypass),
      .merge_ok              (mshr.s4_merge_ok)
  );

  // ==========================================================================
  // Prefetch limits
  // ==========================================================================
  // Counted from the entry registers and the S5 command, like the answers
  // above. An entry freed in this cycle still counts, which errs towards a
  // drop.
  localparam int unsigned PF_MIN_FREE = pf_min_free(NUM_MSHRS);
  localparam int unsigned PF_SLICE_CAP = pf_slice_cap(NUM_MSHRS);
  localparam int unsigned PF_PART_CAP = pf_part_cap(NUM_MSHRS);

  logic [FREE_COUNT_W-1:0] pf_hold_count;

  mnd_popcount #(
      .N(NUM_MSHRS)
  ) u_pf_hold_count (
      .bits (pf_hold_q),
      .count(pf_hold_count)
  );

  assign mshr.s4_pf_free_ok = command_take ? (free_count > FREE_COUNT_W'(PF_MIN_FREE)) :
      (free_count >= FREE_COUNT_W'(PF_MIN_FREE));
  assign mshr.s4_pf_slice_room = (pf_hold_count + FREE_COUNT_W'(command_prefetch)) <
      FREE_COUNT_W'(PF_SLICE_CAP);

  for (genvar part = 0; part < NUM_PARTS; part++) begin : g_pf_part
    logic [   NUM_MSHRS-1:0] held_here;
    logic [FREE_COUNT_W-1:0] held_count;
    logic                    held_new;

    for (genvar entry = 0; entry < NUM_MSHRS; entry++) begin : g_entry
      assign held_here[entry] = pf_hold_q[entry] & (part_q[entry] == PART_W'(part));
    end

    mnd_popcount #(
        .N(NUM_MSHRS)
    ) u_held_count (
        .bits (held_here),
        .count(held_count)
    );

    assign held_new = command_prefetch & (command.req.stamp.part == PART_W'(part));
    assign mshr.s4_pf_part_room[part] = (held_count + FREE_COUNT_W'(held_new)) <
        FREE_COUNT_W'(PF_PART_CAP);
  end

  // The first demand read merged into a marked entry made the prefetch
  // useful. A write merge clears the mark without counting.
  assign mshr.cmd_pf_useful = command_merge & ~command_write & pf_mark_q[command_entry];
  assign mshr.cmd_pf_part = part_q[command_entry];

  assign mshr.s4_alloc_ok = command_take ? free_two : free_any;
  assign mshr.s4_alloc_spare = command_take ? (free_count > FREE_COUNT_W'(2)) :
      (free_count > FREE_COUNT_W'(1));
  assign mshr.alloc_id = MSHR_W'(alloc_entry);
  assign mshr.busy = MAX_MSHRS'(~free);
  // A whole-line write replaces the poisoned data, so it is never poisoned
  assign mshr.s4_poisoned = line_poisoned & ~(mshr.s4_write & mshr.s4_full);

  // A fill allocated for a request that S4 found in the poison table answers
  // SLVERR whatever the table holds when its beats return, because a
  // whole-line write serialized after it may clear the entry meanwhile.
  logic s5_poisoned_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s5_poisoned_q <= 1'b0;
    end else begin
      s5_poisoned_q <= mshr.s4_valid & mshr.s4_poisoned;
    end
  end

  // ==========================================================================
  // Line buffer and targets
  // ==========================================================================
  logic                         buffer_write;
  logic                         deliver_row_corrected;
  logic                         stage_row_corrected;
  logic                         target_push;
  logic                         buffer_read_valid;
  logic                         buffer_read_ready;
  logic       [    INDEX_W-1:0] buffer_read_entry;
  logic       [     LINE_W-1:0] buffer_fill;
  logic       [ LINE_WORDS-1:0] buffer_fill_single;
  logic       [ LINE_WORDS-1:0] buffer_fill_double;
  mnd_wdata_t                   buffer_merge;
  logic       [WDATA_WORDS-1:0] buffer_merge_single;
  logic       [WDATA_WORDS-1:0] buffer_merge_double;
  logic                         modify_check;
  logic       [    INDEX_W-1:0] modify_check_entry;
  logic                         modify_corrected;
  logic                         modify_uncorrectable;
  logic                         mem_beat;

  // Every allocation writes its row, empty for a read, so that byte enables
  // left by the entry's previous line never leak into the new one.
  logic                         r_poisoned;
  mnd_resp_e                    r_resp;

  assign buffer_write = command_alloc | (command_merge & command_write);
  // A prefetch allocates with no target
  assign target_push = ~command_write & ~command_prefetch &
      (command_fill | command_bypass_read | command_merge);
  assign mem_beat = wb.mem_r.last;
  assign r_poisoned = wb.mem_r_poisoned | poisoned_q[INDEX_W'(wb.mem_r.id)];
  assign r_resp = poisoned_q[INDEX_W'(wb.mem_r.id)] ? RESP_SLVERR : wb.mem_r.resp;

  mnd_mshr_buffer #(
      .NUM_MSHRS(NUM_MSHRS)
  ) u_buffer (
      .clk                 (clk),
      .rst_n               (rst_n),
      .write_valid         (buffer_write),
      .write_fresh         (command_alloc),
      .write_empty         (command_merge & ~has_write_q[command_entry]),
      .write_entry         (command_alloc ? alloc_entry : command_entry),
      .write_data          (command_write ? command.wdata : '0),
      .fill_valid          (wb.mem_r_valid),
      .fill_entry          (INDEX_W'(wb.mem_r.id)),
      .fill_beat           (mem_beat),
      .fill_data           (wb.mem_r.data),
      .read_valid          (buffer_read_valid),
      .read_ready          (buffer_read_ready),
      .read_entry          (buffer_read_entry),
      .read_fill           (buffer_fill),
      .read_fill_single    (buffer_fill_single),
      .read_fill_double    (buffer_fill_double),
      .read_merge          (buffer_merge),
      .read_merge_single   (buffer_merge_single),
      .read_merge_double   (buffer_merge_double),
      .read_reported       (deliver_row_corrected | stage_row_corrected),
      .modify_check        (modify_check),
      .modify_check_entry  (modify_check_entry),
      .modify_corrected    (modify_corrected),
      .modify_uncorrectable(modify_uncorrectable)
  );

  logic               deliver_request;
  logic               deliver_grant;
  logic [INDEX_W-1:0] deliver_entry;
  logic               deliver_check;
  logic [INDEX_W-1:0] deliver_check_entry;
  logic               deliver_corrected;
  logic               deliver_uncorrectable;
  logic               deliver_dirty;

  mnd_mshr_targets #(
      .NUM_MSHRS(NUM_MSHRS),
      .NUM_PORTS(NUM_PORTS)
  ) u_targets (
      .clk                (clk),
      .rst_n              (rst_n),
      .push_valid         (target_push),
      .push_entry         (command_alloc ? alloc_entry : command_entry),
      .push_port          (command.req.port),
      .push_tag           (command.req.tag),
      .push_beats         (command.req.beats),
      .push_after_write   (command_merge & has_write_q[command_entry]),
      .beat_present       (beats_q),
      .beat_resp          (resp_q),
      .arrive_valid       (wb.mem_r_valid),
      .arrive_entry       (INDEX_W'(wb.mem_r.id)),
      .arrive_beat        (mem_beat),
      .arrive_resp        (r_resp),
      .arrive_data        (wb.mem_r.data),
      .read_valid         (deliver_request),
      .read_grant         (deliver_grant),
      .read_entry         (deliver_entry),
      .read_fill          (buffer_fill),
      .read_fill_single   (buffer_fill_single),
      .read_fill_double   (buffer_fill_double),
      .read_merge         (buffer_merge),
      .read_merge_single  (buffer_merge_single),
      .read_merge_double  (buffer_merge_double),
      .target_count       (target_count),
      .check_valid        (deliver_check),
      .check_entry        (deliver_check_entry),
      .check_corrected    (deliver_corrected),
      .check_uncorrectable(deliver_uncorrectable),
      .check_dirty        (deliver_dirty),
      .check_row_corrected(deliver_row_corrected),
      .out_valid          (rdata.valid),
      .out_ready          (rdata.ready),
      .out_beat           (rdata.beat)
  );

  // ==========================================================================
  // Miss-path operations to the data array
  // ==========================================================================
  logic [NUM_MSHRS-1:0] fill_candidate;
  logic [NUM_MSHRS-1:0] victim_candidate;
  logic [NUM_MSHRS-1:0] send_candidate;
  logic [NUM_MSHRS-1:0] victim_load_event;
  logic [NUM_MSHRS-1:0] fill_start_event;
  logic [NUM_MSHRS-1:0] fill_spoil_event;
  logic [NUM_MSHRS-1:0] send_start_event;
  logic [NUM_MSHRS-1:0] xfer_done;
  logic                 stage_fill_check;
  logic [  INDEX_W-1:0] stage_entry;
  logic                 stage_corrected;
  logic                 stage_uncorrectable;

  // An entry closes with its last fill beat, whether or not its victim has
  // left the array, so the fill write also waits for the victim.
  assign fill_candidate = active & kind_alloc & closed_q & fill_complete & ~fill_error &
      ~victim_wait_q & ~fill_started_q;
  assign victim_candidate = victim_read_q;
  // Merged bytes of a failed fill leave only once the entry is closed and no
  // late merge sits in S5, so that the row read holds every merged write.
  assign send_candidate = send_needed & ~send_started_q & ~victim_wait_q & ~wb.write_busy &
      (kind_bypass_write | (closed_q & ~merge_event));

  mnd_mshr_lineout #(
      .NUM_MSHRS(NUM_MSHRS)
  ) u_lineout (
      .clk                (clk),
      .rst_n              (rst_n),
      .darray             (darray),
      .wb                 (wb),
      .fill_candidate     (fill_candidate),
      .victim_candidate   (victim_candidate),
      .send_candidate     (send_candidate),
      .kind_alloc         (kind_alloc),
      .has_write          (has_write_q),
      .entry_line         (line_q),
      .entry_set          (set_q),
      .entry_way          (way_q),
      .entry_part         (part_q),
      .deliver_request    (deliver_request),
      .deliver_entry      (deliver_entry),
      .deliver_grant      (deliver_grant),
      .buffer_read_valid  (buffer_read_valid),
      .buffer_read_ready  (buffer_read_ready),
      .buffer_read_entry  (buffer_read_entry),
      .buffer_fill        (buffer_fill),
      .buffer_fill_single (buffer_fill_single),
      .buffer_fill_double (buffer_fill_double),
      .buffer_merge       (buffer_merge),
      .buffer_merge_single(buffer_merge_single),
      .buffer_merge_double(buffer_merge_double),
      .victim_load_event  (victim_load_event),
      .fill_start_event   (fill_start_event),
      .fill_spoil_event   (fill_spoil_event),
      .send_start_event   (send_start_event),
      .xfer_done          (xfer_done),
      .stage_fill_check   (stage_fill_check),
      .stage_entry        (stage_entry),
      .stage_corrected    (stage_corrected),
      .stage_uncorrectable(stage_uncorrectable),
      .stage_row_corrected(stage_row_corrected)
  );

  // ==========================================================================
  // Fix-up injection
  // ==========================================================================
  logic [NUM_MSHRS-1:0] done_candidate;
  logic [NUM_MSHRS-1:0] error_candidate;
  logic [NUM_MSHRS-1:0] inject_event;
  logic [NUM_MSHRS-1:0] fill_done_event;

  assign fill_done_event = darray.fill_done ?
      (NUM_MSHRS'(1) << INDEX_W'(darray.fill_done_mshr)) : '0;

  // The error fix-up invalidates the way and retires the entry, so it waits
  // for the victim to leave the array and for the write that carries merged
  // bytes to leave the slice. Until then the entry keeps its line and
  // requests to it park. Later fills of the line wait for that write's
  // response in the write-back unit.
  // The fill-done fix-up is loaded with the fill_done of its write.
  assign done_candidate = (fill_written_q | fill_done_event) & ~injected_q;
  assign error_candidate = active & kind_alloc & fill_error & closed_q & ~victim_wait_q &
      ~injected_q & (~has_write_q | (send_done_q & ~wb.write_busy));

  mnd_mshr_fixup #(
      .NUM_MSHRS(NUM_MSHRS)
  ) u_fixup (
      .clk            (clk),
      .rst_n          (rst_n),
      .inject         (inject),
      .done_candidate (done_candidate),
      .error_candidate(error_candidate),
      .merge_event    (merge_event),
      .fill_error     (fill_error),
      .has_write      (has_write_q),
      .entry_line     (line_q),
      .entry_set      (set_q),
      .entry_way      (way_q),
      .entry_part     (part_q),
      .merged_reads   (merged_reads_q),
      .pf_mark        (pf_mark_q),
      .inject_event   (inject_event)
  );

  // ==========================================================================
  // Entry updates
  // ==========================================================================
  logic [NUM_MSHRS-1:0] beat_event;
  logic [NUM_MSHRS-1:0] victim_event;
  logic [NUM_MSHRS-1:0] free_event;

  assign beat_event = wb.mem_r_valid ? (NUM_MSHRS'(1) << INDEX_W'(wb.mem_r.id)) : '0;
  assign victim_event = darray.victim_valid ? (NUM_MSHRS'(1) << INDEX_W'(darray.victim.mshr)) : '0;
  // An entry is freed once nothing of it remains in flight: its targets are
  // sent, and its write to memory, if any, has left the slice. A filled entry
  // frees at its fix-up's MSHR_RETIRE when nothing else remains.
  assign free_event =
      ((retired | retire_event) & kind_alloc & targets_empty & ~wb.write_busy) |
      (active & kind_bypass_read & closed_q & fill_complete & targets_empty & ~merge_event) |
      (active & kind_bypass_write & send_done_q & ~wb.write_busy);

  // The allocation pick is made from the entries free after this cycle's
  // events, with the state update's own priority, and registered. This keeps
  // the entry states off every path that the allocated entry steers, the
  // write-back unit's entry decode among them.
  logic [NUM_MSHRS-1:0] free_next;
  logic [  INDEX_W-1:0] alloc_next_entry;

  assign free_next = ~alloc_event & (free_event | (free & ~retire_event));

  /* verilator lint_off PINCONNECTEMPTY */
  // Only the index is kept. With no entry free it is zero.
  mnd_prio_enc #(
      .N(NUM_MSHRS)
  ) u_alloc_pick (
      .bits  (free_next),
      .onehot(),
      .index (alloc_next_entry),
      .valid ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alloc_entry_q <= '0;
    end else begin
      alloc_entry_q <= alloc_next_entry;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned entry = 0; entry < NUM_MSHRS; entry++) begin
        state_q[entry] <= ENTRY_FREE;
        kind_q[entry]  <= KIND_ALLOC;
      end
      beats_q            <= '0;
      has_write_q        <= '0;
      read_after_write_q <= '0;
      victim_read_q      <= '0;
      victim_wait_q      <= '0;
      closed_q           <= '0;
      fill_started_q     <= '0;
      fill_spoiled_q     <= '0;
      fill_written_q     <= '0;
      injected_q         <= '0;
      send_started_q     <= '0;
      send_done_q        <= '0;
    end else begin
      for (int unsigned entry = 0; entry < NUM_MSHRS; entry++) begin
        if (alloc_event[entry]) begin
          state_q[entry] <= (command_clean | command_writeback) ? ENTRY_RETIRED : ENTRY_ACTIVE;
          kind_q[entry] <= command_bypass_read ? KIND_BYPASS_READ :
                           command_bypass_write ? KIND_BYPASS_WRITE : KIND_ALLOC;
          beats_q[entry] <= '0;
          has_write_q[entry] <= command_write & ~command_bypass_write & ~command_writeback;
          read_after_write_q[entry] <= 1'b0;
          victim_read_q[entry] <= command_clean | (command.victim_dirty &
              (command.cmd == MSHR_ALLOC_FILL));
          victim_wait_q[entry] <= command_clean | command_writeback | (command.victim_dirty &
              (command.cmd == MSHR_ALLOC_FILL));
          closed_q[entry] <= 1'b0;
          fill_started_q[entry] <= 1'b0;
          fill_spoiled_q[entry] <= 1'b0;
          fill_written_q[entry] <= 1'b0;
          injected_q[entry] <= 1'b0;
          send_started_q[entry] <= 1'b0;
          send_done_q[entry] <= 1'b0;
        end else begin
          if (free_event[entry]) begin
            state_q[entry] <= ENTRY_FREE;
          end else if (retire_event[entry]) begin
            state_q[entry] <= ENTRY_RETIRED;
          end

          if (beat_event[entry]) begin
            beats_q[entry][mem_beat] <= 1'b1;
          end

          if (merge_event[entry]) begin
            if (command_write) begin
              has_write_q[entry] <= 1'b1;
            end else if (has_write_q[entry]) begin
              read_after_write_q[entry] <= 1'b1;
            end
          end

          if (victim_load_event[entry]) begin
            victim_read_q[entry] <= 1'b0;
          end
          if (victim_event[entry]) begin
            victim_wait_q[entry] <= 1'b0;
          end

          // The entry closes as its last beat is written. A merge already
          // past S4 then still lands, and its row read holds the buffer's port
          // or its row is forwarded to the fill write's read. A bypass read
          // closes here too, while its reads may still wait to be sent,
          // because a later read must not take a failed fill's response.
          if (fill_complete[entry] || (beat_event[entry] && beats_q[entry][~mem_beat])) begin
            closed_q[entry] <= 1'b1;
          end

          if (fill_start_event[entry]) begin
            fill_started_q[entry] <= 1'b1;
          end
          if (fill_spoil_event[entry]) begin
            fill_spoiled_q[entry] <= 1'b1;
          end
          if (fill_done_event[entry]) begin
            fill_written_q[entry] <= 1'b1;
          end
          if (inject_event[entry]) begin
            injected_q[entry] <= 1'b1;
          end
          if (send_start_event[entry]) begin
            send_started_q[entry] <= 1'b1;
          end
          if (xfer_done[entry]) begin
            send_done_q[entry] <= 1'b1;
          end
        end
      end
    end
  end

  // Reads of other partitions merged after the owner's last stash, applied
  // to the line's reader count by the fill-done fix-up. A stash of another
  // partition does not protect the line, so only the owner's counts.
  logic merge_owner;

  assign merge_owner = (command.req.stamp.part == part_q[command_entry]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stash_q    <= '0;
      poisoned_q <= '0;
      pf_hold_q  <= '0;
      pf_mark_q  <= '0;
      for (int unsigned entry = 0; entry < NUM_MSHRS; entry++) begin
        merged_reads_q[entry] <= '0;
      end
    end else begin
      for (int unsigned entry = 0; entry < NUM_MSHRS; entry++) begin
        if (alloc_event[entry]) begin
          poisoned_q[entry]     <= s5_poisoned_q & (command_fill | command_bypass_read);
          stash_q[entry]        <= command_stash;
          merged_reads_q[entry] <= '0;
          pf_hold_q[entry]      <= command_prefetch;
          pf_mark_q[entry]      <= command_prefetch;
        end else begin
          if (free_event[entry]) begin
            pf_hold_q[entry] <= 1'b0;
            pf_mark_q[entry] <= 1'b0;
          end
          if (merge_event[entry]) begin
            pf_mark_q[entry] <= 1'b0;
            if (command_stash && merge_owner) begin
              stash_q[entry]        <= 1'b1;
              merged_reads_q[entry] <= '0;
            end else if (!command_write && stash_q[entry] && !merge_owner &&
                         merged_reads_q[entry] != '1) begin
              merged_reads_q[entry] <= merged_reads_q[entry] + 1'b1;
            end
          end
        end
      end
    end
  end

  // Fields written at allocation
  always_ff @(posedge clk) begin
    for (int unsigned entry = 0; entry < NUM_MSHRS; entry++) begin
      if (alloc_event[entry]) begin
        line_q[entry] <= command.line;
        set_q[entry]  <= command.set;
        way_q[entry]  <= command.way;
        part_q[entry] <= command.req.stamp.part;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned entry = 0; entry < NUM_MSHRS; entry++) begin
        resp_q[entry][0] <= RESP_OKAY;
        resp_q[entry][1] <= RESP_OKAY;
      end
    end else begin
      for (int unsigned entry = 0; entry < NUM_MSHRS; entry++) begin
        if (alloc_event[entry]) begin
          resp_q[entry][0] <= RESP_OKAY;
          resp_q[entry][1] <= RESP_OKAY;
        end else if (beat_event[entry]) begin
          resp_q[entry][mem_beat] <= r_resp;
        end
      end
    end
  end

  // ==========================================================================
  // Write-back requests
  // ==========================================================================
  assign wb.fill_req_valid = command_fill | command_bypass_read;
  assign wb.fill_req_entry = alloc_entry;
  assign wb.fill_req_line = command.line;
  assign wb.victim_req_valid = command_clean | command_writeback |
      (command_fill & command.victim_dirty & (command.cmd == MSHR_ALLOC_FILL));
  assign wb.victim_req_entry = alloc_entry;
  assign wb.victim_req_line = command.victim_line;
  assign wb.victim_req_set = command.set;
  assign wb.victim_req_way = command.way;
  assign wb.victim_req_part = command.victim_owner;
  assign wb.entry_busy = ~free;

  // ==========================================================================
  // Wake and fill error events
  // ==========================================================================
  logic                       wake_q;
  mnd_err_evt_t               err_q;
  logic                       error_arrives;
  logic         [INDEX_W-1:0] beat_entry;

  assign beat_entry = INDEX_W'(wb.mem_r.id);
  // The second beat of a fill decides the line's outcome. A poisoned fill
  // fails without a memory error, so it reports none.
  assign error_arrives = wb.mem_r_valid & ~r_poisoned & beats_q[beat_entry][~mem_beat] &
      (wb.mem_r.resp[1] | resp_q[beat_entry][~mem_beat][1]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wake_q <= 1'b0;
      err_q  <= '0;
    end else begin
      wake_q <= |(retire_event | free_event);
      err_q <= mnd_err_evt_t'{
          valid: error_arrives,
          kind: ERR_FILL_RESP,
          part: part_q[beat_entry],
          line: line_q[beat_entry],
          set: set_q[beat_entry],
          way: way_q[beat_entry]
      };
    end
  end

  assign mshr.wake = wake_q;
  assign err       = err_q;

  // ==========================================================================
  // Line buffer data errors
  // ==========================================================================
  // One buffer row is read out per cycle, so one record covers the merge
  // read, the delivery and the fill write. Rows sent to memory carry their
  // errors to the write-back unit, which reports them when the row leaves,
  // and so does the merged part of a fill that fails here.
  logic                       check_corrected;
  logic                       check_uncorrectable;
  logic                       check_dirty;
  logic         [INDEX_W-1:0] check_entry;
  mnd_err_evt_t               buffer_err_q;

  always_comb begin
    check_corrected     = 1'b0;
    check_uncorrectable = 1'b0;
    check_dirty         = 1'b0;
    check_entry         = stage_entry;
    if (modify_check) begin
      check_corrected     = modify_corrected;
      check_uncorrectable = modify_uncorrectable;
      check_dirty         = 1'b1;
      check_entry         = modify_check_entry;
    end else if (deliver_check) begin
      check_corrected     = deliver_corrected;
      check_uncorrectable = deliver_uncorrectable;
      check_dirty         = deliver_dirty;
      check_entry         = deliver_check_entry;
    end else if (stage_fill_check) begin
      check_corrected     = stage_corrected;
      check_uncorrectable = stage_uncorrectable;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      buffer_err_q <= '0;
    end else begin
      buffer_err_q <= mnd_err_evt_t'{
          valid: check_corrected | check_uncorrectable,
          kind:
          !
          check_uncorrectable
          ?
          ERR_DATA_CORR
          :
          check_dirty
          ?
          ERR_DATA_UNCORR_DIRTY
          :
          ERR_DATA_UNCORR_CLEAN,
          part: part_q[check_entry],
          line: line_q[check_entry],
          set: set_q[check_entry],
          way: way_q[check_entry]
      };
    end
  end

  assign buffer_err = buffer_err_q;

endmodule

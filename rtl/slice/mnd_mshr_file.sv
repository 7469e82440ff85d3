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

    // Poison table answer for the S4 line
    input logic line_poisoned,

    // Fill reads and dirty victims for the write-back unit
    output logic                   fill_req_valid,
    output logic [    INDEX_W-1:0] fill_req_entry,
    output logic [LINE_ADDR_W-1:0] fill_req_line,
    output logic                   victim_req_valid,
    output logic [    INDEX_W-1:0] victim_req_entry,
    output logic [LINE_ADDR_W-1:0] victim_req_line,
    output logic [      SET_W-1:0] victim_req_set,
    output logic [      WAY_W-1:0] victim_req_way,
    output logic [     PART_W-1:0] victim_req_part,

    // Line buffer rows written to memory
    output logic                         xfer_valid,
    input  logic                         xfer_ready,
    output logic       [    INDEX_W-1:0] xfer_entry,
    output logic       [LINE_ADDR_W-1:0] xfer_line,
    output logic       [      SET_W-1:0] xfer_set,
    output logic       [      WAY_W-1:0] xfer_way,
    output logic       [     PART_W-1:0] xfer_part,
    output logic                         xfer_lost,
    output logic                         xfer_corrected,
    output logic                         xfer_uncorrectable,
    output mnd_wdata_t                   xfer_data,

    // Write reservation held per slot, until its write response
    input logic [NUM_MSHRS-1:0] write_busy,

    // Memory read beats, and the poisoned flag of the beat's fill
    input logic       mem_r_valid,
    input mnd_mem_r_t mem_r,
    input logic       mem_r_poisoned,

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
  entry_state_e                                state_q            [NUM_MSHRS];
  entry_kind_e                                 kind_q             [NUM_MSHRS];
  logic         [LINE_ADDR_W-1:0]              line_q             [NUM_MSHRS];
  logic         [      SET_W-1:0]              set_q              [NUM_MSHRS];
  logic         [      WAY_W-1:0]              way_q              [NUM_MSHRS];
  logic         [     PART_W-1:0]              part_q             [NUM_MSHRS];
  mnd_resp_e                                   resp_q             [NUM_MSHRS] [BEATS];
  logic         [  NUM_MSHRS-1:0][  BEATS-1:0] beats_q;
  logic         [  NUM_MSHRS-1:0]              has_write_q;
  logic         [  NUM_MSHRS-1:0]              read_after_write_q;
  logic         [  NUM_MSHRS-1:0]              victim_read_q;
  logic         [  NUM_MSHRS-1:0]              victim_wait_q;
  logic         [  NUM_MSHRS-1:0]              closed_q;
  logic         [  NUM_MSHRS-1:0]              fill_started_q;
  logic         [  NUM_MSHRS-1:0]              fill_spoiled_q;
  logic         [  NUM_MSHRS-1:0]              fill_written_q;
  logic         [  NUM_MSHRS-1:0]              injected_q;
  logic         [  NUM_MSHRS-1:0]              send_started_q;
  logic         [  NUM_MSHRS-1:0]              send_done_q;
  logic         [  NUM_MSHRS-1:0]              stash_q;
  logic         [MERGE_COUNT_W-1:0]            merged_reads_q     [NUM_MSHRS];

  logic         [  NUM_MSHRS-1:0]              active;
  logic         [  NUM_MSHRS-1:0]              retired;
  logic         [  NUM_MSHRS-1:0]              free;
  logic         [  NUM_MSHRS-1:0]              kind_alloc;
  logic         [  NUM_MSHRS-1:0]              kind_bypass_read;
  logic         [  NUM_MSHRS-1:0]              kind_bypass_write;
  logic         [  NUM_MSHRS-1:0]              fill_complete;
  logic         [  NUM_MSHRS-1:0]              fill_error;
  logic         [  NUM_MSHRS-1:0]              send_needed;
  logic         [  NUM_MSHRS-1:0][COUNT_W-1:0] target_count;
  logic         [  NUM_MSHRS-1:0]              targets_empty;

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
  logic                          command_nofill;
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
  logic          [  INDEX_W-1:0] command_entry;
  logic          [NUM_MSHRS-1:0] command_onehot;

  assign command = mshr.cmd;
  assign command_fill = mshr.cmd_valid &
      ((command.cmd == MSHR_ALLOC_FILL) | (command.cmd == MSHR_REFETCH));
  assign command_nofill = mshr.cmd_valid & (command.cmd == MSHR_ALLOC_NOFILL);
  assign command_bypass_read = mshr.cmd_valid & (command.cmd == MSHR_BYPASS_READ);
  assign command_bypass_write = mshr.cmd_valid & (command.cmd == MSHR_BYPASS_WRITE);
  assign command_alloc = command_fill | command_nofill | command_bypass_read | command_bypass_write;
  assign command_merge = mshr.cmd_valid & (command.cmd == MSHR_MERGE);
  assign command_retire = mshr.cmd_valid & (command.cmd == MSHR_RETIRE);
  // A clean takes an entry only for its write-back, so the entry starts
  // retired and never matches a request.
  assign command_clean = mshr.cmd_valid & (command.cmd == MSHR_CLEAN);
  // The victim of a no-fill allocation is read out by the array's replace
  // operation, so its entry only waits for it.
  assign command_writeback = mshr.cmd_valid & (command.cmd == MSHR_WRITEBACK);
  assign command_take = command_alloc | command_clean | command_writeback;
  assign command_write = command.req.write;
  assign command_stash = command_write & command.req.stash & command.req.stamp.cfg.stash_en;
  assign command_entry = INDEX_W'(command.id);
  assign command_onehot = NUM_MSHRS'(1) << command_entry;

  // Free entry for the next allocation
  logic [NUM_MSHRS-1:0] alloc_onehot;
  logic [  INDEX_W-1:0] alloc_entry;
  logic                 free_any;
  logic                 free_two;

  mnd_prio_enc #(
      .N(NUM_MSHRS)
  ) u_alloc_pick (
      .bits  (free),
      .onehot(alloc_onehot),
      .index (alloc_entry),
      .valid (free_any)
  );

  assign free_two = |(free & ~alloc_onehot);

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
      .command_alloc_read_ok (command_fill | command_nofill | command_bypass_read),
      .command_alloc_write_ok(command_fill | command_nofill),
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

  assign mshr.s4_alloc_ok = command_take ? free_two : free_any;
  assign mshr.alloc_id    = MSHR_W'(alloc_entry);
  assign mshr.busy        = MAX_MSHRS'(~free);
  // A whole-line write replaces the poisoned data, so it is never poisoned
  assign mshr.s4_poisoned = line_poisoned & ~(mshr.s4_write & mshr.s4_full);

  // ==========================================================================
  // Line buffer and targets
  // ==========================================================================
  logic                         buffer_write;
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
  assign buffer_write = command_alloc | (command_merge & command_write);
  assign target_push = ~command_write & (command_fill | command_bypass_read | command_merge);
  assign mem_beat = mem_r.last;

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
      .fill_valid          (mem_r_valid),
      .fill_entry          (INDEX_W'(mem_r.id)),
      .fill_beat           (mem_beat),
      .fill_data           (mem_r.data),
      .read_valid          (buffer_read_valid),
      .read_ready          (buffer_read_ready),
      .read_entry          (buffer_read_entry),
      .read_fill           (buffer_fill),
      .read_fill_single    (buffer_fill_single),
      .read_fill_double    (buffer_fill_double),
      .read_merge          (buffer_merge),
      .read_merge_single   (buffer_merge_single),
      .read_merge_double   (buffer_merge_double),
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
      .arrive_valid       (mem_r_valid),
      .arrive_entry       (INDEX_W'(mem_r.id)),
      .arrive_beat        (mem_beat),
      .arrive_resp        (mem_r.resp),
      .arrive_data        (mem_r.data),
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
      .out_valid          (rdata.valid),
      .out_ready          (rdata.ready),
      .out_beat           (rdata.beat)
  );

  // ==========================================================================
  // Miss-path operations to the data array
  // ==========================================================================
  // A dirty victim is read out before the fill of its way is written. Victim
  // reads go first because each one unblocks a fill.
  logic [NUM_MSHRS-1:0] fill_candidate;
  logic [NUM_MSHRS-1:0] victim_candidate;
  logic [NUM_MSHRS-1:0] send_candidate;
  logic [NUM_MSHRS-1:0] fill_onehot;
  logic [NUM_MSHRS-1:0] victim_onehot;
  logic [NUM_MSHRS-1:0] send_onehot;
  logic [  INDEX_W-1:0] fill_entry;
  logic [  INDEX_W-1:0] victim_entry;
  logic [  INDEX_W-1:0] send_entry;
  logic                 fill_any;
  logic                 victim_any;
  logic                 send_any;

  // Closing waits for the victim, so a closed entry without an error has its
  // victim out of the array.
  assign fill_candidate = active & kind_alloc & closed_q & fill_complete & ~fill_error &
      ~fill_started_q;
  assign victim_candidate = victim_read_q;
  // Merged bytes of a failed fill leave only once the entry is closed and no
  // late merge sits in S5, so that the row read holds every merged write.
  assign send_candidate = send_needed & ~send_started_q & ~victim_wait_q & ~write_busy &
      (kind_bypass_write | (closed_q & ~merge_event));

  mnd_prio_enc #(
      .N(NUM_MSHRS)
  ) u_fill_pick (
      .bits  (fill_candidate),
      .onehot(fill_onehot),
      .index (fill_entry),
      .valid (fill_any)
  );

  mnd_prio_enc #(
      .N(NUM_MSHRS)
  ) u_victim_pick (
      .bits  (victim_candidate),
      .onehot(victim_onehot),
      .index (victim_entry),
      .valid (victim_any)
  );

  mnd_prio_enc #(
      .N(NUM_MSHRS)
  ) u_send_pick (
      .bits  (send_candidate),
      .onehot(send_onehot),
      .index (send_entry),
      .valid (send_any)
  );

  // Buffer readers: delivery, fill write, send to memory
  localparam int unsigned READERS = 3;
  localparam int unsigned READ_DELIVER = 0;
  localparam int unsigned READ_FILL = 1;
  localparam int unsigned READ_SEND = 2;

  logic                           miss_valid_q;
  mnd_darray_miss_t               miss_q;
  logic                           miss_free;
  logic                           xfer_valid_q;
  logic                           xfer_free;
  logic                           stage_valid_q;
  logic                           stage_send_q;
  logic             [INDEX_W-1:0] stage_entry_q;
  logic                           stage_fill_busy;
  logic                           stage_send_busy;
  logic                           victim_load;
  logic             [READERS-1:0] read_request;
  logic             [READERS-1:0] read_pick;
  logic             [        1:0] read_pick_index;
  logic                           read_any;
  logic             [READERS-1:0] read_grant;

  assign miss_free                  = ~miss_valid_q | darray.miss_ready;
  assign xfer_free                  = ~xfer_valid_q | xfer_ready;
  assign stage_fill_busy            = stage_valid_q & ~stage_send_q;
  assign stage_send_busy            = stage_valid_q & stage_send_q;
  assign victim_load                = victim_any & miss_free & ~stage_fill_busy;

  assign read_request[READ_DELIVER] = deliver_request;
  assign read_request[READ_FILL]    = fill_any & miss_free & ~stage_fill_busy & ~victim_load;
  assign read_request[READ_SEND]    = send_any & xfer_free & ~stage_send_busy;

  mnd_rr_arb #(
      .N(READERS)
  ) u_read_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (read_request),
      .advance    (buffer_read_ready),
      .grant      (read_pick),
      .grant_index(read_pick_index),
      .any        (read_any)
  );

  assign buffer_read_valid = read_any;
  assign read_grant = buffer_read_ready ? read_pick : '0;
  assign deliver_grant = read_grant[READ_DELIVER];

  always_comb begin
    case (read_pick_index)
      2'(READ_FILL): buffer_read_entry = fill_entry;
      2'(READ_SEND): buffer_read_entry = send_entry;
      default:       buffer_read_entry = deliver_entry;
    endcase
  end

  // Line-out stage: the row read last cycle goes to the array or to memory
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_q <= 1'b0;
      stage_send_q  <= 1'b0;
      stage_entry_q <= '0;
    end else begin
      stage_valid_q <= read_grant[READ_FILL] | read_grant[READ_SEND];
      stage_send_q  <= read_grant[READ_SEND];
      stage_entry_q <= read_grant[READ_SEND] ? send_entry : fill_entry;
    end
  end

  // Line-out errors
  // Merged bytes count only once the entry has a write, and a fill word that
  // they wholly overwrite is not used. A fill that finds an uncorrectable
  // word is not written to the array: the entry fails as if memory had
  // answered SLVERR, and its merged bytes go to memory with their errors.
  logic                  stage_has_write;
  logic [LINE_WORDS-1:0] stage_fill_used;
  logic                  stage_merge_corrected;
  logic                  stage_merge_uncorrectable;
  logic                  stage_fill_corrected;
  logic                  stage_fill_uncorrectable;
  logic                  stage_spoiled;
  logic                  stage_fill_ok;

  assign stage_has_write = has_write_q[stage_entry_q];

  for (genvar word = 0; word < LINE_WORDS; word++) begin : g_stage_used
    assign stage_fill_used[word] = ~stage_has_write | ~&buffer_merge.be[word*(WORD_W/8)+:WORD_W/8];
  end

  assign stage_merge_corrected = stage_has_write & (|buffer_merge_single);
  assign stage_merge_uncorrectable = stage_has_write & (|buffer_merge_double);
  assign stage_fill_corrected = |(buffer_fill_single & stage_fill_used);
  assign stage_fill_uncorrectable = |(buffer_fill_double & stage_fill_used);
  assign stage_spoiled = stage_fill_uncorrectable | stage_merge_uncorrectable;
  assign stage_fill_ok = stage_fill_busy & ~stage_spoiled;

  logic [LINE_W-1:0] merged_line;

  always_comb begin
    merged_line = buffer_fill;
    for (int unsigned byte_index = 0; byte_index < LINE_BE_W; byte_index++) begin
      if (stage_has_write && buffer_merge.be[byte_index]) begin
        merged_line[byte_index*8+:8] = buffer_merge.data[byte_index*8+:8];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      miss_valid_q <= 1'b0;
    end else if (victim_load || stage_fill_ok) begin
      miss_valid_q <= 1'b1;
    end else if (darray.miss_ready) begin
      miss_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_fill_ok) begin
      miss_q <= mnd_darray_miss_t'{
          fill: 1'b1,
          set: set_q[stage_entry_q],
          way: way_q[stage_entry_q],
          mshr: MSHR_W'(stage_entry_q),
          data: merged_line
      };
    end else if (victim_load) begin
      miss_q <= mnd_darray_miss_t'{
          fill: 1'b0,
          set: set_q[victim_entry],
          way: way_q[victim_entry],
          mshr: MSHR_W'(victim_entry),
          data: '0
      };
    end
  end

  assign darray.miss_valid = miss_valid_q;
  assign darray.miss       = miss_q;

  // Rows sent to memory
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      xfer_valid_q <= 1'b0;
    end else if (stage_send_busy) begin
      xfer_valid_q <= 1'b1;
    end else if (xfer_ready) begin
      xfer_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_send_busy) begin
      xfer_entry <= stage_entry_q;
      xfer_line <= line_q[stage_entry_q];
      xfer_set <= set_q[stage_entry_q];
      xfer_way <= way_q[stage_entry_q];
      xfer_part <= part_q[stage_entry_q];
      xfer_lost <= kind_alloc[stage_entry_q];
      xfer_corrected <= |buffer_merge_single;
      xfer_uncorrectable <= |buffer_merge_double;
      xfer_data <= buffer_merge;
    end
  end

  assign xfer_valid = xfer_valid_q;

  logic [NUM_MSHRS-1:0] xfer_done;

  assign xfer_done = (xfer_valid_q && xfer_ready) ? (NUM_MSHRS'(1) << xfer_entry) : '0;

  // ==========================================================================
  // Fix-up injection
  // ==========================================================================
  logic        [NUM_MSHRS-1:0] done_candidate;
  logic        [NUM_MSHRS-1:0] error_candidate;
  logic        [NUM_MSHRS-1:0] inject_onehot;
  logic        [  INDEX_W-1:0] inject_entry;
  logic                        inject_any;
  logic                        inject_held;
  logic                        inject_load;
  logic                        inject_valid_q;
  mnd_inject_t                 inject_op_q;

  // The error fix-up invalidates the way and retires the entry, so it waits
  // for the victim to leave the array and for the response of the write that
  // carries merged bytes. Until then the entry keeps its line and requests to
  // it park. A merge in S5 in the cycle after closing still counts: it holds
  // the load back rather than leaving the pick, which keeps the S5 command
  // off the path through the pick.
  assign done_candidate = fill_written_q & ~injected_q;
  assign error_candidate = active & kind_alloc & fill_error & closed_q & ~victim_wait_q &
      ~injected_q & (~has_write_q | (send_done_q & ~write_busy));

  // Round robin, so that a steady stream of fills in low entries cannot
  // keep a high entry's fix-up waiting
  mnd_rr_arb #(
      .N(NUM_MSHRS)
  ) u_inject_pick (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (done_candidate | error_candidate),
      .advance    (inject_load),
      .grant      (inject_onehot),
      .grant_index(inject_entry),
      .any        (inject_any)
  );

  assign inject_held = |(inject_onehot & error_candidate & merge_event);
  assign inject_load = inject_any & ~inject_held & (~inject_valid_q | inject.ready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inject_valid_q <= 1'b0;
    end else if (inject_load) begin
      inject_valid_q <= 1'b1;
    end else if (inject.ready) begin
      inject_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (inject_load) begin
      inject_op_q <= mnd_inject_t'{
          op: OP_FIXUP,
          fixup: fill_error[inject_entry] ? FIXUP_FILL_ERROR : FIXUP_FILL_DONE,
          maint_op: MAINT_CLEAN,
          line: line_q[inject_entry],
          set: set_q[inject_entry],
          way: way_q[inject_entry],
          mshr: MSHR_W'(inject_entry),
          dirty: has_write_q[inject_entry] & ~fill_error[inject_entry],
          part: part_q[inject_entry],
          sweep_parts: '0,
          merged_reads: merged_reads_q[inject_entry]
      };
    end
  end

  assign inject.valid = inject_valid_q;
  assign inject.op    = inject_op_q;

  // ==========================================================================
  // Entry updates
  // ==========================================================================
  logic [NUM_MSHRS-1:0] beat_event;
  logic [NUM_MSHRS-1:0] victim_event;
  logic [NUM_MSHRS-1:0] fill_done_event;
  logic [NUM_MSHRS-1:0] free_event;
  logic [NUM_MSHRS-1:0] victim_load_event;

  assign beat_event = mem_r_valid ? (NUM_MSHRS'(1) << INDEX_W'(mem_r.id)) : '0;
  assign victim_event = darray.victim_valid ? (NUM_MSHRS'(1) << INDEX_W'(darray.victim.mshr)) : '0;
  assign fill_done_event = darray.fill_done ?
      (NUM_MSHRS'(1) << INDEX_W'(darray.fill_done_mshr)) : '0;
  assign victim_load_event = victim_load ? victim_onehot : '0;

  // An entry is freed once nothing of it remains in flight: its targets are
  // sent, and its write to memory, if any, has its response.
  assign free_event =
      (retired & kind_alloc & targets_empty & ~write_busy) |
      (active & kind_bypass_read & closed_q & fill_complete & targets_empty & ~merge_event) |
      (active & kind_bypass_write & send_done_q & ~write_busy);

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
          beats_q[entry] <= command_nofill ? '1 : '0;
          has_write_q[entry] <= command_write & ~command_bypass_write & ~command_writeback;
          read_after_write_q[entry] <= 1'b0;
          victim_read_q[entry] <= command_clean | (command.victim_dirty &
              (command.cmd != MSHR_REFETCH) & (command_fill | command_nofill));
          victim_wait_q[entry] <= command_clean | command_writeback | (command.victim_dirty &
              (command.cmd != MSHR_REFETCH) & (command_fill | command_nofill));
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

          // A merge already past S4 when the entry closes still lands: its
          // row write is forwarded to the fill write's buffer read.
          if (kind_alloc[entry] && fill_complete[entry] &&
              (!victim_wait_q[entry] || fill_error[entry])) begin
            closed_q[entry] <= 1'b1;
          end
          if (kind_bypass_read[entry] && fill_complete[entry] && targets_empty[entry]) begin
            closed_q[entry] <= 1'b1;
          end

          if (read_grant[READ_FILL] && fill_onehot[entry]) begin
            fill_started_q[entry] <= 1'b1;
          end
          if (stage_fill_busy && stage_spoiled && stage_entry_q == INDEX_W'(entry)) begin
            fill_spoiled_q[entry] <= 1'b1;
          end
          if (fill_done_event[entry]) begin
            fill_written_q[entry] <= 1'b1;
          end
          if (inject_load && inject_onehot[entry]) begin
            injected_q[entry] <= 1'b1;
          end
          if (read_grant[READ_SEND] && send_onehot[entry]) begin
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
      stash_q <= '0;
      for (int unsigned entry = 0; entry < NUM_MSHRS; entry++) begin
        merged_reads_q[entry] <= '0;
      end
    end else begin
      for (int unsigned entry = 0; entry < NUM_MSHRS; entry++) begin
        if (alloc_event[entry]) begin
          stash_q[entry]        <= command_stash;
          merged_reads_q[entry] <= '0;
        end else if (merge_event[entry]) begin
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
          resp_q[entry][mem_beat] <= mem_r.resp;
        end
      end
    end
  end

  // ==========================================================================
  // Write-back requests
  // ==========================================================================
  assign fill_req_valid = command_fill | command_bypass_read;
  assign fill_req_entry = alloc_entry;
  assign fill_req_line = command.line;
  assign victim_req_valid = command_clean | command_writeback | ((command_fill | command_nofill) &
      command.victim_dirty & (command.cmd != MSHR_REFETCH));
  assign victim_req_entry = alloc_entry;
  assign victim_req_line = command.victim_line;
  assign victim_req_set = command.set;
  assign victim_req_way = command.way;
  assign victim_req_part = command.victim_owner;

  // ==========================================================================
  // Wake and fill error events
  // ==========================================================================
  logic                       wake_q;
  mnd_err_evt_t               err_q;
  logic                       error_arrives;
  logic         [INDEX_W-1:0] beat_entry;

  assign beat_entry = INDEX_W'(mem_r.id);
  // The second beat of a fill decides the line's outcome. A poisoned fill
  // fails without a memory error, so it reports none.
  assign error_arrives = mem_r_valid & ~mem_r_poisoned & beats_q[beat_entry][~mem_beat] &
      (mem_r.resp[1] | resp_q[beat_entry][~mem_beat][1]);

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
    check_entry         = stage_entry_q;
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
    end else if (stage_fill_busy) begin
      check_corrected     = stage_fill_corrected | stage_merge_corrected;
      check_uncorrectable = stage_fill_uncorrectable;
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

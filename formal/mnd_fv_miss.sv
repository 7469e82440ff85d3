// ============================================================================
// mnd_fv_miss.sv : MSHR file and write-back proof harness
// ============================================================================

module mnd_fv_miss
  import mnd_pkg::*;
#(
    parameter  int unsigned NUM_MSHRS     = 4,
    parameter  int unsigned NUM_PORTS     = 1,
    parameter  int unsigned LINES         = 4,
    parameter  int unsigned TAGS          = 4,
    parameter  int unsigned WRITE_SLOTS   = 2,
    parameter  bit          CHECK_MSHR    = 1,
    parameter  bit          CHECK_ANSWERS = 1,
    parameter  bit          CHECK_ORDER   = 1,
    // Zero keeps prefetches out of S4, as the proofs other than mshr run
    parameter  bit          PREFETCH      = 0,
    localparam int unsigned INDEX_W       = $clog2(NUM_MSHRS),
    localparam int unsigned LINE_SEL_W    = $clog2(LINES),
    localparam int unsigned TAG_SEL_W     = $clog2(TAGS),
    localparam int unsigned SLOT_W        = $clog2(WRITE_SLOTS)
) (
    input logic clk,
    input logic rst_n,

    // Operation in S4 and the pipeline's choices for it
    input logic                        s4_request,
    input logic                        s4_fixup,
    input logic       [LINE_SEL_W-1:0] s4_line_sel,
    input logic                        s4_write,
    input logic                        s4_full,
    input logic       [     BEATS-1:0] s4_beats,
    input logic       [ TAG_SEL_W-1:0] s4_tag,
    input logic       [    PORT_W-1:0] s4_port,
    input logic                        s4_prefetch,
    input logic       [    PART_W-1:0] s4_part,
    input logic       [     LINES-1:0] warm_lines,
    input logic                        s4_stall,
    input logic                        s4_bypass,
    input logic                        s4_evict,
    input logic                        s4_evict_dirty,
    input logic       [LINE_SEL_W-1:0] s4_evict_sel,
    input logic       [   INDEX_W-1:0] s4_fixup_pick,
    input mnd_wdata_t                  s5_wdata,

    // Scheduler and slice response unit
    input logic inject_ready,
    input logic rdata_ready,

    // Data array
    input logic               miss_ready,
    input logic               vread_ready,
    input logic               victim_give,
    input logic [INDEX_W-1:0] victim_pick,
    input logic [ LINE_W-1:0] victim_data,
    input logic               fill_done_give,
    input logic [INDEX_W-1:0] fill_done_pick,

    // Memory
    input logic                    ar_ready,
    input logic                    aw_ready,
    input logic                    r_give,
    input logic      [INDEX_W-1:0] r_pick,
    input mnd_resp_e               r_resp,
    input logic      [ DATA_W-1:0] r_data,
    input logic                    b_give,
    input logic      [ SLOT_W-1:0] b_pick,
    input mnd_resp_e               b_resp,

    // Walk drain point
    input logic walk_snapshot
);

  // ==========================================================================
  // Units under proof
  // ==========================================================================
  mnd_mshr_if mshr ();
  mnd_darray_if darray ();
  mnd_inject_if inject ();
  mnd_rdata_if rdata ();
  mnd_mem_if mem ();
  mnd_miss_wb_if #(.NUM_MSHRS(NUM_MSHRS)) miss_wb ();

  mnd_err_evt_t                                       mshr_err;
  mnd_err_evt_t                                       mshr_buffer_err;
  mnd_err_evt_t                                       writeback_err;
  mnd_err_evt_t                                       written_data_err;
  mnd_err_evt_t                                       poison_err;
  logic                                               walk_pending;
  logic         [POISON_ENTRIES-1:0]                  poison_valid;
  logic         [POISON_ENTRIES-1:0][LINE_ADDR_W-1:0] poison_line;
  logic                                               s4_poisoned;
  logic                                               poison_full;

  mnd_mshr_file #(
      .NUM_MSHRS(NUM_MSHRS),
      .NUM_PORTS(NUM_PORTS)
  ) u_mshr (
      .clk          (clk),
      .rst_n        (rst_n),
      .mshr         (mshr),
      .darray       (darray),
      .inject       (inject),
      .rdata        (rdata),
      .line_poisoned(s4_poisoned),
      .wb           (miss_wb),
      .err          (mshr_err),
      .buffer_err   (mshr_buffer_err)
  );

  mnd_writeback #(
      .NUM_MSHRS  (NUM_MSHRS),
      .WRITE_SLOTS(WRITE_SLOTS)
  ) u_writeback (
      .clk               (clk),
      .rst_n             (rst_n),
      .mem               (mem),
      .darray            (darray),
      .s4_line           (mshr.s4_line),
      .s4_poisoned       (s4_poisoned),
      .poison_clear_valid(1'b0),
      .poison_clear_line ('0),
      .poison_full       (poison_full),
      .poison_valid      (poison_valid),
      .poison_line       (poison_line),
      .wb                (miss_wb),
      .walk_snapshot     (walk_snapshot),
      .walk_pending      (walk_pending),
      .write_err         (writeback_err),
      .data_err          (written_data_err),
      .poison_err        (poison_err)
  );

  // ==========================================================================
  // Reset
  // ==========================================================================
  // One reset at the start of every trace
  logic start_q = 1'b1;

  always_ff @(posedge clk) begin
    start_q <= 1'b0;
  end

  always_comb begin
    assume (rst_n == !start_q);
  end

  // ==========================================================================
  // Tag state of each line, as the lookup pipeline sees it
  // ==========================================================================
  // A trace starts from a warm cache: any line may be in the tags, with no
  // fill pending, so that victims and their write-backs come early.
  typedef enum logic [1:0] {
    LINE_ABSENT  = 2'd0,
    LINE_PENDING = 2'd1,
    LINE_PRESENT = 2'd2
  } line_state_e;

  line_state_e                     line_state_q   [    LINES];
  logic          [  NUM_MSHRS-1:0] fixup_owed_q;
  logic          [  NUM_MSHRS-1:0] fixup_error_q;
  logic          [ LINE_SEL_W-1:0] fixup_line_q   [NUM_MSHRS];
  logic          [       TAGS-1:0] read_owed_q;

  // ==========================================================================
  // S4 decision
  // ==========================================================================
  // The pipeline may always replay or park, merges only where the MSHR file
  // allows it, allocates only a line that is not in the tags and only when
  // the MSHR file has room, and evicts only a line in the tags whose fill is
  // not pending. A prefetch never merges and never bypasses. It allocates
  // with no target, and only within the prefetch limits of the MSHR file.
  logic          [LINE_ADDR_W-1:0] s4_line;
  logic          [LINE_ADDR_W-1:0] s4_evict_line;
  logic                            s4_read_target;
  logic                            s4_demand;
  logic                            s4_pf_allocate;
  logic                            s4_merge;
  logic                            s4_new_miss;
  logic                            s4_allocate;
  logic                            s4_retire;
  logic                            s4_writeback;
  logic                            s4_replace_line;
  logic                            s5_valid_q;
  mnd_mshr_cmd_t                   s5_cmd_q;

  assign s4_line = LINE_ADDR_W'(s4_line_sel);
  assign s4_evict_line = LINE_ADDR_W'(s4_evict_sel);

  assign mshr.s4_valid = s4_request;
  assign mshr.s4_line = s4_line;
  assign mshr.s4_write = s4_write;
  assign mshr.s4_full = s4_full;

  assign s4_demand = s4_request & ~s4_prefetch;
  assign s4_merge = s4_demand & ~s4_stall & mshr.s4_match & mshr.s4_merge_ok;
  assign s4_pf_allocate = s4_request & s4_prefetch & ~s4_stall & ~mshr.s4_match &
      (line_state_q[s4_line_sel] == LINE_ABSENT) & mshr.s4_alloc_ok & mshr.s4_pf_free_ok &
      mshr.s4_pf_slice_room & mshr.s4_pf_part_room[s4_part];
  assign s4_new_miss = (s4_demand & ~s4_stall & ~mshr.s4_match &
                        (line_state_q[s4_line_sel] == LINE_ABSENT) & mshr.s4_alloc_ok) |
      s4_pf_allocate;
  assign s4_allocate = s4_new_miss & (~s4_bypass | s4_prefetch);
  // A full-line write that allocates completes in its own lookup, as the
  // slice's replace does. Only a dirty victim takes an entry, which carries
  // nothing but the victim's write-back.
  assign s4_replace_line = s4_allocate & s4_write & s4_full;
  assign s4_writeback = s4_replace_line & s4_evict & s4_evict_dirty;
  assign s4_retire = s4_fixup & fixup_owed_q[s4_fixup_pick];
  assign s4_read_target = (s4_merge | s4_new_miss) & ~s4_write & ~s4_prefetch;

  always_comb begin
    if (rst_n) begin
      assume (!(s4_request && s4_fixup));
      assume (!s4_fixup || fixup_owed_q[s4_fixup_pick]);
      assume (s4_port == '0 || 32'(s4_port) < NUM_PORTS);
      assume (s4_write || s4_beats != '0);
      assume (!s4_request || s4_write || !read_owed_q[s4_tag]);
      assume (!s4_full || s4_write);
      assume (PREFETCH || !s4_prefetch);
      assume (!s4_prefetch || (!s4_write && !s4_full));
      assume (32'(s4_part) < NUM_PARTS);
      assume (PREFETCH || s4_part == '0);
      assume (!s5_valid_q || !s5_cmd_q.req.full || s5_wdata.be == '1);
      assume (!s4_evict || !s4_allocate || (s4_evict_sel != s4_line_sel &&
                                           line_state_q[s4_evict_sel] == LINE_PRESENT));
    end
  end

  // ==========================================================================
  // S5 command
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s5_valid_q <= 1'b0;
    end else begin
      s5_valid_q <= s4_merge | (s4_new_miss & ~(s4_replace_line & ~s4_writeback)) | s4_retire;
    end
  end

  always_ff @(posedge clk) begin
    s5_cmd_q <= '0;
    s5_cmd_q.prefetch <= s4_prefetch;
    s5_cmd_q.req.stamp.part <= s4_part;
    s5_cmd_q.line <= s4_line;
    s5_cmd_q.set <= SET_W'(s4_line_sel);
    s5_cmd_q.way <= WAY_W'(s4_evict_sel);
    s5_cmd_q.req.line <= s4_line;
    s5_cmd_q.req.write <= s4_write;
    s5_cmd_q.req.beats <= s4_beats;
    s5_cmd_q.req.full <= s4_full;
    s5_cmd_q.req.port <= s4_port;
    s5_cmd_q.req.tag <= ROB_W'(s4_tag);
    if (s4_retire) begin
      s5_cmd_q.cmd <= MSHR_RETIRE;
      s5_cmd_q.id  <= MSHR_W'(s4_fixup_pick);
    end else if (s4_merge) begin
      s5_cmd_q.cmd <= MSHR_MERGE;
      s5_cmd_q.id  <= mshr.s4_match_id;
    end else if (s4_bypass && !s4_prefetch) begin
      s5_cmd_q.cmd <= s4_write ? MSHR_BYPASS_WRITE : MSHR_BYPASS_READ;
    end else begin
      s5_cmd_q.cmd <= s4_writeback ? MSHR_WRITEBACK : MSHR_ALLOC_FILL;
      s5_cmd_q.victim_dirty <= s4_evict & s4_evict_dirty;
      s5_cmd_q.victim_line <= s4_evict_line;
    end
  end

  assign mshr.cmd_valid = s5_valid_q;
  assign mshr.cmd = '{
          cmd: s5_cmd_q.cmd,
          id: s5_cmd_q.id,
          line: s5_cmd_q.line,
          set: s5_cmd_q.set,
          way: s5_cmd_q.way,
          victim_dirty: s5_cmd_q.victim_dirty,
          victim_line: s5_cmd_q.victim_line,
          victim_owner: s5_cmd_q.victim_owner,
          prefetch: s5_cmd_q.prefetch,
          req: s5_cmd_q.req,
          wdata: s5_wdata
      };

  // Tag and fix-up bookkeeping
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int line = 0; line < LINES; line++) begin
        line_state_q[line] <= warm_lines[line] ? LINE_PRESENT : LINE_ABSENT;
      end
      fixup_owed_q <= '0;
      read_owed_q  <= '0;
    end else begin
      if (s4_allocate) begin
        line_state_q[s4_line_sel] <= s4_replace_line ? LINE_PRESENT : LINE_PENDING;
        if (s4_evict) begin
          line_state_q[s4_evict_sel] <= LINE_ABSENT;
        end
      end
      if (s4_retire) begin
        line_state_q[fixup_line_q[s4_fixup_pick]] <=
            fixup_error_q[s4_fixup_pick] ? LINE_ABSENT : LINE_PRESENT;
      end

      if (inject.valid && inject.ready) begin
        fixup_owed_q[INDEX_W'(inject.op.mshr)] <= 1'b1;
      end
      if (s4_retire) begin
        fixup_owed_q[s4_fixup_pick] <= 1'b0;
      end

      if (s4_read_target) begin
        read_owed_q[s4_tag] <= 1'b1;
      end
      if (rdata.valid && rdata.ready && rdata.beat.last) begin
        read_owed_q[TAG_SEL_W'(rdata.beat.tag)] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (inject.valid && inject.ready) begin
      fixup_error_q[INDEX_W'(inject.op.mshr)] <= (inject.op.fixup == FIXUP_FILL_ERROR);
      fixup_line_q[INDEX_W'(inject.op.mshr)]  <= LINE_SEL_W'(inject.op.line);
    end
  end

  assign inject.ready = inject_ready;
  assign rdata.ready  = rdata_ready;

  // ==========================================================================
  // Data array: victim reads and fill writes answered a cycle or more later
  // ==========================================================================
  logic [NUM_MSHRS-1:0] victim_owed_q;
  logic [NUM_MSHRS-1:0] fill_owed_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      victim_owed_q <= '0;
      fill_owed_q   <= '0;
    end else begin
      // The array's replace operation reads the victim of a write-back-only
      // entry without a miss-path request
      if (mshr.cmd_valid && mshr.cmd.cmd == MSHR_WRITEBACK) begin
        victim_owed_q[u_mshr.alloc_entry] <= 1'b1;
      end
      if (darray.miss_valid && darray.miss_ready) begin
        fill_owed_q[INDEX_W'(darray.miss.mshr)] <= 1'b1;
      end
      if (darray.vread_valid && darray.vread_ready) begin
        victim_owed_q[INDEX_W'(darray.vread.mshr)] <= 1'b1;
      end
      if (darray.victim_valid) begin
        victim_owed_q[victim_pick] <= 1'b0;
      end
      if (darray.fill_done) begin
        fill_owed_q[fill_done_pick] <= 1'b0;
      end
    end
  end

  assign darray.miss_ready = miss_ready;
  assign darray.vread_ready = vread_ready;
  assign darray.victim_valid = victim_give & victim_owed_q[victim_pick];
  assign darray.victim = '{
          mshr: MSHR_W'(victim_pick),
          data: victim_data,
          corrected: 1'b0,
          uncorrectable: 1'b0
      };
  assign darray.fill_done = fill_done_give & fill_owed_q[fill_done_pick];
  assign darray.fill_done_mshr = MSHR_W'(fill_done_pick);
  assign darray.hit_valid = 1'b0;
  assign darray.hit = '0;
  assign darray.done_valid = 1'b0;
  assign darray.done_inflight = '0;

  // ==========================================================================
  // Memory: two read beats in order per ID, one response per write
  // ==========================================================================
  logic [  NUM_MSHRS-1:0] read_open_q;
  logic [  NUM_MSHRS-1:0] read_second_q;
  logic [WRITE_SLOTS-1:0] write_open_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_open_q   <= '0;
      read_second_q <= '0;
      write_open_q  <= '0;
    end else begin
      if (mem.ar_valid && mem.ar_ready) begin
        read_open_q[INDEX_W'(mem.ar.id)]   <= 1'b1;
        read_second_q[INDEX_W'(mem.ar.id)] <= 1'b0;
      end
      if (mem.r_valid) begin
        read_second_q[r_pick] <= 1'b1;
        if (read_second_q[r_pick]) begin
          read_open_q[r_pick] <= 1'b0;
        end
      end
      if (mem.aw_valid && mem.aw_ready) begin
        write_open_q[SLOT_W'(mem.aw.id)] <= 1'b1;
      end
      if (mem.b_valid) begin
        write_open_q[b_pick] <= 1'b0;
      end
    end
  end

  assign mem.ar_ready = ar_ready;
  assign mem.aw_ready = aw_ready;
  assign mem.r_valid = r_give & read_open_q[r_pick];
  assign mem.r = '{
          id: MSHR_W'(r_pick),
          last: read_second_q[r_pick],
          resp: r_resp,
          data: r_data
      };
  assign mem.r_slice = '0;
  assign mem.b_valid = b_give & write_open_q[b_pick];
  assign mem.b = '{id: WSLOT_W'(b_pick), resp: b_resp};
  assign mem.b_slice = '0;

  // ==========================================================================
  // Properties
  // ==========================================================================
  if (CHECK_MSHR) begin : g_mshr_props
    mnd_fv_mshr_props #(
        .NUM_MSHRS(NUM_MSHRS)
    ) u_props (
        .clk             (clk),
        .rst_n           (rst_n),
        .s4_valid        (mshr.s4_valid),
        .s4_line         (mshr.s4_line),
        .s4_write        (mshr.s4_write),
        .s4_match        (mshr.s4_match),
        .s4_match_id     (mshr.s4_match_id),
        .s4_merge_ok     (mshr.s4_merge_ok),
        .s4_alloc_ok     (mshr.s4_alloc_ok),
        .cmd_valid       (mshr.cmd_valid),
        .cmd_kind        (mshr.cmd.cmd),
        .cmd_id          (mshr.cmd.id),
        .cmd_line        (mshr.cmd.line),
        .cmd_write       (mshr.cmd.req.write),
        .cmd_victim_dirty(mshr.cmd.victim_dirty),
        .alloc_entry     (u_mshr.alloc_entry),
        .entry_free      (u_mshr.free),
        .entry_targets   (u_mshr.target_count),
        .fill_done       (darray.fill_done),
        .fill_done_mshr  (darray.fill_done_mshr),
        .mem_r_valid     (miss_wb.mem_r_valid),
        .mem_r_id        (miss_wb.mem_r.id),
        .mem_r_last      (miss_wb.mem_r.last),
        .mem_r_error     (u_mshr.r_resp[1]),
        .xfer_valid      (miss_wb.xfer_valid),
        .xfer_ready      (miss_wb.xfer_ready),
        .xfer_entry      (miss_wb.xfer_entry),
        .write_busy      (miss_wb.write_busy),
        .fill_spoiled    (u_mshr.fill_spoiled_q),
        .cmd_prefetch    (mshr.cmd.prefetch),
        .cmd_part        (mshr.cmd.req.stamp.part),
        .cmd_pf_useful   (mshr.cmd_pf_useful),
        .s4_pf_free_ok   (mshr.s4_pf_free_ok),
        .pf_hold         (u_mshr.pf_hold_q),
        .pf_mark         (u_mshr.pf_mark_q),
        .inject_valid    (inject.valid),
        .inject_fixup    (inject.op.fixup),
        .inject_mshr     (inject.op.mshr),
        .inject_prefetched(inject.op.prefetched)
    );
  end

  if (CHECK_ANSWERS) begin : g_answer_props
    mnd_fv_answer_props #(
        .NUM_MSHRS(NUM_MSHRS),
        .KEY_W    (TAG_SEL_W)
    ) u_props (
        .clk        (clk),
        .rst_n      (rst_n),
        .cmd_valid  (mshr.cmd_valid),
        .cmd_kind   (mshr.cmd.cmd),
        .cmd_id     (mshr.cmd.id),
        .cmd_write  (mshr.cmd.req.write),
        .cmd_beats  (mshr.cmd.req.beats),
        .cmd_key    (TAG_SEL_W'(mshr.cmd.req.tag)),
        .alloc_entry(u_mshr.alloc_entry),
        .rdata_valid(rdata.valid),
        .rdata_ready(rdata.ready),
        .rdata_key  (TAG_SEL_W'(rdata.beat.tag)),
        .rdata_beat (rdata.beat.beat),
        .rdata_last (rdata.beat.last),
        .mem_r_valid(miss_wb.mem_r_valid),
        .mem_r_id   (miss_wb.mem_r.id),
        .mem_r_last (miss_wb.mem_r.last)
    );
  end

  if (CHECK_ORDER) begin : g_order_props
    mnd_fv_order_props #(
        .NUM_MSHRS  (NUM_MSHRS),
        .WRITE_SLOTS(WRITE_SLOTS)
    ) u_props (
        .clk             (clk),
        .rst_n           (rst_n),
        .fill_req_valid  (miss_wb.fill_req_valid),
        .fill_req_entry  (miss_wb.fill_req_entry),
        .fill_req_line   (miss_wb.fill_req_line),
        .victim_req_valid(miss_wb.victim_req_valid),
        .victim_req_entry(miss_wb.victim_req_entry),
        .victim_req_line (miss_wb.victim_req_line),
        .xfer_valid      (miss_wb.xfer_valid),
        .xfer_ready      (miss_wb.xfer_ready),
        .xfer_entry      (miss_wb.xfer_entry),
        .xfer_line       (miss_wb.xfer_line),
        .ar_valid        (mem.ar_valid),
        .ar_ready        (mem.ar_ready),
        .ar_id           (mem.ar.id),
        .ar_line         (mem.ar.line),
        .aw_valid        (mem.aw_valid),
        .aw_ready        (mem.aw_ready),
        .aw_id           (mem.aw.id),
        .aw_line         (mem.aw.line),
        .aw_entry        (u_writeback.aw_entry_q),
        .b_valid         (mem.b_valid),
        .b_id            (mem.b.id),
        .write_busy      (miss_wb.write_busy)
    );
  end

endmodule

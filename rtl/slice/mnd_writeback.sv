// ============================================================================
// mnd_writeback.sv : victim buffer, memory ordering and memory requests
// ============================================================================

module mnd_writeback
  import mnd_pkg::*;
#(
    parameter  int unsigned NUM_MSHRS   = DEF_MSHRS,
    parameter  int unsigned SLICE_INDEX = 0,
    parameter  int unsigned WRITE_SLOTS = DEF_WSLOTS,
    localparam int unsigned INDEX_W     = (NUM_MSHRS > 1) ? $clog2(NUM_MSHRS) : 1,
    localparam int unsigned SLOT_W      = (WRITE_SLOTS > 1) ? $clog2(WRITE_SLOTS) : 1
) (
    input logic clk,
    input logic rst_n,

    mnd_mem_if.master mem,
    mnd_darray_if.mon darray,

    // Poison table
    input  logic [   LINE_ADDR_W-1:0]                  s4_line,
    output logic                                       s4_poisoned,
    input  logic                                       poison_clear_valid,
    input  logic [   LINE_ADDR_W-1:0]                  poison_clear_line,
    output logic                                       poison_full,
    output logic [POISON_ENTRIES-1:0]                  poison_valid,
    output logic [POISON_ENTRIES-1:0][LINE_ADDR_W-1:0] poison_line,

    // Requests from the MSHR file and read beats back to it
    mnd_miss_wb_if.writeback wb,

    // Writes held at a walk's drain point, until each has its response
    input  logic walk_snapshot,
    output logic walk_pending,

    // Lost data on a failed write, data errors of written lines, poison entries
    output mnd_err_evt_t write_err,
    output mnd_err_evt_t data_err,
    output mnd_err_evt_t poison_err
);

  localparam int unsigned ROW_W = $bits(mnd_wdata_t);
  localparam int unsigned ROW_WORDS = ROW_W / WORD_W;
  localparam int unsigned CHECK_W = ECC_WORD_W - WORD_W;
  localparam int unsigned CODE_ROW_W = ROW_WORDS * ECC_WORD_W;

  // The write ID names the write slot, so slots never outnumber the IDs
  if (WRITE_SLOTS > MAX_WSLOTS) begin : g_bad_slots
    $error("write slots exceed the write ID space");
  end

  // ==========================================================================
  // Slot state
  // ==========================================================================
  // Slot i belongs to MSHR i. It holds at most one fill read and one write
  // until that write leaves the slice. A loaded write moves into a write
  // slot, where its line stays until the response. Each read and write waits
  // for the earlier writes of its line, named in two dependency vectors: one
  // over the writes not yet loaded and one over the write slots.
  logic [  NUM_MSHRS-1:0]                  read_pending_q;
  logic [  NUM_MSHRS-1:0][  NUM_MSHRS-1:0] read_dep_q;
  logic [  NUM_MSHRS-1:0][WRITE_SLOTS-1:0] read_slot_dep_q;
  logic [  NUM_MSHRS-1:0]                  read_waited_poison_q;
  logic [LINE_ADDR_W-1:0]                  read_line_q           [NUM_MSHRS];
  logic [  NUM_MSHRS-1:0][WRITE_SLOTS-1:0] write_slot_dep_q;

  logic [  NUM_MSHRS-1:0]                  write_valid_q;
  logic [  NUM_MSHRS-1:0]                  write_dep_ok_q;
  logic [  NUM_MSHRS-1:0]                  write_data_ok_q;
  logic [  NUM_MSHRS-1:0]                  write_sent_q;
  logic [  NUM_MSHRS-1:0]                  write_lost_q;
  logic [  NUM_MSHRS-1:0][  NUM_MSHRS-1:0] write_dep_q;
  logic [LINE_ADDR_W-1:0]                  write_line_q          [NUM_MSHRS];
  logic [      SET_W-1:0]                  write_set_q           [NUM_MSHRS];
  logic [      WAY_W-1:0]                  write_way_q           [NUM_MSHRS];
  logic [     PART_W-1:0]                  write_part_q          [NUM_MSHRS];
  logic [  NUM_MSHRS-1:0]                  write_corrected_q;
  logic [  NUM_MSHRS-1:0]                  write_uncorrectable_q;
  logic [  NUM_MSHRS-1:0]                  write_cleared_q;
  logic [  NUM_MSHRS-1:0]                  read_poisoned_q;

  assign wb.write_busy = write_valid_q;

  // ==========================================================================
  // Write slots
  // ==========================================================================
  // A write takes a slot when it is loaded for its AW and keeps it until its
  // response. The slot index is the write ID.
  logic                   slot_free_any;
  logic [     SLOT_W-1:0] slot_free;
  logic                   slot_release_poisoned;
  logic                   slot_release_lost;
  logic [LINE_ADDR_W-1:0] slot_release_line;
  logic [      SET_W-1:0] slot_release_set;
  logic [      WAY_W-1:0] slot_release_way;
  logic [     PART_W-1:0] slot_release_part;
  logic [WRITE_SLOTS-1:0] slot_fill_same_line;
  logic [WRITE_SLOTS-1:0] slot_victim_same_line;
  logic [WRITE_SLOTS-1:0] slot_xfer_same_line;
  logic [WRITE_SLOTS-1:0] slot_busy;
  logic [WRITE_SLOTS-1:0] slot_take;
  logic [WRITE_SLOTS-1:0] slot_release;
  logic [  NUM_MSHRS-1:0] write_issue;
  logic [    INDEX_W-1:0] write_pick_index;
  logic                   write_load;
  logic                   stage_valid_q;
  logic [    INDEX_W-1:0] stage_entry_q;
  logic [     SLOT_W-1:0] stage_slot_q;
  logic                   stage_uncorrectable;
  logic                   victim_reg_valid_q;
  logic [    INDEX_W-1:0] victim_reg_entry_q;
  logic [  NUM_MSHRS-1:0] taken_entry_q;
  logic [WRITE_SLOTS-1:0] taken_slot_q;

  assign mem.b_ready = 1'b1;

  mnd_write_slots #(
      .SLOTS(WRITE_SLOTS)
  ) u_slots (
      .clk             (clk),
      .rst_n           (rst_n),
      .free_any        (slot_free_any),
      .free_slot       (slot_free),
      .take_valid      (write_load),
      .take_line       (write_line_q[write_pick_index]),
      .take_set        (write_set_q[write_pick_index]),
      .take_way        (write_way_q[write_pick_index]),
      .take_part       (write_part_q[write_pick_index]),
      .take_lost       (write_lost_q[write_pick_index]),
      .mark_valid      (stage_valid_q),
      .mark_slot       (stage_slot_q),
      .mark_poisoned   (stage_uncorrectable),
      .release_valid   (mem.b_valid),
      .release_slot    (SLOT_W'(mem.b.id)),
      .release_poisoned(slot_release_poisoned),
      .release_lost    (slot_release_lost),
      .release_line    (slot_release_line),
      .release_set     (slot_release_set),
      .release_way     (slot_release_way),
      .release_part    (slot_release_part),
      .fill_line       (wb.fill_req_line),
      .fill_same_line  (slot_fill_same_line),
      .victim_line     (write_line_q[victim_reg_entry_q]),
      .victim_same_line(slot_victim_same_line),
      .xfer_line       (wb.xfer_line),
      .xfer_same_line  (slot_xfer_same_line),
      .busy            (slot_busy),
      .take_onehot     (slot_take),
      .release_onehot  (slot_release)
  );

  // ==========================================================================
  // Same-line writes outstanding
  // ==========================================================================
  // Three lines are compared against every write not yet loaded each cycle:
  // the S5 fill line, the victim reserved last cycle and the row being
  // handed over. The write slots compare the same three.
  logic [NUM_MSHRS-1:0] write_waiting;
  logic [NUM_MSHRS-1:0] fill_same_line;
  logic [NUM_MSHRS-1:0] victim_same_line;
  logic [NUM_MSHRS-1:0] xfer_same_line;
  logic [NUM_MSHRS-1:0] clear_same_line;

  assign write_waiting = write_valid_q & ~write_sent_q;

  for (genvar slot = 0; slot < NUM_MSHRS; slot++) begin : g_compare
    assign fill_same_line[slot] = write_waiting[slot] & (write_line_q[slot] == wb.fill_req_line);
    assign victim_same_line[slot] = write_waiting[slot] &
        (INDEX_W'(slot) != victim_reg_entry_q) &
        (write_line_q[slot] == write_line_q[victim_reg_entry_q]);
    assign xfer_same_line[slot] = write_waiting[slot] & (write_line_q[slot] == wb.xfer_line);
    assign clear_same_line[slot] = poison_clear_valid & write_valid_q[slot] &
        (write_line_q[slot] == poison_clear_line);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      victim_reg_valid_q <= 1'b0;
      victim_reg_entry_q <= '0;
    end else begin
      victim_reg_valid_q <= wb.victim_req_valid;
      victim_reg_entry_q <= wb.victim_req_entry;
    end
  end

  // ==========================================================================
  // Slot dependencies
  // ==========================================================================
  // The write loaded in a cycle is compared like every other waiting write,
  // and dependencies on it move to its slot in the next cycle, from the
  // registered entry and slot. The entry bit holds the dependant back until
  // then, and the slot cannot see its response that early. This keeps the
  // write pick out of the dependence flags. A dependency on a slot leaves
  // with its response. The newest earlier write of a line answers last, so
  // the poison flag of the last response a fill waited for is the one its
  // data carries.
  logic [WRITE_SLOTS-1:0]                  fill_slot_dep;
  logic [WRITE_SLOTS-1:0]                  victim_slot_dep;
  logic [WRITE_SLOTS-1:0]                  xfer_slot_dep;
  logic                                    fill_waited_poison;
  logic [  NUM_MSHRS-1:0]                  read_moved;
  logic [  NUM_MSHRS-1:0]                  write_moved;
  logic [  NUM_MSHRS-1:0][WRITE_SLOTS-1:0] read_slot_dep_next;
  logic [  NUM_MSHRS-1:0][WRITE_SLOTS-1:0] write_slot_dep_next;
  logic [  NUM_MSHRS-1:0]                  read_waited_poison_next;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken_entry_q <= '0;
      taken_slot_q  <= '0;
    end else begin
      taken_entry_q <= write_issue;
      taken_slot_q  <= slot_take;
    end
  end

  assign fill_slot_dep = slot_fill_same_line & ~slot_release;
  assign victim_slot_dep = slot_victim_same_line & ~slot_release;
  assign xfer_slot_dep = slot_xfer_same_line & ~slot_release;
  assign fill_waited_poison = (|(slot_fill_same_line & slot_release)) & slot_release_poisoned;

  for (genvar slot = 0; slot < NUM_MSHRS; slot++) begin : g_slot_dep
    assign read_moved[slot] = |(read_dep_q[slot] & taken_entry_q);
    assign write_moved[slot] = |(write_dep_q[slot] & taken_entry_q);
    assign read_slot_dep_next[slot] = (read_slot_dep_q[slot] & ~slot_release) |
        (read_moved[slot] ? taken_slot_q : '0);
    assign write_slot_dep_next[slot] = (write_slot_dep_q[slot] & ~slot_release) |
        (write_moved[slot] ? taken_slot_q : '0);
    assign read_waited_poison_next[slot] = (|(read_slot_dep_q[slot] & slot_release)) ?
        slot_release_poisoned : read_waited_poison_q[slot];
  end

  // ==========================================================================
  // Victim buffer
  // ==========================================================================
  // Victims from the array are never held back, so a handed-over row waits
  // for a cycle without one.
  logic                     xfer_fire;
  logic                     buffer_wen;
  logic       [INDEX_W-1:0] buffer_waddr;
  mnd_wdata_t               buffer_wdata;
  logic                     buffer_ren;
  logic       [INDEX_W-1:0] buffer_raddr;
  logic       [  ROW_W-1:0] buffer_rdata;

  assign wb.xfer_ready = ~darray.victim_valid;
  assign xfer_fire = wb.xfer_valid & wb.xfer_ready;
  assign buffer_wen = darray.victim_valid | xfer_fire;
  assign buffer_waddr = darray.victim_valid ? INDEX_W'(darray.victim.mshr) : wb.xfer_entry;
  assign buffer_wdata = darray.victim_valid ? mnd_wdata_t
'{data: darray.victim.data, be: '1}
      : wb.xfer_data;

  // Each 64-bit word of the row, byte enables included, carries SECDED
  logic [CODE_ROW_W-1:0] buffer_code_wdata;
  logic [CODE_ROW_W-1:0] buffer_code_rdata;
  logic [ ROW_WORDS-1:0] buffer_single;
  logic [ ROW_WORDS-1:0] buffer_double;

  for (genvar word = 0; word < ROW_WORDS; word++) begin : g_buffer_code
    logic [CHECK_W-1:0] write_check;

    mnd_secded_enc #(
        .DATA_W(WORD_W)
    ) u_enc (
        .data (buffer_wdata[word*WORD_W+:WORD_W]),
        .check(write_check)
    );

    assign buffer_code_wdata[word*ECC_WORD_W+:ECC_WORD_W] = {
      write_check, buffer_wdata[word*WORD_W+:WORD_W]
    };
  end

  /* verilator lint_off PINCONNECTEMPTY */
  // Only the corrected row and the error flags are used.
  mnd_secded_row_dec #(
      .WORDS (ROW_WORDS),
      .DATA_W(WORD_W)
  ) u_row_dec (
      .code_row    (buffer_code_rdata),
      .raw         (),
      .check       (),
      .corrected   (buffer_rdata),
      .single_error(buffer_single),
      .double_error(buffer_double)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  mnd_ram_1r1w #(
      .DEPTH(NUM_MSHRS),
      .WIDTH(CODE_ROW_W)
  ) u_victim_buffer (
      .clk  (clk),
      .ren  (buffer_ren),
      .raddr(buffer_raddr),
      .rdata(buffer_code_rdata),
      .wen  (buffer_wen),
      .waddr(buffer_waddr),
      .wdata(buffer_code_wdata)
  );

  // ==========================================================================
  // Slot updates
  // ==========================================================================
  logic [NUM_MSHRS-1:0] fill_event;
  logic [NUM_MSHRS-1:0] victim_event;
  logic [NUM_MSHRS-1:0] victim_data_event;
  logic [NUM_MSHRS-1:0] victim_dep_event;
  logic [NUM_MSHRS-1:0] xfer_event;
  logic [NUM_MSHRS-1:0] read_issue;
  logic [NUM_MSHRS-1:0] write_release;

  assign fill_event = wb.fill_req_valid ? (NUM_MSHRS'(1) << wb.fill_req_entry) : '0;
  assign victim_event = wb.victim_req_valid ? (NUM_MSHRS'(1) << wb.victim_req_entry) : '0;
  assign victim_data_event = darray.victim_valid ?
      (NUM_MSHRS'(1) << INDEX_W'(darray.victim.mshr)) : '0;
  assign victim_dep_event = victim_reg_valid_q ? (NUM_MSHRS'(1) << victim_reg_entry_q) : '0;
  assign xfer_event = xfer_fire ? (NUM_MSHRS'(1) << wb.xfer_entry) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_pending_q        <= '0;
      read_dep_q            <= '0;
      read_slot_dep_q       <= '0;
      read_waited_poison_q  <= '0;
      write_slot_dep_q      <= '0;
      write_valid_q         <= '0;
      write_dep_ok_q        <= '0;
      write_data_ok_q       <= '0;
      write_sent_q          <= '0;
      write_lost_q          <= '0;
      write_dep_q           <= '0;
      write_corrected_q     <= '0;
      write_uncorrectable_q <= '0;
      write_cleared_q       <= '0;
    end else begin
      for (int unsigned slot = 0; slot < NUM_MSHRS; slot++) begin
        // Fill read
        if (fill_event[slot]) begin
          read_pending_q[slot]       <= 1'b1;
          read_dep_q[slot]           <= fill_same_line;
          read_slot_dep_q[slot]      <= fill_slot_dep;
          read_waited_poison_q[slot] <= fill_waited_poison;
        end else begin
          if (read_issue[slot]) begin
            read_pending_q[slot] <= 1'b0;
          end
          read_dep_q[slot]           <= read_dep_q[slot] & ~taken_entry_q;
          read_slot_dep_q[slot]      <= read_slot_dep_next[slot];
          read_waited_poison_q[slot] <= read_waited_poison_next[slot];
        end

        // Write
        if (victim_event[slot]) begin
          write_valid_q[slot]         <= 1'b1;
          write_dep_ok_q[slot]        <= 1'b0;
          write_data_ok_q[slot]       <= 1'b0;
          write_sent_q[slot]          <= 1'b0;
          write_lost_q[slot]          <= 1'b0;
          write_dep_q[slot]           <= '0;
          write_slot_dep_q[slot]      <= '0;
          write_corrected_q[slot]     <= 1'b0;
          write_uncorrectable_q[slot] <= 1'b0;
          write_cleared_q[slot]       <= 1'b0;
        end else if (xfer_event[slot]) begin
          write_valid_q[slot]         <= 1'b1;
          write_dep_ok_q[slot]        <= 1'b1;
          write_data_ok_q[slot]       <= 1'b1;
          write_sent_q[slot]          <= 1'b0;
          write_lost_q[slot]          <= wb.xfer_lost;
          write_dep_q[slot]           <= xfer_same_line;
          write_slot_dep_q[slot]      <= xfer_slot_dep;
          write_corrected_q[slot]     <= wb.xfer_corrected;
          write_uncorrectable_q[slot] <= wb.xfer_uncorrectable;
          write_cleared_q[slot]       <= 1'b0;
        end else begin
          if (victim_dep_event[slot]) begin
            write_dep_ok_q[slot]   <= 1'b1;
            write_dep_q[slot]      <= victim_same_line;
            write_slot_dep_q[slot] <= victim_slot_dep;
          end else begin
            write_dep_q[slot]      <= write_dep_q[slot] & ~taken_entry_q;
            write_slot_dep_q[slot] <= write_slot_dep_next[slot];
          end
          if (victim_data_event[slot]) begin
            write_data_ok_q[slot]       <= 1'b1;
            write_corrected_q[slot]     <= darray.victim.corrected;
            write_uncorrectable_q[slot] <= darray.victim.uncorrectable;
          end
          if (clear_same_line[slot]) begin
            write_cleared_q[slot] <= 1'b1;
          end
          if (write_issue[slot]) begin
            write_sent_q[slot] <= 1'b1;
          end
          if (write_release[slot]) begin
            write_valid_q[slot] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < NUM_MSHRS; slot++) begin
      if (fill_event[slot]) begin
        read_line_q[slot] <= wb.fill_req_line;
      end
      if (victim_event[slot]) begin
        write_line_q[slot] <= wb.victim_req_line;
        write_set_q[slot]  <= wb.victim_req_set;
        write_way_q[slot]  <= wb.victim_req_way;
        write_part_q[slot] <= wb.victim_req_part;
      end else if (xfer_event[slot]) begin
        write_line_q[slot] <= wb.xfer_line;
        write_set_q[slot]  <= wb.xfer_set;
        write_way_q[slot]  <= wb.xfer_way;
        write_part_q[slot] <= wb.xfer_part;
      end
    end
  end

  // ==========================================================================
  // Fill read issue
  // ==========================================================================
  logic        [NUM_MSHRS-1:0] read_candidate;
  logic        [NUM_MSHRS-1:0] read_pick;
  logic        [  INDEX_W-1:0] read_pick_index;
  logic                        read_any;
  logic                        read_load;
  logic                        ar_valid_q;
  mnd_mem_ar_t                 ar_q;

  for (genvar slot = 0; slot < NUM_MSHRS; slot++) begin : g_read_candidate
    assign read_candidate[slot] = read_pending_q[slot] & (read_dep_q[slot] == '0) &
        (read_slot_dep_q[slot] == '0);
  end

  assign read_load = read_any & (~ar_valid_q | mem.ar_ready);

  mnd_rr_arb #(
      .N(NUM_MSHRS)
  ) u_read_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (read_candidate),
      .advance    (read_load),
      .grant      (read_pick),
      .grant_index(read_pick_index),
      .any        (read_any)
  );

  assign read_issue = read_load ? read_pick : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
    end else if (read_load) begin
      ar_valid_q <= 1'b1;
    end else if (mem.ar_ready) begin
      ar_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (read_load) begin
      ar_q <= mnd_mem_ar_t'{line: read_line_q[read_pick_index], id: MSHR_W'(read_pick_index)};
    end
  end

  assign mem.ar_valid = ar_valid_q;
  assign mem.ar       = ar_q;
  assign mem.ar_slice = SLICE_W'(SLICE_INDEX);

  // ==========================================================================
  // Write issue
  // ==========================================================================
  // The victim buffer row is read one cycle before it enters the AW register,
  // so one write leaves every two cycles, as fast as its two W beats. With
  // every write slot taken, a write keeps its victim-buffer entry and waits.
  // Waiting writes take free slots oldest first, by the cycle in which each
  // was recorded, so a write that a walk waits for cannot be passed forever
  // by newer write-backs of a stash stream.
  logic        [NUM_MSHRS-1:0] write_candidate;
  logic        [NUM_MSHRS-1:0] write_pick;
  logic                        write_any;
  logic        [NUM_MSHRS-1:0] write_recorded;
  logic                        aw_valid_q;
  logic        [  INDEX_W-1:0] aw_entry_q;
  mnd_mem_aw_t                 aw_q;
  mnd_wdata_t                  stage_row;

  for (genvar slot = 0; slot < NUM_MSHRS; slot++) begin : g_write_candidate
    assign write_candidate[slot] = write_valid_q[slot] & write_dep_ok_q[slot] &
        write_data_ok_q[slot] & ~write_sent_q[slot] & (write_dep_q[slot] == '0) &
        (write_slot_dep_q[slot] == '0);
  end

  assign write_load     = write_any & slot_free_any & ~stage_valid_q & (~aw_valid_q | mem.aw_ready);

  assign write_recorded = victim_event | xfer_event;
  assign write_any      = |write_candidate;

  mnd_age_matrix #(
      .N(NUM_MSHRS)
  ) u_write_age (
      .clk     (clk),
      .rst_n   (rst_n),
      .alloc   (write_recorded),
      .eligible(write_candidate),
      .oldest  (write_pick)
  );

  mnd_onehot_to_bin #(
      .N(NUM_MSHRS)
  ) u_write_index (
      .onehot(write_pick),
      .index (write_pick_index)
  );

  assign write_issue  = write_load ? write_pick : '0;
  assign buffer_ren   = write_load;
  assign buffer_raddr = write_pick_index;
  assign stage_row    = mnd_wdata_t'(buffer_rdata);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_q <= 1'b0;
      stage_entry_q <= '0;
    end else begin
      stage_valid_q <= write_load;
      if (write_load) begin
        stage_entry_q <= write_pick_index;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (write_load) begin
      stage_slot_q <= slot_free;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
    end else if (stage_valid_q) begin
      aw_valid_q <= 1'b1;
    end else if (mem.aw_ready) begin
      aw_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid_q) begin
      aw_entry_q <= stage_entry_q;
      aw_q <= mnd_mem_aw_t'{
          line: write_line_q[stage_entry_q],
          id: WSLOT_W'(stage_slot_q),
          data: stage_row.data,
          be: stage_row.be
      };
    end
  end

  assign mem.aw_valid  = aw_valid_q;
  assign mem.aw        = aw_q;
  assign mem.aw_slice  = SLICE_W'(SLICE_INDEX);

  // The AW carries the whole line, so the entry frees at its handshake
  assign write_release = (aw_valid_q && mem.aw_ready) ? (NUM_MSHRS'(1) << aw_entry_q) : '0;

  // ==========================================================================
  // Writes a walk waits for
  // ==========================================================================
  // A write held at the snapshot is followed from its victim-buffer entry
  // into its write slot one cycle after its load, as the dependencies are,
  // and leaves the set at its response. The snapshot
  // also marks every MSHR in use, because a failed fill can still hand over
  // its merged bytes, and a bypass write its row, after the drain point. The
  // mark stays until the MSHR frees, and each write loaded from a marked
  // entry marks its slot.
  logic [  NUM_MSHRS-1:0] walk_entry_now;
  logic [WRITE_SLOTS-1:0] walk_slot_now;
  logic [  NUM_MSHRS-1:0] walk_entry_q;
  logic [WRITE_SLOTS-1:0] walk_slot_q;

  assign walk_entry_now = walk_snapshot ? (write_waiting | wb.entry_busy) : walk_entry_q;
  assign walk_slot_now  = walk_snapshot ? slot_busy : walk_slot_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_entry_q <= '0;
      walk_slot_q  <= '0;
    end else begin
      walk_entry_q <= walk_entry_now & (write_waiting | wb.entry_busy);
      walk_slot_q  <= (walk_slot_now & ~slot_release) |
          ((|(walk_entry_q & taken_entry_q)) ? taken_slot_q : '0);
    end
  end

  assign walk_pending = |{walk_entry_q, walk_slot_q};

  // ==========================================================================
  // Read data to the MSHR file
  // ==========================================================================
  // Every fill has its line buffer reserved, so read data is always taken.
  // The beat is registered here, because the crossbar's pick and the MSHR
  // file's target bookkeeping do not fit in one cycle. A fill of a poisoned
  // line answers SLVERR, so the MSHR file handles it as a failed fill and
  // never allocates the line.
  logic       mem_r_valid_q;
  mnd_mem_r_t mem_r_q;

  assign mem.r_ready = 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mem_r_valid_q <= 1'b0;
    end else begin
      mem_r_valid_q <= mem.r_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (mem.r_valid) begin
      mem_r_q <= mem.r;
    end
  end

  assign wb.mem_r_valid    = mem_r_valid_q;
  assign wb.mem_r_poisoned = read_poisoned_q[INDEX_W'(mem_r_q.id)];

  always_comb begin
    wb.mem_r = mem_r_q;
    if (wb.mem_r_poisoned) begin
      wb.mem_r.resp = RESP_SLVERR;
    end
  end

  // ==========================================================================
  // Write errors
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_err <= '0;
    end else begin
      write_err <= mnd_err_evt_t'{
          valid: mem.b_valid & mem.b.resp[1],
          kind: slot_release_lost ? ERR_MERGE_LOST : ERR_WB_RESP,
          part: slot_release_part,
          line: slot_release_line,
          set: slot_release_set,
          way: slot_release_way
      };
    end
  end

  // ==========================================================================
  // Poison table
  // ==========================================================================
  // A line is poisoned as its row leaves the victim buffer for memory, when
  // the array read, the MSHR line buffer read or the victim buffer read found
  // an uncorrectable word. A fill read of the line waits for that write's
  // response, so it is issued only after the entry exists and is checked
  // against the table one cycle after its address is loaded. A fill that
  // waited for a poisoned write fails as well, which covers a full table and
  // a clear by a later whole-line write.
  logic               stage_corrected;
  logic               poison_add;
  logic               poison_entered;
  logic               poison_dropped;
  logic               check_valid_q;
  logic [INDEX_W-1:0] check_entry_q;
  logic               check_hit;

  assign stage_corrected = write_corrected_q[stage_entry_q] | (|buffer_single);
  assign stage_uncorrectable = write_uncorrectable_q[stage_entry_q] | (|buffer_double);
  assign poison_add = stage_valid_q & stage_uncorrectable & ~write_cleared_q[stage_entry_q] &
      ~clear_same_line[stage_entry_q];

  mnd_poison_table #(
      .ENTRIES(POISON_ENTRIES)
  ) u_poison (
      .clk        (clk),
      .rst_n      (rst_n),
      .add_valid  (poison_add),
      .add_line   (write_line_q[stage_entry_q]),
      .add_entered(poison_entered),
      .add_full   (poison_dropped),
      .clear_valid(poison_clear_valid),
      .clear_line (poison_clear_line),
      .lookup_line(s4_line),
      .lookup_hit (s4_poisoned),
      .check_line (ar_q.line),
      .check_hit  (check_hit),
      .full       (poison_full),
      .entry_valid(poison_valid),
      .entry_line (poison_line)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_valid_q   <= 1'b0;
      check_entry_q   <= '0;
      read_poisoned_q <= '0;
    end else begin
      check_valid_q <= read_load;
      check_entry_q <= read_pick_index;
      if (check_valid_q) begin
        read_poisoned_q[check_entry_q] <= check_hit | read_waited_poison_q[check_entry_q];
      end
    end
  end

  // ==========================================================================
  // Data and poison events
  // ==========================================================================
  // A written line reports its worst data error once, when its row leaves the
  // buffer, together with the outcome of its poison entry.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      data_err   <= '0;
      poison_err <= '0;
    end else begin
      data_err <= mnd_err_evt_t'{
          valid: stage_valid_q & (stage_corrected | stage_uncorrectable),
          kind: stage_uncorrectable ? ERR_DATA_UNCORR_DIRTY : ERR_DATA_CORR,
          part: write_part_q[stage_entry_q],
          line: write_line_q[stage_entry_q],
          set: write_set_q[stage_entry_q],
          way: write_way_q[stage_entry_q]
      };
      poison_err <= mnd_err_evt_t'{
          valid: poison_entered | poison_dropped,
          kind: poison_entered ? ERR_POISON_ENTER : ERR_POISON_FULL,
          part: write_part_q[stage_entry_q],
          line: write_line_q[stage_entry_q],
          set: write_set_q[stage_entry_q],
          way: write_way_q[stage_entry_q]
      };
    end
  end

endmodule

// ============================================================================
// tb_mnd_mshr.sv : MSHR file and write-back with a behavioural pipeline
// ============================================================================

module tb_mnd_mshr;
  import mnd_pkg::*;
  import mnd_miss_tb_pkg::*;

  localparam int unsigned NUM_MSHRS = 8;
  localparam int unsigned WRITE_SLOTS = 4;
  localparam int unsigned NUM_PORTS = 4;
  localparam int unsigned SET_BITS = 2;
  localparam int unsigned NUM_SETS = 1 << SET_BITS;
  localparam int unsigned NUM_WAYS = 2;
  localparam int unsigned POOL_LINES = 16;
  localparam int unsigned INDEX_W = $clog2(NUM_MSHRS);
  localparam int unsigned WATCHDOG_CYCLES = 400000;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ==========================================================================
  // Design: MSHR file, write-back, memory crossbar and port
  // ==========================================================================
  mnd_mshr_if mshr ();
  mnd_darray_if darray ();
  mnd_inject_if inject ();
  mnd_rdata_if rdata ();
  mnd_mem_if slice_mem[1] ();
  mnd_mem_if port_mem[1] ();
  mnd_miss_wb_if #(.NUM_MSHRS(NUM_MSHRS)) miss_wb ();

  logic                                               line_poisoned;
  logic                                               poison_full;
  mnd_err_evt_t                                       mshr_err;
  mnd_err_evt_t                                       mshr_buffer_err;
  mnd_err_evt_t                                       writeback_err;
  mnd_err_evt_t                                       written_data_err;
  mnd_err_evt_t                                       poison_err;
  logic                                               walk_snapshot;
  logic                                               walk_pending;
  logic         [POISON_ENTRIES-1:0]                  poison_valid;
  logic         [POISON_ENTRIES-1:0][LINE_ADDR_W-1:0] poison_line;

  mnd_mshr_file #(
      .NUM_MSHRS(NUM_MSHRS),
      .NUM_PORTS(NUM_PORTS)
  ) dut_mshr (
      .clk          (clk),
      .rst_n        (rst_n),
      .mshr         (mshr),
      .darray       (darray),
      .inject       (inject),
      .rdata        (rdata),
      .line_poisoned(line_poisoned),
      .wb           (miss_wb),
      .err          (mshr_err),
      .buffer_err   (mshr_buffer_err)
  );

  mnd_writeback #(
      .NUM_MSHRS  (NUM_MSHRS),
      .SLICE_INDEX(0),
      .WRITE_SLOTS(WRITE_SLOTS)
  ) dut_writeback (
      .clk               (clk),
      .rst_n             (rst_n),
      .mem               (slice_mem[0]),
      .darray            (darray),
      .s4_line           (mshr.s4_line),
      .s4_poisoned       (line_poisoned),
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

  mnd_mem_xbar #(
      .NUM_SLICES   (1),
      .NUM_MEM_PORTS(1)
  ) dut_xbar (
      .clk      (clk),
      .rst_n    (rst_n),
      .slice_mem(slice_mem),
      .port_mem (port_mem)
  );

  mnd_miss_axi_memory u_memory (
      .clk  (clk),
      .rst_n(rst_n),
      .mem  (port_mem[0])
  );

  mnd_chk_mshr #(
      .NUM_MSHRS  (NUM_MSHRS),
      .WRITE_SLOTS(WRITE_SLOTS)
  ) u_chk_mshr (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cmd_valid            (mshr.cmd_valid),
      .cmd_kind             (mshr.cmd.cmd),
      .cmd_id               (mshr.cmd.id),
      .cmd_write            (mshr.cmd.req.write),
      .cmd_line             (mshr.cmd.line),
      .cmd_set              (mshr.cmd.set),
      .cmd_way              (mshr.cmd.way),
      .cmd_victim_dirty     (mshr.cmd.victim_dirty),
      .cmd_victim_line      (mshr.cmd.victim_line),
      .alloc_entry          (dut_mshr.alloc_entry),
      .entry_free           (dut_mshr.free),
      .entry_active         (dut_mshr.active),
      .entry_line           (dut_mshr.line_q),
      .miss_valid           (darray.miss_valid),
      .miss_ready           (darray.miss_ready),
      .miss_mshr            (darray.miss.mshr),
      .miss_set             (darray.miss.set),
      .miss_way             (darray.miss.way),
      .vread_valid          (darray.vread_valid),
      .vread_ready          (darray.vread_ready),
      .vread_mshr           (darray.vread.mshr),
      .vread_set            (darray.vread.set),
      .vread_way            (darray.vread.way),
      .victim_valid         (darray.victim_valid),
      .victim_mshr          (darray.victim.mshr),
      .victim_waiting       (dut_mshr.victim_read_q),
      .fill_done            (darray.fill_done),
      .fill_done_mshr       (darray.fill_done_mshr),
      .r_valid              (miss_wb.mem_r_valid),
      .r_id                 (miss_wb.mem_r.id),
      .r_last               (miss_wb.mem_r.last),
      .fixup_valid          (inject.valid),
      .fixup_ready          (inject.ready),
      .fixup_kind           (inject.op.fixup),
      .fixup_mshr           (inject.op.mshr),
      .xfer_valid           (miss_wb.xfer_valid),
      .xfer_ready           (miss_wb.xfer_ready),
      .xfer_entry           (miss_wb.xfer_entry),
      .xfer_line            (miss_wb.xfer_line),
      .ar_valid             (slice_mem[0].ar_valid),
      .ar_ready             (slice_mem[0].ar_ready),
      .ar_line              (slice_mem[0].ar.line),
      .ar_id                (slice_mem[0].ar.id),
      .aw_valid             (slice_mem[0].aw_valid),
      .aw_ready             (slice_mem[0].aw_ready),
      .aw_line              (slice_mem[0].aw.line),
      .aw_id                (slice_mem[0].aw.id),
      .aw_entry             (dut_writeback.aw_entry_q),
      .b_valid              (slice_mem[0].b_valid),
      .b_ready              (slice_mem[0].b_ready),
      .b_id                 (slice_mem[0].b.id),
      .buffer_modify_check  (dut_mshr.modify_check),
      .buffer_deliver_check (dut_mshr.deliver_check),
      .buffer_line_out      (dut_mshr.u_lineout.stage_valid_q),
      .deliver_uncorrectable(dut_mshr.deliver_uncorrectable),
      .deliver_resp         (dut_mshr.u_targets.stage_resp),
      .fill_spoiled         (dut_mshr.fill_spoiled_q),
      .xfer_uncorrectable   (miss_wb.xfer_uncorrectable),
      .written_uncorrectable(dut_writeback.write_uncorrectable_q),
      .buffer_err_valid     (mshr_buffer_err.valid),
      .walk_snapshot        (walk_snapshot),
      .walk_pending         (walk_pending),
      .write_owed           (dut_mshr.send_needed),
      .entry_leave          (dut_mshr.retire_event | dut_mshr.free_event),
      .write_recorded       (dut_writeback.write_recorded),
      .write_candidate      (dut_writeback.write_candidate),
      .write_issue          (dut_writeback.write_issue),
      .spare_kept           (1'b0),
      .cmd_prefetch         (mshr.cmd.prefetch),
      .pf_hold              (dut_mshr.pf_hold_q),
      .pf_mark              (dut_mshr.pf_mark_q),
      .entry_part           (dut_mshr.part_q),
      .entry_targets        (dut_mshr.target_count)
  );

  // ==========================================================================
  // Knobs
  // ==========================================================================
  int unsigned request_percent;
  int unsigned write_percent;
  int unsigned allocate_percent;
  int unsigned hot_lines;
  int unsigned miss_ready_percent;
  int unsigned array_delay_max;
  int unsigned inject_ready_percent;
  int unsigned rdata_ready_percent;
  bit          traffic_on;
  bit          retire_probe;

  // ==========================================================================
  // Reference state
  // ==========================================================================
  typedef struct {
    bit    valid;
    bit    dirty;
    bit    pending;
    line_t line;
  } way_t;

  typedef struct {
    bit          write;
    bit          full;
    line_t       line;
    logic [1:0]  beats;
    int unsigned port;
    int unsigned tag;
    line_data_t  data;
    line_be_t    be;
    bit          is_fixup;
    bit          replayed;
    mnd_inject_t fixup;
    // Directed operations: forced choices and the S4 answers they expect,
    // -1 where any answer is accepted
    bit          directed;
    int          force_alloc;
    int          force_way;
    int          expect_match;
    int          expect_merge_ok;
    int          expect_alloc_ok;
    int          expect_bypass;
    // Prefetch of the port's partition: the limits it expects in S4 and its
    // outcome (0 dropped, 1 filled, 2 present), -1 where any is accepted
    bit          prefetch;
    int          expect_free_ok;
    int          expect_slice_room;
    int          expect_part_room;
    int          expect_outcome;
  } op_t;

  typedef enum {
    HOLDER_FILL,
    HOLDER_BYPASS
  } holder_e;

  // Dirty victim of a whole-line write, read out by the array's replace
  // operation for the MSHR_WRITEBACK entry of the command in S5
  typedef struct {
    line_t      line;
    line_data_t data;
  } replace_victim_t;

  replace_victim_t       replace_victims         [         $];

  line_t                 pool                    [POOL_LINES];
  way_t                  tags                    [  NUM_SETS] [NUM_WAYS];
  line_data_t            array_data              [  NUM_SETS] [NUM_WAYS];
  line_data_t            reference               [    line_t];
  holder_e               holder                  [    line_t];

  // Victim owed per way: line and data the array will hand out
  bit                    victim_owed             [  NUM_SETS] [NUM_WAYS];
  line_t                 victim_line             [  NUM_SETS] [NUM_WAYS];

  // Reads waiting for data, by port and tag
  bit                    read_open               [ NUM_PORTS] [1<<ROB_W];
  line_data_t            read_value              [ NUM_PORTS] [1<<ROB_W];
  logic            [1:0] read_beats              [ NUM_PORTS] [1<<ROB_W];
  logic            [1:0] read_seen               [ NUM_PORTS] [1<<ROB_W];
  logic            [1:0] read_error              [ NUM_PORTS] [1<<ROB_W];
  int                    port_open_tag           [ NUM_PORTS];
  int unsigned           reads_open;

  op_t                   parked                  [         $];
  op_t                   replay                  [         $];
  op_t                   fixups                  [         $];
  op_t                   directed                [         $];
  int unsigned           answer_id               [    line_t];
  bit                    line_has_write          [    line_t];
  longint unsigned       alloc_cycle             [    line_t];
  line_t                 fresh_lines             [         $];
  bit                    s4_busy;
  op_t                   s4_op;

  // Counters proving the cases were reached
  int unsigned           count_alloc;
  int unsigned           count_replace;
  int unsigned           count_writeback;
  int unsigned           count_bypass_read;
  int unsigned           count_bypass_write;
  int unsigned           count_merge_read;
  int unsigned           count_merge_write;
  int unsigned           count_park_merge;
  int unsigned           count_park_alloc;
  int unsigned           count_wake;
  int unsigned           count_dirty_victim;
  int unsigned           count_fill_error;
  int unsigned           count_lost_write;
  int unsigned           count_hit;
  int unsigned           count_beats;
  int unsigned           count_answer_checks;
  int unsigned           count_retire_probes;
  int unsigned           count_error_writes;
  int unsigned           count_walk_error_writes;
  int unsigned           count_slot_waits;
  int unsigned           count_poison_waits;
  int unsigned           count_pf_alloc;
  int unsigned           count_pf_useful;
  int unsigned           count_pf_marked_fill;

  // Prefetch entries that no demand request merged into yet, by line, and
  // the partition of each prefetch
  bit                    pf_mark                 [    line_t];
  int unsigned           pf_part                 [    line_t];
  bit                    next_pf_useful;
  int unsigned           next_pf_part;
  bit                    pf_useful_owed;
  int unsigned           pf_useful_part;

  // Lines whose victims the array reads out uncorrectable, and lines whose
  // next read must fail because it waits for a poisoned write-back
  bit                    victim_spoiled          [    line_t];
  bit                    read_must_fail          [    line_t];

  // Byte enables written into each line's MSHR so far: a read merged after
  // them uses no fill data on a beat they cover whole
  line_be_t              line_write_be           [    line_t];
  function automatic line_data_t reference_value(line_t line);
    if (reference.exists(line)) begin
      return reference[line];
    end
    return initial_line(line);
  endfunction

  function automatic int unsigned set_of(line_t line);
    return int'(line[SET_BITS-1:0]);
  endfunction

  function automatic int find_way(line_t line);
    for (int way = 0; way < NUM_WAYS; way++) begin
      if (tags[set_of(line)][way].valid && tags[set_of(line)][way].line == line) begin
        return way;
      end
    end
    return -1;
  endfunction

  // An operation follows every older parked operation of its line. A woken
  // operation is older than everything still waiting in the replay list.
  function automatic bit line_parked(op_t op);
    foreach (parked[index]) begin
      if (parked[index].line == op.line) return 1'b1;
    end
    if (!op.replayed) begin
      foreach (replay[index]) begin
        if (replay[index].line == op.line) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // While an operation waits for a free MSHR, newer misses wait too
  function automatic bit alloc_waiter(op_t op);
    if (op.directed) return 1'b0;
    return !op.replayed && (parked.size() != 0 || replay.size() != 0);
  endfunction

  // ==========================================================================
  // Request source
  // ==========================================================================
  function automatic op_t new_request();
    op_t op;
    int unsigned index;
    index = (hot_lines != 0) ? $urandom_range(hot_lines - 1) : $urandom_range(POOL_LINES - 1);
    op.is_fixup = 1'b0;
    op.replayed = 1'b0;
    op.line = pool[index];
    op.write = ($urandom_range(99) < write_percent);
    op.port = $urandom_range(NUM_PORTS - 1);
    op.tag = 0;
    op.beats = 2'($urandom_range(3, 1));
    for (int word = 0; word < LINE_W / 32; word++) begin
      op.data[word*32+:32] = $urandom;
    end
    case ($urandom_range(
        3
    ))
      0: op.be = '1;
      1: op.be = {32'h0, 32'($urandom)};
      2: op.be = 64'(1) << $urandom_range(63);
      default: op.be = {32'($urandom), 32'($urandom)};
    endcase
    op.full = (op.be == '1);
    return op;
  endfunction

  function automatic int free_tag(int unsigned port);
    for (int step = 0; step < (1 << ROB_W); step++) begin
      int tag;
      tag = (port_open_tag[port] + step) % (1 << ROB_W);
      if (!read_open[port][tag]) begin
        port_open_tag[port] = (tag + 1) % (1 << ROB_W);
        return tag;
      end
    end
    return -1;
  endfunction

  // ==========================================================================
  // S4 decision and S5 command
  // ==========================================================================
  // The stand-in decides each operation in order when it leaves S4, updates
  // its tag model at once and presents the command in S5 the next cycle.
  mnd_mshr_cmd_t next_cmd;
  bit            next_cmd_valid;

  function automatic mnd_req_t request_fields(op_t op);
    mnd_req_t req;
    req = '0;
    req.line = op.line;
    req.write = op.write;
    req.beats = op.write ? 2'b11 : op.beats;
    req.full = op.full;
    req.port = PORT_W'(op.port);
    req.tag = ROB_W'(op.tag);
    req.stamp.part = PART_W'(op.port);
    return req;
  endfunction

  function automatic void open_read(op_t op, logic [1:0] error);
    read_open[op.port][op.tag]  = 1'b1;
    read_value[op.port][op.tag] = reference_value(op.line);
    read_beats[op.port][op.tag] = op.beats;
    read_seen[op.port][op.tag]  = 2'b00;
    read_error[op.port][op.tag] = error;
    reads_open++;
  endfunction

  function automatic bit read_fails(line_t line);
    return read_error_line(line) || read_must_fail.exists(line);
  endfunction

  function automatic op_t directed_op(line_t line, bit write);
    op_t op;
    op = new_request();
    op.line = line;
    op.write = write;
    op.beats = 2'b11;
    op.directed = 1'b1;
    op.force_alloc = -1;
    op.force_way = -1;
    op.expect_match = -1;
    op.expect_merge_ok = -1;
    op.expect_alloc_ok = -1;
    op.expect_bypass = -1;
    return op;
  endfunction

  // Answers that a directed operation expects in S4, with the S5 command of
  // the same cycle already counted
  function automatic void check_answers(op_t op, bit match, int unsigned match_id, bit merge_ok,
                                        bit alloc_ok, bit match_bypass);
    string where;
    where = $sformatf("S4 %s of line %h", op.write ? "write" : "read", op.line);
    if (op.expect_match >= 0 && match != op.expect_match[0]) begin
      check_fail($sformatf("%s: s4_match %b, expected %0d", where, match, op.expect_match));
    end
    if (op.expect_merge_ok >= 0 && match && merge_ok != op.expect_merge_ok[0]) begin
      check_fail($sformatf("%s: s4_merge_ok %b, expected %0d", where, merge_ok, op.expect_merge_ok
                 ));
    end
    if (op.expect_alloc_ok >= 0 && alloc_ok != op.expect_alloc_ok[0]) begin
      check_fail($sformatf("%s: s4_alloc_ok %b, expected %0d", where, alloc_ok, op.expect_alloc_ok
                 ));
    end
    if (op.expect_bypass >= 0 && match && match_bypass != op.expect_bypass[0]) begin
      check_fail($sformatf(
                 "%s: s4_match_bypass %b, expected %0d", where, match_bypass, op.expect_bypass));
    end
    if (op.expect_match == 1 && match && !answer_id.exists(op.line)) begin
      answer_id[op.line] = match_id;
    end
    count_answer_checks++;
  endfunction

  // A prefetch never parks. It is present when the line is in a way, in an
  // MSHR or behind a parked request, and otherwise dropped under the rules of
  // the lookup or allocated as a read miss without a target.
  function automatic bit decide_prefetch(op_t op, int way, bit match);
    int unsigned set;
    int          outcome;
    int          victim;
    string       where;
    set   = set_of(op.line);
    where = $sformatf("prefetch of line %h", op.line);
    if (op.expect_free_ok >= 0 && mshr.s4_pf_free_ok != op.expect_free_ok[0]) begin
      check_fail($sformatf("%s: s4_pf_free_ok %b", where, mshr.s4_pf_free_ok));
    end
    if (op.expect_slice_room >= 0 && mshr.s4_pf_slice_room != op.expect_slice_room[0]) begin
      check_fail($sformatf("%s: s4_pf_slice_room %b", where, mshr.s4_pf_slice_room));
    end
    if (op.expect_part_room >= 0 && mshr.s4_pf_part_room[op.port] != op.expect_part_room[0]) begin
      check_fail($sformatf("%s: s4_pf_part_room %b", where, mshr.s4_pf_part_room));
    end

    victim = -1;
    for (int index = NUM_WAYS - 1; index >= 0; index--) begin
      if (!tags[set][index].pending) victim = index;
    end
    for (int index = NUM_WAYS - 1; index >= 0; index--) begin
      if (!tags[set][index].valid) victim = index;
    end
    if (way >= 0 || match || line_parked(op)) outcome = 2;
    else if (victim < 0) outcome = 0;
    else if (!mshr.s4_pf_free_ok || parked.size() != 0) outcome = 0;
    else if (!mshr.s4_pf_slice_room || !mshr.s4_pf_part_room[op.port]) outcome = 0;
    else outcome = 1;
    if (op.expect_outcome >= 0 && outcome != op.expect_outcome) begin
      check_fail($sformatf("%s: outcome %0d, expected %0d", where, outcome, op.expect_outcome));
    end
    if (outcome != 1) return 1'b1;

    next_cmd_valid = 1'b1;
    next_cmd.cmd = MSHR_ALLOC_FILL;
    next_cmd.prefetch = 1'b1;
    next_cmd.way = WAY_W'(victim);
    next_cmd.victim_dirty = tags[set][victim].valid & tags[set][victim].dirty;
    next_cmd.victim_line = tags[set][victim].line;
    if (next_cmd.victim_dirty) begin
      victim_owed[set][victim] = 1'b1;
      victim_line[set][victim] = tags[set][victim].line;
      count_dirty_victim++;
    end
    tags[set][victim] = '{valid: 1'b1, dirty: 1'b0, pending: 1'b1, line: op.line};
    holder[op.line] = HOLDER_FILL;
    line_has_write[op.line] = 1'b0;
    line_write_be[op.line] = '0;
    alloc_cycle[op.line] = now;
    pf_mark[op.line] = 1'b1;
    pf_part[op.line] = op.port;
    count_pf_alloc++;
    next_cmd.line = op.line;
    next_cmd.set = SET_W'(set);
    next_cmd.req = request_fields(op);
    next_cmd.req.tag = '0;
    next_cmd.req.beats = 2'b11;
    next_cmd.wdata = '0;
    return 1'b1;
  endfunction

  // Returns 1 when the operation leaves S4, 0 when it parks
  function automatic bit decide(op_t op, bit match, int unsigned match_id, bit merge_ok,
                                bit alloc_ok);
    int unsigned set;
    int          way;
    set = set_of(op.line);
    next_cmd_valid = 1'b0;
    next_cmd = '0;

    // Fix-up from the MSHR file
    if (op.is_fixup) begin
      int unsigned fix_set;
      int unsigned fix_way;
      fix_set = int'(op.fixup.set);
      fix_way = int'(op.fixup.way);
      if (!tags[fix_set][fix_way].pending || tags[fix_set][fix_way].line != op.fixup.line) begin
        check_fail($sformatf(
                   "fix-up for line %h at set %0d way %0d, which is not pending",
                   op.fixup.line,
                   fix_set,
                   fix_way
                   ));
      end  // Bytes merged into a failed fill are written to memory, and the entry
      // keeps its line until that write has left
      if (op.fixup.fixup == FIXUP_FILL_ERROR && line_has_write.exists(
              op.fixup.line
          ) && line_has_write[op.fixup.line]) begin
        if (!last_aw_cycle.exists(
                op.fixup.line
            ) || last_aw_cycle[op.fixup.line] < alloc_cycle[op.fixup.line] ||
                last_aw_cycle[op.fixup.line] >= last_inject_cycle[op.fixup.line]) begin
          check_fail($sformatf(
                     "line %h: error fix-up before its merged-byte write left", op.fixup.line));
        end
        count_error_writes++;
      end
      line_has_write[op.fixup.line] = 1'b0;
      if (op.fixup.fixup == FIXUP_FILL_ERROR && victim_owed[fix_set][fix_way]) begin
        check_fail($sformatf(
                   "error fix-up of line %h while its victim is still in set %0d way %0d",
                   op.fixup.line,
                   fix_set,
                   fix_way
                   ));
      end
      if (retire_probe) begin
        op_t probe;
        probe = directed_op(op.fixup.line, 1'b0);
        probe.expect_match = 0;
        directed.push_front(probe);
        count_retire_probes++;
      end
      tags[fix_set][fix_way].pending = 1'b0;
      if (op.fixup.fixup == FIXUP_FILL_DONE) begin
        tags[fix_set][fix_way].valid = 1'b1;
        tags[fix_set][fix_way].dirty = op.fixup.dirty;
      end else begin
        tags[fix_set][fix_way].valid = 1'b0;
        tags[fix_set][fix_way].dirty = 1'b0;
      end
      next_cmd_valid = 1'b1;
      next_cmd.cmd = MSHR_RETIRE;
      next_cmd.id = op.fixup.mshr;
      return 1'b1;
    end

    way = find_way(op.line);

    if (op.prefetch) return decide_prefetch(op, way, match);

    // Hit in the stand-in array
    if (way >= 0 && !tags[set][way].pending) begin
      if (line_parked(op)) return 1'b0;
      count_hit++;
      if (op.write) begin
        reference[op.line]   = merge_line(reference_value(op.line), op.data, op.be);
        array_data[set][way] = merge_line(array_data[set][way], op.data, op.be);
        tags[set][way].dirty = 1'b1;
      end else if (array_data[set][way] != reference_value(op.line)) begin
        check_fail($sformatf("read hit on line %h: array holds a wrong line", op.line));
      end
      return 1'b1;
    end

    if (line_parked(op)) return 1'b0;

    if (match) begin
      if (!merge_ok) begin
        count_park_merge++;
        return 1'b0;
      end
      next_cmd_valid = 1'b1;
      next_cmd.cmd   = MSHR_MERGE;
      if (op.write) line_has_write[op.line] = 1'b1;
      if (op.write) line_write_be[op.line] = line_write_be[op.line] | op.be;
      next_cmd.id = MSHR_W'(match_id);
      if (pf_mark.exists(op.line) && pf_mark[op.line]) begin
        next_pf_useful = !op.write;
        next_pf_part   = pf_part[op.line];
        pf_mark[op.line] = 1'b0;
      end
      if (op.write) begin
        count_merge_write++;
      end else begin
        count_merge_read++;
        open_read(op, {2{read_fails(op.line)}} &
                  ~{&line_write_be[op.line][LINE_BE_W-1:LINE_BE_W/2],
                    &line_write_be[op.line][LINE_BE_W/2-1:0]});
      end
    end else begin
      bit allocate;
      int victim;
      if (!alloc_ok || alloc_waiter(op)) begin
        count_park_alloc++;
        return 1'b0;
      end
      victim   = -1;
      allocate = ($urandom_range(99) < allocate_percent);
      if (op.directed && op.force_alloc >= 0) allocate = (op.force_alloc != 0);
      if (allocate) begin
        int candidates[$];
        for (int index = 0; index < NUM_WAYS; index++) begin
          if (!tags[set][index].valid) candidates.push_back(index);
        end
        if (candidates.size() == 0) begin
          for (int index = 0; index < NUM_WAYS; index++) begin
            if (!tags[set][index].pending) candidates.push_back(index);
          end
        end
        if (candidates.size() != 0) begin
          victim = candidates[$urandom_range(candidates.size()-1)];
        end
        if (op.directed && op.force_way >= 0) begin
          if (tags[set][op.force_way].pending) begin
            check_fail($sformatf(
                       "directed miss of line %h: way %0d is pending", op.line, op.force_way));
          end
          victim = op.force_way;
        end
      end
      next_cmd_valid = 1'b1;
      if (victim >= 0 && op.write && op.full) begin
        // A whole-line write goes to the array as a replace. Only a dirty
        // victim takes an MSHR, for its write-back.
        bit victim_dirty;
        victim_dirty = tags[set][victim].valid & tags[set][victim].dirty;
        next_cmd_valid = victim_dirty;
        next_cmd.cmd = MSHR_WRITEBACK;
        next_cmd.way = WAY_W'(victim);
        next_cmd.victim_dirty = victim_dirty;
        next_cmd.victim_line = tags[set][victim].line;
        if (victim_dirty) begin
          replace_victims.push_back('{line: tags[set][victim].line, data: array_data[set][victim]});
          count_dirty_victim++;
          count_writeback++;
        end
        reference[op.line] = op.data;
        array_data[set][victim] = op.data;
        tags[set][victim] = '{valid: 1'b1, dirty: 1'b1, pending: 1'b0, line: op.line};
        count_replace++;
        next_cmd.line  = op.line;
        next_cmd.set   = SET_W'(set);
        next_cmd.req   = request_fields(op);
        next_cmd.wdata = '0;
        return 1'b1;
      end else if (victim >= 0) begin
        next_cmd.cmd = MSHR_ALLOC_FILL;
        next_cmd.way = WAY_W'(victim);
        next_cmd.victim_dirty = tags[set][victim].valid & tags[set][victim].dirty;
        next_cmd.victim_line = tags[set][victim].line;
        if (next_cmd.victim_dirty) begin
          victim_owed[set][victim] = 1'b1;
          victim_line[set][victim] = tags[set][victim].line;
          count_dirty_victim++;
        end
        tags[set][victim] = '{valid: 1'b1, dirty: 1'b0, pending: 1'b1, line: op.line};
        holder[op.line]   = HOLDER_FILL;
        count_alloc++;
        line_has_write[op.line] = op.write;
        line_write_be[op.line] = op.write ? op.be : '0;
        alloc_cycle[op.line] = now;
        if (!op.write) open_read(op, {2{read_fails(op.line)}});
      end else begin
        next_cmd.cmd = op.write ? MSHR_BYPASS_WRITE : MSHR_BYPASS_READ;
        holder[op.line] = HOLDER_BYPASS;
        line_write_be[op.line] = '0;
        if (op.write) begin
          count_bypass_write++;
        end else begin
          count_bypass_read++;
          open_read(op, {2{read_fails(op.line)}});
        end
      end
    end

    if (op.write) begin
      reference[op.line] = merge_line(reference_value(op.line), op.data, op.be);
    end
    next_cmd.line  = op.line;
    next_cmd.set   = SET_W'(set);
    next_cmd.req   = request_fields(op);
    next_cmd.wdata = op.write ? mnd_wdata_t'{data: op.data, be: op.be} : '0;
    return 1'b1;
  endfunction

  // ==========================================================================
  // Pipeline stand-in
  // ==========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      mshr.s4_valid  <= 1'b0;
      mshr.s4_line   <= '0;
      mshr.s4_write  <= 1'b0;
      mshr.s4_full   <= 1'b0;
      mshr.cmd_valid <= 1'b0;
      mshr.cmd       <= '0;
      s4_busy = 1'b0;
      pf_useful_owed = 1'b0;
    end else begin
      bit  left;
      op_t op;

      // The S5 command of this cycle reports a useful prefetch exactly when
      // it is the first demand read merged into the prefetch's entry
      if (mshr.cmd_pf_useful !== pf_useful_owed ||
          (pf_useful_owed && mshr.cmd_pf_part != PART_W'(pf_useful_part))) begin
        check_fail($sformatf("useful merge %b part %0d, expected %b part %0d", mshr.cmd_pf_useful,
                             mshr.cmd_pf_part, pf_useful_owed, pf_useful_part));
      end
      if (pf_useful_owed) count_pf_useful++;

      // Decide the operation that sat in S4 this cycle
      next_cmd_valid = 1'b0;
      next_cmd = '0;
      next_pf_useful = 1'b0;
      next_pf_part = 0;
      if (s4_busy) begin
        if (s4_op.directed) begin
          check_answers(s4_op, mshr.s4_match, int'(mshr.s4_match_id), mshr.s4_merge_ok,
                        mshr.s4_alloc_ok, mshr.s4_match_bypass);
        end
        left = decide(s4_op, mshr.s4_match, int'(mshr.s4_match_id), mshr.s4_merge_ok,
                      mshr.s4_alloc_ok);
        if (!left) begin
          // The expected answers hold for the first pass through S4 only
          s4_op.expect_match    = -1;
          s4_op.expect_merge_ok = -1;
          s4_op.expect_alloc_ok = -1;
          s4_op.expect_bypass   = -1;
          parked.push_back(s4_op);
        end
      end
      mshr.cmd_valid <= next_cmd_valid;
      mshr.cmd       <= next_cmd;
      pf_useful_owed = next_pf_useful;
      pf_useful_part = next_pf_part;

      // Wake: parked operations go again, oldest first
      if (mshr.wake) begin
        count_wake++;
        while (parked.size() != 0) begin
          op = parked.pop_front();
          op.replayed = 1'b1;
          replay.push_back(op);
        end
      end

      // Next operation into S4: fix-ups, then replays, then new requests
      s4_busy = 1'b0;
      if (fixups.size() != 0) begin
        s4_op   = fixups.pop_front();
        s4_busy = 1'b1;
      end else if (directed.size() != 0) begin
        op = directed.pop_front();
        op.full = op.write && (op.be == '1);
        if (!op.write) op.tag = free_tag(op.port);
        s4_op   = op;
        s4_busy = 1'b1;
      end else if (replay.size() != 0) begin
        s4_op   = replay.pop_front();
        s4_busy = 1'b1;
      end else if (traffic_on && $urandom_range(99) < request_percent) begin
        op = new_request();
        if (!op.write) begin
          int tag;
          tag = free_tag(op.port);
          if (tag >= 0) begin
            op.tag  = tag;
            s4_op   = op;
            s4_busy = 1'b1;
          end
        end else begin
          s4_op   = op;
          s4_busy = 1'b1;
        end
      end
      mshr.s4_valid <= s4_busy;
      mshr.s4_line  <= s4_op.is_fixup ? s4_op.fixup.line : s4_op.line;
      mshr.s4_write <= s4_op.write & ~s4_op.is_fixup;
      mshr.s4_full  <= s4_op.full & ~s4_op.is_fixup;
    end
  end

  // Fix-ups are taken with random backpressure
  always @(posedge clk) begin
    if (!rst_n) begin
      inject.ready <= 1'b0;
      fixups.delete();
    end else begin
      if (inject.valid && inject.ready) begin
        op_t op;
        op = '{default: '0};
        op.is_fixup = 1'b1;
        op.fixup = inject.op;
        if (inject.op.op != OP_FIXUP) begin
          check_fail("injected operation is not a fix-up");
        end
        if (inject.op.fixup == FIXUP_FILL_ERROR) count_fill_error++;
        // Only the fill-done fix-up of an entry no demand merged into marks
        // its way prefetched
        begin
          bit marked;
          marked = pf_mark.exists(inject.op.line) && pf_mark[inject.op.line] &&
              inject.op.fixup == FIXUP_FILL_DONE;
          if (inject.op.prefetched != marked) begin
            check_fail($sformatf("fix-up of line %h: prefetched %b, expected %b", inject.op.line,
                                 inject.op.prefetched, marked));
          end
          if (marked) count_pf_marked_fill++;
          pf_mark[inject.op.line] = 1'b0;
        end
        fixups.push_back(op);
      end
      inject.ready <= ($urandom_range(99) < inject_ready_percent);
    end
  end

  // ==========================================================================
  // Data array stand-in
  // ==========================================================================
  typedef struct {
    longint unsigned   due;
    bit                fill;
    logic [MSHR_W-1:0] mshr;
    line_data_t        data;
    bit                uncorrectable;
  } array_event_t;

  array_event_t    array_events[$];
  longint unsigned now;

  always @(posedge clk) begin
    if (!rst_n) begin
      darray.miss_ready     <= 1'b0;
      darray.vread_ready    <= 1'b0;
      darray.fill_done      <= 1'b0;
      darray.victim_valid   <= 1'b0;
      darray.fill_done_mshr <= '0;
      darray.victim         <= '0;
      array_events.delete();
      replace_victims.delete();
      now = 0;
    end else begin
      now++;
      if (darray.miss_valid && darray.miss_ready) begin
        array_event_t event_entry;
        int unsigned  set;
        int unsigned  way;
        set = int'(darray.miss.set);
        way = int'(darray.miss.way);
        event_entry.due = now + $urandom_range(array_delay_max);
        event_entry.fill = 1'b1;
        event_entry.uncorrectable = 1'b0;
        event_entry.mshr = darray.miss.mshr;
        if (!tags[set][way].pending) begin
          check_fail($sformatf("fill write to set %0d way %0d, which is not pending", set, way));
        end
        if (victim_owed[set][way]) begin
          check_fail($sformatf(
                     "fill write to set %0d way %0d before its victim was read", set, way));
        end
        if (darray.miss.data != reference_value(tags[set][way].line)) begin
          check_fail($sformatf(
                     "fill of line %h carries wrong data %h expected %h mem %h",
                     tags[set][way].line,
                     darray.miss.data,
                     reference_value(
                         tags[set][way].line
                     ),
                     dram_read(
                         tags[set][way].line
                     )
                     ));
        end
        array_data[set][way] = darray.miss.data;
        array_events.push_back(event_entry);
      end

      if (darray.vread_valid && darray.vread_ready) begin
        array_event_t event_entry;
        int unsigned  set;
        int unsigned  way;
        set = int'(darray.vread.set);
        way = int'(darray.vread.way);
        event_entry.due = now + $urandom_range(array_delay_max);
        event_entry.fill = 1'b0;
        event_entry.mshr = darray.vread.mshr;
        if (!victim_owed[set][way]) begin
          check_fail($sformatf("victim read of set %0d way %0d, which owes none", set, way));
        end
        victim_owed[set][way] = 1'b0;
        event_entry.data = array_data[set][way];
        event_entry.uncorrectable = victim_spoiled.exists(victim_line[set][way]);
        array_events.push_back(event_entry);
      end

      // The replace operation of a whole-line write reads the dirty victim
      // out for the MSHR_WRITEBACK entry allocated by the same S5 command
      if (mshr.cmd_valid && mshr.cmd.cmd == MSHR_WRITEBACK) begin
        array_event_t    event_entry;
        replace_victim_t replaced;
        if (replace_victims.size() == 0) begin
          check_fail("MSHR_WRITEBACK without a replaced victim");
        end else begin
          replaced = replace_victims.pop_front();
          event_entry.due = now + $urandom_range(array_delay_max);
          event_entry.fill = 1'b0;
          event_entry.mshr = MSHR_W'(dut_mshr.alloc_entry);
          event_entry.data = replaced.data;
          event_entry.uncorrectable = victim_spoiled.exists(replaced.line);
          array_events.push_back(event_entry);
        end
      end

      // Completions leave in order, one of each kind per cycle
      darray.fill_done    <= 1'b0;
      darray.victim_valid <= 1'b0;
      begin
        bit fill_sent;
        bit victim_sent;
        fill_sent   = 1'b0;
        victim_sent = 1'b0;
        for (int index = 0; index < array_events.size(); index++) begin
          if (array_events[index].due <= now) begin
            if (array_events[index].fill && !fill_sent) begin
              darray.fill_done      <= 1'b1;
              darray.fill_done_mshr <= array_events[index].mshr;
              fill_sent = 1'b1;
              array_events.delete(index);
              index--;
            end else if (!array_events[index].fill && !victim_sent) begin
              darray.victim_valid <= 1'b1;
              darray.victim <= mnd_victim_t'{
                  mshr: array_events[index].mshr,
                  data: array_events[index].data,
                  corrected: 1'b0,
                  uncorrectable: array_events[index].uncorrectable
              };
              victim_sent = 1'b1;
              array_events.delete(index);
              index--;
            end
          end
        end
      end
      darray.miss_ready  <= ($urandom_range(99) < miss_ready_percent);
      darray.vread_ready <= ($urandom_range(99) < miss_ready_percent);
    end
  end

  // ==========================================================================
  // Read data checks
  // ==========================================================================
  int port_line_tag[NUM_PORTS];

  always @(posedge clk) begin
    if (!rst_n) begin
      rdata.ready <= 1'b0;
      for (int port = 0; port < NUM_PORTS; port++) port_line_tag[port] = -1;
    end else begin
      if (rdata.valid && rdata.ready) begin
        int unsigned port;
        int unsigned tag;
        int unsigned beat;
        bit          last_expected;
        port = int'(rdata.beat.port);
        tag  = int'(rdata.beat.tag);
        beat = int'(rdata.beat.beat);
        count_beats++;
        if (port_line_tag[port] >= 0 && port_line_tag[port] != int'(tag)) begin
          check_fail(
              $sformatf(
              "port %0d: beat of tag %0d inside the line of tag %0d", port, tag, port_line_tag[port]
              ));
        end
        if (!read_open[port][tag]) begin
          check_fail($sformatf("port %0d tag %0d: data for no open read", port, tag));
        end else begin
          if (!read_beats[port][tag][beat] || read_seen[port][tag][beat] ||
              (beat == 1 && read_beats[port][tag][0] && !read_seen[port][tag][0])) begin
            check_fail($sformatf("port %0d tag %0d: beat %0d out of order", port, tag, beat));
          end
          read_seen[port][tag][beat] = 1'b1;
          last_expected = (read_seen[port][tag] == read_beats[port][tag]);
          if (rdata.beat.last != last_expected) begin
            check_fail($sformatf("port %0d tag %0d: last %b", port, tag, rdata.beat.last));
          end
          if (read_error[port][tag][beat]) begin
            if (rdata.beat.resp != RESP_SLVERR) begin
              check_fail(
                  $sformatf(
                  "port %0d tag %0d: response %0d, expected SLVERR", port, tag, rdata.beat.resp));
            end
          end else begin
            if (rdata.beat.resp != RESP_OKAY) begin
              check_fail($sformatf("port %0d tag %0d: response %0d", port, tag, rdata.beat.resp));
            end
            if (rdata.beat.data != read_value[port][tag][beat*DATA_W+:DATA_W]) begin
              check_fail($sformatf("port %0d tag %0d beat %0d: data mismatch", port, tag, beat));
            end
          end
          if (last_expected) begin
            read_open[port][tag] = 1'b0;
            reads_open--;
          end
        end
        port_line_tag[port] = rdata.beat.last ? -1 : int'(tag);
      end
      rdata.ready <= ($urandom_range(99) < rdata_ready_percent);
    end
  end

  // Lost merged bytes are reported with the write that carries them
  always @(posedge clk) begin
    if (rst_n && miss_wb.xfer_valid && miss_wb.xfer_ready && miss_wb.xfer_lost) begin
      count_lost_write++;
    end
  end

  // ==========================================================================
  // Memory and fix-up events of the directed cases
  // ==========================================================================
  // First event of each kind per line since the log was cleared, in cycles
  longint unsigned ar_cycle         [   line_t];
  int unsigned     ar_id            [   line_t];
  longint unsigned aw_cycle         [   line_t];
  int unsigned     aw_id            [   line_t];
  longint unsigned b_cycle          [   line_t];
  longint unsigned fixup_cycle      [   line_t];
  mnd_fixup_e      fixup_kind       [   line_t];
  line_t           write_line_of    [1<<MSHR_W];
  longint unsigned fill_first_cycle;
  longint unsigned fill_last_cycle;
  int unsigned     ar_count         [   line_t];
  longint unsigned last_b_cycle     [   line_t];
  longint unsigned last_aw_cycle    [   line_t];
  longint unsigned aw_history       [   line_t] [$];
  longint unsigned b_history        [   line_t] [$];
  longint unsigned last_inject_cycle[   line_t];
  always @(posedge clk) begin
    if (rst_n) begin
      if (slice_mem[0].ar_valid && slice_mem[0].ar_ready && !ar_cycle.exists(
              slice_mem[0].ar.line
          )) begin
        ar_cycle[slice_mem[0].ar.line] = now;
        ar_id[slice_mem[0].ar.line]    = slice_mem[0].ar.id;
      end
      if (slice_mem[0].ar_valid && slice_mem[0].ar_ready) begin
        ar_count[slice_mem[0].ar.line] = ar_count.exists(slice_mem[0].ar.line) ?
            ar_count[slice_mem[0].ar.line] + 1 : 1;
      end
      if (slice_mem[0].aw_valid && slice_mem[0].aw_ready) begin
        write_line_of[slice_mem[0].aw.id]   = slice_mem[0].aw.line;
        last_aw_cycle[slice_mem[0].aw.line] = now;
        aw_history[slice_mem[0].aw.line].push_back(now);
        if (!aw_cycle.exists(slice_mem[0].aw.line)) begin
          aw_cycle[slice_mem[0].aw.line] = now;
          aw_id[slice_mem[0].aw.line]    = slice_mem[0].aw.id;
        end
      end
      if (slice_mem[0].b_valid && slice_mem[0].b_ready) begin
        last_b_cycle[write_line_of[slice_mem[0].b.id]] = now;
        b_history[write_line_of[slice_mem[0].b.id]].push_back(now);
        if (!b_cycle.exists(write_line_of[slice_mem[0].b.id])) begin
          b_cycle[write_line_of[slice_mem[0].b.id]] = now;
        end
      end
      if (inject.valid && inject.ready) begin
        last_inject_cycle[inject.op.line] = now;
        if (!fixup_cycle.exists(inject.op.line)) begin
          fixup_cycle[inject.op.line] = now;
          fixup_kind[inject.op.line]  = inject.op.fixup;
        end
      end
      if (miss_wb.mem_r_valid && !miss_wb.mem_r.last) begin
        fill_first_cycle = now;
      end
      if (miss_wb.mem_r_valid && miss_wb.mem_r.last) begin
        fill_last_cycle = now;
      end
    end
  end

  function automatic void clear_log();
    ar_cycle.delete();
    ar_id.delete();
    ar_count.delete();
    aw_cycle.delete();
    aw_id.delete();
    b_cycle.delete();
    fixup_cycle.delete();
    fixup_kind.delete();
    answer_id.delete();
    aw_history.delete();
    b_history.delete();
  endfunction

  // Lines of the directed cases lie outside the random pool
  int unsigned fresh_count = 0;

  function automatic line_t fresh_line(int unsigned set, logic [3:0] nibble);
    line_t line;
    fresh_count++;
    line = {22'(32'h2A000 + fresh_count), nibble, 4'h0, 2'b00, 2'(set)};
    fresh_lines.push_back(line);
    return line;
  endfunction

  function automatic line_be_t partial_be();
    return {32'($urandom), 32'($urandom)} & ~64'(1) | 64'(1 << $urandom_range(7));
  endfunction

  // ==========================================================================
  // Directed cases
  // ==========================================================================
  // S4 answers in the cycle in which S5 presents a command for the same line
  // or takes the last free entry. Memory holds every response back, so the
  // entries stay as the sequence leaves them until it is released.
  task automatic same_cycle_case();
    line_t line[11];
    op_t   op;
    for (int index = 0; index < 11; index++) line[index] = fresh_line(index % NUM_SETS, 4'h3);
    clear_log();
    u_memory.response_percent = 0;

    // 0: read miss, then a read of the line while S5 allocates it
    op = directed_op(line[0], 1'b0);
    op.force_alloc = 1;
    op.expect_match = 0;
    op.expect_alloc_ok = 1;
    directed.push_back(op);
    op = directed_op(line[0], 1'b0);
    op.expect_match = 1;
    op.expect_merge_ok = 1;
    op.expect_bypass = 0;
    directed.push_back(op);

    // 1: write miss, write merge, read merge, then a write refused after
    // the read that followed a merged write
    op = directed_op(line[1], 1'b1);
    op.be = partial_be();
    op.force_alloc = 1;
    op.expect_match = 0;
    directed.push_back(op);
    op = directed_op(line[1], 1'b1);
    op.be = partial_be();
    op.expect_match = 1;
    op.expect_merge_ok = 1;
    directed.push_back(op);
    op = directed_op(line[1], 1'b0);
    op.expect_match = 1;
    op.expect_merge_ok = 1;
    directed.push_back(op);
    op = directed_op(line[1], 1'b1);
    op.be = partial_be();
    op.expect_match = 1;
    op.expect_merge_ok = 0;
    directed.push_back(op);

    // 2: bypass write takes nothing, and its entry frees once the write
    // has left
    op = directed_op(line[2], 1'b1);
    op.be = partial_be();
    op.force_alloc = 0;
    op.expect_match = 0;
    directed.push_back(op);
    op = directed_op(line[2], 1'b0);
    op.expect_match = 1;
    op.expect_merge_ok = 0;
    op.expect_bypass = 1;
    directed.push_back(op);

    // 3: bypass read takes reads only
    op = directed_op(line[3], 1'b0);
    op.force_alloc = 0;
    op.expect_match = 0;
    directed.push_back(op);
    op = directed_op(line[3], 1'b0);
    op.expect_match = 1;
    op.expect_merge_ok = 1;
    op.expect_bypass = 1;
    directed.push_back(op);
    op = directed_op(line[3], 1'b1);
    op.be = partial_be();
    op.expect_match = 1;
    op.expect_merge_ok = 0;
    op.expect_bypass = 1;
    directed.push_back(op);

    // 4: four reads fill the target list, the fifth is refused while the
    // fourth is in S5
    op = directed_op(line[4], 1'b0);
    op.force_alloc = 1;
    directed.push_back(op);
    for (int index = 0; index < 4; index++) begin
      op = directed_op(line[4], 1'b0);
      op.expect_match = 1;
      op.expect_merge_ok = (index < 3);
      directed.push_back(op);
    end

    // 5: four more allocations take every entry; the last is in S5 when the
    // next miss asks
    for (int index = 5; index < 9; index++) begin
      op = directed_op(line[index], 1'b0);
      op.force_alloc = 1;
      op.expect_match = 0;
      op.expect_alloc_ok = 1;
      directed.push_back(op);
    end
    for (int index = 9; index < 11; index++) begin
      op = directed_op(line[index], 1'b0);
      op.expect_match = 0;
      op.expect_alloc_ok = 0;
      directed.push_back(op);
    end

    wait (directed.size() == 0);
    wait_cycles(40);
    if ((&dut_mshr.free) || ar_cycle.size() == 0) begin
      check_fail("same-cycle case: entries not held while memory waits");
    end
    u_memory.response_percent = 100;
    wait_quiet();

    // The entry named in S4 is the one whose read ID carries the line. A
    // write ID names a write slot, not an entry, and a read behind a write
    // takes a new entry.
    foreach (answer_id[line_key]) begin
      if (!ar_id.exists(
              line_key
          ) ? !aw_id.exists(
              line_key
          ) : (!aw_cycle.exists(
              line_key
          ) || aw_cycle[line_key] > ar_cycle[line_key]) &&
              ar_id[line_key] != answer_id[line_key]) begin
        check_fail(
            $sformatf(
            "line %h: S4 named MSHR %0d, memory saw another ID", line_key, answer_id[line_key]));
      end
    end
    if (answer_id.size() < 4) begin
      check_fail("same-cycle case: too few matches recorded");
    end
  endtask

  // A read or write meets its MSHR in each cycle around the one in which the  // entry closes, shortly after its fill beats. Each operation either merges and
  // is served from the fill, or waits and is served after the retire. Lines
  // of kinds 2 and 3 fail their fill, so a late merged write must still reach
  // memory, and the entry must keep its line until that write's response.
  // Kind 2 also merges a write early, so bytes are already waiting.
  task automatic close_case();
    int unsigned merges_before;
    int unsigned others_before;
    merges_before = count_merge_read + count_merge_write;
    others_before = count_park_merge + count_hit;
    u_memory.min_latency = 20;
    u_memory.max_latency = 20;
    miss_ready_percent = 100;
    array_delay_max = 0;
    read_errors_on = 1'b1;
    retire_probe = 1'b1;
    for (int offset = 0; offset < 10; offset++) begin
      for (int kind = 0; kind < 4; kind++) begin
        line_t line;
        op_t   op;
        clear_log();
        line = fresh_line(offset % NUM_SETS, (kind >= 2) ? 4'hA : 4'h3);
        op = directed_op(line, 1'b0);
        op.force_alloc = 1;
        directed.push_back(op);
        if (kind == 2) begin
          op = directed_op(line, 1'b1);
          op.be = partial_be();
          directed.push_back(op);
        end
        fill_first_cycle = 0;
        wait (fill_first_cycle != 0);
        wait_cycles(offset);
        op = directed_op(line, kind != 0);
        op.be = partial_be();
        directed.push_back(op);
        wait_quiet();
      end
    end
    retire_probe   = 1'b0;
    read_errors_on = 1'b0;
    if (count_merge_read + count_merge_write == merges_before ||
        count_park_merge + count_hit == others_before) begin
      check_fail("close case: the sweep did not straddle the closing cycle");
    end
  endtask

  // A bypass read's fill fails while its merged reads cannot leave, because
  // the read data port is held. A read decided some cycles after the last
  // beat must not merge. It parks, and once the entry frees it is served by
  // a memory read of its own, which memory answers OKAY by then.
  task automatic bypass_close_case();
    int unsigned delays[4] = '{0, 1, 4, 30};
    u_memory.min_latency = 20;
    u_memory.max_latency = 20;
    foreach (delays[index]) begin
      line_t       line;
      op_t         op;
      int unsigned parks_before;
      int unsigned reads;
      clear_log();
      read_errors_on = 1'b1;
      rdata_ready_percent = 0;
      line = fresh_line(index % NUM_SETS, 4'hA);

      // Bypass read and two merged reads, all answered with the error
      op = directed_op(line, 1'b0);
      op.force_alloc = 0;
      op.expect_match = 0;
      directed.push_back(op);
      for (int read = 0; read < 2; read++) begin
        op = directed_op(line, 1'b0);
        op.expect_match = 1;
        op.expect_merge_ok = 1;
        op.expect_bypass = 1;
        directed.push_back(op);
      end
      fill_last_cycle = 0;
      wait (fill_last_cycle != 0);

      // Late read, which the next fill of the line answers OKAY
      read_errors_on = 1'b0;
      wait_cycles(delays[index]);
      parks_before = count_park_merge;
      op = directed_op(line, 1'b0);
      op.force_alloc = 0;
      op.expect_match = 1;
      op.expect_merge_ok = 0;
      op.expect_bypass = 1;
      directed.push_back(op);
      wait (directed.size() == 0);
      wait_cycles(40);
      rdata_ready_percent = 80;
      wait_quiet();

      if (count_park_merge == parks_before) begin
        check_fail($sformatf("line %h: read after the bypass fill's last beat did not park", line));
      end
      reads = ar_count.exists(line) ? ar_count[line] : 0;
      if (reads != 2) begin
        check_fail($sformatf("line %h: %0d memory reads, expected 2", line, reads));
      end
    end
    u_memory.min_latency = 5;
    u_memory.max_latency = 60;
  endtask

  // Beat of a read at the MSHR file
  function automatic bit r_beat(int unsigned id, bit last);
    return miss_wb.mem_r_valid && miss_wb.mem_r.id == MSHR_W'(id) && miss_wb.mem_r.last == last;
  endfunction

  // Fill beat 0 of a line arrives and beat 1 is held at memory, while the
  // beats of another entry's read pass in between. Every read of the line in
  // S4 before beat 1 merges and is served from the fill, and so is a write
  // into an allocating entry, so the line is read from memory once. Round 0
  // meets beat 0 and both beats of the other read, round 1 follows the other
  // read's last beat and waits up to the cycle before beat 1, and round 2
  // merges writes and then a read.
  task automatic between_beats_case();
    u_memory.min_latency = 5;
    u_memory.max_latency = 5;
    u_memory.response_percent = 100;
    for (int kind = 0; kind < 2; kind++) begin
      for (int round = 0; round < 3 - kind; round++) begin
        line_t           line;
        line_t           other;
        op_t             op;
        longint unsigned opened;
        longint unsigned first;
        longint unsigned delay;
        longint unsigned last_cycle;
        longint unsigned other_first;
        longint unsigned other_last;
        longint unsigned line_last;
        longint unsigned plan_cycle    [$];
        bit              plan_write    [$];
        int unsigned     plan_reads;
        int unsigned     plan_next;
        int unsigned     reads_before;
        int unsigned     writes_before;
        int unsigned     parks_before;
        int unsigned     beats_before;
        int unsigned     reads;

        clear_log();
        line = fresh_line(round % NUM_SETS, 4'h4);
        other = fresh_line((round + 2) % NUM_SETS, 4'h4);
        read_beat_limit[line] = 0;
        read_beat_limit[other] = 0;
        reads_before = count_merge_read;
        writes_before = count_merge_write;
        parks_before = count_park_merge;
        beats_before = count_beats;

        // Miss of the line, allocating or bypass, and the other read
        op = directed_op(line, 1'b0);
        op.force_alloc = (kind == 0);
        op.expect_match = 0;
        op.expect_alloc_ok = 1;
        directed.push_back(op);
        op = directed_op(other, 1'b0);
        op.force_alloc = 1;
        op.expect_match = 0;
        directed.push_back(op);
        wait (ar_cycle.exists(line) && ar_cycle.exists(other));
        wait_cycles(20);

        // Beat 0 alone, which also measures the path from memory
        @(negedge clk);
        opened = now;
        read_beat_limit[line] = 1;
        do @(negedge clk); while (!r_beat(ar_id[line], 1'b0));
        first = now;
        delay = first - opened;
        if (delay < 2) begin
          check_fail($sformatf("between-beats case: memory path of %0d cycles", delay));
        end

        // S4 cycles of the requests, and the cycle beat 1 arrives
        plan_cycle.delete();
        plan_write.delete();
        case (round)
          0: begin
            plan_cycle = '{first + 1, first + delay, first + delay + 1};
            plan_write = '{0, 0, 0};
            last_cycle = first + delay + 8;
          end
          1: begin
            plan_cycle = '{first + delay + 2, first + delay + 9, first + delay + 23};
            plan_write = '{0, 0, 0};
            last_cycle = first + delay + 24;
          end
          default: begin
            plan_cycle = '{first + 1, first + delay, first + delay + 1, first + delay + 2};
            plan_write = '{1, 1, 1, 0};
            last_cycle = first + delay + 8;
          end
        endcase
        plan_reads = 0;
        foreach (plan_write[index]) plan_reads += !plan_write[index];

        // Fix-ups are held off, so nothing else takes S4 in the window
        inject_ready_percent = 0;
        read_beat_limit.delete(other);
        other_first = 0;
        other_last  = 0;
        line_last   = 0;
        plan_next   = 0;
        while (now < last_cycle) begin
          if (r_beat(ar_id[other], 1'b0)) other_first = now;
          if (r_beat(ar_id[other], 1'b1)) other_last = now;
          if (r_beat(ar_id[line], 1'b1)) line_last = now;
          foreach (plan_cycle[index]) begin
            if (plan_cycle[index] == now && !(mshr.s4_valid && mshr.s4_line == line)) begin
              check_fail($sformatf(
                         "between-beats case: request %0d of line %h not in S4", index, line));
            end
          end
          if (plan_next < plan_cycle.size() && plan_cycle[plan_next] == now + 1) begin
            op = directed_op(line, plan_write[plan_next]);
            op.be = partial_be();
            op.expect_match = 1;
            op.expect_merge_ok = 1;
            op.expect_bypass = kind;
            directed.push_back(op);
            plan_next++;
          end
          if (now + delay == last_cycle) read_beat_limit.delete(line);
          @(negedge clk);
        end
        if (r_beat(ar_id[line], 1'b1)) line_last = now;
        inject_ready_percent = 70;
        wait_quiet();

        if (plan_next != plan_cycle.size() || other_first != first + delay ||
            other_last != first + delay + 1 || line_last != last_cycle) begin
          check_fail($sformatf("between-beats case: line %h beats off the plan", line));
        end
        if (count_merge_read - reads_before != plan_reads ||
            count_merge_write - writes_before != plan_cycle.size() - plan_reads ||
            count_park_merge != parks_before) begin
          check_fail($sformatf(
                     "line %h: %0d reads and %0d writes merged between the fill beats, %0d parked",
                     line,
                     count_merge_read - reads_before,
                     count_merge_write - writes_before,
                     count_park_merge - parks_before
                     ));
        end

        // Two beats each for the miss, the other read and every merged read
        if (count_beats - beats_before != 2 * (plan_reads + 2)) begin
          check_fail($sformatf(
                     "line %h: %0d read beats delivered, expected %0d",
                     line,
                     count_beats - beats_before,
                     2 * (plan_reads + 2)
                     ));
        end
        reads = ar_count.exists(line) ? ar_count[line] : 0;
        if (reads != 1) begin
          check_fail($sformatf("line %h: %0d memory reads, expected 1", line, reads));
        end
      end
    end
    u_memory.min_latency = 5;
    u_memory.max_latency = 60;
  endtask

  // A fill fails while the dirty victim of its way is still in the array.
  // The error fix-up waits for the victim, the merged bytes go to memory
  // once the victim's write-back has left the entry's victim-buffer entry,
  // and the entry keeps its line until that write has left too. Without a
  // merged write only the victim is waited for.
  task automatic fill_error_victim_case(bit merge);
    line_t victim;
    line_t line;
    op_t   op;
    victim = fresh_line(1, 4'h3);
    line   = fresh_line(1, 4'hA);
    clear_log();

    op = directed_op(victim, 1'b1);
    op.be = '1;
    op.full = 1'b1;
    op.force_alloc = 1;
    op.force_way = 0;
    directed.push_back(op);
    wait_quiet();

    miss_ready_percent = 0;
    read_errors_on = 1'b1;
    op = directed_op(line, 1'b0);
    op.force_alloc = 1;
    op.force_way = 0;
    directed.push_back(op);
    if (merge) begin
      op = directed_op(line, 1'b1);
      op.be = partial_be();
      directed.push_back(op);
    end
    wait (ar_cycle.exists(line));
    wait_cycles(80);
    op = directed_op(line, 1'b0);
    op.expect_match = 1;
    op.expect_merge_ok = 0;
    directed.push_back(op);
    wait_cycles(200);
    if (fixup_cycle.exists(line)) begin
      check_fail("error fix-up injected while the victim was still in the array");
    end
    miss_ready_percent = 100;
    wait_quiet();
    read_errors_on = 1'b0;

    directed.push_back(directed_op(line, 1'b0));
    directed.push_back(directed_op(victim, 1'b0));
    wait_quiet();

    if (!b_cycle.exists(
            victim
        ) || !aw_cycle.exists(
            victim
        ) || !fixup_cycle.exists(
            line
        ) || (merge && (!aw_cycle.exists(
            line
        ) || !b_cycle.exists(
            line
        )))) begin
      check_fail("fill error case: a step never happened");
    end else if (merge) begin
      if (aw_cycle[line] <= aw_cycle[victim]) begin
        check_fail("merged bytes written before the victim's write-back left");
      end
      if (fixup_kind[line] != FIXUP_FILL_ERROR) begin
        check_fail("fill error case: the first fix-up of the line is not an error fix-up");
      end
    end
  endtask

  // A dirty victim's write-back is held at memory while a miss to the
  // victim's line allocates. The miss is not held in S4, and its fill read
  // leaves only after the write-back's response.
  task automatic writeback_pending_case();
    line_t victim;
    line_t line;
    op_t   op;
    victim = fresh_line(2, 4'h3);
    line   = fresh_line(2, 4'h3);
    clear_log();

    op = directed_op(victim, 1'b1);
    op.be = '1;
    op.full = 1'b1;
    op.force_alloc = 1;
    op.force_way = 0;
    directed.push_back(op);
    wait_quiet();

    u_memory.hold_writes = 1'b1;
    op = directed_op(line, 1'b1);
    op.be = partial_be();
    op.force_alloc = 1;
    op.force_way = 0;
    directed.push_back(op);
    wait (aw_cycle.exists(victim));
    op = directed_op(victim, 1'b0);
    op.force_alloc = 1;
    op.force_way = 1;
    op.expect_match = 0;
    op.expect_alloc_ok = 1;
    directed.push_back(op);
    wait_cycles(300);
    if (!tags[2][1].pending || tags[2][1].line != victim) begin
      check_fail("miss to a line in the victim buffer did not allocate");
    end
    if (ar_cycle.exists(victim)) begin
      check_fail("fill read of a line passed its unacknowledged write-back");
    end
    u_memory.hold_writes = 1'b0;
    wait_quiet();
    if (!ar_cycle.exists(
            victim
        ) || !b_cycle.exists(
            victim
        ) || ar_cycle[victim] <= b_cycle[victim]) begin
      check_fail("fill read of the written-back line not after its response");
    end
  endtask

  // A walk's snapshot is taken while a fill with merged write bytes is
  // outstanding. The fill fails after the snapshot and hands its bytes to
  // the write-back unit, and the walk waits for that write's response even
  // though its MSHR frees at the last W beat. The way is cleaned first, so
  // no victim write-back keeps the walk waiting instead.
  task automatic fill_error_walk_case();
    line_t clean;
    line_t line;
    op_t   op;
    clean = fresh_line(3, 4'h3);
    line  = fresh_line(3, 4'hA);
    clear_log();

    op = directed_op(clean, 1'b0);
    op.force_alloc = 1;
    op.force_way = 1;
    directed.push_back(op);
    wait_quiet();

    u_memory.hold_writes = 1'b1;
    read_errors_on = 1'b1;
    op = directed_op(line, 1'b0);
    op.force_alloc = 1;
    op.force_way = 1;
    directed.push_back(op);
    op = directed_op(line, 1'b1);
    op.be = partial_be();
    directed.push_back(op);
    wait (ar_cycle.exists(line));
    @(negedge clk);
    if (aw_cycle.exists(line) || slot_writes_open() != 0) begin
      check_fail("fill error walk: a write was outstanding at the snapshot");
    end
    walk_snapshot = 1'b1;
    @(negedge clk);
    walk_snapshot = 1'b0;

    wait (aw_cycle.exists(line) && fixup_cycle.exists(line));
    wait_cycles(40);
    if (miss_wb.entry_busy != '0 || slot_writes_open() != 1) begin
      check_fail("fill error walk: MSHRs or other writes still busy");
    end else if (!walk_pending) begin
      check_fail("walk stopped waiting before the fill-error write's response");
    end else begin
      count_walk_error_writes++;
    end

    u_memory.hold_writes = 1'b0;
    wait_quiet();
    read_errors_on = 1'b0;
    if (walk_pending) begin
      check_fail("walk still waiting after the fill-error write's response");
    end
  endtask

  // A full-line write into a chosen way, which leaves the line dirty there
  task automatic write_line(line_t line, int way);
    op_t op;
    op = directed_op(line, 1'b1);
    op.be = '1;
    op.full = 1'b1;
    op.force_alloc = 1;
    op.force_way = way;
    directed.push_back(op);
  endtask

  function automatic int unsigned slot_writes_open();
    int unsigned count = 0;
    foreach (aw_history[line_key]) begin
      count += aw_history[line_key].size();
      if (b_history.exists(line_key)) count -= b_history[line_key].size();
    end
    return count;
  endfunction

  // Every write slot waits for its response. The next write-back keeps its
  // victim-buffer entry and its MSHR; the line is then written again by a
  // full-line write and written back a second time, and the two writes of
  // the line reach memory in order, the second after the first one's
  // response. A walk's snapshot holds until the last response.
  task automatic write_slots_case();
    line_t others[WRITE_SLOTS];
    line_t fillers[WRITE_SLOTS + 1];
    line_t line;
    line_t last;
    clear_log();
    line = fresh_line(0, 4'h6);
    for (int index = 0; index < WRITE_SLOTS; index++) begin
      others[index] = fresh_line(index % NUM_SETS, 4'h5);
      write_line(others[index], 0);
    end
    for (int index = 0; index <= WRITE_SLOTS; index++) begin
      fillers[index] = fresh_line(index % NUM_SETS, 4'h7);
    end
    last = fresh_line(0, 4'h7);
    write_line(line, 1);
    wait_quiet();
    clear_log();

    u_memory.hold_writes = 1'b1;
    for (int index = 0; index < WRITE_SLOTS; index++) write_line(fillers[index], 0);
    wait (slot_writes_open() == WRITE_SLOTS);
    write_line(fillers[WRITE_SLOTS], 1);
    wait_cycles(60);
    if (dut_writeback.slot_busy != '1 || miss_wb.write_busy == '0 || aw_history.exists(line)) begin
      check_fail("write slots full: the next write-back did not wait in its entry");
    end
    @(negedge clk);
    walk_snapshot = 1'b1;
    @(negedge clk);
    walk_snapshot = 1'b0;

    write_line(line, 0);
    wait (directed.size() == 0 && tags[0][0].line == line && !tags[0][0].pending);
    write_line(last, 0);
    wait_cycles(60);
    if (aw_history.exists(line) || !walk_pending) begin
      check_fail("write slots full: a write-back left, or the walk stopped waiting");
    end
    count_slot_waits++;

    u_memory.hold_writes = 1'b0;
    wait_quiet();
    if (walk_pending) begin
      check_fail("walk still waiting after every write has its response");
    end
    if (!aw_history.exists(
            line
        ) || aw_history[line].size() != 2 || !b_history.exists(
            line
        ) || b_history[line].size() != 2 || aw_history[line][1] <= b_history[line][0]) begin
      check_fail($sformatf("line %h: second write-back not after the first one's response", line));
    end
  endtask

  // A read of a line whose write-back carries an uncorrectable row waits for
  // that write's response and then fails. The poison table is full, so only
  // the write's own poison flag fails the read.
  task automatic poisoned_writeback_case();
    line_t spoiled[POISON_ENTRIES];
    line_t line;
    line_t filler;
    op_t   op;
    clear_log();
    for (int index = 0; index < POISON_ENTRIES; index++) begin
      spoiled[index] = fresh_line(index % NUM_SETS, 4'h8);
      write_line(spoiled[index], 0);
    end
    line = fresh_line(1, 4'h9);
    write_line(line, 1);
    wait_quiet();
    for (int index = 0; index < POISON_ENTRIES; index++) begin
      victim_spoiled[spoiled[index]] = 1'b1;
      write_line(fresh_line(index % NUM_SETS, 4'hB), 0);
    end
    wait_quiet();
    if (!poison_full) begin
      check_fail("poisoned write-back case: the poison table did not fill");
    end

    clear_log();
    u_memory.hold_writes = 1'b1;
    victim_spoiled[line] = 1'b1;
    filler = fresh_line(1, 4'hB);
    write_line(filler, 1);
    wait (aw_history.exists(line));
    read_must_fail[line] = 1'b1;
    op = directed_op(line, 1'b0);
    op.force_alloc = 1;
    op.force_way = 0;
    directed.push_back(op);
    wait_cycles(100);
    if (ar_cycle.exists(line)) begin
      check_fail("fill read of a line passed its poisoned write-back");
    end
    u_memory.hold_writes = 1'b0;
    wait_quiet();
    if (!ar_cycle.exists(
            line
        ) || !b_cycle.exists(
            line
        ) || ar_cycle[line] <= b_cycle[line] || fixup_kind[line] != FIXUP_FILL_ERROR) begin
      check_fail("read behind a poisoned write-back did not fail after its response");
    end
    count_poison_waits++;
    read_must_fail.delete(line);
    foreach (spoiled[index]) victim_spoiled.delete(spoiled[index]);
    victim_spoiled.delete(line);
  endtask

  // ==========================================================================
  // Phases
  // ==========================================================================
  // Prefetches against the MSHR limits of an 8-entry file: 2 entries kept
  // free, 2 prefetch entries in the slice and 1 per partition. Memory is
  // slow, so no entry frees while a sequence runs.
  function automatic op_t prefetch_op(line_t line, int unsigned part, int free_ok,
                                      int slice_room, int part_room, int outcome);
    op_t op;
    op                   = directed_op(line, 1'b0);
    op.prefetch          = 1'b1;
    op.port              = part;
    op.expect_free_ok    = free_ok;
    op.expect_slice_room = slice_room;
    op.expect_part_room  = part_room;
    op.expect_outcome    = outcome;
    return op;
  endfunction

  task automatic prefetch_case();
    line_t line[8];
    op_t   op;
    int unsigned useful_before;
    int unsigned marked_before;
    int unsigned alloc_before;
    if (pf_min_free(NUM_MSHRS) != 2 || pf_slice_cap(NUM_MSHRS) != 2 ||
        pf_part_cap(NUM_MSHRS) != 1) begin
      check_fail("prefetch limits of an 8-entry file are not 2, 2 and 1");
    end
    u_memory.min_latency = 150;
    u_memory.max_latency = 150;
    miss_ready_percent = 100;
    array_delay_max = 0;
    useful_before = count_pf_useful;
    marked_before = count_pf_marked_fill;
    alloc_before  = count_pf_alloc;
    for (int index = 0; index < 8; index++) line[index] = fresh_line(index % NUM_SETS, 4'h6);

    // Caps, counting the prefetch allocated in S5 of the same cycle
    directed.push_back(prefetch_op(line[0], 0, 1, 1, 1, 1));
    directed.push_back(prefetch_op(line[1], 0, 1, 1, 0, 0));
    directed.push_back(prefetch_op(line[2], 1, 1, 1, 1, 1));
    directed.push_back(prefetch_op(line[3], 2, 1, 0, 1, 0));
    directed.push_back(prefetch_op(line[0], 3, -1, -1, -1, 2));

    // The first demand read merged into line 0's entry is useful, a second
    // one is not. A write merged into line 2's entry uses it silently.
    directed.push_back(directed_op(line[0], 1'b0));
    directed.push_back(directed_op(line[0], 1'b0));
    op = directed_op(line[2], 1'b1);
    op.be = partial_be();
    directed.push_back(op);
    directed.push_back(directed_op(line[2], 1'b0));
    wait_quiet();
    if (count_pf_useful != useful_before + 1 || count_pf_alloc != alloc_before + 2) begin
      check_fail($sformatf("prefetch caps: %0d allocations and %0d useful merges",
                           count_pf_alloc - alloc_before, count_pf_useful - useful_before));
    end

    // An untouched prefetch fills its way as the set's first victim, and its
    // target-less entry frees
    directed.push_back(prefetch_op(line[4], 1, 1, 1, 1, 1));
    wait_quiet();
    if (count_pf_marked_fill != marked_before + 1) begin
      check_fail("untouched prefetch fill not marked prefetched");
    end

    // Free entries: five demand misses leave room, a sixth in S5 does not
    for (int index = 0; index < 5; index++) begin
      op = directed_op(fresh_line(index / 2, 4'h7), 1'b0);
      op.force_alloc = 1;
      directed.push_back(op);
    end
    directed.push_back(prefetch_op(fresh_line(2, 4'h7), 2, 1, 1, 1, 1));
    op = directed_op(fresh_line(3, 4'h7), 1'b0);
    op.force_alloc = 1;
    directed.push_back(op);
    directed.push_back(prefetch_op(fresh_line(3, 4'h8), 3, 0, 1, 1, 0));
    wait_quiet();
    u_memory.min_latency = 5;
    u_memory.max_latency = 60;
  endtask

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  function automatic bit quiet();
    return !s4_busy && parked.size() == 0 && replay.size() == 0 && fixups.size() == 0 &&
        reads_open == 0 && (&dut_mshr.free) && miss_wb.write_busy == '0 &&
        dut_writeback.slot_busy == '0 && !mshr.cmd_valid;
  endfunction

  task automatic drain();
    traffic_on = 1'b0;
    do begin
      wait_cycles(20);
    end while (!quiet());
  endtask

  task automatic wait_quiet();
    do begin
      wait_cycles(4);
    end while (!quiet() || directed.size() != 0);
  endtask

  function automatic void check_line(line_t line);
    int way;
    way = find_way(line);
    if (way >= 0 && tags[set_of(line)][way].dirty) begin
      if (array_data[set_of(line)][way] != reference_value(line)) begin
        check_fail($sformatf("dirty line %h in the array differs from the reference", line));
      end
    end else if (dram_read(line) != reference_value(line)) begin
      check_fail($sformatf("memory holds a wrong value of line %h", line));
    end
  endfunction

  task automatic final_check();
    foreach (pool[index]) check_line(pool[index]);
    foreach (fresh_lines[index]) check_line(fresh_lines[index]);
  endtask

  initial begin
    rst_n = 1'b0;
    traffic_on = 1'b0;
    request_percent = 70;
    write_percent = 40;
    allocate_percent = 85;
    hot_lines = 0;
    miss_ready_percent = 70;
    array_delay_max = 4;
    inject_ready_percent = 70;
    rdata_ready_percent = 80;
    retire_probe = 1'b0;
    walk_snapshot = 1'b0;
    count_answer_checks = 0;
    count_retire_probes = 0;
    count_error_writes = 0;
    count_walk_error_writes = 0;
    count_slot_waits = 0;
    count_poison_waits = 0;
    count_pf_alloc = 0;
    count_pf_useful = 0;
    count_pf_marked_fill = 0;
    reads_open = 0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      port_open_tag[port] = 0;
      for (int tag = 0; tag < (1 << ROB_W); tag++) read_open[port][tag] = 1'b0;
    end
    for (int set = 0; set < NUM_SETS; set++) begin
      for (int way = 0; way < NUM_WAYS; way++) begin
        tags[set][way] = '{default: '0};
        victim_owed[set][way] = 1'b0;
      end
    end
    // Four lines per set, over both halves of the memory address space
    for (int index = 0; index < POOL_LINES; index++) begin
      pool[index] = {22'($urandom), 8'(index / NUM_SETS), 4'(index % NUM_SETS)};
      pool[index][SET_BITS-1:0] = 2'(index % NUM_SETS);
    end
    wait_cycles(4);
    rst_n <= 1'b1;
    wait_cycles(2);

    // S4 answers against the S5 command of the same cycle
    same_cycle_case();

    // Mixed traffic on all lines
    traffic_on = 1'b1;
    wait_cycles(20000);

    // Hot lines: long target lists, merge order and full lists
    hot_lines = 2;
    write_percent = 30;
    wait_cycles(10000);
    write_percent = 70;
    wait_cycles(10000);

    // Exhaustion: slow memory and array, every request a new miss
    hot_lines = 0;
    u_memory.min_latency = 80;
    u_memory.max_latency = 200;
    miss_ready_percent = 30;
    array_delay_max = 12;
    rdata_ready_percent = 40;
    wait_cycles(15000);
    drain();
    final_check();

    // Memory errors: reads of some lines fail, merged writes go to memory
    u_memory.min_latency = 5;
    u_memory.max_latency = 60;
    miss_ready_percent = 70;
    array_delay_max = 4;
    rdata_ready_percent = 80;
    read_errors_on = 1'b1;
    write_errors_on = 1'b1;
    for (int index = 0; index < 4; index++) begin
      pool[index][11:8] = 4'hA;
    end
    pool[4][11:8] = 4'h5;
    hot_lines = 6;
    traffic_on = 1'b1;
    wait_cycles(20000);
    drain();
    final_check();

    // Closing, fill error with a victim in the array, fill behind a write-back
    u_memory.min_latency = 5;
    u_memory.max_latency = 60;
    close_case();
    bypass_close_case();
    between_beats_case();
    fill_error_victim_case(1'b1);
    fill_error_victim_case(1'b0);
    writeback_pending_case();
    fill_error_walk_case();
    write_slots_case();
    poisoned_writeback_case();
    prefetch_case();
    final_check();
    $display("prefetch allocations %0d useful merges %0d marked fills %0d", count_pf_alloc,
             count_pf_useful, count_pf_marked_fill);
    $display("directed answers checked %0d, retire probes %0d, failed fills with writes %0d",
             count_answer_checks, count_retire_probes, count_error_writes);
    $display("alloc %0d replace %0d write-back %0d bypass r/w %0d/%0d merge r/w %0d/%0d hits %0d",
             count_alloc, count_replace, count_writeback, count_bypass_read, count_bypass_write, count_merge_read,
             count_merge_write, count_hit);
    $display("parks merge/alloc %0d/%0d wakes %0d dirty victims %0d fill errors %0d lost %0d",
             count_park_merge, count_park_alloc, count_wake, count_dirty_victim, count_fill_error,
             count_lost_write);
    if (count_replace == 0 || count_writeback == 0 || count_bypass_read == 0 || count_bypass_write == 0 ||
        count_merge_read == 0 || count_merge_write == 0 || count_park_merge == 0 ||
        count_park_alloc == 0 || count_wake == 0 || count_dirty_victim == 0 ||        count_fill_error == 0 || count_lost_write == 0 || count_answer_checks == 0 ||
        count_retire_probes == 0 || count_error_writes == 0 || count_slot_waits == 0 ||
        count_walk_error_writes == 0 ||
        count_poison_waits == 0) begin
      check_fail("a case was never reached");
    end
    if (errors != 0) begin
      $fatal(1, "MSHR test failed with %0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    wait_cycles(WATCHDOG_CYCLES);
    $fatal(1, "watchdog: MSHR test still running after %0d cycles", WATCHDOG_CYCLES);
  end

endmodule

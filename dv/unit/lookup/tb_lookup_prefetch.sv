// ============================================================================
// tb_lookup_prefetch.sv : lookup pipeline prefetch outcomes, records, events
// ============================================================================

module tb_lookup_prefetch;
  import mnd_pkg::*;

  // ==========================================================================
  // Geometry
  // ==========================================================================
  // Enough sets that both row arrays are built from macros, which the
  // injection taps reach
  localparam int unsigned NUM_SETS = 32;
  localparam int unsigned NUM_WAYS = 16;
  localparam int unsigned SET_BITS = $clog2(NUM_SETS);
  localparam int unsigned PF_PART = 2;
  localparam int unsigned READ_PART = 5;
  localparam int unsigned WATCHDOG_CYCLES = 20000;

  logic        clk;
  logic        rst_n;
  int          cycle;
  int unsigned errors;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: prefetch lookup test still running after %0d cycles", WATCHDOG_CYCLES);
  end

  // ==========================================================================
  // Pipeline with scheduler, MSHR and array stand-ins
  // ==========================================================================
  mnd_sched_pipe_if sched_pipe ();
  mnd_mshr_if mshr ();
  mnd_darray_if darray ();
  mnd_wack_if wack ();
  mnd_rsp_credit_if rsp_credit ();
  mnd_ser_if ser ();
  mnd_cfg_if cfg ();
  mnd_walk_if walk ();

  mnd_count_evt_t       count_evt;
  mnd_err_evt_t         err_evt;
  logic                 init_done;
  logic           [1:0] pf_gen_held;
  mnd_pf_evt_t          pf_evt;

  mnd_lookup_pipe #(
      .NUM_SETS(NUM_SETS),
      .NUM_WAYS(NUM_WAYS)
  ) u_pipe (
      .clk        (clk),
      .rst_n      (rst_n),
      .sched      (sched_pipe.pipe),
      .mshr       (mshr.pipe),
      .darray     (darray.pipe),
      .wack       (wack.src),
      .rsp_credit (rsp_credit.pipe),
      .ser        (ser.pipe),
      .cfg        (cfg.unit),
      .walk       (walk.pipe),
      .count_evt  (count_evt),
      .err_evt    (err_evt),
      .init_done  (init_done),
      .pf_gen_held(pf_gen_held),
      .pf_evt     (pf_evt)
  );

  // The MSHR stand-in matches the line a test names, and reports a useful
  // merge for every read merged in S5 while useful_merges is set
  logic [LINE_ADDR_W-1:0] mshr_line;
  logic                   mshr_line_valid;
  logic                   useful_merges;
  logic [LINE_ADDR_W-1:0] poison_line;
  logic                   poison_line_valid;

  always_comb begin
    mshr.s4_match = mshr.s4_valid & mshr_line_valid & (mshr.s4_line == mshr_line);
    mshr.s4_match_id = MSHR_W'(3);
    mshr.s4_match_bypass = 1'b0;
    mshr.s4_merge_ok = 1'b1;
    mshr.s4_alloc_ok = 1'b1;
    mshr.s4_alloc_spare = 1'b1;
    mshr.s4_poisoned = poison_line_valid & (mshr.s4_line == poison_line);
    mshr.alloc_id = MSHR_W'(5);
    mshr.busy = '0;
    mshr.wake = 1'b0;
    mshr.cmd_pf_useful   = useful_merges & mshr.cmd_valid & (mshr.cmd.cmd == MSHR_MERGE) &
        ~mshr.cmd.req.write;
    mshr.cmd_pf_part = PART_W'(PF_PART);
  end

  assign sched_pipe.replay_marker = 1'b0;
  assign sched_pipe.park_marker   = 1'b0;
  assign sched_pipe.mshr_waiter   = 1'b0;
  assign sched_pipe.wdata         = '0;
  assign darray.victim_valid      = 1'b0;
  assign darray.victim            = '0;
  assign darray.store_bytes       = '0;
  assign wack.ready               = 1'b1;
  assign walk.sel                 = '0;

  // The array finishes each hit in the next cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      darray.done_valid <= 1'b0;
    end else begin
      darray.done_valid    <= darray.hit_valid;
      darray.done_inflight <= darray.hit.inflight;
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PARTS; p++) begin
      cfg.part_cfg[p]          = '0;
      cfg.part_cfg[p].way_mask = '1;
      cfg.max_age[p]           = AGE_W'(15);
    end
  end

  // ==========================================================================
  // Issue
  // ==========================================================================
  function automatic logic [LINE_ADDR_W-1:0] make_line(input int set, input int tag);
    return (LINE_ADDR_W'(tag) << SET_BITS) | LINE_ADDR_W'(set);
  endfunction

  function automatic mnd_req_t request(input logic [LINE_ADDR_W-1:0] line, input int unsigned part,
                                       input bit gen);
    mnd_req_t value;
    value                      = '0;
    value.line                 = line;
    value.beats                = 2'b11;
    value.port                 = PORT_W'(1);
    value.stamp.part           = PART_W'(part);
    value.stamp.gen            = gen;
    value.stamp.cfg.way_mask   = '1;
    value.stamp.cfg.read_alloc = 1'b1;
    value.stamp.cfg.prot_cap   = PROT_CAP_W'(4);
    value.stamp.cfg.max_age    = AGE_W'(3);
    return value;
  endfunction

  task automatic issue(input mnd_op_e op, input mnd_req_t req, input mnd_inject_t inject);
    sched_pipe.issue_valid  <= 1'b1;
    sched_pipe.issue_slot   <= '0;
    sched_pipe.issue_op     <= op;
    sched_pipe.issue_set    <= SET_W'((op == OP_FIXUP) ? inject.line : req.line);
    sched_pipe.issue_req    <= req;
    sched_pipe.issue_inject <= inject;
    @(posedge clk);
    sched_pipe.issue_valid <= 1'b0;
  endtask

  // ==========================================================================
  // Observed outputs, one entry per cycle after issue
  // ==========================================================================
  logic          [         1:0] held_log      [$];
  logic                         ser_log_valid [$];
  mnd_ser_t                     ser_log       [$];
  mnd_pf_evt_t                  evt_log       [$];
  logic                         cmd_log_valid [$];
  mnd_mshr_cmd_t                cmd_log       [$];
  logic                         row_log       [$];
  logic                         slot_log      [$];
  mnd_err_evt_t                 err_log       [$];
  mnd_tag_t      [NUM_WAYS-1:0] row_tags_log  [$];
  mnd_state_t    [NUM_WAYS-1:0] row_states_log[$];

  // Sampled at the falling edge, away from the issue at the rising edge
  always @(negedge clk) begin
    if (rst_n && init_done) begin
      held_log.push_back(pf_gen_held);
      ser_log_valid.push_back(ser.valid);
      ser_log.push_back(ser.rec);
      evt_log.push_back(pf_evt);
      cmd_log_valid.push_back(mshr.cmd_valid);
      cmd_log.push_back(mshr.cmd);
      row_log.push_back(u_pipe.u_read.u_tag_store.write_valid);
      row_tags_log.push_back(u_pipe.u_read.u_tag_store.write_tags);
      row_states_log.push_back(u_pipe.u_read.u_tag_store.write_states);
      err_log.push_back(err_evt);
      slot_log.push_back(
          sched_pipe.decide_valid | rsp_credit.give_valid | wack.valid | darray.hit_valid);
    end
  end

  task automatic clear_logs();
    held_log.delete();
    ser_log_valid.delete();
    ser_log.delete();
    evt_log.delete();
    cmd_log_valid.delete();
    cmd_log.delete();
    row_log.delete();
    slot_log.delete();
    err_log.delete();
    row_tags_log.delete();
    row_states_log.delete();
  endtask

  task automatic fail(input string what);
    $error("%s", what);
    errors++;
  endtask

  // An op issued in cycle 0 of the log is in S2 to S5 in cycles 1 to 4, and
  // its S5 event is visible in cycle 5
  localparam int unsigned S5_CYCLE = 4;

  // Error events of the log: none, or exactly one of the given kind and way
  task automatic check_errors(input string name, input bit expected, input mnd_err_e kind,
                              input logic [LINE_ADDR_W-1:0] line, input int way);
    int               found;
    logic [SET_W-1:0] set;
    found = 0;
    set   = line_set(line, SET_BITS);
    foreach (err_log[index]) begin
      if (err_log[index].valid) begin
        found++;
        if (err_log[index].kind != kind || err_log[index].way != WAY_W'(way) ||
            err_log[index].line != line || err_log[index].set != set ||
            err_log[index].part != PART_W'(PF_PART)) begin
          fail($sformatf("%s: error event %p", name, err_log[index]));
        end
      end
    end
    if (found != int'(expected)) begin
      fail($sformatf("%s: %0d error events, expected %0d", name, found, int'(expected)));
    end
  endtask

  // A present or dropped prefetch writes a row only to repair an error that
  // its own S2 found
  task automatic check_prefetch(input string name, input bit gen, input mnd_pf_evt_e kind,
                                input mnd_pf_drop_e reason, input logic [LINE_ADDR_W-1:0] line,
                                input bit repaired = 1'b0);
    bit allocated;
    allocated = (kind == PF_EVT_FILLED);
    for (int index = 0; index < held_log.size(); index++) begin
      logic [1:0] expected;
      expected = (index >= 1 && index <= S5_CYCLE) ? (gen ? 2'b10 : 2'b01) : 2'b00;
      if (held_log[index] != expected) begin
        fail(
            $sformatf(
            "%s: cycle %0d held generations %b, expected %b", name, index, held_log[index], expected
            ));
      end
      if (slot_log[index]) fail($sformatf("%s: slot, response or array use", name));
      if (ser_log_valid[index] != (index == S5_CYCLE)) begin
        fail($sformatf("%s: cycle %0d record valid %b", name, index, ser_log_valid[index]));
      end
      if (row_log[index] != ((allocated || repaired) && index == S5_CYCLE)) begin
        fail($sformatf("%s: cycle %0d row write %b", name, index, row_log[index]));
      end
      if (cmd_log_valid[index] != (allocated && index == S5_CYCLE)) begin
        fail($sformatf("%s: cycle %0d MSHR command %b", name, index, cmd_log_valid[index]));
      end
      if (evt_log[index].valid != (index == S5_CYCLE + 1)) begin
        fail($sformatf("%s: cycle %0d event valid %b", name, index, evt_log[index].valid));
      end
    end
    if (ser_log[S5_CYCLE].op != OP_PREFETCH ||
        ser_log[S5_CYCLE].outcome != (allocated ? SER_MISS_ALLOC : SER_OTHER) ||
        ser_log[S5_CYCLE].line != line || ser_log[S5_CYCLE].port != PORT_W'(1) ||
        ser_log[S5_CYCLE].part != PART_W'(PF_PART) || ser_log[S5_CYCLE].write ||
        ser_log[S5_CYCLE].full || ser_log[S5_CYCLE].stash || ser_log[S5_CYCLE].axi_id != '0 ||
        ser_log[S5_CYCLE].tag != '0 || ser_log[S5_CYCLE].sweep_parts != '0) begin
      fail($sformatf("%s: record %p", name, ser_log[S5_CYCLE]));
    end
    if (evt_log[S5_CYCLE+1].kind != kind || evt_log[S5_CYCLE+1].reason != reason ||
        evt_log[S5_CYCLE+1].part != PART_W'(PF_PART)) begin
      fail($sformatf(
           "%s: event %s %s part %0d, expected %s %s",
           name,
           evt_log[S5_CYCLE+1].kind.name(),
           evt_log[S5_CYCLE+1].reason.name(),
           evt_log[S5_CYCLE+1].part,
           kind.name(),
           reason.name()
           ));
    end
    if (allocated && (cmd_log[S5_CYCLE].cmd != MSHR_ALLOC_FILL || !cmd_log[S5_CYCLE].prefetch ||
                      cmd_log[S5_CYCLE].line != line)) begin
      fail($sformatf(
           "%s: command %s prefetch %b",
           name,
           cmd_log[S5_CYCLE].cmd.name(),
           cmd_log[S5_CYCLE].prefetch
           ));
    end
  endtask

  task automatic run_prefetch(input string name, input logic [LINE_ADDR_W-1:0] line, input bit gen,
                              input mnd_pf_evt_e kind, input mnd_pf_drop_e reason);
    clear_logs();
    issue(OP_PREFETCH, request(line, PF_PART, gen), '0);
    repeat (S5_CYCLE + 2) @(posedge clk);
    check_prefetch(name, gen, kind, reason, line);
    check_errors(name, 1'b0, ERR_TAG_CORR, line, 0);
  endtask

  // ==========================================================================
  // Tag and state errors in the set of a prefetch
  // ==========================================================================
  typedef mnd_inject_pkg::ram_row_t ram_row_t;

  localparam string TAG_RAM = "tb_lookup_prefetch.u_pipe.u_read.u_tag_store.u_tag_rows";
  localparam string STATE_RAM = "tb_lookup_prefetch.u_pipe.u_read.u_tag_store.u_state_rows";

  // Two data bits of one entry, the first alone for a single-bit error
  localparam int unsigned TAG_FIRST_BIT = 6;
  localparam int unsigned TAG_SECOND_BIT = 19;
  localparam int unsigned STATE_FIRST_BIT = 2;
  localparam int unsigned STATE_SECOND_BIT = 8;

  typedef enum {
    UPSET_TAG,
    UPSET_STATE
  } upset_e;

  function automatic ram_row_t upset_mask(input upset_e entry, input bit double, input int way);
    ram_row_t mask;
    int       base;
    mask = '0;
    if (entry == UPSET_TAG) begin
      base = way * TAG_ENTRY_W;
      mask[base+TAG_FIRST_BIT] = 1'b1;
      if (double) mask[base+TAG_SECOND_BIT] = 1'b1;
    end else begin
      base = way * STATE_ENTRY_W;
      mask[base+STATE_FIRST_BIT] = 1'b1;
      if (double) mask[base+STATE_SECOND_BIT] = 1'b1;
    end
    return mask;
  endfunction

  // The prefetch finds the upset, reports it once, writes the row back once
  // and changes nothing else. A corrected row goes back exactly as stored
  // before the upset. An uncorrectable entry goes back as an invalid way with
  // a cleared state after a state error, or with its state as stored after a
  // tag error, and every other entry as stored. The next lookup of the set
  // then finds no error.
  task automatic run_upset(input string name, input logic [LINE_ADDR_W-1:0] line,
                           input upset_e entry, input bit double, input int way,
                           input mnd_pf_evt_e kind, input mnd_pf_drop_e reason);
    int         set;
    ram_row_t   tags_before;
    ram_row_t   states_before;
    ram_row_t   tags_after;
    ram_row_t   states_after;
    mnd_tag_t   written_tag;
    mnd_state_t written_state;
    string      case_name;

    set = int'(line_set(line, SET_BITS));
    case_name = $sformatf(
        "%s, %s %s error in way %0d",
        name,
        double ? "double-bit" : "single-bit",
        (entry == UPSET_TAG) ? "tag" : "state",
        way
    );
    tags_before = mnd_inject_pkg::ram_peek(TAG_RAM, set);
    states_before = mnd_inject_pkg::ram_peek(STATE_RAM, set);
    if (mnd_inject_pkg::ram_flip(
            (entry == UPSET_TAG) ? TAG_RAM : STATE_RAM, set, upset_mask(entry, double, way)
        ) == 0) begin
      fail($sformatf("%s: no macro holds set %0d", case_name, set));
    end

    clear_logs();
    issue(OP_PREFETCH, request(line, PF_PART, 1'b0), '0);
    repeat (S5_CYCLE + 2) @(posedge clk);
    check_prefetch(case_name, 1'b0, kind, reason, line, 1'b1);
    check_errors(case_name, 1'b1, double ? ERR_TAG_UNCORR : ERR_TAG_CORR, line, way);

    tags_after   = mnd_inject_pkg::ram_peek(TAG_RAM, set);
    states_after = mnd_inject_pkg::ram_peek(STATE_RAM, set);
    for (int w = 0; w < NUM_WAYS; w++) begin
      if (double && w == way) begin
        written_tag   = row_tags_log[S5_CYCLE][w];
        written_state = row_states_log[S5_CYCLE][w];
        if (written_tag.valid || written_tag.dirty) begin
          fail($sformatf("%s: uncorrectable way written back as %p", case_name, written_tag));
        end
        if (entry == UPSET_TAG) begin
          if (states_after[w*STATE_ENTRY_W+:STATE_ENTRY_W] !=
              states_before[w*STATE_ENTRY_W+:STATE_ENTRY_W]) begin
            fail($sformatf("%s: state entry of the invalid way changed", case_name));
          end
        end else if (written_state.pending || written_state.prot ||
                     written_state.readers != '0 || written_state.age != '0 ||
                     written_state.prefetched) begin
          fail($sformatf(
               "%s: uncorrectable way written back without a cleared state, %p",
               case_name,
               written_state
               ));
        end
      end else begin
        if (tags_after[w*TAG_ENTRY_W+:TAG_ENTRY_W] != tags_before[w*TAG_ENTRY_W+:TAG_ENTRY_W]) begin
          fail($sformatf("%s: tag entry of way %0d changed", case_name, w));
        end
        if (states_after[w*STATE_ENTRY_W+:STATE_ENTRY_W] !=
            states_before[w*STATE_ENTRY_W+:STATE_ENTRY_W]) begin
          fail($sformatf("%s: state entry of way %0d changed", case_name, w));
        end
      end
    end

    run_prefetch({case_name, ", next lookup"}, line, 1'b0, kind, reason);
  endtask

  // A demand read and its event in the cycle after its S5
  task automatic run_read(input string name, input logic [LINE_ADDR_W-1:0] line, input bit useful,
                          input mnd_pf_evt_e kind);
    clear_logs();
    issue(OP_READ, request(line, READ_PART, 1'b0), '0);
    repeat (S5_CYCLE + 2) @(posedge clk);
    if (!ser_log_valid[S5_CYCLE] || ser_log[S5_CYCLE].op != OP_READ) begin
      fail($sformatf("%s: no record of the read", name));
    end
    if (poison_line_valid && poison_line == line && ser_log[S5_CYCLE].outcome != SER_POISONED) begin
      fail($sformatf("%s: outcome %s of a poisoned read", name, ser_log[S5_CYCLE].outcome.name()));
    end
    if (evt_log[S5_CYCLE+1].valid != useful ||
        (useful && (evt_log[S5_CYCLE+1].kind != kind ||
                    evt_log[S5_CYCLE+1].part != PART_W'(PF_PART)))) begin
      fail($sformatf(
           "%s: event valid %b %s part %0d",
           name,
           evt_log[S5_CYCLE+1].valid,
           evt_log[S5_CYCLE+1].kind.name(),
           evt_log[S5_CYCLE+1].part
           ));
    end
  endtask

  // Fill-done fix-up of a prefetch's fill, which marks the way
  task automatic fill_done(input logic [LINE_ADDR_W-1:0] line, input int way);
    mnd_inject_t fixup;
    fixup            = '0;
    fixup.op         = OP_FIXUP;
    fixup.fixup      = FIXUP_FILL_DONE;
    fixup.line       = line;
    fixup.set        = SET_W'(line_set(line, SET_BITS));
    fixup.way        = WAY_W'(way);
    fixup.part       = PART_W'(PF_PART);
    fixup.prefetched = 1'b1;
    issue(OP_FIXUP, '0, fixup);
    repeat (S5_CYCLE + 2) @(posedge clk);
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================
  initial begin
    logic        [LINE_ADDR_W-1:0] line_a;
    logic        [LINE_ADDR_W-1:0] line_b;
    logic        [LINE_ADDR_W-1:0] line_c;
    logic        [LINE_ADDR_W-1:0] line_present;
    logic        [LINE_ADDR_W-1:0] line_other;
    logic        [LINE_ADDR_W-1:0] line_kept;
    logic        [LINE_ADDR_W-1:0] line_beside;
    logic        [LINE_ADDR_W-1:0] line_dropped;
    logic        [LINE_ADDR_W-1:0] line_poisoned;
    mnd_inject_t                   done;

    errors                  = 0;
    mshr_line_valid         = 1'b0;
    mshr_line               = '0;
    useful_merges           = 1'b0;
    poison_line_valid       = 1'b0;
    poison_line             = '0;
    mshr.s4_pf_free_ok      = 1'b1;
    mshr.s4_pf_slice_room   = 1'b1;
    mshr.s4_pf_part_room    = '1;
    sched_pipe.issue_valid  = 1'b0;
    sched_pipe.issue_slot   = '0;
    sched_pipe.issue_op     = OP_READ;
    sched_pipe.issue_set    = '0;
    sched_pipe.issue_req    = '0;
    sched_pipe.issue_inject = '0;
    line_a                  = make_line(1, 40);
    line_b                  = make_line(2, 41);
    line_c                  = make_line(3, 42);
    line_present            = make_line(4, 50);
    line_other              = make_line(4, 51);
    line_kept               = make_line(5, 60);
    line_beside             = make_line(5, 62);
    line_dropped            = make_line(5, 61);
    line_poisoned           = make_line(6, 70);
    rst_n                   = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    wait (init_done === 1'b1);
    @(posedge clk);

    // Allocation into the empty set, then the line is present while pending
    run_prefetch("allocating prefetch", line_a, 1'b1, PF_EVT_FILLED, PF_DROP_NONE);
    run_prefetch("prefetch of a pending line", line_a, 1'b0, PF_EVT_PRESENT, PF_DROP_NONE);

    // Drops by the MSHR limits, in rule order
    mshr.s4_pf_free_ok    = 1'b0;
    mshr.s4_pf_slice_room = 1'b0;
    run_prefetch("prefetch without free MSHRs", line_b, 1'b1, PF_EVT_DROPPED, PF_DROP_MSHR_FREE);
    mshr.s4_pf_free_ok = 1'b1;
    run_prefetch("prefetch over the slice cap", line_b, 1'b0, PF_EVT_DROPPED, PF_DROP_SLICE_CAP);
    mshr.s4_pf_slice_room = 1'b1;
    mshr.s4_pf_part_room[PF_PART] = 1'b0;
    run_prefetch("prefetch over the partition cap", line_b, 1'b1, PF_EVT_DROPPED, PF_DROP_PART_CAP);
    mshr.s4_pf_part_room = '1;

    // A line in an MSHR is present
    mshr_line            = line_b;
    mshr_line_valid      = 1'b1;
    run_prefetch("prefetch of a line in an MSHR", line_b, 1'b0, PF_EVT_PRESENT, PF_DROP_NONE);

    // The first demand read merged into the prefetch's MSHR is useful
    useful_merges = 1'b1;
    run_read("read merged into a prefetch", line_b, 1'b1, PF_EVT_USEFUL_MERGE);
    useful_merges   = 1'b0;
    mshr_line_valid = 1'b0;

    // The fill-done fix-up of an unused prefetch marks its way, and the first
    // demand read hit on it is useful for the line's owner
    done            = '0;
    done.op         = OP_FIXUP;
    done.fixup      = FIXUP_FILL_DONE;
    done.line       = line_a;
    done.set        = SET_W'(1);
    done.way        = '0;
    done.part       = PART_W'(PF_PART);
    done.prefetched = 1'b1;
    issue(OP_FIXUP, '0, done);
    repeat (S5_CYCLE + 2) @(posedge clk);
    run_read("first read hit on a prefetched line", line_a, 1'b1, PF_EVT_USEFUL_HIT);
    run_read("second read hit", line_a, 1'b0, PF_EVT_USEFUL_HIT);

    // A read of another line does nothing for the counters
    run_read("read miss", line_c, 1'b0, PF_EVT_USEFUL_HIT);

    // A read hit on a poisoned prefetched line uses the line, so it is
    // useful, and it clears the mark
    run_prefetch("prefetch of the poisoned line", line_poisoned, 1'b1, PF_EVT_FILLED, PF_DROP_NONE);
    fill_done(line_poisoned, 0);
    poison_line       = line_poisoned;
    poison_line_valid = 1'b1;
    run_read("poisoned read hit on a prefetched line", line_poisoned, 1'b1, PF_EVT_USEFUL_HIT);
    poison_line_valid = 1'b0;
    run_read("read hit after the poisoned read", line_poisoned, 1'b0, PF_EVT_USEFUL_HIT);

    // Upsets in the set of a present prefetch. Two prefetched lines fill
    // ways 0 and 1 of the set, and line_present in way 0 is prefetched again.
    if (!mnd_inject_pkg::ram_exists(TAG_RAM) || !mnd_inject_pkg::ram_exists(STATE_RAM)) begin
      fail("injection: the row arrays have no macro taps");
    end
    run_prefetch("fill of way 0", line_present, 1'b0, PF_EVT_FILLED, PF_DROP_NONE);
    run_prefetch("fill of way 1", line_other, 1'b0, PF_EVT_FILLED, PF_DROP_NONE);
    fill_done(line_present, 0);
    fill_done(line_other, 1);
    run_upset("present prefetch", line_present, UPSET_TAG, 1'b0, 0, PF_EVT_PRESENT, PF_DROP_NONE);
    run_upset("present prefetch", line_present, UPSET_STATE, 1'b0, 0, PF_EVT_PRESENT, PF_DROP_NONE);
    run_upset("present prefetch", line_present, UPSET_TAG, 1'b0, 1, PF_EVT_PRESENT, PF_DROP_NONE);
    run_upset("present prefetch", line_present, UPSET_STATE, 1'b1, 1, PF_EVT_PRESENT, PF_DROP_NONE);

    // Upsets in the set of a dropped prefetch
    run_prefetch("fill of way 0", line_kept, 1'b0, PF_EVT_FILLED, PF_DROP_NONE);
    run_prefetch("fill of way 1", line_beside, 1'b0, PF_EVT_FILLED, PF_DROP_NONE);
    fill_done(line_kept, 0);
    fill_done(line_beside, 1);
    mshr.s4_pf_part_room[PF_PART] = 1'b0;
    run_upset("dropped prefetch", line_dropped, UPSET_TAG, 1'b0, 1, PF_EVT_DROPPED,
              PF_DROP_PART_CAP);
    run_upset("dropped prefetch", line_dropped, UPSET_STATE, 1'b0, 0, PF_EVT_DROPPED,
              PF_DROP_PART_CAP);
    run_upset("dropped prefetch", line_dropped, UPSET_STATE, 1'b1, 0, PF_EVT_DROPPED,
              PF_DROP_PART_CAP);
    mshr.s4_pf_part_room = '1;

    // An uncorrectable tag entry in the hit way reads as an invalid way, so
    // the prefetch misses as a read would. With the partition at its cap it
    // is dropped, and once there is room it fills the line again.
    mshr.s4_pf_part_room[PF_PART] = 1'b0;
    run_upset("missing prefetch", line_present, UPSET_TAG, 1'b1, 0, PF_EVT_DROPPED,
              PF_DROP_PART_CAP);
    mshr.s4_pf_part_room = '1;
    run_prefetch("refill of way 0", line_present, 1'b0, PF_EVT_FILLED, PF_DROP_NONE);

    mshr.s4_pf_part_room[PF_PART] = 1'b0;
    run_upset("dropped prefetch", line_dropped, UPSET_TAG, 1'b1, 1, PF_EVT_DROPPED,
              PF_DROP_PART_CAP);
    mshr.s4_pf_part_room = '1;

    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "prefetch lookup test failed with %0d errors", errors);
    $finish;
  end

endmodule

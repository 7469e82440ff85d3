// ============================================================================
// tb_lookup_prefetch.sv : lookup pipeline prefetch outcomes, records, events
// ============================================================================

module tb_lookup_prefetch;
  import mnd_pkg::*;

  // ==========================================================================
  // Geometry
  // ==========================================================================
  localparam int unsigned NUM_SETS = 8;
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

  always_comb begin
    mshr.s4_match = mshr.s4_valid & mshr_line_valid & (mshr.s4_line == mshr_line);
    mshr.s4_match_id = MSHR_W'(3);
    mshr.s4_match_bypass = 1'b0;
    mshr.s4_merge_ok = 1'b1;
    mshr.s4_alloc_ok = 1'b1;
    mshr.s4_alloc_spare = 1'b1;
    mshr.s4_poisoned = 1'b0;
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
  logic          [1:0] held_log     [$];
  logic                ser_log_valid[$];
  mnd_ser_t            ser_log      [$];
  mnd_pf_evt_t         evt_log      [$];
  logic                cmd_log_valid[$];
  mnd_mshr_cmd_t       cmd_log      [$];
  logic                row_log      [$];
  logic                slot_log     [$];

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
  endtask

  task automatic fail(input string what);
    $error("%s", what);
    errors++;
  endtask

  // An op issued in cycle 0 of the log is in S2 to S5 in cycles 1 to 4, and
  // its S5 event is visible in cycle 5
  localparam int unsigned S5_CYCLE = 4;

  task automatic check_prefetch(input string name, input bit gen, input mnd_pf_evt_e kind,
                                input mnd_pf_drop_e reason, input logic [LINE_ADDR_W-1:0] line);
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
      if (row_log[index] != (allocated && index == S5_CYCLE)) begin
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

  // ==========================================================================
  // Main
  // ==========================================================================
  initial begin
    logic        [LINE_ADDR_W-1:0] line_a;
    logic        [LINE_ADDR_W-1:0] line_b;
    logic        [LINE_ADDR_W-1:0] line_c;
    mnd_inject_t                   done;

    errors                  = 0;
    mshr_line_valid         = 1'b0;
    mshr_line               = '0;
    useful_merges           = 1'b0;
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

    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "prefetch lookup test failed with %0d errors", errors);
    $finish;
  end

endmodule

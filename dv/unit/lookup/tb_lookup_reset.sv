// ============================================================================
// tb_lookup_reset.sv : slice core outputs around reset
// ============================================================================

module tb_lookup_reset;
  import mnd_pkg::*;

  // ==========================================================================
  // Geometry and settings
  // ==========================================================================
  localparam int unsigned NUM_SETS = 8;
  localparam int unsigned NUM_WAYS = 16;
  localparam int unsigned SET_BITS = $clog2(NUM_SETS);
  localparam int unsigned INIT_SLACK = 4;
  localparam int unsigned SETTLE_CYCLES = 200;
  localparam int unsigned MIDTRAFFIC_RESETS = 24;
  localparam int unsigned WATCHDOG_CYCLES = 200000;

  logic        clk;
  logic        rst_n;
  int          cycle;
  int unsigned errors;

  // ==========================================================================
  // Slice core
  // ==========================================================================
  mnd_slice_req_if slice_req ();
  mnd_inject_if fixup_mshr ();
  mnd_inject_if fixup_darray ();
  mnd_inject_if scrub ();
  mnd_inject_if maint ();
  mnd_inject_if sweep ();
  mnd_rsp_credit_if rsp_credit ();
  mnd_sched_pipe_if sched_pipe ();
  mnd_mshr_if mshr ();
  mnd_darray_if darray ();
  mnd_wack_if wack ();
  mnd_ser_if ser ();
  mnd_cfg_if cfg ();
  mnd_walk_if walk ();

  // No walk runs here: the selection is idle and no MSHR is bound to a hold.
  assign walk.sel      = '0;
  assign mshr.alloc_id = '0;
  assign mshr.busy     = '0;
  mnd_rdata_if rdata ();
  mnd_count_evt_t count_evt;
  mnd_err_evt_t tag_err;
  mnd_err_evt_t [1:0] data_err;
  logic init_done;
  logic [1:0] pf_gen_held;
  mnd_pf_evt_t pf_evt;

  mnd_slice_sched #(
      .NUM_PORTS(MAX_PORTS)
  ) u_sched (
      .clk         (clk),
      .rst_n       (rst_n),
      .slice_req   (slice_req.slice),
      .fixup_mshr  (fixup_mshr.sched),
      .fixup_darray(fixup_darray.sched),
      .scrub       (scrub.sched),
      .maint       (maint.sched),
      .sweep       (sweep.sched),
      .rsp_credit  (rsp_credit.sched),
      .pipe        (sched_pipe.sched)
  );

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
      .err_evt    (tag_err),
      .init_done  (init_done),
      .pf_gen_held(pf_gen_held),
      .pf_evt     (pf_evt)
  );

  mnd_data_array #(
      .NUM_SETS(NUM_SETS),
      .NUM_WAYS(NUM_WAYS)
  ) u_array (
      .clk    (clk),
      .rst_n  (rst_n),
      .darray (darray.array),
      .rdata  (rdata.src),
      .scrub  (scrub.src),
      .fixup  (fixup_darray.src),
      .err_evt(data_err)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: reset test still running after %0d cycles", WATCHDOG_CYCLES);
  end

  always @(posedge clk) cycle <= cycle + 1;

  // ==========================================================================
  // Quiet neighbours
  // ==========================================================================
  // Nothing is injected and no fill or victim read arrives. Every miss finds
  // a free MSHR and no MSHR holds its line.
  mnd_part_cfg_t part_cfg[NUM_PARTS];

  initial begin
    for (int p = 0; p < NUM_PARTS; p++) begin
      part_cfg[p]             = '0;
      part_cfg[p].way_mask    = '1;
      part_cfg[p].read_alloc  = 1'b1;
      part_cfg[p].write_alloc = 1'b1;
      part_cfg[p].prot_cap    = 4'd4;
      part_cfg[p].max_age     = 4'd3;
      part_cfg[p].lat_class   = CLASS_CRIT;
      cfg.part_cfg[p]         = part_cfg[p];
      cfg.max_age[p]          = part_cfg[p].max_age;
    end
    cfg.part_en     = 1'b0;
    cfg.gen         = 1'b0;
    cfg.accept      = 1'b1;
    cfg.epoch_pulse = '0;
    foreach (cfg.qos_map[p, e]) cfg.qos_map[p][e] = '0;
    foreach (cfg.region[r]) cfg.region[r] = '0;

    fixup_mshr.valid      = 1'b0;
    fixup_mshr.op         = '0;
    maint.valid           = 1'b0;
    maint.op              = '0;
    sweep.valid           = 1'b0;
    sweep.op              = '0;
    darray.miss_valid     = 1'b0;
    darray.miss           = '0;
    darray.vread_valid    = 1'b0;
    darray.vread          = '0;
    mshr.s4_match         = 1'b0;
    mshr.s4_match_id      = '0;
    mshr.s4_match_bypass  = 1'b0;
    mshr.s4_merge_ok      = 1'b0;
    mshr.s4_alloc_ok      = 1'b1;
    mshr.s4_alloc_spare   = 1'b1;
    mshr.s4_poisoned      = 1'b0;
    mshr.s4_pf_free_ok    = 1'b1;
    mshr.s4_pf_slice_room = 1'b1;
    mshr.s4_pf_part_room  = '1;
    mshr.cmd_pf_useful    = 1'b0;
    mshr.cmd_pf_part      = '0;
    mshr.wake             = 1'b0;
    rsp_credit.rd_space   = '1;
    rsp_credit.wr_space   = '1;
    rdata.ready           = 1'b1;
    wack.ready            = 1'b1;
    slice_req.valid       = 1'b0;
    slice_req.prefetch    = 1'b0;
    slice_req.req         = '0;
    slice_req.wdata       = '0;
  end

  // ==========================================================================
  // Requests and router credits
  // ==========================================================================
  // Requests of one burst use distinct sets of an empty cache, so each one is
  // an allocating miss.
  typedef struct {
    logic [LINE_ADDR_W-1:0] line;
    bit                     write;
    int                     port;
    int                     tag;
  } request_t;

  request_t send_queue[$];
  request_t sent      [$];
  int       credits;
  int       next_tag;
  int       line_seed;

  function automatic logic [LINE_ADDR_W-1:0] make_line(input int set, input int tag);
    return LINE_ADDR_W'((tag << SET_BITS) | set);
  endfunction

  function automatic void queue_request(input int set, input bit write);
    request_t request;
    line_seed++;
    request.line  = make_line(set, 1000 + line_seed);
    request.write = write;
    request.port  = $urandom_range(0, MAX_PORTS - 1);
    request.tag   = next_tag;
    next_tag      = (next_tag + 1) % (1 << ROB_W);
    send_queue.push_back(request);
  endfunction

  always @(negedge clk) begin
    slice_req.valid <= 1'b0;
    if (rst_n && send_queue.size() != 0 && credits > 0) begin
      request_t request;
      mnd_req_t req;
      request        = send_queue.pop_front();
      credits        = credits - 1;
      req            = '0;
      req.line       = request.line;
      req.write      = request.write;
      req.beats      = request.write ? 2'b01 : 2'b11;
      req.full       = 1'b0;
      req.port       = PORT_W'(request.port);
      req.tag        = ROB_W'(request.tag);
      req.axi_id     = S_ID_W'(request.tag);
      req.stamp.part = '0;
      req.stamp.cfg  = part_cfg[0];
      slice_req.req   <= req;
      slice_req.wdata <= '{data: '0, be: request.write ? LINE_BE_W'(1) : '0};
      slice_req.valid <= 1'b1;
      sent.push_back(request);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      credits = SLICE_QUEUE_DEPTH;
    end else if (slice_req.credit[CLASS_CRIT]) begin
      credits = credits + 1;
    end
  end

  // ==========================================================================
  // Response space ledger
  // ==========================================================================
  // Space goes back, or is used by a write acknowledgement, only for a
  // request that took it since the last reset, because the response unit
  // forgets every reservation in reset.
  int held  [MAX_PORTS][2];
  int takes;
  int gives;
  int acks;

  function automatic void clear_ledger();
    foreach (held[p, k]) held[p][k] = 0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      clear_ledger();
    end else begin
      if (rsp_credit.give_valid !== 1'b0) begin
        if (rsp_credit.give_valid !== 1'b1 || $isunknown(
                rsp_credit.give_port
            ) || $isunknown(
                rsp_credit.give_read
            )) begin
          $error("cycle %0d: unknown response space return", cycle);
          errors++;
        end else if (held[rsp_credit.give_port][rsp_credit.give_read] == 0) begin
          $error("cycle %0d: port %0d %s space given back but none was taken", cycle,
                 rsp_credit.give_port, rsp_credit.give_read ? "read" : "write");
          errors++;
        end else begin
          held[rsp_credit.give_port][rsp_credit.give_read]--;
          gives++;
        end
      end
      if (wack.valid === 1'b1) begin
        if ($isunknown(wack.ack.port) || held[wack.ack.port][0] == 0) begin
          $error("cycle %0d: write acknowledged on port %0d without space taken", cycle,
                 wack.ack.port);
          errors++;
        end else begin
          held[wack.ack.port][0]--;
          acks++;
        end
      end
      if (rsp_credit.take_valid !== 1'b0) begin
        if (rsp_credit.take_valid !== 1'b1 || $isunknown(
                rsp_credit.take_port
            ) || $isunknown(
                rsp_credit.take_read
            )) begin
          $error("cycle %0d: unknown response space take", cycle);
          errors++;
        end else begin
          held[rsp_credit.take_port][rsp_credit.take_read]++;
          takes++;
        end
      end
    end
  end

  // ==========================================================================
  // Outputs before initialization
  // ==========================================================================
  // The scheduler issues nothing before init_done, so no operation can leave
  // the pipeline in that time.
  always @(posedge clk) begin
    if (rst_n && init_done !== 1'b1) begin
      if (init_done !== 1'b0) begin
        $error("cycle %0d: init_done unknown", cycle);
        errors++;
      end
      if (sched_pipe.issue_valid !== 1'b0 || rsp_credit.take_valid !== 1'b0) begin
        $error("cycle %0d: issue before the initialization sweep finished", cycle);
        errors++;
      end
      if (ser.valid !== 1'b0 || darray.hit_valid !== 1'b0 || mshr.cmd_valid !== 1'b0 ||
          wack.valid !== 1'b0 || rsp_credit.give_valid !== 1'b0) begin
        $error("cycle %0d: output before initialization, ser %b hit %b cmd %b wack %b give %b",
               cycle, ser.valid, darray.hit_valid, mshr.cmd_valid, wack.valid,
               rsp_credit.give_valid);
        errors++;
      end
      if (pf_evt.valid !== 1'b0 || pf_gen_held !== 2'b00) begin
        $error("cycle %0d: prefetch event %b or held generations %b before initialization", cycle,
               pf_evt.valid, pf_gen_held);
        errors++;
      end
    end
  end

  // ==========================================================================
  // Serialized requests
  // ==========================================================================
  int serialized[logic [LINE_ADDR_W-1:0]];
  int serialized_total;

  always @(posedge clk) begin
    if (rst_n && ser.valid === 1'b1 && ser.rec.op inside {OP_READ, OP_WRITE}) begin
      serialized_total++;
      if (serialized.exists(ser.rec.line)) serialized[ser.rec.line]++;
      else serialized[ser.rec.line] = 1;
      if (ser.rec.outcome != SER_MISS_ALLOC) begin
        $error("cycle %0d: line %h serialized as %s, expected an allocating miss", cycle,
               ser.rec.line, ser.rec.outcome.name());
        errors++;
      end
    end
  end

  // ==========================================================================
  // Steps
  // ==========================================================================
  // A request queued by first_request is presented in the first cycle after
  // the reset ends.
  task automatic apply_reset(input int length, input bit first_request);
    @(negedge clk);
    rst_n = 1'b0;
    send_queue.delete();
    repeat (length) @(posedge clk);
    sent.delete();
    serialized.delete();
    if (first_request) queue_request($urandom_range(0, NUM_SETS - 1), 1'($urandom));
    #1 rst_n = 1'b1;
  endtask

  task automatic wait_init();
    int waited;
    waited = 0;
    while (init_done !== 1'b1) begin
      @(posedge clk);
      waited++;
    end
    if (waited < NUM_SETS || waited > NUM_SETS + INIT_SLACK) begin
      $error("init_done %0d cycles after reset, expected %0d to %0d", waited, NUM_SETS,
             NUM_SETS + INIT_SLACK);
      errors++;
    end
  endtask

  task automatic settle_and_check(input string step);
    repeat (SETTLE_CYCLES) @(posedge clk);
    if (send_queue.size() != 0) begin
      $error("%s: %0d requests never left the router", step, send_queue.size());
      errors++;
    end
    foreach (sent[i]) begin
      if (!serialized.exists(sent[i].line) || serialized[sent[i].line] != 1) begin
        $error("%s: line %h serialized %0d times, expected once", step, sent[i].line,
               serialized.exists(sent[i].line) ? serialized[sent[i].line] : 0);
        errors++;
      end
    end
    foreach (held[p, k]) begin
      if (held[p][k] != 0) begin
        $error("%s: port %0d %s space still held by %0d requests", step, p, k ? "read" : "write",
               held[p][k]);
        errors++;
      end
    end
  endtask

  // Reset with nothing in flight, then a request in the first cycle after it
  task automatic step_first_cycle(input int length);
    apply_reset(length, 1'b1);
    wait_init();
    settle_and_check($sformatf("first cycle after a %0d-cycle reset", length));
  endtask

  // Reset while a burst is in the scheduler and pipeline
  task automatic step_mid_traffic(input int delay, input int length);
    int first_set;
    first_set = $urandom_range(0, NUM_SETS - 1);
    for (int i = 0; i < NUM_SETS; i++) begin
      queue_request((first_set + i) % NUM_SETS, 1'($urandom));
    end
    repeat (delay) @(posedge clk);
    apply_reset(length, 1'b1);
    wait_init();
    for (int i = 0; i < 3; i++) queue_request((first_set + 2 * i) % NUM_SETS, 1'($urandom));
    settle_and_check($sformatf("reset %0d cycles into a burst", delay));
  endtask

  // Reset during the initialization sweep restarts it
  task automatic step_during_sweep(input int delay);
    apply_reset(2, 1'b0);
    repeat (delay) @(posedge clk);
    if (init_done !== 1'b0) begin
      $error("init_done %0d cycles after reset, before the sweep could end", delay);
      errors++;
    end
    apply_reset(1, 1'b1);
    wait_init();
    settle_and_check($sformatf("reset %0d cycles into the sweep", delay));
  endtask

  initial begin
    errors    = 0;
    cycle     = 0;
    takes     = 0;
    gives     = 0;
    acks      = 0;
    next_tag  = 0;
    line_seed = 0;
    rst_n     = 1'b0;
    repeat (4) @(posedge clk);
    queue_request(1, 1'b0);
    #1 rst_n = 1'b1;
    wait_init();
    settle_and_check("power-on reset");

    step_first_cycle(1);
    step_first_cycle(3);
    for (int i = 0; i < MIDTRAFFIC_RESETS; i++) begin
      step_mid_traffic(i % 12 + 1, $urandom_range(1, 4));
    end
    step_during_sweep(1);
    step_during_sweep(NUM_SETS / 2);
    step_during_sweep(NUM_SETS - 1);

    $display("lookup reset: %0d takes, %0d gives, %0d acknowledgements, %0d serialized", takes,
             gives, acks, serialized_total);
    if (takes < MIDTRAFFIC_RESETS * 3 || gives < MIDTRAFFIC_RESETS * 3) begin
      $error("traffic too thin to mean anything");
      errors++;
    end
    if (errors != 0) $fatal(1, "lookup reset test failed with %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule

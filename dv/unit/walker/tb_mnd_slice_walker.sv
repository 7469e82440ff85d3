// ============================================================================
// tb_mnd_slice_walker.sv : slice walker set sequencing and done condition
// ============================================================================

module tb_mnd_slice_walker;
  import mnd_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================
  parameter int unsigned NUM_SETS = 64;
  localparam int unsigned NUM_MSHRS = 32;
  localparam int unsigned WALK_DEPTH = 4;
  localparam int unsigned COMMANDS = 60;
  localparam int unsigned DONE_SLACK = 4;
  localparam int unsigned WATCHDOG_CYCLES = 400000;

  logic        clk;
  logic        rst_n;
  longint      cycle;
  int unsigned errors;

  mnd_maint_if maint ();
  mnd_inject_if inject ();
  mnd_walk_if #(.NUM_MSHRS(NUM_MSHRS)) walk ();

  mnd_slice_walker #(
      .NUM_SETS  (NUM_SETS),
      .NUM_MSHRS (NUM_MSHRS),
      .WALK_DEPTH(WALK_DEPTH)
  ) u_dut (
      .clk   (clk),
      .rst_n (rst_n),
      .maint (maint.walker),
      .inject(inject.src),
      .walk  (walk.walker)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: walker test still running after %0d cycles", WATCHDOG_CYCLES);
  end

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string text);
    errors++;
    $error("cycle %0d: %s", cycle, text);
  endfunction

  // ==========================================================================
  // Expected visits
  // ==========================================================================
  // First visits are counted per set by enumerating the selected lines, so
  // the model shares no arithmetic with the walker's wrap-around count.
  int unsigned first_left [NUM_SETS];
  int unsigned first_total;
  int unsigned revisit_owed [NUM_SETS][MAX_WAYS];

  function automatic void expect_visits(mnd_maint_cmd_t cmd);
    longint unsigned span;
    foreach (first_left[s]) first_left[s] = 0;
    foreach (revisit_owed[s, w]) revisit_owed[s][w] = 0;
    first_total = 0;
    case (cmd.kind)
      MAINT_BY_RANGE: begin
        if (cmd.limit >= cmd.base) begin
          span = longint'(cmd.limit) - longint'(cmd.base) + 1;
          if (span >= NUM_SETS) begin
            foreach (first_left[s]) first_left[s] = 1;
          end else begin
            for (longint unsigned line = cmd.base; line <= cmd.limit; line++) begin
              first_left[line % NUM_SETS] = 1;
            end
          end
        end
      end
      MAINT_BY_SET_WAY: begin
        if (cmd.set < NUM_SETS) first_left[cmd.set] = 1;
      end
      default: begin
        foreach (first_left[s]) first_left[s] = 1;
      end
    endcase
    foreach (first_left[s]) first_total += first_left[s];
  endfunction

  // ==========================================================================
  // Scheduler and pipeline stand-in
  // ==========================================================================
  // Accepted operations leave S5 after a random delay and in any order, as
  // replays and parks allow. A clean or clean-invalidate visit may ask to come
  // back from a later way.
  typedef struct {
    int unsigned set;
    int unsigned way;
    longint      due;
  } op_t;

  op_t            in_pipe  [$];
  mnd_maint_cmd_t current;
  bit             walking;
  int unsigned    ready_percent;
  int unsigned    again_percent;
  int unsigned    outstanding;
  int unsigned    max_outstanding;
  int unsigned    offers_seen;
  int unsigned    revisits_seen;

  logic           result_valid;
  logic [SET_W-1:0] result_set;
  logic           result_again;
  logic [WAY_W-1:0] result_next_way;

  assign walk.result_valid    = result_valid;
  assign walk.result_set      = result_set;
  assign walk.result_again    = result_again;
  assign walk.result_next_way = result_next_way;

  always @(posedge clk) begin
    if (!rst_n) begin
      inject.ready <= 1'b0;
    end else begin
      inject.ready <= ($urandom_range(99) < ready_percent);
    end
  end

  // Offer check and acceptance
  always @(posedge clk) begin
    if (rst_n && inject.valid && inject.ready) begin
      op_t op;
      if (!walking) fail("operation offered with no walk");
      if (inject.op.op != OP_MAINT) fail($sformatf("offer of op %0d", inject.op.op));
      if (inject.op.maint_op != current.op) fail("offer carries another maintenance op");
      if (inject.op.set >= NUM_SETS) fail($sformatf("offer of set %0d", inject.op.set));
      else if (inject.op.way == '0) begin
        if (first_left[inject.op.set] == 0) begin
          fail($sformatf("set %0d visited but not selected, or twice", inject.op.set));
        end else begin
          first_left[inject.op.set]--;
        end
      end else if (revisit_owed[inject.op.set][inject.op.way] == 0) begin
        fail($sformatf("revisit of set %0d from way %0d not asked for", inject.op.set,
                       inject.op.way));
      end else begin
        revisit_owed[inject.op.set][inject.op.way]--;
        revisits_seen++;
      end
      op.set = inject.op.set;
      op.way = inject.op.way;
      op.due = cycle + $urandom_range(4, 40);
      in_pipe.push_back(op);
      offers_seen++;
    end
  end

  // Results, at most one per cycle
  longint last_result_cycle;

  always @(posedge clk) begin
    result_valid    <= 1'b0;
    result_again    <= 1'b0;
    result_set      <= '0;
    result_next_way <= '0;
    if (!rst_n) begin
      in_pipe.delete();
    end else begin
      int  pick;
      op_t op;
      pick = -1;
      foreach (in_pipe[i]) begin
        if (in_pipe[i].due <= cycle && (pick < 0 || $urandom_range(1) == 0)) pick = i;
      end
      if (pick >= 0) begin
        op = in_pipe[pick];
        in_pipe.delete(pick);
        result_valid <= 1'b1;
        result_set   <= SET_W'(op.set);
        if (current.op != MAINT_INVALIDATE && op.way < MAX_WAYS - 1 &&
            $urandom_range(99) < again_percent) begin
          int unsigned next;
          next = $urandom_range(op.way + 1, MAX_WAYS - 1);
          result_again    <= 1'b1;
          result_next_way <= WAY_W'(next);
          revisit_owed[op.set][next]++;
        end
        last_result_cycle <= cycle + 1;
      end
    end
  end

  // Operations between acceptance and result, against the walker's depth
  always @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= 0;
    end else begin
      int unsigned next;
      next = outstanding + int'(inject.valid && inject.ready) - int'(result_valid);
      outstanding <= next;
      if (next > max_outstanding) max_outstanding <= next;
      if (next > WALK_DEPTH) fail($sformatf("%0d operations in flight", next));
    end
  end

  // ==========================================================================
  // MSHR stand-in and the done condition
  // ==========================================================================
  // Entries turn busy and free at random. The walk may end only once every
  // entry busy in the cycle after its last result has been seen free.
  logic [NUM_MSHRS-1:0] busy;
  logic [NUM_MSHRS-1:0] owed;
  bit                   owed_known;
  int unsigned          hold_percent;
  longint               command_cycle;

  assign walk.mshr_busy = busy;
  assign walk.write_pending = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      busy <= '0;
    end else begin
      for (int e = 0; e < NUM_MSHRS; e++) begin
        if (busy[e]) begin
          if ($urandom_range(99) >= hold_percent) busy[e] <= 1'b0;
        end else if ($urandom_range(99) < 6) begin
          busy[e] <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      owed       <= '0;
      owed_known <= 1'b0;
    end else begin
      // A walk with no visit takes its snapshot three cycles after the
      // command, behind its two setup cycles
      if (walking && !owed_known && ((first_total == 0 && cycle == command_cycle + 3) ||
          (first_total != 0 && in_pipe.size() == 0 && !result_valid &&
           first_total_left() == 0 && revisits_left() == 0 && !inject.valid &&
           cycle == last_result_cycle + 1))) begin
        owed       <= busy;
        owed_known <= 1'b1;
      end else if (owed_known) begin
        owed <= owed & busy;
      end
      if (!walking) begin
        owed_known <= 1'b0;
      end
    end
  end

  function automatic int unsigned first_total_left();
    int unsigned total = 0;
    foreach (first_left[s]) total += first_left[s];
    return total;
  endfunction

  function automatic int unsigned revisits_left();
    int unsigned total = 0;
    foreach (revisit_owed[s, w]) total += revisit_owed[s][w];
    return total;
  endfunction

  // ==========================================================================
  // Commands
  // ==========================================================================
  function automatic mnd_maint_cmd_t random_command();
    mnd_maint_cmd_t  cmd;
    longint unsigned base;
    longint unsigned length;
    cmd      = '0;
    cmd.op   = mnd_maint_op_e'($urandom_range(2));
    cmd.kind = mnd_maint_kind_e'($urandom_range(3));
    cmd.part = PART_W'($urandom());
    cmd.way  = WAY_W'($urandom());
    cmd.set  = SET_W'($urandom_range(NUM_SETS + 8));
    base     = {$urandom(), $urandom()} & ((longint'(1) << LINE_ADDR_W) - 1);
    case ($urandom_range(5))
      0: length = 0;
      1: length = $urandom_range(NUM_SETS - 2, NUM_SETS + 2);
      2: length = longint'($urandom_range(4)) * NUM_SETS + $urandom_range(3);
      3: length = $urandom_range(1, NUM_SETS);
      default: length = $urandom_range(1, NUM_SETS / 4);
    endcase
    if ($urandom_range(7) == 0) begin
      // Limit below base selects nothing
      cmd.base  = LINE_ADDR_W'(base + 5);
      cmd.limit = LINE_ADDR_W'(base);
    end else begin
      if (base + length >= (longint'(1) << LINE_ADDR_W)) base = base - length - 1;
      cmd.base  = LINE_ADDR_W'(base);
      cmd.limit = LINE_ADDR_W'(base + length);
    end
    return cmd;
  endfunction

  int unsigned walks_done;
  int unsigned sets_visited;

  task automatic run_command(mnd_maint_cmd_t cmd, bit reset_midway);
    longint start;
    longint freed_cycle;
    int unsigned reset_after;

    while (!maint.ready) @(posedge clk);
    expect_visits(cmd);
    sets_visited += first_total;
    current       = cmd;
    walking       = 1'b1;
    maint.valid <= 1'b1;
    maint.cmd   <= cmd;
    @(posedge clk);
    command_cycle = cycle;
    maint.valid <= 1'b0;
    maint.cmd   <= '0;
    start = cycle;
    reset_after = $urandom_range(5, 200);
    freed_cycle = -1;

    forever begin
      @(posedge clk);
      if (reset_midway && cycle - start == reset_after) begin
        rst_n <= 1'b0;
        repeat ($urandom_range(2, 4)) @(posedge clk);
        rst_n <= 1'b1;
        walking = 1'b0;
        @(posedge clk);
        if (!maint.ready) fail("walker not ready after reset");
        if (inject.valid) fail("walker offers an operation after reset");
        return;
      end
      if (owed_known && owed == '0 && freed_cycle < 0) freed_cycle = cycle;
      if (maint.done) begin
        if (!owed_known) fail("done before every visit left S5");
        else if (owed != '0) fail($sformatf("done with MSHRs %h still owed", owed));
        if (first_total_left() != 0) fail("done with sets not visited");
        if (revisits_left() != 0) fail("done with revisits not made");
        walks_done++;
        walking = 1'b0;
        @(posedge clk);
        if (maint.done) fail("done held for two cycles");
        return;
      end
      if (freed_cycle >= 0 && cycle - freed_cycle > DONE_SLACK) begin
        fail("no done after the owed MSHRs freed");
        walking = 1'b0;
        return;
      end
    end
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    mnd_maint_cmd_t cmd;
    cycle             = 0;
    errors            = 0;
    walking           = 1'b0;
    ready_percent     = 70;
    again_percent     = 25;
    hold_percent      = 90;
    max_outstanding   = 0;
    offers_seen       = 0;
    revisits_seen     = 0;
    walks_done        = 0;
    sets_visited      = 0;
    last_result_cycle = -10;
    command_cycle     = -10;
    current           = '0;
    maint.valid       = 1'b0;
    maint.cmd         = '0;
    rst_n             = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Fixed cases: whole set range from a range just that long, a range
    // one line shorter, one line, a wrap past the top set, set and way
    // beyond the build
    cmd       = '0;
    cmd.op    = MAINT_CLEAN;
    cmd.kind  = MAINT_BY_RANGE;
    cmd.base  = LINE_ADDR_W'(5);
    cmd.limit = LINE_ADDR_W'(5 + NUM_SETS - 1);
    run_command(cmd, 1'b0);
    cmd.limit = LINE_ADDR_W'(5 + NUM_SETS - 2);
    run_command(cmd, 1'b0);
    cmd.limit = LINE_ADDR_W'(5);
    run_command(cmd, 1'b0);
    cmd.base  = LINE_ADDR_W'(3 * NUM_SETS - 2);
    cmd.limit = LINE_ADDR_W'(3 * NUM_SETS + 2);
    run_command(cmd, 1'b0);
    cmd.kind  = MAINT_BY_SET_WAY;
    cmd.set   = SET_W'(NUM_SETS);
    run_command(cmd, 1'b0);

    for (int n = 0; n < COMMANDS; n++) begin
      ready_percent = $urandom_range(20, 100);
      again_percent = $urandom_range(0, 60);
      hold_percent  = $urandom_range(50, 97);
      run_command(random_command(), ($urandom_range(9) == 0));
    end

    repeat (20) @(posedge clk);
    if (max_outstanding != WALK_DEPTH) begin
      fail($sformatf("at most %0d operations in flight, the walker allows %0d", max_outstanding,
                     WALK_DEPTH));
    end
    $display("walker: %0d walks done, %0d sets visited, %0d offers, %0d revisits", walks_done,
             sets_visited, offers_seen, revisits_seen);
    if (walks_done < COMMANDS / 2) fail("too few walks completed");
    if (revisits_seen == 0) fail("no revisit exercised");
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "%0d errors", errors);
    $finish;
  end

endmodule

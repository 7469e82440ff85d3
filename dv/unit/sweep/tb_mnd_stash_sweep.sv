// ============================================================================
// tb_mnd_stash_sweep.sv : aging sweep unit testbench
// ============================================================================

module tb_mnd_stash_sweep;
  import mnd_pkg::*;

  localparam int unsigned NUM_SETS = 16;
  localparam int unsigned OUTSTANDING = 2;
  localparam int unsigned PENDING_MAX = 15;
  localparam int unsigned WATCHDOG_CYCLES = 200000;

  logic                 clk;
  logic                 rst_n;
  logic [NUM_PARTS-1:0] epoch_pulse;
  logic                 visited;
  int                   cycle;
  int unsigned          errors;

  mnd_inject_if sweep ();

  mnd_stash_sweep #(
      .NUM_SETS   (NUM_SETS),
      .OUTSTANDING(OUTSTANDING)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .epoch_pulse(epoch_pulse),
      .inject     (sweep.src),
      .visited    (visited)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: sweep test still running after %0d cycles", WATCHDOG_CYCLES);
  end

  // ==========================================================================
  // Scheduler stand-in
  // ==========================================================================
  // Accepts with a chosen probability and passes each accepted operation
  // through S4 in order after a random delay.
  int          ready_percent;
  int          issue_delay_max;
  bit          issue_hold;
  int          issue_at        [$];
  mnd_inject_t accepted_ops    [$];
  int          in_scheduler;

  always @(negedge clk) begin
    sweep.ready <= rst_n && ($urandom_range(1, 100) <= ready_percent);
    visited     <= rst_n && !issue_hold && issue_at.size() != 0 && issue_at[0] <= cycle + 1;
  end

  // Updated after the model has looked at the cycle, see below
  task automatic scheduler_step();
    if (visited) begin
      void'(issue_at.pop_front());
      in_scheduler--;
    end
    if (sweep.valid && sweep.ready) begin
      issue_at.push_back(cycle + $urandom_range(1, issue_delay_max));
      in_scheduler++;
    end
    if (in_scheduler > int'(OUTSTANDING)) begin
      $error("%0d sweep operations in the scheduler, at most %0d", in_scheduler, OUTSTANDING);
      errors++;
    end
    if (in_scheduler < 0) begin
      $error("sweep visit without an accepted operation");
      errors++;
    end
  endtask

  // ==========================================================================
  // Model
  // ==========================================================================
  // Boundaries wait per partition, saturating at 15. A pass takes one
  // boundary of each waiting partition in the cycle before its first offer;
  // a boundary of that same cycle waits for the next pass.
  int                   pending       [NUM_PARTS];
  logic [NUM_PARTS-1:0] pulse_last;
  bit                   in_pass;
  int                   next_set;
  logic [NUM_PARTS-1:0] pass_parts;
  int                   passes;
  int                   passes_of     [NUM_PARTS];
  int                   offers_seen;

  function automatic void take_pulses(input logic [NUM_PARTS-1:0] pulses);
    for (int p = 0; p < NUM_PARTS; p++) begin
      if (pulses[p] && pending[p] < int'(PENDING_MAX)) pending[p]++;
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (pending[p]) pending[p] = 0;
      issue_at.delete();
      in_scheduler = 0;
      pulse_last = '0;
      in_pass    = 1'b0;
      next_set   = 0;
    end else begin
      // Cycle before: a pass that offers now took its boundaries then
      if (sweep.valid && !in_pass) begin
        logic [NUM_PARTS-1:0] expected;
        expected = '0;
        for (int p = 0; p < NUM_PARTS; p++) expected[p] = (pending[p] != 0);
        if (sweep.op.set != '0 || sweep.op.sweep_parts != expected || expected == '0) begin
          $error("pass starts at set %0d for partitions %b, model %b", sweep.op.set,
                 sweep.op.sweep_parts, expected);
          errors++;
        end
        for (int p = 0; p < NUM_PARTS; p++) begin
          if (expected[p]) begin
            pending[p]--;
            passes_of[p]++;
          end
        end
        in_pass    = 1'b1;
        next_set   = 0;
        pass_parts = expected;
        passes++;
      end
      take_pulses(pulse_last);
      pulse_last = epoch_pulse;

      // This cycle's offer
      if (sweep.valid) begin
        offers_seen++;
        if (!in_pass || sweep.op.op != OP_SWEEP || int'(sweep.op.set) != next_set ||
            sweep.op.sweep_parts != pass_parts) begin
          $error("sweep offer of set %0d for %b, model set %0d for %b (in pass %0d)",
                 sweep.op.set, sweep.op.sweep_parts, next_set, pass_parts, in_pass);
          errors++;
        end
        if (sweep.ready) begin
          next_set++;
          if (next_set == int'(NUM_SETS)) in_pass = 1'b0;
        end
      end else if (in_pass && in_scheduler < int'(OUTSTANDING)) begin
        $error("sweep idle in a pass with a credit free");
        errors++;
      end
      scheduler_step();
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  task automatic pulse(input logic [NUM_PARTS-1:0] parts);
    @(negedge clk);
    epoch_pulse = parts;
    @(negedge clk);
    epoch_pulse = '0;
  endtask

  task automatic wait_idle(input int limit);
    int quiet;
    quiet = 0;
    for (int i = 0; i < limit && quiet < 40; i++) begin
      @(posedge clk);
      quiet = (sweep.valid || in_pass || in_scheduler != 0) ? 0 : quiet + 1;
    end
    if (quiet < 40) begin
      $error("sweep still busy after %0d cycles", limit);
      errors++;
    end
    foreach (pending[p]) begin
      if (pending[p] != 0) begin
        $error("partition %0d still has %0d boundaries waiting", p, pending[p]);
        errors++;
      end
    end
  endtask

  task automatic expect_passes(input int count, input string why);
    if (passes != count) begin
      $error("%s: %0d passes, expected %0d", why, passes, count);
      errors++;
    end
    passes = 0;
  endtask

  initial begin
    errors          = 0;
    cycle           = 0;
    passes          = 0;
    offers_seen     = 0;
    ready_percent   = 100;
    issue_delay_max = 1;
    issue_hold      = 1'b0;
    epoch_pulse     = '0;
    sweep.ready     = 1'b0;
    visited         = 1'b0;
    foreach (passes_of[p]) passes_of[p] = 0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Nothing happens without a boundary
    repeat (50) @(posedge clk);
    expect_passes(0, "no boundary");

    // One boundary, one pass over every set
    pulse(8'h04);
    wait_idle(400);
    expect_passes(1, "one boundary");

    // Boundaries of two partitions in one cycle share a pass
    pulse(8'h21);
    wait_idle(400);
    expect_passes(1, "two partitions in one cycle");

    // A second boundary during a pass starts one more pass after it
    pulse(8'h02);
    repeat (6) @(posedge clk);
    pulse(8'h42);
    wait_idle(800);
    expect_passes(2, "second boundary during a pass");
    if (passes_of[1] != 2 || passes_of[6] != 1) begin
      $error("partition 1 swept %0d times and partition 6 %0d times, expected 2 and 1",
             passes_of[1], passes_of[6]);
      errors++;
    end

    // A scheduler that issues nothing holds the sweep at two operations
    issue_hold = 1'b1;
    pulse(8'h10);
    repeat (40) @(posedge clk);
    if (in_scheduler != int'(OUTSTANDING)) begin
      $error("%0d sweep operations wait in a stalled scheduler, expected %0d", in_scheduler,
             OUTSTANDING);
      errors++;
    end
    // Twenty boundaries while stalled: fifteen wait, the rest are dropped
    for (int i = 0; i < 20; i++) pulse(8'h08);
    issue_hold = 1'b0;
    wait_idle(20000);
    expect_passes(16, "fifteen boundaries waiting behind a stalled pass");
    if (passes_of[3] != 15) begin
      $error("partition 3 swept %0d times after 20 boundaries, expected 15", passes_of[3]);
      errors++;
    end

    // Random boundaries, acceptance and issue delays
    ready_percent   = 40;
    issue_delay_max = 12;
    for (int i = 0; i < 6000; i++) begin
      @(negedge clk);
      for (int p = 0; p < NUM_PARTS; p++) epoch_pulse[p] = ($urandom_range(0, 299) == 0);
    end
    @(negedge clk);
    epoch_pulse = '0;
    wait_idle(60000);
    $display("random: %0d passes", passes);
    if (passes < 20) begin
      $error("random phase too thin: %0d passes", passes);
      errors++;
    end

    // Reset in the middle of a pass leaves the unit idle
    ready_percent = 100;
    pulse(8'hFF);
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (50) @(posedge clk);
    if (sweep.valid) begin
      $error("sweep offers after a reset with no boundary");
      errors++;
    end

    $display("sweep: %0d offers seen", offers_seen);
    if (errors != 0) $fatal(1, "sweep test failed with %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule

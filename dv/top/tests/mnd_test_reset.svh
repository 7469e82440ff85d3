// ============================================================================
// mnd_test_reset.svh : reset under traffic and accesses right after reset
// ============================================================================

// Reset in the middle of random traffic.  Requesters and memories are reset
// with the block, and the reference image becomes what the memories hold,
// because dirty lines in the cache are lost.  After initialization the
// settings are programmed again and traffic resumes, ending with a read of
// every line.
task automatic test_reset_traffic();
  mnd_traffic traffic = make_footprint(32, 24);
  int count = 150;
  void'($value$plusargs("TXNS=%d", count));
  standard_setup();
  set_memories(10, 60, 85, 5);
  set_requesters(80, 10, 2);
  for (int round = 0; round < 2; round++) begin
    stop_traffic = 1'b0;
    fork
      run_mix(traffic, 100000, 24, 4);
    join_none
    repeat (1500 + $urandom_range(1500)) @(posedge clk);
    stop_traffic = 1'b1;
    @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    model.reset();
    repeat (6) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    model.resync_from_memories();
    wait fork;
    standard_setup();
  end
  stop_traffic = 1'b0;
  run_mix(traffic, count, 24, 4);
  set_requesters(100, 0, 0);
  readback_sweep();
endtask

// Every STATUS read of reset_first is checked against the exact cycle of
// INIT_DONE: set from cycle NUM_SETS + 3 after reset, the cycle in which the
// ports can first accept, and clear before it.
bit     init_watch = 1'b0;
longint init_setup_cycle = -1;
int     init_reads_checked = 0;

always @(posedge clk) begin
  if (init_watch && rst_n && psel && !penable && !pwrite && int'(paddr) == regs("MND_STATUS")) begin
    init_setup_cycle <= cycle;
  end
  if (init_watch && rst_n && psel && penable && !pwrite && pready === 1'b1 &&
      int'(paddr) == regs("MND_STATUS") && init_setup_cycle >= reset_release_cycle) begin
    bit expected;
    bit actual;
    expected = init_setup_cycle - reset_release_cycle >= NUM_SETS + 3;
    actual   = (prdata & regs("MND_STATUS_INIT_DONE")) != 0;
    init_reads_checked++;
    if (actual != expected) begin
      tb_error($sformatf(
               "reset_first: STATUS read with its setup phase in cycle %0d after reset returned INIT_DONE %0b, expected %0b",
               init_setup_cycle - reset_release_cycle,
               actual,
               expected
               ));
    end
  end
end

// After each reset every port offers a read and a write in the first cycle a
// requester may drive VALID, while the register file is polled from the first
// cycle after reset.  No port may accept before STATUS.INIT_DONE reads one,
// which takes at least one cycle per set, and the accesses then complete with
// the right data.
task automatic test_reset_first();
  init_watch = 1'b1;
  for (int round = 0; round < 3; round++) begin
    longint      last_not_done = -1;
    longint      first_done = -1;
    int unsigned status;
    mnd_axi_txn  txns                [$];
    line_addr_t  line = fresh_line();

    if (round == 2) begin
      // Third round: the reset lands in traffic from the previous round
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int k = 0; k < 8; k++) send(p, make_line_write(addr_of(fresh_line()), k, 0));
      end
      repeat (20) @(posedge clk);
    end

    @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    model.reset();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(negedge clk);
    model.resync_from_memories();
    for (int p = 0; p < NUM_PORTS; p++) begin
      mnd_axi_txn read_txn = make_line_read(addr_of(line) + addr_t'(p * 64 * 131), 1, 0);
      mnd_axi_txn write_txn = make_line_write(addr_of(line) + addr_t'(p * 64 * 131 + 64), 2, 0);
      send(p, read_txn);
      send(p, write_txn);
      txns.push_back(read_txn);
      txns.push_back(write_txn);
    end

    // Each round polls at another phase, so the reads meet the INIT_DONE edge
    // at different offsets
    repeat (round) @(posedge clk);
    do begin
      apb_read(regs("MND_STATUS"), status);
      if ((status & regs("MND_STATUS_INIT_DONE")) == 0) last_not_done = cycle;
      else first_done = cycle;
    end while (first_done < 0 && cycle - reset_release_cycle < NUM_SETS * 4 + 2000);

    foreach (txns[i]) wait_txn(txns[i]);
    require(first_done >= 0, "reset_first: STATUS.INIT_DONE never read one");
    // The value of a read may be a cycle old when the read completes, so an
    // accept in the completion cycle of the last zero read is allowed
    require(first_accept_cycle >= last_not_done, $sformatf(
            "reset_first: request accepted at cycle %0d, STATUS.INIT_DONE still read zero at cycle %0d",
            first_accept_cycle,
            last_not_done
            ));
    require(first_accept_cycle - reset_release_cycle == NUM_SETS + 3, $sformatf(
            "reset_first: request accepted in cycle %0d after reset, expected cycle %0d",
            first_accept_cycle - reset_release_cycle,
            NUM_SETS + 3
            ));
    $display(
        "reset round %0d: released at cycle %0d, INIT_DONE read at %0d, first request accepted at %0d",
        round, reset_release_cycle, first_done, first_accept_cycle);
    send(0, make_line_read(addr_of(line) + 64, 3, 0));
    wait_all_idle();
  end
  init_watch = 1'b0;
  require(init_reads_checked >= 6, $sformatf("reset_first: only %0d STATUS reads checked",
                                             init_reads_checked));
endtask

// ============================================================================
// Power-up with a short reset
// ============================================================================

// The block powers up from the random state of the two-state part, RAM rows
// included, and rst_n is low for +RESET_EDGES rising edges only (1 by
// default).  No AXI request is sent.  Every interrupt is enabled in the first
// APB transfer, and irq is watched at every edge from the end of reset.  Well
// after INIT_DONE the error log, IRQ_STATUS, every counter and every poison
// entry must still read their reset value of zero.
localparam int unsigned POWERUP_MARGIN = 512;
localparam int unsigned POWERUP_SAMPLE_ROWS = 8;

int unsigned powerup_edges = 1;
int unsigned powerup_low_seen = 0;
bit          powerup_released = 1'b0;
bit          irq_watch = 1'b0;
longint      irq_first_high = -1;

// The port rules check irq up to the first edge that samples rst_n high, and
// this watch takes over from the next edge
always @(posedge clk) begin
  if (!powerup_released) begin
    if (!rst_n) powerup_low_seen++;
    else powerup_released = 1'b1;
  end
  if (irq_watch && rst_n && high_edges != 0 && irq !== 1'b0 && irq_first_high < 0) begin
    irq_first_high = cycle;
  end
end

// rst_n starts low at time 0, so it is sampled low by the first edges alone.
// The registers of the block hold their start values until the reset reaches
// them RESET_STAGES edges later, so the monitors of the taps stay off until
// then, as after the reset pulse of the stress test.
task automatic power_up_reset();
  void'($value$plusargs("RESET_EDGES=%d", powerup_edges));
  repeat (powerup_edges) @(posedge clk);
  monitors_on = 1'b0;
  rst_n <= 1'b1;
  @(negedge clk);
  fork
    begin
      repeat (RESET_STAGES + 1) @(posedge clk);
      monitors_on = 1'b1;
    end
  join_none
  @(posedge clk);
endtask

// The random start must reach the RAM rows too.  A tile whose sampled rows
// hold an unknown bit, or only equal bits, means the run has no random start
// state and cannot show the failure.
function automatic void check_random_rams(ref string findings[$]);
  string ram;
  int    tile_count = 0;
  if (!mnd_inject_pkg::tiles.first(ram)) begin
    findings.push_back("no RAM tile registered");
    return;
  end
  do begin
    mnd_inject_pkg::mnd_macro_handle ram_tiles[$] = mnd_inject_pkg::tiles[ram];
    foreach (ram_tiles[i]) begin
      mnd_inject_pkg::mnd_macro_handle tile = ram_tiles[i];
      int unsigned ones = 0;
      int unsigned bits = 0;
      bit          unknown = 1'b0;
      for (int unsigned row = tile.depth - POWERUP_SAMPLE_ROWS; row < tile.depth; row++) begin
        mnd_inject_pkg::macro_row_t value = tile.peek(row);
        for (int b = 0; b < tile.width; b++) begin
          if ($isunknown(value[b])) unknown = 1'b1;
          else if (value[b]) ones++;
          bits++;
        end
      end
      if (unknown || ones == 0 || ones == bits) begin
        findings.push_back($sformatf("RAM tile %s starts with %0d ones of %0d bits%s", tile.path,
                                     ones, bits, unknown ? " and unknown bits" : ""));
      end
      tile_count++;
    end
  end while (mnd_inject_pkg::tiles.next(ram));
  $display("powerup_short_reset: %0d RAM tiles sampled at power-up", tile_count);
endfunction

task automatic expect_zero(string name, int unsigned address, ref string findings[$]);
  int unsigned value;
  apb_read(address, value);
  if (value != 0) findings.push_back($sformatf("%s reads %08h", name, value));
endtask

function automatic string errlog_fields(int unsigned value);
  return $sformatf(
      "VALID %0d OVERFLOW %0d KIND %0d SLICE %0d PART %0d WAY %0d SET %0d",
      (value & regs("MND_ERRLOG_VALID")) != 0,
      (value & regs("MND_ERRLOG_OVERFLOW")) != 0,
      (value >> regs("MND_ERRLOG_KIND_SHIFT")) & regs("MND_ERRLOG_KIND_MASK"),
      (value >> regs("MND_ERRLOG_SLICE_SHIFT")) & regs("MND_ERRLOG_SLICE_MASK"),
      (value >> regs("MND_ERRLOG_PART_SHIFT")) & regs("MND_ERRLOG_PART_MASK"),
      (value >> regs("MND_ERRLOG_WAY_SHIFT")) & regs("MND_ERRLOG_WAY_MASK"),
      (value >> regs("MND_ERRLOG_SET_SHIFT")) & regs("MND_ERRLOG_SET_MASK")
  );
endfunction

task automatic test_powerup_short_reset();
  string       findings[$];
  string       counters[$] = '{"HIT", "MISS", "BYPASS", "PROT_OVERFLOW", "ERR_CORR", "ERR_UNCORR"};
  string       pf_counters[$] = '{"ISSUED", "PRESENT", "FILLED", "DROPPED", "USEFUL"};
  int unsigned enable = regs("MND_IRQ_ERR_UNCORR") | regs("MND_IRQ_LOST_DATA") |
      regs("MND_IRQ_POISON_FULL") | regs("MND_IRQ_MAINT_DONE") | regs("MND_IRQ_MEM_RESP");
  int unsigned busy = regs("MND_STATUS_DRAIN_BUSY") | regs("MND_STATUS_REMAP_BUSY") |
      regs("MND_STATUS_MAINT_BUSY") | regs("MND_STATUS_POISON_FULL");
  int unsigned value;
  longint      init_cycle;

  require(powerup_low_seen == powerup_edges, $sformatf(
          "powerup_short_reset: rst_n sampled low at %0d edges, %0d asked",
          powerup_low_seen,
          powerup_edges
          ));
  check_random_rams(findings);

  // Interrupts on at once
  irq_watch = 1'b1;
  apb_write(regs("MND_IRQ_ENABLE"), enable);

  // Initialization and margin
  wait_init_done();
  init_cycle = cycle - reset_release_cycle;
  repeat (POWERUP_MARGIN) @(posedge clk);
  $display("powerup_short_reset: rst_n sampled low at %0d edge(s), INIT_DONE read by cycle %0d, then %0d idle cycles",
           powerup_edges, init_cycle, POWERUP_MARGIN);

  // Status and interrupt
  apb_read(regs("MND_STATUS"), value);
  if ((value & regs("MND_STATUS_INIT_DONE")) == 0 || (value & busy) != 0) begin
    findings.push_back($sformatf("STATUS reads %08h", value));
  end
  apb_read(regs("MND_IRQ_ENABLE"), value);
  if (value != enable) begin
    findings.push_back($sformatf("IRQ_ENABLE reads %08h, written %08h", value, enable));
  end
  expect_zero("IRQ_STATUS", regs("MND_IRQ_STATUS"), findings);

  // Error log
  apb_read(regs("MND_ERRLOG_STATUS"), value);
  if (value != 0) begin
    findings.push_back($sformatf("ERRLOG_STATUS reads %08h (%s)", value, errlog_fields(value)));
  end
  expect_zero("ERRLOG_ADDR_LO", regs("MND_ERRLOG_ADDR_LO"), findings);
  expect_zero("ERRLOG_ADDR_HI", regs("MND_ERRLOG_ADDR_HI"), findings);

  // Counters of every partition
  for (int p = 0; p < NUM_PARTS; p++) begin
    foreach (counters[c]) begin
      expect_zero($sformatf("partition %0d %s", p, counters[c]),
                  mnd_cnt_reg(p, regs({"MND_CNT_", counters[c]})), findings);
    end
    foreach (pf_counters[c]) begin
      expect_zero($sformatf("partition %0d PF_%s", p, pf_counters[c]),
                  mnd_pf_cnt_reg(p, regs({"MND_PF_CNT_", pf_counters[c]})), findings);
    end
  end

  // Poison tables
  for (int s = 0; s < NUM_SLICES; s++) begin
    for (int e = 0; e < regs("MND_POISON_ENTRIES"); e++) begin
      expect_zero($sformatf("slice %0d POISON_LO[%0d]", s, e),
                  mnd_poison_reg(s, e, regs("MND_POISON_LO")), findings);
      expect_zero($sformatf("slice %0d POISON_HI[%0d]", s, e),
                  mnd_poison_reg(s, e, regs("MND_POISON_HI")), findings);
    end
  end

  irq_watch = 1'b0;
  if (irq_first_high >= 0) begin
    findings.push_back($sformatf("irq high in cycle %0d after reset",
                                 irq_first_high - reset_release_cycle));
  end

  foreach (findings[i]) $display("powerup_short_reset: %s", findings[i]);
  if (findings.size() != 0) begin
    tb_error($sformatf("powerup_short_reset: %0d findings after power-up with rst_n low at %0d edge(s), first: %s",
                       findings.size(), powerup_edges, findings[0]));
  end
endtask

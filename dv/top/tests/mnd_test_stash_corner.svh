// ============================================================================
// mnd_test_stash_corner.svh : stash corner cases against the line model
// ============================================================================

task automatic wait_serialized(mnd_axi_txn txn, string what);
  longint start = cycle;
  while (record_of(txn).cycle < 0) begin
    @(posedge clk);
    if (cycle - start > 2000) begin
      tb_error($sformatf("%s: %s not serialized after 2000 cycles", what, txn.describe()));
      return;
    end
  end
endtask

// ============================================================================
// Stash against a read miss in flight
// ============================================================================

// The memory latency keeps each fill in flight while the second request
// meets it.  The reader count is seen through behaviour only: misses of the
// owner partition push every unprotected line of its ways out of the set,
// and an owner read, which takes no reader, then tells whether the line was
// kept.
task automatic test_stash_inflight();
  int         isp = role_port(PROFILE_ISP);
  int         npu = role_port(PROFILE_NPU);
  int         slice = NUM_SLICES - 1;
  line_addr_t line;
  mnd_axi_txn first;
  mnd_axi_txn second;
  mnd_axi_txn third;

  stash_setup(4, 3);
  set_memories(150, 150, 100, 0);

  // NPU read miss, then a full stash that merges into its fill, then an NPU
  // read after the stash
  line   = set_line(slice, 10, 0);
  first  = make_line_read(addr_of(line), 1, READER_PART);
  second = make_stash(addr_of(line), 1, STASH_PART, 2);
  third  = make_line_read(addr_of(line), 3, READER_PART);
  send_watched(npu, first);
  wait_serialized(first, "stash_inflight");
  send_watched(isp, second);
  wait_serialized(second, "stash_inflight");
  send_watched(npu, third);
  wait_all_idle();
  expect_outcome(npu, first, SER_MISS_ALLOC, "stash_inflight, read before the stash");
  expect_outcome(isp, second, SER_MISS_MERGE, "stash_inflight, stash into the read's fill");
  require(record_of(second).stash, "stash_inflight: the merged stash was not recorded as a stash");

  // The line belongs to the NPU partition and is unprotected
  press_set(slice, 10, READER_PART, npu, 32);
  probe_line(line, READER_PART, npu, 1'b0, "stash_inflight, stash merged into another partition's fill");

  // Partial stash with one reader, then an NPU read that merges into its
  // fill and takes the reader when the fill completes
  line   = set_line(slice, 11, 0);
  first  = make_stash(addr_of(line), 1, STASH_PART, 4, 1'b0);
  second = make_line_read(addr_of(line), 5, READER_PART);
  send_watched(isp, first);
  wait_serialized(first, "stash_inflight");
  send_watched(npu, second);
  wait_all_idle();
  expect_outcome(isp, first, SER_MISS_ALLOC, "stash_inflight, partial stash");
  expect_outcome(npu, second, SER_MISS_MERGE, "stash_inflight, read into the stash's fill");
  press_set(slice, 11, STASH_PART, isp, 32);
  probe_line(line, STASH_PART, isp, 1'b0, "stash_inflight, merged read took the only reader");

  // Two readers: the merged read leaves one, so the line stays until a hit
  // of the NPU takes the last
  line   = set_line(slice, 12, 0);
  first  = make_stash(addr_of(line), 2, STASH_PART, 6, 1'b0);
  second = make_line_read(addr_of(line), 7, READER_PART);
  send_watched(isp, first);
  wait_serialized(first, "stash_inflight");
  send_watched(npu, second);
  wait_all_idle();
  expect_outcome(npu, second, SER_MISS_MERGE, "stash_inflight, read into the stash's fill");
  press_set(slice, 12, STASH_PART, isp, 32);
  probe_line(line, STASH_PART, isp, 1'b1, "stash_inflight, one of two readers left");
  third = make_line_read(addr_of(line), 8, READER_PART);
  run_watched(npu, third);
  expect_outcome(npu, third, SER_HIT, "stash_inflight, last reader");
  press_set(slice, 12, STASH_PART, isp, 32);
  probe_line(line, STASH_PART, isp, 1'b0, "stash_inflight, after the last reader");

  // Never read: kept until the owner's third boundary (MAX_AGE 3)
  line  = set_line(slice, 13, 0);
  first = make_stash(addr_of(line), 3, STASH_PART, 9);
  run_watched(isp, first);
  expect_outcome(isp, first, SER_MISS_ALLOC, "stash_inflight, stash never read");
  for (int boundary = 1; boundary <= 3; boundary++) begin
    epoch_advance(1 << STASH_PART);
    wait_sweep();
    press_set(slice, 13, STASH_PART, isp, 32);
    probe_line(line, STASH_PART, isp, boundary < 3, $sformatf(
               "stash_inflight, unread stash after %0d of MAX_AGE 3 boundaries", boundary));
  end
endtask

// ============================================================================
// Every way of a set protected or filling
// ============================================================================

// Partitioning is off, so ownership keeps no request from a way.  Two
// stashing partitions fill the set up to their caps (6 of 8 and 8 of 8
// ways), and two read misses of the first take its last two ways with the
// memories stalled.  Every later miss and stash to the set must then be
// served without allocating, count as a bypass and return the right data.
task automatic test_stash_full_set();
  int          isp = role_port(PROFILE_ISP);
  int          npu = role_port(PROFILE_NPU);
  int          cpu = role_port(PROFILE_CPU);
  int          slice = NUM_SLICES - 1;
  int          set = 20;
  line_addr_t  lines                [$];
  mnd_axi_txn  fills                [$];
  mnd_axi_txn  late                 [$];
  int          late_port            [$];
  int          parts[3] = '{STASH_PART, THIRD_PART, READER_PART};
  int unsigned bypass_before        [3];
  int unsigned bypass_after         [3];
  int unsigned miss_before;
  int unsigned miss_after;
  int          bypass_expected[3] = '{2, 1, 2};
  mnd_axi_txn  txn;

  wait_init_done();
  program_qos_identity();
  commit_partition(STASH_PART, 16'h00FF, stash_policy(1, 1, 1, 6, 15, 1));
  commit_partition(THIRD_PART, 16'hFF00, stash_policy(1, 1, 1, 8, 15, 2));
  commit_partition(READER_PART, 16'hFFFF, stash_policy(1, 1, 0, 0, 0, 1));
  set_requesters(100, 0, 0);
  set_memories(40, 40, 100, 0);
  lines_of_slice_set(slice, set, 24, 40'h38_0000_0000, lines);

  for (int i = 0; i < 6; i++) run_watched(isp, make_stash(addr_of(lines[i]), 1, STASH_PART, i));
  for (int i = 6; i < 14; i++) run_watched(cpu, make_stash(addr_of(lines[i]), 1, THIRD_PART, i));
  foreach (parts[k]) read_counter(parts[k], "MND_CNT_BYPASS", bypass_before[k]);
  read_counter(STASH_PART, "MND_CNT_MISS", miss_before);

  // Last two ways of the first partition take fills that cannot complete
  extra_bound = 6000;
  update_bound();
  set_stall(1'b1);
  for (int i = 14; i < 16; i++) begin
    txn = make_line_read(addr_of(lines[i]), 20 + i, STASH_PART);
    send_watched(isp, txn);
    fills.push_back(txn);
  end
  foreach (fills[i]) wait_serialized(fills[i], "stash_full_set");
  foreach (fills[i]) expect_outcome(isp, fills[i], SER_MISS_ALLOC, "stash_full_set, fill");

  // Misses and stashes of all three partitions while every way is taken
  late.push_back(make_line_read(addr_of(lines[16]), 40, STASH_PART));
  late_port.push_back(isp);
  late.push_back(make_stash(addr_of(lines[17]), 1, STASH_PART, 41));
  late_port.push_back(isp);
  late.push_back(make_stash(addr_of(lines[18]), 2, THIRD_PART, 42));
  late_port.push_back(cpu);
  late.push_back(make_line_read(addr_of(lines[19]), 43, READER_PART));
  late_port.push_back(npu);
  late.push_back(make_store(addr_of(lines[20]) + 16, 3, 44, READER_PART));
  late_port.push_back(npu);
  foreach (late[i]) send_watched(late_port[i], late[i]);
  foreach (late[i]) wait_serialized(late[i], "stash_full_set");
  foreach (late[i]) begin
    expect_outcome(late_port[i], late[i], SER_BYPASS, "stash_full_set, set full of protected and filling ways");
  end
  set_stall(1'b0);
  wait_all_idle();
  extra_bound = 0;
  update_bound();

  foreach (parts[k]) begin
    read_counter(parts[k], "MND_CNT_BYPASS", bypass_after[k]);
    require(bypass_after[k] - bypass_before[k] == bypass_expected[k], $sformatf(
            "stash_full_set: BYPASS of partition %0d rose by %0d, expected %0d",
            parts[k],
            bypass_after[k] - bypass_before[k],
            bypass_expected[k]
            ));
  end
  read_counter(STASH_PART, "MND_CNT_MISS", miss_after);
  require(miss_after - miss_before == 2, $sformatf(
          "stash_full_set: MISS of partition %0d rose by %0d, expected 2", STASH_PART,
          miss_after - miss_before));

  // Every protected line is still held, and the completed fills left two
  // unprotected ways that a new miss may take
  for (int i = 0; i < 6; i++) probe_line(lines[i], STASH_PART, isp, 1'b1, "stash_full_set, protected");
  for (int i = 6; i < 14; i++) probe_line(lines[i], THIRD_PART, cpu, 1'b1, "stash_full_set, protected");
  txn = make_line_read(addr_of(lines[21]), 45, STASH_PART);
  run_watched(isp, txn);
  expect_outcome(isp, txn, SER_MISS_ALLOC, "stash_full_set, miss after the fills completed");
endtask

// ============================================================================
// Protection cap
// ============================================================================

// Cap 2 of 4 ways: the third stash to a set is unprotected and counted in
// PROT_OVERFLOW.  A cap of 12 acts as 8: of ten stashes in a set of ten ways
// the last two overflow.
task automatic test_stash_cap();
  int          isp = role_port(PROFILE_ISP);
  int          slice = 0;
  line_addr_t  lines   [$];
  int unsigned overflow_before;
  int unsigned overflow_after;
  int unsigned low_before;
  int unsigned high_before;

  stash_setup(2, 15);
  set_memories(30, 30, 100, 0);

  lines_of_slice_set(slice, 30, 3, 40'h38_0000_0000, lines);
  read_counter(STASH_PART, "MND_CNT_PROT_OVERFLOW", overflow_before);
  low_before  = model.lines.overflow_low[STASH_PART];
  high_before = model.lines.overflow_high[STASH_PART];
  foreach (lines[i]) run_watched(isp, make_stash(addr_of(lines[i]), 1, STASH_PART, i));
  read_counter(STASH_PART, "MND_CNT_PROT_OVERFLOW", overflow_after);
  require(model.lines.overflow_low[STASH_PART] - low_before == 1 &&
              model.lines.overflow_high[STASH_PART] - high_before == 1,
          "stash_cap: the model does not expect exactly one overflow at cap 2");
  require(overflow_after - overflow_before == 1, $sformatf(
          "stash_cap: PROT_OVERFLOW rose by %0d for three stashes at cap 2, expected 1",
          overflow_after - overflow_before));
  press_set(slice, 30, STASH_PART, isp, 32);
  probe_line(lines[0], STASH_PART, isp, 1'b1, "stash_cap, first stash under cap 2");
  probe_line(lines[1], STASH_PART, isp, 1'b1, "stash_cap, second stash under cap 2");
  probe_line(lines[2], STASH_PART, isp, 1'b0, "stash_cap, third stash over cap 2");

  // PROT_CAP 12 on ten ways
  commit_partition(STASH_PART, 16'h03FF, stash_policy(1, 0, 1, 12, 15, 1));
  wait_settled();
  lines_of_slice_set(slice, 31, 10, 40'h38_0000_0000, lines);
  read_counter(STASH_PART, "MND_CNT_PROT_OVERFLOW", overflow_before);
  foreach (lines[i]) run_watched(isp, make_stash(addr_of(lines[i]), 1, STASH_PART, i));
  read_counter(STASH_PART, "MND_CNT_PROT_OVERFLOW", overflow_after);
  require(overflow_after - overflow_before == 2, $sformatf(
          "stash_cap: PROT_OVERFLOW rose by %0d for ten stashes at cap 12 (acting as 8), expected 2",
          overflow_after - overflow_before));
  press_set(slice, 31, STASH_PART, isp, 64);
  foreach (lines[i]) begin
    probe_line(lines[i], STASH_PART, isp, i < 8, $sformatf(
               "stash_cap, stash %0d of ten at cap 12", i + 1));
  end
endtask

// ============================================================================
// Aging
// ============================================================================

// Sweep visits of one slice: cycle and set of each OP_SWEEP record
bit     sweep_watch = 1'b0;
int     sweep_slice = 0;
longint sweep_cycles[$];
int     sweep_sets  [$];

always @(posedge clk) begin
  if (rst_n && sweep_watch && ser_valid[sweep_slice] === 1'b1 &&
      ser_rec[sweep_slice].op == OP_SWEEP) begin
    sweep_cycles.push_back(cycle);
    sweep_sets.push_back(int'(ser_rec[sweep_slice].line) % NUM_SETS);
  end
end

task automatic read_epoch(int part, output int unsigned value);
  apb_read(mnd_part_reg(part, regs("MND_PART_EPOCH")), value);
endtask

// Stashes that are never read stay protected until the owner's MAX_AGE-th
// boundary.  Two boundaries written while the first sweep walks the sets
// both count.  MAX_AGE 0 leaves a stash unprotected.
task automatic test_stash_aging();
  int          isp = role_port(PROFILE_ISP);
  line_addr_t  line;
  line_addr_t  low_line;
  line_addr_t  high_line;
  int unsigned epoch_before;
  int unsigned epoch_after;
  longint      second_boundary;
  int unsigned overflow_before;
  int unsigned overflow_after;

  stash_setup(4, 2);
  set_memories(30, 30, 100, 0);

  // MAX_AGE 2, one boundary at a time
  line = set_line(0, 40, 0);
  run_watched(isp, make_stash(addr_of(line), 3, STASH_PART, 1));
  press_set(0, 40, STASH_PART, isp, 32);
  probe_line(line, STASH_PART, isp, 1'b1, "stash_aging, no boundary yet");
  read_epoch(STASH_PART, epoch_before);
  for (int boundary = 1; boundary <= 2; boundary++) begin
    epoch_advance(1 << STASH_PART);
    wait_sweep();
    press_set(0, 40, STASH_PART, isp, 32);
    probe_line(line, STASH_PART, isp, boundary < 2, $sformatf(
               "stash_aging, unread stash after %0d of MAX_AGE 2 boundaries", boundary));
  end
  read_epoch(STASH_PART, epoch_after);
  require(epoch_after - epoch_before == 2, $sformatf(
          "stash_aging: EPOCH rose by %0d for two boundaries", epoch_after - epoch_before));

  // Second boundary while the first sweep runs, on lines of the first and
  // the last set
  low_line  = set_line(1, 0, 0);
  high_line = set_line(1, NUM_SETS - 1, 0);
  run_watched(isp, make_stash(addr_of(low_line), 3, STASH_PART, 2));
  run_watched(isp, make_stash(addr_of(high_line), 3, STASH_PART, 3));
  read_epoch(STASH_PART, epoch_before);
  sweep_slice = 1;
  sweep_watch = 1'b1;
  epoch_advance(1 << STASH_PART);
  for (int k = 0; k < 200 && sweep_cycles.size() == 0; k++) @(posedge clk);
  second_boundary = cycle;
  epoch_advance(1 << STASH_PART);
  wait_sweep();
  wait_sweep();
  sweep_watch = 1'b0;

  // The second boundary lands while the first pass walks the sets, and
  // waits for a second pass over every set
  require(sweep_sets.size() == 2 * NUM_SETS, $sformatf(
          "stash_aging: %0d sweep visits in slice 1 for two boundaries, expected two passes of %0d",
          sweep_sets.size(),
          NUM_SETS
          ));
  if (sweep_sets.size() == 2 * NUM_SETS) begin
    for (int i = 0; i < 2 * NUM_SETS; i++) begin
      require(sweep_sets[i] == i % NUM_SETS, $sformatf(
              "stash_aging: sweep visit %0d of slice 1 is set %0d", i, sweep_sets[i]));
    end
    require(sweep_cycles[0] <= second_boundary && sweep_cycles[NUM_SETS-1] > second_boundary + 2,
            $sformatf(
            "stash_aging: the second boundary (cycle %0d) did not fall inside the first pass (cycles %0d to %0d)",
            second_boundary,
            sweep_cycles[0],
            sweep_cycles[NUM_SETS-1]
            ));
  end
  read_epoch(STASH_PART, epoch_after);
  require(epoch_after - epoch_before == 2, $sformatf(
          "stash_aging: EPOCH rose by %0d for two boundaries in a row", epoch_after - epoch_before));
  press_set(1, 0, STASH_PART, isp, 32);
  press_set(1, NUM_SETS - 1, STASH_PART, isp, 32);
  probe_line(low_line, STASH_PART, isp, 1'b0, "stash_aging, first set after two quick boundaries");
  probe_line(high_line, STASH_PART, isp, 1'b0, "stash_aging, last set after two quick boundaries");

  // MAX_AGE 0
  commit_partition(STASH_PART, 16'h000F, stash_policy(1, 0, 1, 4, 0, 1));
  wait_settled();
  line = set_line(0, 41, 0);
  read_counter(STASH_PART, "MND_CNT_PROT_OVERFLOW", overflow_before);
  run_watched(isp, make_stash(addr_of(line), 1, STASH_PART, 4));
  read_counter(STASH_PART, "MND_CNT_PROT_OVERFLOW", overflow_after);
  press_set(0, 41, STASH_PART, isp, 32);
  require(overflow_after == overflow_before, $sformatf(
          "stash_aging: PROT_OVERFLOW rose by %0d for a stash left unprotected by MAX_AGE 0, not by the cap",
          overflow_after - overflow_before));
  probe_line(line, STASH_PART, isp, 1'b0, "stash_aging, stash with MAX_AGE 0");
endtask

task automatic check_active_policy(int part, int unsigned policy, string what);
  int unsigned value;
  apb_read(mnd_part_reg(part, regs("MND_PART_ACTIVE_POLICY")), value);
  require(value == policy, $sformatf(
          "%s: partition %0d ACTIVE_POLICY %08h after the boundary, committed %08h",
          what,
          part,
          value,
          policy
          ));
endtask

// ============================================================================
// Settings changes under stash traffic
// ============================================================================

// Stashes whose AW is accepted before a boundary wait for their W beats
// while STASH_EN is cleared and later while PROT_CAP drops from 4 to 1.  A
// port takes only a few AWs while their W beats are held, so each phase holds
// at most four.
// They must complete under the settings they were accepted with, and
// requests accepted after the boundary under the new ones.
task automatic test_stash_epoch();
  int                  isp = role_port(PROFILE_ISP);
  mnd_axi_master_state master = get_master(isp);
  line_addr_t          lines        [$];
  mnd_axi_txn          old_stashes  [$];
  mnd_axi_txn          new_writes   [$];
  mnd_axi_txn          txn;
  longint              boundary_cycle;
  int unsigned         overflow_before;
  int unsigned         overflow_after;

  stash_setup(4, 15);
  set_memories(30, 30, 100, 0);

  // STASH_EN cleared under four held stashes, one per set
  master.w_hold = 1'b1;
  for (int i = 0; i < 4; i++) begin
    txn = make_stash(addr_of(set_line(0, 50 + i, 0)), 1, STASH_PART, i);
    send_watched(isp, txn);
    old_stashes.push_back(txn);
  end
  foreach (old_stashes[i]) begin
    for (int k = 0; k < 500 && old_stashes[i].accept_cycle < 0; k++) @(posedge clk);
  end
  stage_partition(STASH_PART, 16'h000F, stash_policy(1, 0, 0, 4, 15, 1));
  boundary_cycle = cycle;
  epoch_advance(1 << STASH_PART);
  repeat (4) @(posedge clk);
  check_active_policy(STASH_PART, stash_policy(1, 0, 0, 4, 15, 1), "stash_epoch");
  for (int i = 0; i < 4; i++) begin
    txn = make_stash(addr_of(set_line(0, 50 + i, 1)), 1, STASH_PART, 8 + i);
    send_watched(isp, txn);
    new_writes.push_back(txn);
  end
  repeat (20) @(posedge clk);
  master.w_hold = 1'b0;
  wait_all_idle();
  foreach (old_stashes[i]) begin
    require(old_stashes[i].accept_cycle >= 0 && old_stashes[i].accept_cycle < boundary_cycle,
            $sformatf(
            "stash_epoch: %s was not accepted before the boundary", old_stashes[i].describe()));
    require(record_of(old_stashes[i]).stash, $sformatf(
            "stash_epoch: %s, accepted with STASH_EN set, was not served as a stash",
            old_stashes[i].describe()));
    expect_outcome(isp, old_stashes[i], SER_MISS_ALLOC, "stash_epoch, stash accepted before STASH_EN cleared");
  end
  foreach (new_writes[i]) begin
    require(!record_of(new_writes[i]).stash, $sformatf(
            "stash_epoch: %s, accepted with STASH_EN clear, was served as a stash",
            new_writes[i].describe()));
    expect_outcome(isp, new_writes[i], SER_BYPASS, "stash_epoch, hinted write with STASH_EN and WRITE_ALLOC clear");
  end
  press_set(0, 50, STASH_PART, isp, 32);
  probe_line(line_of(old_stashes[0].addr), STASH_PART, isp, 1'b1,
             "stash_epoch, stash accepted before STASH_EN cleared");

  // PROT_CAP from 4 to 1 under three held stashes of one set
  commit_partition(STASH_PART, 16'h000F, stash_policy(1, 0, 1, 4, 15, 1));
  wait_settled();
  lines_of_slice_set(1, 60, 4, 40'h38_0000_0000, lines);
  old_stashes.delete();
  master.w_hold = 1'b1;
  for (int i = 0; i < 3; i++) begin
    txn = make_stash(addr_of(lines[i]), 1, STASH_PART, 20 + i);
    send_watched(isp, txn);
    old_stashes.push_back(txn);
  end
  foreach (old_stashes[i]) begin
    for (int k = 0; k < 500 && old_stashes[i].accept_cycle < 0; k++) @(posedge clk);
  end
  read_counter(STASH_PART, "MND_CNT_PROT_OVERFLOW", overflow_before);
  stage_partition(STASH_PART, 16'h000F, stash_policy(1, 0, 1, 1, 15, 1));
  boundary_cycle = cycle;
  epoch_advance(1 << STASH_PART);
  repeat (4) @(posedge clk);
  check_active_policy(STASH_PART, stash_policy(1, 0, 1, 1, 15, 1), "stash_epoch");
  txn = make_stash(addr_of(lines[3]), 1, STASH_PART, 23);
  send_watched(isp, txn);
  repeat (20) @(posedge clk);
  master.w_hold = 1'b0;
  wait_all_idle();
  read_counter(STASH_PART, "MND_CNT_PROT_OVERFLOW", overflow_after);
  foreach (old_stashes[i]) begin
    require(old_stashes[i].accept_cycle >= 0 && old_stashes[i].accept_cycle < boundary_cycle,
            $sformatf(
            "stash_epoch: %s was not accepted before the boundary", old_stashes[i].describe()));
  end
  require(overflow_after - overflow_before == 1, $sformatf(
          "stash_epoch: PROT_OVERFLOW rose by %0d, expected 1 (three stashes under cap 4, one under cap 1)",
          overflow_after - overflow_before));
  press_set(1, 60, STASH_PART, isp, 32);
  for (int i = 0; i < 4; i++) begin
    probe_line(lines[i], STASH_PART, isp, i < 3, $sformatf(
               "stash_epoch, stash %0d of the set across the cap change", i + 1));
  end
endtask

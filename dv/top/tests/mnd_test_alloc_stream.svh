// ============================================================================
// mnd_test_alloc_stream.svh : stash and write-miss streams, reset, miss rate
// ============================================================================

// ============================================================================
// Monitors
// ============================================================================

// Full-line write allocations and stash allocations of every slice, and the
// read misses of the partition and slice that the miss-rate test watches
int unsigned full_allocations = 0;
int unsigned stash_allocations = 0;
int          miss_watch_slice = -1;
bit          miss_watch_writes = 1'b0;
longint      miss_cycles[$];
longint      fills_open_sum = 0;
longint      fills_open_samples = 0;
longint      rewrite_miss_cycle[line_addr_t];

// Memory reads outstanding, summed over the memory ports while the miss-rate
// test watches, which with the DRAM model's fixed latency tells how many
// MSHRs wait for memory on average
always @(posedge clk) begin
  if (rst_n && miss_watch_slice >= 0) begin
    for (int m = 0; m < NUM_MEM_PORTS; m++) fills_open_sum += get_memory(m).outstanding_reads;
    fills_open_samples++;
  end
end

always @(posedge clk) begin
  if (rst_n) begin
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (ser_valid[s] === 1'b1 && ser_rec[s].op == OP_WRITE &&
          ser_rec[s].outcome == SER_MISS_ALLOC && ser_rec[s].full) begin
        full_allocations++;
        if (ser_rec[s].stash) stash_allocations++;
      end
      if (s == miss_watch_slice && ser_valid[s] === 1'b1 &&
          (ser_rec[s].op == OP_READ || (miss_watch_writes && ser_rec[s].op == OP_WRITE)) &&
          ser_rec[s].outcome == SER_MISS_ALLOC) begin
        miss_cycles.push_back(cycle);
        if (ser_rec[s].op == OP_WRITE && !ser_rec[s].full) begin
          rewrite_miss_cycle[ser_rec[s].line] = cycle;
        end
      end
    end
  end
end

// ============================================================================
// Stash and write-miss streams
// ============================================================================

// The stash partition takes ways 0 to 7 with STASH_EN, a cap of 4 and
// write-allocate. The ISP profile stashes 85 % of its bursts with 0 to 3
// readers, and 5 % of them are partial. The CPU profile writes full lines
// and narrow stores under write-allocate, the NPU reads, and the bulk
// profile adds every burst form and the no-allocate partition.
task automatic alloc_stream_setup();
  standard_setup();
  commit_partition(STASH_PART, 16'h00FF, stash_policy(1, 1, 1, 4, 3, 1));
  wait_maint_idle();
endtask

function automatic mnd_traffic alloc_traffic();
  mnd_traffic traffic = make_footprint(32, 24);
  traffic.stash_percent = 85;
  traffic.isp_part      = 3'(STASH_PART);
  traffic.npu_part      = 3'd2;
  traffic.cpu_part      = 3'd1;
  return traffic;
endfunction

// Random stash and write-miss streams on all four profiles, with memory
// latency, backpressure and held B and W windows, checked by the reference
// model and ended by a read of every line
task automatic test_alloc_random();
  mnd_traffic  traffic = alloc_traffic();
  int          count = 300;
  int unsigned longest = 300;
  int unsigned written_back = 0;
  void'($value$plusargs("TXNS=%d", count));
  alloc_stream_setup();
  set_memories(10, 80, 80, 10);
  set_requesters(75, 15, 3);
  extra_bound = longest;
  update_bound();

  stop_traffic = 1'b0;
  fork
    memory_holds(longest);
  join_none
  run_mix(traffic, count, 24, 4);
  stop_traffic = 1'b1;
  wait fork;
  stop_traffic = 1'b0;
  set_requesters(100, 0, 0);
  readback_sweep();
  extra_bound = 0;
  update_bound();

  for (int m = 0; m < NUM_MEM_PORTS; m++) written_back += get_memory(m).writes;
  $display("alloc_random: %0d full-line allocations, %0d of them stashes, %0d memory writes",
           full_allocations, stash_allocations, written_back);
  require(stash_allocations != 0, "alloc_random: no stash allocated");
  require(full_allocations > stash_allocations, "alloc_random: no full-line write miss allocated");
  require(model.outcome_count(1, SER_MISS_MERGE) != 0, "alloc_random: no write merged into a fill");
  require(written_back != 0, "alloc_random: no write reached memory");
endtask

// ============================================================================
// Reset in mid-stream
// ============================================================================

// The streams of alloc_random run with slow B responses, so write-backs wait
// for B when the block is reset. Every port then offers a stash, a full-line
// write miss and a read in the first cycle after reset. No port may accept
// before the initialization sweep, and the accesses complete with the data
// the memories hold. A final stream without reset ends with a read of every
// line.
task automatic test_alloc_reset();
  mnd_traffic traffic = alloc_traffic();
  drops_allowed = 1'b1;
  alloc_stream_setup();
  set_memories(10, 80, 85, 5);
  for (int m = 0; m < NUM_MEM_PORTS; m++) begin
    mnd_mem_state memory = get_memory(m);
    memory.b_gap_percent = 60;
  end
  set_requesters(90, 5, 2);

  for (int round = 0; round < 3; round++) begin
    mnd_axi_txn first[$];
    stop_traffic = 1'b0;
    fork
      run_profile(PROFILE_ISP, traffic, 100000, 24, 2);
      run_profile(PROFILE_CPU, traffic, 100000, 24, 2);
      run_profile(PROFILE_NPU, traffic, 100000, 16, 4);
    join_none
    repeat (800 + $urandom_range(1600)) @(posedge clk);
    stop_traffic = 1'b1;
    @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    model.reset();
    repeat (3 + round) @(posedge clk);
    rst_n <= 1'b1;
    @(negedge clk);
    model.resync_from_memories();
    for (int p = 0; p < NUM_PORTS; p++) begin
      addr_t base = addr_of(fresh_line()) + addr_t'(p * 64 * 257);
      first.push_back(make_stash(base, 1, STASH_PART, 1));
      first.push_back(make_line_write(base + 64, 2, 1));
      first.push_back(make_line_read(base + 128, 3, 1));
    end
    foreach (first[i]) send(i / 3, first[i]);
    wait fork;
    foreach (first[i]) wait_txn(first[i]);
    require(first_accept_cycle - reset_release_cycle >= NUM_SETS, $sformatf(
            "alloc_reset round %0d: request accepted %0d cycles after reset, before the %0d-set sweep could finish",
            round, first_accept_cycle - reset_release_cycle, NUM_SETS));
    $display("alloc_reset round %0d: released at cycle %0d, first request accepted at %0d", round,
             reset_release_cycle, first_accept_cycle);
    alloc_stream_setup();
  end

  stop_traffic = 1'b0;
  run_mix(traffic, 150, 24, 4);
  set_requesters(100, 0, 0);
  readback_sweep();
  require(full_allocations != 0 && stash_allocations != 0,
          "alloc_reset: the streams allocated no full line or no stash");
endtask

// ============================================================================
// Sustained read-miss rate of one slice
// ============================================================================

// One pass of line reads or full-line writes over count consecutive lines of
// the pinned region, in 8-line bursts spread over all ports, each port with
// up to pass_bursts bursts outstanding. A mixed pass alternates read and
// write bursts.
int unsigned pass_bursts = 6;

task automatic line_pass(addr_t base, int unsigned first, int unsigned count, bit write,
                         bit mixed = 1'b0);
  for (int p = 0; p < NUM_PORTS; p++) begin
    automatic int port = p;
    fork
      begin
        mnd_axi_master_state master = get_master(port);
        for (int chunk = port; chunk < count / 8; chunk += NUM_PORTS) begin
          while (master.pending >= pass_bursts) @(posedge clk);
          master.send(make_txn(mixed ? chunk[0] : write,
                               base + addr_t'((first + 8 * chunk) * LINE_BYTES), 15, 5,
                               BURST_INCR, (chunk / NUM_PORTS) % 16, ALLOC_PART));
        end
      end
    join_none
  end
  wait fork;
  wait_all_idle();
endtask

// Rewrite pass over the lines evicted just before: each port writes an
// 8-line chunk of new lines, which evicts the dirty lines of the pass before
// in its sets, and at once a burst of partial writes to the evicted chunk.
// One port, class and channel issues its line requests in order, so the
// partial writes reach the slice behind the eviction and miss while the
// chunk's write-backs wait for their B.
task automatic rewrite_pass(addr_t base, int unsigned old_first, int unsigned new_first,
                            int unsigned count);
  for (int p = 0; p < NUM_PORTS; p++) begin
    automatic int port = p;
    fork
      begin
        mnd_axi_master_state master = get_master(port);
        for (int chunk = port; chunk < count / 8; chunk += NUM_PORTS) begin
          int         id = (chunk / NUM_PORTS) % 16;
          mnd_axi_txn rewrite;
          while (master.pending + 1 >= pass_bursts) @(posedge clk);
          master.send(make_txn(1'b1, base + addr_t'((new_first + 8 * chunk) * LINE_BYTES), 15, 5,
                               BURST_INCR, id, ALLOC_PART));
          rewrite = make_txn(1'b1, base + addr_t'((old_first + 8 * chunk) * LINE_BYTES), 15, 5,
                             BURST_INCR, id, ALLOC_PART);
          rewrite.fill_write_data(1'b1);
          master.send(rewrite);
        end
      end
    join_none
  end
  wait fork;
  wait_all_idle();
endtask

// Misses per 1000 cycles over the middle three quarters of the misses of a
// pass, or -1 when too few were seen
function automatic int pass_rate(int unsigned count);
  int low = int'(miss_cycles.size()) / 8;
  int high = int'(miss_cycles.size()) - 1 - low;
  if (miss_cycles.size() < count * 95 / 100 || high <= low) return -1;
  return int'(longint'(high - low) * 1000 / (miss_cycles[high] - miss_cycles[low]));
endfunction

// Design-review finding 12: the one-way partition reads a region pinned to
// one slice from all four ports at the DRAM model's fixed 58 cycles, so
// every read misses and replaces the line of the pass before. With clean
// victims each measured pass follows a read pass, and with dirty victims it
// follows a full-line write pass, so each miss writes a line back. A mixed
// pass after a write pass alternates read and full-line write bursts, and
// counts read misses and write allocations together. The rates are printed
// against the budget of 0.5 line per cycle per slice and are not a make
// test target. The checks are the premises: nearly every request misses,
// passes with dirty victims write back one line per miss and clean passes
// none.
//
// A last phase rewrites recently evicted lines. After a full-line write
// pass over lines A, a rewrite pass writes new lines B chunk by chunk,
// evicting A, each chunk followed at once on the same port by partial
// writes (random byte enables) of the A chunk. These miss while A's
// write-backs still wait for their B, so each of their fills waits for the
// B of its own line's write-back, and each evicts a dirty B line in turn.
// Its rate counts the full-line allocations and the partial write misses
// together, and its premises are that nearly every partial write misses
// before the B of its line's write-back and that every miss writes a line
// back.
task automatic test_alloc_miss_rate();
  int          slice = NUM_SLICES > 2 ? 2 : 0;
  addr_t       base = 40'h50_0000_0000;
  int unsigned count = NUM_SETS;
  int unsigned passes = 2;
  int unsigned next = 0;
  int          rates  [4][$];
  int          average[4];
  longint      lives  [3][$];
  longint      life_average[3];

  void'($value$plusargs("PASS_BURSTS=%d", pass_bursts));
  standard_setup();
  wait_maint_idle();
  pin_region(3, base, (7 * passes + 1) * count * LINE_BYTES / 4096 + 1, slice);
  prefetch_rerun_setup();
  set_memories(58, 58, 100, 0);
  set_requesters(100, 0, 0);
  miss_watch_slice = slice;

  line_pass(base, next, count, 1'b0);
  next += count;
  for (int dirty = 0; dirty < 3; dirty++) begin
    miss_watch_writes = dirty == 2;
    for (int pass = 0; pass < passes; pass++) begin
      int unsigned writes_before;
      int unsigned written;
      int          rate;
      longint      life_sum_before;
      longint      life_count_before;
      longint      life_count;
      longint      life_tenths;
      if (dirty) begin
        line_pass(base, next, count, 1'b1);
        next += count;
      end
      miss_cycles.delete();
      fills_open_sum     = 0;
      fills_open_samples = 0;
      writes_before      = memory_writes_total();
      life_sum_before    = read_life_sum[slice];
      life_count_before  = read_life_count[slice];
      line_pass(base, next, count, 1'b0, dirty == 2);
      next += count;
      written = memory_writes_total() - writes_before;
      rate = pass_rate(count);
      life_count = read_life_count[slice] - life_count_before;
      // The mixed pass is about half writes
      require(life_count >= (dirty == 2 ? count / 4 : count * 9 / 10), $sformatf(
              "alloc_miss_rate: only %0d read-miss MSHR lives measured in a pass of %0d requests",
              life_count, count));
      life_tenths = (read_life_sum[slice] - life_sum_before) * 10 / (life_count > 0 ? life_count : 1);
      $display("alloc_miss_rate: %s victims, pass %0d: %0d read-miss MSHRs lived %0d.%0d cycles on average from S5 to free",
               dirty == 0 ? "clean" : (dirty == 1 ? "dirty" : "mixed, dirty"), pass, life_count,
               life_tenths / 10, life_tenths % 10);
      lives[dirty].push_back(life_tenths);
      $display("alloc_miss_rate: %s victims, pass %0d: %0d misses of %0d requests, %0d written back, %0d misses per 1000 cycles, %0d.%0d memory reads outstanding on average",
               dirty == 0 ? "clean" : (dirty == 1 ? "dirty" : "mixed, dirty"), pass,
               miss_cycles.size(), count, written, rate, fills_open_sum / fills_open_samples,
               (fills_open_sum * 10 / fills_open_samples) % 10);
      require(rate > 0, $sformatf(
              "alloc_miss_rate: only %0d of %0d requests of pass %0d missed in slice %0d",
              miss_cycles.size(), count, pass, slice));
      if (dirty) begin
        require(written >= count * 95 / 100, $sformatf(
                "alloc_miss_rate: %0d of %0d victims of a dirty pass written back", written, count));
      end else begin
        require(written == 0, $sformatf(
                "alloc_miss_rate: %0d lines written back in a pass with clean victims", written));
      end
      rates[dirty].push_back(rate);
    end
  end

  // Rewrite of recently evicted lines
  miss_watch_writes = 1'b1;
  for (int pass = 0; pass < passes; pass++) begin
    int unsigned old_first = next;
    int unsigned writes_before;
    int unsigned written;
    int unsigned waited = 0;
    int          rate;
    line_pass(base, next, count, 1'b1);
    next += count;
    miss_cycles.delete();
    rewrite_miss_cycle.delete();
    fills_open_sum     = 0;
    fills_open_samples = 0;
    writes_before      = memory_writes_total();
    rewrite_pass(base, old_first, next, count);
    next += count;
    written = memory_writes_total() - writes_before;
    for (int unsigned i = 0; i < count; i++) begin
      line_addr_t line = line_of(base) + line_addr_t'(old_first + i);
      if (rewrite_miss_cycle.exists(line) && rewrite_miss_cycle[line] < last_write_b(line)) begin
        waited++;
      end
    end
    rate = pass_rate(2 * count);
    $display("alloc_miss_rate: rewrite of evicted lines, pass %0d: %0d misses of %0d requests, %0d written back, %0d of %0d partial writes missed before the B of their line's write-back, %0d misses per 1000 cycles, %0d.%0d memory reads outstanding on average",
             pass, miss_cycles.size(), 2 * count, written, waited, count, rate,
             fills_open_sum / fills_open_samples, (fills_open_sum * 10 / fills_open_samples) % 10);
    require(rate > 0, $sformatf(
            "alloc_miss_rate: only %0d of %0d requests of rewrite pass %0d missed in slice %0d",
            miss_cycles.size(), 2 * count, pass, slice));
    require(written >= 2 * count * 95 / 100, $sformatf(
            "alloc_miss_rate: %0d of %0d victims of a rewrite pass written back", written,
            2 * count));
    require(waited >= count * 90 / 100, $sformatf(
            "alloc_miss_rate: only %0d of %0d partial writes of a rewrite pass missed before the B of their line's write-back",
            waited, count));
    rates[3].push_back(rate);
  end
  miss_watch_slice  = -1;
  miss_watch_writes = 1'b0;

  foreach (average[d]) begin
    average[d] = 0;
    for (int i = 0; i < rates[d].size(); i++) average[d] += rates[d][i];
    average[d] = average[d] / int'(passes);
  end
  foreach (life_average[d]) begin
    life_average[d] = 0;
    for (int i = 0; i < lives[d].size(); i++) life_average[d] += lives[d][i];
    life_average[d] = life_average[d] / passes;
  end
  $display("FIGURE read_miss_life_clean_victims_cycles %0d.%0d", life_average[0] / 10,
           life_average[0] % 10);
  $display("FIGURE read_miss_life_dirty_victims_cycles %0d.%0d", life_average[1] / 10,
           life_average[1] % 10);
  $display("FIGURE read_miss_life_mixed_cycles %0d.%0d", life_average[2] / 10,
           life_average[2] % 10);
  $display("FIGURE read_miss_rate_clean_victims_permille %0d budget 500 %s", average[0],
           average[0] >= 500 ? "MET" : "SHORT");
  $display("FIGURE read_miss_rate_dirty_victims_permille %0d budget 500 %s", average[1],
           average[1] >= 500 ? "MET" : "SHORT");
  $display("FIGURE mixed_miss_rate_dirty_victims_permille %0d budget 500 %s", average[2],
           average[2] >= 500 ? "MET" : "SHORT");
  $display("FIGURE rewrite_miss_rate_dirty_victims_permille %0d budget 500 %s", average[3],
           average[3] >= 500 ? "MET" : "SHORT");
endtask

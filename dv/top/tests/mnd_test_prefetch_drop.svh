// ============================================================================
// mnd_test_prefetch_drop.svh : prefetches dropped for their line or the slice
// ============================================================================

// Lines of a stream of distance 1 whose only prefetch is target: the three
// lines below it in its page, which the NPU port reads in order
task automatic stream_onto(line_addr_t target, int id, ref mnd_axi_txn sent[$]);
  prefetch_stream(role_port(PROFILE_NPU), PREFETCH_PART, target - 3, 3, 1, id, 2, sent);
endtask

// A line of the slice and set whose page offset leaves room for the three
// stream lines below it
function automatic int stream_set(int index);
  return 8 + (index * 13) % 48;
endfunction

// ============================================================================
// Prefetch of a poisoned line
// ============================================================================

// A dirty line with a double-bit upset is evicted from way 0, which enters
// it in its slice's poison table.  A stream then prefetches it: the prefetch
// is dropped for the poison (its record allocates nothing and its slice
// reports PF_DROP_POISON), and a demand read still answers SLVERR.
task automatic test_pf_poison();
  int rounds = 2 * NUM_SLICES;
  void'($value$plusargs("ROUNDS=%d", rounds));
  prefetch_setup(1);
  set_memories(20, 40, 100, 0);
  apb_write(regs("MND_IRQ_ENABLE"), regs("MND_IRQ_ERR_UNCORR") | regs("MND_IRQ_LOST_DATA") |
            regs("MND_IRQ_POISON_FULL"));
  check_inject_paths();
  clear_err_state();
  pf_keep_records = 1'b1;
  for (int round = 0; round < rounds; round++) begin
    string            where = $sformatf("pf_poison round %0d", round);
    int               slice = round % NUM_SLICES;
    line_addr_t       lines[$];
    line_addr_t       victim;
    mnd_axi_txn       stream[$];
    prefetch_record_t record;
    bit               found;
    int unsigned      poison_drops = pf_reason_events[slice][PF_DROP_POISON];
    fresh_set_lines(slice, stream_set(round), 2, lines);
    victim = lines[0];
    place_in_way0(victim, 1'b1, where);
    inject_double(victim, 0, round % BEATS, round % WORDS_PER_BEAT);
    write_line_now(1, lines[1], ONE_WAY_PART);
    require(model.is_poisoned(slice, victim), $sformatf("%s: line %09h was not poisoned", where,
                                                         victim));
    pf_seen.delete();
    stream_onto(victim, 120, stream);
    wait_prefetch(victim, 400, record, found);
    require(found && record.outcome == SER_OTHER, $sformatf(
            "%s: prefetch of poisoned line %09h %s", where, victim,
            found ? $sformatf("recorded as %s", record.outcome.name()) : "never recorded"));
    settle();
    require(pf_reason_events[slice][PF_DROP_POISON] == poison_drops + 1, $sformatf(
            "%s: slice %0d reported %0d poison drops for the prefetch of line %09h", where, slice,
            pf_reason_events[slice][PF_DROP_POISON] - poison_drops, victim));
    read_line_now(2, victim, PREFETCH_PART, RESP_SLVERR, {where, " demand read"});
    write_line_now(3, victim, ANY_WAY_PART);
    read_line_now(2, victim, PREFETCH_PART, RESP_OKAY, {where, " after a full-line write"});
  end
  check_err_state("pf_poison");
  prefetch_check_counters("pf_poison");
endtask

// ============================================================================
// Stream into a set whose ways are all protected
// ============================================================================

// Two stashing partitions hold eight protected lines each in one set, so
// every way of the set is protected.  A stream of a partition that may use
// every way then prefetches a line of that set: no way is a candidate, the
// prefetch is dropped (PF_DROP_NO_VICTIM) and evicts nothing, and a demand
// read of the line is a bypass.
localparam int PROTECT_HIGH = 6;
localparam int PROTECT_LOW = 7;

task automatic test_pf_protected();
  int unsigned way_mask[NUM_PARTS];
  int unsigned policy  [NUM_PARTS];
  int unsigned word    [NUM_PARTS];
  int          isp = role_port(PROFILE_ISP);
  int          cpu = role_port(PROFILE_CPU);
  int          rounds = 2 * NUM_SLICES;
  void'($value$plusargs("ROUNDS=%d", rounds));
  wait_init_done();
  program_qos_identity();
  foreach (way_mask[p]) way_mask[p] = regs("MND_PART_WAY_MASK_RESET");
  foreach (policy[p]) policy[p] = regs("MND_PART_POLICY_RESET");
  foreach (word[p]) word[p] = regs("MND_PART_PREFETCH_RESET");
  way_mask[PROTECT_HIGH] = 16'hFF00;
  way_mask[PROTECT_LOW]  = 16'h00FF;
  policy[PROTECT_HIGH]   = stash_policy(1, 0, 1, 8, 15, regs("MND_CLASS_REALTIME"));
  policy[PROTECT_LOW]    = stash_policy(1, 0, 1, 8, 15, regs("MND_CLASS_REALTIME"));
  policy[PREFETCH_PART]  = policy_word(1, 1, regs("MND_CLASS_REALTIME"));
  word[PREFETCH_PART]    = prefetch_word(1'b1, 1);
  prefetch_partitions(8'hE0, way_mask, policy, word);
  set_requesters(100, 0, 0);
  set_memories(20, 40, 100, 0);
  wait_sweep();
  prefetch_clear_counters();
  pf_keep_records = 1'b1;

  for (int round = 0; round < rounds; round++) begin
    string            where = $sformatf("pf_protected round %0d", round);
    int               slice = round % NUM_SLICES;
    int               set = stream_set(round + 3);
    line_addr_t       lines[$];
    mnd_axi_txn       stashes[$];
    mnd_axi_txn       stream[$];
    mnd_axi_txn       demand;
    prefetch_record_t record;
    bit               found;
    int               protected_ways = 0;
    int unsigned      victimless = pf_reason_events[slice][PF_DROP_NO_VICTIM];
    fresh_set_lines(slice, set, 17, lines);
    for (int i = 0; i < 16; i++) begin
      mnd_axi_txn txn = make_stash(addr_of(lines[i]), 1 + i % 3, i < 8 ? PROTECT_HIGH :
                                   PROTECT_LOW, 16 + i % 8);
      send_watched(isp, txn);
      stashes.push_back(txn);
    end
    foreach (stashes[i]) wait_txn(stashes[i]);
    for (int i = 0; i < 16; i++) if (model.lines.prot_of(slice, lines[i]) == PROT_SET) protected_ways++;
    require(protected_ways == 16, $sformatf("%s: %0d of 16 ways of slice %0d set %0d protected",
                                            where, protected_ways, slice, set));

    pf_seen.delete();
    stream_onto(lines[16], 124, stream);
    wait_prefetch(lines[16], 400, record, found);
    require(found && record.outcome == SER_OTHER, $sformatf(
            "%s: prefetch into a set with every way protected %s", where,
            found ? $sformatf("recorded as %s", record.outcome.name()) : "never recorded"));
    settle(40);
    require(pf_reason_events[slice][PF_DROP_NO_VICTIM] == victimless + 1, $sformatf(
            "%s: slice %0d reported %0d drops for no candidate way", where, slice,
            pf_reason_events[slice][PF_DROP_NO_VICTIM] - victimless));
    demand = make_line_read(addr_of(lines[16]), 125, PREFETCH_PART);
    send_watched(cpu, demand);
    wait_txn(demand);
    expect_outcome(cpu, demand, SER_BYPASS, {where, ", demand read of the prefetched line"});

    // The stashed lines were not touched: each is still held by its owner
    for (int i = 0; i < 16; i++) begin
      require(model.lines.prot_of(slice, lines[i]) == PROT_SET, $sformatf(
              "%s: stashed line %09h lost its protection", where, lines[i]));
    end
  end
  prefetch_check_counters("pf_protected");
endtask

// ============================================================================
// MSHRs full while streams issue
// ============================================================================

// The memories stop answering, and two ports send more read misses to slice
// 0 than it has MSHRs, so the rest park.  Two streams of two partitions then
// run over fresh pages.  While the memories stall no fill completes, so
// every MSHR taken stays taken, and the records bound the MSHRs in use: each
// allocating or bypassing read and each allocating prefetch holds one.  A
// prefetch may allocate only while at least pf_min_free MSHRs are free, and
// at most pf_slice_cap prefetches (pf_part_cap per partition) hold MSHRs in
// a slice.  Slice 0 must drop the streams' prefetches for the free count.
typedef struct {
  int               slice;
  mnd_op_e          op;
  mnd_ser_outcome_e outcome;
  int               part;
  line_addr_t       line;
  longint           cycle;
} mshr_entry_t;

mshr_entry_t mshr_log[$];
bit          mshr_logging = 1'b0;

always @(posedge clk) begin
  if (rst_n && monitors_on && mshr_logging) begin
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (ser_valid[s] === 1'b1 && !ser_rec[s].write &&
          (ser_rec[s].op == OP_READ || ser_rec[s].op == OP_PREFETCH)) begin
        automatic mshr_entry_t entry;
        entry.slice   = s;
        entry.op      = ser_rec[s].op;
        entry.outcome = mnd_ser_outcome_e'(ser_rec[s].outcome);
        entry.part    = int'(ser_rec[s].part);
        entry.line    = ser_rec[s].line;
        entry.cycle   = cycle;
        mshr_log.push_back(entry);
      end
    end
  end
end

// Replays the log of a stall: returns the prefetch allocations of slice 0
function automatic void check_mshr_log(string where, output int allocations[NUM_SLICES]);
  int held    [NUM_SLICES];
  int by_part [NUM_SLICES][NUM_PARTS];
  int limit = NUM_MSHRS - int'(pf_min_free(NUM_MSHRS));
  foreach (held[s]) begin
    held[s]        = 0;
    allocations[s] = 0;
    for (int p = 0; p < NUM_PARTS; p++) by_part[s][p] = 0;
  end
  foreach (mshr_log[i]) begin
    mshr_entry_t entry = mshr_log[i];
    int          s = entry.slice;
    if (entry.op == OP_PREFETCH && entry.outcome == SER_MISS_ALLOC) begin
      require(held[s] <= limit, $sformatf(
              "%s: prefetch of line %09h allocated in slice %0d at cycle %0d with at least %0d of %0d MSHRs held, fewer than %0d free",
              where, entry.line, s, entry.cycle, held[s], NUM_MSHRS, pf_min_free(NUM_MSHRS)));
      require(allocations[s] < int'(pf_slice_cap(NUM_MSHRS)), $sformatf(
              "%s: prefetch of line %09h allocated in slice %0d at cycle %0d with %0d prefetches holding MSHRs, the cap is %0d",
              where, entry.line, s, entry.cycle, allocations[s], pf_slice_cap(NUM_MSHRS)));
      require(by_part[s][entry.part] < int'(pf_part_cap(NUM_MSHRS)), $sformatf(
              "%s: prefetch of line %09h allocated in slice %0d at cycle %0d with %0d prefetches of partition %0d holding MSHRs, the cap is %0d",
              where, entry.line, s, entry.cycle, by_part[s][entry.part], entry.part,
              pf_part_cap(NUM_MSHRS)));
      allocations[s]++;
      by_part[s][entry.part]++;
      held[s]++;
    end else if (entry.op == OP_READ && entry.outcome inside {SER_MISS_ALLOC, SER_BYPASS}) begin
      held[s]++;
    end
  end
endfunction

task automatic test_pf_mshr_full();
  line_addr_t  cold      [$];
  line_addr_t  lines     [$];
  mnd_axi_txn  stream    [$];
  int          allocations[NUM_SLICES];
  int          flood[2] = '{role_port(PROFILE_ISP), role_port(PROFILE_BULK)};
  int unsigned stall_cycles = 6000;
  int unsigned misses = 0;
  int unsigned free_drops;
  int unsigned cap_drops;
  prefetch_setup(32);
  set_memories(30, 30, 100, 0);
  pf_keep_records = 1'b1;

  for (int round = 0; round < 2; round++) begin
    string where = $sformatf("pf_mshr_full round %0d", round);
    cold.delete();
    for (int set = 16; cold.size() < 3 * NUM_MSHRS; set++) begin
      lines_of_slice_set(0, set % NUM_SETS, 2, 40'h48_0000_0000 + addr_t'(round) * 40'h1_0000_0000,
                         lines);
      foreach (lines[i]) cold.push_back(lines[i]);
    end
    extra_bound = stall_cycles;
    update_bound();
    mshr_log.delete();
    mshr_logging = 1'b1;
    free_drops = pf_reason_events[0][PF_DROP_MSHR_FREE] + pf_reason_events[0][PF_DROP_MSHR_WAITER];
    cap_drops = prefetch_reason_total(PF_DROP_SLICE_CAP) + prefetch_reason_total(PF_DROP_PART_CAP);
    set_stall(1'b1);
    foreach (cold[i]) begin
      send(flood[i % 2], make_line_read(addr_of(cold[i]), i % 16, 0));
    end
    repeat (400) @(posedge clk);
    misses = 0;
    foreach (mshr_log[i]) begin
      if (mshr_log[i].slice == 0 && mshr_log[i].op == OP_READ &&
          mshr_log[i].outcome == SER_MISS_ALLOC) misses++;
    end
    require(misses >= NUM_MSHRS - 1, $sformatf(
            "%s: only %0d misses allocated in slice 0 while the memories stall", where, misses));

    // Two streams of twelve lines, confirmed at their third line, each
    // prefetching up to 32 lines ahead over both slices
    fork
      begin
        mnd_axi_txn sent[$];
        prefetch_stream(role_port(PROFILE_NPU), PREFETCH_PART, fresh_page(), 12, 1, 130, 4, sent);
      end
      begin
        mnd_axi_txn sent[$];
        prefetch_stream(role_port(PROFILE_CPU), PREFETCH_OTHER, fresh_page() + 63, 12, -1, 131, 4,
                        sent);
      end
    join
    repeat (600) @(posedge clk);
    mshr_logging = 1'b0;
    check_mshr_log(where, allocations);
    $display("%s: %0d prefetch allocations per slice while stalled, slice 0 dropped %0d for free MSHRs or waiters, %0d cap drops",
             where, allocations[0], pf_reason_events[0][PF_DROP_MSHR_FREE] +
             pf_reason_events[0][PF_DROP_MSHR_WAITER] - free_drops,
             prefetch_reason_total(PF_DROP_SLICE_CAP) + prefetch_reason_total(PF_DROP_PART_CAP) -
             cap_drops);
    require(allocations[0] == 0, $sformatf(
            "%s: %0d prefetches allocated in slice 0 with its MSHRs taken by parked demand", where,
            allocations[0]));
    require(pf_reason_events[0][PF_DROP_MSHR_FREE] + pf_reason_events[0][PF_DROP_MSHR_WAITER] >
            free_drops, $sformatf(
            "%s: slice 0 dropped no prefetch for its free MSHRs or parked waiters", where));
    set_stall(1'b0);
    prefetch_wait_idle();
    extra_bound = 0;
    update_bound();
  end
  prefetch_check_counters("pf_mshr_full");
endtask

// ============================================================================
// Prefetches starved by critical hits
// ============================================================================

// A region pinned to slice 0 holds hot lines, which three ports read as
// critical hits without a break, each read with its own ID, while the NPU
// port streams through other pages of the region.  The router sends a
// prefetch only when no demand request for the slice holds a credit, and the
// slice looks one up only when nothing else can go, so the prefetches wait
// in the router or in the slice's FIFO and are dropped after
// PF_FIFO_TIMEOUT cycles.  The FIFO check sees each slice drop after exactly
// that wait, and PF_DROPPED counts the drops of both places.
bit starve_stop = 1'b0;

task automatic starve_port(int port, line_addr_t hot[$], int id_base);
  mnd_axi_master_state master = get_master(port);
  int                  next = 0;
  while (!starve_stop) begin
    int id = master.free_read_id(id_base, id_base + 31);
    if (id < 0 || master.pending >= 32) begin
      @(posedge clk);
      continue;
    end
    master.send(make_line_read(addr_of(hot[next % hot.size()]), id, 1));
    next++;
  end
endtask

task automatic test_pf_timeout();
  addr_t       base = 40'h30_0000_0000;
  line_addr_t  hot[$];
  mnd_axi_txn  stream[$];
  int unsigned slice_drops;
  int unsigned router_drops;
  prefetch_setup(8);
  set_memories(20, 40, 100, 0);
  pin_region(1, base, 8, 0);
  for (int i = 0; i < 48; i++) hot.push_back(line_of(base) + line_addr_t'(i));
  touch_lines(role_port(PROFILE_CPU), 1, hot, 1'b1, 40);
  prefetch_clear_counters();

  starve_stop = 1'b0;
  fork
    starve_port(role_port(PROFILE_ISP), hot, 0);
    starve_port(role_port(PROFILE_CPU), hot, 64);
    starve_port(role_port(PROFILE_BULK), hot, 128);
  join_none
  repeat (300) @(posedge clk);
  for (int page = 2; page < 6; page++) begin
    prefetch_stream(role_port(PROFILE_NPU), PREFETCH_PART, line_of(base) + line_addr_t'(64 * page),
                    24, 1, 140, 12, stream);
  end
  repeat (600) @(posedge clk);
  starve_stop = 1'b1;
  wait fork;
  slice_drops  = pf_timeouts[PREFETCH_PART];
  router_drops = pf_router_waits[PREFETCH_PART];
  $display("pf_timeout: %0d prefetches dropped after waiting in slice 0, %0d in the router, longest wait to a lookup %0d cycles",
           slice_drops, router_drops, pf_fifo_waits_max);
  require(slice_drops + router_drops != 0,
          "pf_timeout: no prefetch was dropped for waiting under saturating hits");
  require(pf_reason_events[0][PF_DROP_TIMEOUT] == slice_drops, $sformatf(
          "pf_timeout: %0d FIFO drops of the streaming partition, %0d in slice 0", slice_drops,
          pf_reason_events[0][PF_DROP_TIMEOUT]));
  prefetch_check_counters("pf_timeout");
  require(pf_counts[PREFETCH_PART].dropped >= slice_drops + router_drops, $sformatf(
          "pf_timeout: PF_DROPPED %0d below the %0d drops for waiting",
          pf_counts[PREFETCH_PART].dropped, slice_drops + router_drops));
endtask

// ============================================================================
// mnd_test_classes.svh : latency-class queues and scheduler wait
// ============================================================================

// Lines of one slice at consecutive line addresses from a base, so they
// spread over the sets of the slice
function automatic void lines_in_slice(int slice, int count, addr_t base, ref line_addr_t lines[$]);
  line_addr_t line = line_of(base);
  lines.delete();
  while (lines.size() < count) begin
    if (model.slice_of(line) == slice) lines.push_back(line);
    line++;
  end
endfunction

// Whether every line request of a completed read was serialized as a hit
function automatic bit read_was_hit(int port, mnd_axi_txn txn);
  for (int i = model.reads_done.size() - 1; i >= 0; i--) begin
    if (model.reads_done[i].port == port && model.reads_done[i].id == txn.id &&
        model.reads_done[i].addr == txn.addr) begin
      return model.reads_done[i].all_hit;
    end
  end
  return 1'b0;
endfunction

// Writes of a port that are accepted and have no line serialized yet
function automatic int unserialized_writes(int port, longint accepted_before);
  int count = 0;
  foreach (model.open_txns[serial]) begin
    mnd_model_txn txn = model.open_txns[serial];
    if (txn.port == port && txn.write && txn.accept_cycle < accepted_before &&
        model.count_serialized(
            txn
        ) == 0) begin
      count++;
    end
  end
  return count;
endfunction

// ============================================================================
// Critical hits behind stalled bulk writes of the same port
// ============================================================================

// The memories stop answering.  The bulk port stores 8 bytes into lines that
// miss in one slice, in sets full of dirty lines, so that slice holds every
// MSHR with a fill and a write-back pending.  Later stores park, fill the
// slice's bulk input queue and back up into the port until AWREADY stays low.
// Two bulk reads of missing lines park in the same slice.  The same port then
// reads lines of another slice that hit, through a critical partition.  The
// critical queues run from the port to the slice, so each such read must meet
// the loaded critical limit of 48 cycles, while no bulk request of the
// stalled slice is serialized and the bulk requests accepted before it stay
// open.
task automatic test_class_queues();
  int          port = role_port(PROFILE_BULK);
  int          busy_slice = 0;
  int          idle_slice = NUM_SLICES / 2 + 1;
  int unsigned stall_cycles = 4000;
  line_addr_t  residents                       [$];
  line_addr_t  newcomers                       [$];
  line_addr_t  hot                             [$];
  line_addr_t  lines                           [$];
  mnd_axi_txn  bulk_reads                      [$];
  mnd_axi_txn  critical                        [$];
  int          latencies                       [$];
  int unsigned misses_before;
  int unsigned busy_records;
  int unsigned blocked_cycles = 0;
  int          waiting;
  int          next_store = 0;
  bit          fill_waiting = 1'b0;
  bit          write_back_waiting = 1'b0;

  if (NUM_SLICES < 2) begin
    tb_error("class_queues: the build needs two slices");
    return;
  end
  standard_setup();
  set_memories(30, 30, 100, 0);
  set_requesters(100, 0, 0);

  // Critical lines in the idle slice, dirty lines in eight sets of the busy one
  lines_in_slice(idle_slice, 16, addr_of(fresh_line()), hot);
  foreach (hot[i]) send(port, make_line_write(addr_of(hot[i]), 1, 1));
  for (int set = 0; set < 8; set++) begin
    lines_of_slice_set(busy_slice, (100 + set) % NUM_SETS, 2 * NUM_WAYS, addr_of(fresh_line()),
                       lines);
    foreach (lines[i]) begin
      if (i < NUM_WAYS) residents.push_back(lines[i]);
      else newcomers.push_back(lines[i]);
    end
  end
  foreach (residents[i]) send(other_port(i), make_line_write(addr_of(residents[i]), 2, 0));
  wait_all_idle();

  // Every MSHR of the busy slice taken with the memories stalled
  extra_bound = stall_cycles;
  update_bound();
  set_stall(1'b1);
  misses_before = model.slice_outcome_count(busy_slice, SER_MISS_ALLOC);
  for (; next_store < NUM_MSHRS + 8; next_store++) begin
    send(port, make_store(addr_of(newcomers[next_store]) + 8, 3, next_store % 16, 0));
  end
  repeat (300) @(posedge clk);
  // One MSHR is kept for refetches, so requests take all others
  require(model.slice_outcome_count(busy_slice, SER_MISS_ALLOC) - misses_before == NUM_MSHRS - 1,
          $sformatf(
          "class_queues: %0d misses allocated in slice %0d with the memories stalled, expected %0d",
          model.slice_outcome_count(
              busy_slice, SER_MISS_ALLOC
          ) - misses_before,
          busy_slice,
          NUM_MSHRS - 1
          ));
  for (int m = 0; m < NUM_MEM_PORTS; m++) begin
    if (m_arvalid[m] === 1'b1) fill_waiting = 1'b1;
    if (m_awvalid[m] === 1'b1) write_back_waiting = 1'b1;
  end
  require(fill_waiting, "class_queues: no fill read waits at a stalled memory port");
  require(write_back_waiting, "class_queues: no write-back waits at a stalled memory port");

  // Bulk reads that park, then stores until the port's write channel backs up
  for (int k = 0; k < 2; k++) begin
    mnd_axi_txn txn = make_line_read(addr_of(newcomers[newcomers.size()-1-k]), 20 + k, 0);
    send(port, txn);
    bulk_reads.push_back(txn);
  end
  repeat (50) @(posedge clk);
  for (; next_store < NUM_MSHRS + 48; next_store++) begin
    send(port, make_store(addr_of(newcomers[next_store]) + 16, 3, next_store % 16, 0));
  end
  repeat (200) @(posedge clk);
  for (int k = 0; k < 32; k++) begin
    @(posedge clk);
    if (s_awvalid[port] === 1'b1 && s_awready[port] === 1'b0) blocked_cycles++;
  end
  waiting = unserialized_writes(port, cycle);
  require(blocked_cycles == 32, $sformatf(
          "class_queues: port %0d AW channel not backed up, AWREADY low in %0d of 32 cycles",
          port,
          blocked_cycles
          ));
  require(waiting > SLICE_QUEUE_DEPTH, $sformatf(
          "class_queues: only %0d bulk writes of port %0d wait unserialized", waiting, port));
  $display("class_queues: %0d MSHRs held in slice %0d, %0d bulk writes and %0d bulk reads waiting",
           NUM_MSHRS, busy_slice, waiting, bulk_reads.size());

  // Critical hits of the same port, single and back to back
  busy_records = model.slice_request_count(busy_slice);
  for (int k = 0; k < 48; k++) begin
    int id = get_master(port).free_read_id(64, 127);
    mnd_axi_txn txn = make_line_read(addr_of(hot[k%hot.size()]), id, 1);
    send(port, txn);
    critical.push_back(txn);
    if (k % 3 != 0) repeat (10) @(posedge clk);
  end
  foreach (critical[i]) begin
    longint start = cycle;
    while (!critical[i].done && cycle - start < 400) @(posedge clk);
    if (!critical[i].done) begin
      tb_error($sformatf(
               "class_queues: critical %s blocked behind the bulk traffic", critical[i].describe()
               ));
      continue;
    end
    latencies.push_back(read_latency(critical[i]));
    require(read_was_hit(port, critical[i]), $sformatf(
            "class_queues: critical %s did not hit", critical[i].describe()));
    require(unserialized_writes(port, critical[i].accept_cycle) > 0, $sformatf(
            "class_queues: no earlier bulk write was still waiting when critical %s completed",
            critical[i].describe()
            ));
  end

  // The bulk side stayed stalled throughout
  require(model.slice_request_count(busy_slice) == busy_records, $sformatf(
          "class_queues: slice %0d serialized %0d requests while its MSHRs were held",
          busy_slice,
          model.slice_request_count(
              busy_slice
          ) - busy_records
          ));
  foreach (bulk_reads[i]) begin
    require(!bulk_reads[i].done, $sformatf(
            "class_queues: bulk %s completed while the memories stalled", bulk_reads[i].describe()
            ));
  end
  report_target("critical_hit_latency_class_queues_max", max_of(latencies), 48);

  set_stall(1'b0);
  wait_all_idle();
  extra_bound = 0;
  update_bound();
  readback_sweep();
endtask

// ============================================================================
// Scheduler wait of bulk reads under saturating critical hits
// ============================================================================

// Three ports read lines of one slice that hit, through a critical partition,
// each keeping up to 48 reads open, which offers the slice more critical work
// than it can serve.  The bulk port reads lines of the same slice that hit,
// one at a time.  The wait of a request in the scheduler is not visible at
// the ports.  Each bulk read arrives at empty bulk queues in the port, the
// router and the slice, so its latency is its unloaded hit latency plus its
// wait in the scheduler plus any delay on the response side.  The test
// measures the unloaded bulk hit latency first and takes each loaded bulk
// latency minus that as the derived wait, an upper bound of the scheduler
// wait, which must be at most 64 cycles.
task automatic test_sched_wait();
  int          bulk = role_port(PROFILE_BULK);
  int          target = 3 % NUM_SLICES;
  int          samples = 200;
  line_addr_t  hot                            [$];
  int          unloaded                       [$];
  int          waits                          [$];
  int          backlog                        [$];
  longint      start;
  longint      stop;
  int unsigned records_before;
  int unsigned critical_lines;
  longint      wait_sum = 0;
  int          base_latency;

  if (NUM_PORTS < 4) begin
    tb_error("sched_wait: the build needs four ports");
    return;
  end
  void'($value$plusargs("WAIT_SAMPLES=%d", samples));
  standard_setup();
  set_memories(30, 30, 100, 0);
  set_requesters(100, 0, 0);
  // With +PREFETCH the hot lines are consecutive lines of a region pinned to
  // the slice, and the bulk reads walk them in order as a stream
  if (prefetch_rerun) begin
    addr_t hot_base = 40'h2A_0000_0000;
    pin_region(5, hot_base, 512 * LINE_BYTES / 4096, target);
    prefetch_rerun_setup();
    for (int k = 0; k < 512; k++) hot.push_back(line_of(hot_base) + line_addr_t'(k));
  end else begin
    lines_in_slice(target, 512, addr_of(fresh_line()), hot);
  end
  foreach (hot[i]) begin
    mnd_axi_master_state master = get_master(other_port(i));
    while (master.pending >= 16) @(posedge clk);
    send(other_port(i), make_line_write(addr_of(hot[i]), 3, 0));
  end
  wait_all_idle();

  // Unloaded bulk hits
  for (int k = 0; k < 8; k++) begin
    mnd_axi_txn txn = make_line_read(addr_of(hot[$urandom_range(hot.size()-1)]), 5, 0);
    repeat (100) @(posedge clk);
    send(bulk, txn);
    wait_txn(txn);
    require(read_was_hit(bulk, txn), $sformatf("sched_wait: unloaded %s did not hit", txn.describe()
            ));
    unloaded.push_back(read_latency(txn));
  end
  unloaded.sort();
  base_latency = unloaded[0];
  report_target("unloaded_bulk_hit_latency", max_of(unloaded), 12);

  // Saturating critical hits from the other three ports
  stop_traffic = 1'b0;
  for (int p = 0; p < NUM_PORTS; p++) begin
    automatic int port = p;
    if (port != bulk) begin
      fork
        critical_flood(port, hot);
      join_none
    end
  end
  repeat (500) @(posedge clk);

  // One bulk read at a time
  start = cycle;
  records_before = model.slice_outcome_count(target, SER_HIT);
  for (int k = 0; k < samples; k++) begin
    mnd_axi_txn txn = make_line_read(addr_of(hot[$urandom_range(hot.size()-1)]), 5, 0);
    int open_critical = 0;
    if (prefetch_rerun) txn = make_line_read(addr_of(hot[k % hot.size()]), 5, 0);
    for (int p = 0; p < NUM_PORTS; p++) if (p != bulk) open_critical += get_master(p).pending;
    backlog.push_back(open_critical);
    send(bulk, txn);
    wait_txn(txn);
    if (!txn.done) break;
    require(read_was_hit(bulk, txn), $sformatf("sched_wait: loaded %s did not hit", txn.describe()
            ));
    waits.push_back(read_latency(txn) - base_latency);
    wait_sum += read_latency(txn) - base_latency;
    repeat ($urandom_range(16)) @(posedge clk);
  end
  critical_lines = model.slice_outcome_count(target, SER_HIT) - records_before - waits.size();
  stop = cycle;
  stop_traffic = 1'b1;
  wait fork;
  stop_traffic = 1'b0;
  wait_all_idle();

  // The premise: the critical ports kept the slice busy and delayed the bulk reads
  $display("sched_wait: %0d bulk reads, derived wait mean %0d, max %0d cycles", waits.size(),
           waits.size() == 0 ? -1 : int'(wait_sum / waits.size()), max_of(waits));
  $display("sched_wait: %0d critical hits in %0d cycles, %0d to %0d critical reads open",
           critical_lines, stop - start, percentile(backlog, 1), max_of(backlog));
  require(waits.size() == samples, $sformatf(
          "sched_wait: %0d of %0d bulk reads completed", waits.size(), samples));
  require(critical_lines * 10 >= (stop - start) * 4, $sformatf(
          "sched_wait: %0d critical hits in %0d cycles, below 0.4 lines per cycle",
          critical_lines,
          stop - start
          ));
  require(percentile(backlog, 1) >= 3 * 32, $sformatf(
          "sched_wait: critical backlog fell to %0d open reads", percentile(backlog, 1)));
  require(max_of(waits) >= 16, $sformatf(
          "sched_wait: no bulk read was delayed by the critical traffic (derived wait at most %0d)",
          max_of(
              waits
          )
          ));
  report_target("scheduler_wait_bulk_max", max_of(waits), 64);
endtask

// Critical single-line reads of random hot lines, each with its own ID, as
// fast as the port accepts them
task automatic critical_flood(int port, line_addr_t hot[$]);
  mnd_axi_master_state master = get_master(port);
  while (!stop_traffic) begin
    int id = master.free_read_id(64, 255);
    if (id < 0 || master.pending >= 48) begin
      @(posedge clk);
      continue;
    end
    master.send(make_line_read(addr_of(hot[$urandom_range(hot.size()-1)]), id, 1));
    @(posedge clk);
  end
endtask

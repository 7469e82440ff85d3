// ============================================================================
// mnd_test_stash_target.svh : stash, isolation and stash rate targets
// ============================================================================

// ============================================================================
// Monitors
// ============================================================================

// Memory reads of each line, for the stash hit rule
bit     memory_watch = 1'b0;
longint memory_reads[line_addr_t][$];

always @(posedge clk) begin
  if (rst_n && memory_watch) begin
    for (int m = 0; m < NUM_MEM_PORTS; m++) begin
      if (m_arvalid[m] === 1'b1 && m_arready[m] === 1'b1) begin
        memory_reads[line_of(m_araddr[m])].push_back(cycle);
      end
    end
  end
end

// Serialization of stashes and of the reader partition's reads, and the
// lookups of one slice
bit               stream_watch = 1'b0;
int               stream_slice = -1;
longint           stash_cycle        [line_addr_t];
longint           reader_cycle       [line_addr_t];
mnd_ser_outcome_e reader_outcome     [line_addr_t];
longint           slice_stash_cycles [$];
longint           slice_read_cycles  [$];
longint           slice_record_cycles[$];

always @(posedge clk) begin
  if (rst_n && stream_watch) begin
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (ser_valid[s] === 1'b1) begin
        if (s == stream_slice) slice_record_cycles.push_back(cycle);
        if (ser_rec[s].op == OP_WRITE && ser_rec[s].stash) begin
          stash_cycle[ser_rec[s].line] = cycle;
          if (s == stream_slice) slice_stash_cycles.push_back(cycle);
        end else if (ser_rec[s].op == OP_READ && int'(ser_rec[s].part) == READER_PART) begin
          if (!reader_cycle.exists(ser_rec[s].line)) begin
            reader_cycle[ser_rec[s].line]   = cycle;
            reader_outcome[ser_rec[s].line] = mnd_ser_outcome_e'(ser_rec[s].outcome);
          end
          if (s == stream_slice) slice_read_cycles.push_back(cycle);
        end
      end
    end
  end
end

// Cycles in which a port holds a W beat that is not taken, and those cycles
// of the ISP port for the stash-rate window
bit          w_watch = 1'b0;
int unsigned w_stalls[NUM_PORTS];
int unsigned w_beats [NUM_PORTS];
longint      isp_w_stall_cycles[$];

always @(posedge clk) begin
  if (rst_n && w_watch) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (s_wvalid[p] === 1'b1 && s_wready[p] !== 1'b1) w_stalls[p]++;
      if (s_wvalid[p] === 1'b1 && s_wready[p] === 1'b1) w_beats[p]++;
    end
    if (s_wvalid[role_port(PROFILE_ISP)] === 1'b1 && s_wready[role_port(PROFILE_ISP)] !== 1'b1) begin
      isp_w_stall_cycles.push_back(cycle);
    end
  end
end

function automatic void report_target_min(string name, int figure, int limit);
  bit pass = figure >= limit;
  $display("TARGET %s %0d %0d %s", name, figure, limit, pass ? "PASS" : "FAIL");
  if (!pass) tb_error($sformatf("target %s missed: %0d against at least %0d", name, figure, limit));
endfunction

// ============================================================================
// Traffic
// ============================================================================

// 4-line INCR bursts, reads and writes alternating, over sequential lines of
// a footprint, paced to the given data beats per cycle
int unsigned stream_beats = 0;

task automatic bulk_stream(int port, int part, addr_t base, int unsigned footprint_lines,
                           real beats_per_cycle);
  mnd_axi_master_state master = get_master(port);
  real                 next_issue = real'(cycle);
  int unsigned         offset = 0;
  bit                  write = 1'b0;
  int                  id = 0;
  while (!stop_traffic) begin
    mnd_axi_txn txn;
    next_issue += 8.0 / beats_per_cycle;
    while ((real'(cycle) < next_issue || master.pending >= 48) && !stop_traffic) @(posedge clk);
    if (stop_traffic) break;
    txn = make_txn(write, base + addr_t'(offset) * LINE_BYTES, 7, 5, BURST_INCR, 16 + id, part);
    master.send(txn);
    stream_beats += 8;
    offset = (offset + 4) % footprint_lines;
    write  = !write;
    id     = (id + 1) % 16;
  end
endtask

// Stash stream of the ISP and one read of each line by the NPU, in order.
// The read of line i waits for the stash of line i + lead (or the last
// stash), and stash j for the NPU's read of line j - lag, so the NPU lags by
// at least lead lines and by fewer than lag plus its reads in flight.
task automatic stash_and_read(addr_t base, int unsigned count, int unsigned lead, int unsigned lag,
                              int readers, bit reading, int unsigned reads_in_flight);
  int                  isp = role_port(PROFILE_ISP);
  int                  npu = role_port(PROFILE_NPU);
  mnd_axi_master_state isp_master = get_master(isp);
  mnd_axi_master_state npu_master = get_master(npu);
  mnd_axi_txn          stashes                      [] = new[count];
  mnd_axi_txn          reads                        [] = new[count];
  fork
    begin
      for (int j = 0; j < count; j++) begin
        while (isp_master.pending >= 32 ||
               (reading && j >= lag && (reads[j-lag] == null || !reads[j-lag].done))) begin
          @(posedge clk);
        end
        stashes[j] = make_stash(base + addr_t'(j) * LINE_BYTES, readers, STASH_PART, j % 16);
        isp_master.send(stashes[j]);
        if (j % 2048 == 2047) $display("stash stream: %0d lines sent at cycle %0d", j + 1, cycle);
      end
    end
    begin
      if (reading) begin
        for (int i = 0; i < count; i++) begin
          int id;
          int ahead = i + lead < count ? i + lead : count - 1;
          while (stashes[i] == null || !stashes[i].done || stashes[ahead] == null ||
                 !stashes[ahead].done) begin
            @(posedge clk);
          end
          id = npu_master.free_read_id(0, reads_in_flight - 1);
          while (id < 0) begin
            @(posedge clk);
            id = npu_master.free_read_id(0, reads_in_flight - 1);
          end
          reads[i] = make_line_read(base + addr_t'(i) * LINE_BYTES, id, READER_PART);
          npu_master.send(reads[i]);
        end
      end
    end
  join
endtask

// ISP stashing, NPU reading and bulk partitions of the stash targets
task automatic stash_target_setup(int slice, addr_t base, int unsigned lines);
  wait_init_done();
  program_qos_identity();
  commit_partition(STASH_PART, 16'h00FF, stash_policy(1, 1, 1, 8, 15, 1));
  commit_partition(READER_PART, 16'hFF00, stash_policy(1, 1, 0, 0, 0, 1));
  commit_partition(THIRD_PART, 16'hFF00, stash_policy(1, 1, 0, 0, 0, 2));
  set_part_en(1'b1);
  pin_region(3, base, (lines * LINE_BYTES + 4095) / 4096, slice);
  set_requesters(100, 0, 0);
  // The stash region refuses prefetches unless +PF_DISABLE_CLEAR
  if (prefetch_rerun && !$test$plusargs("PF_DISABLE_CLEAR")) apb_write(regs("MND_PF_DISABLE"), 1 << 3);
  prefetch_rerun_setup();
endtask

// ============================================================================
// Stash target
// ============================================================================

// The ISP partition (ways 0x00FF, STASH_EN, PROT_CAP 8, MAX_AGE 15) stashes
// full lines with one reader into a region pinned to one slice.  The NPU
// partition (ways 0xFF00) reads each line once, in order, lagging by fewer
// than PROT_CAP x NUM_SETS lines, while the bulk port streams 4-line bursts
// at 60% load in a third partition on the NPU's ways.  A read hits when no
// memory read of its line is issued between the stash's serialization and
// its own.  The stream covers the partition's protected capacity in the slice
// twice, so the second half stashes into sets whose ways all hold protected
// or already read lines; STASH_LINES sets a longer stream.
task automatic test_stash_target();
  int          slice = NUM_SLICES > 5 ? 5 : NUM_SLICES - 1;
  int          bulk = role_port(PROFILE_BULK);
  addr_t       base = 40'h30_0000_0000;
  int unsigned count = 2 * 8 * NUM_SETS;
  int unsigned lag = 8 * NUM_SETS - 32;
  int unsigned lead = 8 * NUM_SETS - 256;
  int unsigned reads_in_flight = 16;
  int unsigned hits = 0;
  int unsigned record_hits = 0;
  int unsigned order_errors = 0;
  int          lag_max = 0;
  int          lag_min = 1 << 30;
  longint      sorted_stashes[$];
  longint      start;
  longint      stop;
  void'($value$plusargs("STASH_LINES=%d", count));

  stash_target_setup(slice, base, count);
  memory_watch = 1'b1;
  stream_watch = 1'b1;
  stream_slice = slice;
  start        = cycle;
  stream_beats = 0;
  stop_traffic = 1'b0;
  fork
    bulk_stream(bulk, THIRD_PART, 40'h50_0000_0000, 16 * 1024 * 1024 / LINE_BYTES, 0.6);
  join_none
  stash_and_read(base, count, lead, lag, 1, 1'b1, reads_in_flight);
  stop         = cycle;
  stop_traffic = 1'b1;
  wait fork;
  stop_traffic = 1'b0;
  wait_all_idle();
  memory_watch = 1'b0;
  stream_watch = 1'b0;

  // Hits by the memory rule, and the lag at each read's serialization
  for (int i = 0; i < count; i++) begin
    line_addr_t line = line_of(base + addr_t'(i) * LINE_BYTES);
    if (stash_cycle.exists(line)) sorted_stashes.push_back(stash_cycle[line]);
  end
  sorted_stashes.sort();
  for (int i = 0; i < count; i++) begin
    line_addr_t line = line_of(base + addr_t'(i) * LINE_BYTES);
    bit         fetched = 1'b0;
    int         low = 0;
    int         high = sorted_stashes.size();
    if (!stash_cycle.exists(line) || !reader_cycle.exists(line)) begin
      order_errors++;
      continue;
    end
    if (reader_cycle[line] <= stash_cycle[line]) order_errors++;
    if (memory_reads.exists(line)) begin
      for (int k = 0; k < memory_reads[line].size(); k++) begin
        if (memory_reads[line][k] > stash_cycle[line] && memory_reads[line][k] <= reader_cycle[line])
          fetched = 1'b1;
      end
    end
    if (!fetched) hits++;
    if (reader_outcome[line] == SER_HIT) record_hits++;
    while (low < high) begin
      int middle = (low + high) / 2;
      if (sorted_stashes[middle] <= reader_cycle[line]) low = middle + 1;
      else high = middle;
    end
    if (low - i - 1 > lag_max) lag_max = low - i - 1;
    if (i + lead < count && low - i - 1 < lag_min) lag_min = low - i - 1;
  end

  $display("stash target: %0d lines in %0d cycles into slice %0d, %0d NPU reads hit by the memory rule, %0d serialized as hits",
           count, stop - start, slice, hits, record_hits);
  $display("stash target: NPU lag %0d to %0d lines (limit %0d), bulk port offered %0d beats in %0d cycles",
           lag_min, lag_max, 8 * NUM_SETS, stream_beats, stop - start);
  require(order_errors == 0, $sformatf(
          "stash_target: %0d stashed lines without a stash and a later NPU read in the record",
          order_errors));
  require(lag_max < 8 * NUM_SETS, $sformatf(
          "stash_target: the NPU lagged by %0d lines, the target allows fewer than %0d", lag_max,
          8 * NUM_SETS));
  if (prefetch_rerun && $test$plusargs("PF_DISABLE_CLEAR")) begin
    report_figure("stash_read_hit_rate_bp_pf_disable_clear", int'(longint'(hits) * 10000 / count));
  end else begin
    report_target_min("stash_read_hit_rate_bp", int'(longint'(hits) * 10000 / count), 9800);
  end
endtask

// ============================================================================
// Isolation target
// ============================================================================

// Fixed trace of partition 1: lines of a 3 MiB footprint and the gaps
// between issues, drawn once from a fixed seed so every build and run sees
// the same trace
localparam int unsigned TRACE_READS = 16384;
localparam int unsigned TRACE_FOOTPRINT_LINES = 3 * 1024 * 1024 / 64;

line_addr_t  trace_lines[TRACE_READS];
int unsigned trace_gaps [TRACE_READS];

function automatic void draw_trace(addr_t base, real beats_per_cycle);
  logic [63:0] state = 64'h9E37_79B9_7F4A_7C15;
  for (int k = 0; k < TRACE_READS; k++) begin
    real uniform;
    state = state ^ (state << 13);
    state = state ^ (state >> 7);
    state = state ^ (state << 17);
    trace_lines[k] = line_of(base) + line_addr_t'(state[40:8] % TRACE_FOOTPRINT_LINES);
    uniform = real'(state[63:44]) / real'(1 << 20);
    trace_gaps[k] = int'(-$ln(1.0 - uniform) * (2.0 / beats_per_cycle));
  end
endfunction

// One pass of the trace on the NPU port, each outstanding read with its own
// ID.  Returns the hit rate of its serialized reads in basis points and the
// latencies of its hits.
task automatic run_trace(output int unsigned hit_bp, output int unsigned reads,
                         ref int hit_latencies[$]);
  int                  npu = role_port(PROFILE_NPU);
  mnd_axi_master_state master = get_master(npu);
  int                  first = model.reads_done.size();
  int unsigned         hits = 0;
  longint              next_issue = cycle;
  hit_latencies.delete();
  for (int k = 0; k < TRACE_READS; k++) begin
    int id;
    next_issue += trace_gaps[k];
    while (cycle < next_issue) @(posedge clk);
    id = master.free_read_id(0, 63);
    while (id < 0) begin
      @(posedge clk);
      id = master.free_read_id(0, 63);
    end
    master.send(make_line_read(addr_of(trace_lines[k]), id, 1));
  end
  while (master.pending != 0) @(posedge clk);
  reads = 0;
  for (int i = first; i < model.reads_done.size(); i++) begin
    if (model.reads_done[i].port != npu) continue;
    reads++;
    if (model.reads_done[i].all_hit) begin
      hits++;
      hit_latencies.push_back(int'(model.reads_done[i].first_cycle -
                                   model.reads_done[i].accept_cycle));
    end
  end
  hit_bp = reads == 0 ? 0 : hits * 10000 / reads;
endtask

// Partition 1 (NPU port, real-time, ways 0x00FF, read-allocate) runs the
// trace after a warm-up pass, alone and then while partition 2 (bulk port,
// bulk class, ways 0xFF00) streams 4-line bursts at 60% load over a
// disjoint 16 MiB footprint.  The measured pass alone is the warm-up of the
// pass with the stream.
task automatic test_isolation();
  int          bulk = role_port(PROFILE_BULK);
  int          alone_latencies [$];
  int          shared_latencies[$];
  int unsigned alone_bp;
  int unsigned shared_bp;
  int unsigned alone_reads;
  int unsigned shared_reads;
  int unsigned warm_bp;
  int unsigned warm_reads;
  int          alone_p99;
  int          shared_p99;
  int          rate_difference;
  real         trace_load = 0.6;
  longint      start;

  wait_init_done();
  program_qos_identity();
  commit_partition(1, 16'h00FF, stash_policy(1, 0, 0, 0, 0, 1));
  commit_partition(2, 16'hFF00, stash_policy(1, 1, 0, 0, 0, 2));
  set_part_en(1'b1);
  set_requesters(100, 0, 0);
  isolation_prefetch_setup();
  draw_trace(40'h10_0000_0000, trace_load);

  start = cycle;
  run_trace(warm_bp, warm_reads, alone_latencies);
  $display("isolation: warm-up pass of %0d reads, hit rate %0d bp, %0d cycles", warm_reads,
           warm_bp, cycle - start);

  start = cycle;
  run_trace(alone_bp, alone_reads, alone_latencies);
  alone_p99 = percentile(alone_latencies, 990);
  $display("isolation: alone, %0d reads, hit rate %0d.%02d%%, p99 hit latency %0d cycles, %0d cycles",
           alone_reads, alone_bp / 100, alone_bp % 100, alone_p99, cycle - start);

  stop_traffic = 1'b0;
  stream_beats = 0;
  fork
    bulk_stream(bulk, 2, 40'h60_0000_0000, 16 * 1024 * 1024 / LINE_BYTES, 0.6);
  join_none
  repeat (2000) @(posedge clk);
  start = cycle;
  run_trace(shared_bp, shared_reads, shared_latencies);
  shared_p99 = percentile(shared_latencies, 990);
  $display("isolation: with the stream, %0d reads, hit rate %0d.%02d%%, p99 hit latency %0d cycles, %0d cycles, stream %0d beats",
           shared_reads, shared_bp / 100, shared_bp % 100, shared_p99, cycle - start, stream_beats);
  stop_traffic = 1'b1;
  wait fork;
  stop_traffic = 1'b0;
  wait_all_idle();

  require(alone_reads == TRACE_READS && shared_reads == TRACE_READS, $sformatf(
          "isolation: %0d and %0d reads completed of %0d", alone_reads, shared_reads, TRACE_READS));
  rate_difference = int'(alone_bp) - int'(shared_bp);
  if (rate_difference < 0) rate_difference = -rate_difference;
  $display("isolation: hit rate difference %0d bp, p99 hit latency difference %0d cycles",
           rate_difference, shared_p99 - alone_p99);
  isolation_report("isolation_hit_rate_difference_bp", rate_difference, 200);
  isolation_report("isolation_p99_hit_latency_increase", shared_p99 - alone_p99 < 0 ? 0 :
                   shared_p99 - alone_p99, 4);
endtask

// ============================================================================
// Stash line rate into one slice
// ============================================================================

// Records of the stream slice, of any operation, in [first, last)
function automatic int unsigned records_between(longint first, longint last);
  int unsigned count = 0;
  foreach (slice_record_cycles[i]) begin
    if (slice_record_cycles[i] >= first && slice_record_cycles[i] < last) count++;
  end
  return count;
endfunction

// Cycles in [first, last) in which the block held back the ISP's W channel
function automatic int unsigned isp_w_stalls_between(longint first, longint last);
  int unsigned count = 0;
  foreach (isp_w_stall_cycles[i]) begin
    if (isp_w_stall_cycles[i] >= first && isp_w_stall_cycles[i] < last) count++;
  end
  return count;
endfunction

// One requester port takes at most one 256-bit W beat per cycle, so a stream
// of full-line stashes offers at most 0.5 line per cycle.  The slice holding
// a pinned stash region must take that rate with a dirty victim for every
// stash, without holding back the ISP's W channel.  The stream first fills
// the partition's eight ways of the slice with dirty lines, and the window
// starts after that.  With the NPU reading each stashed line behind the ISP
// the slice serializes a stash and a read per line, one lookup per cycle at
// the port's rate.  Rates and lookups are counted in the slice's record over
// the middle of each stream, and the figures of both phases are printed
// before any of them is checked.
task automatic test_stash_rate();
  int          isp = role_port(PROFILE_ISP);
  int          slice = NUM_SLICES > 5 ? 5 : NUM_SLICES - 1;
  addr_t       base = 40'h30_0000_0000;
  int unsigned fill = 8 * NUM_SETS;
  int unsigned count = 8192;
  int unsigned skip = 1024;
  int unsigned window;
  longint      first;
  longint      last;
  int unsigned records;
  int unsigned held_alone;
  int unsigned held_reading;
  int          stash_rate;
  int          reading_rate;
  int          lookup_rate;

  stash_target_setup(slice, base, fill + 2 * count);
  stream_slice = slice;
  stream_watch = 1'b1;

  // Stashes alone, unprotected, after every way of the partition holds a
  // dirty line
  w_watch = 1'b1;
  stash_and_read(base, fill + count, 0, 0, 0, 1'b0, 0);
  wait_all_idle();
  window = count - 2 * skip;
  first  = slice_stash_cycles[fill+skip];
  last   = slice_stash_cycles[fill+skip+window];
  stash_rate = int'(longint'(window) * 1000 / (last - first));
  records = records_between(first, last);
  held_alone = isp_w_stalls_between(first, last);
  $display("stash rate: %0d stash lines and %0d records in slice %0d over %0d cycles, ISP port W beats %0d, W held %0d cycles, %0d of them in the window",
           window, records, slice, last - first, w_beats[isp], w_stalls[isp], held_alone);

  // Stashes with one reader and the NPU reading each line right behind
  slice_stash_cycles.delete();
  slice_read_cycles.delete();
  slice_record_cycles.delete();
  stash_and_read(base + addr_t'(fill + count) * LINE_BYTES, count, 0, 1024, 1, 1'b1, 48);
  wait_all_idle();
  window       = count - 3 * skip;
  first        = slice_stash_cycles[2 * skip];
  last         = slice_stash_cycles[2*skip+window];
  records      = records_between(first, last);
  reading_rate = int'(longint'(window) * 1000 / (last - first));
  lookup_rate  = int'(longint'(records) * 1000 / (last - first));
  held_reading = isp_w_stalls_between(first, last);
  $display("stash rate: with the NPU reading, %0d stash lines and %0d records in slice %0d over %0d cycles, W held %0d cycles in the window",
           window, records, slice, last - first, held_reading);
  stream_watch = 1'b0;
  w_watch      = 1'b0;

  report_target_min("stash_line_rate_permille", stash_rate, 500);
  report_target("stash_isp_w_held_cycles", int'(held_alone), 0);
  report_target_min("stash_line_rate_npu_reading_permille", reading_rate, 500);
  report_target("stash_isp_w_held_cycles_npu_reading", int'(held_reading), 0);
  report_target_min("stash_slice_lookups_permille", lookup_rate, 1000);
endtask

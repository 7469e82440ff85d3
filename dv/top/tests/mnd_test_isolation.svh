// ============================================================================
// mnd_test_isolation.svh : isolation beside a stream of the same class
// ============================================================================

// ============================================================================
// Trace over more lines than its ways hold
// ============================================================================

// Every set of every slice gets THRASH_LINES_PER_SET trace lines, half as
// many again as the partition's eight ways, so after the warm-up each of
// those ways holds a trace line and the trace keeps replacing its own lines.
// Lines and gaps come from a fixed seed, so every run sees the same trace.
localparam int unsigned THRASH_LINES_PER_SET = 12;
localparam int unsigned THRASH_TRACE_WAYS = 8;

line_addr_t  thrash_footprint[$];
line_addr_t  thrash_lines    [$];
int unsigned thrash_gaps     [$];

function automatic void draw_thrash_trace(addr_t base, int unsigned reads, real beats_per_cycle);
  logic [63:0] state = 64'h2545_F491_4F6C_DD1D;
  thrash_footprint.delete();
  thrash_lines.delete();
  thrash_gaps.delete();
  for (int slice = 0; slice < NUM_SLICES; slice++) begin
    for (int set = 0; set < NUM_SETS; set++) begin
      line_addr_t picked[$];
      lines_of_slice_set(slice, set, THRASH_LINES_PER_SET, base, picked);
      foreach (picked[i]) thrash_footprint.push_back(picked[i]);
    end
  end
  for (int k = 0; k < reads; k++) begin
    real uniform;
    state = state ^ (state << 13);
    state = state ^ (state >> 7);
    state = state ^ (state << 17);
    thrash_lines.push_back(thrash_footprint[state[40:8] % thrash_footprint.size()]);
    uniform = real'(state[63:44]) / real'(1 << 20);
    thrash_gaps.push_back(int'(-$ln(1.0 - uniform) * (2.0 / beats_per_cycle)));
  end
endfunction

// The first count reads of the trace on the NPU port in partition 1, each
// outstanding read with its own ID. Returns the hit rate of its reads in
// basis points and the latencies of its hits.
task automatic run_thrash_trace(int unsigned count, output int unsigned hit_bp,
                                output int unsigned reads, ref int hit_latencies[$]);
  int                  npu = role_port(PROFILE_NPU);
  mnd_axi_master_state master = get_master(npu);
  int                  first = model.reads_done.size();
  int unsigned         hits = 0;
  longint              next_issue = cycle;
  hit_latencies.delete();
  for (int k = 0; k < count; k++) begin
    int id;
    next_issue += thrash_gaps[k];
    while (cycle < next_issue) @(posedge clk);
    id = master.free_read_id(0, 63);
    while (id < 0) begin
      @(posedge clk);
      id = master.free_read_id(0, 63);
    end
    master.send(make_line_read(addr_of(thrash_lines[k]), id, 1));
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

// Ways of the trace partition that hold one of its lines, over all sets
function automatic int unsigned trace_ways_held();
  int unsigned held = 0;
  for (int slice = 0; slice < NUM_SLICES; slice++) begin
    for (int set = 0; set < NUM_SETS; set++) begin
      for (int way = 0; way < THRASH_TRACE_WAYS; way++) begin
        int unsigned key = model.lines.way_key(slice, set, way);
        if (model.lines.ways.exists(key) && model.lines.ways[key].owner == 1) held++;
      end
    end
  end
  return held;
endfunction

// ============================================================================
// The test
// ============================================================================

// Partition 1 (NPU port, ways 0x00FF, read-allocate) runs the trace after a
// warm-up over its first reads, alone and then while partition 2 (bulk port, ways 0xFF00,
// read- and write-allocate) streams 4-line bursts of reads and writes at 60%
// load over a 16 MiB footprint, so it keeps evicting its own dirty lines.
// Both partitions are in the real-time class, so the stream shares the
// trace's queues in every slice. The trace must fill every way of its mask,
// and the stream must have caused write-backs during the measured pass.
task automatic test_isolation_thrash();
  int          bulk = role_port(PROFILE_BULK);
  int          alone_latencies [$];
  int          shared_latencies[$];
  int unsigned alone_bp;
  int unsigned shared_bp;
  int unsigned alone_reads;
  int unsigned shared_reads;
  int unsigned warm_bp;
  int unsigned warm_reads;
  int unsigned ways_held;
  int unsigned capacity = NUM_SLICES * NUM_SETS * THRASH_TRACE_WAYS;
  int unsigned warm_reads_drawn = 3 * NUM_SLICES * NUM_SETS * THRASH_LINES_PER_SET;
  int unsigned reads = 5 * NUM_SLICES * NUM_SETS * THRASH_LINES_PER_SET;
  int unsigned writes_before;
  int unsigned write_backs;
  int          alone_p99;
  int          shared_p99;
  int          rate_difference;
  real         trace_load = 0.6;
  longint      start;
  void'($value$plusargs("TRACE_READS=%d", reads));

  wait_init_done();
  program_qos_identity();
  commit_partition(1, 16'h00FF, stash_policy(1, 0, 0, 0, 0, regs("MND_CLASS_REALTIME")));
  commit_partition(2, 16'hFF00, stash_policy(1, 1, 0, 0, 0, regs("MND_CLASS_REALTIME")));
  set_part_en(1'b1);
  set_requesters(100, 0, 0);
  isolation_prefetch_setup();
  draw_thrash_trace(40'h10_0000_0000, reads > warm_reads_drawn ? reads : warm_reads_drawn,
                    trace_load);

  start = cycle;
  run_thrash_trace(warm_reads_drawn, warm_bp, warm_reads, alone_latencies);
  ways_held = trace_ways_held();
  $display("isolation_thrash: warm-up pass of %0d reads over %0d lines, hit rate %0d bp, %0d cycles, %0d of %0d trace ways hold trace lines",
           warm_reads, thrash_footprint.size(), warm_bp, cycle - start, ways_held, capacity);
  require(ways_held == capacity, $sformatf(
          "isolation_thrash: the trace holds %0d of the %0d ways of its mask", ways_held,
          capacity));

  start = cycle;
  run_thrash_trace(reads, alone_bp, alone_reads, alone_latencies);
  alone_p99 = percentile(alone_latencies, 990);
  $display("isolation_thrash: alone, %0d reads, hit rate %0d.%02d%%, p99 hit latency %0d cycles, %0d cycles",
           alone_reads, alone_bp / 100, alone_bp % 100, alone_p99, cycle - start);

  stop_traffic = 1'b0;
  stream_beats = 0;
  fork
    bulk_stream(bulk, 2, 40'h60_0000_0000, 16 * 1024 * 1024 / LINE_BYTES, 0.6);
  join_none
  repeat (2000) @(posedge clk);
  writes_before = get_memory(0).writes;
  for (int m = 1; m < NUM_MEM_PORTS; m++) writes_before += get_memory(m).writes;
  start = cycle;
  run_thrash_trace(reads, shared_bp, shared_reads, shared_latencies);
  write_backs = 0;
  for (int m = 0; m < NUM_MEM_PORTS; m++) write_backs += get_memory(m).writes;
  write_backs -= writes_before;
  shared_p99 = percentile(shared_latencies, 990);
  $display("isolation_thrash: with the stream, %0d reads, hit rate %0d.%02d%%, p99 hit latency %0d cycles, %0d cycles, stream %0d beats, %0d memory writes",
           shared_reads, shared_bp / 100, shared_bp % 100, shared_p99, cycle - start,
           stream_beats, write_backs);
  stop_traffic = 1'b1;
  wait fork;
  stop_traffic = 1'b0;
  wait_all_idle();

  require(alone_reads == reads && shared_reads == reads, $sformatf(
          "isolation_thrash: %0d and %0d reads completed of %0d", alone_reads, shared_reads,
          reads));
  require(write_backs != 0, "isolation_thrash: the stream wrote no dirty line back");
  rate_difference = int'(alone_bp) - int'(shared_bp);
  if (rate_difference < 0) rate_difference = -rate_difference;
  $display("isolation_thrash: hit rate difference %0d bp, p99 hit latency difference %0d cycles",
           rate_difference, shared_p99 - alone_p99);
  isolation_report("isolation_thrash_hit_rate_difference_bp", rate_difference, 200);
  isolation_report("isolation_thrash_p99_hit_latency_increase", shared_p99 - alone_p99 < 0 ? 0 :
                   shared_p99 - alone_p99, 4);
endtask

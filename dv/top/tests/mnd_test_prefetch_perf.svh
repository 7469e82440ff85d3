// ============================================================================
// mnd_test_prefetch_perf.svh : prefetch coverage figure and prefetching reruns
// ============================================================================

// ============================================================================
// Prefetch settings of the target reruns
// ============================================================================

// +PREFETCH reruns a target test with ENABLE set and DISTANCE 32 in every
// partition whose class is not critical. +PREFETCH_BOTH also turns on the
// prefetcher of the isolation trace's partition, whose figures are then
// reported without a limit, and +THRASH_PINNED moves the isolation tests'
// thrashing stream into a region pinned to one slice.
bit prefetch_rerun = 1'b0;
bit prefetch_both = 1'b0;
bit thrash_pinned = 1'b0;

initial begin
  prefetch_both  = $test$plusargs("PREFETCH_BOTH");
  prefetch_rerun = $test$plusargs("PREFETCH") || prefetch_both;
  thrash_pinned  = $test$plusargs("THRASH_PINNED");
end

localparam int unsigned PREFETCH_DISTANCE = 32;

function automatic int unsigned prefetch_word(bit enable, int unsigned distance);
  return (enable ? regs("MND_PREFETCH_ENABLE") : 0) |
      (distance << regs("MND_PREFETCH_DISTANCE_SHIFT"));
endfunction

// PREFETCH of the partitions in mask, made active at one epoch boundary
task automatic prefetch_set(int unsigned mask, bit enable, int unsigned distance);
  int unsigned value;
  int unsigned status;
  int unsigned polls = 0;
  if (mask == 0) return;
  for (int p = 0; p < NUM_PARTS; p++) begin
    if (mask[p]) apb_write(mnd_part_reg(p, regs("MND_PART_PREFETCH")), prefetch_word(enable, distance));
  end
  apb_write(regs("MND_COMMIT"), mask);
  apb_write(regs("MND_EPOCH_ADVANCE"), mask);
  repeat (4) @(posedge clk);
  for (int p = 0; p < NUM_PARTS; p++) begin
    if (!mask[p]) continue;
    apb_read(mnd_part_reg(p, regs("MND_PART_ACTIVE_PREFETCH")), value);
    require(value == prefetch_word(enable, distance), $sformatf(
            "partition %0d ACTIVE_PREFETCH %08h after the epoch boundary, programmed %08h", p, value,
            prefetch_word(enable, distance)));
  end
  do begin
    apb_read(regs("MND_STATUS"), status);
    polls++;
    if (polls > 20 * NUM_SETS + 1000) begin
      tb_error($sformatf("STATUS %08h stays busy after a prefetch settings change", status));
      return;
    end
  end while ((status & (regs("MND_STATUS_DRAIN_BUSY") | regs("MND_STATUS_MAINT_BUSY"))) != 0);
  $display("prefetch: ENABLE %0b, DISTANCE %0d in partitions %02h", enable, distance, mask);
endtask

// Partitions whose active class is not critical
task automatic non_critical_partitions(output int unsigned mask);
  int unsigned policy;
  mask = 0;
  for (int p = 0; p < NUM_PARTS; p++) begin
    apb_read(mnd_part_reg(p, regs("MND_PART_ACTIVE_POLICY")), policy);
    if (((policy >> regs("MND_POLICY_CLASS_SHIFT")) & regs("MND_POLICY_CLASS_MASK")) !=
        regs("MND_CLASS_CRITICAL")) begin
      mask |= 1 << p;
    end
  end
endtask

// Rerun setting after a test's own setup: ENABLE and DISTANCE 32 in every
// non-critical partition but those in keep_off
task automatic prefetch_rerun_setup(int unsigned keep_off = 0);
  int unsigned mask;
  if (!prefetch_rerun) return;
  non_critical_partitions(mask);
  prefetch_set(mask & ~keep_off, 1'b1, PREFETCH_DISTANCE);
endtask

// Isolation reruns: the trace's partition 1 keeps its prefetcher off while
// the thrashing partition's is on, unless +PREFETCH_BOTH. The thrashing
// stream's footprint is pinned to one slice with +THRASH_PINNED.
task automatic isolation_prefetch_setup();
  prefetch_rerun_setup(prefetch_both ? 0 : 1 << 1);
  if (thrash_pinned) pin_region(4, 40'h60_0000_0000, 16 * 1024 * 1024 / 4096, NUM_SLICES - 1);
endtask

// The isolation targets bind with the trace's prefetcher off, and with both
// prefetchers on the change is reported without a limit
function automatic void isolation_report(string name, int figure, int limit);
  if (prefetch_both) report_figure({name, thrash_pinned ? "_pf_both_pinned" : "_pf_both"}, figure);
  else report_target(name, figure, limit);
endfunction

// A figure without a limit, one line each
function automatic void report_figure(string name, int figure);
  $display("FIGURE %s %0d", name, figure);
endfunction

function automatic int mean_of(int values[$]);
  longint sum = 0;
  if (values.size() == 0) return -1;
  foreach (values[i]) sum += values[i];
  return int'(sum / values.size());
endfunction

// ============================================================================
// Coverage monitor
// ============================================================================

// The first serialization record of each watched demand line read, and
// whether a merge went into an MSHR that a prefetch allocated. An MSHR is
// open from its SER_MISS_ALLOC record to the fix-up of its line in the same
// slice (interface section 5.3).
bit               pf_watch = 1'b0;
int               pf_watch_port = -1;
bit               pf_open_prefetch [NUM_SLICES][line_addr_t];
mnd_ser_outcome_e pf_demand_outcome[line_addr_t];
bit               pf_demand_covered[line_addr_t];
int unsigned      pf_records_prefetch;
int unsigned      pf_records_filled;

always @(posedge clk) begin
  if (rst_n && pf_watch) begin
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (ser_valid[s] === 1'b1) begin
        mnd_ser_t   record = ser_rec[s];
        line_addr_t line = record.line;
        if (record.op == OP_PREFETCH) begin
          pf_records_prefetch++;
          if (record.outcome == SER_MISS_ALLOC) begin
            pf_open_prefetch[s][line] = 1'b1;
            pf_records_filled++;
          end
        end else if (record.op == OP_FIXUP) begin
          if (pf_open_prefetch[s].exists(line)) pf_open_prefetch[s].delete(line);
          else pf_open_prefetch[s][line] = 1'b0;
        end else if (record.op == OP_READ || record.op == OP_WRITE) begin
          if (record.op == OP_READ && int'(record.port) == pf_watch_port &&
              !pf_demand_outcome.exists(line)) begin
            pf_demand_outcome[line] = mnd_ser_outcome_e'(record.outcome);
            pf_demand_covered[line] = record.outcome == SER_HIT ||
                (record.outcome == SER_MISS_MERGE && pf_open_prefetch[s].exists(line) &&
                 pf_open_prefetch[s][line]);
          end
          if (record.outcome == SER_MISS_ALLOC) pf_open_prefetch[s][line] = 1'b0;
        end
      end
    end
  end
end

// ============================================================================
// Prefetch coverage (interface section 12.9)
// ============================================================================

localparam int unsigned PF_STREAMS = 8;
localparam int unsigned PF_STREAM_LINES = 256;
localparam int unsigned PF_STREAM_GAP = 4;
// Streams of a run lie this many lines apart, so each starts a new entry
localparam int unsigned PF_STREAM_SPACING = 4096;

// Eight streams of 256 lines, one after another, one line read every four
// cycles on one port, each read with its own ID. Returns the coverage and
// the hit share in basis points, counted from the fifth line of each stream,
// and the latency of every read. With ENABLE set the watch stays on for the
// life of the last prefetches (interface section 6.9).
task automatic pf_stream_run(string name, int port, int part, addr_t base, bit enable,
                             output int unsigned covered_bp, output int unsigned hit_bp,
                             ref int latencies[$]);
  mnd_axi_master_state master = get_master(port);
  mnd_axi_txn          reads[$];
  line_addr_t          counted[$];
  int unsigned         covered = 0;
  int unsigned         hits = 0;
  longint              next_issue = cycle;
  longint              start = cycle;

  pf_demand_outcome.delete();
  pf_demand_covered.delete();
  pf_records_prefetch = 0;
  pf_records_filled   = 0;
  pf_watch_port = port;
  pf_watch      = 1'b1;
  for (int stream = 0; stream < PF_STREAMS; stream++) begin
    for (int i = 0; i < PF_STREAM_LINES; i++) begin
      line_addr_t line = line_of(base) + line_addr_t'(stream * PF_STREAM_SPACING + i);
      mnd_axi_txn txn;
      int         id;
      next_issue += PF_STREAM_GAP;
      while (cycle < next_issue) @(posedge clk);
      id = master.free_read_id(0, 255);
      while (id < 0) begin
        @(posedge clk);
        id = master.free_read_id(0, 255);
      end
      txn = make_line_read(addr_of(line), id, part);
      master.send(txn);
      reads.push_back(txn);
      if (i >= 4) counted.push_back(line);
    end
  end
  while (master.pending != 0) @(posedge clk);
  if (enable) repeat (500) @(posedge clk);
  pf_watch = 1'b0;

  latencies.delete();
  foreach (reads[i]) begin
    require(reads[i].done, $sformatf("%s: %s did not complete", name, reads[i].describe()));
    latencies.push_back(int'(reads[i].first_cycle - reads[i].accept_cycle));
  end
  foreach (counted[i]) begin
    if (!pf_demand_outcome.exists(counted[i])) begin
      tb_error($sformatf("%s: no serialization record of the read of line %09h", name, counted[i]));
      continue;
    end
    if (pf_demand_covered[counted[i]]) covered++;
    if (pf_demand_outcome[counted[i]] == SER_HIT) hits++;
  end
  covered_bp = counted.size() == 0 ? 0 : covered * 10000 / counted.size();
  hit_bp     = counted.size() == 0 ? 0 : hits * 10000 / counted.size();
  $display("%s: %0d reads in %0d cycles, %0d counted, %0d covered, %0d hit, %0d prefetch records, %0d filled",
           name, reads.size(), cycle - start, counted.size(), covered, hits, pf_records_prefetch,
           pf_records_filled);
endtask

task automatic pf_counters(string name, int part);
  string       names[5] = '{"ISSUED", "PRESENT", "FILLED", "DROPPED", "USEFUL"};
  int unsigned value;
  string       text = "";
  foreach (names[c]) begin
    apb_read(mnd_pf_cnt_reg(part, regs({"MND_PF_CNT_", names[c]})), value);
    text = {text, $sformatf(" %s %0d", names[c], value)};
  end
  $display("%s: prefetch counters of partition %0d:%s", name, part, text);
endtask

// One port reads the streams over a hashed footprint with ENABLE clear and
// set, then over a region pinned to one slice. Only the hashed coverage with
// ENABLE set has a limit.
task automatic test_pf_stream();
  int          port = role_port(PROFILE_BULK);
  int          part = 0;
  int          slice = NUM_SLICES > 2 ? 2 : 0;
  int          latencies[$];
  int unsigned covered_bp;
  int unsigned hit_bp;
  addr_t       hashed_off = 40'h30_0000_0000;
  addr_t       hashed_on = 40'h31_0000_0000;
  addr_t       pinned_base = 40'h32_0000_0000;
  addr_t       pinned_off = pinned_base;
  addr_t       pinned_on = pinned_base + addr_t'(PF_STREAMS * PF_STREAM_SPACING) * LINE_BYTES;
  int unsigned pinned_pages = 2 * PF_STREAMS * PF_STREAM_SPACING * LINE_BYTES / 4096;

  standard_setup();
  set_memories(58, 58, 100, 0);
  set_requesters(100, 0, 0);
  pin_region(2, pinned_base, pinned_pages, slice);

  // Hashed streams, ENABLE clear and set
  prefetch_set(1 << part, 1'b0, PREFETCH_DISTANCE);
  pf_stream_run("pf_stream hashed, ENABLE clear", port, part, hashed_off, 1'b0, covered_bp, hit_bp,
                latencies);
  report_figure("pf_stream_hashed_off_hit_share_bp", int'(hit_bp));
  report_figure("pf_stream_hashed_off_latency_mean", mean_of(latencies));
  report_figure("pf_stream_hashed_off_latency_p99", percentile(latencies, 990));

  prefetch_set(1 << part, 1'b1, PREFETCH_DISTANCE);
  pf_stream_run("pf_stream hashed, ENABLE set", port, part, hashed_on, 1'b1, covered_bp, hit_bp,
                latencies);
  pf_counters("pf_stream hashed", part);
  report_figure("pf_stream_hashed_on_hit_share_bp", int'(hit_bp));
  report_figure("pf_stream_hashed_on_latency_mean", mean_of(latencies));
  report_figure("pf_stream_hashed_on_latency_p99", percentile(latencies, 990));
  report_target_min("pf_stream_hashed_coverage_bp", int'(covered_bp), 9000);

  // A stream in a region pinned to one slice
  prefetch_set(1 << part, 1'b0, PREFETCH_DISTANCE);
  pf_stream_run("pf_stream pinned, ENABLE clear", port, part, pinned_off, 1'b0, covered_bp, hit_bp,
                latencies);
  report_figure("pf_stream_pinned_off_hit_share_bp", int'(hit_bp));
  report_figure("pf_stream_pinned_off_latency_mean", mean_of(latencies));
  report_figure("pf_stream_pinned_off_latency_p99", percentile(latencies, 990));

  prefetch_set(1 << part, 1'b1, PREFETCH_DISTANCE);
  pf_stream_run("pf_stream pinned, ENABLE set", port, part, pinned_on, 1'b1, covered_bp, hit_bp,
                latencies);
  pf_counters("pf_stream pinned", part);
  report_figure("pf_stream_pinned_on_coverage_bp", int'(covered_bp));
  report_figure("pf_stream_pinned_on_hit_share_bp", int'(hit_bp));
  report_figure("pf_stream_pinned_on_latency_mean", mean_of(latencies));
  report_figure("pf_stream_pinned_on_latency_p99", percentile(latencies, 990));
  prefetch_set(1 << part, 1'b0, PREFETCH_DISTANCE);
endtask

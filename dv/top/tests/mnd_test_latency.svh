// ============================================================================
// mnd_test_latency.svh : hit and miss latency targets
// ============================================================================

// Latency of a completed read: AR handshake to its first R beat, with RREADY
// held high so the first beat is taken in the cycle it is valid
function automatic int read_latency(mnd_axi_txn txn);
  return int'(txn.first_cycle - txn.accept_cycle);
endfunction

function automatic bit last_read_hit();
  if (model.reads_done.size() == 0) return 1'b0;
  return model.reads_done[$].all_hit;
endfunction

// Unloaded hits of several burst shapes in the critical and the bulk class,
// then unloaded misses into empty sets with a fixed memory latency
task automatic test_lat_unloaded();
  int         cpu = role_port(PROFILE_CPU);
  int         hit_worst = -1;
  int         miss_worst = -1;
  int         miss_limit = 0;
  mnd_axi_txn txn;
  standard_setup();
  set_memories(58, 58, 100, 0);
  set_requesters(100, 0, 0);

  for (int k = 0; k < 16; k++) begin
    line_addr_t line = fresh_line();
    int         partition = k % 2 == 0 ? 1 : 0;
    mnd_axi_txn warm = make_line_write(addr_of(line), 1, 0);
    int         latency;
    send(cpu, warm);
    wait_txn(warm);
    repeat (100) @(posedge clk);
    case (k / 2 % 4)
      0: txn = make_line_read(addr_of(line), 2, partition);
      1: txn = make_txn(1'b0, addr_of(line) + 8, 3, 2, BURST_INCR, 2, partition);
      2: txn = make_txn(1'b0, addr_of(line) + 32, 1, 5, BURST_WRAP, 2, partition);
      default: txn = make_txn(1'b0, addr_of(line) + 40, 3, 3, BURST_FIXED, 2, partition);
    endcase
    send(cpu, txn);
    wait_txn(txn);
    latency = read_latency(txn);
    require(last_read_hit(), $sformatf("lat_unloaded: warmed read %s did not hit", txn.describe()));
    $display("unloaded hit, %s: %0d cycles", txn.describe(), latency);
    if (latency > hit_worst) hit_worst = latency;
  end
  report_target("unloaded_read_hit_latency", hit_worst, 12);

  for (int k = 0; k < 8; k++) begin
    line_addr_t   line = fresh_line();
    mnd_mem_state memory;
    int           dram;
    int           latency;
    repeat (100) @(posedge clk);
    txn = make_line_read(addr_of(line), 3, k % 2 == 0 ? 1 : 0);
    send(cpu, txn);
    wait_txn(txn);
    latency = read_latency(txn);
    memory = get_memory(model.memory_port_of(line));
    dram = memory.read_latency.exists(line) ? memory.read_latency[line] : -1;
    require(dram > 0, $sformatf("lat_unloaded: no memory read seen for the miss of line %09h", line
            ));
    $display("unloaded miss, %s: %0d cycles, memory %0d cycles", txn.describe(), latency, dram);
    // Keep the miss with the largest margin over its own memory latency
    if (miss_worst < 0 || latency - dram > miss_worst - (miss_limit - hit_worst - 8)) begin
      miss_worst = latency;
      miss_limit = hit_worst + dram + 8;
    end
  end
  report_target("unloaded_read_miss_latency", miss_worst, miss_limit);
endtask

// Section 12.3 of the interface specification: every port offers 0.6 data
// beats per cycle of single-line reads and writes (two to one) to random
// lines of a warmed 2 MiB footprint.  The CPU port is critical, with one ID
// per outstanding read, the NPU real-time and the others bulk.  The memory
// latency is fixed at 58 cycles.
addr_t load_base = 40'h20_0000_0000;
int unsigned load_lines = 32768;

// With +PREFETCH every second read of a port that is not critical continues
// a unit-stride stream of 64 lines from a page boundary of a footprint the
// cache does not hold, so the prefetcher has streams to follow.
addr_t stream_base = 40'h28_0000_0000;

task automatic load_port(int port, int partition, bit unique_ids);
  mnd_axi_master_state master = get_master(port);
  real next_issue = real'(cycle);
  int kind = 0;
  int stream_left = 0;
  addr_t stream_next = stream_base + addr_t'(port) * 40'h1_0000_0000;
  while (!stop_traffic) begin
    addr_t      address = load_base + addr_t'($urandom_range(load_lines - 1) * LINE_BYTES);
    mnd_axi_txn txn;
    int         id;
    if (prefetch_rerun && !unique_ids && kind == 1) begin
      if (stream_left == 0) begin
        stream_next = (stream_next + 40'h4_0000) & ~addr_t'(4095);
        stream_left = 64;
      end
      address = stream_next;
      stream_next += LINE_BYTES;
      stream_left--;
    end
    // Exponential gaps with a mean of two beats at 0.6 beats per cycle
    next_issue += -$ln(1.0 - real'($urandom_range(999_999)) / 1.0e6) * (2.0 / 0.6);
    while (real'(cycle) < next_issue) @(posedge clk);
    if (kind == 2) begin
      txn = make_line_write(address, $urandom_range(15), partition);
    end else begin
      id = unique_ids ? master.free_read_id(64, 255) : $urandom_range(15);
      while (id < 0) begin
        @(posedge clk);
        id = master.free_read_id(64, 255);
      end
      txn = make_line_read(address, id, partition);
    end
    kind = (kind + 1) % 3;
    master.send(txn);
  end
endtask

task automatic test_lat_loaded();
  int     cpu = role_port(PROFILE_CPU);
  int     npu = role_port(PROFILE_NPU);
  int     samples                      [$];
  int     minimum = 5000;
  int     first_summary;
  longint start;
  longint stop;
  void'($value$plusargs("LOAD_SAMPLES=%d", minimum));
  standard_setup();
  prefetch_rerun_setup();
  set_memories(58, 58, 100, 0);
  set_requesters(100, 0, 0);

  // Read every line of the footprint once
  for (int line = 0; line < load_lines; line += 8) begin
    int port = (line / 8) % NUM_PORTS;
    mnd_axi_master_state master = get_master(port);
    while (master.pending >= 32) @(posedge clk);
    master.send(make_txn(
                1'b0, load_base + addr_t'(line * LINE_BYTES), 15, 5, BURST_INCR, (line / 8) % 16, 0
                ));
  end
  wait_all_idle();

  // Run until the CPU port has enough hit samples, or twice the time that
  // should take at the offered load
  first_summary = model.reads_done.size();
  start = cycle;
  stop_traffic = 1'b0;
  for (int p = 0; p < NUM_PORTS; p++) begin
    automatic int port = p;
    automatic int partition = port == cpu ? 1 : (port == npu ? 2 : 0);
    fork
      load_port(port, partition, port == cpu);
    join_none
  end
  for (int scanned = first_summary; samples.size() < minimum && cycle - start < minimum * 10;) begin
    repeat (500) @(posedge clk);
    for (; scanned < model.reads_done.size(); scanned++) begin
      if (model.reads_done[scanned].port == cpu && model.reads_done[scanned].all_hit) begin
        samples.push_back(
            int'(model.reads_done[scanned].first_cycle - model.reads_done[scanned].accept_cycle));
      end
    end
  end
  stop = cycle;
  stop_traffic = 1'b1;
  wait fork;
  stop_traffic = 1'b0;
  wait_all_idle();

  $display("loaded: %0d critical read hits over %0d cycles", samples.size(), stop - start);
  require(
      samples.size() >= minimum, $sformatf(
      "lat_loaded: %0d critical read hits measured, at least %0d needed", samples.size(), minimum));
  report_target("critical_hit_latency_p999", percentile(samples, 999), 32);
  report_target("critical_hit_latency_max", max_of(samples), 48);
endtask

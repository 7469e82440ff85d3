// ============================================================================
// mnd_test_bypass.svh : reads after the last beat of a failed bypass fill
// ============================================================================

localparam int LATE_PART = 0;
localparam int LATE_OTHER_PART = 7;
localparam int LATE_PORT = 0;
localparam int LATE_HOLD_LIMIT = 600;
localparam int LATE_LOAD_LINES = 8;
localparam int LATE_LOAD_LATENCY = 60;

line_addr_t late_next = line_addr_t'(40'h68_0000_0000 >> 6);

// Fresh lines of one slice, each in a set of its own
function automatic line_addr_t late_line(int slice);
  do late_next += line_addr_t'(NUM_SETS + 5); while (model.slice_of(late_next) != slice);
  return late_next;
endfunction

// Partitions 0 and 7 keep their other settings and lose READ_ALLOC, so their
// read misses are bypasses
task automatic bypass_setup();
  int unsigned way_mask[NUM_PARTS];
  int unsigned policy  [NUM_PARTS];
  standard_setup();
  foreach (way_mask[p]) way_mask[p] = regs("MND_PART_WAY_MASK_RESET");
  foreach (policy[p]) policy[p] = regs("MND_PART_POLICY_RESET") & ~regs("MND_POLICY_READ_ALLOC");
  set_partitions((1 << LATE_PART) | (1 << LATE_OTHER_PART), way_mask, policy);
  set_requesters(100, 0, 0);
endtask

task automatic wait_until(longint target);
  while (cycle < target) @(posedge clk);
endtask

// Each transfer answers the response of the fill beat it uses, and one
// answered OKAY carries the memory's bytes
function automatic void expect_fill_responses(string where, mnd_axi_txn txn,
                                              mnd_resp_e first_beat);
  line_addr_t line = line_of(txn.addr);
  line_data_t image = get_memory(model.memory_port_of(line)).peek(line);
  for (int n = 0; n < txn.beats(); n++) begin
    addr_t      address = txn.beat_addr(n);
    int         beat = int'(address[LINE_OFFSET_W-1]);
    mnd_resp_e  expected = beat == 0 ? first_beat : RESP_OKAY;
    beat_strb_t lanes = txn.beat_lanes(n);
    beat_data_t bytes = image[beat*DATA_W+:DATA_W];
    beat_data_t mask;
    for (int lane = 0; lane < STRB_W; lane++) mask[lane*8+:8] = {8{lanes[lane]}};
    require(txn.rresp[n] == expected, $sformatf(
            "%s: %s transfer %0d (fill beat %0d) RRESP %s, expected %s", where, txn.describe(), n,
            beat, txn.rresp[n].name(), expected.name()));
    if (txn.rresp[n] == RESP_OKAY && expected == RESP_OKAY) begin
      require(((txn.rdata[n] ^ bytes) & mask) == '0, $sformatf(
              "%s: %s transfer %0d data %064h, memory holds %064h", where, txn.describe(), n,
              txn.rdata[n] & mask, bytes & mask));
    end
  end
endfunction

// ============================================================================
// One round
// ============================================================================

// Port 0 holds RREADY low while `early_count` reads of a fresh line meet its
// bypass fill, whose first beat the memory fails. A late read of the line is
// handed to the port `delay` cycles after the fill's last beat, and with
// `extra_pair` two full-line reads follow 2 and 4 cycles after that beat.
// With `load`, four reads of each of several other lines of the slice go
// first, so the slice is still delivering when the failed fill ends. RREADY
// rises once the late reads are accepted.
task automatic bypass_late_round(int round, int early_count, int delay, bit late_full,
                                 bit extra_pair, bit load, mnd_resp_e failure);
  int                  slice = round % NUM_SLICES;
  line_addr_t          line = late_line(slice);
  addr_t               base = addr_of(line);
  mnd_mem_state        memory = get_memory(model.memory_port_of(line));
  mnd_axi_master_state master = get_master(LATE_PORT);
  string               where = $sformatf(
      "bypass_late round %0d (%0d reads on the fill, %s read %0d cycles after its last beat%s%s, %s)",
      round, early_count, late_full ? "full-line" : "partial", delay,
      extra_pair ? " with two more" : "", load ? ", slice loaded" : "", failure.name());
  mnd_axi_txn          shapes   [$];
  mnd_axi_txn          early    [$];
  mnd_axi_txn          late     [$];
  mnd_axi_txn          probe;
  longint              last_beat;
  longint              start;
  int unsigned         reads_before = count_of(memory.reads_seen, line);
  int                  served = 0;
  int unsigned         errors_before = error_count;
  bit                  pending = 1'b0;

  if (load) set_memories(LATE_LOAD_LATENCY, LATE_LOAD_LATENCY, 100, 0);
  else set_memories(40, 90, 100, 0);
  model.watch_fills(line);
  memory.next_read_resp[line] = '{failure, RESP_OKAY};
  master.rready_percent = 0;

  // Load of the slice
  for (int i = 0; load && i < LATE_LOAD_LINES; i++) begin
    line_addr_t other = late_line(slice);
    for (int k = 0; k < 4; k++) begin
      send(LATE_PORT, make_line_read(addr_of(other), 16 + 4 * i + k, LATE_PART));
    end
  end

  // Reads that meet the fill
  shapes.push_back(make_line_read(base, 1, LATE_PART));
  shapes.push_back(make_txn(1'b0, base + 'h10, 2, 2, BURST_INCR, 2, LATE_PART));
  shapes.push_back(make_txn(1'b0, base + 'h20, 0, 5, BURST_INCR, 3, LATE_PART));
  shapes.push_back(make_txn(1'b0, base + 'h20, 1, 5, BURST_WRAP, 4, LATE_PART));
  shapes.push_back(make_txn(1'b0, base + 'h18, 1, 3, BURST_INCR, 5, LATE_PART));
  shapes.push_back(make_line_read(base, 6, LATE_PART));
  for (int i = 0; i < early_count; i++) begin
    early.push_back(shapes[i]);
    send_watched(LATE_PORT, shapes[i]);
  end

  wait_fill_beat(where, line, 1'b1, 2000);
  if (!fill_last.exists(line)) begin
    master.rready_percent = 100;
    wait_all_idle();
    return;
  end
  last_beat = fill_last[line];
  require(count_of(memory.reads_seen, line) == reads_before + 1, $sformatf(
          "%s: %0d fill reads of line %09h by the first fill's last beat", where,
          count_of(memory.reads_seen, line) - reads_before, line));

  // Reads after the last beat
  if (late_full) probe = make_line_read(base, 8, LATE_PART);
  else probe = make_txn(1'b0, base + 'h10, 2, 2, BURST_INCR, 8, LATE_PART);
  for (int step = 1; step <= delay || (extra_pair && step <= 4); step++) begin
    mnd_axi_txn now[$];
    wait_until(last_beat + step - 1);
    if (extra_pair && step == 2) now.push_back(make_line_read(base, 9, LATE_OTHER_PART));
    if (extra_pair && step == 4) now.push_back(make_line_read(base, 10, LATE_PART));
    if (step == delay) now.push_back(probe);
    foreach (now[i]) begin
      late.push_back(now[i]);
      send_watched(LATE_PORT, now[i]);
    end
  end

  // RREADY rises once every late read is accepted
  start = cycle;
  foreach (late[i]) begin
    while (late[i].accept_cycle < 0 && cycle - start < LATE_HOLD_LIMIT) @(posedge clk);
    require(late[i].accept_cycle >= 0, $sformatf(
            "%s: %s not accepted within %0d cycles", where, late[i].describe(), LATE_HOLD_LIMIT));
  end
  repeat (10 + (7 * round) % 30) @(posedge clk);
  foreach (early[i]) pending |= !early[i].done;
  require(pending, $sformatf("%s: every read of the fill was answered before RREADY rose", where));
  master.rready_percent = 70;
  wait_all_idle();
  master.rready_percent = 100;

  // The failed fill serves the reads serialized before its last beat. A read
  // that found the MSHR full waited, so a later fill serves it.
  foreach (early[i]) begin
    probe_record_t record = record_of(early[i]);
    bit failed = record.cycle >= 0 && record.cycle <= last_beat &&
        record.outcome inside {SER_BYPASS, SER_MISS_MERGE};
    if (failed) served++;
    expect_fill_responses(where, early[i], failed ? failure : RESP_OKAY);
  end
  require(record_of(early[0]).outcome == SER_BYPASS, $sformatf(
          "%s: first read serialized as %s, expected SER_BYPASS", where,
          record_of(early[0]).outcome.name()));
  require(served >= (early_count < 4 ? early_count : 4), $sformatf(
          "%s: %0d of %0d reads met the failed fill", where, served, early_count));

  // Every read accepted after the last beat answers OKAY with the memory's
  // data. Such a read is taken as serialized after the beat reached the line
  // buffer, so it must not merge into the failed fill.
  foreach (late[i]) begin
    require(late[i].accept_cycle > last_beat, $sformatf(
            "%s: %s accepted at cycle %0d, not after the last beat at %0d", where,
            late[i].describe(), late[i].accept_cycle, last_beat));
    expect_fill_responses(where, late[i], RESP_OKAY);
  end
  require(count_of(memory.reads_seen, line) >= reads_before + 2, $sformatf(
          "%s: no second fill read of line %09h", where, line));

  check_err_state(where);
  clear_err_state();
  $display("%s: last beat at %0d, late read accepted at %0d and serialized %s at %0d, %0d reads met the failed fill, %0d fill reads, %0d errors",
           where, last_beat, probe.accept_cycle, record_of(probe).outcome.name(),
           record_of(probe).cycle, served, count_of(memory.reads_seen, line) - reads_before,
           error_count - errors_before);
endtask

// ============================================================================
// Test
// ============================================================================

// Two, four or six reads on the fill, late reads 1, 10 and 40 cycles after
// its last beat, full-line and partial, alone or with two more, with and
// without a loaded slice
task automatic test_bypass_late();
  int delays[3] = '{1, 10, 40};
  int counts[3] = '{2, 4, 6};
  int round = 0;
  bypass_setup();
  clear_err_state();
  for (int load = 0; load < 2; load++) begin
    foreach (counts[c]) begin
      foreach (delays[d]) begin
        for (int variant = 0; variant < 4; variant++) begin
          bypass_late_round(round, counts[c], delays[d], variant[0], variant[1], load == 1,
                            round % 2 ? RESP_SLVERR : RESP_DECERR);
          round++;
        end
      end
    end
  end
endtask

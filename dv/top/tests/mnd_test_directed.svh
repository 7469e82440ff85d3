// ============================================================================
// mnd_test_directed.svh : directed cases on one line, one set, all MSHRs
// ============================================================================

// Lines nobody has touched yet, spread over sets and slices
int unsigned fresh_count = 0;

function automatic line_addr_t fresh_line();
  fresh_count++;
  return line_addr_t'(34'h08_0000_000) + line_addr_t'(fresh_count * 67);
endfunction

function automatic int other_port(int offset);
  return offset % NUM_PORTS;
endfunction

// ============================================================================
// Two stores to one word with a read between
// ============================================================================

// Two ports store different bytes of one 8-byte word of a line that hits,
// back to back or a few cycles apart, with a line read from a third port in
// between.  The second half repeats it while a fourth port misses in the same
// set through partition 4, whose way mask has one way, so that way's victim
// choice meets the stores in flight.
task automatic test_byte_merge();
  line_addr_t set_lines[$];
  standard_setup();
  set_memories(20, 40, 100, 0);
  for (int iter = 0; iter < 64; iter++) begin
    bit         with_misses = iter >= 32;
    line_addr_t line;
    addr_t      word_addr;
    int         first_byte = $urandom_range(7);
    int         second_byte = (first_byte + 1 + $urandom_range(6)) % 8;
    int         spacing = iter % 4;
    mnd_axi_txn warm;
    mnd_axi_txn first_store;
    mnd_axi_txn middle_read;
    mnd_axi_txn second_store;

    if (with_misses) begin
      lines_of_slice_set(iter % NUM_SLICES, 9 + iter % 16, 12, addr_of(fresh_line()), set_lines);
      line = set_lines[0];
    end else begin
      line = fresh_line();
    end
    warm = make_line_write(addr_of(line), 40, 0);
    send(other_port(0), warm);
    wait_txn(warm);

    word_addr    = addr_of(line) + addr_t'($urandom_range(7) * 8);
    first_store  = make_store(word_addr + addr_t'(first_byte), 0, 41, 0);
    middle_read  = make_line_read(addr_of(line), 42, 0);
    second_store = make_store(word_addr + addr_t'(second_byte), 0, 43, 0);

    send(other_port(0), first_store);
    if (with_misses) begin
      for (int k = 1; k < set_lines.size(); k++) begin
        send(other_port(3), make_line_read(addr_of(set_lines[k]), 44 + k, 4));
      end
    end
    repeat (spacing) @(posedge clk);
    send(other_port(1), middle_read);
    repeat (spacing) @(posedge clk);
    send(other_port(2), second_store);
    wait_all_idle();
    send(other_port(1), make_line_read(addr_of(line), 42, 0));
    wait_all_idle();
  end
endtask

// ============================================================================
// Narrow store hits
// ============================================================================

// 8-byte and 1-byte stores (and 4-byte bursts across a beat) to lines that
// hit, each followed by a full-line read, either after the store's B or right
// behind it.
task automatic test_partial_store();
  standard_setup();
  set_memories(20, 40, 100, 0);
  for (int iter = 0; iter < 96; iter++) begin
    line_addr_t line = fresh_line();
    mnd_axi_txn warm = make_line_write(addr_of(line), 1, 0);
    mnd_axi_txn store;
    int         port = other_port(iter);
    send(port, warm);
    wait_txn(warm);
    case (iter % 3)
      0: store = make_store(addr_of(line) + addr_t'($urandom_range(7) * 8), 3, 2, 0);
      1: store = make_store(addr_of(line) + addr_t'($urandom_range(63)), 0, 2, 0);
      default:
      store = make_txn(1'b1, addr_of(line) + addr_t'(24 + 4 * $urandom_range(2)), 3, 2, BURST_INCR,
                       2, 0);
    endcase
    send(port, store);
    if (iter % 2 == 0) wait_txn(store);
    send(other_port(iter + 1), make_line_read(addr_of(line), 3, 0));
    wait_all_idle();
  end
endtask

// ============================================================================
// Same-set operations at fixed spacing
// ============================================================================

// Streams of reads, writes and narrow stores to 24 lines of one set of one
// slice, issued from rotating ports a fixed number of cycles apart (1 to 6,
// with 4 repeated), so row writes of one operation meet the lookups of the
// next at every pipeline distance.
task automatic test_same_set();
  line_addr_t lines[$];
  int spacings[$] = '{4, 1, 2, 3, 4, 5, 6, 4};
  standard_setup();
  set_memories(10, 30, 100, 0);
  for (int round = 0; round < 16; round++) begin
    int slice = round % NUM_SLICES;
    lines_of_slice_set(slice, $urandom_range(NUM_SETS - 1), 24, addr_of(fresh_line()), lines);
    for (int k = 0; k < 8; k++) send(other_port(k), make_line_write(addr_of(lines[k]), 5, 0));
    wait_all_idle();
    foreach (spacings[d]) begin
      for (int k = 0; k < 12; k++) begin
        line_addr_t line = lines[$urandom_range(lines.size()-1)];
        int port = other_port(k);
        case ($urandom_range(
            3
        ))
          0: send(port, make_line_read(addr_of(line), 6 + k, 0));
          1: send(port, make_line_write(addr_of(line), 6 + k, 0));
          2: send(port, make_store(addr_of(line) + addr_t'($urandom_range(31) * 2), 1, 6 + k, 0));
          default: send(port, make_line_read(addr_of(line), 6 + k, 2));
        endcase
        repeat (spacings[d]) @(posedge clk);
      end
      wait_all_idle();
    end
  end
endtask

// ============================================================================
// Every MSHR of a slice busy while critical hits continue
// ============================================================================

// Slice 0 gets sixteen hot lines, then the memories stop answering and three
// ports send more read misses to slice 0 than it has MSHRs.  Critical reads of
// the hot lines, each with its own ID, must still hit within the bound of the
// critical class.  The stall is then released and everything completes.
task automatic test_mshr_full();
  line_addr_t  hot                          [$];
  line_addr_t  cold                         [$];
  line_addr_t  lines                        [$];
  mnd_axi_txn  critical                     [$];
  int          latencies                    [$];
  int          flood_ports                  [$];
  int          cpu = role_port(PROFILE_CPU);
  int unsigned stall_cycles = 4000;
  int unsigned misses_before;
  int unsigned misses_taken;
  int unsigned waiting;
  standard_setup();
  set_memories(30, 30, 100, 0);

  for (int set = 0; set < 4; set++) begin
    lines_of_slice_set(0, set, 4, addr_of(fresh_line()), lines);
    foreach (lines[i]) hot.push_back(lines[i]);
  end
  foreach (hot[i]) send(cpu, make_line_write(addr_of(hot[i]), 8, 1));
  wait_all_idle();

  for (int set = 16; cold.size() < 3 * NUM_MSHRS * 2; set++) begin
    lines_of_slice_set(0, set % NUM_SETS, 2, addr_of(fresh_line()), lines);
    foreach (lines[i]) cold.push_back(lines[i]);
  end

  extra_bound = stall_cycles;
  update_bound();
  misses_before = model.outcome_count(0, SER_MISS_ALLOC);
  set_stall(1'b1);
  for (int p = 0; p < NUM_PORTS; p++) if (p != cpu) flood_ports.push_back(p);
  if (flood_ports.size() == 0) flood_ports.push_back(cpu);
  foreach (cold[i]) begin
    send(flood_ports[i%flood_ports.size()], make_line_read(addr_of(cold[i]), i % 8, 0));
  end
  repeat (400) @(posedge clk);

  // The premise: slice 0 has taken a miss into every MSHR but the one kept
  // for refetches, and parks the rest
  misses_taken = model.outcome_count(0, SER_MISS_ALLOC) - misses_before;
  waiting = 0;
  foreach (model.open_txns[serial]) begin
    if (model.count_serialized(model.open_txns[serial]) == 0) waiting++;
  end
  require(misses_taken >= NUM_MSHRS - 1, $sformatf(
          "mshr_full: only %0d misses allocated while the memories stall", misses_taken));
  require(waiting != 0, "mshr_full: no miss is waiting for an MSHR");
  $display("mshr_full: %0d misses hold MSHRs, %0d reads wait unserialized", misses_taken, waiting);

  for (int k = 0; k < 48; k++) begin
    int id = get_master(cpu).free_read_id(64, 127);
    mnd_axi_txn txn = make_line_read(addr_of(hot[k%hot.size()]), id, 1);
    send(cpu, txn);
    critical.push_back(txn);
    repeat (12) @(posedge clk);
  end
  foreach (critical[i]) begin
    longint start = cycle;
    while (!critical[i].done && cycle - start < 200) @(posedge clk);
    if (critical[i].done) begin
      latencies.push_back(int'(critical[i].first_cycle - critical[i].accept_cycle));
    end else begin
      tb_error($sformatf(
               "critical read of hot line %010h did not complete while the memories stall",
               critical[i].addr
               ));
    end
  end
  report_target("critical_hit_latency_mshr_full_max", max_of(latencies), 48);
  set_stall(1'b0);
  wait_all_idle();
  extra_bound = 0;
  update_bound();
endtask

// ============================================================================
// No-allocate write behind an unacknowledged write-back
// ============================================================================

// A dirty line is pushed out of its set by writes to other lines of the set.
// The memory delays the commit of its write-back, and as soon as the
// write-back address is seen a no-allocate store to the same line follows.
// The memory commits writes of different IDs in any order, so the store must
// be held until the write-back is acknowledged or the read that follows
// returns the old bytes.
task automatic test_wb_order();
  line_addr_t lines                          [$];
  int         bulk = role_port(PROFILE_BULK);
  standard_setup();
  set_memories(20, 60, 100, 0);
  for (int round = 0; round < 6; round++) begin
    line_addr_t   victim;
    mnd_mem_state memory;
    int           sent = 1;
    int unsigned  bypasses;
    lines_of_slice_set(round % NUM_SLICES, 40 + round, NUM_WAYS * 4, addr_of(fresh_line()), lines);
    victim = lines[0];
    memory = get_memory(model.memory_port_of(victim));
    send(0, make_line_write(addr_of(victim), 1, 0));
    wait_all_idle();
    memory.commit_delay[victim] = 400;

    while (!memory.writes_seen.exists(
        victim
    ) && sent < lines.size()) begin
      mnd_axi_txn txn = make_line_write(addr_of(lines[sent]), 2, 0);
      send(0, txn);
      sent++;
      wait_txn(txn);
      repeat (4) @(posedge clk);
    end
    if (!memory.writes_seen.exists(victim)) begin
      tb_error($sformatf(
               "wb_order: line %09h was never written back after %0d lines of its set", victim, sent
               ));
      continue;
    end
    bypasses = model.outcome_count(1, SER_BYPASS);
    send(bulk, make_store(addr_of(victim) + addr_t'($urandom_range(7) * 8), 3, 9, 3));
    wait_all_idle();
    require(model.outcome_count(1, SER_BYPASS) == bypasses + 1, $sformatf(
            "wb_order: the no-allocate store to line %09h was not a bypass", victim));
    send(0, make_line_read(addr_of(victim), 3, 0));
    wait_all_idle();
  end
endtask

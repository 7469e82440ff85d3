// ============================================================================
// mnd_test_alloc.svh : allocation without a fill and write-back release
// ============================================================================

// Partition 4 of standard_setup allocates reads and writes in way 0 only, and
// the stash partition is given the same single way, so the second line of a
// set always replaces the first. Stashes carry no readers and stay
// unprotected.
localparam int ALLOC_PART = 4;
localparam int ALLOC_READ_PART = 0;

// ============================================================================
// Monitors
// ============================================================================

// Arrival of each line request at its slice, by port, ID, line and direction,
// and the fix-up records of one watched line
bit         arrival_watch = 1'b0;
longint     slice_arrivals[string];
line_addr_t fixup_line = '1;
int         fixup_count = 0;

function automatic string arrival_key(int port, int id, line_addr_t line, bit write);
  return $sformatf("%0d/%0h/%09h/%0b", port, id, line, write);
endfunction

always @(posedge clk) begin
  if (rst_n && arrival_watch) begin
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (request_valid[s] === 1'b1) begin
        slice_arrivals[arrival_key(
            int'(request[s].port), int'(request[s].axi_id), request[s].line, request[s].write
        )] = cycle;
      end
      if (ser_valid[s] === 1'b1 && ser_rec[s].op == OP_FIXUP && ser_rec[s].line == fixup_line) begin
        fixup_count++;
      end
    end
  end
end

// Cycles between the arrivals of two watched transactions at their slice, or
// a large value when either was not seen
function automatic int arrival_gap(int first_port, mnd_axi_txn first, int second_port,
                                   mnd_axi_txn second);
  string first_key = arrival_key(first_port, int'(first.id), line_of(first.addr), first.write);
  string second_key = arrival_key(second_port, int'(second.id), line_of(second.addr),
                                  second.write);
  if (!slice_arrivals.exists(first_key) || !slice_arrivals.exists(second_key)) return 1000;
  return int'(slice_arrivals[second_key] - slice_arrivals[first_key]);
endfunction

// ============================================================================
// Setup and requests
// ============================================================================

task automatic alloc_setup();
  standard_setup();
  commit_partition(STASH_PART, 16'h0001, stash_policy(1, 1, 1, 8, 15, 1));
  wait_maint_idle();
  set_memories(20, 40, 100, 0);
  set_requesters(100, 0, 0);
  arrival_watch = 1'b1;
endtask

// Full-line write of the line that allocates without a fill: a stash or a
// write miss under write-allocate
function automatic mnd_axi_txn make_alloc(line_addr_t line, bit stash, int id);
  if (stash) return make_stash(addr_of(line), 0, STASH_PART, id);
  return make_line_write(addr_of(line), id, ALLOC_PART);
endfunction

localparam int FOLLOW_READ = 0;
localparam int FOLLOW_PARTIAL = 1;
localparam int FOLLOW_FULL = 2;
localparam int FOLLOW_OTHER = 3;
localparam int FOLLOW_VICTIM = 4;

function automatic string follow_name(int kind);
  case (kind)
    FOLLOW_READ:    return "read";
    FOLLOW_PARTIAL: return "partial write";
    FOLLOW_FULL:    return "full-line write";
    FOLLOW_OTHER:   return "full-line write of another line of the set";
    default:        return "read of the victim line";
  endcase
endfunction

function automatic mnd_axi_txn make_follower(int kind, line_addr_t line, int id, int part);
  case (kind)
    FOLLOW_READ:    return make_line_read(addr_of(line), id, part);
    FOLLOW_PARTIAL: return make_store(addr_of(line) + addr_t'(8 * $urandom_range(7)), 3, id, part);
    default:        return make_line_write(addr_of(line), id, part);
  endcase
endfunction

function automatic int unsigned count_of(int unsigned counts[line_addr_t], line_addr_t line);
  return counts.exists(line) ? counts[line] : 0;
endfunction

function automatic int unsigned memory_writes_total();
  int unsigned total = 0;
  for (int m = 0; m < NUM_MEM_PORTS; m++) total += get_memory(m).writes;
  return total;
endfunction

function automatic void hold_b_all(bit hold);
  for (int m = 0; m < NUM_MEM_PORTS; m++) begin
    mnd_mem_state memory = get_memory(m);
    memory.b_hold = hold;
  end
endfunction

function automatic void hold_b_line(line_addr_t line, bit hold);
  mnd_mem_state memory = get_memory(model.memory_port_of(line));
  if (hold) memory.b_hold_lines[line] = 1'b1;
  else memory.b_hold_lines.delete(line);
endfunction

// Short windows in which one memory port holds its B responses (and the
// commits behind them) or its W channel, until stop_traffic
task automatic memory_holds(int unsigned longest);
  while (!stop_traffic) begin
    mnd_mem_state memory = get_memory($urandom_range(NUM_MEM_PORTS - 1));
    bit           hold_w = $urandom_range(1);
    repeat ($urandom_range(600, 100)) begin
      if (stop_traffic) break;
      @(posedge clk);
    end
    if (stop_traffic) break;
    if (hold_w) memory.w_hold = 1'b1;
    else memory.b_hold = 1'b1;
    repeat ($urandom_range(longest, 20)) @(posedge clk);
    memory.w_hold = 1'b0;
    memory.b_hold = 1'b0;
  end
endtask

// Memory holds the model's image of the line, which is true once no copy of
// it is dirty in the cache or on its way to memory
function automatic void expect_memory_line(string where, line_addr_t line);
  line_data_t held = get_memory(model.memory_port_of(line)).peek(line);
  require(held == model.read_line(line), $sformatf(
          "%s: memory holds a stale copy of line %09h", where, line));
endfunction

// Wait until the memory has taken the last W beat of one more write of the line
task automatic wait_w_done(string where, line_addr_t line, int unsigned earlier);
  mnd_mem_state memory = get_memory(model.memory_port_of(line));
  longint       start = cycle;
  while (count_of(memory.w_done_seen, line) <= earlier) begin
    @(posedge clk);
    if (cycle - start > 4000) begin
      tb_error($sformatf("%s: no write-back of line %09h reached the memory", where, line));
      return;
    end
  end
endtask

// ============================================================================
// Requests behind a full-line allocation
// ============================================================================

// A dirty line sits in way 0 and a full-line write or stash of another line
// of its set replaces it without a fill. A read, a partial write or a
// full-line write of the new line follows from another port, launched at
// offsets that bring it to the slice 1 to 4 cycles after the allocation. The
// follower replays until the array write is done and then hits, no memory
// read of the line is issued, no fix-up record of it appears, and the victim
// reaches memory whole.
//
// A fourth follower is a full-line write of a third line of the set. The
// allocated way is no candidate until its array write is done, so the
// follower either bypasses or replaces the new line after that write, and
// then the new line reaches memory whole too. The fifth is a read of the
// victim line by a partition that allocates in any way. It misses, its fill
// is issued only after the victim's write-back has its B, and it returns the
// victim's data.
task automatic test_alloc_behind();
  int covered[5][2][5];
  alloc_setup();
  foreach (covered[k, s, g]) covered[k][s][g] = 0;

  for (int kind = 0; kind < 5; kind++) begin
    for (int stash = 0; stash < 2; stash++) begin
      for (int offset = 0; offset < 9; offset++) begin
        string         where;
        line_addr_t    lines     [$];
        line_addr_t    victim;
        line_addr_t    line;
        int unsigned   reads_before;
        int            gap;
        int            slice = (kind + offset) % NUM_SLICES;
        mnd_axi_txn    alloc;
        mnd_axi_txn    follower;
        probe_record_t alloc_record;
        probe_record_t follow_record;

        where = $sformatf("alloc_behind %s behind %s, offset %0d", follow_name(kind),
                          stash ? "stash" : "write", offset);
        fresh_set_lines(slice, (3 * offset + 5 * kind + stash) % NUM_SETS, 3, lines);
        victim = lines[0];
        line   = lines[1];
        write_line_now(0, victim, ALLOC_PART);
        require(model.cached_way(victim) == 0, $sformatf(
                "%s: dirty line %09h sits in way %0d, not way 0", where, victim,
                model.cached_way(victim)));

        reads_before = memory_reads_of(line);
        fixup_line   = line;
        fixup_count  = 0;
        alloc        = make_alloc(line, stash, 1);
        if (kind == FOLLOW_OTHER) follower = make_line_write(addr_of(lines[2]), 2, ALLOC_PART);
        else if (kind == FOLLOW_VICTIM) follower = make_line_read(addr_of(victim), 2, ALLOC_READ_PART);
        else follower = make_follower(kind, line, 2, ALLOC_PART);
        send_watched(0, alloc);
        repeat (offset) @(posedge clk);
        send_watched(1, follower);
        wait_txn(alloc);
        wait_txn(follower);
        settle(80);

        gap = arrival_gap(0, alloc, 1, follower);
        if (gap >= 1 && gap <= 4) covered[kind][stash][gap]++;
        alloc_record  = record_of(alloc);
        follow_record = record_of(follower);
        $display("%s: follower arrived %0d cycles behind, allocation %s at %0d, follower %s at %0d",
                 where, gap, alloc_record.outcome.name(), alloc_record.cycle,
                 follow_record.outcome.name(), follow_record.cycle);
        // The victim is written back whenever the allocation took its way
        if (alloc_record.outcome == SER_MISS_ALLOC) expect_memory_line(where, victim);

        // A follower that reaches the slice first or in the same cycle may go
        // either way, and the model alone checks it
        if (gap < 1) continue;
        require(alloc_record.outcome == SER_MISS_ALLOC, $sformatf(
                "%s: allocation serialized as %s", where, alloc_record.outcome.name()));
        require(follow_record.cycle > alloc_record.cycle, $sformatf(
                "%s: follower serialized at cycle %0d, not after the allocation at %0d", where,
                follow_record.cycle, alloc_record.cycle));
        if (kind == FOLLOW_OTHER) begin
          require(follow_record.outcome == SER_MISS_ALLOC || follow_record.outcome == SER_BYPASS,
                  $sformatf("%s: follower serialized as %s", where, follow_record.outcome.name()));
          if (follow_record.outcome == SER_MISS_ALLOC) expect_memory_line(where, line);
          continue;
        end
        if (kind == FOLLOW_VICTIM) begin
          require(follow_record.outcome == SER_MISS_ALLOC, $sformatf(
                  "%s: read of the victim line serialized as %s", where,
                  follow_record.outcome.name()));
          continue;
        end
        require(follow_record.outcome == SER_HIT, $sformatf(
                "%s: follower serialized as %s, a request behind a full-line allocation hits",
                where, follow_record.outcome.name()));
        require(memory_reads_of(line) == reads_before, $sformatf(
                "%s: %0d memory reads of line %09h, a full-line allocation has no fill", where,
                memory_reads_of(line) - reads_before, line));
        require(fixup_count == 0, $sformatf(
                "%s: %0d fix-up records of line %09h after a full-line allocation", where,
                fixup_count, line));
      end
    end
  end

  foreach (covered[k, s, g]) begin
    if (g >= 1) begin
      require(covered[k][s][g] != 0, $sformatf(
              "alloc_behind: no %s arrived %0d cycles behind a %s", follow_name(k), g,
              s ? "stash" : "write"));
    end
  end
  readback_sweep();
endtask

// ============================================================================
// Miss to a victim line whose write-back awaits B
// ============================================================================

// A full-line allocation (write or stash) replaces a dirty line, and the
// memory takes the write-back's W but holds its B. A read, a partial write
// or a full-line write of the victim line follows. No memory read of the
// line may be issued before the B, so the read waits, and once the B is
// released it returns the written-back data. A full-line write needs no
// fill and completes at once.
task automatic test_alloc_wb_held();
  int unsigned hold = 800;
  alloc_setup();
  extra_bound = hold + 1000;
  update_bound();
  for (int round = 0; round < 6; round++) begin
    string        where;
    line_addr_t   lines        [$];
    line_addr_t   victim;
    line_addr_t   line;
    int           kind = round % 3;
    bit           stash = round >= 3;
    int unsigned  w_before;
    int unsigned  reads_before;
    mnd_mem_state memory;
    mnd_axi_txn   follower;

    where = $sformatf("alloc_wb_held %s after a %s", follow_name(kind), stash ? "stash" : "write");
    fresh_set_lines(round % NUM_SLICES, 20 + round, 2, lines);
    victim = lines[0];
    line   = lines[1];
    write_line_now(0, victim, ALLOC_PART);
    memory       = get_memory(model.memory_port_of(victim));
    w_before     = count_of(memory.w_done_seen, victim);
    reads_before = memory_reads_of(victim);
    hold_b_line(victim, 1'b1);

    send(0, make_alloc(line, stash, 1));
    wait_w_done(where, victim, w_before);
    repeat (20) @(posedge clk);
    follower = make_follower(kind, victim, 3, ALLOC_PART);
    send_watched(1, follower);
    repeat (hold) @(posedge clk);

    require(memory_reads_of(victim) == reads_before, $sformatf(
            "%s: memory read of line %09h issued while its write-back awaits B", where, victim));
    if (kind == FOLLOW_READ) begin
      require(!follower.done, $sformatf(
              "%s: read of line %09h done while its write-back awaits B", where, victim));
    end
    if (kind == FOLLOW_FULL) begin
      require(follower.done, $sformatf(
              "%s: full-line write of line %09h waited for the B of its older write-back", where,
              victim));
    end
    hold_b_line(victim, 1'b0);
    wait_txn(follower);
    settle(150);
    if (kind == FOLLOW_READ) expect_outcome(1, follower, SER_MISS_ALLOC, where);
    if (kind != FOLLOW_FULL) begin
      require(memory_reads_of(victim) == reads_before + 1, $sformatf(
              "%s: %0d memory reads of line %09h after the B, one fill expected", where,
              memory_reads_of(victim) - reads_before, victim));
    end
  end
  extra_bound = 0;
  update_bound();
  readback_sweep();
endtask

// ============================================================================
// Two write-backs of one line
// ============================================================================

// Line X is dirty in way 0. Filler write-backs of other sets of the slice
// have their B held, so the table of lines awaiting B is full for the larger
// filler counts, and X's own write-backs have their B held too. A full-line
// write of Y evicts X (write-back 1), a full-line write of X allocates it
// again without a fill, and a full-line write of Z evicts it again
// (write-back 2). Each step waits until the previous allocation has left the
// in-flight table, so each finds way 0 free to replace. With hold_w the memory port also holds its W channel.
// Write-back 2 must not be issued before write-back 1 has its B, and memory
// must end with the newer data.
task automatic wb_order_round(int round, int fillers, bit hold_w);
  string        where = $sformatf("alloc_wb_order round %0d, %0d fillers%s", round, fillers,
                                  hold_w ? ", W held" : "");
  int           slice = round % NUM_SLICES;
  int           set = (7 * round + 3) % NUM_SETS;
  int unsigned  hold = 1200;
  line_addr_t   lines    [$];
  line_addr_t   old_lines[$];
  line_addr_t   new_lines[$];
  line_addr_t   x;
  mnd_mem_state memory;
  int unsigned  writes_before;
  int unsigned  writes_held;
  mnd_axi_txn   steps    [3];

  fresh_set_lines(slice, set, 3, lines);
  x      = lines[0];
  memory = get_memory(model.memory_port_of(x));
  write_line_now(0, x, ALLOC_PART);

  for (int i = 0; i < fillers; i++) begin
    line_addr_t pair[$];
    fresh_set_lines(slice, (set + 1 + i) % NUM_SETS, 2, pair);
    old_lines.push_back(pair[0]);
    new_lines.push_back(pair[1]);
    send(2, make_line_write(addr_of(pair[0]), 4 + i % 4, ALLOC_PART));
  end
  wait_all_idle();
  foreach (old_lines[i]) hold_b_line(old_lines[i], 1'b1);
  hold_b_line(x, 1'b1);
  foreach (new_lines[i]) send(2, make_line_write(addr_of(new_lines[i]), 4 + i % 4, ALLOC_PART));
  repeat (fillers * 4 + 100) @(posedge clk);

  if (hold_w) memory.w_hold = 1'b1;
  writes_before = count_of(memory.writes_seen, x);
  steps[0] = make_line_write(addr_of(lines[1]), 1, ALLOC_PART);
  steps[1] = make_line_write(addr_of(x), 1, ALLOC_PART);
  steps[2] = make_line_write(addr_of(lines[2]), 1, ALLOC_PART);
  fork
    begin
      foreach (steps[i]) begin
        send_watched(0, steps[i]);
        wait_txn(steps[i]);
        repeat (60) @(posedge clk);
      end
    end
    begin
      repeat (hold) @(posedge clk);
    end
  join_any
  repeat (300) @(posedge clk);

  writes_held = count_of(memory.writes_seen, x) - writes_before;
  $display("%s: %0d of 3 writes serialized, %0d write-backs of line %09h issued while B held",
           where, int'(steps[0].done) + int'(steps[1].done) + int'(steps[2].done), writes_held, x);
  require(writes_held <= 1, $sformatf(
          "%s: %0d write-backs of line %09h issued while the first awaits B", where, writes_held,
          x));
  memory.w_hold = 1'b0;
  foreach (old_lines[i]) hold_b_line(old_lines[i], 1'b0);
  hold_b_line(x, 1'b0);
  wait fork;
  settle(400);

  require(count_of(memory.writes_seen, x) - writes_before == 2, $sformatf(
          "%s: %0d write-backs of line %09h, two expected", where,
          count_of(memory.writes_seen, x) - writes_before, x));
  expect_memory_line(where, x);
  foreach (steps[i]) expect_outcome(0, steps[i], SER_MISS_ALLOC, where);
  send(3, make_line_read(addr_of(x), 5, ALLOC_READ_PART));
  wait_all_idle();
endtask

task automatic test_alloc_wb_order();
  int round = 0;
  alloc_setup();
  extra_bound = 4000;
  update_bound();
  for (int fill_step = 0; fill_step < 4; fill_step++) begin
    for (int hold_w = 0; hold_w < 2; hold_w++) begin
      wb_order_round(round, 16 * fill_step, hold_w[0]);
      round++;
    end
  end
  extra_bound = 0;
  update_bound();
  readback_sweep();
endtask

// ============================================================================
// Read of a poisoned victim line behind a no-fill allocation
// ============================================================================

// A dirty line in way 0 holds a double-bit error, and a full-line write or
// stash of another line of its set replaces it without a fill. A read of the
// victim line reaches the slice in one of the next four cycles (0 to 3 cycles
// between the two), so it can be serialized as a miss before the read-out
// finds the error. Its fill waits for the poisoned write-back, answers
// SLVERR and does not allocate. A read that reaches the slice first hits the
// damaged line and answers SLVERR as well.
//
// The rounds run three times: as they come, with the write-back's B held so
// that the read's fill waits on the poisoned write, and with the B held while
// a full-line write of the line and a read behind it are serialized. In the
// first two a second read does not hit and also answers SLVERR. In the third
// the first read still answers SLVERR and the read behind the full-line
// write returns its data. A full-line write ends every round and clears the
// entry.
task automatic test_alloc_poison_victim();
  int          covered[3][2][5];
  int unsigned hold = 300;
  ecc_setup();
  commit_partition(STASH_PART, 16'h0001, stash_policy(1, 1, 1, 8, 15, 1));
  wait_maint_idle();
  clear_err_state();
  arrival_watch = 1'b1;
  extra_bound = hold;
  update_bound();
  foreach (covered[h, s, g]) covered[h][s][g] = 0;

  for (int held = 0; held < 3; held++) begin
    for (int stash = 0; stash < 2; stash++) begin
      for (int offset = 1; offset < 7; offset++) begin
        // Offset 1 brings the read to the slice first, and the rounds with B
        // held leave it out
        string         where = $sformatf("alloc_poison_victim %s, offset %0d%s",
                                         stash ? "stash" : "write", offset,
                                         held == 0 ? "" : (held == 1 ? ", B held" :
                                         ", B held, rewritten"));
        int            slice = offset % NUM_SLICES;
        line_addr_t    lines [$];
        line_addr_t    victim;
        mnd_axi_txn    alloc;
        mnd_axi_txn    read;
        mnd_axi_txn    second;
        mnd_axi_txn    rewrite;
        int            gap;
        longint        start;
        probe_record_t read_record;

        if (held != 0 && offset == 1) continue;
        fresh_set_lines(slice, (5 * offset + 11 * stash + 23 * held + 2) % NUM_SETS, 2, lines);
        victim = lines[0];
        place_in_way0(victim, 1'b1, where);
        inject_double(victim, 0, offset % BEATS, offset % WORDS_PER_BEAT);

        if (held) hold_b_line(victim, 1'b1);
        alloc = make_alloc(lines[1], stash, 1);
        read  = make_line_read(addr_of(victim), 2, ALLOC_READ_PART);
        start = cycle;
        send_watched(0, alloc);
        repeat (offset) @(posedge clk);
        send_watched(1, read);

        if (held == 1) begin
          repeat (hold - offset) @(posedge clk);
          hold_b_line(victim, 1'b0);
        end else if (held == 2) begin
          // Full-line write and a read behind it while the first read's fill waits
          while (record_of(read).cycle < 0 && cycle - start < hold) @(posedge clk);
          rewrite = make_line_write(addr_of(victim), 4, ANY_WAY_PART);
          second  = make_line_read(addr_of(victim), 3, ALLOC_READ_PART);
          send_watched(3, rewrite);
          wait_txn(rewrite);
          send_watched(2, second);
          while (cycle - start < hold) @(posedge clk);
          hold_b_line(victim, 1'b0);
        end
        wait_txn(alloc);
        wait_txn(read);
        settle(100);

        gap = arrival_gap(0, alloc, 1, read);
        if (gap >= 1 && gap <= 4) covered[held][stash][gap]++;
        read_record = record_of(read);
        $display("%s: read arrived %0d cycles behind, serialized as %s at %0d, RRESP %0d %0d",
                 where, gap, read_record.outcome.name(), read_record.cycle, read.rresp[0],
                 read.rresp[1]);
        for (int n = 0; n < read.beats(); n++) begin
          require(read.rresp[n] == RESP_SLVERR, $sformatf(
                  "%s: read of poisoned victim line %09h beat %0d RRESP %0d, expected SLVERR",
                  where, victim, n, read.rresp[n]));
        end

        if (held == 2) begin
          wait_txn(second);
          $display("%s: full-line write serialized as %s at %0d, read behind it as %s at %0d",
                   where, record_of(rewrite).outcome.name(), record_of(rewrite).cycle,
                   record_of(second).outcome.name(), record_of(second).cycle);
          for (int n = 0; n < second.beats(); n++) begin
            require(second.rresp[n] == RESP_OKAY, $sformatf(
                    "%s: read of line %09h behind a full-line write beat %0d RRESP %0d, expected OKAY",
                    where, victim, n, second.rresp[n]));
          end
        end else begin
          second = make_line_read(addr_of(victim), 3, ALLOC_READ_PART);
          run_watched(2, second);
          if (gap >= 1) begin
            require(model.is_poisoned(slice, victim), $sformatf(
                    "%s: model did not poison line %09h", where, victim));
            require(record_of(second).outcome != SER_HIT, $sformatf(
                    "%s: second read of line %09h hit, the poisoned fill allocated it", where,
                    victim));
          end
          for (int n = 0; n < second.beats(); n++) begin
            require(second.rresp[n] == RESP_SLVERR, $sformatf(
                    "%s: second read of line %09h beat %0d RRESP %0d, expected SLVERR", where,
                    victim, n, second.rresp[n]));
          end
        end
        // The error log and counters are compared in the rounds without a
        // hold, and the others only clear the entry
        if (held == 0) begin
          settle(40);
          check_err_state(where);
          write_line_now(3, victim, ANY_WAY_PART);
          read_line_now(2, victim, ANY_WAY_PART, RESP_OKAY, {where, " after a full-line write"});
          clear_err_state();
        end else begin
          write_line_now(3, victim, ANY_WAY_PART);
        end
      end
    end
  end
  extra_bound = 0;
  update_bound();

  foreach (covered[h, s, g]) begin
    if (g >= 1) begin
      require(covered[h][s][g] != 0, $sformatf(
              "alloc_poison_victim: no read arrived %0d cycles behind a %s%s", g,
              s ? "stash" : "write", h != 0 ? " with B held" : ""));
    end
  end
endtask

// ============================================================================
// Remap while the memory holds B back
// ============================================================================

// A hashed region holds dirty lines, and the memories hold every B while the
// region is remapped to a pinned slice. The clean step's write-backs leave
// and wait for B. The remap must not go live before those B, and the reads
// issued through the new mapping right after it return the written data.
task automatic test_alloc_remap_b();
  addr_t      buffer = 40'h00_b500_0000;
  int         pages = 8;
  int unsigned hold = 1500;
  line_addr_t lines[$];
  maint_setup();
  set_memories(20, 60, 100, 0);
  set_requesters(100, 0, 0);
  line_block(line_of(buffer), pages * 64, lines);
  remap_apply("alloc_remap_b set up hashed", 2, region_entry(1, 0, 0, buffer, pages));
  extra_bound = hold + 2000;
  update_bound();

  for (int round = 0; round < 2; round++) begin
    string       where = $sformatf("alloc_remap_b round %0d", round);
    int          slice = round == 0 ? NUM_SLICES - 1 : 0;
    int unsigned writes_before;
    longint      release_cycle = -1;
    longint      live_cycle = -1;

    dirty_buffer(lines);
    writes_before = memory_writes_total();
    hold_b_all(1'b1);
    fork
      begin
        remap_apply(where, 2, region_entry(1, 1, slice, buffer, pages));
        live_cycle = cycle;
      end
      begin
        longint last_write = cycle;
        int unsigned seen = writes_before;
        while (cycle - last_write < 300 && live_cycle < 0) begin
          @(posedge clk);
          if (memory_writes_total() != seen) begin
            seen       = memory_writes_total();
            last_write = cycle;
          end
        end
        repeat (hold) @(posedge clk);
        release_cycle = cycle;
        hold_b_all(1'b0);
      end
    join
    $display("%s: %0d lines written back, B released at cycle %0d, remap live at %0d", where,
             memory_writes_total() - writes_before, release_cycle, live_cycle);
    require(memory_writes_total() > writes_before, $sformatf(
            "%s: the clean step wrote no dirty line back", where));
    require(live_cycle > release_cycle, $sformatf(
            "%s: remap went live at cycle %0d while its write-backs awaited B until %0d", where,
            live_cycle, release_cycle));
    touch_lines(role_port(PROFILE_CPU), 1, lines, 1'b0, 7);
  end
  extra_bound = 0;
  update_bound();
  readback_sweep();
endtask

// ============================================================================
// Clean by range under a stash stream
// ============================================================================

// Full-line stashes without readers (some partial) stream into a range four
// times the stash partition's capacity in the build, so nearly every stash
// has a dirty victim, while the NPU reads the range and the memories hold B
// (with the commits behind them) or W in short windows. A CLEAN of the range
// must end while the stream still runs, and at its end memory holds, for
// each line, the version of its visit or a newer one, so the walk cannot end
// ahead of the B of a write-back it had to wait for.
int unsigned stash_stream_sent = 0;

task automatic stash_stream(int port, line_addr_t lines[$], int in_flight);
  mnd_axi_master_state master = get_master(port);
  int                  next = 0;
  while (!stop_traffic) begin
    int         count = $urandom_range(4, 1);
    mnd_axi_txn txn;
    while (master.pending >= in_flight && !stop_traffic) @(posedge clk);
    if (stop_traffic) break;
    if (next + count > lines.size()) next = 0;
    if ($urandom_range(19) == 0) begin
      txn = make_stash(addr_of(lines[next]), 0, STASH_PART, next % 8, 1'b0);
    end else begin
      txn = make_txn(1'b1, addr_of(lines[next]), 2 * count - 1, 5, BURST_INCR, next % 8,
                     STASH_PART);
      txn.user = USER_W'({2'b00, 1'b1, 3'(STASH_PART)});
    end
    master.send(txn);
    stash_stream_sent += count;
    next += count;
  end
endtask

task automatic test_alloc_clean_stream();
  line_addr_t range[$];
  int         isp = role_port(PROFILE_ISP);
  maint_setup();
  commit_partition(STASH_PART, 16'h000F, stash_policy(1, 1, 1, 8, 15, 1));
  wait_maint_idle();
  set_memories(40, 80, 100, 10);
  set_requesters(100, 0, 0);
  extra_bound = 300;
  update_bound();
  line_block(line_of(40'h00_5400_0000), 4 * 4 * NUM_SETS * NUM_SLICES, range);
  foreach (range[i]) model.maint.watch(range[i]);

  for (int round = 0; round < 2; round++) begin
    string       where = $sformatf("alloc_clean_stream round %0d", round);
    int unsigned sent_at_start;
    int unsigned sent_at_end;
    stop_traffic = 1'b0;
    fork
      stash_stream(isp, range, 24);
      maint_stream(role_port(PROFILE_NPU), 2, range, 0, 8, 8);
      memory_holds(300);
    join_none
    repeat (1500) @(posedge clk);
    sent_at_start = stash_stream_sent;
    maint_run(where, MAINT_CLEAN, MAINT_BY_RANGE, range[0], range[$]);
    sent_at_end = stash_stream_sent;
    repeat (300) @(posedge clk);
    $display("%s: %0d stash lines sent while the walk ran, %0d after it", where,
             sent_at_end - sent_at_start, stash_stream_sent - sent_at_end);
    require(sent_at_end > sent_at_start, $sformatf(
            "%s: the stash stream stopped while the walk ran", where));
    require(stash_stream_sent > sent_at_end, $sformatf(
            "%s: the stash stream stopped after the walk", where));
    require(model.maint.lines_visited != 0, $sformatf(
            "%s: the walk met no line of the range in the cache", where));
    stop_streams();
  end
  readback_sweep();
endtask

`include "tests/mnd_test_alloc_stream.svh"

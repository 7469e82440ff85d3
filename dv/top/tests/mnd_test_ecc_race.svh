// ============================================================================
// mnd_test_ecc_race.svh : refetch races against younger requests
// ============================================================================

// ============================================================================
// Slice arrivals
// ============================================================================

// Requests of one watched line as they reach a slice. Arrival distance equals
// S4 distance while the queues are empty, so a test can tell which race its
// stimulus produced.
typedef struct {
  longint cycle;
  int     port;
  bit     write;
} arrival_t;

line_addr_t watched_line;
bit         watching = 1'b0;
arrival_t   arrivals[$];

always @(posedge clk) begin
  if (rst_n && watching) begin
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (request_valid[s] === 1'b1 && request[s].line == watched_line) begin
        arrival_t seen;
        seen.cycle = cycle;
        seen.port  = int'(request[s].port);
        seen.write = request[s].write;
        arrivals.push_back(seen);
      end
    end
  end
end

function automatic void watch(line_addr_t line);
  watched_line = line;
  arrivals.delete();
  watching = 1'b1;
endfunction

// First arrival of a port and kind, or -1
function automatic longint arrival_of(int port, bit write);
  foreach (arrivals[i]) begin
    if (arrivals[i].port == port && arrivals[i].write == write) return arrivals[i].cycle;
  end
  return -1;
endfunction

// Cycles from send() to the slice for a lone request of each port and kind
int send_latency[MAX_PORTS][2];

task automatic measure_send_latency(int port, bit write);
  line_addr_t line = fresh_line();
  mnd_axi_txn txn = write ? make_line_write(addr_of(line), 1, ANY_WAY_PART) :
      make_line_read(addr_of(line), 2, ANY_WAY_PART);
  longint start;
  wait_all_idle();
  watch(line);
  @(posedge clk);
  start = cycle;
  send(port, txn);
  wait_txn(txn);
  watching = 1'b0;
  send_latency[port][write] = int'(arrival_of(port, write) - start);
  require(arrival_of(port, write) >= 0, $sformatf(
          "send latency: %s of port %0d never reached a slice", write ? "write" : "read", port));
endtask

// Requests sent so that they reach the slice at the given offsets
typedef struct {
  int         port;
  mnd_axi_txn txn;
  int         offset;
} timed_send_t;

task automatic send_timed(timed_send_t sends[$]);
  int     lead = 0;
  longint due[$];
  bit     sent[$];
  int     left = sends.size();
  foreach (sends[i]) begin
    int latency = send_latency[sends[i].port][sends[i].txn.write];
    if (latency - sends[i].offset > lead) lead = latency - sends[i].offset;
  end
  @(posedge clk);
  foreach (sends[i]) begin
    due.push_back(cycle + lead + sends[i].offset - send_latency[sends[i].port][sends[i].txn.write]);
    sent.push_back(1'b0);
  end
  while (left > 0) begin
    foreach (sends[i]) begin
      if (!sent[i] && cycle >= due[i]) begin
        send(sends[i].port, sends[i].txn);
        sent[i] = 1'b1;
        left--;
      end
    end
    if (left > 0) @(posedge clk);
  end
endtask

// ============================================================================
// Clean-line refetch against a racing full-line write
// ============================================================================

// A read hit finds an uncorrectable word of a clean line, and a full-line
// write of another port reaches the slice 1 to 4 cycles later, before the
// error is known. The read is refetched in its own place and answers the
// memory's old data, the write is kept, and a later read returns it. A second
// read merges behind the write or between the two. The arrivals are measured,
// and every distance of every variant must have been produced.
task automatic test_ecc_refetch_race();
  localparam int VARIANTS = 3;
  localparam int DISTANCES = 4;
  bit reached[VARIANTS][DISTANCES+1];
  ecc_setup();
  foreach (reached[v, d]) reached[v][d] = 1'b0;
  for (int port = 1; port <= 3; port++) begin
    measure_send_latency(port, 1'b0);
    measure_send_latency(port, 1'b1);
  end
  clear_err_state();

  for (int round = 0; round < VARIANTS * DISTANCES; round++) begin
    line_addr_t  lines[$];
    line_addr_t  line;
    int          variant = round % VARIANTS;
    int          distance = 1 + round / VARIANTS;
    string       where = $sformatf("refetch_race round %0d (variant %0d, distance %0d)", round,
                                   variant, distance);
    mnd_axi_txn  first;
    mnd_axi_txn  second;
    mnd_axi_txn  write;
    timed_send_t sends[$];
    int unsigned memory_reads;
    longint      first_at;
    longint      second_at;
    longint      write_at;
    int          reached_distance;

    fresh_set_lines(round % NUM_SLICES, 8 + 4 * round, 1, lines);
    line = lines[0];
    place_in_way0(line, 1'b0, where);
    inject_double(line, 0, round % BEATS, (round / 2) % WORDS_PER_BEAT);
    memory_reads = memory_reads_of(line);

    first  = make_line_read(addr_of(line), 6, ANY_WAY_PART);
    second = make_line_read(addr_of(line), 8, ANY_WAY_PART);
    write  = make_line_write(addr_of(line), 7, ANY_WAY_PART);
    sends.push_back('{port: 1, txn: first, offset: 0});
    case (variant)
      0: sends.push_back('{port: 2, txn: write, offset: distance});
      1: begin
        sends.push_back('{port: 2, txn: write, offset: distance});
        sends.push_back('{port: 3, txn: second, offset: distance + 1});
      end
      default: begin
        sends.push_back('{port: 3, txn: second, offset: 1});
        sends.push_back('{port: 2, txn: write, offset: distance + 1});
      end
    endcase
    watch(line);
    send_timed(sends);
    wait_all_idle();
    watching = 1'b0;
    settle(60);

    first_at  = arrival_of(1, 1'b0);
    second_at = arrival_of(3, 1'b0);
    write_at  = arrival_of(2, 1'b1);
    reached_distance = variant == 2 ? int'(write_at - second_at) : int'(write_at - first_at);
    if (variant == 2 && second_at - first_at != 1) reached_distance = -1;
    if (reached_distance >= 1 && reached_distance <= DISTANCES) begin
      reached[variant][reached_distance] = 1'b1;
    end
    $display("%s: read at %0d, second read at %0d, write at %0d", where, first_at, second_at,
             write_at);

    foreach (first.rresp[n]) begin
      require(first.rresp[n] == RESP_OKAY, $sformatf("%s: refetched read beat %0d RRESP %0d",
                                                     where, n, first.rresp[n]));
    end
    if (variant != 0) begin
      foreach (second.rresp[n]) begin
        require(second.rresp[n] == RESP_OKAY, $sformatf("%s: merged read beat %0d RRESP %0d",
                                                        where, n, second.rresp[n]));
      end
    end
    require(write.bresp == RESP_OKAY, $sformatf("%s: write BRESP %0d", where, write.bresp));
    if (write_at > first_at && first_at >= 0) begin
      require(memory_reads_of(line) == memory_reads + 1, $sformatf(
              "%s: %0d memory reads of the line, one refetch expected", where,
              memory_reads_of(line) - memory_reads));
    end

    // The write must have survived the refetch
    read_line_now(3, line, ANY_WAY_PART, RESP_OKAY, {where, " reread"});
    require(model.poison_tables[model.slice_of(line)].size() == 0, $sformatf(
            "%s: model poisoned a clean line", where));
  end

  check_err_state("refetch_race");
  require(model.expect_irq_uncorr == 1'b0, "refetch_race: a clean-line error raised ERR_UNCORR");
  for (int v = 0; v < VARIANTS; v++) begin
    for (int d = 1; d <= DISTANCES; d++) begin
      require(reached[v][d], $sformatf(
              "refetch_race: variant %0d never brought the write %0d cycles behind", v, d));
    end
  end
endtask

// ============================================================================
// Clean-line refetch of a partial store against the requests around it
// ============================================================================

// A partial store meets an uncorrectable word of a clean line and becomes a
// refetch that carries its bytes. Round by round the store touches the
// damaged beat or only the other one; a full-line write to another line
// follows three cycles behind from another port, so the store's bytes must
// come with the refetch and not from a buffer the next write reuses; or a
// read merges behind the store and a full-line write behind both. Every read
// returns the memory's data under the bytes serialized before it, with OKAY,
// and nothing is poisoned.
task automatic test_ecc_clean_store_race();
  ecc_setup();
  for (int round = 0; round < 6; round++) begin
    line_addr_t  lines[$];
    line_addr_t  line;
    line_addr_t  other;
    int          variant = round % 3;
    int          beat = round % BEATS;
    int          store_beat = round % 2 == 0 ? beat : 1 - beat;
    string       where = $sformatf("clean_store_race round %0d (variant %0d, store in %s beat)",
                                   round, variant, store_beat == beat ? "the damaged" : "the other");
    mnd_axi_txn  store;
    mnd_axi_txn  read;
    mnd_axi_txn  write;
    int unsigned memory_reads;
    fresh_set_lines(round % NUM_SLICES, 6 + 5 * round, 2, lines);
    line  = lines[0];
    other = lines[1];
    place_in_way0(line, 1'b0, where);
    if (variant == 1) write_line_now(0, other, ANY_WAY_PART);
    inject_double(line, 0, beat, (round + 1) % WORDS_PER_BEAT);
    memory_reads = memory_reads_of(line);

    store = make_store(addr_of(line) + addr_t'(store_beat * BEAT_BYTES + 8 * (round % 4) + 2), 1,
                       6, ANY_WAY_PART);
    send(1, store);
    case (variant)
      1: begin
        repeat (3) @(posedge clk);
        send(2, make_line_write(addr_of(other), 7, ANY_WAY_PART));
      end
      2: begin
        read  = make_line_read(addr_of(line), 8, ANY_WAY_PART);
        write = make_line_write(addr_of(line), 9, ANY_WAY_PART);
        repeat (2) @(posedge clk);
        send(2, read);
        repeat (2) @(posedge clk);
        send(3, write);
      end
      default: ;
    endcase
    wait_all_idle();
    settle(60);
    require(store.bresp == RESP_OKAY, $sformatf("%s: store BRESP %0d", where, store.bresp));
    if (variant == 2) begin
      foreach (read.rresp[n]) begin
        require(read.rresp[n] == RESP_OKAY, $sformatf("%s: merged read beat %0d RRESP %0d", where,
                                                      n, read.rresp[n]));
      end
    end
    require(memory_reads_of(line) == memory_reads + 1, $sformatf(
            "%s: %0d memory reads of the line, one refetch expected", where,
            memory_reads_of(line) - memory_reads));
    read_line_now(3, line, ANY_WAY_PART, RESP_OKAY, {where, " reread"});
    require(model.poison_tables[model.slice_of(line)].size() == 0, $sformatf(
            "%s: model poisoned a clean line", where));
  end
  check_err_state("clean_store_race");
  require(model.expect_irq_uncorr == 1'b0,
          "clean_store_race: a clean-line error raised ERR_UNCORR");
endtask

// ============================================================================
// Owner and protection of a line refilled by a refetch
// ============================================================================

// Partitions 1 and 4 both allocate in way 0 only. One of them brings the line
// in with partitioning off, and partition 4 refetches it with partitioning
// on. The refilled line keeps the partition that allocated it and is
// unprotected, so a miss of the other partition in that set must bypass, and
// one of the allocating partition must evict it.
localparam int REFETCH_PART = ONE_WAY_PART;
localparam int SECOND_ONE_WAY_PART = 1;

task automatic clear_bypass_overflow();
  for (int p = 0; p < NUM_PARTS; p++) begin
    apb_write(mnd_cnt_reg(p, regs("MND_CNT_BYPASS")), 0);
    apb_write(mnd_cnt_reg(p, regs("MND_CNT_PROT_OVERFLOW")), 0);
  end
endtask

task automatic check_bypass_overflow(string where, int part, int unsigned bypasses);
  int unsigned value;
  for (int p = 0; p < NUM_PARTS; p++) begin
    int unsigned expected = p == part ? bypasses : 0;
    apb_read(mnd_cnt_reg(p, regs("MND_CNT_BYPASS")), value);
    require(value == expected, $sformatf(
            "%s: partition %0d BYPASS %0d, expected %0d", where, p, value, expected));
    apb_read(mnd_cnt_reg(p, regs("MND_CNT_PROT_OVERFLOW")), value);
    require(value == 0 && model.lines.overflow_high[p] == 0, $sformatf(
            "%s: partition %0d PROT_OVERFLOW %0d with no stash", where, p, value));
  end
endtask

// One line request on its own, whose record must have the given outcome
task automatic request_with_outcome(bit write, line_addr_t line, int partition,
                                    mnd_ser_outcome_e expected, string where);
  int unsigned recorded = model.outcome_count(write, expected);
  if (write) write_line_now(2, line, partition, 10);
  else read_line_now(2, line, partition, RESP_OKAY, where, 11);
  require(model.outcome_count(write, expected) == recorded + 1, $sformatf(
          "%s: %s of line %09h by partition %0d was not recorded as %s", where,
          write ? "write" : "read", line, partition, expected.name()));
endtask

function automatic int unsigned memory_writes_of(line_addr_t line);
  mnd_mem_state memory = get_memory(model.memory_port_of(line));
  return memory.writes_seen.exists(line) ? memory.writes_seen[line] : 0;
endfunction

// A partial store of the owner refetches its clean line. The refilled line is
// dirty with the store's bytes over the memory's data, and being neither
// stashed nor protected it is evicted by the owner's next miss in the set.
// The store has no stash hint, because the refetch rows do not say what one
// would do to the refilled line.
task automatic store_refetch_round(int round);
  line_addr_t  lines[$];
  line_addr_t  refetched;
  line_addr_t  newer;
  mnd_axi_txn  store;
  int          slice = round % NUM_SLICES;
  int          beat = round % BEATS;
  int          store_beat = round % 2 == 0 ? beat : 1 - beat;
  string       where = $sformatf("refetch_evict store round %0d (store in %s beat)", round,
                                 store_beat == beat ? "the damaged" : "the other");
  int unsigned memory_reads;
  int unsigned memory_writes;
  int unsigned store_hits;
  fresh_set_lines(slice, 13 + 7 * round, 2, lines);
  refetched = lines[0];
  newer     = lines[1];

  // Clean line in the owner's only way
  request_with_outcome(1'b0, refetched, REFETCH_PART, SER_MISS_ALLOC, {where, " fill"});
  require(model.cached_way(refetched) == 0, $sformatf(
          "%s: line %09h of a one-way partition sits in way %0d", where, refetched,
          model.cached_way(refetched)));
  clear_bypass_overflow();

  // Partial store from the ISP port
  inject_double(refetched, 0, beat, (round + 2) % WORDS_PER_BEAT);
  memory_reads  = memory_reads_of(refetched);
  memory_writes = memory_writes_of(refetched);
  store_hits    = model.outcome_count(1'b1, SER_HIT);
  store = make_store(addr_of(refetched) + addr_t'(store_beat * BEAT_BYTES + 8 * (round % 4) + 4),
                     2, 12, REFETCH_PART);
  send(0, store);
  wait_txn(store);
  settle(60);
  require(store.bresp == RESP_OKAY, $sformatf("%s: store BRESP %0d", where, store.bresp));
  require(model.outcome_count(1'b1, SER_HIT) == store_hits + 1, $sformatf(
          "%s: store was not recorded as SER_HIT", where));
  require(memory_reads_of(refetched) == memory_reads + 1, $sformatf(
          "%s: %0d memory reads of the line, one refetch expected", where,
          memory_reads_of(refetched) - memory_reads));
  require(memory_writes_of(refetched) == memory_writes, $sformatf(
          "%s: line %09h written to memory by the refetch", where, refetched));

  // The owner's next line evicts it with the merged data
  request_with_outcome(1'b0, newer, REFETCH_PART, SER_MISS_ALLOC, {where, " new line"});
  require(model.way_of(slice, newer) == 0, $sformatf(
          "%s: line %09h allocated in way %0d", where, newer, model.way_of(slice, newer)));
  settle(60);
  require(memory_writes_of(refetched) == memory_writes + 1, $sformatf(
          "%s: %0d write-backs of the refetched dirty line, one expected", where,
          memory_writes_of(refetched) - memory_writes));

  // Reread from memory
  request_with_outcome(1'b0, refetched, REFETCH_PART, SER_MISS_ALLOC, {where, " evicted line"});
  require(memory_reads_of(refetched) == memory_reads + 2, $sformatf(
          "%s: evicted line %09h was not read from memory", where, refetched));
  require(model.poison_tables[model.slice_of(refetched)].size() == 0, $sformatf(
          "%s: model poisoned a clean line", where));
  check_err_state(where);
  check_bypass_overflow(where, REFETCH_PART, 0);
  clear_err_state();
endtask

task automatic test_ecc_refetch_owner(bit other_allocator);
  int unsigned way_mask[NUM_PARTS];
  int unsigned policy[NUM_PARTS];
  int          allocator = other_allocator ? SECOND_ONE_WAY_PART : REFETCH_PART;
  int          outsider = other_allocator ? REFETCH_PART : SECOND_ONE_WAY_PART;
  string       name = other_allocator ? "refetch_owner" : "refetch_evict";
  ecc_setup();
  way_mask[SECOND_ONE_WAY_PART] = 16'h0001;
  policy[SECOND_ONE_WAY_PART] = policy_word(1, 1, regs("MND_CLASS_CRITICAL"));
  set_partitions(1 << SECOND_ONE_WAY_PART, way_mask, policy);
  wait_settled();

  for (int round = 0; round < 4; round++) begin
    line_addr_t  lines[$];
    line_addr_t  refetched;
    line_addr_t  other;
    line_addr_t  newer;
    int          slice = round % NUM_SLICES;
    bit          write_newer = round >= 2;
    string       where = $sformatf("%s round %0d", name, round);
    int unsigned memory_reads;
    fresh_set_lines(slice, 9 + 11 * round, 3, lines);
    refetched = lines[0];
    other     = lines[1];
    newer     = lines[2];

    // Way 0 filled with partitioning off
    set_part_en(1'b0);
    request_with_outcome(1'b0, refetched, allocator, SER_MISS_ALLOC, {where, " fill"});
    require(model.cached_way(refetched) == 0, $sformatf(
            "%s: line %09h of a one-way partition sits in way %0d", where, refetched,
            model.cached_way(refetched)));

    // The other partition bypasses, so the owner rule is in force
    set_part_en(1'b1);
    request_with_outcome(1'b0, other_allocator ? newer : other, outsider, SER_BYPASS,
                         {where, " before the refetch"});
    clear_bypass_overflow();

    // Refetch by partition 4
    inject_double(refetched, 0, round % BEATS, (round + 3) % WORDS_PER_BEAT);
    memory_reads = memory_reads_of(refetched);
    request_with_outcome(1'b0, refetched, REFETCH_PART, SER_HIT, {where, " refetch"});
    settle();
    require(memory_reads_of(refetched) == memory_reads + 1, $sformatf(
            "%s: %0d memory reads of the line, one refetch expected", where,
            memory_reads_of(refetched) - memory_reads));
    check_err_state({where, " after the refetch"});

    // The other partition may not evict it
    request_with_outcome(1'b0, other, outsider, SER_BYPASS,
                         {where, $sformatf(" miss of partition %0d", outsider)});
    request_with_outcome(1'b0, refetched, REFETCH_PART, SER_HIT, {where, " still held"});
    require(memory_reads_of(refetched) == memory_reads + 1, $sformatf(
            "%s: line %09h was read from memory again after a miss of partition %0d", where,
            refetched, outsider));
    clear_err_state();

    // A corrected error counts for the owner, not the reader
    inject_single(refetched, 0, (round + 1) % BEATS, round % WORDS_PER_BEAT, 5);
    request_with_outcome(1'b0, refetched, REFETCH_PART, SER_HIT, {where, " corrected error"});
    check_err_state({where, " corrected error"});

    // The allocating partition evicts it, since it is not protected
    request_with_outcome(write_newer, newer, allocator, SER_MISS_ALLOC, {where, " new line"});
    require(model.way_of(slice, newer) == 0, $sformatf(
            "%s: line %09h allocated in way %0d", where, newer, model.way_of(slice, newer)));
    request_with_outcome(1'b0, newer, allocator, SER_HIT, {where, " new line reread"});
    request_with_outcome(1'b0, refetched, allocator, SER_MISS_ALLOC, {where, " evicted line"});
    require(memory_reads_of(refetched) == memory_reads + 2, $sformatf(
            "%s: evicted line %09h was not read from memory", where, refetched));
    settle();
    check_bypass_overflow(where, outsider, 1);
    check_err_state(where);
    clear_err_state();
  end

  // Refetch by a partial store
  if (!other_allocator) begin
    for (int round = 0; round < 2; round++) store_refetch_round(round);
  end
  set_part_en(1'b0);
endtask

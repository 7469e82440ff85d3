// ============================================================================
// mnd_test_ecc_race.svh : refetch races and scrub counts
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
// Scrub counts
// ============================================================================

function automatic int unsigned corrections_of(line_addr_t line);
  int unsigned count = 0;
  foreach (model.err_events[i]) begin
    if (model.err_events[i].kind == ERR_DATA_CORR && model.err_events[i].line == line) count++;
  end
  return count;
endfunction

function automatic int unsigned scrubs_of(line_addr_t line);
  return model.scrub_records.exists(line) ? model.scrub_records[line] : 0;
endfunction

// Four lines of each slice carry a single-bit error and are read once, all
// at the same time. At most four scrubs then wait in a slice, so none is
// dropped: each read is counted once in ERR_CORR and makes exactly one scrub,
// which rewrites the row. Six lines of one slice read at once may lose up to
// two scrubs. A lost scrub leaves the error for the next read, which reports
// and scrubs it again, and no scrub is ever made without a correction.
task automatic test_ecc_scrub_count();
  ecc_setup();
  for (int round = 0; round < 2; round++) begin
    line_addr_t faulty[$];
    ram_row_t   original[line_addr_t];
    int         count = round == 0 ? 4 : 6;
    int         slices = round == 0 ? NUM_SLICES : 1;
    string      where = $sformatf("scrub_count round %0d", round);
    for (int s = 0; s < slices; s++) begin
      for (int i = 0; i < count; i++) begin
        line_addr_t lines[$];
        fresh_set_lines(s, (11 * i + 5 * round + 1) % NUM_SETS, 1, lines);
        faulty.push_back(lines[0]);
      end
    end
    warm_lines(faulty, round == 0);
    clear_err_state();
    foreach (faulty[i]) begin
      int way = model.cached_way(faulty[i]);
      original[faulty[i]] = peek_data_row(faulty[i], way, i % BEATS);
      inject_single(faulty[i], way, i % BEATS, i % WORDS_PER_BEAT, (7 * i + 3) % CODEWORD_W);
    end
    @(posedge clk);
    foreach (faulty[i]) send(i % NUM_PORTS, make_line_read(addr_of(faulty[i]), 20 + i, ANY_WAY_PART));
    settle();

    foreach (faulty[i]) begin
      line_addr_t line = faulty[i];
      require(corrections_of(line) == 1, $sformatf("%s: line %09h corrected %0d times", where,
                                                   line, corrections_of(line)));
      require(scrubs_of(line) <= corrections_of(line), $sformatf(
              "%s: line %09h has %0d scrubs for %0d corrections", where, line, scrubs_of(line),
              corrections_of(line)));
      if (round == 0) begin
        require(scrubs_of(line) == 1, $sformatf("%s: line %09h has %0d scrubs, one expected",
                                                where, line, scrubs_of(line)));
      end
    end
    if (round == 1) begin
      int unsigned scrubbed = 0;
      foreach (faulty[i]) scrubbed += scrubs_of(faulty[i]);
      require(scrubbed >= 4, $sformatf("%s: %0d scrubs for %0d corrections, four wait", where,
                                       scrubbed, faulty.size()));
    end
    check_err_state(where);

    // Lines whose scrub was lost are corrected and scrubbed by the next read
    foreach (faulty[i]) begin
      if (scrubs_of(faulty[i]) == 0) begin
        read_line_now(i % NUM_PORTS, faulty[i], ANY_WAY_PART, RESP_OKAY, {where, " reread"});
        require(corrections_of(faulty[i]) == 2 && scrubs_of(faulty[i]) == 1, $sformatf(
                "%s: line %09h reread with %0d corrections and %0d scrubs", where, faulty[i],
                corrections_of(faulty[i]), scrubs_of(faulty[i])));
      end
    end
    settle(60);
    foreach (faulty[i]) begin
      line_addr_t line = faulty[i];
      require(!model.data_faults.exists(line), $sformatf("%s: line %09h still holds its fault",
                                                         where, line));
      require(peek_data_row(line, model.cached_way(line), i % BEATS) === original[line], $sformatf(
              "%s: row of line %09h not rewritten by its scrub", where, line));
    end
    check_err_state({where, " after rereads"});
  end
endtask

// ============================================================================
// Every error source of several slices in one cycle
// ============================================================================

// Error events per slice and cycle, from the summary each slice gives the
// register file. Used only to measure which coincidences the stimulus made.
mnd_err_sum_t error_sum[NUM_SLICES];

for (genvar s = 0; s < NUM_SLICES; s++) begin : error_sum_gen
  assign error_sum[s] = dut.slice_evt[s].err_sum;
end

localparam logic [ERR_KINDS-1:0] COUNTED_KINDS = (ERR_KINDS'(1) << ERR_DATA_CORR) |
    (ERR_KINDS'(1) << ERR_TAG_CORR) | (ERR_KINDS'(1) << ERR_DATA_UNCORR_CLEAN) |
    (ERR_KINDS'(1) << ERR_DATA_UNCORR_DIRTY) | (ERR_KINDS'(1) << ERR_TAG_UNCORR);

// Events of one slice in one cycle: each counted event, and one for each
// other kind seen
function automatic int events_in(mnd_err_sum_t summary);
  int count = $countones(summary.kinds & ~COUNTED_KINDS);
  for (int p = 0; p < NUM_PARTS; p++) begin
    count += int'(summary.corrected[p]) + int'(summary.uncorrectable[p]);
  end
  return count;
endfunction

typedef struct {
  longint cycle;
  int     slice;
  int     events;
  logic [ERR_KINDS-1:0] kinds;
} error_cycle_t;

bit           recording_errors = 1'b0;
error_cycle_t error_cycles[$];

always @(posedge clk) begin
  if (rst_n && recording_errors) begin
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (error_sum[s].kinds != '0) begin
        error_cycle_t seen;
        seen.cycle  = cycle;
        seen.slice  = s;
        seen.events = events_in(error_sum[s]);
        seen.kinds  = error_sum[s].kinds;
        error_cycles.push_back(seen);
      end
    end
  end
end

typedef enum int {
  SOURCE_PAIR0,
  SOURCE_PAIR1,
  SOURCE_TAG,
  SOURCE_FILL,
  SOURCE_WRITEBACK,
  SOURCE_POISON,
  SOURCE_COUNT
} error_source_e;

// Kind that marks each source's event in a slice's summary
function automatic int source_kind(int source);
  case (source)
    SOURCE_PAIR0, SOURCE_PAIR1: return ERR_DATA_CORR;
    SOURCE_TAG:                 return ERR_TAG_CORR;
    SOURCE_FILL:                return ERR_FILL_RESP;
    SOURCE_WRITEBACK:           return ERR_WB_RESP;
    default:                    return ERR_POISON_ENTER;
  endcase
endfunction

// One prepared error per source and slice. The two bank pairs report a hit
// at the same distance from S4, and S4 takes one request per cycle, so their
// events never fall in one cycle: the pair-1 read follows the pair-0 read.
typedef struct {
  line_addr_t line[SOURCE_COUNT];
  line_addr_t evictor[SOURCE_COUNT];
  int         port[SOURCE_COUNT];
} slice_sources_t;

// Two lines of a slice and set on the given memory port, when the build has
// it: the faulty line and the one that evicts it
function automatic void source_lines(int slice, int set, int memory_port,
                                     ref line_addr_t picked[$]);
  line_addr_t lines[$];
  fresh_set_lines(slice, set, 24, lines);
  picked.delete();
  foreach (lines[i]) begin
    if (model.memory_port_of(lines[i]) == memory_port % NUM_MEM_PORTS) picked.push_back(lines[i]);
  end
  if (picked.size() < 2) picked = lines;
endfunction

// Lines of every slice and source, each in a set of its own, warmed all at
// once, then the faults injected
task automatic prepare_sources(int round, ref slice_sources_t sources[NUM_SLICES]);
  for (int s = 0; s < NUM_SLICES; s++) begin
    line_addr_t picked[$];
    for (int k = 0; k < SOURCE_COUNT; k++) begin
      source_lines(s, (2 * (SOURCE_COUNT * round + k) + (k == SOURCE_PAIR1)) % NUM_SETS, s, picked);
      sources[s].line[k]    = picked[0];
      sources[s].evictor[k] = picked[1];
      sources[s].port[k]    = (k + 2 * s) % NUM_PORTS;
    end
  end
  for (int s = 0; s < NUM_SLICES; s++) begin
    for (int k = 0; k < SOURCE_COUNT; k++) begin
      line_addr_t line = sources[s].line[k];
      case (k)
        SOURCE_PAIR0, SOURCE_PAIR1, SOURCE_TAG:
        send(sources[s].port[k], make_line_read(addr_of(line), 2, ANY_WAY_PART));
        SOURCE_WRITEBACK, SOURCE_POISON:
        send(sources[s].port[k], make_line_write(addr_of(line), 1, ONE_WAY_PART));
        default: ;
      endcase
    end
  end
  settle(40);
  for (int s = 0; s < NUM_SLICES; s++) begin
    line_place_t place = place_of(sources[s].line[SOURCE_TAG]);
    line_addr_t fill = sources[s].line[SOURCE_FILL];
    line_addr_t writeback = sources[s].line[SOURCE_WRITEBACK];
    mnd_mem_state memory;
    inject_single(sources[s].line[SOURCE_PAIR0], model.cached_way(sources[s].line[SOURCE_PAIR0]),
                  0, 1, 30);
    inject_single(sources[s].line[SOURCE_PAIR1], model.cached_way(sources[s].line[SOURCE_PAIR1]),
                  1, 2, 31);
    flip_tag(place.slice, place.set, place.way, 4);
    model.inject_tag_fault(place.slice, place.set, place.way, 1'b0);
    memory = get_memory(model.memory_port_of(fill));
    memory.read_error[fill] = RESP_SLVERR;
    memory = get_memory(model.memory_port_of(writeback));
    memory.write_error[writeback] = RESP_SLVERR;
    require(model.cached_way(sources[s].line[SOURCE_WRITEBACK]) == 0 &&
            model.cached_way(sources[s].line[SOURCE_POISON]) == 0,
            "all_sources: a one-way line is not in way 0");
    inject_double(sources[s].line[SOURCE_POISON], 0, 1, 2);
  end
endtask

// Trigger of a source: reads of the faulty lines, a miss of the failing fill
// line, and one-way writes that evict the dirty lines
function automatic mnd_axi_txn source_trigger(slice_sources_t sources, int k);
  if (k == SOURCE_WRITEBACK || k == SOURCE_POISON) begin
    return make_line_write(addr_of(sources.evictor[k]), 40 + k, ONE_WAY_PART);
  end
  return make_line_read(addr_of(sources.line[k]), 40 + k, ANY_WAY_PART);
endfunction

// The memory's fill error is no event of the model's own
function automatic void expect_fill_error(line_addr_t line);
  model.log_event(ERR_FILL_RESP, model.slice_of(line), ANY_WAY_PART, line, model.set_of(line), -1,
                  cycle);
endfunction

function automatic void release_sources(slice_sources_t sources);
  mnd_mem_state memory = get_memory(model.memory_port_of(sources.line[SOURCE_FILL]));
  memory.read_error.delete(sources.line[SOURCE_FILL]);
  memory = get_memory(model.memory_port_of(sources.line[SOURCE_WRITEBACK]));
  memory.write_error.delete(sources.line[SOURCE_WRITEBACK]);
endfunction

// First cycle of a round in which a slice reported a kind, or -1
function automatic longint kind_cycle(int slice, int kind);
  foreach (error_cycles[i]) begin
    if (error_cycles[i].slice == slice && error_cycles[i].kinds[kind]) return error_cycles[i].cycle;
  end
  return -1;
endfunction

// Every slice's sources are triggered so that their events land in one
// cycle, the same in every slice: a data-array hit, a tag entry, a failed
// fill, a failed write-back, and a dirty victim that is poisoned (its data
// event and its poison entry). The second bank pair reports a cycle or two
// later.
// After each round the send times are corrected by how far each source's
// event landed from that cycle. Every event must be counted, and the log
// holds an event of the lowest slice reporting first, with OVERFLOW set.
task automatic test_ecc_all_sources();
  localparam int EVENTS_AT_TARGET = 6;
  int latency[SOURCE_COUNT];
  int shift[NUM_SLICES][SOURCE_COUNT];
  int best_events[NUM_SLICES];
  int best_both = 0;
  ecc_setup();
  set_memories(30, 30, 100, 0);
  for (int port = 0; port < NUM_PORTS; port++) begin
    measure_send_latency(port, 1'b0);
    measure_send_latency(port, 1'b1);
  end
  // Event latencies from the trigger, alone: a hit reports after the data
  // array, a tag error in the lookup, the rest after memory
  latency[SOURCE_PAIR0]     = 14;
  latency[SOURCE_PAIR1]     = 14;
  latency[SOURCE_TAG]       = 8;
  latency[SOURCE_FILL]      = 47;
  latency[SOURCE_WRITEBACK] = 55;
  latency[SOURCE_POISON]    = 20;
  foreach (shift[s, k]) shift[s][k] = 0;
  foreach (best_events[s]) best_events[s] = 0;
  clear_err_state();

  for (int round = 0; round < 4; round++) begin
    slice_sources_t sources[NUM_SLICES];
    string          where = $sformatf("all_sources round %0d", round);
    longint         target;
    longint         due[NUM_SLICES][SOURCE_COUNT];
    bit             sent[NUM_SLICES][SOURCE_COUNT];
    int             left = NUM_SLICES * SOURCE_COUNT;
    longint         first_cycle;
    int             lowest;
    int unsigned    status;
    prepare_sources(round, sources);
    clear_err_state();

    error_cycles.delete();
    recording_errors = 1'b1;
    @(posedge clk);
    target = cycle + 80;
    for (int s = 0; s < NUM_SLICES; s++) begin
      for (int k = 0; k < SOURCE_COUNT; k++) begin
        due[s][k]  = target - latency[k] + shift[s][k];
        sent[s][k] = 1'b0;
      end
      due[s][SOURCE_PAIR1] = due[s][SOURCE_PAIR0] + 1 +
          send_latency[sources[s].port[SOURCE_PAIR0]][0] -
          send_latency[sources[s].port[SOURCE_PAIR1]][0];
    end
    while (left > 0) begin
      for (int s = 0; s < NUM_SLICES; s++) begin
        for (int k = 0; k < SOURCE_COUNT; k++) begin
          if (!sent[s][k] && cycle >= due[s][k]) begin
            if (k == SOURCE_FILL) expect_fill_error(sources[s].line[k]);
            send(sources[s].port[k], source_trigger(sources[s], k));
            sent[s][k] = 1'b1;
            left--;
          end
        end
      end
      if (left > 0) @(posedge clk);
    end
    wait_all_idle();
    settle();
    recording_errors = 1'b0;

    // Coincidences reached, and the send corrections for the next round
    first_cycle = error_cycles.size() != 0 ? error_cycles[0].cycle : -1;
    lowest = NUM_SLICES;
    foreach (error_cycles[i]) begin
      int both = 0;
      foreach (error_cycles[j]) begin
        if (error_cycles[j].cycle == error_cycles[i].cycle) both += error_cycles[j].events;
      end
      if (error_cycles[i].events > best_events[error_cycles[i].slice]) begin
        best_events[error_cycles[i].slice] = error_cycles[i].events;
      end
      if (both > best_both) best_both = both;
      if (error_cycles[i].cycle == first_cycle && error_cycles[i].slice < lowest) begin
        lowest = error_cycles[i].slice;
      end
      $display("%s: cycle %0d slice %0d: %0d events, kinds %04h", where,
               error_cycles[i].cycle - target, error_cycles[i].slice, error_cycles[i].events,
               error_cycles[i].kinds);
    end
    for (int s = 0; s < NUM_SLICES; s++) begin
      for (int k = SOURCE_TAG; k < SOURCE_COUNT; k++) begin
        longint seen = kind_cycle(s, source_kind(k));
        if (seen >= 0) shift[s][k] -= int'(seen - target);
      end
    end

    foreach (sources[s]) release_sources(sources[s]);
    check_err_counters(where);
    check_irq(where);
    check_poison(where);
    apb_read(regs("MND_ERRLOG_STATUS"), status);
    require((status & regs("MND_ERRLOG_VALID")) != 0 && (status & regs("MND_ERRLOG_OVERFLOW")) != 0,
            $sformatf("%s: error log status %08h, VALID and OVERFLOW expected", where, status));
    require(log_field(status, "SLICE") == lowest, $sformatf(
            "%s: log holds slice %0d, the lowest slice reporting first is %0d", where,
            log_field(status, "SLICE"), lowest));
    clear_err_state();
  end
  $display("all_sources: most events of one slice in one cycle %p, of all slices %0d", best_events,
           best_both);
  require(best_both >= EVENTS_AT_TARGET * NUM_SLICES, $sformatf(
          "all_sources: at most %0d events in one cycle, %0d per slice expected", best_both,
          EVENTS_AT_TARGET));
endtask

// ============================================================================
// Dispatch
// ============================================================================

task automatic run_ecc_race_case(string name, output bit known);
  known = 1'b1;
  case (name)
    "ecc_refetch_race": test_ecc_refetch_race();
    "ecc_clean_store_race": test_ecc_clean_store_race();
    "ecc_scrub_count":  test_ecc_scrub_count();
    "ecc_all_sources":  test_ecc_all_sources();
    default:            run_ecc_mshr_case(name, known);
  endcase
endtask

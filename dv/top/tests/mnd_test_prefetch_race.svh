// ============================================================================
// mnd_test_prefetch_race.svh : prefetch against demand requests of its line
// ============================================================================

// ============================================================================
// Prefetch and demand access of one line
// ============================================================================

// The NPU port reads three lines of a fresh page in order, which confirms
// a stream of distance 1 whose only prefetch is the fourth line L.  The CPU
// port then accesses L a chosen number of cycles after the third read was
// accepted: a read of another partition, a read of the stream's partition, a
// partial store or a full-line write.  A calibration round finds the offset
// at which the prefetch and the access reach S4 together, and the rounds
// sweep the offsets around it, so the two meet in the same and adjacent
// cycles in either order.  Late reads hit the filled line.
typedef enum int {
  RACE_READ_OTHER,
  RACE_READ_OWN,
  RACE_STORE,
  RACE_WRITE
} race_kind_e;

typedef struct {
  int     rounds;
  int     closest;
  int     prefetch_first;
  int     access_first;
} race_stats_t;

race_stats_t race_stats[4];

function automatic mnd_axi_txn race_access(race_kind_e kind, line_addr_t line, int id);
  case (kind)
    RACE_READ_OTHER: return make_line_read(addr_of(line), id, PREFETCH_OTHER);
    RACE_READ_OWN:   return make_line_read(addr_of(line), id, PREFETCH_PART);
    RACE_STORE:
    return make_store(addr_of(line) + addr_t'(8 * $urandom_range(7)), 3, id, PREFETCH_OTHER);
    default:         return make_line_write(addr_of(line), id, PREFETCH_OTHER);
  endcase
endfunction

// One round; offset is the number of cycles from the third read's
// acceptance to the access being handed to the CPU port, or -1 for none
task automatic race_round(race_kind_e kind, int offset, string where,
                          output longint prefetch_cycle, output longint access_cycle,
                          output longint anchor);
  int               npu = role_port(PROFILE_NPU);
  int               cpu = role_port(PROFILE_CPU);
  line_addr_t       page = fresh_page();
  line_addr_t       target = page + 11;
  mnd_axi_txn       stream[$];
  mnd_axi_txn       access;
  prefetch_record_t records[$];
  pf_seen.delete();
  prefetch_stream(npu, PREFETCH_PART, page + 8, 3, 1, 100, 2, stream);
  while (stream[2].accept_cycle < 0) @(posedge clk);
  anchor = stream[2].accept_cycle;
  access_cycle = -1;
  if (offset >= 0) begin
    repeat (offset) @(posedge clk);
    access = race_access(kind, target, 101);
    send_watched(cpu, access);
  end
  wait_all_idle();
  repeat (100) @(posedge clk);

  // One prefetch, of the fourth line, for the three reads of the stream
  prefetch_records_of(target, records);
  require(pf_seen.size() == 1 && records.size() == 1, $sformatf(
          "%s: %0d prefetch records, %0d of line %09h; a stream of distance 1 confirmed by three reads prefetches exactly the next line",
          where, pf_seen.size(), records.size(), target));
  prefetch_cycle = records.size() != 0 ? records[0].cycle : -1;
  if (offset < 0 || records.size() == 0) return;
  access_cycle = record_of(access).cycle;

  // The later of the two finds the line in flight or allocated
  if (records[0].cycle < access_cycle && records[0].outcome == SER_MISS_ALLOC) begin
    require(record_of(access).outcome inside {SER_MISS_MERGE, SER_HIT}, $sformatf(
            "%s: %s of line %09h serialized as %s after the prefetch allocated it at cycle %0d",
            where, access.describe(), target, record_of(access).outcome.name(), records[0].cycle));
  end
  if (access_cycle < records[0].cycle) begin
    require(records[0].outcome == SER_OTHER, $sformatf(
            "%s: the prefetch of line %09h allocated at cycle %0d after %s was serialized at cycle %0d",
            where, target, records[0].cycle, access.describe(), access_cycle));
  end
endtask

task automatic test_pf_same_line();
  longint prefetch_cycle;
  longint access_cycle;
  longint anchor;
  int     prefetch_delay;
  int     access_delay = 0;
  int     center;
  int     repeats = 2;
  void'($value$plusargs("REPEATS=%d", repeats));
  prefetch_setup(1);
  set_memories(20, 40, 100, 0);
  pf_keep_records = 1'b1;

  // Calibration: the prefetch alone, then a read alone, from the anchor
  race_round(RACE_READ_OTHER, -1, "same_line calibration", prefetch_cycle, access_cycle, anchor);
  prefetch_delay = int'(prefetch_cycle - anchor);
  for (int k = 0; k < 2; k++) begin
    mnd_axi_txn probe = make_line_read(addr_of(fresh_page() + 20), 102, PREFETCH_OTHER);
    longint     handed = cycle;
    send_watched(role_port(PROFILE_CPU), probe);
    wait_txn(probe);
    access_delay = int'(record_of(probe).cycle - handed);
  end
  center = prefetch_delay - access_delay;
  $display("same_line: prefetch recorded %0d cycles after the third read, a read %0d cycles after it is handed over, sweep around %0d",
           prefetch_delay, access_delay, center);

  foreach (race_stats[k]) begin
    race_stats[k].rounds         = 0;
    race_stats[k].closest        = 1000;
    race_stats[k].prefetch_first = 0;
    race_stats[k].access_first   = 0;
  end
  for (int k = 0; k < 4; k++) begin
    race_kind_e kind = race_kind_e'(k);
    for (int step = -4; step <= 4; step++) begin
      for (int r = 0; r < repeats; r++) begin
        int    offset = center + step < 0 ? 0 : center + step;
        string where = $sformatf("same_line %s offset %0d", kind.name(), offset);
        int    gap;
        race_round(kind, offset, where, prefetch_cycle, access_cycle, anchor);
        if (prefetch_cycle < 0 || access_cycle < 0) continue;
        gap = int'(access_cycle - prefetch_cycle);
        race_stats[k].rounds++;
        if ((gap < 0 ? -gap : gap) < race_stats[k].closest) race_stats[k].closest = gap < 0 ? -gap : gap;
        if (gap > 0) race_stats[k].prefetch_first++;
        else race_stats[k].access_first++;
      end
    end

    // A read long after the fill hits the prefetched line
    if (kind == RACE_READ_OTHER || kind == RACE_READ_OWN) begin
      race_round(kind, center + 200, $sformatf("same_line %s late", kind.name()), prefetch_cycle,
                 access_cycle, anchor);
    end
  end

  foreach (race_stats[k]) begin
    race_kind_e kind = race_kind_e'(k);
    $display("same_line %s: %0d rounds, closest records %0d cycles apart, prefetch first in %0d, access first in %0d",
             kind.name(), race_stats[k].rounds, race_stats[k].closest,
             race_stats[k].prefetch_first, race_stats[k].access_first);
    require(race_stats[k].closest <= 2, $sformatf(
            "same_line %s: the prefetch and the access never reached S4 within 2 cycles of each other",
            kind.name()));
    require(race_stats[k].prefetch_first != 0 && race_stats[k].access_first != 0, $sformatf(
            "same_line %s: the sweep did not serialize the prefetch first and the access first",
            kind.name()));
  end
  prefetch_check_counters("same_line");
  require(model.pf_useful_hits != 0 && model.pf_useful_merges != 0, $sformatf(
          "same_line: %0d useful hits and %0d useful merges, both kinds expected",
          model.pf_useful_hits, model.pf_useful_merges));
  require(pf_counts[PREFETCH_PART].useful != 0 && pf_counts[PREFETCH_OTHER].useful == 0,
          $sformatf("same_line: PF_USEFUL %0d for the streaming partition and %0d for the reading one; usefulness counts for the partition that issued the prefetch",
                    pf_counts[PREFETCH_PART].useful, pf_counts[PREFETCH_OTHER].useful));
endtask

// ============================================================================
// Fill error of a prefetch with demand reads merged into it
// ============================================================================

// The memory answers the prefetch's fill read with SLVERR after a long
// latency.  Reads of the line sent once the prefetch has allocated merge
// into its MSHR and get SLVERR on every beat, the first of them counts as
// useful for the prefetch's partition, the error log holds FILL_RESP for
// that partition, and the line is not allocated: a read after the error is
// cleared misses and returns the memory's data.
task automatic test_pf_fill_error();
  int npu = role_port(PROFILE_NPU);
  int cpu = role_port(PROFILE_CPU);
  int bulk = role_port(PROFILE_BULK);
  int merged_total = 0;
  prefetch_setup(1);
  set_memories(300, 300, 100, 0);
  check_inject_paths();
  clear_err_state();
  pf_keep_records = 1'b1;
  for (int round = 0; round < 4; round++) begin
    string            where = $sformatf("fill_error round %0d", round);
    line_addr_t       page = fresh_page();
    line_addr_t       target = page + 11;
    mnd_mem_state     memory = get_memory(model.memory_port_of(target));
    mnd_axi_txn       stream[$];
    mnd_axi_txn       reads[$];
    mnd_axi_txn       again;
    prefetch_record_t record;
    bit               found;
    int unsigned      useful_before = model.pf_useful_merges;
    pf_seen.delete();
    clear_err_log();
    memory.read_error[target] = RESP_SLVERR;
    prefetch_stream(npu, PREFETCH_PART, page + 8, 3, 1, 110, 2, stream);
    wait_prefetch(target, 400, record, found);
    require(found && record.outcome == SER_MISS_ALLOC, $sformatf(
            "%s: the prefetch of line %09h %s", where, target,
            found ? $sformatf("was recorded as %s", record.outcome.name()) : "was never recorded"));

    // Round 0 reads from the stream's partition, 1 from another, 2 sends
    // two reads, 3 a read after the failed fill has ended
    if (round == 3) repeat (800) @(posedge clk);
    reads.push_back(make_line_read(addr_of(target), 111, round == 1 ? PREFETCH_OTHER :
                                   PREFETCH_PART));
    if (round == 2) reads.push_back(make_line_read(addr_of(target), 112, PREFETCH_OTHER));
    foreach (reads[i]) send_watched(i == 0 ? cpu : bulk, reads[i]);
    foreach (reads[i]) wait_txn(reads[i]);
    foreach (reads[i]) begin
      mnd_ser_outcome_e expected = round == 3 ? SER_MISS_ALLOC : SER_MISS_MERGE;
      expect_outcome(i == 0 ? cpu : bulk, reads[i], expected, where);
      for (int n = 0; n < reads[i].beats(); n++) begin
        require(reads[i].rresp[n] == RESP_SLVERR, $sformatf(
                "%s: read %0d of line %09h beat %0d RRESP %0d, the fill failed with SLVERR",
                where, i, target, n, reads[i].rresp[n]));
      end
    end
    if (round != 3) merged_total++;
    require(model.pf_useful_merges == useful_before + (round == 3 ? 0 : 1), $sformatf(
            "%s: %0d useful merges counted by the model for this round", where,
            model.pf_useful_merges - useful_before));
    settle();
    check_err_log(where);
    begin
      int unsigned status;
      apb_read(regs("MND_ERRLOG_STATUS"), status);
      require(log_field(status, "KIND") == ERR_FILL_RESP &&
              log_field(status, "PART") == PREFETCH_PART, $sformatf(
              "%s: error log kind %0d partition %0d, expected FILL_RESP of the prefetch's partition %0d",
              where, log_field(status, "KIND"), log_field(status, "PART"), PREFETCH_PART));
    end

    // Nothing was allocated by the failed fill
    memory.read_error.delete(target);
    again = make_line_read(addr_of(target), 113, PREFETCH_PART);
    send_watched(npu, again);
    wait_txn(again);
    expect_outcome(npu, again, SER_MISS_ALLOC, {where, ", read after the failed fill"});
    settle();
  end
  prefetch_check_counters("fill_error");
  require(pf_counts[PREFETCH_PART].useful == merged_total, $sformatf(
          "fill_error: PF_USEFUL %0d for the streaming partition, %0d prefetches had reads merged",
          pf_counts[PREFETCH_PART].useful, merged_total));
endtask

// ============================================================================
// Prefetch counters, round by round
// ============================================================================

// Each round confirms a stream of distance 1, whose one prefetch of line L
// is issued, and then accesses L in one way.  With the block idle after the
// round, every counter of the streaming partition has moved by exactly what
// the round calls for, and USEFUL counts a prefetch once, for the partition
// that issued it, on the first demand read that hits its line or merges into
// its fill, and never after a demand write used the line first.
typedef enum int {
  COUNT_HIT_TWICE,
  COUNT_MERGE_TWICE,
  COUNT_STORE_FIRST,
  COUNT_WRITE_HIT,
  COUNT_PRESENT,
  COUNT_NO_ACCESS
} count_round_e;

task automatic count_round(count_round_e kind);
  string            where = $sformatf("pf_counters %s", kind.name());
  int               npu = role_port(PROFILE_NPU);
  int               cpu = role_port(PROFILE_CPU);
  line_addr_t       page = fresh_page();
  line_addr_t       target = page + 30;
  mnd_axi_txn       stream[$];
  mnd_axi_txn       first;
  prefetch_record_t record;
  bit               found;
  pf_counts_t       counts_before;
  pf_counts_t       counts_after;
  int unsigned      useful = 0;
  prefetch_wait_idle();
  prefetch_read_counts(PREFETCH_PART, counts_before);
  pf_seen.delete();

  if (kind == COUNT_PRESENT) begin
    first = make_line_read(addr_of(target), 170, PREFETCH_OTHER);
    send_watched(cpu, first);
    wait_txn(first);
  end
  prefetch_stream(npu, PREFETCH_PART, target - 3, 3, 1, 171, 2, stream);
  wait_prefetch(target, 400, record, found);
  require(found && record.outcome == (kind == COUNT_PRESENT ? SER_OTHER : SER_MISS_ALLOC),
          $sformatf("%s: prefetch of line %09h %s", where, target,
                    found ? $sformatf("recorded as %s", record.outcome.name()) : "never recorded"));

  // Hits come after the fill, merges while it is in flight
  if (kind == COUNT_HIT_TWICE || kind == COUNT_WRITE_HIT) repeat (500) @(posedge clk);
  case (kind)
    COUNT_HIT_TWICE, COUNT_MERGE_TWICE: begin
      mnd_axi_txn reads[2];
      reads[0] = make_line_read(addr_of(target), 172, PREFETCH_OTHER);
      reads[1] = make_line_read(addr_of(target), 173, PREFETCH_PART);
      send_watched(cpu, reads[0]);
      send_watched(cpu, reads[1]);
      wait_txn(reads[0]);
      wait_txn(reads[1]);
      expect_outcome(cpu, reads[0], kind == COUNT_HIT_TWICE ? SER_HIT : SER_MISS_MERGE, where);
      useful = 1;
    end
    COUNT_STORE_FIRST, COUNT_WRITE_HIT: begin
      mnd_axi_txn write = kind == COUNT_STORE_FIRST ?
          make_store(addr_of(target) + 16, 3, 174, PREFETCH_OTHER) :
          make_line_write(addr_of(target), 174, PREFETCH_OTHER);
      mnd_axi_txn read = make_line_read(addr_of(target), 175, PREFETCH_OTHER);
      send_watched(cpu, write);
      wait_record(write, where);
      send_watched(cpu, read);
      wait_txn(read);
      expect_outcome(cpu, write, kind == COUNT_STORE_FIRST ? SER_MISS_MERGE : SER_HIT, where);
    end
    default: ;
  endcase
  prefetch_wait_idle();
  prefetch_read_counts(PREFETCH_PART, counts_after);
  require(counts_after.issued == counts_before.issued + 1 &&
          counts_after.present == counts_before.present + (kind == COUNT_PRESENT) &&
          counts_after.filled == counts_before.filled + (kind != COUNT_PRESENT) &&
          counts_after.dropped == counts_before.dropped && counts_after.useful == counts_before.useful + useful, $sformatf(
          "%s: counters moved by ISSUED %0d PRESENT %0d FILLED %0d DROPPED %0d USEFUL %0d, expected 1 %0d %0d 0 %0d",
          where, counts_after.issued - counts_before.issued, counts_after.present - counts_before.present,
          counts_after.filled - counts_before.filled, counts_after.dropped - counts_before.dropped,
          counts_after.useful - counts_before.useful, kind == COUNT_PRESENT, kind != COUNT_PRESENT, useful));
endtask

task automatic test_pf_counters();
  prefetch_setup(1);
  set_memories(150, 150, 100, 0);
  pf_keep_records = 1'b1;
  for (int k = 0; k <= int'(COUNT_NO_ACCESS); k++) count_round(count_round_e'(k));
  for (int k = 0; k <= int'(COUNT_NO_ACCESS); k++) count_round(count_round_e'(k));
  prefetch_check_counters("pf_counters");
  require(pf_counts[PREFETCH_OTHER].useful == 0 && pf_counts[PREFETCH_OTHER].issued == 0,
          $sformatf("pf_counters: the reading partition shows %0d issued and %0d useful",
                    pf_counts[PREFETCH_OTHER].issued, pf_counts[PREFETCH_OTHER].useful));
endtask

// ============================================================================
// Pacing of a partition's prefetches at one port
// ============================================================================

// Streams of distance 32 run through fresh pages, each page's first lines
// raising the issue limit by the whole distance, at one line every two
// cycles on the NPU port and every three on the CPU port.  No partition may
// have more than PF_ISSUE_LIMIT prefetches issued at one port in any
// PF_WINDOW cycles.
task automatic test_pf_pacing();
  prefetch_setup(32);
  set_memories(20, 40, 100, 0);
  pf_pace_check = 1'b1;
  fork
    begin
      mnd_axi_txn sent[$];
      prefetch_stream(role_port(PROFILE_NPU), PREFETCH_PART, fresh_page(), 256, 1, 180, 2, sent);
    end
    begin
      mnd_axi_txn sent[$];
      prefetch_stream(role_port(PROFILE_CPU), PREFETCH_OTHER, fresh_page() + 255, 256, -1, 181, 3,
                      sent);
    end
  join
  prefetch_check_counters("pf_pacing");
  $display("pf_pacing: at most %0d prefetches of one partition issued at one port in %0d cycles, limit %0d",
           pf_pace_most, PF_WINDOW, PF_ISSUE_LIMIT);
  require(pf_counts[PREFETCH_PART].issued > PF_WINDOW_LIMIT, $sformatf(
          "pf_pacing: only %0d prefetches issued", pf_counts[PREFETCH_PART].issued));
endtask

// ============================================================================
// mnd_test_ecc_refetch.svh : state of a line refilled by a refetch
// ============================================================================

// ============================================================================
// Records of one line
// ============================================================================

typedef struct {
  mnd_ser_t rec;
  int       slice;
  longint   cycle;
} line_record_t;

line_addr_t   record_line;
bit           record_watching = 1'b0;
line_record_t line_records[$];

always @(posedge clk) begin
  if (rst_n && record_watching) begin
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (ser_valid[s] === 1'b1 && ser_rec[s].line == record_line) begin
        line_record_t seen;
        seen.rec   = ser_rec[s];
        seen.slice = s;
        seen.cycle = cycle;
        line_records.push_back(seen);
      end
    end
  end
end

function automatic void watch_records(line_addr_t line);
  record_line     = line;
  record_watching = 1'b1;
  line_records.delete();
endfunction

// Index of the first record of the watched line with the given operation
// from index first on, or -1
function automatic int next_record(mnd_op_e op, int first);
  for (int i = first; i < line_records.size(); i++) begin
    if (line_records[i].rec.op == op) return i;
  end
  return -1;
endfunction

// ============================================================================
// Refetched line
// ============================================================================

// The owner partition is one-way, allocating and stash-enabled with room
// under its cap, so a line that the refill left stashed or protected would
// hold way 0 against the owner's next miss or stash. A reader partition on
// other ways reads the line back at the end.
localparam int REFILL_OWNER = STASH_PART;
localparam int REFILL_READER = READER_PART;

// The hit that finds the error and its fix-up, as the records show them. The
// fix-up follows the hit with the hit's line, port, AXI ID and tag, write
// set for a store, and neither full nor stash set: a read is no write, and a
// store refetch drops the store's stash hint and covers less than the line.
task automatic check_fixup_record(string where, bit store);
  int hit = store ? next_record(OP_WRITE, 0) : next_record(OP_READ, 0);
  int fixup;
  require(hit >= 0, $sformatf("%s: no record of the refetched request", where));
  if (hit < 0) return;
  fixup = next_record(OP_FIXUP, hit + 1);
  require(line_records[hit].rec.outcome == SER_HIT, $sformatf(
          "%s: refetched request serialized as %s", where,
          mnd_ser_outcome_e'(line_records[hit].rec.outcome)));
  require(fixup >= 0, $sformatf("%s: no fix-up record after the hit", where));
  if (fixup < 0) return;
  begin
    mnd_ser_t found = line_records[hit].rec;
    mnd_ser_t seen = line_records[fixup].rec;
    require(seen.outcome == SER_OTHER && seen.port == found.port &&
            seen.axi_id == found.axi_id && seen.tag == found.tag, $sformatf(
            "%s: fix-up outcome %0d port %0d ID %0h tag %0d, the hit has port %0d ID %0h tag %0d",
            where, seen.outcome, seen.port, seen.axi_id, seen.tag, found.port, found.axi_id,
            found.tag));
    require(seen.write == store && !seen.full && !seen.stash, $sformatf(
            "%s: fix-up write %0b full %0b stash %0b, expected write %0b and neither full nor stash",
            where, seen.write, seen.full, seen.stash, store));
    require(line_records[fixup].slice == line_records[hit].slice, $sformatf(
            "%s: fix-up in slice %0d, the hit in slice %0d", where, line_records[fixup].slice,
            line_records[hit].slice));
  end
endtask

// Each round brings a clean line into the owner's only way with a read,
// flips two bits of one of its words and has it refetched: by a read of the
// owner, a read of the reader partition, or a partial store of the owner,
// which with stash_hint carries the stash hint for three readers. The
// refilled line must keep the owner, be clean after a read and dirty after
// the store, and be neither stashed nor protected, so with no reader taken
// the owner's next miss or full-line stash to the set allocates in way 0 and
// evicts it, writing it back only when dirty, and PROT_OVERFLOW stays zero.
task automatic test_ecc_refetch_state(bit stash_hint);
  ecc_setup();
  commit_partition(REFILL_OWNER, 16'h0001, stash_policy(1, 1, 1, 8, 15, regs(
                   "MND_CLASS_CRITICAL")));
  commit_partition(REFILL_READER, 16'hFF00, stash_policy(1, 0, 0, 0, 0, regs(
                   "MND_CLASS_CRITICAL")));
  set_part_en(1'b1);
  clear_err_state();

  for (int round = 0; round < (stash_hint ? 2 : 6); round++) begin
    line_addr_t  lines[$];
    line_addr_t  refetched;
    line_addr_t  newer;
    int          slice = round % NUM_SLICES;
    int          kind = stash_hint ? 2 : round % 3;
    bit          store = kind == 2;
    bit          stash_newer = stash_hint ? round == 1 : round >= 3;
    int          beat = (round / 2) % BEATS;
    int          refetcher = kind == 1 ? REFILL_READER : REFILL_OWNER;
    string       where = $sformatf("refetch_state round %0d (%s, then a %s)", round,
                                   kind == 0 ? "owner read" : kind == 1 ? "reader read" :
                                   stash_hint ? "owner store with a stash hint" : "owner store",
                                   stash_newer ? "stash" : "miss");
    mnd_axi_txn  request;
    mnd_axi_txn  evictor;
    int unsigned memory_reads;
    int unsigned memory_writes;
    int unsigned overflow;
    fresh_set_lines(slice, 21 + 5 * round, 2, lines);
    refetched = lines[0];
    newer     = lines[1];

    // Clean line in way 0
    request_with_outcome(1'b0, refetched, REFILL_OWNER, SER_MISS_ALLOC, {where, " fill"});
    require(model.cached_way(refetched) == 0, $sformatf(
            "%s: line %09h of a one-way partition sits in way %0d", where, refetched,
            model.cached_way(refetched)));

    // Refetch
    inject_double(refetched, 0, beat, (round + 1) % WORDS_PER_BEAT);
    memory_reads  = memory_reads_of(refetched);
    memory_writes = memory_writes_of(refetched);
    watch_records(refetched);
    if (store) begin
      request = make_store(addr_of(refetched) + addr_t'((1 - beat) * BEAT_BYTES + 8), 3, 12,
                           REFILL_OWNER);
      if (stash_hint) request.user = USER_W'({2'd3, 1'b1, 3'(REFILL_OWNER)});
    end else begin
      request = make_line_read(addr_of(refetched), 13, refetcher);
    end
    send(1, request);
    wait_txn(request);
    settle(60);
    record_watching = 1'b0;
    check_fixup_record(where, store);
    require(memory_reads_of(refetched) == memory_reads + 1, $sformatf(
            "%s: %0d memory reads of the line, one refetch expected", where,
            memory_reads_of(refetched) - memory_reads));
    foreach (request.rresp[n]) begin
      require(request.rresp[n] == RESP_OKAY, $sformatf(
              "%s: refetched read beat %0d RRESP %0d", where, n, request.rresp[n]));
    end
    if (store) begin
      require(request.bresp == RESP_OKAY, $sformatf("%s: store BRESP %0d", where, request.bresp));
    end
    check_err_state({where, " after the refetch"});

    // The owner's next line takes way 0
    evictor = stash_newer ? make_stash(addr_of(newer), 1, REFILL_OWNER, 14) :
        make_line_read(addr_of(newer), 14, REFILL_OWNER);
    send_watched(2, evictor);
    wait_txn(evictor);
    settle(60);
    require(record_of(evictor).outcome == SER_MISS_ALLOC && model.way_of(slice, newer) == 0,
            $sformatf("%s: the owner's %s of line %09h serialized as %s in way %0d, so the refilled line held way 0",
                      where, stash_newer ? "stash" : "read", newer,
                      record_of(evictor).outcome.name(), model.way_of(slice, newer)));
    require(memory_writes_of(refetched) == memory_writes + (store ? 1 : 0), $sformatf(
            "%s: %0d write-backs of the refilled line when evicted, %0d expected", where,
            memory_writes_of(refetched) - memory_writes, store ? 1 : 0));
    read_counter(REFILL_OWNER, "MND_CNT_PROT_OVERFLOW", overflow);
    require(overflow == 0, $sformatf("%s: PROT_OVERFLOW of the owner %0d", where, overflow));

    // Reread from memory, data checked by the model
    request_with_outcome(1'b0, refetched, REFILL_READER, SER_MISS_ALLOC, {where, " reread"});
    require(memory_reads_of(refetched) == memory_reads + 2, $sformatf(
            "%s: evicted line %09h was not read from memory again", where, refetched));
    check_err_state(where);
    clear_err_state();
  end
  set_part_en(1'b0);
endtask

// ============================================================================
// mnd_ref_model_ecc.svh : error handling, poison tables, counters and log
// ============================================================================

// Included in the body of mnd_ref_model. The tests tell the model which
// stored bits they flipped, and the model follows the cached copy of each
// line through the serialization records to predict responses, error
// events, the poison tables and the interrupt status.

typedef struct {
  line_addr_t line;
  int         owner;
  bit         dirty;
} cached_line_t;

typedef struct {
  mnd_err_e   kind;
  int         slice;
  int         part;
  line_addr_t line;
  int         set;
  int         way;
  longint     cycle;
} err_event_t;

// Fault in the data of a cached line: the beat that holds the flipped word
typedef struct {
  int beat;
  bit uncorrectable;
  bit found;
} data_fault_t;

typedef struct {
  int way;
  bit uncorrectable;
} tag_fault_t;

// ============================================================================
// State
// ============================================================================

cached_line_t cached            [int unsigned];
data_fault_t  data_faults       [ line_addr_t];
tag_fault_t   tag_faults        [int unsigned] [$];
line_addr_t   poison_tables     [  MAX_SLICES] [$];
bit           data_unknown      [ line_addr_t];
int           refetch_owner     [ line_addr_t];
logic [BEATS-1:0] buffer_error_beats[line_addr_t];
bit           scrub_due         [ line_addr_t];
int unsigned  scrub_records     [ line_addr_t];
err_event_t   err_events        [           $];
int unsigned  err_log_start;
int unsigned  expect_err_corr   [   NUM_PARTS];
int unsigned  expect_err_uncorr [   NUM_PARTS];
bit           expect_irq_uncorr;
bit           expect_irq_lost;
bit           expect_irq_poison_full;

// Fill reads in flight on each memory port by AXI ID, and the partition of
// the last request of each line, which a fill error is logged with
line_addr_t   fill_reads        [MAX_MEM_PORTS][int unsigned];
bit           fill_failed_read  [MAX_MEM_PORTS][int unsigned];
int           fill_part         [ line_addr_t];

// Lines whose fills are followed one by one. The MSHRs that reads open on
// such a line wait for its fill reads in serialization order, and a merged
// read joins the newest MSHR of its line. Each read then expects, on each
// transfer, the response of the beat of its own fill that the transfer uses.
bit            fill_watch       [  line_addr_t];
mnd_model_fill fill_unissued    [  line_addr_t][$];
mnd_model_fill fill_newest      [  line_addr_t];
mnd_model_fill fill_by_id       [MAX_MEM_PORTS][int unsigned];

// Tag and state errors go to the partition of the operation that found
// them, since an uncorrectable entry holds no owner to trust

function void ecc_reset();
  cached.delete();
  data_faults.delete();
  tag_faults.delete();
  foreach (poison_tables[s]) poison_tables[s].delete();
  data_unknown.delete();
  refetch_owner.delete();
  buffer_error_beats.delete();
  scrub_due.delete();
  scrub_records.delete();
  err_events.delete();
  err_log_start = 0;
  foreach (expect_err_corr[p]) expect_err_corr[p] = 0;
  foreach (expect_err_uncorr[p]) expect_err_uncorr[p] = 0;
  expect_irq_uncorr      = 1'b0;
  expect_irq_lost        = 1'b0;
  expect_irq_poison_full = 1'b0;
  foreach (fill_reads[m]) begin
    fill_reads[m].delete();
    fill_failed_read[m].delete();
  end
  fill_part.delete();
  fill_watch.delete();
  fill_unissued.delete();
  fill_newest.delete();
  foreach (fill_by_id[m]) fill_by_id[m].delete();
endfunction

// ============================================================================
// Cached copies
// ============================================================================

function int unsigned cache_key(int slice, int set, int way);
  return (slice * MAX_SETS + set) * MAX_WAYS + way;
endfunction

// Key of the way that holds the line in its slice, or -1
function longint find_cached(int slice, line_addr_t line);
  for (int way = 0; way < MAX_WAYS; way++) begin
    int unsigned key = cache_key(slice, set_of(line), way);
    if (cached.exists(key) && cached[key].line == line) return key;
  end
  return -1;
endfunction

function int cached_way(line_addr_t line);
  longint key = find_cached(slice_of(line), line);
  return key < 0 ? -1 : int'(key % MAX_WAYS);
endfunction

function bit cached_dirty(line_addr_t line);
  longint key = find_cached(slice_of(line), line);
  return key >= 0 && cached[int'(key)].dirty;
endfunction

// The cache's copy of a dirty line is gone, so the line is what memory holds
function void lose_line(line_addr_t line);
  mem[line] = get_memory(memory_port_of(line)).peek(line);
endfunction

// ============================================================================
// Events
// ============================================================================

function void log_event(mnd_err_e kind, int slice, int part, line_addr_t line, int set, int way,
                        longint cycle);
  err_event_t event_record;
  event_record.kind  = kind;
  event_record.slice = slice;
  event_record.part  = part;
  event_record.line  = line;
  event_record.set   = set;
  event_record.way   = way;
  event_record.cycle = cycle;
  err_events.push_back(event_record);
  if (part < 0 || part >= NUM_PARTS) begin
    tb_error($sformatf("model: %s event of line %09h has no known partition", kind.name(), line));
    return;
  end
  case (kind)
    ERR_DATA_CORR, ERR_TAG_CORR: expect_err_corr[part]++;
    ERR_DATA_UNCORR_CLEAN: expect_err_uncorr[part]++;
    ERR_DATA_UNCORR_DIRTY, ERR_TAG_UNCORR: begin
      expect_err_uncorr[part]++;
      expect_irq_uncorr = 1'b1;
    end
    ERR_POISON_ENTER: expect_irq_uncorr = 1'b1;
    ERR_POISON_FULL: expect_irq_poison_full = 1'b1;
    ERR_WB_RESP, ERR_MERGE_LOST: expect_irq_lost = 1'b1;
    default: ;
  endcase
endfunction

function int unsigned events_since_clear();
  return err_events.size() - err_log_start;
endfunction

// Events the error log may hold: the first since the last clear, of several
// in that cycle those of the lowest slice, any of them (section 8.2)
function void expected_log_events(ref err_event_t candidates[$]);
  err_event_t first;
  candidates.delete();
  if (events_since_clear() == 0) return;
  first = err_events[err_log_start];
  for (int i = err_log_start + 1; i < err_events.size(); i++) begin
    if (err_events[i].cycle == first.cycle && err_events[i].slice < first.slice) begin
      first = err_events[i];
    end
  end
  for (int i = err_log_start; i < err_events.size(); i++) begin
    if (err_events[i].cycle == first.cycle && err_events[i].slice == first.slice) begin
      candidates.push_back(err_events[i]);
    end
  end
endfunction

function void clear_err_log();
  err_log_start = err_events.size();
endfunction

function void clear_err_counters();
  foreach (expect_err_corr[p]) expect_err_corr[p] = 0;
  foreach (expect_err_uncorr[p]) expect_err_uncorr[p] = 0;
endfunction

function bit poison_table_full();
  for (int s = 0; s < num_slices; s++) if (poison_tables[s].size() >= POISON_ENTRIES) return 1'b1;
  return 1'b0;
endfunction

// IRQ_STATUS bits cleared by software, in register order (ERR_UNCORR,
// LOST_DATA, POISON_FULL); a full poison table sets its bit again
function void clear_irq_expect(bit [2:0] cleared = 3'b111);
  if (cleared[0]) expect_irq_uncorr = 1'b0;
  if (cleared[1]) expect_irq_lost = 1'b0;
  if (cleared[2]) expect_irq_poison_full = poison_table_full();
endfunction

function bit is_poisoned(int slice, line_addr_t line);
  for (int i = 0; i < poison_tables[slice].size(); i++) begin
    if (poison_tables[slice][i] == line) return 1'b1;
  end
  return 1'b0;
endfunction

// A remap is refused while any table holds a line of its old or new range
function bit poisoned_in_range(mnd_region_t entry);
  if (!entry.enable) return 1'b0;
  for (int s = 0; s < num_slices; s++) begin
    foreach (poison_tables[s][i]) begin
      if (poison_tables[s][i] >> 6 >= entry.base && poison_tables[s][i] >> 6 <= entry.limit) begin
        return 1'b1;
      end
    end
  end
  return 1'b0;
endfunction

// ============================================================================
// Faults the tests inject
// ============================================================================

function void inject_data_fault(line_addr_t line, int beat, bit uncorrectable);
  data_fault_t fault;
  if (find_cached(slice_of(line), line) < 0) begin
    tb_error($sformatf("model: data fault injected into line %09h, which is not cached", line));
    return;
  end
  if (data_faults.exists(line) && data_faults[line].beat != beat) begin
    tb_error($sformatf("model: line %09h already holds a fault in beat %0d", line,
                       data_faults[line].beat));
  end
  fault.beat          = beat;
  fault.uncorrectable = uncorrectable ||
      (data_faults.exists(line) && data_faults[line].uncorrectable);
  fault.found         = 1'b0;
  data_faults[line]   = fault;
  // A clean line with an uncorrectable word is invalidated and refetched,
  // which no allocation record shows
  if (uncorrectable && !cached_dirty(line)) lines.forget_line(slice_of(line), line);
endfunction

function void inject_tag_fault(int slice, int set, int way, bit uncorrectable);
  tag_fault_t fault;
  fault.way           = way;
  fault.uncorrectable = uncorrectable;
  tag_faults[slice*MAX_SETS+set].push_back(fault);
  if (uncorrectable) lines.forget_way(slice, set, way);
endfunction

// A dirty victim already out of the array picks up a fault in the victim
// buffer; it is found when the buffer is read for the write-back
function void inject_victim_fault(int slice, int set, int way, line_addr_t line, int owner,
                                  bit uncorrectable, longint cycle);
  if (!uncorrectable) begin
    log_event(ERR_DATA_CORR, slice, owner, line, set, way, cycle);
    return;
  end
  log_event(ERR_DATA_UNCORR_DIRTY, slice, owner, line, set, way, cycle);
  if (poison_tables[slice].size() < POISON_ENTRIES) begin
    poison_tables[slice].push_back(line);
    log_event(ERR_POISON_ENTER, slice, owner, line, set, way, cycle);
    if (poison_tables[slice].size() == POISON_ENTRIES) expect_irq_poison_full = 1'b1;
  end else begin
    log_event(ERR_POISON_FULL, slice, owner, line, set, way, cycle);
  end
  data_unknown[line] = 1'b1;
endfunction

// An MSHR line buffer holds an uncorrectable word of the line: reads
// serialized from now on take the damaged beats from the buffer
function void expect_buffer_error(line_addr_t line, logic [BEATS-1:0] beats);
  buffer_error_beats[line] = beats;
endfunction

function void clear_buffer_error(line_addr_t line);
  buffer_error_beats.delete(line);
endfunction

// A fill that its buffer spoiled leaves the line uncached
function void fill_dropped(line_addr_t line);
  longint key = find_cached(slice_of(line), line);
  if (key >= 0) cached.delete(int'(key));
  lines.forget_line(slice_of(line), line);
endfunction

// A read miss of a line in the poison table, serialized before or after the
// write-back that poisoned it, gets SLVERR from its fill, and the fill
// allocates nothing
function void poisoned_fill(int slice, line_addr_t line);
  longint        key = find_cached(slice, line);
  mnd_line_state state = lines.find(slice, line);
  if (key >= 0) cached.delete(int'(key));
  if (state != null) state.fill_error = 1'b1;
endfunction

// The row of a spoiled merge went to memory as read: the line is poisoned,
// or reported as not recorded when the slice's table is full
function void buffer_row_poisoned(int slice, int owner, line_addr_t line, int set, int way,
                                  longint cycle);
  log_event(ERR_DATA_UNCORR_DIRTY, slice, owner, line, set, way, cycle);
  data_unknown[line] = 1'b1;
  if (is_poisoned(slice, line)) return;
  if (poison_tables[slice].size() < POISON_ENTRIES) begin
    poison_tables[slice].push_back(line);
    log_event(ERR_POISON_ENTER, slice, owner, line, set, way, cycle);
    if (poison_tables[slice].size() == POISON_ENTRIES) expect_irq_poison_full = 1'b1;
  end else begin
    log_event(ERR_POISON_FULL, slice, owner, line, set, way, cycle);
  end
endfunction

// ============================================================================
// Fill reads at the memory ports
// ============================================================================

// Every memory read is a fill read. One answered SLVERR or DECERR on any
// beat is one FILL_RESP event of the slice in its ID, in the cycle of its
// first failed beat.
function void memory_read(int port, int unsigned id, line_addr_t line);
  fill_reads[port][id]       = line;
  fill_failed_read[port][id] = 1'b0;
  if (!fill_watch.exists(line)) return;
  if (!fill_unissued.exists(line) || fill_unissued[line].size() == 0) begin
    tb_error($sformatf("model: memory port %0d fill read of line %09h under ID %0h, no read opened an MSHR for it",
                       port, line, id));
    return;
  end
  fill_by_id[port][id] = fill_unissued[line].pop_front();
endfunction

function void watch_fills(line_addr_t line);
  fill_watch[line] = 1'b1;
endfunction

function void memory_read_beat(int port, int unsigned id, mnd_resp_e resp, longint cycle);
  line_addr_t line;
  int         slice = int'(id >> MEM_ID_W);
  if (!fill_reads[port].exists(id)) begin
    tb_error($sformatf("model: memory port %0d R beat of ID %0h, no fill read outstanding", port,
                       id));
    return;
  end
  line = fill_reads[port][id];
  if (fill_by_id[port].exists(id)) begin
    mnd_model_fill fill = fill_by_id[port][id];
    if (fill.beats_seen < BEATS) fill.resp[fill.beats_seen] = resp;
    fill.beats_seen++;
    if (fill.beats_seen == BEATS) begin
      fill.last_cycle = cycle;
      fill_by_id[port].delete(id);
    end
  end
  if (resp == RESP_OKAY || fill_failed_read[port][id]) return;
  fill_failed_read[port][id] = 1'b1;
  log_event(ERR_FILL_RESP, slice, fill_part.exists(line) ? fill_part[line] : 0, line,
            set_of(line), -1, cycle);
endfunction

// A read of a watched line that opens an MSHR waits for the next fill read
// of the line, and a merged read joins the newest MSHR of the line
function void bind_fill(int slice, mnd_ser_t rec, mnd_model_visit visit, longint cycle);
  if (!fill_watch.exists(rec.line)) return;
  if (visit.outcome inside {SER_BYPASS, SER_MISS_ALLOC}) begin
    visit.fill = new(rec.line, cycle);
    fill_unissued[rec.line].push_back(visit.fill);
    fill_newest[rec.line] = visit.fill;
  end else if (visit.outcome == SER_MISS_MERGE) begin
    if (!fill_newest.exists(rec.line)) begin
      tb_error($sformatf("model: read of line %09h merged in slice %0d at cycle %0d, no MSHR of the line was opened",
                         rec.line, slice, cycle));
      return;
    end
    visit.fill = fill_newest[rec.line];
  end
endfunction

// Response of the fill beat that a transfer uses, which must have reached
// the memory port before the transfer
function mnd_resp_e fill_beat_resp(mnd_model_visit visit, int half, mnd_model_txn txn, int n,
                                   longint cycle);
  if (visit.fill.beats_seen <= half) begin
    tb_error($sformatf("model: %s beat %0d returned at cycle %0d before beat %0d of its fill (MSHR of line %09h opened at cycle %0d) was taken at the memory port",
                       txn.describe(), n, cycle, half, visit.line, visit.fill.open_cycle));
    return RESP_OKAY;
  end
  return visit.fill.resp[half];
endfunction

// ============================================================================
// Serialization
// ============================================================================

// Every lookup of a set checks all its tag and state entries
function void find_tag_faults(int slice, int set, int requester, longint cycle);
  int unsigned set_key = slice * MAX_SETS + set;
  tag_fault_t  faults[$];
  if (!tag_faults.exists(set_key)) return;
  faults = tag_faults[set_key];
  tag_faults.delete(set_key);
  foreach (faults[i]) begin
    int unsigned key = cache_key(slice, set, faults[i].way);
    line_addr_t line = cached.exists(key) ? cached[key].line : '0;
    if (!faults[i].uncorrectable) begin
      log_event(ERR_TAG_CORR, slice, requester, line, set, faults[i].way, cycle);
    end else begin
      log_event(ERR_TAG_UNCORR, slice, requester, line, set, faults[i].way, cycle);
      if (cached.exists(key)) begin
        if (cached[key].dirty) lose_line(line);
        data_faults.delete(line);
        cached.delete(key);
      end
    end
  end
endfunction

// A line leaves the array: dirty data is read out for its write-back
function void evict(int slice, int set, int way, line_addr_t incoming, longint cycle);
  int unsigned  key = cache_key(slice, set, way);
  cached_line_t victim;
  if (!cached.exists(key)) return;
  victim = cached[key];
  cached.delete(key);
  if (victim.line == incoming) return;
  if (victim.dirty && data_faults.exists(victim.line)) begin
    if (data_faults[victim.line].uncorrectable) begin
      // DATA_UNCORR_DIRTY, counted in ERR_UNCORR, ahead of the poison event
      log_event(ERR_DATA_UNCORR_DIRTY, slice, victim.owner, victim.line, set, way, cycle);
      if (poison_tables[slice].size() < POISON_ENTRIES) begin
        poison_tables[slice].push_back(victim.line);
        log_event(ERR_POISON_ENTER, slice, victim.owner, victim.line, set, way, cycle);
        if (poison_tables[slice].size() == POISON_ENTRIES) expect_irq_poison_full = 1'b1;
      end else begin
        log_event(ERR_POISON_FULL, slice, victim.owner, victim.line, set, way, cycle);
      end
      data_unknown[victim.line] = 1'b1;
    end else begin
      log_event(ERR_DATA_CORR, slice, victim.owner, victim.line, set, way, cycle);
    end
  end
  if (victim.dirty && get_memory(memory_port_of(victim.line)).write_error.exists(victim.line)) begin
    log_event(ERR_WB_RESP, slice, victim.owner, victim.line, set, way, cycle);
    lose_line(victim.line);
  end
  data_faults.delete(victim.line);
endfunction

// Coverage of one beat by a write: 0 none, 1 part, 2 whole
function int beat_coverage(line_be_t enables, int beat);
  logic [BEAT_BYTES-1:0] lanes = enables[beat*BEAT_BYTES+:BEAT_BYTES];
  if (lanes == '0) return 0;
  if (&lanes) return 2;
  return 1;
endfunction

// A hit that meets a data fault of its line
function void hit_data_fault(int slice, int key, mnd_ser_t rec, mnd_model_visit visit,
                             longint cycle);
  data_fault_t fault = data_faults[rec.line];
  cached_line_t copy = cached[key];
  int set = set_of(rec.line);
  int way = key % MAX_WAYS;
  int coverage = rec.write ? beat_coverage(visit.wbe, fault.beat) : 1;
  // A partial store to a clean line reads every beat it does not write whole,
  // so it finds an uncorrectable word in a beat it does not touch
  if (coverage == 0 && rec.write && !rec.full && !copy.dirty && fault.uncorrectable) coverage = 1;
  if (coverage == 0) return;
  if (coverage == 2) begin
    data_faults.delete(rec.line);
    return;
  end
  if (!fault.uncorrectable) begin
    log_event(ERR_DATA_CORR, slice, copy.owner, rec.line, set, way, cycle);
    data_faults[rec.line].found = 1'b1;
    if (rec.write) data_faults.delete(rec.line);
    else scrub_due[rec.line] = 1'b1;
  end else if (copy.dirty) begin
    log_event(ERR_DATA_UNCORR_DIRTY, slice, copy.owner, rec.line, set, way, cycle);
    if (!rec.write) visit.ecc_resp = RESP_SLVERR;
  end else begin
    // A clean line is invalidated and the request refetches it
    log_event(ERR_DATA_UNCORR_CLEAN, slice, copy.owner, rec.line, set, way, cycle);
    data_faults.delete(rec.line);
    refetch_owner[rec.line] = copy.owner;
    cached.delete(key);
  end
endfunction

// Called for each read and write record ahead of the model's own handling
function void ecc_request(int slice, mnd_ser_t rec, mnd_model_visit visit, longint cycle);
  int set = set_of(rec.line);
  bit poisoned;
  longint key;
  mnd_mem_state memory = get_memory(memory_port_of(rec.line));

  find_tag_faults(slice, set, int'(rec.part), cycle);
  poisoned = is_poisoned(slice, rec.line);
  fill_part[rec.line] = int'(rec.part);

  if (!rec.write) begin
    if (poisoned) visit.ecc_resp = RESP_SLVERR;
    else if (rec.outcome == SER_POISONED) begin
      tb_error($sformatf(
               "model: read of line %09h serialized as poisoned in slice %0d at cycle %0d, which the model has not poisoned",
               rec.line,
               slice,
               cycle
               ));
    end
    visit.data_unknown = data_unknown.exists(rec.line);
    if (buffer_error_beats.exists(rec.line)) visit.error_beats = buffer_error_beats[rec.line];
  end else if (rec.full) begin
    for (int i = 0; i < poison_tables[slice].size(); i++) begin
      if (poison_tables[slice][i] == rec.line) begin
        poison_tables[slice].delete(i);
        break;
      end
    end
    data_unknown.delete(rec.line);
  end

  key = find_cached(slice, rec.line);
  case (rec.outcome)
    SER_HIT: begin
      if (key < 0) begin
        // Brought back by a refetch that no request record shows
        cached_line_t copy;
        // The refilled line keeps the owner it had before the error
        copy.line  = rec.line;
        copy.owner = refetch_owner.exists(rec.line) ? refetch_owner[rec.line] : int'(rec.part);
        copy.dirty = 1'b0;
        refetch_owner.delete(rec.line);
        key = cache_key(slice, set, int'(rec.way));
        evict(slice, set, int'(rec.way), rec.line, cycle);
        cached[int'(key)] = copy;
      end
      if (data_faults.exists(rec.line)) hit_data_fault(slice, int'(key), rec, visit, cycle);
      if (rec.write && cached.exists(int'(key))) cached[int'(key)].dirty = 1'b1;
    end
    SER_MISS_ALLOC: begin
      cached_line_t copy;
      evict(slice, set, int'(rec.way), rec.line, cycle);
      copy.line  = rec.line;
      copy.owner = int'(rec.part);
      copy.dirty = rec.write;
      cached[cache_key(slice, set, int'(rec.way))] = copy;
      data_faults.delete(rec.line);
      refetch_owner.delete(rec.line);
    end
    SER_MISS_MERGE: begin
      if (rec.write && key >= 0) cached[int'(key)].dirty = 1'b1;
    end
    SER_BYPASS: begin
      if (rec.write && memory.write_error.exists(rec.line)) begin
        log_event(ERR_WB_RESP, slice, int'(rec.part), rec.line, set, -1, cycle);
        visit.write_lost = 1'b1;
      end
    end
    default: ;
  endcase
endfunction

// Injected operations: a scrub with outcome SER_HIT writes the corrected row
// back, one with SER_OTHER found the line gone, busy or rewritten and did
// nothing, so a later read finds the error again
// A clean visit writes a dirty line back as it reads it, so an
// uncorrectable word poisons the line as an eviction does
function void maint_write_back(int slice, mnd_ser_t rec, longint cycle);
  longint key = find_cached(slice, rec.line);
  int     set = set_of(rec.line);
  int     owner;
  if (key < 0 || !cached[int'(key)].dirty || !data_faults.exists(rec.line)) return;
  if (!data_faults[rec.line].uncorrectable || is_poisoned(slice, rec.line)) return;
  owner = cached[int'(key)].owner;
  log_event(ERR_DATA_UNCORR_DIRTY, slice, owner, rec.line, set, int'(rec.way), cycle);
  if (poison_tables[slice].size() < POISON_ENTRIES) begin
    poison_tables[slice].push_back(rec.line);
    log_event(ERR_POISON_ENTER, slice, owner, rec.line, set, int'(rec.way), cycle);
    if (poison_tables[slice].size() == POISON_ENTRIES) expect_irq_poison_full = 1'b1;
  end else begin
    log_event(ERR_POISON_FULL, slice, owner, rec.line, set, int'(rec.way), cycle);
  end
  data_unknown[rec.line] = 1'b1;
endfunction

function void ecc_other_record(int slice, mnd_ser_t rec, longint cycle);
  if (rec.op == OP_MAINT && rec.write) maint_write_back(slice, rec, cycle);
  if (rec.op == OP_SCRUB || rec.op == OP_FIXUP) begin
    find_tag_faults(slice, set_of(rec.line), int'(rec.part), cycle);
  end
  if (rec.op == OP_SCRUB) begin
    scrub_due.delete(rec.line);
    scrub_records[rec.line] = scrub_records.exists(rec.line) ? scrub_records[rec.line] + 1 : 1;
  end
  if (rec.op == OP_SCRUB && rec.outcome == SER_HIT && data_faults.exists(rec.line) &&
      !data_faults[rec.line].uncorrectable && data_faults[rec.line].found) begin
    data_faults.delete(rec.line);
  end
endfunction

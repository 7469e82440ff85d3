// ============================================================================
// mnd_ref_model_prefetch.svh : prefetch records, usefulness and counters
// ============================================================================

// Included in the body of mnd_ref_model. A prefetch changes no data, so the
// data checks stay on the demand reads. The records of the prefetches are
// checked here for their fields, their slice, their port's streams and, when
// they allocate, for the victim rules of a read miss. The model follows each
// line a prefetch filled until a demand request uses it, to bound PF_USEFUL.

typedef enum int {
  PF_PENDING_MARKED,
  PF_PENDING_USED,
  PF_FILLED_MARKED,
  PF_UNSURE
} pf_line_e;

typedef struct {
  line_addr_t line;
  int         slice;
  int         set;
  int         way;
  int         part;
  pf_line_e   state;
  longint     cycle;
} pf_line_t;

// Demand read lines of one port and partition within one 4 KiB page
typedef struct {
  int lowest;
  int highest;
} pf_page_t;

// ============================================================================
// State
// ============================================================================

// Lines a prefetch allocated, by slice and line, and the way each sits in
pf_line_t    pf_lines          [  longint];
longint      pf_way_line       [int unsigned];

// Pages each port read in, by port, partition and page
pf_page_t    pf_pages          [  longint];

// Prefetch records per partition since the counters were last cleared, and
// the usefulness the model is sure of and the part it cannot decide
int unsigned pf_filled         [NUM_PARTS];
int unsigned pf_other          [NUM_PARTS];
int unsigned pf_useful_sure    [NUM_PARTS];
int unsigned pf_useful_unsure  [NUM_PARTS];

// Totals since the start of the test, for the tests' own checks
int unsigned pf_records;
int unsigned pf_fills_total;
int unsigned pf_useful_hits;
int unsigned pf_useful_merges;
int unsigned pf_demand_merges;
int unsigned pf_demand_hits;
int unsigned pf_fill_errors;
int unsigned pf_slice_records  [MAX_SLICES][2];

// Regions of the table in force when a STATUS read last found no remap
// running, which a prefetch issued before a remap's hold still uses
mnd_region_t pf_settled_regions[NUM_REGIONS];

function void pf_reset();
  pf_lines.delete();
  pf_way_line.delete();
  pf_pages.delete();
  pf_clear_counts();
  foreach (pf_settled_regions[r]) pf_settled_regions[r] = '0;
endfunction

function void pf_clear_counts();
  foreach (pf_filled[p]) begin
    pf_filled[p]        = 0;
    pf_other[p]         = 0;
    pf_useful_sure[p]   = 0;
    pf_useful_unsure[p] = 0;
  end
endfunction

function longint pf_key(int slice, line_addr_t line);
  return (longint'(slice) << LINE_ADDR_W) | longint'(line);
endfunction

function longint pf_page_key(int port, int part, line_addr_t line);
  return (longint'(port) << 40) | (longint'(part) << 36) |
      longint'(line >> (12 - LINE_OFFSET_W));
endfunction

function int pf_page_offset(line_addr_t line);
  return int'(line % (1 << (12 - LINE_OFFSET_W)));
endfunction

function void pf_forget(longint key);
  pf_line_t entry;
  int unsigned way;
  if (!pf_lines.exists(key)) return;
  entry = pf_lines[key];
  way = lines.way_key(entry.slice, entry.set, entry.way);
  if (pf_way_line.exists(way) && pf_way_line[way] == key) pf_way_line.delete(way);
  pf_lines.delete(key);
endfunction

// An allocation into a way ends the tracking of the line it held
function void pf_way_taken(int slice, line_addr_t line, int way);
  int unsigned key = lines.way_key(slice, set_of(line), way);
  if (pf_way_line.exists(key) && pf_way_line[key] != pf_key(slice, line)) begin
    pf_forget(pf_way_line[key]);
  end
endfunction

// ============================================================================
// Demand reads train the streams of their port
// ============================================================================

// A port whose QoS map the model was not told files its pages under
// NUM_PARTS, which stands for any partition
function void pf_demand_accept(mnd_model_txn txn);
  int index = int'({txn.user[PART_ID_W-1:0], txn.qos});
  int part = qos_map[txn.port][index];
  if (txn.write) return;
  if (part < 0) part = NUM_PARTS;
  foreach (txn.visits[v]) begin
    longint key = pf_page_key(txn.port, part, txn.visits[v].line);
    int offset = pf_page_offset(txn.visits[v].line);
    if (!pf_pages.exists(key)) begin
      pf_pages[key].lowest  = offset;
      pf_pages[key].highest = offset;
    end else begin
      if (offset < pf_pages[key].lowest) pf_pages[key].lowest = offset;
      if (offset > pf_pages[key].highest) pf_pages[key].highest = offset;
    end
  end
endfunction

// ============================================================================
// Prefetch records
// ============================================================================

function void prefetch_record(int slice, mnd_ser_t rec, longint cycle);
  int             part = int'(rec.part);
  int             port = int'(rec.port);
  int             set = set_of(rec.line);
  longint         key = pf_key(slice, rec.line);
  longint         page = pf_page_key(port, part, rec.line);
  longint         any_page = pf_page_key(port, NUM_PARTS, rec.line);
  int             offset = pf_page_offset(rec.line);
  pf_stamp_view_t stamp = lines.pf_stamp_of(part, cycle);
  string          what = $sformatf("prefetch of line %09h by port %0d partition %0d in slice %0d",
                                   rec.line, port, part, slice);
  pf_records++;
  pf_slice_records[slice][rec.outcome == SER_MISS_ALLOC]++;

  // Fields of a prefetch record
  if (rec.outcome != SER_MISS_ALLOC && rec.outcome != SER_OTHER) begin
    tb_error($sformatf("model: %s recorded at cycle %0d with outcome %0d", what, cycle,
                       rec.outcome));
  end
  if (rec.write || rec.full || rec.stash || rec.axi_id != 0 || rec.tag != 0 ||
      rec.sweep_parts != 0) begin
    tb_error($sformatf(
             "model: %s recorded at cycle %0d with write %0b full %0b stash %0b ID %0h tag %0d sweep %02h",
             what, cycle, rec.write, rec.full, rec.stash, rec.axi_id, rec.tag, rec.sweep_parts));
  end
  if (port >= num_ports) begin
    tb_error($sformatf("model: %s recorded at cycle %0d, the port does not exist", what, cycle));
    return;
  end

  // The slice of the table in force, or of the one before a remap still
  // running when the prefetch was issued
  if (slice != slice_of(rec.line) && slice != table_slice(pf_settled_regions, rec.line)) begin
    tb_error($sformatf("model: %s at cycle %0d, the line belongs to slice %0d", what, cycle,
                       slice_of(rec.line)));
  end

  // Only a stream of the port's own demand reads in the partition, within
  // the page of one of them and at most 32 lines beyond it
  if (!pf_pages.exists(page) && pf_pages.exists(any_page)) page = any_page;
  if (!pf_pages.exists(page)) begin
    tb_error($sformatf(
             "model: %s at cycle %0d, the port read no line of that page in that partition",
             what, cycle));
  end else if (offset + int'(PF_MAX_DIST) < pf_pages[page].lowest ||
               offset > pf_pages[page].highest + int'(PF_MAX_DIST)) begin
    tb_error($sformatf(
             "model: %s at cycle %0d, more than %0d lines from the port's reads %0d to %0d of the page",
             what, cycle, PF_MAX_DIST, pf_pages[page].lowest, pf_pages[page].highest));
  end
  if (stamp.known && !stamp.enable_any) begin
    tb_error($sformatf(
             "model: %s at cycle %0d, the partition's prefetcher was off since cycle %0d", what,
             cycle, stamp.since));
  end

  // Every lookup checks the set's tag and state rows
  find_tag_faults(slice, set, part, cycle);
  if (rec.outcome != SER_MISS_ALLOC) begin
    pf_other[part]++;
    return;
  end

  // A poisoned line is dropped, never fetched
  if (is_poisoned(slice, rec.line)) begin
    tb_error($sformatf("model: %s allocated at cycle %0d, the line is in the poison table", what,
                       cycle));
  end

  pf_filled[part]++;
  pf_fills_total++;
  maint.before_request(slice, rec, cycle);
  pf_ecc_allocate(slice, rec, cycle);
  lines.prefetch_allocate(slice, rec, cycle, what);
  pf_way_taken(slice, rec.line, int'(rec.way));
  pf_forget(key);
  pf_lines[key].line  = rec.line;
  pf_lines[key].slice = slice;
  pf_lines[key].set   = set;
  pf_lines[key].way   = int'(rec.way);
  pf_lines[key].part  = part;
  pf_lines[key].state = PF_PENDING_MARKED;
  pf_lines[key].cycle = cycle;
  pf_way_line[lines.way_key(slice, set, int'(rec.way))] = key;
endfunction

// The cached copy follows the allocation as for a read miss, and a fill
// error is logged with the prefetch's partition
function void pf_ecc_allocate(int slice, mnd_ser_t rec, longint cycle);
  cached_line_t copy;
  int           set = set_of(rec.line);
  evict(slice, set, int'(rec.way), rec.line, cycle);
  copy.line  = rec.line;
  copy.owner = int'(rec.part);
  copy.dirty = 1'b0;
  cached[cache_key(slice, set, int'(rec.way))] = copy;
  data_faults.delete(rec.line);
  refetch_owner.delete(rec.line);
  fill_part[rec.line] = int'(rec.part);
endfunction

// ============================================================================
// Demand requests, fix-ups and walks against the prefetched lines
// ============================================================================

// A demand read that merges first into a prefetch's MSHR, or hits the line
// its fill left marked, makes the prefetch useful once.  A demand write
// there uses the line without counting.
function void pf_demand(int slice, mnd_ser_t rec, longint cycle);
  longint           key = pf_key(slice, rec.line);
  mnd_ser_outcome_e outcome = mnd_ser_outcome_e'(rec.outcome);
  pf_line_t         entry;
  if (outcome == SER_MISS_ALLOC) pf_way_taken(slice, rec.line, int'(rec.way));
  if (!pf_lines.exists(key)) return;
  entry = pf_lines[key];

  // The fill error is logged for the partition that allocated the MSHR
  if (entry.state == PF_PENDING_MARKED || entry.state == PF_PENDING_USED) begin
    fill_part[rec.line] = entry.part;
  end

  if ((outcome == SER_MISS_MERGE || outcome == SER_HIT) && entry.state != PF_UNSURE &&
      int'(rec.way) != entry.way) begin
    tb_error($sformatf(
             "model: %s of line %09h in slice %0d at cycle %0d recorded as %s in way %0d, the prefetch at cycle %0d allocated way %0d",
             rec.write ? "write" : "read", rec.line, slice, cycle, outcome.name(), rec.way,
             entry.cycle, entry.way));
  end

  case (outcome)
    SER_MISS_MERGE: begin
      pf_demand_merges++;
      if (entry.state == PF_PENDING_MARKED) begin
        if (!rec.write) begin
          pf_useful_sure[entry.part]++;
          pf_useful_merges++;
        end
        pf_lines[key].state = PF_PENDING_USED;
      end else if (entry.state != PF_PENDING_USED) begin
        if (!rec.write) pf_useful_unsure[entry.part]++;
        pf_forget(key);
      end
    end
    SER_HIT: begin
      pf_demand_hits++;
      if (!rec.write && entry.state == PF_FILLED_MARKED) begin
        pf_useful_sure[entry.part]++;
        pf_useful_hits++;
      end else if (!rec.write && entry.state != PF_PENDING_USED) begin
        pf_useful_unsure[entry.part]++;
      end
      pf_forget(key);
    end
    default: pf_forget(key);
  endcase
endfunction

// The fill fix-up ends the MSHR: an unused prefetch leaves its line marked,
// a failed fill leaves no line.  Any other fix-up of a marked line may have
// removed it.
function void pf_fixup(int slice, mnd_ser_t rec);
  longint key = pf_key(slice, rec.line);
  if (!pf_lines.exists(key)) return;
  case (pf_lines[key].state)
    PF_PENDING_MARKED, PF_PENDING_USED: begin
      if (lines.fill_failed(rec.line) || is_poisoned(slice, rec.line)) begin
        pf_fill_errors++;
        pf_forget(key);
      end else if (pf_lines[key].state == PF_PENDING_MARKED) begin
        pf_lines[key].state = PF_FILLED_MARKED;
      end else begin
        pf_forget(key);
      end
    end
    default: pf_lines[key].state = PF_UNSURE;
  endcase
endfunction

// A walk may invalidate any filled line of the set it visits
function void pf_walk(int slice, line_addr_t set_line);
  int set = set_of(set_line);
  foreach (pf_lines[key]) begin
    if (pf_lines[key].slice == slice && pf_lines[key].set == set &&
        pf_lines[key].state == PF_FILLED_MARKED) begin
      pf_lines[key].state = PF_UNSURE;
    end
  end
endfunction

// ============================================================================
// Queries
// ============================================================================

function void pf_status_read(longint setup_cycle, bit gen, bit drain_busy, bit remap_busy);
  lines.status_read(setup_cycle, gen, drain_busy);
  if (!remap_busy) pf_settled_regions = regions;
endfunction

function int unsigned pf_filled_total();
  int unsigned total = 0;
  foreach (pf_filled[p]) total += pf_filled[p];
  return total;
endfunction

function void pf_report();
  $display(
      "model: %0d prefetch records, %0d fills, %0d fill errors, %0d demand merges and %0d demand hits on prefetched lines, useful %0d by hit and %0d by merge",
      pf_records, pf_fills_total, pf_fill_errors, pf_demand_merges, pf_demand_hits,
      pf_useful_hits, pf_useful_merges);
endfunction

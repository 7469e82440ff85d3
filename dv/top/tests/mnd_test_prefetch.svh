// ============================================================================
// mnd_test_prefetch.svh : prefetch checks, setup and directed tests
// ============================================================================

// ============================================================================
// Partitions
// ============================================================================

// The streaming partition reads on the NPU port, a second one reads the
// same lines from the CPU port, and a third streams on the bulk port
localparam int PREFETCH_PART = 5;
localparam int PREFETCH_OTHER = 6;
localparam int PREFETCH_THIRD = 7;

// PREFETCH register words come from prefetch_word of mnd_test_prefetch_perf.svh

// Distance in force for a DISTANCE field value
function automatic int unsigned prefetch_distance(int unsigned field);
  if (field == 0) return 1;
  if (field > PF_MAX_DIST) return PF_MAX_DIST;
  return field;
endfunction

// Shadow prefetch settings of the partitions in mask; the next commit and
// boundary of each makes them active
task automatic stage_prefetch(int unsigned mask, int unsigned word[NUM_PARTS]);
  for (int p = 0; p < NUM_PARTS; p++) begin
    if (mask[p]) apb_write(mnd_part_reg(p, regs("MND_PART_PREFETCH")), word[p]);
  end
endtask

task automatic check_active_prefetch(int unsigned mask, int unsigned word[NUM_PARTS]);
  int unsigned value;
  for (int p = 0; p < NUM_PARTS; p++) begin
    if (!mask[p]) continue;
    apb_read(mnd_part_reg(p, regs("MND_PART_ACTIVE_PREFETCH")), value);
    require(value == prefetch_word(word[p][0], prefetch_distance(
            (word[p] >> regs("MND_PREFETCH_DISTANCE_SHIFT")) & regs("MND_PREFETCH_DISTANCE_MASK"))),
            $sformatf("partition %0d ACTIVE_PREFETCH %08h after the boundary, programmed %08h", p,
                      value, word[p]));
  end
endtask

// Settings and prefetch settings of the partitions in mask, active at one
// boundary, then every walk and drain over and the prefetch counters clear
task automatic prefetch_partitions(int unsigned mask, int unsigned way_mask[NUM_PARTS],
                                   int unsigned policy[NUM_PARTS],
                                   int unsigned word[NUM_PARTS]);
  stage_prefetch(mask, word);
  set_partitions(mask, way_mask, policy);
  check_active_prefetch(mask, word);
  wait_maint_idle();
endtask

// Partition 0 allocates anywhere, 3 never, 4 in way 0 only (as in
// standard_setup), and the three prefetching partitions allocate anywhere
// with the given distance
task automatic prefetch_setup(int unsigned distance, bit part_en = 1'b0);
  int unsigned way_mask[NUM_PARTS];
  int unsigned policy  [NUM_PARTS];
  int unsigned word    [NUM_PARTS];
  wait_init_done();
  program_qos_identity();
  foreach (way_mask[p]) way_mask[p] = regs("MND_PART_WAY_MASK_RESET");
  foreach (policy[p]) policy[p] = regs("MND_PART_POLICY_RESET");
  foreach (word[p]) word[p] = regs("MND_PART_PREFETCH_RESET");
  policy[1]   = policy_word(1, 1, regs("MND_CLASS_CRITICAL"));
  policy[2]   = policy_word(1, 1, regs("MND_CLASS_REALTIME"));
  policy[3]   = policy_word(0, 0, regs("MND_CLASS_BULK"));
  policy[4]   = policy_word(1, 1, regs("MND_CLASS_CRITICAL"));
  way_mask[4] = 16'h0001;
  policy[PREFETCH_PART]  = policy_word(1, 1, regs("MND_CLASS_REALTIME"));
  policy[PREFETCH_OTHER] = policy_word(1, 1, regs("MND_CLASS_REALTIME"));
  policy[PREFETCH_THIRD] = policy_word(1, 1, regs("MND_CLASS_BULK"));
  word[PREFETCH_PART]    = prefetch_word(1'b1, distance);
  word[PREFETCH_OTHER]   = prefetch_word(1'b1, distance);
  word[PREFETCH_THIRD]   = prefetch_word(1'b1, distance);
  prefetch_partitions(8'hFE, way_mask, policy, word);
  if (part_en) begin
    apb_write(regs("MND_CTRL"), regs("MND_CTRL_PART_EN"));
    wait_maint_idle();
  end
  set_requesters(100, 0, 0);
  prefetch_clear_counters();
endtask

// ============================================================================
// Events of the slices and records of the prefetches
// ============================================================================

// Prefetch events of the slices since the counters were last cleared, by
// partition, and the drops by reason
int unsigned pf_present_events[NUM_PARTS];
int unsigned pf_filled_events [NUM_PARTS];
int unsigned pf_s4_drops      [NUM_PARTS];
int unsigned pf_timeouts      [NUM_PARTS];
int unsigned pf_useful_hit_events  [NUM_PARTS];
int unsigned pf_useful_merge_events[NUM_PARTS];
int unsigned pf_reason_events [MAX_SLICES][16];

// The router's events by partition: issues, region drops and wait drops
int unsigned pf_issue_events  [NUM_PARTS];
int unsigned pf_region_drops  [NUM_PARTS];
int unsigned pf_router_waits  [NUM_PARTS];

// Prefetch records kept for the directed tests
typedef struct {
  int               slice;
  line_addr_t       line;
  int               port;
  int               part;
  mnd_ser_outcome_e outcome;
  int               way;
  longint           cycle;
} prefetch_record_t;

prefetch_record_t pf_seen[$];
bit               pf_keep_records = 1'b0;
longint           pf_last_record = 0;

function automatic void prefetch_clear_tallies();
  foreach (pf_present_events[p]) begin
    pf_present_events[p]      = 0;
    pf_filled_events[p]       = 0;
    pf_s4_drops[p]            = 0;
    pf_timeouts[p]            = 0;
    pf_useful_hit_events[p]   = 0;
    pf_useful_merge_events[p] = 0;
  end
  foreach (pf_reason_events[s, r]) pf_reason_events[s][r] = 0;
  foreach (pf_issue_events[p]) begin
    pf_issue_events[p] = 0;
    pf_region_drops[p] = 0;
    pf_router_waits[p] = 0;
  end
endfunction

function automatic void prefetch_router_event(int port, mnd_pf_evt_t issue, mnd_pf_evt_t drop);
  if (issue.valid === 1'b1 && issue.kind == PF_EVT_ISSUED) pf_issue_events[issue.part]++;
  if (drop.valid === 1'b1 && drop.kind == PF_EVT_DROPPED) begin
    if (drop.reason == PF_DROP_REGION) pf_region_drops[drop.part]++;
    else pf_router_waits[drop.part]++;
  end
  if (issue.valid === 1'b1 && issue.kind != PF_EVT_ISSUED) begin
    tb_error($sformatf("port %0d: router issue event of kind %0d at cycle %0d", port, issue.kind,
                       cycle));
  end
endfunction

function automatic void prefetch_event(int slice, mnd_pf_evt_t event_value);
  int part = int'(event_value.part);
  case (event_value.kind)
    PF_EVT_PRESENT:      pf_present_events[part]++;
    PF_EVT_FILLED:       pf_filled_events[part]++;
    PF_EVT_USEFUL_HIT:   pf_useful_hit_events[part]++;
    PF_EVT_USEFUL_MERGE: pf_useful_merge_events[part]++;
    PF_EVT_DROPPED: begin
      if (event_value.reason == PF_DROP_TIMEOUT) pf_timeouts[part]++;
      else pf_s4_drops[part]++;
      pf_reason_events[slice][int'(event_value.reason)]++;
    end
    default: ;
  endcase
endfunction

always @(posedge clk) begin
  if (!rst_n) begin
    prefetch_clear_tallies();
    pf_seen.delete();
  end else if (monitors_on) begin
    for (int p = 0; p < NUM_PORTS; p++) prefetch_router_event(p, router_pf_issue[p], router_pf_drop[p]);
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (pf_event[s].valid === 1'b1) prefetch_event(s, pf_event[s]);
      if (pf_timeout[s].valid === 1'b1) prefetch_event(s, pf_timeout[s]);
      if (ser_valid[s] === 1'b1) pf_last_record = cycle;
      if (ser_valid[s] === 1'b1 && ser_rec[s].op == OP_PREFETCH && pf_keep_records) begin
        automatic prefetch_record_t record;
        record.slice   = s;
        record.line    = ser_rec[s].line;
        record.port    = int'(ser_rec[s].port);
        record.part    = int'(ser_rec[s].part);
        record.outcome = mnd_ser_outcome_e'(ser_rec[s].outcome);
        record.way     = int'(ser_rec[s].way);
        record.cycle   = cycle;
        pf_seen.push_back(record);
      end
    end
  end
end

// Prefetch records of one line, oldest first
function automatic void prefetch_records_of(line_addr_t line, ref prefetch_record_t found[$]);
  found.delete();
  foreach (pf_seen[i]) if (pf_seen[i].line == line) found.push_back(pf_seen[i]);
endfunction

function automatic int prefetch_records_of_port(int port);
  int count = 0;
  foreach (pf_seen[i]) if (pf_seen[i].port == port) count++;
  return count;
endfunction

// ============================================================================
// Slice prefetch FIFO
// ============================================================================

// Every prefetch that enters a slice leaves its FIFO for a lookup or is
// dropped once it has waited PF_FIFO_TIMEOUT cycles.  Arrivals are taken
// from the slice request channel, lookups from the records, and drops from
// the FIFO's events.  A drop is matched a few cycles later, once the records
// of the prefetches that left just before it have been seen, to the oldest
// prefetch still waiting.
localparam int PF_RECORD_SLACK = 16;

typedef struct {
  line_addr_t line;
  longint     cycle;
} pf_arrival_t;

pf_arrival_t pf_arrivals      [NUM_SLICES][$];
longint      pf_drops_pending [NUM_SLICES][$];
int unsigned pf_fifo_waits_max;
int unsigned pf_fifo_errors;
bit          pf_fifo_stuck    [NUM_SLICES];

function automatic void prefetch_fifo_error(string text);
  pf_fifo_errors++;
  if (pf_fifo_errors <= 8) tb_error(text);
endfunction

always @(posedge clk) begin
  if (!rst_n || !monitors_on) begin
    foreach (pf_arrivals[s]) begin
      pf_arrivals[s].delete();
      pf_drops_pending[s].delete();
      pf_fifo_stuck[s] = 1'b0;
    end
  end else begin
    for (int s = 0; s < NUM_SLICES; s++) begin
      // Records of lookups
      if (ser_valid[s] === 1'b1 && ser_rec[s].op == OP_PREFETCH) begin
        automatic int found = -1;
        for (int i = 0; i < pf_arrivals[s].size(); i++) begin
          if (pf_arrivals[s][i].line == ser_rec[s].line) begin
            found = i;
            break;
          end
        end
        if (found < 0) begin
          prefetch_fifo_error($sformatf(
                              "slice %0d recorded a prefetch of line %09h at cycle %0d that never arrived on its request channel",
                              s, ser_rec[s].line, cycle));
        end else begin
          automatic longint waited = cycle - pf_arrivals[s][found].cycle;
          if (waited > pf_fifo_waits_max) pf_fifo_waits_max = waited;
          if (waited > PF_FIFO_TIMEOUT + PF_RECORD_SLACK) begin
            prefetch_fifo_error($sformatf(
                                "slice %0d looked up a prefetch of line %09h at cycle %0d, %0d cycles after its arrival, beyond the FIFO's limit of %0d",
                                s, ser_rec[s].line, cycle, waited, PF_FIFO_TIMEOUT));
          end
          pf_arrivals[s].delete(found);
        end
      end

      // Drops of the FIFO, matched once earlier records are in
      if (pf_timeout[s].valid === 1'b1) pf_drops_pending[s].push_back(cycle);
      while (pf_drops_pending[s].size() != 0 && pf_drops_pending[s][0] + 8 <= cycle) begin
        automatic longint dropped = pf_drops_pending[s].pop_front();
        if (pf_arrivals[s].size() == 0) begin
          prefetch_fifo_error($sformatf(
                              "slice %0d dropped a prefetch from its FIFO at cycle %0d with none waiting",
                              s, dropped));
        end else begin
          automatic longint waited = dropped - pf_arrivals[s][0].cycle;
          if (waited < PF_FIFO_TIMEOUT - 1 || waited > PF_FIFO_TIMEOUT + 3) begin
            prefetch_fifo_error($sformatf(
                                "slice %0d dropped its oldest prefetch (line %09h) at cycle %0d after %0d cycles, the limit is %0d",
                                s, pf_arrivals[s][0].line, dropped, waited, PF_FIFO_TIMEOUT));
          end
          void'(pf_arrivals[s].pop_front());
        end
      end

      // A prefetch that neither left nor was dropped
      if (pf_arrivals[s].size() != 0 && pf_drops_pending[s].size() == 0 && !pf_fifo_stuck[s] &&
          cycle - pf_arrivals[s][0].cycle > PF_FIFO_TIMEOUT + 2 * PF_RECORD_SLACK) begin
        pf_fifo_stuck[s] = 1'b1;
        prefetch_fifo_error($sformatf(
                            "slice %0d: the prefetch of line %09h that arrived at cycle %0d has neither a record nor a drop at cycle %0d",
                            s, pf_arrivals[s][0].line, pf_arrivals[s][0].cycle, cycle));
      end

      // Arrivals
      if (request_valid[s] === 1'b1 && request_prefetch[s] === 1'b1) begin
        automatic pf_arrival_t arrival;
        arrival.line  = request[s].line;
        arrival.cycle = cycle;
        pf_arrivals[s].push_back(arrival);
      end
    end
  end
end

// ============================================================================
// Pacing of the stamps
// ============================================================================

// A port stamps at most PF_WINDOW_LIMIT prefetches of a partition in any
// PF_WINDOW cycles, and with the prefetches its queue can hold, at most
// PF_WINDOW_LIMIT + PF_QUEUE_DEPTH are issued, that is accepted by the router
// (interface section 6.9).  The pacing test turns the check on; the other
// tests only record the most issues seen in a window.
localparam int unsigned PF_ISSUE_LIMIT = PF_WINDOW_LIMIT + PF_QUEUE_DEPTH;
longint pf_issue_cycles[MAX_PORTS][NUM_PARTS][$];
int     pf_pace_most = 0;
bit     pf_pace_check = 1'b0;
int     pf_pace_errors = 0;

always @(posedge clk) begin
  if (!rst_n || !monitors_on) begin
    foreach (pf_issue_cycles[q, p]) pf_issue_cycles[q][p].delete();
  end else begin
    for (int q = 0; q < NUM_PORTS; q++) begin
      if (router_pf_issue[q].valid === 1'b1) begin
        automatic int p = int'(router_pf_issue[q].part);
        pf_issue_cycles[q][p].push_back(cycle);
        // Added, not subtracted, because PF_WINDOW is unsigned and the
        // difference wraps in the first cycles of a run
        while (pf_issue_cycles[q][p][0] + longint'(PF_WINDOW) <= cycle) begin
          void'(pf_issue_cycles[q][p].pop_front());
        end
        if (pf_issue_cycles[q][p].size() > pf_pace_most) pf_pace_most = pf_issue_cycles[q][p].size();
        if (pf_pace_check && pf_issue_cycles[q][p].size() > PF_ISSUE_LIMIT) begin
          pf_pace_errors++;
          if (pf_pace_errors <= 4) begin
            tb_error($sformatf(
                     "port %0d issued %0d prefetches of partition %0d in the %0d cycles to cycle %0d, at most %0d allowed",
                     q, pf_issue_cycles[q][p].size(), p, PF_WINDOW, cycle, PF_ISSUE_LIMIT));
          end
        end
      end
    end
  end
end

// ============================================================================
// Idle block and the counter identity
// ============================================================================

// Requesters and memories idle, and no record of any kind for a while, so
// no prefetch is left in a queue, a FIFO or the pipeline
task automatic prefetch_wait_idle();
  longint start = cycle;
  wait_all_idle();
  forever begin
    bit memories_idle = 1'b1;
    for (int m = 0; m < NUM_MEM_PORTS; m++) if (!get_memory(m).idle()) memories_idle = 1'b0;
    if (memories_idle && cycle - pf_last_record > 400) break;
    if (cycle - start > 4 * (model.bound + model.extra_bound)) begin
      tb_error($sformatf("records still seen %0d cycles after the requesters went idle",
                         cycle - start));
      break;
    end
    @(posedge clk);
  end
endtask

string pf_counter_names[5] = '{"MND_PF_CNT_ISSUED", "MND_PF_CNT_PRESENT", "MND_PF_CNT_FILLED",
                                "MND_PF_CNT_DROPPED", "MND_PF_CNT_USEFUL"};

function automatic int unsigned pf_cnt_reg(int part, string counter);
  return regs("MND_PF_CNT_BASE") + part * regs("MND_PF_CNT_STRIDE") + regs(counter);
endfunction

task automatic prefetch_clear_counters();
  prefetch_wait_idle();
  for (int p = 0; p < NUM_PARTS; p++) begin
    foreach (pf_counter_names[c]) apb_write(pf_cnt_reg(p, pf_counter_names[c]), 0);
  end
  model.pf_clear_counts();
  prefetch_clear_tallies();
endtask

typedef struct {
  int unsigned issued;
  int unsigned present;
  int unsigned filled;
  int unsigned dropped;
  int unsigned useful;
} pf_counts_t;

pf_counts_t pf_counts[NUM_PARTS];

// With the block idle, for every partition: ISSUED is PRESENT + FILLED +
// DROPPED and the router's issues, FILLED and PRESENT plus the lookup drops
// match the records and the slices' events, DROPPED is the lookup drops,
// the FIFO drops and the router's drops, of which region drops only where
// the test set PF_DISABLE, and USEFUL is what the slices reported and within
// what the model counted.  The counters are read twice, 200 cycles apart,
// and must not move.
task automatic prefetch_check_counters(string where, bit region_drops = 1'b0);
  pf_counts_t first[NUM_PARTS];
  prefetch_wait_idle();
  for (int p = 0; p < NUM_PARTS; p++) prefetch_read_counts(p, first[p]);
  repeat (200) @(posedge clk);
  for (int p = 0; p < NUM_PARTS; p++) begin
    pf_counts_t  now;
    int unsigned sure = model.pf_useful_sure[p];
    int unsigned unsure = model.pf_useful_unsure[p];
    int unsigned events = pf_useful_hit_events[p] + pf_useful_merge_events[p];
    string       name = $sformatf("%s: partition %0d", where, p);
    prefetch_read_counts(p, now);
    pf_counts[p] = now;
    require(now == first[p], $sformatf(
            "%s prefetch counters moved on an idle block: ISSUED %0d->%0d PRESENT %0d->%0d FILLED %0d->%0d DROPPED %0d->%0d USEFUL %0d->%0d",
            name, first[p].issued, now.issued, first[p].present, now.present, first[p].filled,
            now.filled, first[p].dropped, now.dropped, first[p].useful, now.useful));
    require(now.issued == now.present + now.filled + now.dropped, $sformatf(
            "%s PF_ISSUED %0d, PF_PRESENT %0d + PF_FILLED %0d + PF_DROPPED %0d = %0d", name,
            now.issued, now.present, now.filled, now.dropped,
            now.present + now.filled + now.dropped));
    require(now.filled == model.pf_filled[p] && now.filled == pf_filled_events[p], $sformatf(
            "%s PF_FILLED %0d, %0d allocating prefetch records, %0d slice events", name,
            now.filled, model.pf_filled[p], pf_filled_events[p]));
    require(now.present == pf_present_events[p], $sformatf(
            "%s PF_PRESENT %0d, %0d slice events", name, now.present, pf_present_events[p]));
    require(pf_present_events[p] + pf_s4_drops[p] == model.pf_other[p], $sformatf(
            "%s %0d present and %0d dropped in S4 by the slice events, %0d prefetch records that allocated nothing",
            name, pf_present_events[p], pf_s4_drops[p], model.pf_other[p]));
    require(now.issued == pf_issue_events[p], $sformatf(
            "%s PF_ISSUED %0d, the router reported %0d issues", name, now.issued,
            pf_issue_events[p]));
    require(now.dropped == pf_s4_drops[p] + pf_timeouts[p] + pf_region_drops[p] +
            pf_router_waits[p], $sformatf(
            "%s PF_DROPPED %0d, the slices dropped %0d in lookups and %0d in their FIFOs, the router %0d for regions and %0d for waiting",
            name, now.dropped, pf_s4_drops[p], pf_timeouts[p], pf_region_drops[p],
            pf_router_waits[p]));
    require(region_drops || pf_region_drops[p] == 0, $sformatf(
            "%s: the router dropped %0d prefetches for a region, and no PF_DISABLE bit was set",
            name, pf_region_drops[p]));
    require(now.useful == events, $sformatf(
            "%s PF_USEFUL %0d, the slices reported %0d useful hits and %0d useful merges", name,
            now.useful, pf_useful_hit_events[p], pf_useful_merge_events[p]));
    require(now.useful >= sure && now.useful <= sure + unsure, $sformatf(
            "%s PF_USEFUL %0d, the records show %0d useful prefetches and %0d more that may be",
            name, now.useful, sure, unsure));
  end
  $display("%s: prefetch counters of %0d partitions checked, %0d prefetches issued in all, at most %0d of one partition at one port in %0d cycles",
           where, NUM_PARTS, prefetch_issued_total(), pf_pace_most, PF_WINDOW);
endtask

task automatic prefetch_read_counts(int part, output pf_counts_t counts);
  apb_read(pf_cnt_reg(part, "MND_PF_CNT_ISSUED"), counts.issued);
  apb_read(pf_cnt_reg(part, "MND_PF_CNT_PRESENT"), counts.present);
  apb_read(pf_cnt_reg(part, "MND_PF_CNT_FILLED"), counts.filled);
  apb_read(pf_cnt_reg(part, "MND_PF_CNT_DROPPED"), counts.dropped);
  apb_read(pf_cnt_reg(part, "MND_PF_CNT_USEFUL"), counts.useful);
endtask

function automatic int unsigned prefetch_issued_total();
  int unsigned total = 0;
  foreach (pf_counts[p]) total += pf_counts[p].issued;
  return total;
endfunction

function automatic int unsigned prefetch_reason_total(mnd_pf_drop_e reason);
  int unsigned total = 0;
  for (int s = 0; s < NUM_SLICES; s++) total += pf_reason_events[s][int'(reason)];
  return total;
endfunction

// ============================================================================
// Streams
// ============================================================================

// Single-line reads of one partition from first, step lines apart, each
// sent gap cycles after the one before
task automatic prefetch_stream(int port, int part, line_addr_t first, int count, int step,
                               int id, int gap, ref mnd_axi_txn sent[$]);
  line_addr_t line = first;
  for (int i = 0; i < count; i++) begin
    mnd_axi_txn txn = make_line_read(addr_of(line), id, part);
    send_watched(port, txn);
    sent.push_back(txn);
    line += line_addr_t'(step);
    if (gap > 0) repeat (gap) @(posedge clk);
  end
endtask

// First line of a page that nobody has touched, with 63 untouched pages
// above it for the tests that use several
int unsigned pf_page_count = 0;

function automatic line_addr_t fresh_page();
  pf_page_count++;
  return line_addr_t'(34'h0C_0000_000) + line_addr_t'(pf_page_count * 64 * 64);
endfunction

// A stream sent by a process of its own, for tests that act while it runs
mnd_axi_txn pf_stream_sent[$];
bit         pf_stream_busy = 1'b0;

task automatic prefetch_stream_start(int port, int part, line_addr_t first, int count, int step,
                                     int id, int gap);
  pf_stream_sent.delete();
  pf_stream_busy = 1'b1;
  fork
    begin
      prefetch_stream(port, part, first, count, step, id, gap, pf_stream_sent);
      pf_stream_busy = 1'b0;
    end
  join_none
endtask

task automatic prefetch_stream_wait();
  while (pf_stream_busy) @(posedge clk);
  wait_all_idle();
endtask

// Record of a watched transaction, with a wait for it
task automatic wait_record(mnd_axi_txn txn, string where);
  longint start = cycle;
  while (record_of(txn).cycle < 0) begin
    @(posedge clk);
    if (cycle - start > model.bound) begin
      tb_error($sformatf("%s: %s has no record after %0d cycles", where, txn.describe(),
                         cycle - start));
      return;
    end
  end
endtask

// The prefetch record of a line, waiting up to limit cycles for it
task automatic wait_prefetch(line_addr_t line, int unsigned limit, output prefetch_record_t record,
                             output bit found);
  prefetch_record_t records[$];
  longint start = cycle;
  found = 1'b0;
  do begin
    prefetch_records_of(line, records);
    if (records.size() != 0) begin
      record = records[0];
      found  = 1'b1;
      return;
    end
    @(posedge clk);
  end while (cycle - start <= limit);
endtask

`include "tests/mnd_test_prefetch_race.svh"
`include "tests/mnd_test_prefetch_drop.svh"
`include "tests/mnd_test_prefetch_stream.svh"

// ============================================================================
// Drop reasons in one run
// ============================================================================

// Reset between two tests of one run: the models start afresh
task automatic prefetch_restart();
  wait_all_idle();
  monitors_on = 1'b0;
  apply_reset(4);
  repeat (RESET_STAGES) @(posedge clk);
  model.reset();
  model.resync_from_memories();
  prefetch_clear_tallies();
  extra_bound = 0;
  update_bound();
  monitors_on = 1'b1;
  pf_keep_records = 1'b0;
  pf_seen.delete();
endtask

// The directed drop tests one after the other, with a reset between two,
// for the coverage runs
task automatic test_pf_drops();
  int unsigned policy[NUM_PARTS];
  test_pf_poison();
  prefetch_restart();
  test_pf_protected();
  prefetch_restart();
  test_pf_mshr_full();
  prefetch_restart();
  test_pf_timeout();
  prefetch_restart();
  test_pf_remap();
  prefetch_restart();
  prefetch_setup(32);
  foreach (policy[p]) policy[p] = regs("MND_PART_POLICY_RESET");
  commit_no_alloc(fresh_page(), policy);
  prefetch_check_counters("pf_drops");
endtask

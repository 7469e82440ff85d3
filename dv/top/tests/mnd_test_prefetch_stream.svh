// ============================================================================
// mnd_test_prefetch_stream.svh : prefetching under traffic, commits and remaps
// ============================================================================

// ============================================================================
// Counters of the demand requests
// ============================================================================

// HIT, MISS and BYPASS from the demand records as in the stress test, with
// the allocating prefetch records taken as the miss a later merge joins
int unsigned      pfr_hits       [NUM_PARTS];
int unsigned      pfr_misses     [NUM_PARTS];
int unsigned      pfr_bypasses   [NUM_PARTS];
int unsigned      pfr_unknown    [NUM_PARTS];
mnd_ser_outcome_e pfr_last_miss  [longint];

function automatic void prefetch_clear_demand_tallies();
  foreach (pfr_hits[p]) begin
    pfr_hits[p]     = 0;
    pfr_misses[p]   = 0;
    pfr_bypasses[p] = 0;
    pfr_unknown[p]  = 0;
  end
  pfr_last_miss.delete();
endfunction

always @(posedge clk) begin
  if (!rst_n) begin
    prefetch_clear_demand_tallies();
  end else if (monitors_on) begin
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (ser_valid[s] === 1'b1 && ser_rec[s].op inside {OP_READ, OP_WRITE, OP_PREFETCH}) begin
        automatic int               part = int'(ser_rec[s].part);
        automatic longint           key = (longint'(s) << LINE_ADDR_W) | longint'(ser_rec[s].line);
        automatic mnd_ser_outcome_e outcome = mnd_ser_outcome_e'(ser_rec[s].outcome);
        if (ser_rec[s].op == OP_PREFETCH) begin
          if (outcome == SER_MISS_ALLOC) pfr_last_miss[key] = outcome;
        end else begin
          case (outcome)
            SER_HIT: pfr_hits[part]++;
            SER_MISS_ALLOC, SER_POISONED: begin
              pfr_misses[part]++;
              pfr_last_miss[key] = outcome;
            end
            SER_BYPASS: begin
              pfr_bypasses[part]++;
              pfr_last_miss[key] = outcome;
            end
            SER_MISS_MERGE: begin
              if (!pfr_last_miss.exists(key)) pfr_unknown[part]++;
              else if (pfr_last_miss[key] == SER_BYPASS) pfr_bypasses[part]++;
              else pfr_misses[part]++;
            end
            default: ;
          endcase
        end
      end
    end
  end
end

task automatic prefetch_check_demand_counters(string where);
  for (int p = 0; p < NUM_PARTS; p++) begin
    int unsigned hit;
    int unsigned miss;
    int unsigned bypass;
    int unsigned overflow;
    apb_read(mnd_cnt_reg(p, regs("MND_CNT_HIT")), hit);
    apb_read(mnd_cnt_reg(p, regs("MND_CNT_MISS")), miss);
    apb_read(mnd_cnt_reg(p, regs("MND_CNT_BYPASS")), bypass);
    apb_read(mnd_cnt_reg(p, regs("MND_CNT_PROT_OVERFLOW")), overflow);
    require(hit == pfr_hits[p], $sformatf("%s: partition %0d HIT %0d, the records show %0d hits",
                                          where, p, hit, pfr_hits[p]));
    require(miss + bypass == pfr_misses[p] + pfr_bypasses[p] + pfr_unknown[p] &&
            miss >= pfr_misses[p] && bypass >= pfr_bypasses[p], $sformatf(
            "%s: partition %0d MISS %0d and BYPASS %0d, the records show %0d misses, %0d bypasses and %0d merges",
            where, p, miss, bypass, pfr_misses[p], pfr_bypasses[p], pfr_unknown[p]));
    require(overflow >= model.lines.overflow_low[p] && overflow <= model.lines.overflow_high[p],
            $sformatf("%s: partition %0d PROT_OVERFLOW %0d, the line model expects %0d to %0d",
                      where, p, overflow, model.lines.overflow_low[p],
                      model.lines.overflow_high[p]));
  end
endtask

// ============================================================================
// Random consistency with prefetching on
// ============================================================================

// The stress test's partitions and steps, with the prefetcher on in four
// partitions at different distances, and streams of line reads up and down
// the footprint's pages, one or two lines apart, on the NPU, CPU and bulk
// ports besides the random traffic of all four.  A step commits new
// prefetch settings.  The counters and the prefetch counter identity are
// checked before each reset and at the end.
int unsigned pfr_words[NUM_PARTS];
int          pfr_parts[4] = '{0, 1, 2, STRESS_READER};

task automatic pfr_setup();
  wait_init_done();
  program_qos_identity();
  stress_settings();
  foreach (pfr_words[p]) pfr_words[p] = regs("MND_PART_PREFETCH_RESET");
  pfr_words[0]             = prefetch_word(1'b1, 32);
  pfr_words[1]             = prefetch_word(1'b1, 4);
  pfr_words[2]             = prefetch_word(1'b1, 8);
  pfr_words[STRESS_READER] = prefetch_word(1'b1, 16);
  prefetch_partitions(8'hFF, stress_mask, stress_policy, pfr_words);
  apb_write(regs("MND_CTRL"), regs("MND_CTRL_PART_EN"));
  wait_maint_idle();
endtask

// Streams over the footprint's windows until stop_traffic
task automatic pfr_streams(int port, int id_base, int parts[$]);
  mnd_axi_master_state master = get_master(port);
  while (!stop_traffic) begin
    int         tag = $urandom_range(stress_traffic.tags - 1);
    int         window = stress_traffic.window_lines;
    int         length = $urandom_range(24, 6);
    int         step = $urandom_range(1) ? 1 : 2;
    bit         down = $urandom_range(1);
    int         part = parts[$urandom_range(parts.size() - 1)];
    int         first;
    line_addr_t line;
    if (length * step > window) length = window / step;
    first = $urandom_range(window - length * step);
    if (down) first = first + (length - 1) * step;
    line = line_of(stress_traffic.tag_base(tag)) + line_addr_t'(first);
    for (int i = 0; i < length && !stop_traffic; i++) begin
      while (master.pending >= 20 && !stop_traffic) @(posedge clk);
      if (stop_traffic) break;
      master.send(make_line_read(addr_of(line), id_base + $urandom_range(3), part));
      line = down ? line - line_addr_t'(step) : line + line_addr_t'(step);
      repeat ($urandom_range(6, 1)) @(posedge clk);
    end
    repeat ($urandom_range(40)) @(posedge clk);
  end
endtask

task automatic pfr_traffic_start();
  stress_traffic_start();
  fork
    pfr_streams(role_port(PROFILE_NPU), 200, '{STRESS_READER});
    pfr_streams(role_port(PROFILE_CPU), 204, '{1});
    pfr_streams(role_port(PROFILE_BULK), 208, '{0, 2});
  join_none
endtask

// New prefetch settings of one partition, committed at its boundary, which
// is a change of its active settings when the word differs
task automatic pfr_commit_prefetch(string name);
  int          part = pfr_parts[$urandom_range(3)];
  int unsigned word = prefetch_word($urandom_range(3) != 0, $urandom_range(40));
  int unsigned words[NUM_PARTS] = pfr_words;
  int unsigned gen;
  bit          walk_seen = 1'b0;
  bit          changed;
  words[part] = word;
  changed = prefetch_word(pfr_words[part][0], prefetch_distance(
      (pfr_words[part] >> regs("MND_PREFETCH_DISTANCE_SHIFT")) & regs("MND_PREFETCH_DISTANCE_MASK")))
      != prefetch_word(word[0], prefetch_distance(
      (word >> regs("MND_PREFETCH_DISTANCE_SHIFT")) & regs("MND_PREFETCH_DISTANCE_MASK")));
  $display("%s: partition %0d PREFETCH %08h -> %08h at cycle %0d", name, part, pfr_words[part],
           word, cycle);
  read_gen(gen);
  stage_prefetch(1 << part, words);
  apb_write(regs("MND_COMMIT"), 1 << part);
  epoch_advance(1 << part);
  repeat (4) @(posedge clk);
  check_active_prefetch(1 << part, words);
  pfr_words = words;
  if (changed) begin
    stress_expect_toggle(name, gen);
    stress_wait_gen(name, gen, walk_seen);
  end
endtask

// Quiet point for the counters, traffic again, a walk or remap cut by the
// reset, then the first accesses after it, as in the stress test
task automatic pfr_reset(string name);
  mnd_axi_txn first[$];
  int         cut = $urandom_range(2);
  int         low = 1 + $urandom_range(6);
  drops_allowed = 1'b1;
  stress_traffic_stop();
  prefetch_check_demand_counters({name, " before the reset"});
  prefetch_check_counters({name, " before the reset"});
  pfr_traffic_start();
  repeat ($urandom_range(600, 100)) @(posedge clk);
  if (cut == 1) stress_maint({name, " cut by the reset"}, 1'b0);
  if (cut == 2) stress_remap({name, " cut by the reset"}, 1'b0);
  repeat ($urandom_range(40)) @(posedge clk);
  $display("%s: reset at cycle %0d for %0d cycles with %0d transactions open", name, cycle, low,
           model.open_count());
  stop_traffic = 1'b1;
  rst_n <= 1'b0;
  @(posedge clk);
  monitors_on = 1'b0;
  repeat (low - 1) @(posedge clk);
  rst_n <= 1'b1;
  @(negedge clk);
  fork
    begin
      repeat (RESET_STAGES + 1) @(posedge clk);
      model.reset();
      model.resync_from_memories();
      prefetch_clear_tallies();
      prefetch_clear_demand_tallies();
      monitors_on = 1'b1;
    end
  join_none
  for (int p = 0; p < NUM_PORTS; p++) begin
    first.push_back(make_line_read(addr_of(fresh_line()), 96, 0));
    first.push_back(make_line_write(addr_of(fresh_line()), 97, 0));
  end
  foreach (first[i]) send(i / 2, first[i]);
  foreach (first[i]) wait_txn(first[i]);
  wait fork;
  stop_traffic = 1'b0;
  require(first_accept_cycle - reset_release_cycle == NUM_SETS + 3, $sformatf(
          "%s: first access accepted at cycle %0d after reset, expected %0d", name,
          first_accept_cycle - reset_release_cycle, NUM_SETS + 3));
  stress_mask = stress_base_mask;
  pfr_setup();
  pfr_traffic_start();
endtask

typedef enum int {
  PFR_MAINT,
  PFR_SHRINK,
  PFR_GROW,
  PFR_PART_EN,
  PFR_EPOCH,
  PFR_FULL_SET,
  PFR_STASH_MISS,
  PFR_REMAP,
  PFR_RESET,
  PFR_PREFETCH
} pfr_step_e;

task automatic test_pf_random();
  pfr_step_e order[$];
  int        extra = 2;
  int        stretch = 400;
  void'($value$plusargs("STEPS=%d", extra));
  void'($value$plusargs("STRETCH=%d", stretch));
  for (int s = 0; s <= int'(PFR_PREFETCH); s++) order.push_back(pfr_step_e'(s));
  order.shuffle();
  for (int i = 0; i < extra; i++) order.push_back(pfr_step_e'($urandom_range(int'(PFR_PREFETCH))));
  pfr_setup();
  set_memories(4, 160, 70, 15);
  set_requesters(75, 15, 3);
  stress_traffic               = make_footprint(48, 20);
  stress_traffic.npu_part      = STRESS_READER;
  stress_traffic.stash_percent = 50;
  pfr_traffic_start();

  foreach (order[i]) begin
    string name = $sformatf("pf_random step %0d", i);
    repeat ($urandom_range(stretch, stretch / 3)) @(posedge clk);
    case (order[i])
      PFR_MAINT: stress_maint(name, 1'b1);
      PFR_SHRINK: begin
        int          part = pfr_parts[$urandom_range(3)];
        int unsigned mask = stress_mask[part] & 16'($urandom());
        if (mask == stress_mask[part]) mask = stress_mask[part] & (stress_mask[part] - 1);
        if (stress_mask[part] == 0) mask = stress_base_mask[part];
        stress_new_mask(name, part, mask);
      end
      PFR_GROW: begin
        int part = -1;
        foreach (stress_mask[p]) if (stress_mask[p] != stress_base_mask[p]) part = p;
        if (part < 0) begin
          part = 1;
          stress_new_mask(name, part, stress_mask[part] & 16'h00F0);
        end
        stress_new_mask(name, part, stress_base_mask[part]);
      end
      PFR_PART_EN: stress_toggle_part_en(name);
      PFR_EPOCH: begin
        $display("%s: epoch boundary of the stashing partitions at cycle %0d", name, cycle);
        epoch_advance((1 << 2) | (1 << STRESS_FULL_A) | (1 << STRESS_FULL_B));
      end
      PFR_FULL_SET: stress_full_set(name);
      PFR_STASH_MISS: stress_stash_miss(name);
      PFR_REMAP: stress_remap(name, 1'b1);
      PFR_RESET: pfr_reset(name);
      PFR_PREFETCH: pfr_commit_prefetch(name);
      default: ;
    endcase
  end

  stress_traffic_stop();
  set_requesters(100, 0, 0);
  readback_sweep();
  prefetch_check_demand_counters("pf_random end");
  prefetch_check_counters("pf_random end");
  require(model.pf_fills_total != 0 && model.pf_demand_merges + model.pf_demand_hits != 0,
          $sformatf("pf_random: %0d prefetch fills, %0d demand merges and %0d hits on them",
                    model.pf_fills_total, model.pf_demand_merges, model.pf_demand_hits));
endtask

// ============================================================================
// Partitioning and way masks changed under a stream
// ============================================================================

// Partition B fills every set of the pages below with its own lines while
// partitioning is off.  The NPU port then streams partition A's reads over
// those pages at distance 32, and each change is made just after a stream
// has confirmed, while its first 32 prefetches leave through the port's
// queue of four: PART_EN set, then A's way mask shrunk, then two commits of
// A back to back (a new distance, then a mask that removes ways).  Once the
// drain of each change has been seen the line model holds every prefetch to
// the new stamp, so no prefetch evicts a line of B and none allocates outside
// A's mask.  Last, a commit that clears A's READ_ALLOC meets a 64-line read
// burst accepted before it: the lines split after the boundary train a new
// stream whose prefetches carry the new stamp and are dropped
// (PF_DROP_NO_ALLOC).
localparam int COMMIT_A = PREFETCH_PART;
localparam int COMMIT_B = PREFETCH_OTHER;

int unsigned commit_masks [NUM_PARTS];
int unsigned commit_policy[NUM_PARTS];
int unsigned commit_words [NUM_PARTS];

// Stream over count pages from first, confirmed in each page anew
task automatic commit_stream(line_addr_t first, int pages, int id, output longint confirmed);
  confirmed = -1;
  prefetch_stream_start(role_port(PROFILE_NPU), COMMIT_A, first, 64 * pages, 1, id, 3);
  while (pf_stream_sent.size() < 3 || pf_stream_sent[2].accept_cycle < 0) @(posedge clk);
  confirmed = pf_stream_sent[2].accept_cycle;
endtask

task automatic commit_change(string name, int unsigned gen_before, bit reclaim);
  longint start = cycle;
  if (reclaim) begin
    reclaim_wait(name, gen_before);
  end else begin
    bit walk_seen = 1'b0;
    stress_wait_gen(name, gen_before, walk_seen);
  end
  $display("%s: drain over %0d cycles after the change", name, cycle - start);
endtask

function automatic int prefetches_since(int part, longint since);
  int count = 0;
  foreach (pf_seen[i]) if (pf_seen[i].part == part && pf_seen[i].cycle > since) count++;
  return count;
endfunction

task automatic test_pf_commit();
  line_addr_t  base = fresh_page();
  line_addr_t  fill_lines[$];
  longint      confirmed;
  longint      drained;
  int unsigned gen;
  int unsigned status;
  int unsigned value;
  int          checked_before;
  wait_init_done();
  program_qos_identity();
  foreach (commit_masks[p]) commit_masks[p] = regs("MND_PART_WAY_MASK_RESET");
  foreach (commit_policy[p]) commit_policy[p] = regs("MND_PART_POLICY_RESET");
  foreach (commit_words[p]) commit_words[p] = regs("MND_PART_PREFETCH_RESET");
  commit_policy[COMMIT_A] = policy_word(1, 1, regs("MND_CLASS_REALTIME"));
  commit_policy[COMMIT_B] = policy_word(1, 1, regs("MND_CLASS_REALTIME"));
  commit_words[COMMIT_A]  = prefetch_word(1'b1, 32);
  prefetch_partitions((1 << COMMIT_A) | (1 << COMMIT_B), commit_masks, commit_policy,
                      commit_words);
  set_requesters(100, 0, 0);
  set_memories(20, 60, 100, 0);
  pf_keep_records = 1'b1;

  // B's lines in every set of both slices, more than the ways
  for (int k = 0; k < 20 * NUM_SLICES; k++) begin
    for (int i = 0; i < 64; i++) fill_lines.push_back(base + line_addr_t'(64 * (16 + k) + i));
  end
  touch_lines(role_port(PROFILE_CPU), COMMIT_B, fill_lines, 1'b0, 60);
  prefetch_clear_counters();

  // Partitioning off: A's stream may take B's ways
  commit_stream(base, 1, 150, confirmed);
  prefetch_stream_wait();

  // PART_EN set under a confirmed stream
  commit_stream(base + 64, 3, 151, confirmed);
  read_gen(gen);
  model.maint.start_reclaim(commit_masks, cycle);
  apb_write(regs("MND_CTRL"), regs("MND_CTRL_PART_EN"));
  $display("pf_commit: PART_EN set %0d cycles after the stream confirmed", cycle - confirmed);
  commit_change("pf_commit PART_EN", gen, 1'b1);
  prefetch_stream_wait();

  // A stream under the new stamp, into sets that hold B's lines
  drained = cycle;
  checked_before = model.lines.pf_evictions_checked;
  commit_stream(base + 64 * 56, 1, 151, confirmed);
  prefetch_stream_wait();
  require(prefetches_since(COMMIT_A, drained) != 0,
          "pf_commit: no prefetch of A was looked up after PART_EN was set and drained");

  // Way mask of A shrunk under a confirmed stream
  commit_stream(base + 64 * 4, 3, 152, confirmed);
  commit_masks[COMMIT_A] = 16'hFF00;
  read_gen(gen);
  model.maint.start_reclaim(commit_masks, cycle);
  set_partitions(1 << COMMIT_A, commit_masks, commit_policy);
  commit_change("pf_commit mask", gen, 1'b1);
  prefetch_stream_wait();
  drained = cycle;
  commit_stream(base + 64 * 57, 1, 152, confirmed);
  prefetch_stream_wait();
  require(prefetches_since(COMMIT_A, drained) != 0,
          "pf_commit: no prefetch of A was looked up after its mask shrank");

  // Two commits back to back: a new distance, then a mask that takes four
  // ways away, a few cycles apart
  commit_stream(base + 64 * 7, 3, 153, confirmed);
  read_gen(gen);
  commit_words[COMMIT_A] = prefetch_word(1'b1, 8);
  stage_prefetch(1 << COMMIT_A, commit_words);
  apb_write(regs("MND_COMMIT"), 1 << COMMIT_A);
  epoch_advance(1 << COMMIT_A);
  commit_masks[COMMIT_A] = 16'hF0F0;
  model.maint.start_reclaim(commit_masks, cycle);
  apb_write(mnd_part_reg(COMMIT_A, regs("MND_PART_WAY_MASK")), commit_masks[COMMIT_A]);
  apb_write(regs("MND_COMMIT"), 1 << COMMIT_A);
  epoch_advance(1 << COMMIT_A);
  reclaim_wait("pf_commit two commits", gen);
  wait_settled();
  apb_read(regs("MND_STATUS"), status);
  require((status & regs("MND_STATUS_GEN")) == gen, $sformatf(
          "pf_commit: STATUS %08h after two changes of the active settings, GEN should be back to %0d",
          status, gen));
  apb_read(mnd_part_reg(COMMIT_A, regs("MND_PART_ACTIVE_WAY_MASK")), value);
  require(value == commit_masks[COMMIT_A], $sformatf(
          "pf_commit: ACTIVE_WAY_MASK %04h after the second commit", value));
  check_active_prefetch(1 << COMMIT_A, commit_words);
  prefetch_stream_wait();
  drained = cycle;
  commit_stream(base + 64 * 10, 2, 154, confirmed);
  prefetch_stream_wait();
  require(prefetches_since(COMMIT_A, drained) != 0,
          "pf_commit: no prefetch of A was looked up after the two commits");
  $display("pf_commit: %0d prefetch evictions checked by the line model after PART_EN was set",
           model.lines.pf_evictions_checked - checked_before);

  // READ_ALLOC cleared under a 64-line burst accepted before the boundary
  commit_no_alloc(base + 64 * 12, commit_policy);
  prefetch_check_counters("pf_commit");
endtask

// A commit that clears READ_ALLOC of partition A meets a 64-line read burst
// of A accepted before its boundary.  The NPU port first holds R while
// sixteen 4-line reads of partition 0 take its whole reorder buffer, so the
// burst splits only after the boundary, as R beats drain slowly.  Its lines
// train a stream, whose prefetches carry the new stamp and are dropped for it
// (PF_DROP_NO_ALLOC).
task automatic commit_no_alloc(line_addr_t page, int unsigned policy[NUM_PARTS]);
  int unsigned         no_alloc = prefetch_reason_total(PF_DROP_NO_ALLOC);
  int                  npu = role_port(PROFILE_NPU);
  mnd_axi_master_state master = get_master(npu);
  mnd_axi_txn          burst = make_txn(1'b0, addr_of(page), 127, 5, BURST_INCR, 155, COMMIT_A);
  mnd_axi_txn          fillers[$];
  master.rready_percent = 0;
  for (int i = 0; i < ROB_LINES / 4; i++) begin
    mnd_axi_txn txn = make_txn(1'b0, addr_of(page + 64 * (i + 1)), 7, 5, BURST_INCR, 156, 0);
    send(npu, txn);
    fillers.push_back(txn);
  end
  repeat (400) @(posedge clk);
  policy[COMMIT_A] = policy_word(0, 1, regs("MND_CLASS_REALTIME"));
  apb_write(mnd_part_reg(COMMIT_A, regs("MND_PART_POLICY")), policy[COMMIT_A]);
  apb_write(regs("MND_COMMIT"), 1 << COMMIT_A);
  send_watched(npu, burst);
  while (burst.accept_cycle < 0) @(posedge clk);
  repeat (2) @(posedge clk);
  epoch_advance(1 << COMMIT_A);
  master.rready_percent = 10;
  wait_txn(burst);
  master.rready_percent = 100;
  foreach (fillers[i]) wait_txn(fillers[i]);
  wait_settled();
  prefetch_wait_idle();
  $display("commit_no_alloc: %0d prefetches dropped without READ_ALLOC",
           prefetch_reason_total(PF_DROP_NO_ALLOC) - no_alloc);
  require(prefetch_reason_total(PF_DROP_NO_ALLOC) > no_alloc,
          "commit_no_alloc: no prefetch stamped without READ_ALLOC was dropped for it");
endtask

// ============================================================================
// Region prefetch disable and remap while streaming
// ============================================================================

// A region over eight pages first refuses prefetches through its
// PF_DISABLE bit: a stream inside it gets no lookup, its prefetches are
// issued and counted as dropped, and a stream outside it is served.  With
// the bit clear, the region is then remapped, hashed to pinned, while the
// NPU port streams through it.  The port holds no stream across the hold,
// so after the release no prefetch of the port is looked up before its
// third read accepted after the release, and every prefetch goes to the
// slice of the table in force.
task automatic test_pf_remap();
  addr_t            base = addr_of(fresh_page());
  int               region = 2;
  int               npu = role_port(PROFILE_NPU);
  mnd_region_t      entry = region_entry(1'b1, 1'b0, 0, base, 8);
  mnd_axi_txn       stream[$];
  mnd_axi_txn       stream_outside[$];
  prefetch_record_t refused[$];
  longint           start;
  longint           released;
  longint           third = -1;
  int unsigned      status;
  int               early = 0;
  int               outside;
  prefetch_setup(16);
  set_memories(20, 40, 100, 0);
  pf_keep_records = 1'b1;
  remap_apply("pf_remap hashed", region, entry);
  prefetch_clear_counters();

  // Prefetches into the region refused at the router
  apb_write(regs("MND_PF_DISABLE"), 1 << region);
  repeat (4) @(posedge clk);
  pf_seen.delete();
  prefetch_stream(npu, PREFETCH_PART, line_of(base) + 64, 24, 1, 160, 3, stream);
  prefetch_stream(npu, PREFETCH_THIRD, fresh_page() + 4, 24, 1, 161, 3, stream_outside);
  prefetch_check_counters("pf_remap disabled", 1'b1);
  outside = 0;
  foreach (pf_seen[i]) begin
    if (pf_seen[i].part == PREFETCH_PART) refused.push_back(pf_seen[i]);
    else outside++;
  end
  require(refused.size() == 0, $sformatf(
          "pf_remap: %0d prefetches into a region with its PF_DISABLE bit set were looked up",
          refused.size()));
  require(outside != 0, "pf_remap: no prefetch outside the disabled region was looked up");
  require(pf_counts[PREFETCH_PART].issued != 0 && pf_counts[PREFETCH_PART].dropped ==
          pf_counts[PREFETCH_PART].issued, $sformatf(
          "pf_remap: %0d prefetches issued into the disabled region, %0d dropped",
          pf_counts[PREFETCH_PART].issued, pf_counts[PREFETCH_PART].dropped));
  apb_write(regs("MND_PF_DISABLE"), 0);
  prefetch_clear_counters();

  // Remap while streaming
  pf_seen.delete();
  prefetch_stream_start(npu, PREFETCH_PART, line_of(base) + 128, 192, 1, 162, 4);
  repeat (200) @(posedge clk);
  entry = region_entry(1'b1, 1'b1, NUM_SLICES - 1, base, 8);
  apb_write(mnd_region_reg(region, regs("MND_REGION_START")), int'(entry.base));
  apb_write(mnd_region_reg(region, regs("MND_REGION_LIMIT")), int'(entry.limit));
  apb_write(mnd_region_reg(region, regs("MND_REGION_CTRL")), region_ctrl(entry));
  model.maint.start_remap(model.regions[region], entry, cycle);
  start = cycle;
  apb_write(regs("MND_REMAP_CTRL"), regs("MND_REMAP_CTRL_START") | region);
  model.remap_under_traffic(region, entry, start, cycle + 2);
  do begin
    apb_read(regs("MND_STATUS"), status);
    if (cycle - start > 4 * model.bound) begin
      tb_error("pf_remap: REMAP_BUSY still high");
      break;
    end
  end while ((status & regs("MND_STATUS_REMAP_BUSY")) != 0);
  released = cycle;
  model.maint.finish(NUM_SLICES, NUM_SETS, cycle);
  prefetch_stream_wait();

  // The third read of the stream accepted after the hold began
  begin
    int taken = 0;
    foreach (pf_stream_sent[i]) begin
      if (pf_stream_sent[i].accept_cycle > start + 4) begin
        taken++;
        if (taken == 3) third = pf_stream_sent[i].accept_cycle;
      end
    end
  end
  foreach (pf_seen[i]) begin
    if (pf_seen[i].port == npu && pf_seen[i].cycle >= released && pf_seen[i].cycle <= third) early++;
  end
  $display("pf_remap: remap ran from cycle %0d to %0d, third read after it accepted at %0d, %0d prefetch records in all",
           start, released, third, pf_seen.size());
  require(third > 0, "pf_remap: the stream did not go on after the remap");
  require(early == 0, $sformatf(
          "pf_remap: %0d prefetches of the port looked up after the release and before its third read, the port keeps no stream across a remap",
          early));
  require(prefetches_since(PREFETCH_PART, third) != 0,
          "pf_remap: no prefetch was looked up once the stream trained again");
  prefetch_check_counters("pf_remap");
endtask

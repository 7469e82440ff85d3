// ============================================================================
// mnd_test_maint_walks.svh : reclaim walks, remap clean step, loaded latency
// ============================================================================

// ============================================================================
// Way mask reduced under traffic
// ============================================================================

function automatic void full_masks(ref int unsigned way_mask[NUM_PARTS]);
  foreach (way_mask[p]) way_mask[p] = regs("MND_PART_WAY_MASK_RESET");
endfunction

// Distinct ways that hold lines of a partition, as the records placed them
function automatic int ways_of_partition(int partition);
  bit used[MAX_WAYS];
  int count = 0;
  foreach (model.maint.resident[key]) begin
    if (model.maint.resident[key].owner == partition) used[key%MAX_WAYS] = 1'b1;
  end
  foreach (used[w]) if (used[w]) count++;
  return count;
endfunction

// Lines of a partition in ways of the given mask
function automatic int lines_in_ways(int partition, int unsigned ways);
  int count = 0;
  foreach (model.maint.resident[key]) begin
    if (model.maint.resident[key].owner == partition && ways[key%MAX_WAYS]) count++;
  end
  return count;
endfunction

// Partitioning is on.  Partition 1 (ways 0 to 7) streams from the CPU and
// bulk ports and partition 2 (ways 8 to 15) from the ISP and NPU ports, each
// over one and a half times its share of the cache.  Partition 1 then loses
// ways 4 to 7 while both stream.  The reclaim walk must visit every set and
// leave no line of partition 1 in ways 4 to 7, later allocations must stay
// in the new masks, no request may evict the other partition's line at any
// time, and every read returns the last write.
task automatic test_reclaim_mask();
  int unsigned way_mask[NUM_PARTS];
  int unsigned policy  [NUM_PARTS];
  int unsigned gen;
  line_addr_t  lines_a [$];
  line_addr_t  lines_b [$];
  int          share = NUM_SLICES * NUM_SETS * 8 * 3 / 2;
  maint_setup();
  set_memories(20, 80, 90, 5);
  set_requesters(100, 0, 0);
  apb_write(regs("MND_CTRL"), regs("MND_CTRL_PART_EN"));
  full_masks(way_mask);
  foreach (policy[p]) policy[p] = regs("MND_PART_POLICY_RESET");
  policy[1]   = policy_word(1, 1, regs("MND_CLASS_CRITICAL"));
  policy[2]   = policy_word(1, 1, regs("MND_CLASS_REALTIME"));
  way_mask[1] = 16'h00FF;
  way_mask[2] = 16'hFF00;
  set_partitions(8'b0000_0110, way_mask, policy);
  wait_maint_idle();
  line_block(line_of(40'h00_8000_0000), share, lines_a);
  line_block(line_of(40'h00_9000_0000), share, lines_b);

  fork
    maint_stream(role_port(PROFILE_CPU), 1, lines_a, 40, 16, 0, 1);
    maint_stream(role_port(PROFILE_BULK), 1, lines_a, 40, 16, 8, 1);
    maint_stream(role_port(PROFILE_ISP), 2, lines_b, 40, 16, 16, 1);
    maint_stream(role_port(PROFILE_NPU), 2, lines_b, 40, 16, 24, 1);
  join_none
  repeat (6000) @(posedge clk);
  $display("reclaim_mask: before the change partition 1 has %0d lines in ways 4 to 7",
           lines_in_ways(1, 16'h00F0));
  require(lines_in_ways(1, 16'h00F0) != 0,
          "reclaim_mask: partition 1 has no line in the ways it is about to lose");

  way_mask[1] = 16'h000F;
  read_gen(gen);
  model.maint.start_reclaim(way_mask, cycle);
  set_partitions(8'b0000_0010, way_mask, policy);
  reclaim_wait("reclaim_mask", gen);
  require(model.maint.lines_dropped != 0, "reclaim_mask: the reclaim walk dropped no line");

  repeat (4000) @(posedge clk);
  model.maint.check_masks(way_mask, "traffic after the reclaim walk");
  stop_streams();
  model.maint.check_masks(way_mask, "the end of the traffic");
  readback_sweep();
endtask

// ============================================================================
// Partitioning turned on under traffic
// ============================================================================

// All eight partitions allocate in all ways with partitioning off, two per
// port, until each partition has lines spread over the ways.  Then each
// partition is given two ways of its own and partitioning is turned on at
// once, under traffic.  The reclaim walk must leave every line in a way its
// owner may use, and from the end of the drain no request of one partition
// may evict another's line.
task automatic test_reclaim_part_en();
  int unsigned way_mask[NUM_PARTS];
  int unsigned policy  [NUM_PARTS];
  int unsigned gen;
  line_addr_t  lines   [$];
  int          fewest = MAX_WAYS;
  maint_setup();
  set_memories(20, 80, 90, 5);
  set_requesters(100, 0, 0);
  full_masks(way_mask);
  foreach (policy[p]) policy[p] = policy_word(1, 1, p % 3);
  set_partitions(8'hFF, way_mask, policy);
  wait_maint_idle();
  line_block(line_of(40'h00_a000_0000), NUM_SLICES * NUM_SETS * MAX_WAYS * 3 / 2, lines);

  for (int p = 0; p < NUM_PORTS; p++) begin
    automatic int port = p;
    fork
      maint_stream(port, port, lines, 40, 16, 8 * port, 1, port + 4);
    join_none
  end
  repeat (8000) @(posedge clk);
  for (int p = 0; p < NUM_PARTS; p++) begin
    if (ways_of_partition(p) < fewest) fewest = ways_of_partition(p);
  end
  $display("reclaim_part_en: every partition holds lines in at least %0d ways", fewest);
  require(fewest >= 12, $sformatf(
          "reclaim_part_en: a partition holds lines in only %0d ways before the change", fewest));

  // Two ways per partition and partitioning on, back to back
  foreach (way_mask[p]) way_mask[p] = 16'h3 << (2 * p);
  read_gen(gen);
  model.maint.start_reclaim(way_mask, cycle);
  for (int p = 0; p < NUM_PARTS; p++) begin
    apb_write(mnd_part_reg(p, regs("MND_PART_WAY_MASK")), way_mask[p]);
  end
  apb_write(regs("MND_COMMIT"), 8'hFF);
  apb_write(regs("MND_EPOCH_ADVANCE"), 8'hFF);
  apb_write(regs("MND_CTRL"), regs("MND_CTRL_PART_EN"));
  reclaim_wait("reclaim_part_en", gen);
  require(model.maint.lines_dropped != 0, "reclaim_part_en: the reclaim walk dropped no line");

  repeat (6000) @(posedge clk);
  model.maint.check_masks(way_mask, "traffic after the reclaim walk");
  stop_streams();
  readback_sweep();
endtask

// ============================================================================
// Remap over dirty lines
// ============================================================================

function automatic mnd_region_t region_entry(bit enable, bit pinned, int slice, addr_t base,
                                             int pages);
  mnd_region_t entry = '0;
  entry.enable = enable;
  entry.pinned = pinned;
  entry.slice  = SLICE_W'(slice);
  entry.base   = (ADDR_W - 12)'(base >> 12);
  entry.limit  = (ADDR_W - 12)'((base >> 12) + pages - 1);
  return entry;
endfunction

function automatic int unsigned region_ctrl(mnd_region_t entry);
  return (entry.enable ? regs("MND_REGION_CTRL_ENABLE") : 0) |
      (entry.pinned ? regs("MND_REGION_CTRL_PINNED") : 0) |
      (int'(entry.slice) << regs("MND_REGION_CTRL_SLICE_SHIFT"));
endfunction

// Outcome of the last remap_apply, as the model predicted and the block showed
bit remap_refused;

// Write the shadow entry, tell the model, start the remap and wait for its
// end.  Traffic is idle, so the model takes the new table at once, and takes
// the old one back when a poison table holds a line of either range.
task automatic remap_apply(string name, int region, mnd_region_t entry);
  int unsigned ctrl = region_ctrl(entry);
  mnd_region_t old_entry = model.regions[region];
  int unsigned status;
  int unsigned value;
  longint      start;
  apb_write(mnd_region_reg(region, regs("MND_REGION_START")), int'(entry.base));
  apb_write(mnd_region_reg(region, regs("MND_REGION_LIMIT")), int'(entry.limit));
  apb_write(mnd_region_reg(region, regs("MND_REGION_CTRL")), ctrl);
  model.maint.start_remap(old_entry, entry, cycle);
  model.regions[region] = entry;
  apb_write(regs("MND_REMAP_CTRL"), regs("MND_REMAP_CTRL_START") | region);
  start = cycle;
  do begin
    apb_read(regs("MND_STATUS"), status);
    if (cycle - start > 4 * model.bound) begin
      tb_error($sformatf("%s: REMAP_BUSY still high %0d cycles after START", name, cycle - start));
      break;
    end
  end while ((status & regs("MND_STATUS_REMAP_BUSY")) != 0);
  $display("%s: remap of region %0d ran %0d cycles", name, region, cycle - start);
  model.maint.finish(NUM_SLICES, NUM_SETS, cycle);

  // Refusal
  remap_refused = model.poisoned_in_range(old_entry) || model.poisoned_in_range(entry);
  if (remap_refused) begin
    model.regions[region] = old_entry;
    ctrl = region_ctrl(old_entry);
  end
  apb_read(regs("MND_REMAP_CTRL"), value);
  require(((value & regs("MND_REMAP_CTRL_REFUSED")) != 0) == remap_refused, $sformatf(
          "%s: REMAP_CTRL %08h after the remap, model expects REFUSED %0b", name, value,
          remap_refused));
  apb_read(mnd_region_reg(region, regs("MND_REGION_ACTIVE_CTRL")), value);
  require(value == ctrl, $sformatf("%s: ACTIVE_CTRL %08h after the remap, expected %08h", name,
                                   value, ctrl));
endtask

// Lines of a buffer made dirty from the ISP port and partly read back
task automatic dirty_buffer(line_addr_t lines[$]);
  line_addr_t some[$];
  touch_lines(role_port(PROFILE_ISP), 2, lines, 1'b1, 5);
  foreach (lines[i]) if (i % 4 == 0) some.push_back(lines[i]);
  touch_lines(role_port(PROFILE_NPU), 2, some, 1'b0, 5);
endtask

// After a remap: new data into half the lines through the new slice, reads
// of the rest, then a clean and a clean-invalidate of the buffer in every
// slice.  A stale copy left in the old slice would be written back over the
// newer data, so memory must then equal the reference image line for line,
// and the final reads return the last write.
task automatic remap_verify(string name, line_addr_t lines[$]);
  line_addr_t even[$];
  line_addr_t odd [$];
  foreach (lines[i]) begin
    if (i % 2 == 0) even.push_back(lines[i]);
    else odd.push_back(lines[i]);
    model.maint.watch(lines[i]);
  end
  touch_lines(role_port(PROFILE_ISP), 2, even, 1'b1, 6);
  touch_lines(role_port(PROFILE_NPU), 2, odd, 1'b0, 6);
  maint_run({name, " clean"}, MAINT_CLEAN, MAINT_BY_RANGE, lines[0], lines[$]);
  maint_run({name, " clean-invalidate"}, MAINT_CLEAN_INV, MAINT_BY_RANGE, lines[0], lines[$]);
  check_memory_lines(name, lines);
  touch_lines(role_port(PROFILE_CPU), 1, lines, 1'b0, 7);
endtask

// Three remaps over dirty lines, each region eight pages so its lines cover
// every set: a hashed region pinned to a slice, the pinned region moved to
// another slice, and a region moved onto a buffer that was hashed because no
// region covered it.  The clean step must write every dirty line of both
// ranges back before the new entry goes live.
task automatic test_remap_dirty();
  addr_t      buffer_a = 40'h00_b100_0000;
  addr_t      buffer_b = 40'h00_b200_0000;
  addr_t      buffer_c = 40'h00_b300_0000;
  int         pages = 8;
  int         first_slice = NUM_SLICES - 1;
  line_addr_t lines_a[$];
  line_addr_t lines_c[$];
  maint_setup();
  set_memories(20, 60, 100, 0);
  set_requesters(100, 0, 0);
  line_block(line_of(buffer_a), pages * 64, lines_a);
  line_block(line_of(buffer_c), pages * 64, lines_c);

  // Hashed to pinned
  remap_apply("remap_dirty set up hashed", 2, region_entry(1, 0, 0, buffer_a, pages));
  dirty_buffer(lines_a);
  remap_apply("remap_dirty hashed to pinned", 2, region_entry(1, 1, first_slice, buffer_a, pages));
  remap_verify("remap_dirty hashed to pinned", lines_a);

  // Pinned to another pinned slice
  dirty_buffer(lines_a);
  remap_apply("remap_dirty pinned to pinned", 2, region_entry(1, 1, 0, buffer_a, pages));
  remap_verify("remap_dirty pinned to pinned", lines_a);

  // A hashed buffer newly covered
  remap_apply("remap_dirty set up region 5", 5, region_entry(1, 1, first_slice, buffer_b, pages));
  dirty_buffer(lines_c);
  remap_apply("remap_dirty new range", 5, region_entry(1, 1, first_slice, buffer_c, pages));
  remap_verify("remap_dirty new range", lines_c);
  readback_sweep();
endtask

// Remap whose shadow entry is disabled over pages that hold dirty hashed
// lines.  Only the old range may be cleaned, so the lines of the disabled
// entry's pages must keep their data in the cache: memory still holds what it
// held before the remap, and every later read of them hits.
task automatic remap_disabled_check(string name, int region, addr_t buffer, int pages);
  int         port = role_port(PROFILE_NPU);
  line_addr_t lines[$];
  line_data_t old_values[$];
  mnd_axi_txn reads[$];
  int         clean = 0;
  int         written = 0;
  int         missed = 0;
  line_block(line_of(buffer), pages * 64, lines);

  // Dirty lines in the pages the shadow entry names
  touch_lines(role_port(PROFILE_ISP), 2, lines, 1'b1, 5);
  foreach (lines[i]) begin
    line_data_t held = get_memory(model.memory_port_of(lines[i])).peek(lines[i]);
    old_values.push_back(held);
    if (held == model.read_line(lines[i])) clean++;
  end
  require(clean == 0, $sformatf("%s: %0d of %0d lines not dirty before the remap", name, clean,
                                lines.size()));

  // Remap with the shadow entry disabled
  remap_apply(name, region, region_entry(0, 1, NUM_SLICES - 1, buffer, pages));
  require(!remap_refused, $sformatf("%s: the remap was refused", name));

  // No write-back of the disabled pages.  A walk sent after the release
  // would write back later, so memory is read once that could have happened.
  repeat (1000) @(posedge clk);
  foreach (lines[i]) begin
    if (get_memory(model.memory_port_of(lines[i])).peek(lines[i]) != old_values[i]) begin
      if (written++ < 4) begin
        tb_error($sformatf("%s: line %09h of the disabled entry was written back by the remap",
                           name, lines[i]));
      end
    end
  end
  if (written > 4) tb_error($sformatf("%s: %0d further lines written back", name, written - 4));

  // Reads still hit
  foreach (lines[i]) begin
    mnd_axi_master_state master = get_master(port);
    mnd_axi_txn          txn = make_line_read(addr_of(lines[i]), 6, 2);
    while (master.pending >= 24) @(posedge clk);
    master.send(txn);
    reads.push_back(txn);
  end
  wait_all_idle();
  foreach (reads[i]) begin
    if (!reads[i].done) tb_error($sformatf("%s: read of line %09h never completed", name, lines[i]));
    else if (!read_was_hit(port, reads[i]) && missed++ < 4) begin
      tb_error($sformatf("%s: read of line %09h missed after the remap", name, lines[i]));
    end
  end
  if (missed > 4) tb_error($sformatf("%s: %0d further reads missed", name, missed - 4));

  // Data written back once asked for
  maint_run({name, " clean-invalidate"}, MAINT_CLEAN_INV, MAINT_BY_RANGE, lines[0], lines[$]);
  check_memory_lines(name, lines);
endtask

// Region 4 is remapped twice onto disabled shadow entries.  First from a
// disabled active entry, so neither range is enabled.  Then from an enabled
// pinned entry whose own dirty lines must still be cleaned.
task automatic test_remap_disabled();
  addr_t      buffer_a = 40'h00_b400_0000;
  addr_t      buffer_b = 40'h00_b500_0000;
  addr_t      buffer_c = 40'h00_b600_0000;
  int         pages = 2;
  line_addr_t lines_b[$];
  maint_setup();
  set_memories(20, 60, 100, 0);
  set_requesters(100, 0, 0);

  // Both entries disabled
  remap_disabled_check("remap_disabled from disabled", 4, buffer_a, pages);

  // Old entry enabled and dirty
  remap_apply("remap_disabled set up", 4, region_entry(1, 1, 0, buffer_b, pages));
  line_block(line_of(buffer_b), pages * 64, lines_b);
  dirty_buffer(lines_b);
  foreach (lines_b[i]) model.maint.watch(lines_b[i]);
  remap_disabled_check("remap_disabled from enabled", 4, buffer_c, pages);
  check_memory_lines("remap_disabled old range", lines_b);
  readback_sweep();
endtask

// ============================================================================
// Critical read hits under load with walks or misses
// ============================================================================

int unsigned load_misses;
int unsigned load_written_back;

// Same method as lat_loaded (section 12.3).  With walks set, partition walks
// (CLEAN of partitions 0, 2 and 1 in turn) run back to back through the whole
// measurement, and only reads accepted while one ran are counted.
task automatic loaded_measure(string name, int unsigned lines, int unsigned warm_lines,
                              bit warm_write, bit walks);
  int     cpu = role_port(PROFILE_CPU);
  int     npu = role_port(PROFILE_NPU);
  int     samples[$];
  int     minimum = 5000;
  int     walk_count = 0;
  int     first_summary;
  longint start;
  longint stop;
  longint windows_start[$];
  longint windows_stop[$];
  bit     walking = 1'b0;
  int unsigned written_back = 0;
  int unsigned misses;
  void'($value$plusargs("LOAD_SAMPLES=%d", minimum));
  prefetch_rerun_setup();
  load_lines = lines;
  set_memories(58, 58, 100, 0);
  set_requesters(100, 0, 0);

  // Warm-up of the top warm_lines lines, 4 KiB per burst
  for (int line = load_lines - warm_lines; line < load_lines; line += 64) begin
    int port = (line / 64) % NUM_PORTS;
    mnd_axi_master_state master = get_master(port);
    while (master.pending >= 2) @(posedge clk);
    master.send(make_txn(warm_write, load_base + addr_t'(line * LINE_BYTES), 127, 5, BURST_INCR,
                         (line / 64) % 16, 0));
  end
  wait_all_idle();
  for (int m = 0; m < NUM_MEM_PORTS; m++) written_back -= get_memory(m).writes;
  misses = model.outcome_count(0, SER_MISS_ALLOC);

  first_summary = model.reads_done.size();
  start = cycle;
  stop_traffic = 1'b0;
  for (int p = 0; p < NUM_PORTS; p++) begin
    automatic int port = p;
    automatic int partition = port == cpu ? 1 : (port == npu ? 2 : 0);
    fork
      load_port(port, partition, port == cpu);
    join_none
  end
  if (walks) begin
    fork
      while (!stop_traffic) begin
        int partition = walk_count % 3 == 0 ? 0 : (walk_count % 3 == 1 ? 2 : 1);
        maint_launch(MAINT_CLEAN, MAINT_BY_PART, '0, '0, partition);
        windows_start.push_back(cycle);
        maint_wait($sformatf("%s walk %0d", name, walk_count), 1'b0);
        windows_stop.push_back(cycle);
        walk_count++;
      end
    join_none
  end
  for (int scanned = first_summary; samples.size() < minimum && cycle - start < minimum * 20;) begin
    repeat (500) @(posedge clk);
    for (; scanned < model.reads_done.size(); scanned++) begin
      read_summary_t done = model.reads_done[scanned];
      bit counted = done.port == cpu && done.all_hit;
      if (walks && counted) begin
        counted = 1'b0;
        foreach (windows_start[w]) begin
          if (done.accept_cycle >= windows_start[w] &&
              (w >= windows_stop.size() || done.first_cycle <= windows_stop[w]))
            counted = 1'b1;
        end
      end
      if (counted) samples.push_back(int'(done.first_cycle - done.accept_cycle));
    end
  end
  stop = cycle;
  stop_traffic = 1'b1;
  wait fork;
  stop_traffic = 1'b0;
  wait_all_idle();
  for (int m = 0; m < NUM_MEM_PORTS; m++) written_back += get_memory(m).writes;
  misses = model.outcome_count(0, SER_MISS_ALLOC) - misses;
  load_misses = misses;
  load_written_back = written_back;

  $display("%s: %0d critical read hits over %0d cycles, %0d walks, %0d read line misses, %0d memory writes",
           name, samples.size(), stop - start, walk_count, misses, written_back);
  require(samples.size() >= minimum, $sformatf(
          "%s: %0d critical read hits measured, at least %0d needed", name, samples.size(), minimum));
  if (walks) require(walk_count != 0, $sformatf("%s: no partition walk completed", name));
  report_target({name, "_critical_hit_latency_p999"}, percentile(samples, 999), 32);
  report_target({name, "_critical_hit_latency_max"}, max_of(samples), 48);
endtask

// Unloaded figures first, then the loaded run with partition walks
task automatic test_lat_maint();
  test_lat_unloaded();
  wait_maint_idle();
  loaded_measure("lat_maint", 32768, 32768, 1'b0, 1'b1);
endtask

// Random lines over twice the capacity with one write in three, so about
// half the reads miss.  The warm-up writes half a capacity's worth of the
// footprint, so the cache starts half full of dirty lines and the misses of
// the measurement write dirty victims back.
task automatic test_lat_loaded_miss();
  int unsigned capacity = NUM_SLICES * NUM_SETS * MAX_WAYS;
  int unsigned hits;
  maint_setup();
  hits = model.outcome_count(0, SER_HIT);
  loaded_measure("lat_loaded_miss", 2 * capacity, capacity / 2, 1'b1, 1'b0);
  hits = model.outcome_count(0, SER_HIT) - hits;
  require(load_misses * 3 > hits && hits * 3 > load_misses, $sformatf(
          "lat_loaded_miss: %0d read line misses against %0d hits, not about half", load_misses,
          hits));
  require(load_written_back * 4 > load_misses, $sformatf(
          "lat_loaded_miss: %0d memory writes for %0d read line misses, few dirty victims",
          load_written_back, load_misses));
endtask

// ============================================================================
// Remap over a poisoned line
// ============================================================================

// A remap over a line in a poison table is refused and leaves the old
// mapping, under which reads still answer SLVERR (section 6.8).  A full-line
// write clears the entry, and the same remap then applies and the line
// reads OKAY with the written data through the new slice.
task automatic remap_poison_retry(string where, int region, line_addr_t victim, int old_slice,
                                  mnd_region_t entry);
  remap_apply(where, region, entry);
  require(remap_refused, $sformatf("%s: model did not refuse the remap over line %09h", where,
                                   victim));
  read_line_now(2, victim, ANY_WAY_PART, RESP_SLVERR, {where, " after the refused remap"});
  check_err_state({where, " after the refused remap"});

  write_line_now(1, victim, ANY_WAY_PART);
  require(!model.is_poisoned(old_slice, victim), $sformatf(
          "%s: full-line write left line %09h poisoned in the model", where, victim));
  remap_apply({where, " again"}, region, entry);
  require(!remap_refused, $sformatf("%s: second remap refused", where));
  require(model.slice_of(victim) == int'(entry.slice), $sformatf(
          "%s: line %09h not mapped to slice %0d after the remap", where, victim, entry.slice));
  read_line_now(2, victim, ANY_WAY_PART, RESP_OKAY, {where, " after the remap"});
  check_err_state({where, " after the remap"});
endtask

// A dirty line with an uncorrectable word is evicted and poisoned in its
// hashed slice, and a remap would then pin its page to another slice.
task automatic test_remap_poison();
  for (int round = 0; round < 2; round++) begin
    string       where = $sformatf("remap_poison round %0d", round);
    line_addr_t  lines[$];
    line_addr_t  victim;
    int          old_slice = round % NUM_SLICES;
    int          new_slice = (round + 1) % NUM_SLICES;
    if (round == 0) ecc_setup();
    fresh_set_lines(old_slice, 11 + round, 2, lines);
    victim = lines[0];
    place_in_way0(victim, 1'b1, where);
    inject_double(victim, 0, round % BEATS, 0);
    write_line_now(1, lines[1], ONE_WAY_PART);
    require(model.is_poisoned(old_slice, victim), $sformatf(
            "%s: model did not poison line %09h", where, victim));
    read_line_now(2, victim, ANY_WAY_PART, RESP_SLVERR, {where, " before the remap"});
    check_err_state({where, " before the remap"});
    clear_err_state();
    remap_poison_retry(where, round, victim, old_slice,
                       region_entry(1'b1, 1'b1, new_slice, addr_of(victim) & ~addr_t'(12'hFFF), 1));
  end
endtask

// The dirty line with an uncorrectable word stays cached, so the remap's own
// clean step writes it back and poisons it.  The apply step must see that
// entry.  Round 0 has the line in the new range, round 1 in the old range.
// A line poisoned outside both ranges stays in slice 1's table throughout,
// and must not stop the remaps that clear the victim's entry first.
task automatic test_remap_poison_clean();
  line_addr_t bystanders[$];
  ecc_setup();
  fresh_set_lines(1, 31, 2, bystanders);
  place_in_way0(bystanders[0], 1'b1, "remap_poison_clean bystander");
  inject_double(bystanders[0], 0, 1, 0);
  write_line_now(1, bystanders[1], ONE_WAY_PART);
  require(model.is_poisoned(1, bystanders[0]), $sformatf(
          "remap_poison_clean: model did not poison line %09h", bystanders[0]));
  check_err_state("remap_poison_clean bystander");
  clear_err_state();

  for (int round = 0; round < 2; round++) begin
    string       where = $sformatf("remap_poison_clean round %0d", round);
    line_addr_t  lines[$];
    line_addr_t  victim;
    int          old_slice;
    int          region = 4 + round;
    addr_t       page;
    fresh_set_lines(0, 21 + round, 1, lines);
    victim = lines[0];
    require((victim >> 6) != (bystanders[0] >> 6) && (victim >> 6) + 256 != (bystanders[0] >> 6),
            $sformatf("%s: line %09h shares a page with the poisoned line %09h", where, victim,
                      bystanders[0]));
    if (round == 1) begin
      // The page is pinned first, so that the remap moves it out of the old range
      page = addr_of(victim) & ~addr_t'(12'hFFF);
      remap_apply({where, " pin"}, region, region_entry(1'b1, 1'b1, 1, page, 1));
      require(!remap_refused, $sformatf("%s: pinning remap refused", where));
    end
    old_slice = model.slice_of(victim);
    page = addr_of(victim) & ~addr_t'(12'hFFF);
    place_in_way0(victim, 1'b1, where);
    inject_double(victim, 0, (round + 1) % BEATS, 0);
    require(!model.is_poisoned(old_slice, victim), $sformatf(
            "%s: line %09h poisoned before the remap", where, victim));
    clear_err_state();
    if (round == 0) begin
      remap_apply(where, region, region_entry(1'b1, 1'b1, (old_slice + 1) % NUM_SLICES, page, 1));
    end else begin
      // A disjoint page, so the victim's page goes back to hashing
      remap_apply(where, region, region_entry(1'b1, 1'b1, old_slice, page + 64'h10_0000, 1));
    end
    require(model.is_poisoned(old_slice, victim), $sformatf(
            "%s: clean step did not poison line %09h in the model", where, victim));
    require(remap_refused, $sformatf("%s: model did not refuse the remap", where));
    read_line_now(2, victim, ANY_WAY_PART, RESP_SLVERR, {where, " after the refused remap"});
    check_err_state({where, " after the refused remap"});
    clear_err_state();
    write_line_now(1, victim, ANY_WAY_PART);
    require(!model.is_poisoned(old_slice, victim), $sformatf(
            "%s: full-line write left line %09h poisoned in the model", where, victim));
    if (round == 0) begin
      remap_apply({where, " again"}, region, region_entry(1'b1, 1'b1, (old_slice + 1) % NUM_SLICES,
                                                         page, 1));
    end else begin
      remap_apply({where, " again"}, region, region_entry(1'b1, 1'b1, old_slice,
                                                         page + 64'h10_0000, 1));
    end
    require(!remap_refused, $sformatf("%s: second remap refused", where));
    read_line_now(2, victim, ANY_WAY_PART, RESP_OKAY, {where, " after the remap"});
    check_err_state({where, " after the remap"});
  end
  require(model.is_poisoned(1, bystanders[0]), $sformatf(
          "remap_poison_clean: line %09h left the model's table", bystanders[0]));
  read_line_now(2, bystanders[0], ANY_WAY_PART, RESP_SLVERR, "remap_poison_clean bystander");
endtask

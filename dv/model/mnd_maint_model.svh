// ============================================================================
// mnd_maint_model.svh : maintenance visits in the reference model
// ============================================================================

typedef class mnd_ref_model;

// Line held in one way, as the allocations in the records show it
typedef struct {
  line_addr_t line;
  int         owner;
} maint_resident_t;

class mnd_maint_model;
  mnd_ref_model          model;

  // ==========================================================================
  // Residency and memory values
  // ==========================================================================

  // Key of a way: (slice * MAX_SETS + set) * MAX_WAYS + way
  maint_resident_t       resident       [int unsigned];
  int unsigned           where          [ line_addr_t];

  // Value the memory holds or will hold once queued writes land, kept for
  // lines in the cache; a line outside the cache has the image's value
  line_data_t            committed      [ line_addr_t];

  // Lines in the cache a write request reached since their allocation or
  // write-back, which the block holds dirty even when no byte changed
  bit                    written        [ line_addr_t];

  // Lines invalidated at a visit and not allocated since, with the cycle
  longint                dropped_at     [ line_addr_t];

  // Versions of watched lines, oldest first, and the newest version at the
  // clean visit of the running operation
  line_data_t            versions       [ line_addr_t] [$];
  int                    visit_version  [ line_addr_t];

  // ==========================================================================
  // Operation running
  // ==========================================================================

  typedef enum int {
    WALK_NONE,
    WALK_MAINT,
    WALK_RECLAIM,
    WALK_REMAP
  } walk_e;

  walk_e                 walk;
  mnd_maint_op_e         op;
  mnd_maint_kind_e       kind;
  line_addr_t            base;
  line_addr_t            limit;
  int                    part;
  int                    sel_slice;
  int                    sel_set;
  int                    sel_way;
  int unsigned           masks          [      NUM_PARTS];
  logic       [ADDR_W-12-1:0] page_lo   [             2];
  logic       [ADDR_W-12-1:0] page_hi   [             2];
  bit                    page_on        [             2];
  longint                start_cycle;
  int unsigned           visited        [int unsigned];
  longint                visit_cycle    [int unsigned];

  // Dirty lines found at the first record of their set, by way, until their
  // write-back record
  line_addr_t            awaiting_write [int unsigned];

  // Statistics of the last operation
  int unsigned           records;
  int unsigned           lines_visited;
  int unsigned           lines_dropped;
  int unsigned           lines_written;
  int unsigned           unseen_written;
  int unsigned           dirty_lost;
  int unsigned           unknown_records;

  // Set of a walk that was visited more often than its lines allow, which
  // ends the test, since a walk that restarts keeps producing records
  bit                    runaway;
  int unsigned           unknown_visits [int unsigned];

  function new(mnd_ref_model owner);
    model = owner;
    walk  = WALK_NONE;
    runaway = 1'b0;
    clear_stats();
  endfunction

  function void clear_stats();
    records       = 0;
    lines_visited = 0;
    lines_dropped = 0;
    dirty_lost    = 0;
    visited.delete();
    visit_cycle.delete();
    awaiting_write.delete();
    lines_written  = 0;
    unseen_written = 0;
  endfunction

  function int unsigned way_key(int slice, int set, int way);
    return (slice * MAX_SETS + set) * MAX_WAYS + way;
  endfunction

  function line_data_t committed_value(line_addr_t line);
    if (where.exists(line) && committed.exists(line)) return committed[line];
    return model.read_line(line);
  endfunction

  // ==========================================================================
  // Start of an operation, told by the test that started it
  // ==========================================================================

  function void start_maint(mnd_maint_op_e operation, mnd_maint_kind_e selection,
                            line_addr_t first, line_addr_t last, int partition, int slice,
                            int set, int way, longint cycle);
    check_idle("a maintenance operation");
    clear_stats();
    walk        = WALK_MAINT;
    op          = operation;
    kind        = selection;
    base        = first;
    limit       = last;
    part        = partition;
    sel_slice   = slice;
    sel_set     = set;
    sel_way     = way;
    start_cycle = cycle;
    visit_version.delete();
  endfunction

  // Reclaim walk: every line in a way outside its owner's active mask
  function void start_reclaim(int unsigned active_masks[NUM_PARTS], longint cycle);
    check_idle("a reclaim walk");
    clear_stats();
    walk        = WALK_RECLAIM;
    op          = MAINT_CLEAN_INV;
    masks       = active_masks;
    start_cycle = cycle;
    visit_version.delete();
  endfunction

  // Remap clean step: every line of the old and the new page range
  function void start_remap(mnd_region_t old_entry, mnd_region_t new_entry, longint cycle);
    check_idle("a remap clean step");
    clear_stats();
    walk        = WALK_REMAP;
    op          = MAINT_CLEAN_INV;
    page_on[0]  = old_entry.enable;
    page_lo[0]  = old_entry.base;
    page_hi[0]  = old_entry.limit;
    page_on[1]  = new_entry.enable;
    page_lo[1]  = new_entry.base;
    page_hi[1]  = new_entry.limit;
    start_cycle = cycle;
    visit_version.delete();
  endfunction

  function void check_idle(string what);
    if (walk != WALK_NONE) begin
      tb_error($sformatf("model: %s started while the walk of %s still runs", what, walk.name()));
    end
  endfunction

  // Lines whose memory value is checked after a clean
  function void watch(line_addr_t line);
    if (versions.exists(line)) return;
    versions[line].push_back(model.read_line(line));
  endfunction

  // ==========================================================================
  // Requests
  // ==========================================================================

  // Before the image takes the record's write
  function void before_request(int slice, mnd_ser_t rec, longint cycle);
    int unsigned key = way_key(slice, model.set_of(rec.line), int'(rec.way));
    if (rec.outcome == SER_HIT && dropped_at.exists(rec.line)) begin
      tb_error($sformatf(
               "model: %s of line %09h hit in slice %0d way %0d at cycle %0d, the line was invalidated at cycle %0d and not allocated since",
               rec.write ? "write" : "read",
               rec.line,
               slice,
               rec.way,
               cycle,
               dropped_at[rec.line]
               ));
    end
    if (rec.write && (rec.outcome == SER_HIT || rec.outcome == SER_MISS_MERGE)) begin
      written[rec.line] = 1'b1;
    end
    if (rec.outcome != SER_MISS_ALLOC) return;

    // The victim leaves the cache, written back if dirty, so a visit's wait
    // for its write-back ends even if the line comes back to the same way
    if (resident.exists(key) && resident[key].line != rec.line) begin
      line_addr_t victim = resident[key].line;
      if (awaiting_write.exists(key) && awaiting_write[key] == victim) awaiting_write.delete(key);
      if (where.exists(victim) && where[victim] == key) begin
        where.delete(victim);
        committed.delete(victim);
        written.delete(victim);
      end
    end
    if (rec.write) written[rec.line] = 1'b1;
    else written.delete(rec.line);
    resident[key].line  = rec.line;
    resident[key].owner = int'(rec.part);
    if (!where.exists(rec.line)) committed[rec.line] = model.read_line(rec.line);
    where[rec.line] = key;
    dropped_at.delete(rec.line);
  endfunction

  // After the image took the record's write
  function void after_request(int slice, mnd_ser_t rec);
    if (rec.op == OP_WRITE && versions.exists(rec.line)) begin
      versions[rec.line].push_back(model.read_line(rec.line));
    end
  endfunction

  // ==========================================================================
  // Visits
  // ==========================================================================

  function bit is_dirty(line_addr_t line);
    return where.exists(line) && committed_value(line) != model.read_line(line);
  endfunction

  function bit in_pages(line_addr_t line);
    logic [ADDR_W-12-1:0] page = (ADDR_W - 12)'(line >> (12 - LINE_OFFSET_W));
    for (int r = 0; r < 2; r++) begin
      if (page_on[r] && page >= page_lo[r] && page <= page_hi[r]) return 1'b1;
    end
    return 1'b0;
  endfunction

  function bit selects(int way, maint_resident_t entry);
    if (walk == WALK_RECLAIM) return !masks[entry.owner][way];
    if (walk == WALK_REMAP) return in_pages(entry.line);
    case (kind)
      MAINT_BY_RANGE: return entry.line >= base && entry.line <= limit;
      MAINT_BY_PART:  return entry.owner == part;
      default:        return way == sel_way;
    endcase
  endfunction

  // Records of a walk.  The first record of a set after the start visits
  // every selected line of the set: INVALIDATE drops them all, CLEAN leaves
  // the clean ones, and CLEAN_INV drops the clean ones.  Each dirty line is
  // written back at a record of its own (write set, line and way of the
  // line), which is its visit point, and CLEAN_INV drops it there.
  function void visit(int slice, mnd_ser_t rec, longint cycle);
    int          set = model.set_of(rec.line);
    int unsigned set_key = slice * MAX_SETS + set;
    bit          first;

    if (walk == WALK_NONE) begin
      // A walk the test did not announce, such as a reclaim after another
      // test's mask change; the set's ways are no longer known.  Since the
      // last APB write at most a reclaim walk, a second one, a remap's two
      // walks and a maintenance operation can run.
      unknown_records++;
      unknown_visits[set_key] = unknown_visits.exists(set_key) ? unknown_visits[set_key] + 1 : 1;
      if (unknown_visits[set_key] > 5 * model.lines.num_ways) begin
        tb_error($sformatf(
                 "model: walks nobody announced visited slice %0d set %0d %0d times since the last APB write, at cycle %0d",
                 slice,
                 set,
                 unknown_visits[set_key],
                 cycle
                 ));
        runaway = 1'b1;
      end
      for (int way = 0; way < MAX_WAYS; way++) forget(way_key(slice, set, way));
      return;
    end
    records++;
    first = !visited.exists(set_key);
    visited[set_key] = first ? 1 : visited[set_key] + 1;
    if (visited[set_key] > visit_limit()) begin
      tb_error($sformatf(
               "model: %s visited slice %0d set %0d %0d times at cycle %0d, at most %0d allowed",
               describe(),
               slice,
               set,
               visited[set_key],
               cycle,
               visit_limit()
               ));
      runaway = 1'b1;
    end
    visit_cycle[set_key] = cycle;
    check_record(slice, set, rec, cycle);
    if (walk == WALK_MAINT && kind == MAINT_BY_SET_WAY && (slice != sel_slice || set != sel_set))
      return;

    if (first) begin
      // Lines of the range outside the array: the clean waits for their
      // queued memory writes
      if (walk == WALK_MAINT && kind == MAINT_BY_RANGE && op != MAINT_INVALIDATE) begin
        foreach (versions[line]) begin
          if (line >= base && line <= limit && model.slice_of(line) == slice &&
              model.set_of(line) == set && !visit_version.exists(line)) begin
            visit_version[line] = versions[line].size() - 1;
          end
        end
      end

      for (int way = 0; way < MAX_WAYS; way++) begin
        int unsigned key = way_key(slice, set, way);
        line_addr_t  line;
        if (!resident.exists(key) || !selects(way, resident[key])) continue;
        line = resident[key].line;
        lines_visited++;
        if (op == MAINT_INVALIDATE) begin
          line_data_t kept = committed_value(line);
          if (kept != model.read_line(line)) dirty_lost++;
          model.mem[line] = kept;
          if (versions.exists(line)) versions[line].push_back(kept);
          drop(key, cycle);
        end else if (is_dirty(line) && !(rec.write && rec.line == line)) begin
          awaiting_write[key] = line;
        end else if (written.exists(line) && where.exists(line) &&
                     !(rec.write && rec.line == line)) begin
          // Written without a byte changing: the block may write it back at a
          // later visit, which memory does not tell apart, or drop it now
          if (versions.exists(line) && !visit_version.exists(line)) begin
            visit_version[line] = versions[line].size() - 1;
          end
        end else begin
          if (versions.exists(line) && !visit_version.exists(line)) begin
            visit_version[line] = versions[line].size() - 1;
          end
          if (op != MAINT_CLEAN && !(rec.write && rec.line == line)) drop(key, cycle);
        end
      end
    end

    if (rec.write) write_back(slice, set, rec, cycle);
  endfunction

  // Each visit writes back at most one dirty line, and the next visit of the
  // set looks only at the ways above it, so a walk visits a set at most once
  // per way.  A remap cleans two ranges, and a reclaim walk can be followed
  // by a second one for a change made while it ran.
  function int unsigned visit_limit();
    int unsigned walks = walk == WALK_MAINT ? 1 : 2;
    return walks * model.lines.num_ways;
  endfunction

  // A dirty line leaves through its own record.  A way whose content the
  // model lost to an unannounced walk is taken as the record says.
  function void write_back(int slice, int set, mnd_ser_t rec, longint cycle);
    int unsigned key = way_key(slice, set, int'(rec.way));
    line_addr_t  line = rec.line;
    if (!resident.exists(key) && !where.exists(line)) begin
      // The model saw the line as clean and dropped it at the first record
      if (dropped_at.exists(line) && dropped_at[line] >= start_cycle) return;
      unseen_written++;
      if (versions.exists(line)) visit_version[line] = versions[line].size() - 1;
      if (op != MAINT_CLEAN) dropped_at[line] = cycle;
      return;
    end
    if (!resident.exists(key) || resident[key].line != line) begin
      tb_error($sformatf(
               "model: %s wrote back line %09h from slice %0d way %0d at cycle %0d, where the records placed %s",
               describe(),
               line,
               slice,
               rec.way,
               cycle,
               resident.exists(key) ? $sformatf("line %09h", resident[key].line) :
                   $sformatf("no line, and the line in way %0d", where[line] % MAX_WAYS)
               ));
      return;
    end
    if (!selects(int'(rec.way), resident[key])) begin
      tb_error($sformatf(
               "model: %s wrote back line %09h of partition %0d from slice %0d way %0d at cycle %0d, which it does not select",
               describe(),
               line,
               resident[key].owner,
               slice,
               rec.way,
               cycle
               ));
      return;
    end
    awaiting_write.delete(key);
    lines_written++;
    if (versions.exists(line)) visit_version[line] = versions[line].size() - 1;
    committed[line] = model.read_line(line);
    written.delete(line);
    if (op != MAINT_CLEAN) drop(key, cycle);
  endfunction

  // Fields that every walk record carries
  function void check_record(int slice, int set, mnd_ser_t rec, longint cycle);
    string problem = "";
    if (rec.outcome != SER_OTHER) problem = $sformatf("outcome %0d", rec.outcome);
    else if (rec.write && op == MAINT_INVALIDATE) problem = "a write-back";
    else if (!rec.write && (rec.line >= line_addr_t'(model.num_sets) || rec.way != 0))
      problem = $sformatf("line %09h and way %0d without a write-back", rec.line, rec.way);
    else if (rec.port != 0 || rec.axi_id != 0 || rec.tag != 0 || rec.full || rec.stash)
      problem = "request fields";
    else if (walk == WALK_MAINT && int'(rec.part) != part)
      problem = $sformatf("partition %0d, MAINT_SEL.PART %0d", rec.part, part);
    else if (walk == WALK_MAINT && kind == MAINT_BY_SET_WAY && (slice != sel_slice || set != sel_set))
      problem = $sformatf("slice %0d set %0d, selected slice %0d set %0d", slice, set, sel_slice,
                          sel_set);
    if (problem != "") begin
      tb_error($sformatf("model: %s record in slice %0d at cycle %0d with %s", describe(), slice,
                         cycle, problem));
    end
  endfunction

  function void drop(int unsigned key, longint cycle);
    dropped_at[resident[key].line] = cycle;
    lines_dropped++;
    forget(key);
  endfunction

  // The way is invalid, so the next allocation into it evicts nothing
  // A fix-up that left its line out of the array, a failed fill or an
  // invalidation, so no visit finds it there
  function void fixup(int slice, mnd_ser_t rec);
    int unsigned key;
    if (!where.exists(rec.line) || model.lines.find(slice, rec.line) != null) return;
    key = where[rec.line];
    where.delete(rec.line);
    committed.delete(rec.line);
    written.delete(rec.line);
    if (resident.exists(key) && resident[key].line == rec.line) resident.delete(key);
  endfunction

  function void forget(int unsigned key);
    model.lines.forget_way(key / (MAX_SETS * MAX_WAYS), (key / MAX_WAYS) % MAX_SETS, key % MAX_WAYS);
    if (!resident.exists(key)) return;
    if (where.exists(resident[key].line) && where[resident[key].line] == key) begin
      where.delete(resident[key].line);
      committed.delete(resident[key].line);
      written.delete(resident[key].line);
    end
    resident.delete(key);
  endfunction

  // ==========================================================================
  // End of an operation
  // ==========================================================================

  // Called once the busy flag of the operation has fallen.  Every set the
  // operation selects was visited in every slice concerned, every watched
  // line cleaned at its visit holds that version or a newer one in memory,
  // and after a reclaim no line is left outside its owner's mask.
  function void finish(int num_slices, int num_sets, longint cycle);
    int missing = 0;
    for (int slice = 0; slice < num_slices; slice++) begin
      for (int set = 0; set < num_sets; set++) begin
        if (!needs_visit(slice, set)) continue;
        if (!visited.exists(slice * MAX_SETS + set)) begin
          if (missing++ < 4) begin
            tb_error($sformatf(
                     "model: %s ended at cycle %0d without visiting slice %0d set %0d",
                     describe(),
                     cycle,
                     slice,
                     set
                     ));
          end
        end
      end
    end
    if (missing > 4) tb_error($sformatf("model: %0d further sets not visited", missing - 4));

    foreach (visit_version[line]) begin
      line_data_t held = get_memory(model.memory_port_of(line)).peek(line);
      bit found = 1'b0;
      for (int k = visit_version[line]; k < versions[line].size(); k++) begin
        if (versions[line][k] == held) found = 1'b1;
      end
      if (!found) begin
        tb_error($sformatf(
                 "model: after %s line %09h in memory is not the version at its visit (%0d of %0d) or newer",
                 describe(),
                 line,
                 visit_version[line],
                 versions[line].size()
                 ));
      end
    end

    // A dirty line found at the visit and still in its way was never
    // written back, unless traffic evicted it meanwhile
    foreach (awaiting_write[key]) begin
      if (resident.exists(key) && resident[key].line == awaiting_write[key]) begin
        tb_error($sformatf(
                 "model: %s ended at cycle %0d with dirty line %09h still in slice %0d way %0d and no write-back record",
                 describe(),
                 cycle,
                 awaiting_write[key],
                 key / (MAX_SETS * MAX_WAYS),
                 key % MAX_WAYS
                 ));
      end
    end

    if (walk == WALK_RECLAIM) check_masks(masks, "the reclaim walk");
    $display("model: %s ended at cycle %0d: %0d records, %0d lines visited, %0d written back (%0d the records had not placed), %0d dropped, %0d dirty lines lost, %0d cleaned lines checked",
             describe(), cycle, records, lines_visited, lines_written + unseen_written,
             unseen_written, lines_dropped, dirty_lost, visit_version.num());
    walk = WALK_NONE;
  endfunction

  function bit needs_visit(int slice, int set);
    int unsigned sets = model.num_sets;
    if (walk == WALK_MAINT && kind == MAINT_BY_SET_WAY) return slice == sel_slice && set == sel_set;
    if (walk == WALK_MAINT && kind == MAINT_BY_RANGE) return range_visits(base, limit, set);

    // A remap cleans the pages of each enabled entry as a range
    if (walk == WALK_REMAP) begin
      for (int r = 0; r < 2; r++) begin
        line_addr_t first = line_addr_t'(page_lo[r]) << (12 - LINE_OFFSET_W);
        line_addr_t last = ((line_addr_t'(page_hi[r]) + 1) << (12 - LINE_OFFSET_W)) - 1;
        if (page_on[r] && range_visits(first, last, set)) return 1'b1;
      end
      return 1'b0;
    end
    return 1'b1;
  endfunction

  function bit range_visits(line_addr_t first, line_addr_t last, int set);
    int unsigned sets = model.num_sets;
    if (last < first) return 1'b0;
    if (last - first >= line_addr_t'(sets)) return 1'b1;
    return (set + sets - int'(first % sets)) % sets <= int'(last - first);
  endfunction

  // No line the records placed sits in a way outside its owner's mask
  function void check_masks(int unsigned active_masks[NUM_PARTS], string when);
    int shown = 0;
    foreach (resident[key]) begin
      int way = int'(key % MAX_WAYS);
      if (!active_masks[resident[key].owner][way]) begin
        if (shown++ < 8) begin
          tb_error($sformatf(
                   "model: after %s line %09h of partition %0d sits in way %0d (slice %0d set %0d), outside mask %04h",
                   when,
                   resident[key].line,
                   resident[key].owner,
                   way,
                   key / (MAX_SETS * MAX_WAYS),
                   (key / MAX_WAYS) % MAX_SETS,
                   active_masks[resident[key].owner]
                   ));
        end
      end
    end
  endfunction

  function string describe();
    case (walk)
      WALK_RECLAIM: return "the reclaim walk";
      WALK_REMAP:   return "the remap clean step";
      WALK_MAINT:   return $sformatf("%s by %s", op.name(), kind.name());
      default:      return "no walk";
    endcase
  endfunction

  // Cycle of the last visit of a line's set in its slice, or -1
  function longint visit_of(line_addr_t line);
    int unsigned set_key = model.slice_of(line) * MAX_SETS + model.set_of(line);
    return visit_cycle.exists(set_key) ? visit_cycle[set_key] : -1;
  endfunction

  // Lines of one partition the records placed in the cache
  function int count_owned(int partition);
    int count = 0;
    foreach (resident[key]) if (resident[key].owner == partition) count++;
    return count;
  endfunction

  function void reset();
    resident.delete();
    where.delete();
    committed.delete();
    written.delete();
    dropped_at.delete();
    versions.delete();
    visit_version.delete();
    unknown_visits.delete();
    walk = WALK_NONE;
  endfunction
endclass

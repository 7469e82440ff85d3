// ============================================================================
// mnd_pa_stream_model.sv : stream table reference model
// ============================================================================

package mnd_pa_stream_model_pkg;
  import mnd_pkg::*;

  localparam longint PAGE_LINES = 64'd1 << PAGE_LINES_W;
  // Cycles after an overtaking read in which the overtaken prefetch may still
  // be offered to the router (interface section 6.9)
  localparam longint OVERTAKE_CYCLES = 4;

  // ==========================================================================
  // Stream entry
  // ==========================================================================

  // One entry from its allocation to its replacement or clear. Every training
  // leaves a step in the history, so the checks can ask for the state that
  // the unit could have seen in a given cycle.
  class mnd_stream_entry;
    int     id;
    int     part;
    int     dir;
    int     steps;
    bit     confirmed;
    longint last;
    longint limit;
    longint born;
    longint confirm_line;
    // Last cycle in which one of its prefetches may first be offered, -1
    // while live; one offered by then stays offered until the router takes it
    longint last_ok = -1;

    longint step_cycle[$];
    longint step_last [$];
    longint step_limit[$];
    bit     step_conf [$];

    // Furthest line seen leaving for this entry
    longint issued_upto;
    int     accepted;
    int     skipped;

    function automatic void add_step(longint cycle);
      step_cycle.push_back(cycle);
      step_last.push_back(last);
      step_limit.push_back(limit);
      step_conf.push_back(confirmed);
    endfunction

    // Newest step trained at or before the cycle, -1 when none
    function automatic int step_at(longint cycle);
      for (int i = step_cycle.size() - 1; i >= 0; i--) begin
        if (step_cycle[i] <= cycle) return i;
      end
      return -1;
    endfunction

    // Cycle of the training that first put the line inside the issue limit
    function automatic longint issuable_from(longint line);
      foreach (step_cycle[i]) begin
        if (step_conf[i] && dir * (line - step_limit[i]) <= 0) return step_cycle[i];
      end
      return -1;
    endfunction

    function automatic string describe();
      return $sformatf("entry %0d (partition %0d, dir %0d, last %09h, limit %09h, confirmed %0b, issued to %09h)",
                       id, part, dir, last, limit, confirmed, issued_upto);
    endfunction
  endclass

  // ==========================================================================
  // Stream table of one port
  // ==========================================================================

  class mnd_stream_model;
    // Live entries of each partition, least recently used first
    mnd_stream_entry order  [NUM_PARTS][$];
    // Every entry whose prefetches may still be seen
    mnd_stream_entry entries[$];
    int              next_id = 0;

    // Figures of the run
    int              trainings = 0;
    int              allocations = 0;
    int              replacements = 0;
    int              advances = 0;
    int              double_steps = 0;
    int              jumps = 0;
    int              confirmations = 0;
    int              same_lines = 0;
    int              page_clamps = 0;
    int              page_crossings = 0;
    int              ambiguous = 0;
    int              gaps = 0;
    int              accepted = 0;
    // Prefetches offered three or four cycles after a read overtook them
    int              late_offers = 0;

    function automatic longint page_first(longint line);
      return line & ~(PAGE_LINES - 1);
    endfunction

    function automatic longint page_last(longint line);
      return page_first(line) + PAGE_LINES - 1;
    endfunction

    // Issue limit of an advance: distance lines on, not past the page
    function automatic longint issue_limit(longint line, int dir, int distance);
      longint target = line + dir * distance;
      if (dir > 0 && target > page_last(line)) begin
        page_clamps++;
        return page_last(line);
      end
      if (dir < 0 && target < page_first(line)) begin
        page_clamps++;
        return page_first(line);
      end
      return target;
    endfunction

    // 0: no match, 1: match, 2: depends on lines still in the queue. A
    // confirmed entry also takes a line ahead that it has already issued,
    // that is one not beyond its next-prefetch pointer. Lines seen leaving
    // lie behind the pointer, and the pointer never passes limit + 1.
    function automatic int line_matches(mnd_stream_entry entry, longint line);
      longint delta = line - entry.last;
      if (delta == 0) return 1;
      if (entry.dir == 0) return delta >= -2 && delta <= 2;
      if (entry.dir * delta >= 1 && entry.dir * delta <= 2) return 1;
      if (!entry.confirmed || entry.dir * delta < 0) return 0;
      if (entry.dir * (line - entry.issued_upto) <= 0) return 1;
      if (entry.dir * (line - entry.limit) >= 2) return 0;
      return 2;
    endfunction

    // Live entries of the partition that the line surely matches, and
    // whether the outcome depends on what the queue holds
    function automatic int match_count(int part, longint line, output bit unsure);
      int count = 0;
      unsure = 1'b0;
      for (int i = 0; i < order[part].size(); i++) begin
        int verdict = line_matches(order[part][i], line);
        if (verdict == 1) count++;
        if (verdict == 2) unsure = 1'b1;
      end
      return count;
    endfunction

    // Whether a line lies within span lines of an entry's last line or limit,
    // where a new entry would take lines of an old one
    function automatic bit near_entry(int part, longint line, longint span);
      for (int i = 0; i < order[part].size(); i++) begin
        longint low = order[part][i].last < order[part][i].limit ? order[part][i].last : order[part][i].limit;
        longint high = order[part][i].last < order[part][i].limit ? order[part][i].limit : order[part][i].last;
        if (line >= low - span && line <= high + span) return 1'b1;
      end
      return 1'b0;
    endfunction

    function automatic void touch(int part, mnd_stream_entry entry);
      for (int i = 0; i < order[part].size(); i++) begin
        if (order[part][i] == entry) begin
          order[part].delete(i);
          break;
        end
      end
      order[part].push_back(entry);
    endfunction

    // ------------------------------------------------------------------------
    // Training
    // ------------------------------------------------------------------------

    // A read line request of the partition that trains, issued by the splitter
    // in the given cycle, under the distance then in force
    function automatic void train(longint cycle, int part, longint line, int distance);
      mnd_stream_entry hit = null;
      int count = 0;
      trainings++;
      for (int i = 0; i < order[part].size(); i++) begin
        int verdict = line_matches(order[part][i], line);
        if (verdict == 2) ambiguous++;
        if (verdict == 1) begin
          count++;
          if (hit == null) hit = order[part][i];
        end
      end
      if (count > 1) ambiguous++;

      if (hit == null) begin
        if (order[part].size() == PF_ENTRIES_PER_PART) begin
          mnd_stream_entry victim = order[part].pop_front();
          // Replaced as if overtaken: offered at most four cycles after the read
          victim.last_ok = cycle + OVERTAKE_CYCLES;
          replacements++;
        end
        hit              = new();
        hit.id           = next_id++;
        hit.part         = part;
        hit.dir          = 0;
        hit.steps        = 0;
        hit.confirmed    = 1'b0;
        hit.last         = line;
        hit.limit        = line;
        hit.born         = cycle;
        hit.issued_upto  = line;
        hit.confirm_line = line;
        order[part].push_back(hit);
        entries.push_back(hit);
        allocations++;
      end else if (line == hit.last) begin
        touch(part, hit);
        same_lines++;
      end else begin
        touch(part, hit);
        if (hit.dir == 0) hit.dir = line > hit.last ? 1 : -1;
        if (hit.dir * (line - hit.last) == 2) double_steps++;
        if (hit.dir * (line - hit.last) > 2) jumps++;
        if (page_first(line) != page_first(hit.last)) page_crossings++;
        hit.last = line;
        if (hit.steps < 2) hit.steps++;
        if (hit.steps == 2 && !hit.confirmed) begin
          hit.confirmed    = 1'b1;
          hit.issued_upto  = line;
          hit.confirm_line = line;
          confirmations++;
        end
        if (hit.confirmed) hit.limit = issue_limit(line, hit.dir, distance);
        advances++;
      end
      hit.add_step(cycle);
    endfunction

    // Entries of a partition forgotten; their prefetches may be offered up to
    // and including last_ok
    function automatic void clear_part(int part, longint last_ok);
      for (int i = 0; i < order[part].size(); i++) order[part][i].last_ok = last_ok;
      order[part].delete();
    endfunction

    function automatic void clear_all(longint last_ok);
      for (int p = 0; p < NUM_PARTS; p++) clear_part(p, last_ok);
    endfunction

    // Forgotten entries are kept while a prefetch offered since the given
    // cycle may still be taken
    function automatic void prune(longint offered_since);
      for (int i = entries.size() - 1; i >= 0; i--) begin
        if (entries[i].last_ok >= 0 && entries[i].last_ok < offered_since - 16) entries.delete(i);
      end
    endfunction

    // ------------------------------------------------------------------------
    // A prefetch leaving the unit
    // ------------------------------------------------------------------------

    // The entry that may have issued the line, or null with the reason. All
    // cycles are those in which the prefetch was first offered to the router,
    // which it then stays until taken. A line counts against the state
    // trained two cycles before for its limit (the training register and the
    // table update). A read that overtook the line more than OVERTAKE_CYCLES
    // cycles before the offer must have discarded it.
    function automatic string verdict(mnd_stream_entry entry, longint offer, longint line);
      int     over_step = entry.step_at(offer - OVERTAKE_CYCLES - 1);
      int     now_step = entry.step_at(offer);
      longint passed = line - entry.dir;
      if (over_step >= 0 && entry.dir * (line - entry.step_last[over_step]) <= 0) begin
        int first = over_step;
        while (first > 0 && entry.dir * (line - entry.step_last[first-1]) <= 0) first--;
        return $sformatf("line %09h offered in cycle %0d, after the demand stream reached %09h in a read of cycle %0d, %s",
                         line, offer, entry.step_last[over_step], entry.step_cycle[first], entry.describe());
      end
      // Lines passed over must have been overtaken by then
      if (passed != entry.issued_upto && entry.dir * (passed - entry.step_last[now_step]) > 0) begin
        return $sformatf("line %09h left while line %09h was never sent and not overtaken, %s", line,
                         passed, entry.describe());
      end
      return "";
    endfunction

    function automatic mnd_stream_entry accept(longint offer, int part, longint line,
                                               output string why);
      mnd_stream_entry candidates[$];
      mnd_stream_entry found = null;
      longint          nearest;
      int              limit_step;
      why = "";
      foreach (entries[i]) begin
        mnd_stream_entry entry = entries[i];
        if (entry.part != part) continue;
        if (entry.last_ok >= 0 && offer > entry.last_ok) continue;
        limit_step = entry.step_at(offer - 2);
        if (limit_step < 0 || !entry.step_conf[limit_step]) continue;
        if (entry.dir * (line - entry.issued_upto) <= 0) continue;
        if (entry.dir * (line - entry.step_limit[limit_step]) > 0) continue;
        candidates.push_back(entry);
      end

      if (candidates.size() == 0) begin
        why = $sformatf("line %09h of partition %0d, offered in cycle %0d, matches no confirmed entry within its limit",
                        line, part, offer);
        foreach (entries[i]) begin
          if (entries[i].part == part) why = {why, "\n    ", entries[i].describe(),
              $sformatf(" last_ok %0d", entries[i].last_ok)};
        end
        return null;
      end

      // The nearest entry that may have sent the line
      foreach (candidates[i]) begin
        string text = verdict(candidates[i], offer, line);
        if (text == "" && (found == null ||
                           candidates[i].dir * (line - candidates[i].issued_upto) < nearest)) begin
          found   = candidates[i];
          nearest = found.dir * (line - found.issued_upto);
        end
        if (why == "") why = text;
      end
      if (found == null) return null;
      why = "";
      begin
        int step = found.step_at(offer - 3);
        if (step >= 0 && found.dir * (line - found.step_last[step]) <= 0) late_offers++;
      end

      if (nearest > 1) begin
        found.skipped += int'(nearest - 1);
        gaps++;
      end
      found.issued_upto = line;
      found.accepted++;
      accepted++;
      return found;
    endfunction

    // Live confirmed entries that still owe lines ahead of the demand stream
    function automatic int owed(output string text);
      int count = 0;
      text = "";
      for (int p = 0; p < NUM_PARTS; p++) begin
        for (int i = 0; i < order[p].size(); i++) begin
          mnd_stream_entry entry = order[p][i];
          if (!entry.confirmed) continue;
          if (entry.dir * (entry.limit - entry.last) > 0 &&
              entry.dir * (entry.limit - entry.issued_upto) > 0) begin
            count++;
            text = {text, "\n    ", entry.describe()};
          end
        end
      end
      return count;
    endfunction

    function automatic void report();
      $display("model: %0d trainings, %0d allocations, %0d replacements, %0d advances (%0d of two lines), %0d same-line",
               trainings, allocations, replacements, advances, double_steps, same_lines);
      $display("model: %0d confirmations, %0d advances over issued lines, %0d page clamps, %0d page crossings, %0d prefetches, %0d gaps",
               confirmations, jumps, page_clamps, page_crossings, accepted, gaps);
      $display("model: %0d prefetches offered three or four cycles after a read overtook them", late_offers);
    endfunction
  endclass

endpackage

// ============================================================================
// mnd_line_model.svh : line ownership, protection and eviction checks
// ============================================================================

// ============================================================================
// Settings and stamps
// ============================================================================

typedef struct {
  logic [MAX_WAYS-1:0] way_mask;
  bit                  read_alloc;
  bit                  write_alloc;
  bit                  stash_en;
  int                  prot_cap;
  int                  max_age;
} part_settings_t;

typedef struct {
  longint         cycle;
  part_settings_t cfg;
} settings_change_t;

typedef struct {
  longint cycle;
  bit     part_en;
} part_en_change_t;

typedef struct {
  longint cycle;
  bit     enable;
} pf_change_t;

// Cycles from the stamp of a prefetch to its leaving S5, at most
localparam longint PREFETCH_LIFE = 400;

// Settings a prefetch may carry.  A prefetch is stamped when its port issues
// it, which the records do not show, so every value in force since the
// oldest stamp that can still be in flight is a candidate.
typedef struct {
  logic [MAX_WAYS-1:0] way_mask_any;
  bit                  read_alloc_any;
  bit                  part_en_all;
  bit                  enable_any;
  bit                  known;
  longint              since;
} pf_stamp_view_t;

// Settings a line request was stamped with.  A field is known when every
// value the request may carry agrees.
typedef struct {
  part_settings_t cfg;
  bit             cfg_known;
  bit             part_en;
  bit             part_en_known;
} stamp_view_t;

typedef enum int {
  PROT_NONE,
  PROT_SET,
  PROT_UNKNOWN
} prot_state_e;

// ============================================================================
// One line held by a slice
// ============================================================================

class mnd_line_state;
  line_addr_t  line;
  int          slice;
  int          set;
  int          way;
  int          owner;
  prot_state_e prot;
  int          readers_low;
  int          readers_high;
  int          age;
  bit          fill_pending;
  bit          fill_error;
  longint      alloc_cycle;
  longint      stash_cycle;

  function new(line_addr_t line_address, int slice_index, int set_index, int way_index,
               int owner_part, longint cycle);
    line         = line_address;
    slice        = slice_index;
    set          = set_index;
    way          = way_index;
    owner        = owner_part;
    prot         = PROT_NONE;
    readers_low  = 0;
    readers_high = 0;
    age          = 0;
    fill_pending = 1'b0;
    fill_error   = 1'b0;
    alloc_cycle  = cycle;
    stash_cycle  = -1;
  endfunction

  function string describe();
    return $sformatf(
        "line %09h (slice %0d set %0d way %0d, owner %0d, %s, readers %0d..%0d, age %0d, allocated at cycle %0d)",
        line,
        slice,
        set,
        way,
        owner,
        prot.name(),
        readers_low,
        readers_high,
        age,
        alloc_cycle
    );
  endfunction
endclass

// ============================================================================
// The line model
// ============================================================================

// Follows ownership, protection, reader counts and ages of the lines each
// slice holds, in serialization order.  A line is resident from its
// allocating record until a later allocation takes its way, so a request
// that misses on a resident line shows a removal that no record explains.
// Maintenance, the reclaim walk and error fix-ups remove lines without an
// eviction, so their records make the model forget the set concerned.
class mnd_line_model;
  int unsigned      num_slices;
  int unsigned      num_sets;
  int unsigned      num_ways;

  // Lines by slice and line address, and by slice, set and way
  mnd_line_state    lines           [longint];
  mnd_line_state    ways            [int unsigned];

  // Register state seen on APB
  part_settings_t   shadow          [NUM_PARTS];
  part_settings_t   active          [NUM_PARTS];
  settings_change_t history         [NUM_PARTS]                [$];
  part_en_change_t  part_en_history [$];
  bit               part_en;
  bit               commit_pending  [NUM_PARTS];
  bit               timer_on        [NUM_PARTS];
  int unsigned      epochs          [NUM_PARTS];

  // Prefetch enable, shadow and active, with the boundaries that changed it
  bit               pf_shadow       [NUM_PARTS];
  bit               pf_active       [NUM_PARTS];
  pf_change_t       pf_history      [NUM_PARTS]                [$];

  // STATUS reads seen on APB: the GEN value of the last read, the setup
  // cycle of the last read with the other value, and the oldest cycle a
  // prefetch still in flight can have been stamped in
  bit               status_seen;
  bit               status_gen;
  longint           status_last;
  longint           status_other;
  longint           pf_window_start;

  // Boundaries of each partition that wait for a sweep pass, per slice
  int unsigned      sweeps_waiting  [MAX_SLICES][NUM_PARTS];

  // PROT_OVERFLOW increments the model expects, as a range per partition
  int unsigned      overflow_low    [NUM_PARTS];
  int unsigned      overflow_high   [NUM_PARTS];

  // Results
  int unsigned      evictions_checked;
  int unsigned      residency_checked;
  int unsigned      stashes_protected;
  int unsigned      forgotten_sets;
  int unsigned      sweep_visits;
  int unsigned      violations;
  int unsigned      pf_evictions_checked;

  function new(int unsigned slices, int unsigned sets, int unsigned way_count);
    num_slices  = slices;
    num_sets    = sets;
    num_ways    = way_count;
    reset();
  endfunction

  function void reset();
    part_settings_t reset_settings;
    reset_settings.way_mask    = '1;
    reset_settings.read_alloc  = 1'b1;
    reset_settings.write_alloc = 1'b1;
    reset_settings.stash_en    = 1'b0;
    reset_settings.prot_cap    = 0;
    reset_settings.max_age     = 0;
    lines.delete();
    ways.delete();
    foreach (sweeps_waiting[slice, part]) sweeps_waiting[slice][part] = 0;
    part_en_history.delete();
    part_en         = 1'b0;
    status_seen     = 1'b0;
    status_gen      = 1'b0;
    status_last     = 0;
    status_other    = 0;
    pf_window_start = 0;
    for (int p = 0; p < NUM_PARTS; p++) begin
      pf_shadow[p]      = 1'b0;
      pf_active[p]      = 1'b0;
      pf_history[p].delete();
      shadow[p]         = reset_settings;
      active[p]         = reset_settings;
      commit_pending[p] = 1'b0;
      timer_on[p]       = 1'b0;
      epochs[p]         = 0;
      history[p].delete();
      overflow_low[p]  = 0;
      overflow_high[p] = 0;
    end
  endfunction

  function longint line_key(int slice, line_addr_t line);
    return (longint'(slice) << LINE_ADDR_W) | longint'(line);
  endfunction

  function int unsigned way_key(int slice, int set, int way);
    return (slice * MAX_SETS + set) * MAX_WAYS + way;
  endfunction

  function int set_of(line_addr_t line);
    return int'(line_set(line, log2_ceil(num_sets)));
  endfunction

  function mnd_line_state find(int slice, line_addr_t line);
    longint key = line_key(slice, line);
    if (lines.exists(key)) return lines[key];
    return null;
  endfunction

  function void drop(mnd_line_state state);
    int unsigned key = way_key(state.slice, state.set, state.way);
    lines.delete(line_key(state.slice, state.line));
    if (ways.exists(key) && ways[key] == state) ways.delete(key);
  endfunction

  function void place(mnd_line_state state, int way);
    int unsigned key = way_key(state.slice, state.set, state.way);
    if (ways.exists(key) && ways[key] == state) ways.delete(key);
    state.way = way;
    ways[way_key(state.slice, state.set, way)] = state;
    lines[line_key(state.slice, state.line)] = state;
  endfunction

  // Every line of one set of one slice is dropped from the model
  function void forget_set(int slice, int set);
    for (int way = 0; way < MAX_WAYS; way++) begin
      int unsigned key = way_key(slice, set, way);
      if (ways.exists(key)) drop(ways[key]);
    end
    forgotten_sets++;
  endfunction

  function void forget_way(int slice, int set, int way);
    int unsigned key = way_key(slice, set, way);
    if (ways.exists(key)) drop(ways[key]);
  endfunction

  function void forget_line(int slice, line_addr_t line);
    mnd_line_state state = find(slice, line);
    if (state != null) drop(state);
  endfunction

  function void violation(string text);
    violations++;
    tb_error(text);
  endfunction

  // ==========================================================================
  // Settings from the register writes
  // ==========================================================================

  function part_settings_t decode_policy(part_settings_t settings, int unsigned policy);
    int cap = (policy >> 4) & 4'hF;
    settings.read_alloc  = policy[0];
    settings.write_alloc = policy[1];
    settings.stash_en    = policy[2];
    settings.prot_cap    = cap > MAX_PROT_CAP ? MAX_PROT_CAP : cap;
    settings.max_age     = (policy >> 8) & 4'hF;
    return settings;
  endfunction

  function void write_way_mask(int part, int unsigned mask);
    shadow[part].way_mask = MAX_WAYS'(mask);
  endfunction

  function void write_policy(int part, int unsigned policy);
    shadow[part] = decode_policy(shadow[part], policy);
  endfunction

  function void write_prefetch(int part, int unsigned value);
    pf_shadow[part] = value[0];
  endfunction

  function void write_commit(int unsigned mask);
    for (int p = 0; p < NUM_PARTS; p++) if (mask[p]) commit_pending[p] = 1'b1;
  endfunction

  // A running epoch timer makes boundaries the model cannot place, so the
  // partition's stamps and the MAX_AGE its lines are compared with become
  // unknown
  function void write_epoch_timer(int part, int unsigned cycles);
    if (cycles != 0) timer_on[part] = 1'b1;
  endfunction

  function void write_part_en(bit enable, longint cycle);
    part_en_change_t change;
    change.cycle   = cycle;
    change.part_en = enable;
    part_en_history.push_back(change);
    part_en = enable;
  endfunction

  // Boundary of each partition in mask, in the cycle of the register write.
  // The ages move only at the sweep visits.
  function void epoch_boundary(int unsigned mask, longint cycle);
    for (int p = 0; p < NUM_PARTS; p++) begin
      if (!mask[p]) continue;
      epochs[p]++;
      for (int slice = 0; slice < num_slices; slice++) begin
        if (sweeps_waiting[slice][p] < 15) sweeps_waiting[slice][p]++;
      end
      if (commit_pending[p]) begin
        settings_change_t change;
        pf_change_t       pf_change;
        commit_pending[p] = 1'b0;
        active[p]         = shadow[p];
        change.cycle      = cycle;
        change.cfg        = active[p];
        history[p].push_back(change);
        pf_active[p]      = pf_shadow[p];
        pf_change.cycle   = cycle;
        pf_change.enable  = pf_active[p];
        pf_history[p].push_back(pf_change);
      end
    end
  endfunction

  // A sweep visit ages the protected lines of its partitions in one set, and
  // ends a protection at the owner's MAX_AGE in force.  A pass starts at set
  // 0 and takes one waiting boundary of each of its partitions.
  function void sweep_visit(int slice, int set, logic [NUM_PARTS-1:0] parts, longint cycle);
    sweep_visits++;
    if (set == 0) begin
      for (int p = 0; p < NUM_PARTS; p++) begin
        if (!parts[p]) continue;
        if (sweeps_waiting[slice][p] == 0 && !timer_on[p]) begin
          violation($sformatf(
                    "model: slice %0d started a sweep pass for partition %0d at cycle %0d with no boundary waiting",
                    slice,
                    p,
                    cycle
                    ));
        end else if (sweeps_waiting[slice][p] != 0) begin
          sweeps_waiting[slice][p]--;
        end
      end
    end
    for (int way = 0; way < MAX_WAYS; way++) begin
      int unsigned   key = way_key(slice, set, way);
      mnd_line_state state;
      if (!ways.exists(key)) continue;
      state = ways[key];
      if (state.owner < 0 || !parts[state.owner] || state.prot == PROT_NONE) continue;
      if (state.age < 15) state.age++;
      if (timer_on[state.owner]) begin
        state.prot = PROT_UNKNOWN;
      end else if (state.age >= active[state.owner].max_age) begin
        state.prot         = PROT_NONE;
        state.readers_low  = 0;
        state.readers_high = 0;
      end
    end
  endfunction

  // A request accepted before the cycle of a change carries the old value,
  // one accepted two or more cycles after it the new value, and one in
  // between either
  function stamp_view_t stamp_of(int part, longint accept_cycle);
    stamp_view_t view;
    view.cfg           = reset_settings_of();
    view.cfg_known     = !timer_on[part];
    view.part_en       = 1'b0;
    view.part_en_known = 1'b1;
    for (int i = 0; i < history[part].size(); i++) begin
      if (history[part][i].cycle <= accept_cycle - 2) begin
        view.cfg = history[part][i].cfg;
      end else if (history[part][i].cycle <= accept_cycle) begin
        if (history[part][i].cfg != view.cfg) view.cfg_known = 1'b0;
        view.cfg = history[part][i].cfg;
      end
    end
    foreach (part_en_history[i]) begin
      if (part_en_history[i].cycle <= accept_cycle - 2) begin
        view.part_en = part_en_history[i].part_en;
      end else if (part_en_history[i].cycle <= accept_cycle) begin
        if (part_en_history[i].part_en != view.part_en) view.part_en_known = 1'b0;
        view.part_en = part_en_history[i].part_en;
      end
    end
    return view;
  endfunction

  function part_settings_t reset_settings_of();
    part_settings_t settings;
    settings.way_mask    = '1;
    settings.read_alloc  = 1'b1;
    settings.write_alloc = 1'b1;
    settings.stash_en    = 1'b0;
    settings.prot_cap    = 0;
    settings.max_age     = 0;
    return settings;
  endfunction

  // ==========================================================================
  // Prefetch stamps
  // ==========================================================================

  // A STATUS read with DRAIN_BUSY low finds no prefetch in flight that was
  // stamped under an older generation.  The current one began after the
  // last read that showed the other GEN value, so every prefetch recorded
  // from now on was stamped after that read.  Two toggles between reads only
  // take the window further back.
  function void status_read(longint setup_cycle, bit gen, bit drain_busy);
    if (!status_seen || gen != status_gen) begin
      status_other = status_seen ? status_last : 0;
      status_gen   = gen;
    end
    status_seen = 1'b1;
    status_last = setup_cycle;
    if (!drain_busy && status_other > pf_window_start) pf_window_start = status_other;
  endfunction

  // Every setting in force from a few cycles before the window start to the
  // record, since a stamp taken in the cycles of a change may carry either
  // value.  A prefetch leaves S5 within PREFETCH_LIFE cycles of its stamp,
  // which bounds the window where no STATUS read has.
  function pf_stamp_view_t pf_stamp_of(int part, longint cycle);
    pf_stamp_view_t view;
    longint         from = pf_window_start;
    part_settings_t cfg = reset_settings_of();
    bit             enable = 1'b0;
    bit             enabled = 1'b0;
    if (cycle - PREFETCH_LIFE > from) from = cycle - PREFETCH_LIFE;
    from = from - 4;
    view.since          = from;
    view.known          = !timer_on[part];
    for (int i = 0; i < history[part].size(); i++) if (history[part][i].cycle <= from) cfg = history[part][i].cfg;
    view.way_mask_any   = cfg.way_mask;
    view.read_alloc_any = cfg.read_alloc;
    for (int i = 0; i < history[part].size(); i++) begin
      if (history[part][i].cycle > from && history[part][i].cycle <= cycle) begin
        view.way_mask_any |= history[part][i].cfg.way_mask;
        view.read_alloc_any |= history[part][i].cfg.read_alloc;
      end
    end
    foreach (part_en_history[i]) if (part_en_history[i].cycle <= from) enabled = part_en_history[i].part_en;
    view.part_en_all = enabled;
    foreach (part_en_history[i]) begin
      if (part_en_history[i].cycle > from && part_en_history[i].cycle <= cycle) begin
        view.part_en_all &= part_en_history[i].part_en;
      end
    end
    for (int i = 0; i < pf_history[part].size(); i++) if (pf_history[part][i].cycle <= from) enable = pf_history[part][i].enable;
    view.enable_any = enable;
    for (int i = 0; i < pf_history[part].size(); i++) begin
      if (pf_history[part][i].cycle > from && pf_history[part][i].cycle <= cycle) begin
        view.enable_any |= pf_history[part][i].enable;
      end
    end
    return view;
  endfunction

  // A prefetch that allocates takes the way the record names, under the
  // victim rules of a demand read miss: inside its stamped way mask, with
  // READ_ALLOC, never over a protected line, and with PART_EN stamped never
  // over a line of another partition.  A prefetch of a line the model holds
  // should have been present.
  function void prefetch_allocate(int slice, mnd_ser_t rec, longint cycle, string what);
    int             part = int'(rec.part);
    int             set = set_of(rec.line);
    int             way = int'(rec.way);
    int unsigned    key = way_key(slice, set, way);
    line_addr_t     line = rec.line;
    pf_stamp_view_t stamp = pf_stamp_of(part, cycle);
    mnd_line_state  state = find(slice, rec.line);

    residency_checked++;
    if (state != null) begin
      if (!state.fill_error && !fill_failed(state.line)) begin
        violation($sformatf(
                  "model: %s allocated at cycle %0d on resident %s, which no allocation evicted",
                  what,
                  cycle,
                  state.describe()
                  ));
      end
      drop(state);
    end
    if (way >= num_ways) begin
      violation($sformatf("model: %s allocated way %0d of a %0d-way cache", what, way, num_ways));
    end
    if (stamp.known && !stamp.way_mask_any[way]) begin
      violation($sformatf(
                "model: %s allocated way %0d outside every way mask %04h of partition %0d since cycle %0d (slice %0d set %0d)",
                what,
                way,
                stamp.way_mask_any,
                part,
                stamp.since,
                slice,
                set
                ));
    end
    if (stamp.known && !stamp.read_alloc_any) begin
      violation($sformatf(
                "model: %s allocated while partition %0d had READ_ALLOC clear since cycle %0d",
                what,
                part,
                stamp.since
                ));
    end

    if (ways.exists(key)) begin
      mnd_line_state victim = ways[key];
      evictions_checked++;
      pf_evictions_checked++;
      if (victim.prot == PROT_SET) begin
        violation($sformatf(
                  "model: %s at cycle %0d evicted protected %s", what, cycle, victim.describe()));
      end
      if (stamp.part_en_all && victim.owner >= 0 && victim.owner != part) begin
        violation($sformatf(
                  "model: partition %0d evicted a line of partition %0d with partitioning on: %s at cycle %0d evicted %s, PART_EN set throughout since cycle %0d",
                  part,
                  victim.owner,
                  what,
                  cycle,
                  victim.describe(),
                  stamp.since
                  ));
      end
      drop(victim);
    end

    state = new(line, slice, set, way, part, cycle);
    state.fill_pending = 1'b1;
    state.fill_error   = fill_failed(rec.line);
    place(state, way);
  endfunction

  // ==========================================================================
  // Protection
  // ==========================================================================

  // Protected lines of a partition in one set, other than the given line, as
  // the number the model is sure of and the number it cannot rule out
  function void count_protected(int slice, int set, int part, mnd_line_state except,
                                output int sure, output int possible);
    sure     = 0;
    possible = 0;
    for (int way = 0; way < MAX_WAYS; way++) begin
      int unsigned key = way_key(slice, set, way);
      if (!ways.exists(key) || ways[key] == except) continue;
      if (ways[key].owner != part && ways[key].owner >= 0) continue;
      if (ways[key].prot == PROT_SET && ways[key].owner == part) sure++;
      if (ways[key].prot != PROT_NONE) possible++;
    end
  endfunction

  // A stash of the owner protects the line with its reader count at age 0,
  // unless the count or the maximum age is zero or the cap is reached
  function void protect(mnd_line_state state, int part, int readers, stamp_view_t stamp,
                        longint cycle);
    int sure;
    int possible;
    int merged = state.readers_high - state.readers_low;
    state.stash_cycle  = cycle;
    state.age          = 0;
    if (!stamp.cfg_known) begin
      state.prot         = PROT_UNKNOWN;
      state.readers_low  = 0;
      state.readers_high = readers;
      overflow_high[part]++;
      return;
    end
    if (readers == 0 || stamp.cfg.max_age == 0) begin
      state.prot         = PROT_NONE;
      state.readers_low  = 0;
      state.readers_high = 0;
      return;
    end
    // A protected line keeps its place under the cap.  Reads merged into a
    // pending fill before this stash may or may not count against the new
    // reader count.
    if (state.prot == PROT_SET) begin
      state.readers_high = readers;
      state.readers_low  = readers > merged ? readers - merged : 0;
      update_prot(state);
      return;
    end
    count_protected(state.slice, state.set, part, state, sure, possible);
    state.readers_low  = readers;
    state.readers_high = readers;
    if (possible < stamp.cfg.prot_cap) begin
      state.prot = PROT_SET;
      stashes_protected++;
    end else if (sure >= stamp.cfg.prot_cap && state.prot == PROT_NONE) begin
      state.prot         = PROT_NONE;
      state.readers_low  = 0;
      state.readers_high = 0;
      overflow_low[part]++;
      overflow_high[part]++;
    end else begin
      state.prot = PROT_UNKNOWN;
      overflow_high[part]++;
    end
  endfunction

  // A read of another partition takes one reader.  A read merged into the
  // line's fill counts only when the fill completes, so until then the model
  // keeps the count with and without it.
  function void take_reader(mnd_line_state state, bit merged);
    if (state.prot == PROT_NONE) return;
    if (!merged) state.readers_high = state.readers_low;
    if (state.readers_low > 0) state.readers_low--;
    if (!merged && state.readers_high > 0) state.readers_high--;
    update_prot(state);
  endfunction

  function void fill_complete(mnd_line_state state);
    state.fill_pending = 1'b0;
    state.readers_high = state.readers_low;
    update_prot(state);
  endfunction

  function void update_prot(mnd_line_state state);
    if (state.prot == PROT_NONE) return;
    if (state.readers_high == 0) begin
      state.prot = PROT_NONE;
    end else if (state.readers_low == 0) begin
      state.prot = PROT_UNKNOWN;
    end
  endfunction

  // ==========================================================================
  // Serialization records
  // ==========================================================================

  // Injected operations: a fill completion carries its line; maintenance,
  // reclaim and other fix-ups may remove lines without an eviction
  function void injected(int slice, mnd_ser_t rec, longint cycle);
    mnd_line_state state;
    case (rec.op)
      OP_FIXUP: begin
        // A fill that the memory answers with an error allocates nothing
        state = find(slice, rec.line);
        if (state != null && state.fill_pending && (state.fill_error || fill_failed(rec.line))) begin
          drop(state);
        end else if (state != null && state.fill_pending) begin
          fill_complete(state);
        end else begin
          forget_line(slice, rec.line);
        end
      end
      OP_MAINT: forget_set(slice, set_of(rec.line));
      OP_SWEEP: sweep_visit(slice, set_of(rec.line), rec.sweep_parts, cycle);
      default: ;
    endcase
  endfunction

  // One serialized line request.  port_user is the transaction's AxUSER and
  // accept_cycle its acceptance, which select its stamp.
  function void request(int slice, mnd_ser_t rec, logic [USER_W-1:0] port_user,
                        longint accept_cycle, longint cycle, string what);
    int               part = int'(rec.part);
    int               set = set_of(rec.line);
    int               way = int'(rec.way);
    mnd_ser_outcome_e outcome = mnd_ser_outcome_e'(rec.outcome);
    stamp_view_t      stamp = stamp_of(part, accept_cycle);
    mnd_line_state    state = find(slice, rec.line);
    line_addr_t       line = rec.line;
    bit               stash_hint = rec.write && port_user[3];
    int               readers = int'(port_user[5:4]);

    // The model decides what is a stash from the hint and the stamp, so a
    // wrong record field cannot make it protect a line
    bit               stash = stash_hint && (stamp.cfg.stash_en || !stamp.cfg_known);


    // A stash is a write with the hint in a partition with STASH_EN
    if (rec.write && stamp.cfg_known && rec.stash != (stash_hint && stamp.cfg.stash_en)) begin
      violation($sformatf(
                "model: %s line %09h recorded with stash=%0b, hint %0b with STASH_EN %0b at acceptance",
                what,
                rec.line,
                rec.stash,
                stash_hint,
                stamp.cfg.stash_en
                ));
    end

    // A miss on a line the model holds means the line left without an
    // eviction in the record
    if (outcome == SER_MISS_ALLOC || outcome == SER_BYPASS) residency_checked++;
    if ((outcome == SER_MISS_ALLOC || outcome == SER_BYPASS) && state != null) begin
      if (!state.fill_error && !fill_failed(state.line)) begin
        violation($sformatf(
                  "model: %s missed (%s) at cycle %0d on resident %s, which no allocation evicted",
                  what,
                  outcome.name(),
                  cycle,
                  state.describe()
                  ));
      end
      drop(state);
      state = null;
    end

    case (outcome)
      SER_HIT: begin
        if (state == null) begin
          state = new(line, slice, set, way, -1, cycle);
          state.prot = PROT_UNKNOWN;
          place(state, way);
        end else begin
          if (state.fill_pending) fill_complete(state);
          if (state.way != way) place(state, way);
        end
        if (!rec.write && state.owner >= 0 && part != state.owner) take_reader(state, 1'b0);
        if (stash && part == state.owner) protect(state, part, readers, stamp, cycle);
      end
      SER_MISS_ALLOC: begin
        allocate(slice, rec, stash, stamp, cycle, what);
        state = find(slice, rec.line);
        if (stash) protect(state, part, readers, stamp, cycle);
      end
      SER_MISS_MERGE: begin
        if (state != null) begin
          if (!rec.write && state.owner >= 0 && part != state.owner) take_reader(state, 1'b1);
          if (stash) begin
            // A stash merged into another partition's fill leaves the line
            // unprotected
            if (part == state.owner) protect(state, part, readers, stamp, cycle);
          end
        end
      end
      default: ;
    endcase
  endfunction

  // The allocating request takes the way the record names.  Its previous
  // line is evicted here, which must respect the stamped way mask, the
  // owner rule while partitioning is on, and protection.
  function void allocate(int slice, mnd_ser_t rec, bit stash, stamp_view_t stamp, longint cycle,
                         string what);
    int            part = int'(rec.part);
    int            set = set_of(rec.line);
    int            way = int'(rec.way);
    int unsigned   key = way_key(slice, set, way);
    line_addr_t    line = rec.line;
    mnd_line_state state;

    if (way >= num_ways) begin
      violation($sformatf("model: %s allocated way %0d of a %0d-way cache", what, way, num_ways));
    end
    if (stamp.cfg_known && !stamp.cfg.way_mask[way]) begin
      violation($sformatf(
                "model: %s allocated way %0d outside its way mask %04h (slice %0d set %0d)",
                what,
                way,
                stamp.cfg.way_mask,
                slice,
                set
                ));
    end
    if (stamp.cfg_known) begin
      if (!rec.write && !stamp.cfg.read_alloc) begin
        violation($sformatf("model: %s allocated with READ_ALLOC clear", what));
      end
      if (rec.write && !stamp.cfg.write_alloc && !stash) begin
        violation($sformatf("model: %s allocated with WRITE_ALLOC clear and no stash", what));
      end
    end

    if (ways.exists(key)) begin
      mnd_line_state victim = ways[key];
      evictions_checked++;
      if (victim.prot == PROT_SET) begin
        violation($sformatf(
                  "model: %s at cycle %0d evicted protected %s", what, cycle, victim.describe()));
      end
      if (stamp.part_en_known && stamp.part_en && victim.owner >= 0 && victim.owner != part) begin
        violation($sformatf(
                  "model: partition %0d evicted a line of partition %0d with partitioning on: %s at cycle %0d evicted %s, PART_EN last written at cycle %0d",
                  part,
                  victim.owner,
                  what,
                  cycle,
                  victim.describe(),
                  part_en_history.size() != 0 ? part_en_history[$].cycle : -1
                  ));
      end
      drop(victim);
    end

    // The line goes to the constructor through a variable, because Verilator
    // passes a constructor argument selected from a packed struct with the
    // struct's higher bits still set, and the line's key is then wrong.
    state = new(line, slice, set, way, part, cycle);
    state.fill_pending = 1'b1;
    state.fill_error   = fill_failed(rec.line);
    place(state, way);
  endfunction

  function bit fill_failed(line_addr_t line);
    for (int port = 0; port < MAX_MEM_PORTS; port++) begin
      if (memories[port] != null && memories[port].read_error.exists(line)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // ==========================================================================
  // Queries for tests
  // ==========================================================================

  function prot_state_e prot_of(int slice, line_addr_t line);
    mnd_line_state state = find(slice, line);
    if (state == null) return PROT_UNKNOWN;
    return state.prot;
  endfunction

  function bit resident(int slice, line_addr_t line);
    return find(slice, line) != null;
  endfunction

  function void report();
    $display(
        "line model: %0d evictions (%0d by prefetches) and %0d misses checked against residency, %0d stashes protected, %0d sweep visits, %0d sets forgotten, %0d violations",
        evictions_checked, pf_evictions_checked, residency_checked, stashes_protected,
        sweep_visits, forgotten_sets, violations);
  endfunction
endclass

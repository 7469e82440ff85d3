-- ============================================================================
-- mnd_lookup_pipe.m : lookup pipeline cycle model
-- ============================================================================

-- ============================================================================
-- Sizes
-- ============================================================================

const
  LINE_COUNT    : 2;
  WAY_COUNT     : 2;
  MSHR_COUNT    : 2;
  PORT_COUNT    : 3;
  PART_COUNT    : 2;
  SLOT_COUNT    : 2;
  REQUEST_COUNT : 6;
  READER_MAX    : 2;
  VALUE_MAX     : 5;
  SCENARIO_MAX  : 12;
  PATTERN_MAX   : 15;

  ISP_PORT      : 0;
  NPU_PORT      : 1;
  -- the third source is the slice's prefetch FIFO
  PREFETCH_PORT : 2;

  -- prefetch limits of pf_min_free, pf_slice_cap and pf_part_cap at this
  -- MSHR count
  PF_MIN_FREE   : 2;
  PF_SLICE_CAP  : 1;
  PF_PART_CAP   : 1;

  LINE_A        : 0;
  LINE_B        : 1;

-- ============================================================================
-- Types
-- ============================================================================

type
  line_t         : 0..LINE_COUNT-1;
  way_t          : 0..WAY_COUNT-1;
  way_or_none_t  : 0..WAY_COUNT;
  mshr_t         : 0..MSHR_COUNT-1;
  mshr_or_none_t : 0..MSHR_COUNT;
  port_t         : 0..PORT_COUNT-1;
  part_t         : 0..PART_COUNT-1;
  slot_t         : 0..SLOT_COUNT-1;
  request_t      : 0..REQUEST_COUNT-1;
  list_index_t   : 0..REQUEST_COUNT-1;
  list_count_t   : 0..REQUEST_COUNT;
  fixup_index_t  : 0..MSHR_COUNT-1;
  fixup_count_t  : 0..MSHR_COUNT;
  readers_t      : 0..READER_MAX;
  value_t        : 0..VALUE_MAX;
  scenario_t     : 0..SCENARIO_MAX;
  pattern_t      : 0..PATTERN_MAX;
  stage_t        : 1..5;

  kind_t : enum {
    K_NONE,
    K_READ,
    K_WRITE,
    K_PREFETCH
  };

  status_t : enum {
    R_WAITING,
    R_PIPE,
    R_REPLAY,
    R_PARKED,
    R_SERIALIZED,
    R_HIT,
    R_MERGED,
    R_DONE
  };

  hold_t : enum {
    H_REPLAY,
    H_PARK_LINE,
    H_PARK_MSHR
  };

  outcome_t : enum {
    O_FIXUP,
    O_FOLLOW,
    O_REPLAY,
    O_PARK_LINE,
    O_PARK_MSHR,
    O_MERGE,
    O_HIT,
    O_ALLOCATE,
    O_PF_PRESENT,
    O_PF_NO_VICTIM,
    O_PF_MSHR_FREE,
    O_PF_MSHR_WAITER,
    O_PF_CAP,
    O_PF_ALLOCATE
  };

  source_t : enum {
    S_BUBBLE,
    S_ISP,
    S_NPU,
    S_REPLAY,
    S_PARK,
    S_FIXUP,
    S_PREFETCH
  };

  way_state_t : enum {
    W_INVALID,
    W_VALID,
    W_FILL
  };

  mshr_kind_t : enum {
    M_ALLOCATE,
    M_BYPASS_READ,
    M_BYPASS_WRITE,
    M_WRITEBACK
  };

  fill_t : enum {
    F_NONE,
    F_WAIT,
    F_ARRIVED,
    F_CLOSED
  };

  phase_t : enum {
    P_READS,
    P_WRITES,
    P_LATE_READS
  };

  victim_t : enum {
    V_NONE,
    V_READ,
    V_HELD
  };

  entry_rec : record
    state   : way_state_t;
    line    : line_t;
    dirty   : boolean;
    readers : readers_t;
    owner   : part_t;
  end;

  row_t : array [way_t] of entry_rec;

  request_rec : record
    kind   : kind_t;
    part   : part_t;
    line   : line_t;
    value  : value_t;
    status : status_t;
    hold   : hold_t;
    woken  : boolean;
    way    : way_t;
    mshr   : mshr_t;
    late   : boolean;
    expect : value_t;
    victim_mshr : mshr_or_none_t;
  end;

  stage_rec : record
    valid   : boolean;
    fixup   : boolean;
    request : request_t;
    mshr    : mshr_t;
    row     : row_t;
    outcome : outcome_t;
    way     : way_t;
  end;

  mshr_rec : record
    busy        : boolean;
    kind        : mshr_kind_t;
    line        : line_t;
    way         : way_t;
    matching    : boolean;
    fill        : fill_t;
    phase       : phase_t;
    data        : value_t;
    written     : boolean;
    victim      : victim_t;
    victim_way  : way_t;
    victim_line : line_t;
    victim_data : value_t;
    prefetch    : boolean;
    pf_part     : part_t;
  end;

-- ============================================================================
-- State
-- ============================================================================

var
  requests     : array [request_t] of request_rec;
  stages       : array [stage_t] of stage_rec;
  row          : row_t;
  lines        : array [way_t] of value_t;
  mshrs        : array [mshr_t] of mshr_rec;
  held         : array [list_index_t] of request_t;
  held_count   : list_count_t;
  replay       : array [list_index_t] of request_t;
  replay_count : list_count_t;
  fixups       : array [fixup_index_t] of mshr_t;
  fixup_count  : fixup_count_t;
  memory       : array [line_t] of value_t;
  reference    : array [line_t] of value_t;
  readers_due  : array [line_t] of readers_t;
  wake_seen    : boolean;
  wake_last    : boolean;
  part_en      : boolean;

-- ============================================================================
-- Request helpers
-- ============================================================================

function port_of(r : request_t) : port_t;
begin
  return r / SLOT_COUNT;
end;

function slot_of(r : request_t) : slot_t;
begin
  return r % SLOT_COUNT;
end;

function in_mask(p : port_t; w : way_t) : boolean;
begin
  -- the ISP partition owns way 0 only, the NPU partition both ways
  return p = NPU_PORT | w = 0;
end;

function mask_part(r : request_t) : port_t;
begin
  -- a prefetch allocates under the way mask of its stream's partition
  if requests[r].kind = K_PREFETCH then
    return requests[r].part;
  end;
  return port_of(r);
end;

function port_head(p : port_t) : list_count_t;
begin
  for s : slot_t do
    if requests[p * SLOT_COUNT + s].status = R_WAITING then
      return p * SLOT_COUNT + s;
    end;
  end;
  return REQUEST_COUNT;
end;

function held_position(r : request_t) : list_count_t;
begin
  for i : list_index_t do
    if i < held_count then
      if held[i] = r then
        return i;
      end;
    end;
  end;
  return held_count;
end;

function oldest_held_of_line(line : line_t) : list_count_t;
begin
  for i : list_index_t do
    if i < held_count then
      if requests[held[i]].line = line then
        return held[i];
      end;
    end;
  end;
  return REQUEST_COUNT;
end;

function oldest_woken() : list_count_t;
begin
  for i : list_index_t do
    if i < held_count then
      if requests[held[i]].status = R_PARKED then
        if requests[held[i]].woken then
          return held[i];
        end;
      end;
    end;
  end;
  return REQUEST_COUNT;
end;

-- ============================================================================
-- Table lookups
-- ============================================================================

function row_way(current : row_t; line : line_t) : way_or_none_t;
begin
  for w : way_t do
    if current[w].state != W_INVALID then
      if current[w].line = line then
        return w;
      end;
    end;
  end;
  return WAY_COUNT;
end;

function find_mshr(line : line_t) : mshr_or_none_t;
begin
  for m : mshr_t do
    if mshrs[m].busy then
      if mshrs[m].matching & mshrs[m].line = line then
        return m;
      end;
    end;
  end;
  return MSHR_COUNT;
end;

function free_mshr() : mshr_or_none_t;
begin
  for m : mshr_t do
    if !mshrs[m].busy then
      return m;
    end;
  end;
  return MSHR_COUNT;
end;

function free_mshr_count() : 0..MSHR_COUNT;
var
  count : 0..MSHR_COUNT;
begin
  count := 0;
  for m : mshr_t do
    if !mshrs[m].busy then
      count := count + 1;
    end;
  end;
  return count;
end;

function in_flight_line(line : line_t) : boolean;
begin
  return exists r : request_t do
           requests[r].status = R_HIT & requests[r].line = line
         end;
end;

function in_flight_way(w : way_t) : boolean;
begin
  return exists r : request_t do
           requests[r].status = R_HIT & requests[r].way = w
         end;
end;

function can_merge(m : mshr_t; kind : kind_t) : boolean;
begin
  switch mshrs[m].kind
  case M_ALLOCATE:
    if mshrs[m].fill != F_WAIT & mshrs[m].fill != F_ARRIVED then
      return false;
    end;
    return kind = K_READ | mshrs[m].phase != P_LATE_READS;
  case M_BYPASS_READ:
    return kind = K_READ & (mshrs[m].fill = F_WAIT | mshrs[m].fill = F_ARRIVED);
  else
    return false;
  end;
end;

-- ============================================================================
-- S4 conflict check
-- ============================================================================

-- S4 registers its outcome, and S5 applies it to the held list, the in-flight
-- table and the MSHR file at the end of the next cycle. The op in S4 therefore
-- treats the line of a passing op in S5 as busy, its MSHR as taken, and the
-- hold of a held op in S5 as already made.

function s5_passes() : boolean;
begin
  return stages[5].valid
       & (stages[5].fixup | stages[5].outcome = O_HIT | stages[5].outcome = O_MERGE
          | stages[5].outcome = O_ALLOCATE | stages[5].outcome = O_PF_ALLOCATE);
end;

function s5_holds() : boolean;
begin
  return stages[5].valid & !stages[5].fixup
       & (stages[5].outcome = O_FOLLOW | stages[5].outcome = O_REPLAY
          | stages[5].outcome = O_PARK_LINE | stages[5].outcome = O_PARK_MSHR);
end;

function s5_prefetch_ends() : boolean;
begin
  -- a present or dropped prefetch leaves S5 with no row write and no hold
  return stages[5].valid & !stages[5].fixup & !s5_passes() & !s5_holds();
end;

function s5_claims_line(line : line_t) : boolean;
begin
  return s5_passes() & !stages[5].fixup
       & requests[stages[5].request].line = line;
end;

-- Oldest held op of the line as the op in S4 sees it: a passing op in S5
-- holds nothing any more, and a held op in S5 already holds its line when it
-- is ahead of the op in S4 in the held list.
function s4_line_held(r : request_t; line : line_t) : boolean;
var
  head : list_count_t;
  s5   : request_t;
begin
  if s5_holds() then
    s5 := stages[5].request;
    if s5 != r & requests[s5].line = line
       & (held_position(r) = held_count | held_position(s5) < held_position(r)) then
      return true;
    end;
  end;
  head := oldest_held_of_line(line);
  if head = REQUEST_COUNT | head = r then
    return false;
  end;
  if stages[5].valid & !stages[5].fixup & head = stages[5].request then
    return false;
  end;
  return true;
end;

function s5_takes_mshr() : boolean;
begin
  return stages[5].valid & !stages[5].fixup
       & (stages[5].outcome = O_ALLOCATE | stages[5].outcome = O_PF_ALLOCATE);
end;

function mshr_waiter_before(r : request_t) : boolean;
var
  position : list_count_t;
  s5       : request_t;
begin
  position := held_position(r);
  if stages[5].valid & !stages[5].fixup then
    s5 := stages[5].request;
    if stages[5].outcome = O_PARK_MSHR
       & (held_position(s5) < position | position = held_count) then
      return true;
    end;
    return exists i : list_index_t do
             i < position & held[i] != s5 & requests[held[i]].hold = H_PARK_MSHR
           end;
  end;
  return exists i : list_index_t do
           i < position & requests[held[i]].hold = H_PARK_MSHR
         end;
end;

function mshr_available(r : request_t) : boolean;
var
  free : 0..MSHR_COUNT;
begin
  free := free_mshr_count();
  if s5_takes_mshr() then
    if free = 0 then
      return false;
    end;
    free := free - 1;
  end;
  return free > 0 & !mshr_waiter_before(r);
end;

-- ============================================================================
-- Victim selection in S5
-- ============================================================================

function s4_hit_way(w : way_t) : boolean;
var
  line : line_t;
begin
  -- the op in S4 may hit this way and cannot yet be in the in-flight table
  if !stages[4].valid | stages[4].fixup then
    return false;
  end;
  if requests[stages[4].request].kind = K_PREFETCH then
    return false;
  end;
  line := requests[stages[4].request].line;
  return stages[4].row[w].state = W_VALID & stages[4].row[w].line = line;
end;

function candidate(p : port_t; w : way_t) : boolean;
begin
  return in_mask(p, w) & !in_flight_way(w) & !s4_hit_way(w)
       & (stages[5].row[w].state = W_INVALID
          | (stages[5].row[w].state = W_VALID & stages[5].row[w].readers = 0))
       & (!part_en | stages[5].row[w].state = W_INVALID | stages[5].row[w].owner = p);
end;

function victim_choice(p : port_t; w : way_t) : boolean;
begin
  return candidate(p, w)
       & (stages[5].row[w].state = W_INVALID
          | !exists other : way_t do
               candidate(p, other) & stages[5].row[other].state = W_INVALID
             end);
end;

function s5_needs_victim() : boolean;
begin
  return stages[5].valid & !stages[5].fixup & stages[5].outcome = O_ALLOCATE
       & exists w : way_t do candidate(port_of(stages[5].request), w) end;
end;

-- ============================================================================
-- S4 row view and prefetch decision
-- ============================================================================

-- The row as S5 writes it in this cycle. S4 compares on it when S5 writes
-- its set, so an op behind a prefetch misses on the line the prefetch
-- replaces, and a prefetch takes its victim from it. A demand op in S4 sees
-- only the write of a prefetch, since S5 keeps the way that it hits (R5).
function s4_row(victim : way_t; whole : boolean) : row_t;
var
  current : row_t;
  s5      : request_t;
  w       : way_t;
begin
  current := stages[4].row;
  if stages[5].valid & (whole | stages[5].outcome = O_PF_ALLOCATE) then
    if stages[5].fixup then
      w := mshrs[stages[5].mshr].way;
      current[w].state := W_VALID;
      current[w].readers := 0;
    elsif stages[5].outcome = O_PF_ALLOCATE | s5_needs_victim() then
      s5 := stages[5].request;
      if stages[5].outcome = O_PF_ALLOCATE then
        w := stages[5].way;
      else
        w := victim;
      end;
      if requests[s5].kind = K_WRITE then
        current[w].state := W_VALID;
      else
        current[w].state := W_FILL;
      end;
      current[w].line := requests[s5].line;
      current[w].readers := 0;
      if part_en then
        current[w].owner := mask_part(s5);
      end;
    end;
  end;
  return current;
end;

function s5_busy_way(victim : way_t; w : way_t) : boolean;
begin
  -- the way that S5 hits or replaces in this cycle is in flight or pending
  if !stages[5].valid | stages[5].fixup then
    return false;
  end;
  switch stages[5].outcome
  case O_HIT, O_PF_ALLOCATE:
    return stages[5].way = w;
  case O_ALLOCATE:
    return s5_needs_victim() & victim = w;
  end;
  return false;
end;

function s4_candidate(victim : way_t; p : port_t; w : way_t) : boolean;
var
  current : row_t;
begin
  current := s4_row(victim, true);
  return in_mask(p, w) & !in_flight_way(w) & !s5_busy_way(victim, w)
       & (current[w].state = W_INVALID
          | (current[w].state = W_VALID & current[w].readers = 0))
       & (!part_en | current[w].state = W_INVALID | current[w].owner = p);
end;

function s4_victim_choice(victim : way_t; p : port_t; w : way_t) : boolean;
var
  current : row_t;
begin
  current := s4_row(victim, true);
  return s4_candidate(victim, p, w)
       & (current[w].state = W_INVALID
          | !exists other : way_t do
               s4_candidate(victim, p, other) & current[other].state = W_INVALID
             end);
end;

function s4_mshr_waiter() : boolean;
begin
  -- an op parked for an MSHR, or parking in S5 now, and not passing in S5
  if stages[5].valid & !stages[5].fixup & stages[5].outcome = O_PARK_MSHR then
    return true;
  end;
  return exists i : list_index_t do
           i < held_count & requests[held[i]].hold = H_PARK_MSHR
           & !(s5_passes() & !stages[5].fixup & held[i] = stages[5].request)
         end;
end;

function s4_prefetch_holds(part : port_t; whole_slice : boolean) : 0..MSHR_COUNT;
var
  count : 0..MSHR_COUNT;
begin
  count := 0;
  for m : mshr_t do
    if mshrs[m].busy then
      if mshrs[m].prefetch & (whole_slice | mshrs[m].pf_part = part) then
        count := count + 1;
      end;
    end;
  end;
  if stages[5].valid & !stages[5].fixup & stages[5].outcome = O_PF_ALLOCATE then
    if whole_slice | requests[stages[5].request].part = part then
      count := count + 1;
    end;
  end;
  return count;
end;

function decide_prefetch(victim : way_t) : outcome_t;
var
  r    : request_t;
  line : line_t;
  part : port_t;
  free : 0..MSHR_COUNT;
begin
  r := stages[4].request;
  line := requests[r].line;
  part := requests[r].part;

  if s4_line_held(r, line) | in_flight_line(line) | s5_claims_line(line)
     | find_mshr(line) != MSHR_COUNT | row_way(s4_row(victim, true), line) != WAY_COUNT then
    return O_PF_PRESENT;
  end;
  if !exists w : way_t do s4_candidate(victim, part, w) end then
    return O_PF_NO_VICTIM;
  end;
  free := free_mshr_count();
  if s5_takes_mshr() & free > 0 then
    free := free - 1;
  end;
  if free < PF_MIN_FREE then
    return O_PF_MSHR_FREE;
  end;
  if s4_mshr_waiter() then
    return O_PF_MSHR_WAITER;
  end;
  if s4_prefetch_holds(part, true) >= PF_SLICE_CAP
     | s4_prefetch_holds(part, false) >= PF_PART_CAP then
    return O_PF_CAP;
  end;
  return O_PF_ALLOCATE;
end;

function decide(victim : way_t) : outcome_t;
var
  r       : request_t;
  line    : line_t;
  m       : mshr_or_none_t;
  w       : way_or_none_t;
  current : row_t;
begin
  if stages[4].fixup then
    return O_FIXUP;
  end;
  r := stages[4].request;
  line := requests[r].line;
  if requests[r].kind = K_PREFETCH then
    return decide_prefetch(victim);
  end;

  if s4_line_held(r, line) then
    return O_FOLLOW;
  end;
  if in_flight_line(line) | s5_claims_line(line) then
    return O_REPLAY;
  end;

  m := find_mshr(line);
  if m != MSHR_COUNT then
    if can_merge(m, requests[r].kind) then
      return O_MERGE;
    end;
    return O_PARK_LINE;
  end;

  current := s4_row(victim, false);
  w := row_way(current, line);
  if w != WAY_COUNT then
    assert current[w].state = W_VALID "fill-pending line without its MSHR in S4";
    return O_HIT;
  end;

  if !mshr_available(r) then
    return O_PARK_MSHR;
  end;
  return O_ALLOCATE;
end;

-- ============================================================================
-- Lists
-- ============================================================================

procedure held_remove(r : request_t);
var
  position : list_count_t;
begin
  position := held_position(r);
  if position < held_count then
    for i : list_index_t do
      if i >= position & i + 1 < held_count then
        held[i] := held[i + 1];
      end;
    end;
    held_count := held_count - 1;
    undefine held[held_count];
  end;
end;

procedure replay_push(r : request_t);
begin
  replay[replay_count] := r;
  replay_count := replay_count + 1;
end;

function replay_pop() : request_t;
var
  r : request_t;
begin
  r := replay[0];
  for i : list_index_t do
    if i + 1 < replay_count then
      replay[i] := replay[i + 1];
    end;
  end;
  replay_count := replay_count - 1;
  undefine replay[replay_count];
  return r;
end;

function fixup_pop() : mshr_t;
var
  m : mshr_t;
begin
  m := fixups[0];
  for i : fixup_index_t do
    if i + 1 < fixup_count then
      fixups[i] := fixups[i + 1];
    end;
  end;
  fixup_count := fixup_count - 1;
  undefine fixups[fixup_count];
  return m;
end;

procedure wake();
begin
  wake_seen := true;
  for i : list_index_t do
    if i < held_count then
      if requests[held[i]].status = R_PARKED then
        requests[held[i]].woken := true;
      end;
    end;
  end;
end;

-- ============================================================================
-- Responses
-- ============================================================================

procedure respond(r : request_t; data : value_t);
begin
  assert requests[r].status = R_HIT | requests[r].status = R_MERGED
    "read data for a request that expects none";
  if data != requests[r].expect then
    error "read returned data other than the last write before it";
  end;
  requests[r].status := R_DONE;
  undefine requests[r].expect;
  undefine requests[r].way;
  undefine requests[r].mshr;
  undefine requests[r].late;
  undefine requests[r].victim_mshr;
end;

procedure try_free(m : mshr_t);
begin
  if !mshrs[m].matching & mshrs[m].victim = V_NONE then
    undefine mshrs[m];
    mshrs[m].busy := false;
    wake();
  end;
end;

procedure retire(m : mshr_t);
begin
  mshrs[m].matching := false;
  undefine mshrs[m].fill;
  undefine mshrs[m].phase;
  undefine mshrs[m].data;
  undefine mshrs[m].written;
  undefine mshrs[m].way;
  wake();
  try_free(m);
end;

-- ============================================================================
-- S4 hold and serialization
-- ============================================================================

procedure hold(r : request_t; reason : hold_t);
begin
  if held_position(r) = held_count then
    held[held_count] := r;
    held_count := held_count + 1;
  end;
  requests[r].hold := reason;
  if reason = H_REPLAY then
    requests[r].status := R_REPLAY;
    undefine requests[r].woken;
    replay_push(r);
  else
    requests[r].status := R_PARKED;
    -- A wake in the cycle of the park decision or of its application applies
    -- to the parked op too. The wake also passes down the queue while an
    -- older waiter holds the free MSHR.
    requests[r].woken := wake_seen | wake_last
                       | (reason = H_PARK_MSHR & free_mshr() != MSHR_COUNT);
  end;
end;

procedure follow(r : request_t);
var
  head : request_t;
begin
  head := oldest_held_of_line(requests[r].line);
  if requests[head].hold = H_REPLAY then
    hold(r, H_REPLAY);
  else
    hold(r, H_PARK_LINE);
  end;
end;

procedure serialize(r : request_t);
var
  next : list_count_t;
begin
  for older : request_t do
    if port_of(older) = port_of(r) & slot_of(older) < slot_of(r)
       & requests[older].kind != K_NONE & requests[older].line = requests[r].line
       & (requests[older].status = R_WAITING | requests[older].status = R_PIPE
          | requests[older].status = R_REPLAY | requests[older].status = R_PARKED) then
      error "same-line requests from one port serialized out of order";
    end;
  end;

  held_remove(r);
  undefine requests[r].hold;
  undefine requests[r].woken;
  requests[r].status := R_SERIALIZED;

  -- wake the request parked behind this one on its line
  next := oldest_held_of_line(requests[r].line);
  if next != REQUEST_COUNT then
    if requests[next].status = R_PARKED then
      requests[next].woken := true;
    end;
  end;

  if requests[r].kind = K_WRITE then
    reference[requests[r].line] := requests[r].value;
  else
    requests[r].expect := reference[requests[r].line];
  end;
end;

-- ============================================================================
-- S5 dispatch
-- ============================================================================

procedure merge(m : mshr_t; r : request_t);
begin
  if requests[r].kind = K_READ then
    requests[r].status := R_MERGED;
    requests[r].mshr := m;
    if mshrs[m].kind = M_ALLOCATE & mshrs[m].phase != P_READS then
      mshrs[m].phase := P_LATE_READS;
      requests[r].late := true;
    else
      requests[r].late := false;
    end;
    if mshrs[m].fill = F_ARRIVED then
      respond(r, mshrs[m].data);
    end;
  else
    mshrs[m].data := requests[r].value;
    mshrs[m].written := true;
    mshrs[m].phase := P_WRITES;
    requests[r].status := R_DONE;
  end;
end;

procedure prefetch_s5(r : request_t; var current : row_t);
var
  m    : mshr_or_none_t;
  v    : way_t;
  line : line_t;
  part : port_t;
begin
  line := requests[r].line;
  part := requests[r].part;
  v := stages[5].way;

  -- MSHR limits from the tables, not from the S4 answers
  m := free_mshr();
  if m = MSHR_COUNT then
    error "S5 has no MSHR for a prefetch passed by S4";
  end;
  if free_mshr_count() < 2 then
    error "prefetch took the last free MSHR";
  end;
  if exists q : request_t do
       requests[q].status = R_PARKED & requests[q].hold = H_PARK_MSHR
     end then
    error "prefetch took an MSHR ahead of a parked request";
  end;
  if find_mshr(line) != MSHR_COUNT | row_way(current, line) != WAY_COUNT
     | in_flight_line(line) | oldest_held_of_line(line) != REQUEST_COUNT then
    error "prefetch allocated a line already present or pending";
  end;

  -- victim checks from the request and MSHR tables
  if !in_mask(part, v) then
    error "prefetch victim outside the way mask";
  end;
  if in_flight_way(v) then
    error "victim has a data-array operation in flight";
  end;
  for owner : mshr_t do
    if mshrs[owner].busy then
      if mshrs[owner].matching & mshrs[owner].kind = M_ALLOCATE then
        if mshrs[owner].way = v then
          error "fill-pending line chosen as victim";
        end;
      end;
      if mshrs[owner].victim = V_READ then
        if mshrs[owner].victim_way = v then
          error "victim way still being read out";
        end;
      end;
    end;
  end;
  if current[v].state = W_VALID then
    if readers_due[current[v].line] > 0 then
      error "protected line chosen as victim";
    end;
    if part_en & current[v].owner != part then
      error "prefetch evicted a line of another partition";
    end;
  end;

  undefine mshrs[m];
  mshrs[m].busy := true;
  mshrs[m].kind := M_ALLOCATE;
  mshrs[m].line := line;
  mshrs[m].way := v;
  mshrs[m].matching := true;
  mshrs[m].fill := F_WAIT;
  mshrs[m].phase := P_READS;
  mshrs[m].written := false;
  mshrs[m].victim := V_NONE;
  mshrs[m].prefetch := true;
  mshrs[m].pf_part := part;
  if current[v].state = W_VALID & current[v].dirty then
    mshrs[m].victim := V_READ;
    mshrs[m].victim_way := v;
    mshrs[m].victim_line := current[v].line;
  end;
  current[v].state := W_FILL;
  current[v].line := line;
  current[v].dirty := false;
  current[v].readers := 0;
  if part_en then
    current[v].owner := part;
  end;
  requests[r].status := R_DONE;
end;

procedure execute_s5(victim : way_t; var current : row_t);
var
  r    : request_t;
  m    : mshr_or_none_t;
  w    : way_t;
  line : line_t;
begin
  if stages[5].fixup then
    m := stages[5].mshr;
    w := mshrs[m].way;
    assert mshrs[m].fill = F_CLOSED "fix-up for an MSHR that is not closed";
    if current[w].state != W_FILL | current[w].line != mshrs[m].line then
      error "fix-up finds no fill-pending line";
    end;
    current[w].state := W_VALID;
    current[w].dirty := mshrs[m].written;
    current[w].readers := 0;
    retire(m);
    return;
  end;

  r := stages[5].request;
  line := requests[r].line;

  switch stages[5].outcome
  case O_HIT:
    w := stages[5].way;
    if current[w].state != W_VALID | current[w].line != line then
      error "S5 cannot carry out a hit decided in S4";
    end;
    requests[r].status := R_HIT;
    requests[r].way := w;
    requests[r].victim_mshr := MSHR_COUNT;
    if requests[r].kind = K_WRITE then
      current[w].dirty := true;
    elsif port_of(r) = NPU_PORT & current[w].readers > 0 then
      current[w].readers := current[w].readers - 1;
      if readers_due[line] = 0 then
        error "reader count decremented past the stash readers";
      end;
      readers_due[line] := readers_due[line] - 1;
      if current[w].readers != readers_due[line] then
        error "stash reader count lost an update";
      end;
    end;

  case O_MERGE:
    m := find_mshr(line);
    if m = MSHR_COUNT then
      error "S5 cannot carry out a merge decided in S4";
    end;
    if !can_merge(m, requests[r].kind) then
      error "S5 cannot carry out a merge decided in S4";
    end;
    merge(m, r);

  case O_ALLOCATE:
    m := free_mshr();
    if m = MSHR_COUNT then
      error "S5 has no MSHR for a miss passed by S4";
    end;
    if find_mshr(line) != MSHR_COUNT | row_way(current, line) != WAY_COUNT then
      error "second allocation of a line";
    end;
    undefine mshrs[m];
    mshrs[m].busy := true;
    mshrs[m].line := line;
    mshrs[m].matching := true;
    mshrs[m].fill := F_WAIT;
    mshrs[m].phase := P_READS;
    mshrs[m].written := false;
    mshrs[m].victim := V_NONE;
    mshrs[m].prefetch := false;

    if exists v : way_t do candidate(port_of(r), v) end then
      -- victim checks from the tables rather than the row copy
      if in_flight_way(victim) then
        error "victim has a data-array operation in flight";
      end;
      for owner : mshr_t do
        if owner != m & mshrs[owner].busy then
          if mshrs[owner].matching & mshrs[owner].kind = M_ALLOCATE then
            if mshrs[owner].way = victim then
              error "fill-pending line chosen as victim";
            end;
          end;
          if mshrs[owner].victim = V_READ then
            if mshrs[owner].victim_way = victim then
              error "victim way still being read out";
            end;
          end;
        end;
      end;
      if current[victim].state = W_VALID then
        if readers_due[current[victim].line] > 0 then
          error "protected line chosen as victim";
        end;
        if part_en & current[victim].owner != port_of(r) then
          error "line of another partition chosen as victim";
        end;
      end;

      if requests[r].kind = K_WRITE then
        -- a full-line write allocates without a fill: the row is final now
        -- and the way stays in flight until the replace has written the line
        requests[r].status := R_HIT;
        requests[r].way := victim;
        requests[r].victim_mshr := MSHR_COUNT;
        if current[victim].state = W_VALID & current[victim].dirty then
          mshrs[m].kind := M_WRITEBACK;
          mshrs[m].matching := false;
          mshrs[m].fill := F_NONE;
          undefine mshrs[m].phase;
          undefine mshrs[m].written;
          mshrs[m].victim := V_READ;
          mshrs[m].victim_way := victim;
          mshrs[m].victim_line := current[victim].line;
          requests[r].victim_mshr := m;
        else
          undefine mshrs[m];
          mshrs[m].busy := false;
        end;
        current[victim].state := W_VALID;
        current[victim].line := line;
        current[victim].dirty := true;
        current[victim].readers := 0;
        if part_en then
          current[victim].owner := port_of(r);
        end;
        return;
      end;

      mshrs[m].kind := M_ALLOCATE;
      mshrs[m].way := victim;
      if current[victim].state = W_VALID & current[victim].dirty then
        mshrs[m].victim := V_READ;
        mshrs[m].victim_way := victim;
        mshrs[m].victim_line := current[victim].line;
      end;
      current[victim].state := W_FILL;
      current[victim].line := line;
      current[victim].dirty := false;
      current[victim].readers := 0;
      if part_en then
        current[victim].owner := port_of(r);
      end;
    elsif requests[r].kind = K_READ then
      mshrs[m].kind := M_BYPASS_READ;
    else
      mshrs[m].kind := M_BYPASS_WRITE;
      mshrs[m].fill := F_NONE;
    end;
    merge(m, r);

  case O_PF_ALLOCATE:
    prefetch_s5(r, current);

  else
    error "S5 holds an op that S4 did not pass";
  end;
end;

-- ============================================================================
-- Clock
-- ============================================================================

function source_ready(source : source_t) : boolean;
begin
  switch source
  case S_BUBBLE:
    return true;
  case S_ISP:
    return port_head(ISP_PORT) != REQUEST_COUNT;
  case S_NPU:
    return port_head(NPU_PORT) != REQUEST_COUNT;
  case S_REPLAY:
    return replay_count > 0;
  case S_PARK:
    return oldest_woken() != REQUEST_COUNT;
  case S_FIXUP:
    return fixup_count > 0;
  case S_PREFETCH:
    return port_head(PREFETCH_PORT) != REQUEST_COUNT;
  end;
  return false;
end;

function s4_prefetch_allocates(victim : way_t) : boolean;
begin
  return stages[4].valid & !stages[4].fixup
       & requests[stages[4].request].kind = K_PREFETCH
       & decide(victim) = O_PF_ALLOCATE;
end;

procedure clock(source : source_t; victim : way_t; pf_victim : way_t);
var
  outcome : outcome_t;
  hit_way : way_or_none_t;
  current : row_t;
  read    : row_t;
  written : boolean;
  r       : request_t;
begin
  -- S4 decides on the tables as they stand at the start of the cycle, with
  -- the outcome that S5 holds
  if stages[4].valid then
    outcome := decide(victim);
    if outcome = O_HIT then
      hit_way := row_way(s4_row(victim, false), requests[stages[4].request].line);
    elsif outcome = O_PF_ALLOCATE then
      hit_way := pf_victim;
    end;
  end;

  -- S1 reads the array in the same cycle as the S5 write
  read := row;

  -- S5 applies the outcome of the cycle before: hold, or serialize, write
  -- the row and dispatch
  written := false;
  if stages[5].valid & !stages[5].fixup then
    r := stages[5].request;
    switch stages[5].outcome
    case O_FOLLOW:
      follow(r);
    case O_REPLAY:
      hold(r, H_REPLAY);
    case O_PARK_LINE:
      hold(r, H_PARK_LINE);
    case O_PARK_MSHR:
      hold(r, H_PARK_MSHR);
    case O_PF_PRESENT, O_PF_NO_VICTIM, O_PF_MSHR_FREE, O_PF_MSHR_WAITER, O_PF_CAP:
      requests[r].status := R_DONE;
    case O_PF_ALLOCATE:
      -- no response and no place in the serialization order of demand ops
    else
      serialize(r);
    end;
  end;
  if s5_passes() then
    current := stages[5].row;
    execute_s5(victim, current);
    row := current;
    written := true;
  end;

  -- forward the written row to every younger op
  if written then
    for s : stage_t do
      if s >= 2 & s <= 4 & stages[s].valid then
        stages[s].row := row;
      end;
    end;
    read := row;
  end;

  -- advance, with the row of a held op dropped since S5 only applies its hold
  stages[5] := stages[4];
  if stages[4].valid then
    stages[5].outcome := outcome;
    if outcome = O_HIT | outcome = O_PF_ALLOCATE then
      stages[5].way := hit_way;
    end;
    if !s5_passes() then
      undefine stages[5].row;
    end;
  end;
  stages[4] := stages[3];
  stages[3] := stages[2];
  stages[2] := stages[1];
  if stages[2].valid then
    stages[2].row := read;
  end;

  -- a wake of this cycle matters only to a park that S5 applies next
  wake_last := wake_seen & s5_holds() & stages[5].outcome != O_REPLAY;
  wake_seen := false;

  -- S1 injection
  undefine stages[1];
  stages[1].valid := source != S_BUBBLE;
  if source != S_BUBBLE then
    stages[1].fixup := source = S_FIXUP;
    switch source
    case S_ISP:
      r := port_head(ISP_PORT);
    case S_NPU:
      r := port_head(NPU_PORT);
    case S_REPLAY:
      r := replay_pop();
    case S_PARK:
      r := oldest_woken();
    case S_FIXUP:
      stages[1].mshr := fixup_pop();
    case S_PREFETCH:
      r := port_head(PREFETCH_PORT);
    end;
    if source != S_FIXUP then
      stages[1].request := r;
      requests[r].status := R_PIPE;
      undefine requests[r].woken;
    end;
  end;
end;

ruleset source : source_t; victim : way_t; pf_victim : way_t do
  rule "clock"
    source_ready(source)
    & (s5_needs_victim() -> victim_choice(port_of(stages[5].request), victim))
    & (!s5_needs_victim() -> victim = 0)
    & (s4_prefetch_allocates(victim)
       -> s4_victim_choice(victim, requests[stages[4].request].part, pf_victim))
    & (!s4_prefetch_allocates(victim) -> pf_victim = 0)
  ==>
  begin
    clock(source, victim, pf_victim);
  end;
end;

-- ============================================================================
-- Data array and memory side
-- ============================================================================

ruleset r : request_t do
  rule "data array done"
    requests[r].status = R_HIT
  ==>
  var
    m : mshr_t;
  begin
    if requests[r].kind = K_WRITE then
      -- a replace reads its dirty victim out before it writes the new line
      if requests[r].victim_mshr != MSHR_COUNT then
        m := requests[r].victim_mshr;
        assert mshrs[m].busy & mshrs[m].victim = V_READ & mshrs[m].victim_way = requests[r].way
          "replace without its victim entry";
        mshrs[m].victim_data := lines[requests[r].way];
        mshrs[m].victim := V_HELD;
        undefine mshrs[m].victim_way;
      end;
      lines[requests[r].way] := requests[r].value;
      requests[r].status := R_DONE;
      undefine requests[r].way;
      undefine requests[r].victim_mshr;
    else
      respond(r, lines[requests[r].way]);
    end;
  end;
end;

-- A merge passed by S4 must still find its MSHR open in S5, so the MSHR
-- closes only in a cycle without such a merge in S5.

function s5_merges(line : line_t) : boolean;
begin
  return stages[5].valid & !stages[5].fixup & stages[5].outcome = O_MERGE
       & requests[stages[5].request].line = line;
end;

function write_back_pending(line : line_t) : boolean;
begin
  return exists m : mshr_t do
           mshrs[m].busy & mshrs[m].victim != V_NONE & mshrs[m].victim_line = line
         end;
end;

ruleset m : mshr_t do
  rule "victim read out"
    mshrs[m].busy & mshrs[m].victim = V_READ & mshrs[m].kind != M_WRITEBACK
  ==>
  begin
    mshrs[m].victim_data := lines[mshrs[m].victim_way];
    mshrs[m].victim := V_HELD;
    undefine mshrs[m].victim_way;
  end;

  rule "write-back done"
    mshrs[m].busy & mshrs[m].victim = V_HELD
  ==>
  begin
    memory[mshrs[m].victim_line] := mshrs[m].victim_data;
    mshrs[m].victim := V_NONE;
    undefine mshrs[m].victim_line;
    undefine mshrs[m].victim_data;
    try_free(m);
  end;

  rule "fill"
    mshrs[m].busy & mshrs[m].matching & mshrs[m].fill = F_WAIT
    & mshrs[m].kind != M_BYPASS_WRITE
    & !write_back_pending(mshrs[m].line)
  ==>
  var
    fill : value_t;
  begin
    fill := memory[mshrs[m].line];
    for q : request_t do
      if requests[q].status = R_MERGED then
        if requests[q].mshr = m then
          if !requests[q].late then
            respond(q, fill);
          end;
        end;
      end;
    end;
    if !mshrs[m].written then
      mshrs[m].data := fill;
    end;
    for q : request_t do
      if requests[q].status = R_MERGED then
        if requests[q].mshr = m then
          respond(q, mshrs[m].data);
        end;
      end;
    end;
    mshrs[m].fill := F_ARRIVED;
  end;

  rule "bypass read done"
    mshrs[m].busy & mshrs[m].matching & mshrs[m].kind = M_BYPASS_READ
    & mshrs[m].fill = F_ARRIVED & !s5_merges(mshrs[m].line)
  ==>
  begin
    retire(m);
  end;

  rule "fill written to array"
    mshrs[m].busy & mshrs[m].matching & mshrs[m].kind = M_ALLOCATE
    & mshrs[m].fill = F_ARRIVED & mshrs[m].victim != V_READ
    & !s5_merges(mshrs[m].line)
  ==>
  begin
    lines[mshrs[m].way] := mshrs[m].data;
    mshrs[m].fill := F_CLOSED;
    fixups[fixup_count] := m;
    fixup_count := fixup_count + 1;
  end;

  rule "no-allocate write done"
    mshrs[m].busy & mshrs[m].matching & mshrs[m].kind = M_BYPASS_WRITE
    & !write_back_pending(mshrs[m].line)
  ==>
  begin
    memory[mshrs[m].line] := mshrs[m].data;
    retire(m);
  end;
end;

-- ============================================================================
-- Start states
-- ============================================================================

procedure program(p : port_t; s : slot_t; kind : kind_t; line : line_t;
                  var value : value_t; var choice : pattern_t);
var
  r : request_t;
begin
  r := p * SLOT_COUNT + s;
  requests[r].kind := kind;
  -- each set bit of the pattern moves one request to the other line
  if choice % 2 = 1 then
    requests[r].line := LINE_COUNT - 1 - line;
  else
    requests[r].line := line;
  end;
  choice := choice / 2;
  requests[r].status := R_WAITING;
  if kind = K_WRITE then
    value := value + 1;
    requests[r].value := value;
  end;
end;

procedure program_prefetch(part : port_t; s : slot_t; line : line_t;
                           var value : value_t; var choice : pattern_t);
begin
  program(PREFETCH_PORT, s, K_PREFETCH, line, value, choice);
  requests[PREFETCH_PORT * SLOT_COUNT + s].part := part;
end;

procedure preload(w : way_t; line : line_t; dirty : boolean; readers : readers_t; value : value_t);
begin
  row[w].state := W_VALID;
  row[w].line := line;
  row[w].dirty := dirty;
  row[w].readers := readers;
  readers_due[line] := readers;
  lines[w] := value;
  reference[line] := value;
  if !dirty then
    memory[line] := value;
  end;
end;

ruleset scenario : scenario_t; pattern : pattern_t do
  startstate "scenario"
  var
    value  : value_t;
    choice : pattern_t;
  begin
    choice := pattern;
    undefine requests;
    for r : request_t do
      requests[r].kind := K_NONE;
      requests[r].status := R_DONE;
    end;
    for s : stage_t do
      undefine stages[s];
      stages[s].valid := false;
    end;
    for w : way_t do
      undefine row[w];
      row[w].state := W_INVALID;
      undefine lines[w];
    end;
    for m : mshr_t do
      undefine mshrs[m];
      mshrs[m].busy := false;
    end;
    undefine held;
    held_count := 0;
    undefine replay;
    replay_count := 0;
    undefine fixups;
    fixup_count := 0;
    wake_seen := false;
    wake_last := false;
    part_en := false;
    for l : line_t do
      memory[l] := 0;
      reference[l] := 0;
      readers_due[l] := 0;
    end;
    value := 1;

    switch scenario
    case 0:
      -- back-to-back misses and a write to one line
      program(ISP_PORT, 0, K_READ, LINE_A, value, choice);
      program(NPU_PORT, 0, K_READ, LINE_A, value, choice);
      program(NPU_PORT, 1, K_WRITE, LINE_A, value, choice);
    case 1:
      -- miss evicting a line that the next op hits
      preload(0, LINE_B, true, 0, 1);
      program(ISP_PORT, 0, K_READ, LINE_A, value, choice);
      program(NPU_PORT, 0, K_READ, LINE_B, value, choice);
      program(NPU_PORT, 1, K_WRITE, LINE_B, value, choice);
    case 2:
      -- stash reader count under back-to-back reads
      preload(0, LINE_A, false, 2, 1);
      program(NPU_PORT, 0, K_READ, LINE_A, value, choice);
      program(NPU_PORT, 1, K_READ, LINE_A, value, choice);
      program(ISP_PORT, 0, K_READ, LINE_B, value, choice);
    case 3:
      -- dirty bit set beside a same-set read
      preload(0, LINE_A, false, 0, 1);
      preload(1, LINE_B, false, 0, 1);
      program(NPU_PORT, 0, K_WRITE, LINE_A, value, choice);
      program(ISP_PORT, 0, K_READ, LINE_B, value, choice);
      program(ISP_PORT, 1, K_READ, LINE_A, value, choice);
    case 4:
      -- merges while the fill closes
      program(ISP_PORT, 0, K_READ, LINE_A, value, choice);
      program(ISP_PORT, 1, K_WRITE, LINE_A, value, choice);
      program(NPU_PORT, 0, K_READ, LINE_A, value, choice);
      program(NPU_PORT, 1, K_READ, LINE_A, value, choice);
    case 5:
      -- last free MSHR taken by the op ahead
      undefine mshrs[1];
      mshrs[1].busy := true;
      mshrs[1].kind := M_ALLOCATE;
      mshrs[1].matching := false;
      mshrs[1].victim := V_HELD;
      mshrs[1].victim_line := LINE_B;
      mshrs[1].victim_data := 1;
      mshrs[1].prefetch := false;
      reference[LINE_B] := 1;
      program(ISP_PORT, 0, K_READ, LINE_B, value, choice);
      program(NPU_PORT, 0, K_READ, LINE_A, value, choice);
      program(NPU_PORT, 1, K_WRITE, LINE_A, value, choice);
    case 6:
      -- write after a late read parks, reads on both lines
      preload(1, LINE_B, false, 0, 1);
      program(ISP_PORT, 0, K_WRITE, LINE_A, value, choice);
      program(ISP_PORT, 1, K_READ, LINE_A, value, choice);
      program(NPU_PORT, 0, K_READ, LINE_A, value, choice);
      program(NPU_PORT, 1, K_WRITE, LINE_A, value, choice);
    case 7:
      -- protected way forces a bypass beside a dirty way
      preload(0, LINE_A, false, 1, 1);
      preload(1, LINE_B, true, 0, 1);
      program(ISP_PORT, 0, K_WRITE, LINE_B, value, choice);
      program(ISP_PORT, 1, K_READ, LINE_A, value, choice);
      program(NPU_PORT, 0, K_READ, LINE_A, value, choice);
      program(NPU_PORT, 1, K_READ, LINE_B, value, choice);
    case 8:
      -- full-line write replacing a dirty line, with both lines read behind
      preload(0, LINE_B, true, 0, 1);
      program(ISP_PORT, 0, K_WRITE, LINE_A, value, choice);
      program(ISP_PORT, 1, K_READ, LINE_B, value, choice);
      program(NPU_PORT, 0, K_READ, LINE_A, value, choice);
      program(NPU_PORT, 1, K_WRITE, LINE_B, value, choice);
    case 9:
      -- prefetch ahead of demand reads and a write of its line
      program_prefetch(NPU_PORT, 0, LINE_A, value, choice);
      program(ISP_PORT, 0, K_READ, LINE_A, value, choice);
      program(NPU_PORT, 0, K_WRITE, LINE_A, value, choice);
    case 10:
      -- prefetches beside misses in S5 over a dirty line
      preload(0, LINE_B, true, 0, 1);
      program_prefetch(ISP_PORT, 0, LINE_A, value, choice);
      program(NPU_PORT, 0, K_READ, LINE_A, value, choice);
      program(ISP_PORT, 0, K_READ, LINE_B, value, choice);
    case 11:
      -- PART_EN: the ISP prefetch may not replace the NPU's line
      part_en := true;
      preload(0, LINE_B, false, 0, 1);
      row[0].owner := NPU_PORT;
      program_prefetch(ISP_PORT, 0, LINE_A, value, choice);
      program(NPU_PORT, 0, K_READ, LINE_A, value, choice);
      program(ISP_PORT, 0, K_WRITE, LINE_B, value, choice);
    case 12:
      -- prefetch against the MSHR limits and a parked miss
      for m : mshr_t do
        undefine mshrs[m];
        mshrs[m].busy := true;
        mshrs[m].kind := M_WRITEBACK;
        mshrs[m].matching := false;
        mshrs[m].victim := V_HELD;
        mshrs[m].victim_line := m;
        mshrs[m].victim_data := 1;
        mshrs[m].prefetch := false;
        reference[m] := 1;
      end;
      program(NPU_PORT, 0, K_READ, LINE_A, value, choice);
      program_prefetch(NPU_PORT, 0, LINE_B, value, choice);
      program(ISP_PORT, 0, K_READ, LINE_B, value, choice);
    end;
  end;
end;

-- ============================================================================
-- Properties
-- ============================================================================

function quiet() : boolean;
begin
  return (forall r : request_t do
            requests[r].kind = K_NONE | requests[r].status = R_DONE
          end)
       & (forall m : mshr_t do !mshrs[m].busy end)
       & (forall s : stage_t do !stages[s].valid end)
       & fixup_count = 0;
end;

invariant "line in at most one way"
  forall w : way_t do
    forall other : way_t do
      (w != other & row[w].state != W_INVALID & row[other].state != W_INVALID)
      -> row[w].line != row[other].line
    end
  end;

invariant "fill-pending way owned by its MSHR"
  forall w : way_t do
    row[w].state = W_FILL
    -> exists m : mshr_t do
         mshrs[m].busy & mshrs[m].matching & mshrs[m].kind = M_ALLOCATE
         & mshrs[m].way = w & mshrs[m].line = row[w].line
       end
  end;

invariant "at most one MSHR per line"
  forall m : mshr_t do
    forall other : mshr_t do
      (m != other & mshrs[m].busy & mshrs[other].busy
       & mshrs[m].matching & mshrs[other].matching)
      -> mshrs[m].line != mshrs[other].line
    end
  end;

invariant "line with an MSHR is not valid in the array"
  forall m : mshr_t do
    (mshrs[m].busy & mshrs[m].matching)
    -> forall w : way_t do
         row[w].state = W_VALID -> row[w].line != mshrs[m].line
       end
  end;

invariant "protected line keeps its readers"
  forall w : way_t do
    row[w].state = W_VALID -> row[w].readers = readers_due[row[w].line]
  end;

invariant "no acknowledged write lost"
  quiet()
  -> forall l : line_t do
       (row_way(row, l) = WAY_COUNT -> memory[l] = reference[l])
       & (row_way(row, l) != WAY_COUNT
          -> (lines[row_way(row, l)] = reference[l]
              & (!row[row_way(row, l)].dirty -> memory[l] = reference[l])))
     end;

invariant "prefetch never replays or parks"
  forall r : request_t do
    requests[r].kind = K_PREFETCH
    -> (requests[r].status != R_REPLAY & requests[r].status != R_PARKED
        & held_position(r) = held_count)
  end;

invariant "prefetch MSHRs within the caps"
  forall p : part_t do
    s4_prefetch_holds(p, false) <= PF_PART_CAP & s4_prefetch_holds(p, true) <= PF_SLICE_CAP
  end;

liveness "every request completes"
  quiet();

-- ============================================================================
-- Reached cases
-- ============================================================================

cover "row forwarded to the op reading in the write cycle"
  stages[5].valid & stages[1].valid
  & (stages[5].fixup | stages[5].outcome = O_ALLOCATE);

cover "same line in S4 and S5"
  stages[5].valid & stages[4].valid & !stages[5].fixup & !stages[4].fixup
  & requests[stages[5].request].line = requests[stages[4].request].line;

cover "same-line op in S4 behind a hold not yet applied in S5"
  s5_holds() & stages[4].valid & !stages[4].fixup
  & requests[stages[5].request].line = requests[stages[4].request].line;

cover "op in S4 behind a held op of its line that passes in S5"
  s5_passes() & !stages[5].fixup & stages[4].valid & !stages[4].fixup
  & oldest_held_of_line(requests[stages[4].request].line) = stages[5].request;

cover "S4 hit on a way that S5 may evict"
  stages[5].valid & stages[4].valid & !stages[5].fixup & !stages[4].fixup
  & stages[5].outcome = O_ALLOCATE
  & exists w : way_t do s4_hit_way(w) & in_mask(port_of(stages[5].request), w) end;

cover "follower held behind its line"
  exists r : request_t do
    exists other : request_t do
      r != other & (requests[r].status = R_REPLAY | requests[r].status = R_PARKED)
      & (requests[other].status = R_REPLAY | requests[other].status = R_PARKED)
      & requests[r].line = requests[other].line
    end
  end;

cover "read merged after a write"
  exists r : request_t do requests[r].status = R_MERGED & requests[r].late end;

cover "request parked for an MSHR"
  exists r : request_t do requests[r].status = R_PARKED & requests[r].hold = H_PARK_MSHR end;

cover "fix-up in the pipeline"
  exists s : stage_t do stages[s].valid & stages[s].fixup end;

cover "bypass around a protected way"
  exists m : mshr_t do mshrs[m].busy & mshrs[m].matching & mshrs[m].kind != M_ALLOCATE end;

cover "full-line allocation in flight with a same-line op held"
  exists r : request_t do
    requests[r].status = R_HIT & requests[r].kind = K_WRITE & requests[r].victim_mshr != MSHR_COUNT
    & exists q : request_t do
        q != r & (requests[q].status = R_REPLAY | requests[q].status = R_PARKED)
        & requests[q].line = requests[r].line
      end
  end;

cover "prefetch allocates in S5 with a same-set op in S4"
  stages[5].valid & stages[4].valid & !stages[5].fixup & !stages[4].fixup
  & stages[5].outcome = O_PF_ALLOCATE;

cover "op in S4 misses on the line a prefetch in S5 replaces"
  stages[5].valid & stages[4].valid & !stages[5].fixup & !stages[4].fixup
  & stages[5].outcome = O_PF_ALLOCATE & requests[stages[4].request].kind != K_PREFETCH
  & stages[4].row[stages[5].way].state = W_VALID
  & stages[4].row[stages[5].way].line = requests[stages[4].request].line;

cover "prefetch present through the S5 bypass"
  stages[4].valid & !stages[4].fixup & requests[stages[4].request].kind = K_PREFETCH
  & s5_claims_line(requests[stages[4].request].line)
  & find_mshr(requests[stages[4].request].line) = MSHR_COUNT
  & row_way(stages[4].row, requests[stages[4].request].line) = WAY_COUNT;

cover "prefetch present behind a held op of its line"
  stages[4].valid & !stages[4].fixup & requests[stages[4].request].kind = K_PREFETCH
  & s4_line_held(stages[4].request, requests[stages[4].request].line);

cover "prefetch present on an MSHR"
  stages[5].valid & !stages[5].fixup & stages[5].outcome = O_PF_PRESENT
  & find_mshr(requests[stages[5].request].line) != MSHR_COUNT;

cover "prefetch dropped without a victim under PART_EN"
  part_en & stages[5].valid & !stages[5].fixup & stages[5].outcome = O_PF_NO_VICTIM;

cover "prefetch dropped for want of free MSHRs"
  stages[5].valid & !stages[5].fixup & stages[5].outcome = O_PF_MSHR_FREE;

cover "prefetch dropped behind an MSHR waiter"
  stages[5].valid & !stages[5].fixup & stages[5].outcome = O_PF_MSHR_WAITER;

cover "demand read merged into a prefetch"
  exists r : request_t do
    requests[r].status = R_MERGED & mshrs[requests[r].mshr].prefetch
  end;

cover "demand write merged into a prefetch"
  exists m : mshr_t do mshrs[m].busy & mshrs[m].matching & mshrs[m].prefetch & mshrs[m].written end;

cover "prefetch replaces a dirty line"
  exists m : mshr_t do mshrs[m].busy & mshrs[m].prefetch & mshrs[m].victim != V_NONE end;

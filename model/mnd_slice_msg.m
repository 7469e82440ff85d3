-- ============================================================================
-- mnd_slice_msg.m : slice, MSHR and memory port message model
-- ============================================================================

-- ============================================================================
-- Sizes
-- ============================================================================

const
  LINE_COUNT    : 2;
  WAY_COUNT     : 2;
  MSHR_COUNT    : 2;
  WSLOT_COUNT   : 1;
  PORT_COUNT    : 3;
  SLOT_COUNT    : 3;
  BYTE_COUNT    : 2;
  VALUE_MAX     : 7;
  REQUEST_COUNT : 9;
  SCENARIO_MAX  : 19;
  PATTERN_MAX   : 15;

  ISP_PORT      : 0;
  NPU_PORT      : 1;
  WALKER_PORT   : 2;
  -- the third source carries either the walk or the prefetches of one stream
  PREFETCH_PORT : 2;

  -- prefetch limits of pf_min_free, pf_slice_cap and pf_part_cap at this
  -- MSHR count
  PF_MIN_FREE   : 2;
  PF_SLICE_CAP  : 1;
  PF_PART_CAP   : 1;

  LINE_A        : 0;
  LINE_B        : 1;

  -- a write is named by its victim-buffer entry until it is issued, then by
  -- its write slot
  WREF_COUNT    : MSHR_COUNT + WSLOT_COUNT;

-- ============================================================================
-- Types
-- ============================================================================

type
  line_t         : 0..LINE_COUNT-1;
  way_t          : 0..WAY_COUNT-1;
  way_or_none_t  : 0..WAY_COUNT;
  mshr_t         : 0..MSHR_COUNT-1;
  mshr_or_none_t : 0..MSHR_COUNT;
  wslot_t        : 0..WSLOT_COUNT-1;
  wslot_or_none_t : 0..WSLOT_COUNT;
  wref_t         : 0..WREF_COUNT-1;
  port_t         : 0..PORT_COUNT-1;
  slot_t         : 0..SLOT_COUNT-1;
  request_t      : 0..REQUEST_COUNT-1;
  held_index_t   : 0..REQUEST_COUNT-1;
  held_count_t   : 0..REQUEST_COUNT;
  order_index_t  : 0..WREF_COUNT-1;
  order_count_t  : 0..WREF_COUNT;
  byte_t         : 0..BYTE_COUNT-1;
  value_t        : 0..VALUE_MAX;
  scenario_t     : 0..SCENARIO_MAX;
  pattern_t      : 0..PATTERN_MAX;
  budget_t       : 0..1;

  data_t   : array [byte_t] of value_t;
  enable_t : array [byte_t] of boolean;
  flags_t  : array [byte_t] of boolean;

  kind_t : enum {
    K_NONE,
    K_READ,
    K_READ_NO_ALLOCATE,
    K_WRITE,
    K_WRITE_PARTIAL,
    K_WRITE_NO_ALLOCATE,
    K_STASH,
    K_STASH_PARTIAL,
    K_CLEAN,
    K_CLEAN_SET,
    K_PREFETCH
  };

  status_t : enum {
    R_QUEUED,
    R_HELD,
    R_HIT_READ,
    R_HIT_WRITE,
    R_REPLACING,
    R_REFETCH,
    R_MERGED,
    R_DRAINING,
    R_DONE
  };

  hold_t : enum {
    H_REPLAY,
    H_PARK_LINE,
    H_PARK_MSHR
  };

  outcome_t : enum {
    O_FOLLOW,
    O_REPLAY,
    O_PARK_LINE,
    O_PARK_MSHR,
    O_MERGE,
    O_HIT,
    O_CLEAN,
    O_CLEAN_DONE,
    O_ALLOCATE,
    O_NOFILL,
    O_BYPASS,
    O_PREFETCH,
    O_PF_DROP
  };

  -- S4 decision of a prefetch, first rule that applies
  pf_decision_t : enum {
    PF_PRESENT,
    PF_DROP_POISON,
    PF_DROP_NO_VICTIM,
    PF_DROP_MSHR_FREE,
    PF_DROP_MSHR_WAITER,
    PF_DROP_SLICE_CAP,
    PF_DROP_PART_CAP,
    PF_ALLOCATED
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
    M_CLEAN,
    M_WRITEBACK
  };

  fill_t : enum {
    F_NONE,
    F_WAIT,
    F_ISSUED,
    F_ARRIVED,
    F_WRITTEN,
    F_ERROR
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

  flush_t : enum {
    N_NONE,
    N_WAIT
  };

  request_rec : record
    kind         : kind_t;
    part         : port_t;
    line         : line_t;
    value        : value_t;
    status       : status_t;
    hold         : hold_t;
    woken        : boolean;
    way          : way_t;
    mshr         : mshr_t;
    victim_mshr  : mshr_or_none_t;
    late         : boolean;
    expect       : data_t;
    expect_error : boolean;
    start        : way_t;
    snapshot     : array [wref_t] of boolean;
  end;

  tag_rec : record
    state     : way_state_t;
    line      : line_t;
    dirty     : boolean;
    protected : boolean;
  end;

  mshr_rec : record
    busy        : boolean;
    kind        : mshr_kind_t;
    line        : line_t;
    way         : way_t;
    matching    : boolean;
    fill        : fill_t;
    fill_poison : boolean;
    phase       : phase_t;
    data        : data_t;
    enable      : enable_t;
    stash       : boolean;
    victim      : victim_t;
    victim_way  : way_t;
    victim_line : line_t;
    victim_data : data_t;
    poison      : boolean;
    no_entry    : boolean;
    flush       : flush_t;
    prefetch    : boolean;
    pf_part     : port_t;
  end;

  read_message_rec : record
    valid : boolean;
    line  : line_t;
  end;

  write_message_rec : record
    valid  : boolean;
    line   : line_t;
    data   : data_t;
    enable : enable_t;
    poison : boolean;
  end;

  order_queue_rec : record
    count : order_count_t;
    entry : array [order_index_t] of wref_t;
  end;

-- ============================================================================
-- State
-- ============================================================================

var
  requests          : array [request_t] of request_rec;
  held              : array [held_index_t] of request_t;
  held_count        : held_count_t;
  tags              : array [way_t] of tag_rec;
  lines             : array [way_t] of data_t;
  mshrs             : array [mshr_t] of mshr_rec;
  read_messages     : array [mshr_t] of read_message_rec;
  write_messages    : array [wslot_t] of write_message_rec;
  write_order       : array [line_t] of order_queue_rec;
  memory            : array [line_t] of data_t;
  reference         : array [line_t] of data_t;
  corrupt           : array [line_t] of flags_t;
  poisoned          : array [line_t] of boolean;
  last_write_poison : array [line_t] of boolean;
  reader_due        : array [line_t] of boolean;
  clean_recorded    : array [line_t] of boolean;
  clean_expect      : array [line_t] of data_t;
  written_since     : array [line_t] of boolean;
  ecc_budget        : budget_t;
  fill_error_budget : budget_t;
  poison_budget     : budget_t;
  boundary_budget   : budget_t;
  sweep_pending     : boolean;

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

function is_read(kind : kind_t) : boolean;
begin
  return kind = K_READ | kind = K_READ_NO_ALLOCATE;
end;

function is_write(kind : kind_t) : boolean;
begin
  return kind = K_WRITE | kind = K_WRITE_PARTIAL | kind = K_WRITE_NO_ALLOCATE
       | kind = K_STASH | kind = K_STASH_PARTIAL;
end;

function is_full(kind : kind_t) : boolean;
begin
  return kind = K_WRITE | kind = K_STASH;
end;

function is_stash(kind : kind_t) : boolean;
begin
  return kind = K_STASH | kind = K_STASH_PARTIAL;
end;

function is_visit(kind : kind_t) : boolean;
begin
  return kind = K_CLEAN | kind = K_CLEAN_SET;
end;

function writes_byte(kind : kind_t; b : byte_t) : boolean;
begin
  return kind = K_WRITE | kind = K_STASH | b = 0;
end;

function allocates(kind : kind_t) : boolean;
begin
  return kind = K_READ | kind = K_WRITE | kind = K_WRITE_PARTIAL
       | kind = K_STASH | kind = K_STASH_PARTIAL;
end;

function in_mask(p : port_t; w : way_t) : boolean;
begin
  -- the ISP partition owns way 0 only, the NPU partition both ways
  return p = NPU_PORT | w = 0;
end;

function mask_port(r : request_t) : port_t;
begin
  -- a prefetch allocates under the way mask of its stream's partition
  if requests[r].kind = K_PREFETCH then
    return requests[r].part;
  end;
  return port_of(r);
end;

function selects(r : request_t; line : line_t) : boolean;
begin
  return requests[r].kind = K_CLEAN_SET | requests[r].line = line;
end;

function outstanding(r : request_t) : boolean;
begin
  return requests[r].status = R_QUEUED | requests[r].status = R_HELD;
end;

function port_head(r : request_t) : boolean;
begin
  return requests[r].status = R_QUEUED
       & !exists older : request_t do
            port_of(older) = port_of(r) & slot_of(older) < slot_of(r)
            & requests[older].status = R_QUEUED
          end;
end;

function held_position(r : request_t) : held_count_t;
begin
  for i : held_index_t do
    if i < held_count then
      if held[i] = r then
        return i;
      end;
    end;
  end;
  return held_count;
end;

function line_held(line : line_t) : boolean;
begin
  return exists i : held_index_t do
           i < held_count & !is_visit(requests[held[i]].kind)
           & requests[held[i]].line = line
         end;
end;

function oldest_of_line(r : request_t) : boolean;
var
  position : held_count_t;
begin
  position := held_position(r);
  return !exists i : held_index_t do
            i < position & !is_visit(requests[held[i]].kind)
            & requests[held[i]].line = requests[r].line
          end;
end;

function eligible(r : request_t) : boolean;
begin
  if requests[r].kind = K_NONE then
    return false;
  end;
  if port_head(r) then
    return true;
  end;
  -- a maintenance visit is a set operation and follows no line marker
  return requests[r].status = R_HELD
       & (is_visit(requests[r].kind) | oldest_of_line(r))
       & (requests[r].hold = H_REPLAY | requests[r].woken);
end;

-- ============================================================================
-- Table lookups
-- ============================================================================

function find_way(line : line_t) : way_or_none_t;
begin
  for w : way_t do
    if tags[w].state != W_INVALID then
      if tags[w].line = line then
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

function free_wslot() : wslot_or_none_t;
begin
  for s : wslot_t do
    if !write_messages[s].valid then
      return s;
    end;
  end;
  return WSLOT_COUNT;
end;

function array_busy(r : request_t) : boolean;
begin
  return requests[r].status = R_HIT_READ | requests[r].status = R_HIT_WRITE
       | requests[r].status = R_REFETCH | requests[r].status = R_REPLACING;
end;

function in_flight_line(line : line_t) : boolean;
begin
  return (exists r : request_t do
            array_busy(r) & requests[r].line = line
          end)
       | (exists m : mshr_t do
            mshrs[m].busy & mshrs[m].kind = M_CLEAN & mshrs[m].victim = V_READ
            & mshrs[m].victim_line = line
          end);
end;

function in_flight_way(w : way_t) : boolean;
begin
  return (exists r : request_t do
            array_busy(r) & requests[r].way = w
          end)
       | (exists m : mshr_t do
            mshrs[m].busy & mshrs[m].kind = M_CLEAN & mshrs[m].victim = V_READ
            & mshrs[m].victim_way = w
          end);
end;

function refetch_waiting() : boolean;
begin
  return exists r : request_t do requests[r].status = R_REFETCH end;
end;

function mshr_waiter_before(r : request_t) : boolean;
var
  position : held_count_t;
begin
  position := held_position(r);
  return exists i : held_index_t do
           i < position & requests[held[i]].hold = H_PARK_MSHR
         end;
end;

function mshr_available(r : request_t) : boolean;
begin
  return free_mshr() != MSHR_COUNT & !mshr_waiter_before(r) & !refetch_waiting();
end;

function line_corrupt(line : line_t) : boolean;
begin
  return exists b : byte_t do corrupt[line][b] end;
end;

-- ============================================================================
-- Victim selection
-- ============================================================================

function candidate(p : port_t; w : way_t) : boolean;
begin
  return in_mask(p, w) & !in_flight_way(w)
       & (tags[w].state = W_INVALID | (tags[w].state = W_VALID & !tags[w].protected));
end;

function victim_exists(p : port_t) : boolean;
begin
  return exists w : way_t do candidate(p, w) end;
end;

function victim_choice(p : port_t; w : way_t) : boolean;
begin
  return candidate(p, w)
       & (tags[w].state = W_INVALID
          | !exists other : way_t do
               candidate(p, other) & tags[other].state = W_INVALID
             end);
end;

function dirty_victim(w : way_t) : boolean;
begin
  return tags[w].state = W_VALID & tags[w].dirty;
end;

function can_merge(m : mshr_t; kind : kind_t) : boolean;
begin
  switch mshrs[m].kind
  case M_ALLOCATE:
    -- the entry closes as its last fill beat is written, ahead of the fill
    -- write into the array and the fix-up
    if mshrs[m].fill != F_WAIT & mshrs[m].fill != F_ISSUED then
      return false;
    end;
    if is_read(kind) then
      return true;
    end;
    return is_write(kind) & mshrs[m].phase != P_LATE_READS;
  case M_BYPASS_READ:
    return is_read(kind) & (mshrs[m].fill = F_WAIT | mshrs[m].fill = F_ISSUED);
  else
    return false;
  end;
end;

-- ============================================================================
-- Serialization decision
-- ============================================================================

function visit_way(r : request_t) : way_or_none_t;
begin
  -- the lowest selected dirty way at or above the visit's start
  for w : way_t do
    if w >= requests[r].start & tags[w].state = W_VALID then
      if tags[w].dirty & selects(r, tags[w].line) then
        return w;
      end;
    end;
  end;
  return WAY_COUNT;
end;

function classify_visit(r : request_t) : outcome_t;
var
  w : way_or_none_t;
begin
  -- a selected line with an MSHR, a fill pending included, holds the visit
  if exists m : mshr_t do
       mshrs[m].busy & mshrs[m].matching & selects(r, mshrs[m].line)
     end then
    return O_PARK_LINE;
  end;
  w := visit_way(r);
  if w = WAY_COUNT then
    return O_CLEAN_DONE;
  end;
  if in_flight_way(w) then
    return O_REPLAY;
  end;
  if !mshr_available(r) then
    return O_PARK_MSHR;
  end;
  return O_CLEAN;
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

function mshr_waiter_parked() : boolean;
begin
  return exists i : held_index_t do
           i < held_count & requests[held[i]].hold = H_PARK_MSHR
         end;
end;

function prefetch_holds(part : port_t; whole_slice : boolean) : 0..MSHR_COUNT;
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
  return count;
end;

function prefetch_decision(r : request_t) : pf_decision_t;
var
  line : line_t;
  part : port_t;
begin
  line := requests[r].line;
  part := requests[r].part;
  if line_held(line) | in_flight_line(line) | find_mshr(line) != MSHR_COUNT
     | find_way(line) != WAY_COUNT then
    return PF_PRESENT;
  end;
  if poisoned[line] then
    return PF_DROP_POISON;
  end;
  if !victim_exists(part) then
    return PF_DROP_NO_VICTIM;
  end;
  if free_mshr_count() < PF_MIN_FREE then
    return PF_DROP_MSHR_FREE;
  end;
  if mshr_waiter_parked() then
    return PF_DROP_MSHR_WAITER;
  end;
  if prefetch_holds(part, true) >= PF_SLICE_CAP then
    return PF_DROP_SLICE_CAP;
  end;
  if prefetch_holds(part, false) >= PF_PART_CAP then
    return PF_DROP_PART_CAP;
  end;
  return PF_ALLOCATED;
end;

function classify(r : request_t) : outcome_t;
var
  kind : kind_t;
  line : line_t;
  m    : mshr_or_none_t;
  w    : way_or_none_t;
begin
  kind := requests[r].kind;
  line := requests[r].line;

  if is_visit(kind) then
    return classify_visit(r);
  end;

  -- a prefetch never waits: it allocates or is dropped
  if kind = K_PREFETCH then
    if prefetch_decision(r) = PF_ALLOCATED then
      return O_PREFETCH;
    end;
    return O_PF_DROP;
  end;

  if requests[r].status = R_QUEUED & line_held(line) then
    return O_FOLLOW;
  end;
  if in_flight_line(line) then
    return O_REPLAY;
  end;

  m := find_mshr(line);
  if m != MSHR_COUNT then
    if can_merge(m, kind) then
      return O_MERGE;
    end;
    return O_PARK_LINE;
  end;

  w := find_way(line);
  if w != WAY_COUNT then
    return O_HIT;
  end;

  -- a full-line allocation needs an MSHR only for a dirty victim, which the
  -- serialization step checks once the victim is known
  if allocates(kind) & is_full(kind) & victim_exists(port_of(r)) then
    return O_NOFILL;
  end;
  if !mshr_available(r) then
    return O_PARK_MSHR;
  end;
  if allocates(kind) & victim_exists(port_of(r)) then
    return O_ALLOCATE;
  end;
  return O_BYPASS;
end;

function chooses_victim(outcome : outcome_t) : boolean;
begin
  return outcome = O_ALLOCATE | outcome = O_NOFILL | outcome = O_PREFETCH;
end;

-- ============================================================================
-- Held list
-- ============================================================================

procedure hold(r : request_t; reason : hold_t);
begin
  if requests[r].status = R_QUEUED then
    held[held_count] := r;
    held_count := held_count + 1;
  end;
  requests[r].status := R_HELD;
  requests[r].hold := reason;
  if reason = H_REPLAY then
    undefine requests[r].woken;
  else
    -- the wake passes down the queue while an older waiter holds the free MSHR
    requests[r].woken := reason = H_PARK_MSHR & free_mshr() != MSHR_COUNT & !refetch_waiting();
  end;
end;

procedure leave(r : request_t);
var
  position : held_count_t;
begin
  -- same-line order from one port
  if port_of(r) != WALKER_PORT then
    for older : request_t do
      if port_of(older) = port_of(r) & slot_of(older) < slot_of(r)
         & requests[older].kind != K_NONE
         & requests[older].line = requests[r].line & outstanding(older) then
        error "same-line requests from one port serialized out of order";
      end;
    end;
  end;

  if requests[r].status = R_HELD then
    position := held_position(r);
    for i : held_index_t do
      if i >= position & i + 1 < held_count then
        held[i] := held[i + 1];
      end;
    end;
    held_count := held_count - 1;
    undefine held[held_count];
  end;
  undefine requests[r].hold;
  undefine requests[r].woken;
end;

procedure wake();
begin
  for i : held_index_t do
    if i < held_count then
      if requests[held[i]].hold != H_REPLAY then
        requests[held[i]].woken := true;
      end;
    end;
  end;
end;

-- ============================================================================
-- Responses
-- ============================================================================

procedure finish(r : request_t);
begin
  requests[r].status := R_DONE;
  undefine requests[r].expect;
  undefine requests[r].expect_error;
  undefine requests[r].way;
  undefine requests[r].mshr;
  undefine requests[r].victim_mshr;
  undefine requests[r].late;
end;

procedure respond(r : request_t; data : data_t);
begin
  assert requests[r].status = R_HIT_READ | requests[r].status = R_MERGED
    "read data for a request that expects none";
  if requests[r].expect_error then
    error "read of a lost line answered OKAY";
  end;
  for b : byte_t do
    if data[b] != requests[r].expect[b] then
      error "read returned data other than the last write before it";
    end;
  end;
  finish(r);
end;

procedure respond_error(r : request_t; memory_error : boolean);
begin
  assert requests[r].status = R_MERGED "error response for a request that expects none";
  if !memory_error & !requests[r].expect_error then
    error "SLVERR for a read whose data is not lost";
  end;
  finish(r);
end;

procedure expect_read(r : request_t);
begin
  requests[r].expect := reference[requests[r].line];
  requests[r].expect_error := line_corrupt(requests[r].line);
end;

procedure write_reference(r : request_t);
var
  line : line_t;
begin
  line := requests[r].line;
  for b : byte_t do
    if writes_byte(requests[r].kind, b) then
      reference[line][b] := requests[r].value;
      corrupt[line][b] := false;
    end;
  end;
  if clean_recorded[line] then
    written_since[line] := true;
  end;
end;

procedure npu_read_seen(r : request_t);
var
  w : way_or_none_t;
begin
  -- a read by the other partition releases a stashed line
  if port_of(r) = NPU_PORT then
    w := find_way(requests[r].line);
    if w != WAY_COUNT then
      tags[w].protected := false;
    end;
    reader_due[requests[r].line] := false;
  end;
end;

-- ============================================================================
-- Write order and poison
-- ============================================================================

function slot_ref(s : wslot_t) : wref_t;
begin
  return MSHR_COUNT + s;
end;

procedure order_push(line : line_t; x : wref_t);
begin
  assert write_order[line].count < WREF_COUNT "write order queue overflow";
  write_order[line].entry[write_order[line].count] := x;
  write_order[line].count := write_order[line].count + 1;
end;

function order_head(line : line_t; x : wref_t) : boolean;
begin
  return write_order[line].count > 0 & write_order[line].entry[0] = x;
end;

procedure order_move(line : line_t; source : wref_t; target : wref_t);
var
  found : boolean;
begin
  -- an issued write keeps its place in its line's order under its slot
  found := false;
  for i : order_index_t do
    if i < write_order[line].count then
      if write_order[line].entry[i] = source then
        write_order[line].entry[i] := target;
        found := true;
      end;
    end;
  end;
  assert found "memory write missing from its line order";
  for r : request_t do
    if requests[r].status = R_DRAINING then
      if requests[r].snapshot[source] then
        requests[r].snapshot[source] := false;
        requests[r].snapshot[target] := true;
      end;
    end;
  end;
end;

procedure order_pop(line : line_t; x : wref_t);
var
  found : boolean;
begin
  found := false;
  for i : order_index_t do
    if i < write_order[line].count then
      if write_order[line].entry[i] = x then
        found := true;
      end;
    end;
    if found & i + 1 < write_order[line].count then
      write_order[line].entry[i] := write_order[line].entry[i + 1];
    end;
  end;
  assert found "memory write missing from its line order";
  write_order[line].count := write_order[line].count - 1;
  undefine write_order[line].entry[write_order[line].count];
  for r : request_t do
    if requests[r].status = R_DRAINING then
      requests[r].snapshot[x] := false;
    end;
  end;
end;

procedure full_write_seen(line : line_t);
begin
  -- a whole-line write ends the poisoning of its line, and a poisoned write
  -- of the line that has not left yet makes no entry
  poisoned[line] := false;
  for m : mshr_t do
    if mshrs[m].busy then
      if mshrs[m].victim != V_NONE & mshrs[m].victim_line = line then
        mshrs[m].no_entry := true;
      end;
    end;
  end;
end;

-- ============================================================================
-- Memory messages
-- ============================================================================

procedure send_read(m : mshr_t; line : line_t);
begin
  assert !read_messages[m].valid "memory ID reused while outstanding";
  read_messages[m].valid := true;
  read_messages[m].line := line;
end;

procedure send_write(s : wslot_t; line : line_t; data : data_t; enable : enable_t;
                     poison : boolean);
begin
  assert !write_messages[s].valid "memory ID reused while outstanding";
  write_messages[s].valid := true;
  write_messages[s].line := line;
  write_messages[s].data := data;
  write_messages[s].enable := enable;
  write_messages[s].poison := poison;
end;

-- ============================================================================
-- MSHR helpers
-- ============================================================================

procedure try_free(m : mshr_t);
begin
  if !mshrs[m].matching & mshrs[m].fill = F_NONE & mshrs[m].victim = V_NONE
     & mshrs[m].flush = N_NONE then
    undefine mshrs[m];
    mshrs[m].busy := false;
    wake();
  end;
end;

procedure try_retire(m : mshr_t);
begin
  if mshrs[m].matching & mshrs[m].fill = F_NONE & mshrs[m].flush = N_NONE then
    mshrs[m].matching := false;
    undefine mshrs[m].phase;
    undefine mshrs[m].data;
    undefine mshrs[m].enable;
    wake();
    try_free(m);
  end;
end;

procedure mshr_open(m : mshr_t; kind : mshr_kind_t; line : line_t);
begin
  undefine mshrs[m];
  mshrs[m].busy := true;
  mshrs[m].kind := kind;
  mshrs[m].line := line;
  mshrs[m].matching := kind != M_CLEAN & kind != M_WRITEBACK;
  mshrs[m].fill := F_NONE;
  mshrs[m].stash := false;
  mshrs[m].victim := V_NONE;
  mshrs[m].flush := N_NONE;
  mshrs[m].prefetch := false;
  for b : byte_t do
    mshrs[m].enable[b] := false;
  end;
end;

procedure take_victim(m : mshr_t; w : way_t; poison : boolean);
begin
  mshrs[m].victim := V_READ;
  mshrs[m].victim_way := w;
  mshrs[m].victim_line := tags[w].line;
  mshrs[m].poison := poison;
  mshrs[m].no_entry := false;
  order_push(tags[w].line, m);
end;

procedure merge_write(m : mshr_t; r : request_t);
begin
  for b : byte_t do
    if writes_byte(requests[r].kind, b) then
      mshrs[m].data[b] := requests[r].value;
      mshrs[m].enable[b] := true;
    end;
  end;
  mshrs[m].phase := P_WRITES;
  write_reference(r);
  finish(r);
end;

procedure merge_read(m : mshr_t; r : request_t);
begin
  requests[r].status := R_MERGED;
  requests[r].mshr := m;
  expect_read(r);
  if mshrs[m].kind = M_ALLOCATE & mshrs[m].phase != P_READS then
    mshrs[m].phase := P_LATE_READS;
    requests[r].late := true;
  else
    requests[r].late := false;
  end;
  npu_read_seen(r);
  if mshrs[m].fill = F_ARRIVED then
    respond(r, mshrs[m].data);
  end;
end;

-- ============================================================================
-- Maintenance visits
-- ============================================================================

procedure visit_record(r : request_t; written : way_or_none_t);
var
  w : way_or_none_t;
begin
  -- each selected line is checked against the writes serialized before the
  -- visit that handles it
  for l : line_t do
    if selects(r, l) & !clean_recorded[l] then
      w := find_way(l);
      if w = WAY_COUNT then
        clean_recorded[l] := true;
      elsif w >= requests[r].start & (w = written | !tags[w].dirty) then
        clean_recorded[l] := true;
      end;
      if clean_recorded[l] then
        clean_expect[l] := reference[l];
        written_since[l] := false;
      end;
    end;
  end;
end;

procedure start_drain(r : request_t);
begin
  -- the walk ends when every write the slice holds now has had its B
  requests[r].status := R_DRAINING;
  for x : wref_t do
    requests[r].snapshot[x] := exists l : line_t do
                                 exists i : order_index_t do
                                   i < write_order[l].count & write_order[l].entry[i] = x
                                 end
                               end;
  end;
  undefine requests[r].start;
end;

-- ============================================================================
-- Serialization
-- ============================================================================

procedure check_victim(r : request_t; v : way_t);
begin
  assert victim_choice(mask_port(r), v) "victim outside the candidates";

  -- victim checks from the request and MSHR tables
  for other : request_t do
    if array_busy(other) & requests[other].way = v then
      error "victim has a data-array operation in flight";
    end;
  end;
  for owner : mshr_t do
    if mshrs[owner].busy then
      if (mshrs[owner].kind = M_ALLOCATE & mshrs[owner].fill != F_NONE
          & mshrs[owner].way = v)
         | (mshrs[owner].victim = V_READ & mshrs[owner].victim_way = v) then
        error "victim is fill pending or still being read out";
      end;
    end;
  end;
  if tags[v].state != W_INVALID then
    if reader_due[tags[v].line] & tags[v].protected then
      error "protected line chosen as victim";
    end;
  end;
end;

procedure lose_victim(v : way_t; poison : boolean);
begin
  -- the victim holds an uncorrectable word that its read-out will find
  if poison then
    poison_budget := 0;
    for b : byte_t do
      corrupt[tags[v].line][b] := true;
    end;
  end;
end;

procedure serialize(r : request_t; v : way_t; poison : boolean);
var
  outcome : outcome_t;
  kind    : kind_t;
  line    : line_t;
  m       : mshr_or_none_t;
  w       : way_or_none_t;
begin
  outcome := classify(r);
  kind := requests[r].kind;
  line := requests[r].line;

  -- a full-line allocation with a dirty victim waits for an MSHR like a miss
  if outcome = O_NOFILL & dirty_victim(v) & !mshr_available(r) then
    outcome := O_PARK_MSHR;
  end;

  switch outcome
  case O_FOLLOW, O_REPLAY:
    hold(r, H_REPLAY);
  case O_PARK_LINE:
    hold(r, H_PARK_LINE);
  case O_PARK_MSHR:
    hold(r, H_PARK_MSHR);

  case O_CLEAN:
    w := visit_way(r);
    visit_record(r, w);
    m := free_mshr();
    mshr_open(m, M_CLEAN, tags[w].line);
    take_victim(m, w, false);
    tags[w].dirty := false;
    if visit_way(r) != WAY_COUNT then
      -- further dirty lines: the set is visited again above this way
      requests[r].start := w + 1;
      hold(r, H_REPLAY);
    else
      leave(r);
      start_drain(r);
    end;

  case O_CLEAN_DONE:
    visit_record(r, WAY_COUNT);
    leave(r);
    start_drain(r);

  else
    leave(r);
    if is_full(kind) then
      full_write_seen(line);
    end;

    switch outcome
    case O_MERGE:
      m := find_mshr(line);
      if is_read(kind) then
        merge_read(m, r);
      else
        -- a stash that merges into a fill allocated for another partition stays unprotected
        if is_stash(kind) & mshrs[m].stash then
          reader_due[line] := true;
        end;
        merge_write(m, r);
      end;

    case O_HIT:
      w := find_way(line);
      requests[r].way := w;
      if is_read(kind) then
        requests[r].status := R_HIT_READ;
        expect_read(r);
        npu_read_seen(r);
      else
        requests[r].status := R_HIT_WRITE;
        -- a store to a clean line may still find an error and be refetched
        requests[r].late := !tags[w].dirty;
        tags[w].dirty := true;
        if is_stash(kind) then
          tags[w].protected := in_mask(ISP_PORT, w);
          reader_due[line] := in_mask(ISP_PORT, w);
        end;
        write_reference(r);
      end;

    case O_NOFILL:
      check_victim(r, v);
      requests[r].victim_mshr := MSHR_COUNT;
      if dirty_victim(v) then
        m := free_mshr();
        mshr_open(m, M_WRITEBACK, tags[v].line);
        take_victim(m, v, poison);
        lose_victim(v, poison);
        requests[r].victim_mshr := m;
      end;
      -- the row takes its final state at once and the way stays busy until
      -- the replace operation has written the new line
      tags[v].state := W_VALID;
      tags[v].line := line;
      tags[v].dirty := true;
      tags[v].protected := is_stash(kind) & in_mask(ISP_PORT, v);
      if is_stash(kind) then
        reader_due[line] := tags[v].protected;
      end;
      requests[r].way := v;
      requests[r].status := R_REPLACING;
      write_reference(r);

    case O_ALLOCATE:
      m := free_mshr();
      check_victim(r, v);
      mshr_open(m, M_ALLOCATE, line);
      mshrs[m].way := v;
      if dirty_victim(v) then
        take_victim(m, v, poison);
        lose_victim(v, poison);
      end;
      tags[v].state := W_FILL;
      tags[v].line := line;
      tags[v].dirty := false;
      tags[v].protected := is_stash(kind) & in_mask(ISP_PORT, v);
      mshrs[m].stash := is_stash(kind);
      mshrs[m].phase := P_READS;
      mshrs[m].fill := F_WAIT;

      if is_read(kind) then
        merge_read(m, r);
      else
        if is_stash(kind) then
          reader_due[line] := tags[v].protected;
        end;
        merge_write(m, r);
      end;

    case O_PREFETCH:
      -- the last MSHR stays for a refetch, and no parked request is passed
      if free_mshr_count() < 2 then
        error "prefetch took the last free MSHR";
      end;
      if exists q : request_t do
           requests[q].status = R_HELD & requests[q].hold = H_PARK_MSHR
         end then
        error "prefetch took an MSHR ahead of a parked request";
      end;
      m := free_mshr();
      check_victim(r, v);
      mshr_open(m, M_ALLOCATE, line);
      mshrs[m].way := v;
      mshrs[m].prefetch := true;
      mshrs[m].pf_part := requests[r].part;
      if dirty_victim(v) then
        take_victim(m, v, poison);
        lose_victim(v, poison);
      end;
      tags[v].state := W_FILL;
      tags[v].line := line;
      tags[v].dirty := false;
      tags[v].protected := false;
      mshrs[m].stash := false;
      mshrs[m].phase := P_READS;
      mshrs[m].fill := F_WAIT;
      finish(r);

    case O_PF_DROP:
      finish(r);

    case O_BYPASS:
      m := free_mshr();
      if is_read(kind) then
        mshr_open(m, M_BYPASS_READ, line);
        mshrs[m].fill := F_WAIT;
        mshrs[m].phase := P_READS;
        merge_read(m, r);
      else
        mshr_open(m, M_BYPASS_WRITE, line);
        merge_write(m, r);
        mshrs[m].flush := N_WAIT;
        order_push(line, m);
      end;
    end;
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
  requests[r].status := R_QUEUED;
  if is_write(kind) then
    value := value + 1;
    requests[r].value := value;
  end;
  if is_visit(kind) then
    requests[r].start := 0;
  end;
end;

procedure program_prefetch(part : port_t; s : slot_t; line : line_t;
                           var value : value_t; var choice : pattern_t);
begin
  program(PREFETCH_PORT, s, K_PREFETCH, line, value, choice);
  requests[PREFETCH_PORT * SLOT_COUNT + s].part := part;
end;

procedure preload_writeback(m : mshr_t; line : line_t; value : value_t);
begin
  -- a write-back-only entry holding the line's dirty data
  mshr_open(m, M_WRITEBACK, line);
  mshrs[m].victim := V_HELD;
  mshrs[m].victim_line := line;
  for b : byte_t do
    mshrs[m].victim_data[b] := value;
    reference[line][b] := value;
  end;
  mshrs[m].poison := false;
  mshrs[m].no_entry := false;
  order_push(line, m);
end;

procedure preload(w : way_t; line : line_t; dirty : boolean; protected : boolean; value : value_t);
begin
  tags[w].state := W_VALID;
  tags[w].line := line;
  tags[w].dirty := dirty;
  tags[w].protected := protected;
  reader_due[line] := protected;
  for b : byte_t do
    lines[w][b] := value;
    reference[line][b] := value;
    if !dirty then
      memory[line][b] := value;
    end;
  end;
end;

ruleset scenario : scenario_t; pattern : pattern_t do
  startstate "scenario"
  var
    value  : value_t;
    choice : pattern_t;
  begin
    -- the heaviest programs vary only their first three requests, to keep
    -- the run short
    if scenario = 2 | scenario = 6 | scenario = 9 | scenario = 17 then
      choice := pattern % 8;
    else
      choice := pattern;
    end;
    undefine requests;
    for r : request_t do
      requests[r].kind := K_NONE;
      requests[r].status := R_DONE;
    end;
    undefine held;
    held_count := 0;
    for w : way_t do
      undefine tags[w];
      tags[w].state := W_INVALID;
      undefine lines[w];
    end;
    for m : mshr_t do
      undefine mshrs[m];
      mshrs[m].busy := false;
      undefine read_messages[m];
      read_messages[m].valid := false;
    end;
    for s : wslot_t do
      undefine write_messages[s];
      write_messages[s].valid := false;
    end;
    for l : line_t do
      undefine write_order[l];
      write_order[l].count := 0;
      for b : byte_t do
        memory[l][b] := 0;
        reference[l][b] := 0;
        corrupt[l][b] := false;
      end;
      poisoned[l] := false;
      last_write_poison[l] := false;
      reader_due[l] := false;
      clean_recorded[l] := false;
      undefine clean_expect[l];
      written_since[l] := false;
    end;
    ecc_budget := 0;
    fill_error_budget := 0;
    poison_budget := 0;
    boundary_budget := 0;
    sweep_pending := false;
    value := 1;

    switch scenario
    case 0:
      -- merge order: reads, writes, reads
      program(ISP_PORT, 0, K_READ, LINE_A, value, choice);
      program(ISP_PORT, 1, K_WRITE_PARTIAL, LINE_A, value, choice);
      program(ISP_PORT, 2, K_READ, LINE_A, value, choice);
      program(NPU_PORT, 0, K_WRITE, LINE_A, value, choice);
      program(NPU_PORT, 1, K_READ, LINE_A, value, choice);
    case 1:
      -- fill after the write-back of the same line
      preload(0, LINE_B, true, false, 1);
      program(ISP_PORT, 0, K_READ, LINE_A, value, choice);
      program(ISP_PORT, 1, K_WRITE_PARTIAL, LINE_B, value, choice);
      program(NPU_PORT, 0, K_READ, LINE_B, value, choice);
      program(NPU_PORT, 1, K_WRITE, LINE_A, value, choice);
    case 2:
      -- clean, rewrite and evict: two memory writes of one line
      preload(0, LINE_B, true, false, 1);
      program(WALKER_PORT, 0, K_CLEAN, LINE_B, value, choice);
      program(ISP_PORT, 0, K_WRITE_PARTIAL, LINE_B, value, choice);
      program(ISP_PORT, 1, K_READ, LINE_A, value, choice);
      program(NPU_PORT, 0, K_WRITE_NO_ALLOCATE, LINE_B, value, choice);
      program(NPU_PORT, 1, K_READ, LINE_B, value, choice);
    case 3:
      -- bypass reads and writes around a protected line
      preload(0, LINE_B, false, true, 1);
      boundary_budget := 1;
      program(ISP_PORT, 0, K_READ, LINE_A, value, choice);
      program(ISP_PORT, 1, K_WRITE_PARTIAL, LINE_A, value, choice);
      program(ISP_PORT, 2, K_READ, LINE_A, value, choice);
      program(NPU_PORT, 0, K_READ_NO_ALLOCATE, LINE_A, value, choice);
      program(NPU_PORT, 1, K_WRITE_NO_ALLOCATE, LINE_A, value, choice);
    case 4:
      -- full and partial stash meeting a read miss
      boundary_budget := 1;
      program(NPU_PORT, 0, K_READ, LINE_A, value, choice);
      program(NPU_PORT, 1, K_READ, LINE_A, value, choice);
      program(ISP_PORT, 0, K_STASH, LINE_A, value, choice);
      program(ISP_PORT, 1, K_STASH_PARTIAL, LINE_A, value, choice);
    case 5:
      -- partial stash over a dirty victim
      preload(0, LINE_B, true, false, 1);
      boundary_budget := 1;
      program(ISP_PORT, 0, K_STASH_PARTIAL, LINE_A, value, choice);
      program(ISP_PORT, 1, K_READ, LINE_B, value, choice);
      program(NPU_PORT, 0, K_READ, LINE_A, value, choice);
      program(NPU_PORT, 1, K_WRITE_PARTIAL, LINE_B, value, choice);
    case 6:
      -- clean racing writes and an eviction
      preload(0, LINE_A, true, false, 1);
      program(WALKER_PORT, 0, K_CLEAN, LINE_A, value, choice);
      program(ISP_PORT, 0, K_WRITE_PARTIAL, LINE_A, value, choice);
      program(ISP_PORT, 1, K_READ, LINE_B, value, choice);
      program(NPU_PORT, 0, K_WRITE, LINE_A, value, choice);
      program(NPU_PORT, 1, K_READ, LINE_A, value, choice);
    case 7:
      -- uncorrectable error on a clean hit
      preload(0, LINE_A, false, false, 1);
      ecc_budget := 1;
      program(ISP_PORT, 0, K_READ, LINE_A, value, choice);
      program(ISP_PORT, 1, K_READ, LINE_A, value, choice);
      program(NPU_PORT, 0, K_WRITE, LINE_A, value, choice);
      program(NPU_PORT, 1, K_READ, LINE_A, value, choice);
    case 8:
      -- refetch behind the clean of the same line
      preload(0, LINE_A, true, false, 1);
      ecc_budget := 1;
      program(WALKER_PORT, 0, K_CLEAN, LINE_A, value, choice);
      program(ISP_PORT, 0, K_READ, LINE_A, value, choice);
      program(NPU_PORT, 0, K_WRITE_PARTIAL, LINE_A, value, choice);
      program(NPU_PORT, 1, K_READ, LINE_A, value, choice);
    case 9:
      -- fill error with merged writes
      preload(0, LINE_B, true, false, 1);
      fill_error_budget := 1;
      program(ISP_PORT, 0, K_READ, LINE_A, value, choice);
      program(ISP_PORT, 1, K_WRITE_PARTIAL, LINE_A, value, choice);
      program(ISP_PORT, 2, K_READ, LINE_A, value, choice);
      program(NPU_PORT, 0, K_READ, LINE_A, value, choice);
      program(NPU_PORT, 1, K_READ, LINE_B, value, choice);
    case 10:
      -- every MSHR busy, parked misses
      program(ISP_PORT, 0, K_WRITE_NO_ALLOCATE, LINE_A, value, choice);
      program(ISP_PORT, 1, K_READ, LINE_B, value, choice);
      program(ISP_PORT, 2, K_READ, LINE_A, value, choice);
      program(NPU_PORT, 0, K_READ_NO_ALLOCATE, LINE_B, value, choice);
      program(NPU_PORT, 1, K_WRITE_NO_ALLOCATE, LINE_B, value, choice);
    case 11:
      -- no-allocate writes of one line from both ports
      program(ISP_PORT, 0, K_WRITE_NO_ALLOCATE, LINE_A, value, choice);
      program(ISP_PORT, 1, K_READ, LINE_A, value, choice);
      program(NPU_PORT, 0, K_WRITE_NO_ALLOCATE, LINE_A, value, choice);
      program(NPU_PORT, 1, K_READ, LINE_A, value, choice);
    case 12:
      -- requests behind a full-line stash that replaces a dirty line
      preload(0, LINE_B, true, false, 1);
      boundary_budget := 1;
      program(ISP_PORT, 0, K_STASH, LINE_A, value, choice);
      program(ISP_PORT, 1, K_READ, LINE_A, value, choice);
      program(NPU_PORT, 0, K_READ, LINE_B, value, choice);
      program(NPU_PORT, 1, K_WRITE_PARTIAL, LINE_A, value, choice);
      program(NPU_PORT, 2, K_READ, LINE_A, value, choice);
    case 13:
      -- two write-backs of one line while the write slot is taken
      preload(0, LINE_B, true, false, 1);
      program(ISP_PORT, 0, K_WRITE, LINE_A, value, choice);
      program(ISP_PORT, 1, K_WRITE, LINE_B, value, choice);
      program(ISP_PORT, 2, K_WRITE, LINE_A, value, choice);
      program(NPU_PORT, 0, K_READ, LINE_B, value, choice);
    case 14:
      -- read of a lost victim through a fill that waits for its write-back
      preload(0, LINE_B, true, false, 1);
      poison_budget := 1;
      program(ISP_PORT, 0, K_STASH, LINE_A, value, choice);
      program(ISP_PORT, 1, K_READ, LINE_A, value, choice);
      program(NPU_PORT, 0, K_READ, LINE_B, value, choice);
      program(NPU_PORT, 1, K_WRITE, LINE_B, value, choice);
      program(NPU_PORT, 2, K_READ, LINE_B, value, choice);
    case 15:
      -- clean of the set with two dirty lines under a stash stream
      preload(0, LINE_A, true, false, 1);
      preload(1, LINE_B, true, false, 2);
      program(WALKER_PORT, 0, K_CLEAN_SET, LINE_A, value, choice);
      program(ISP_PORT, 0, K_STASH, LINE_B, value, choice);
      program(ISP_PORT, 1, K_STASH, LINE_A, value, choice);
      program(NPU_PORT, 0, K_WRITE_PARTIAL, LINE_B, value, choice);
      program(NPU_PORT, 1, K_READ, LINE_A, value, choice);
    case 16:
      -- store refetch with a full-line write and reads behind it
      preload(0, LINE_A, false, false, 1);
      ecc_budget := 1;
      program(NPU_PORT, 0, K_WRITE_PARTIAL, LINE_A, value, choice);
      program(NPU_PORT, 1, K_WRITE, LINE_A, value, choice);
      program(NPU_PORT, 2, K_READ, LINE_A, value, choice);
      program(ISP_PORT, 0, K_READ, LINE_A, value, choice);
      program(ISP_PORT, 1, K_READ, LINE_B, value, choice);
    case 17:
      -- demand reads and writes merging into a prefetch over a dirty victim
      preload(0, LINE_B, true, false, 1);
      program_prefetch(NPU_PORT, 0, LINE_A, value, choice);
      program(ISP_PORT, 0, K_READ, LINE_A, value, choice);
      program(ISP_PORT, 1, K_WRITE_PARTIAL, LINE_A, value, choice);
      program(NPU_PORT, 0, K_READ, LINE_B, value, choice);
      program(ISP_PORT, 2, K_READ, LINE_A, value, choice);
    case 18:
      -- prefetches against a parked miss and the last MSHRs
      preload_writeback(0, LINE_A, 1);
      preload_writeback(1, LINE_B, 2);
      program(NPU_PORT, 0, K_READ, LINE_A, value, choice);
      program_prefetch(NPU_PORT, 0, LINE_B, value, choice);
      program(ISP_PORT, 0, K_READ, LINE_B, value, choice);
    case 19:
      -- prefetch of a line whose dirty victim may be lost, and a failing fill
      preload(0, LINE_B, true, false, 1);
      poison_budget := 1;
      fill_error_budget := 1;
      program_prefetch(ISP_PORT, 0, LINE_A, value, choice);
      program_prefetch(ISP_PORT, 1, LINE_B, value, choice);
      program(NPU_PORT, 0, K_WRITE_PARTIAL, LINE_A, value, choice);
      program(NPU_PORT, 1, K_READ, LINE_B, value, choice);
    end;
  end;
end;

-- ============================================================================
-- Serialization point
-- ============================================================================

ruleset r : request_t; v : way_t; poison : boolean do
  rule "serialize"
    eligible(r)
    & (chooses_victim(classify(r)) -> victim_choice(mask_port(r), v))
    & (!chooses_victim(classify(r)) -> v = 0)
    & (poison -> poison_budget > 0 & chooses_victim(classify(r)) & dirty_victim(v))
  ==>
  begin
    serialize(r, v, poison);
  end;
end;

-- ============================================================================
-- Data array
-- ============================================================================

ruleset r : request_t; error_seen : boolean do
  rule "read hit data"
    requests[r].status = R_HIT_READ
    & (error_seen -> ecc_budget > 0 & !tags[requests[r].way].dirty)
  ==>
  begin
    if error_seen then
      -- the line stays busy and the read becomes a refetch in its own place
      ecc_budget := ecc_budget - 1;
      requests[r].status := R_REFETCH;
      undefine requests[r].expect;
      undefine requests[r].expect_error;
    else
      respond(r, lines[requests[r].way]);
    end;
  end;

  rule "write hit data"
    requests[r].status = R_HIT_WRITE
    & (error_seen -> ecc_budget > 0 & requests[r].late & !is_full(requests[r].kind))
  ==>
  begin
    if error_seen then
      -- a store to a clean line drops its merge and is refetched with its bytes
      ecc_budget := ecc_budget - 1;
      requests[r].status := R_REFETCH;
    else
      for b : byte_t do
        if writes_byte(requests[r].kind, b) then
          lines[requests[r].way][b] := requests[r].value;
        end;
      end;
      finish(r);
    end;
  end;
end;

ruleset r : request_t do
  rule "replace"
    requests[r].status = R_REPLACING
  ==>
  var
    m : mshr_t;
    w : way_t;
  begin
    -- one array operation reads the dirty victim out, then writes the new line
    w := requests[r].way;
    if requests[r].victim_mshr != MSHR_COUNT then
      m := requests[r].victim_mshr;
      assert mshrs[m].busy & mshrs[m].victim = V_READ & mshrs[m].victim_way = w
        "replace without its victim entry";
      mshrs[m].victim_data := lines[w];
      mshrs[m].victim := V_HELD;
      undefine mshrs[m].victim_way;
    end;
    for b : byte_t do
      lines[w][b] := requests[r].value;
    end;
    finish(r);
  end;

  rule "refetch fix-up"
    requests[r].status = R_REFETCH & free_mshr() != MSHR_COUNT
  ==>
  var
    m : mshr_t;
    w : way_t;
  begin
    m := free_mshr();
    w := requests[r].way;
    assert tags[w].state = W_VALID "refetch of a line that is not in its way";
    mshr_open(m, M_ALLOCATE, requests[r].line);
    mshrs[m].way := w;
    mshrs[m].fill := F_WAIT;
    mshrs[m].phase := P_READS;
    tags[w].state := W_FILL;
    tags[w].dirty := false;
    tags[w].protected := false;
    undefine lines[w];
    if is_write(requests[r].kind) then
      -- the store's bytes become the first merged write of the refetch
      for b : byte_t do
        if writes_byte(requests[r].kind, b) then
          mshrs[m].data[b] := requests[r].value;
          mshrs[m].enable[b] := true;
        end;
      end;
      mshrs[m].phase := P_WRITES;
      finish(r);
    else
      requests[r].status := R_MERGED;
      requests[r].mshr := m;
      requests[r].late := false;
      expect_read(r);
      undefine requests[r].way;
    end;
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

  rule "fill written to array"
    mshrs[m].busy & mshrs[m].kind = M_ALLOCATE & mshrs[m].fill = F_ARRIVED
    & mshrs[m].victim != V_READ
  ==>
  begin
    lines[mshrs[m].way] := mshrs[m].data;
    mshrs[m].fill := F_WRITTEN;
  end;

  rule "fill fix-up"
    mshrs[m].busy & mshrs[m].kind = M_ALLOCATE & mshrs[m].fill = F_WRITTEN
  ==>
  var
    w : way_t;
  begin
    w := mshrs[m].way;
    assert tags[w].state = W_FILL & tags[w].line = mshrs[m].line "fix-up finds no fill-pending line";
    tags[w].state := W_VALID;
    tags[w].dirty := exists b : byte_t do mshrs[m].enable[b] end;
    mshrs[m].fill := F_NONE;
    undefine mshrs[m].way;
    try_retire(m);
  end;

  rule "fill error fix-up"
    mshrs[m].busy & mshrs[m].kind = M_ALLOCATE & mshrs[m].fill = F_ERROR
    & mshrs[m].victim != V_READ
  ==>
  var
    w : way_t;
  begin
    -- the way is given up only after its victim has been read out
    w := mshrs[m].way;
    assert tags[w].state = W_FILL & tags[w].line = mshrs[m].line "error fix-up finds no fill-pending line";
    undefine tags[w];
    tags[w].state := W_INVALID;
    undefine lines[w];
    mshrs[m].fill := F_NONE;
    undefine mshrs[m].way;
    try_retire(m);
  end;
end;

-- ============================================================================
-- Memory port issue
-- ============================================================================

-- A write takes a write slot, whose index is its memory ID, and frees its
-- victim-buffer entry as its last W beat leaves. The slot is held until B.

ruleset m : mshr_t do
  rule "write-back issue"
    mshrs[m].busy & mshrs[m].victim = V_HELD
    & order_head(mshrs[m].victim_line, m)
    & free_wslot() != WSLOT_COUNT
  ==>
  var
    enable : enable_t;
    s      : wslot_t;
    line   : line_t;
  begin
    s := free_wslot();
    line := mshrs[m].victim_line;
    for b : byte_t do
      enable[b] := true;
    end;
    send_write(s, line, mshrs[m].victim_data, enable, mshrs[m].poison);
    if mshrs[m].poison & !mshrs[m].no_entry then
      poisoned[line] := true;
    end;
    order_move(line, m, slot_ref(s));
    mshrs[m].victim := V_NONE;
    undefine mshrs[m].victim_line;
    undefine mshrs[m].victim_data;
    undefine mshrs[m].poison;
    undefine mshrs[m].no_entry;
    try_free(m);
  end;

  rule "fill issue"
    mshrs[m].busy & mshrs[m].fill = F_WAIT
    & write_order[mshrs[m].line].count = 0
  ==>
  begin
    send_read(m, mshrs[m].line);
    mshrs[m].fill := F_ISSUED;
    -- the fill answers for the newest earlier write of its line
    mshrs[m].fill_poison := last_write_poison[mshrs[m].line];
  end;

  rule "no-allocate write issue"
    mshrs[m].busy & mshrs[m].flush = N_WAIT
    & order_head(mshrs[m].line, m)
    & mshrs[m].victim = V_NONE
    & free_wslot() != WSLOT_COUNT
  ==>
  var
    s : wslot_t;
  begin
    s := free_wslot();
    send_write(s, mshrs[m].line, mshrs[m].data, mshrs[m].enable, false);
    order_move(mshrs[m].line, m, slot_ref(s));
    mshrs[m].flush := N_NONE;
    try_retire(m);
  end;
end;

-- ============================================================================
-- Memory
-- ============================================================================

-- Reads use the MSHR index and writes the slot index as memory ID, with at
-- most one read per MSHR and one write per slot outstanding, so the memory
-- may commit and answer in any order.

ruleset s : wslot_t do
  rule "memory write"
    write_messages[s].valid
  ==>
  var
    line : line_t;
  begin
    line := write_messages[s].line;
    for b : byte_t do
      if write_messages[s].enable[b] then
        memory[line][b] := write_messages[s].data[b];
      end;
    end;
    last_write_poison[line] := write_messages[s].poison;
    undefine write_messages[s];
    write_messages[s].valid := false;
    order_pop(line, slot_ref(s));
  end;
end;

ruleset m : mshr_t; error_seen : boolean do
  rule "memory read"
    read_messages[m].valid
    & (error_seen -> fill_error_budget > 0)
  ==>
  var
    line    : line_t;
    fill    : data_t;
    written : boolean;
    failed  : boolean;
  begin
    line := read_messages[m].line;
    fill := memory[line];
    undefine read_messages[m];
    read_messages[m].valid := false;

    if !mshrs[m].busy then
      error "read data for an idle MSHR";
    end;
    if mshrs[m].fill != F_ISSUED then
      error "read data not expected";
    end;

    -- a poisoned fill answers SLVERR like a memory error and does not allocate
    failed := error_seen | mshrs[m].fill_poison | poisoned[line];
    undefine mshrs[m].fill_poison;

    if failed then
      if error_seen then
        fill_error_budget := fill_error_budget - 1;
      end;
      -- a read merged after writes that cover its bytes takes their data
      for q : request_t do
        if requests[q].status = R_MERGED then
          if requests[q].mshr = m then
            if requests[q].late & forall b : byte_t do mshrs[m].enable[b] end then
              respond(q, mshrs[m].data);
            else
              respond_error(q, error_seen);
            end;
          end;
        end;
      end;
      if mshrs[m].kind = M_BYPASS_READ then
        mshrs[m].fill := F_NONE;
        try_retire(m);
      else
        -- acknowledged bytes go to memory as a no-allocate write
        written := exists b : byte_t do mshrs[m].enable[b] end;
        mshrs[m].fill := F_ERROR;
        if written then
          mshrs[m].flush := N_WAIT;
          order_push(line, m);
        end;
      end;
    else
      for q : request_t do
        if requests[q].status = R_MERGED then
          if requests[q].mshr = m then
            if !requests[q].late then
              respond(q, fill);
            end;
          end;
        end;
      end;
      for b : byte_t do
        if !mshrs[m].enable[b] then
          mshrs[m].data[b] := fill[b];
        end;
      end;
      for q : request_t do
        if requests[q].status = R_MERGED then
          if requests[q].mshr = m then
            respond(q, mshrs[m].data);
          end;
        end;
      end;
      if mshrs[m].kind = M_BYPASS_READ then
        mshrs[m].fill := F_NONE;
        try_retire(m);
      else
        mshrs[m].fill := F_ARRIVED;
      end;
    end;
  end;
end;

-- ============================================================================
-- Walk end
-- ============================================================================

ruleset r : request_t do
  rule "walk done"
    requests[r].status = R_DRAINING
    & forall x : wref_t do !requests[r].snapshot[x] end
  ==>
  begin
    for l : line_t do
      if selects(r, l) & clean_recorded[l] & !written_since[l] then
        if memory[l] != clean_expect[l] then
          error "clean completed while memory held stale data";
        end;
      end;
    end;
    undefine requests[r].snapshot;
    finish(r);
  end;
end;

-- ============================================================================
-- Aging sweep
-- ============================================================================

-- MAX_AGE is 1, so the first visit of a set after a boundary ends the
-- protection of every line stashed before that visit.

rule "epoch boundary"
  boundary_budget > 0
==>
begin
  boundary_budget := 0;
  sweep_pending := true;
end;

rule "sweep visit"
  sweep_pending
==>
begin
  for w : way_t do
    if tags[w].state != W_INVALID then
      tags[w].protected := false;
    end;
  end;
  sweep_pending := false;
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
       & (forall s : wslot_t do !write_messages[s].valid end);
end;

invariant "line in at most one way"
  forall w : way_t do
    forall other : way_t do
      (w != other & tags[w].state != W_INVALID & tags[other].state != W_INVALID)
      -> tags[w].line != tags[other].line
    end
  end;

invariant "fill-pending way owned by its MSHR"
  forall w : way_t do
    tags[w].state = W_FILL
    -> exists m : mshr_t do
         mshrs[m].busy & mshrs[m].kind = M_ALLOCATE & mshrs[m].matching
         & mshrs[m].fill != F_NONE & mshrs[m].way = w & mshrs[m].line = tags[w].line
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
         tags[w].state = W_VALID -> tags[w].line != mshrs[m].line
       end
  end;

invariant "protected line has a reader due"
  forall w : way_t do
    (tags[w].state != W_INVALID & tags[w].protected) -> reader_due[tags[w].line]
  end;

invariant "lost line not cached"
  forall w : way_t do
    tags[w].state = W_VALID -> !line_corrupt(tags[w].line)
  end;

invariant "no acknowledged write lost"
  quiet()
  -> forall l : line_t do
       (find_way(l) = WAY_COUNT & !line_corrupt(l) -> memory[l] = reference[l])
       & (find_way(l) != WAY_COUNT
          -> (lines[find_way(l)] = reference[l]
              & (!tags[find_way(l)].dirty -> memory[l] = reference[l])))
     end;

invariant "lost line stays poisoned"
  quiet() -> forall l : line_t do line_corrupt(l) -> poisoned[l] end;

invariant "no read and write of one line outstanding at memory"
  forall m : mshr_t do
    forall s : wslot_t do
      (write_messages[s].valid & read_messages[m].valid)
      -> write_messages[s].line != read_messages[m].line
    end
  end;

invariant "no two writes of one line outstanding at memory"
  forall s : wslot_t do
    forall other : wslot_t do
      (s != other & write_messages[s].valid & write_messages[other].valid)
      -> write_messages[s].line != write_messages[other].line
    end
  end;

liveness "every request completes"
  quiet();

-- ============================================================================
-- Reached cases
-- ============================================================================

cover "read merged after a write"
  exists r : request_t do requests[r].status = R_MERGED & requests[r].late end;

cover "write parked behind a late read"
  exists m : mshr_t do
    mshrs[m].busy & mshrs[m].matching & mshrs[m].phase = P_LATE_READS
    & exists r : request_t do
        requests[r].status = R_HELD & requests[r].hold = H_PARK_LINE
        & is_write(requests[r].kind) & requests[r].line = mshrs[m].line
      end
  end;

cover "fill waits for a write of its line"
  exists m : mshr_t do
    mshrs[m].busy & mshrs[m].fill = F_WAIT & write_order[mshrs[m].line].count > 0
  end;

cover "two memory writes of one line queued"
  exists l : line_t do write_order[l].count = 2 end;

cover "bypass write held in its MSHR"
  exists m : mshr_t do mshrs[m].busy & mshrs[m].kind = M_BYPASS_WRITE end;

cover "read merged into a bypass read"
  exists m : mshr_t do
    mshrs[m].busy & mshrs[m].kind = M_BYPASS_READ
    & exists r : request_t do
        exists other : request_t do
          r != other & requests[r].status = R_MERGED & requests[other].status = R_MERGED
          & requests[r].mshr = m & requests[other].mshr = m
        end
      end
  end;

cover "stash merged into a read miss"
  exists r : request_t do
    is_stash(requests[r].kind) & requests[r].status = R_DONE
    & exists m : mshr_t do
        mshrs[m].busy & mshrs[m].matching & mshrs[m].kind = M_ALLOCATE & !mshrs[m].stash
        & mshrs[m].line = requests[r].line & mshrs[m].phase != P_READS
      end
  end;

cover "clean read out raced by a write"
  exists m : mshr_t do
    mshrs[m].busy & mshrs[m].kind = M_CLEAN & mshrs[m].victim = V_READ
    & exists r : request_t do
        requests[r].status = R_HELD & is_write(requests[r].kind)
        & requests[r].line = mshrs[m].victim_line
      end
  end;

cover "refetch"
  exists r : request_t do requests[r].status = R_REFETCH end;

cover "store refetch"
  exists r : request_t do requests[r].status = R_REFETCH & is_write(requests[r].kind) end;

cover "acknowledged bytes flushed after a fill error"
  exists m : mshr_t do
    mshrs[m].busy & mshrs[m].kind = M_ALLOCATE & mshrs[m].flush = N_WAIT
    & mshrs[m].fill = F_NONE
  end;

cover "request parked for an MSHR"
  exists r : request_t do requests[r].status = R_HELD & requests[r].hold = H_PARK_MSHR end;

cover "parked request woken"
  exists r : request_t do requests[r].status = R_HELD & requests[r].hold != H_REPLAY & requests[r].woken end;

cover "protected line forces a bypass"
  exists m : mshr_t do
    mshrs[m].busy & mshrs[m].kind = M_BYPASS_READ
    & exists w : way_t do tags[w].state != W_INVALID & tags[w].protected end
  end;

cover "request replays behind a full-line allocation"
  exists r : request_t do
    requests[r].status = R_REPLACING
    & exists q : request_t do
        requests[q].status = R_HELD & requests[q].hold = H_REPLAY
        & !is_visit(requests[q].kind) & requests[q].line = requests[r].line
      end
  end;

cover "victim line fill waits for a write-back not yet read out"
  exists m : mshr_t do
    mshrs[m].busy & mshrs[m].fill = F_WAIT
    & exists other : mshr_t do
        mshrs[other].busy & mshrs[other].kind = M_WRITEBACK & mshrs[other].victim = V_READ
        & mshrs[other].victim_line = mshrs[m].line
      end
  end;

cover "write waits for a write slot"
  exists m : mshr_t do
    mshrs[m].busy & mshrs[m].victim = V_HELD & order_head(mshrs[m].victim_line, m)
    & free_wslot() = WSLOT_COUNT
  end;

cover "two writes of one line in the victim buffer"
  exists m : mshr_t do
    exists other : mshr_t do
      m != other & mshrs[m].busy & mshrs[other].busy
      & mshrs[m].victim = V_HELD & mshrs[other].victim != V_NONE
      & mshrs[m].victim_line = mshrs[other].victim_line
    end
  end;

cover "fill answers for a poisoned write whose entry was cleared"
  exists m : mshr_t do
    read_messages[m].valid & mshrs[m].fill_poison & !poisoned[mshrs[m].line]
  end;

cover "walk visits a set again"
  exists r : request_t do
    requests[r].status = R_HELD & is_visit(requests[r].kind) & requests[r].start > 0
  end;

cover "walk waits for a write that has left"
  exists r : request_t do
    requests[r].status = R_DRAINING
    & exists s : wslot_t do requests[r].snapshot[slot_ref(s)] end
  end;

cover "walk ends under a full-line stash"
  exists r : request_t do
    requests[r].status = R_DRAINING
    & exists q : request_t do requests[q].status = R_REPLACING end
  end;

cover "sweep ends a protection"
  sweep_pending & exists w : way_t do tags[w].state != W_INVALID & tags[w].protected end;

cover "demand read merged into a prefetch"
  exists m : mshr_t do
    mshrs[m].busy & mshrs[m].prefetch
    & exists r : request_t do requests[r].status = R_MERGED & requests[r].mshr = m end
  end;

cover "demand write merged into a prefetch"
  exists m : mshr_t do
    mshrs[m].busy & mshrs[m].prefetch & mshrs[m].matching
    & exists b : byte_t do mshrs[m].enable[b] end
  end;

cover "prefetch fill waits for a write of its line"
  exists m : mshr_t do
    mshrs[m].busy & mshrs[m].prefetch & mshrs[m].fill = F_WAIT
    & write_order[mshrs[m].line].count > 0
  end;

cover "prefetch evicts a dirty line"
  exists m : mshr_t do mshrs[m].busy & mshrs[m].prefetch & mshrs[m].victim != V_NONE end;

cover "prefetch fill fails"
  exists m : mshr_t do mshrs[m].busy & mshrs[m].prefetch & mshrs[m].fill = F_ERROR end;

cover "prefetch present behind a held request"
  exists r : request_t do
    requests[r].kind = K_PREFETCH & port_head(r) & line_held(requests[r].line)
  end;

cover "prefetch present on a fill"
  exists r : request_t do
    requests[r].kind = K_PREFETCH & port_head(r) & find_mshr(requests[r].line) != MSHR_COUNT
  end;

cover "prefetch dropped for a poisoned line"
  exists r : request_t do
    requests[r].kind = K_PREFETCH & port_head(r) & prefetch_decision(r) = PF_DROP_POISON
  end;

cover "prefetch dropped for want of free MSHRs"
  exists r : request_t do
    requests[r].kind = K_PREFETCH & port_head(r) & prefetch_decision(r) = PF_DROP_MSHR_FREE
  end;

cover "prefetch dropped behind an MSHR waiter"
  exists r : request_t do
    requests[r].kind = K_PREFETCH & port_head(r) & prefetch_decision(r) = PF_DROP_MSHR_WAITER
  end;

cover "prefetch dropped without a victim"
  exists r : request_t do
    requests[r].kind = K_PREFETCH & port_head(r) & prefetch_decision(r) = PF_DROP_NO_VICTIM
  end;

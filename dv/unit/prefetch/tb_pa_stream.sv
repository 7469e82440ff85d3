// ============================================================================
// tb_pa_stream.sv : stream prefetcher unit testbench
// ============================================================================

`timescale 1ns / 1ps

module tb_pa_stream;
  import mnd_pkg::*;
  import mnd_pa_stream_model_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam int unsigned PORT = 2;
  localparam longint WATCHDOG_CYCLES = 1_500_000;
  localparam int DRAIN_LIMIT = 4000;
  // Longer than the stamp window, so a paced partition has resumed
  localparam int QUIET_CYCLES = PF_WINDOW + 16;
  // Lines of the region each random stream keeps to
  localparam longint REGION_LINES = 4096;
  localparam longint STREAM_BASE = 64'h0_0100_0000;
  localparam longint NOISE_BASE = 64'h1_0000_0000;

  int unsigned random_cycles = 300000;
  bit          trace = 1'b0;
  int          error_print_limit = 20;

  // ==========================================================================
  // Clock, reset, cycle count
  // ==========================================================================

  logic   clk;
  logic   rst_n;
  longint cycle;
  int     errors;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  function automatic void fail(string text);
    errors++;
    if (errors <= error_print_limit) $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  // ==========================================================================
  // Device under test
  // ==========================================================================

  mnd_cfg_if cfg ();
  mnd_req_if pf_req ();

  logic       train_valid;
  mnd_req_t   train_req;
  logic [1:0] pf_gen_busy;

  mnd_pa_stream #(
      .PORT_INDEX(PORT)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg        (cfg),
      .train_valid(train_valid),
      .train_req  (train_req),
      .pf_req     (pf_req),
      .pf_gen_busy(pf_gen_busy)
  );

  // ==========================================================================
  // Settings driven on cfg
  // ==========================================================================

  mnd_part_cfg_t        active_cfg [NUM_PARTS];
  mnd_pf_cfg_t          active_pf  [NUM_PARTS];
  logic                 part_en;
  logic                 gen;
  logic                 accept;
  logic [NUM_PARTS-1:0] part_change;

  always_comb begin
    for (int p = 0; p < NUM_PARTS; p++) begin
      cfg.part_cfg[p] = active_cfg[p];
      cfg.pf_cfg[p]   = active_pf[p];
      cfg.max_age[p]  = active_cfg[p].max_age;
    end
    cfg.part_en     = part_en;
    cfg.gen         = gen;
    cfg.accept      = accept;
    cfg.part_change = part_change;
    cfg.epoch_pulse = part_change;
    cfg.pf_disable  = '0;
    for (int q = 0; q < MAX_PORTS; q++) begin
      for (int e = 0; e < QOS_MAP_ENTRIES; e++) cfg.qos_map[q][e] = PART_W'(e >> QOS_W);
    end
    for (int r = 0; r < NUM_REGIONS; r++) cfg.region[r] = '0;
  end

  function automatic mnd_part_cfg_t random_part_cfg();
    mnd_part_cfg_t value;
    value.way_mask    = 16'($urandom);
    value.read_alloc  = 1'($urandom);
    value.write_alloc = 1'($urandom);
    value.stash_en    = 1'($urandom);
    value.prot_cap    = PROT_CAP_W'($urandom);
    value.max_age     = AGE_W'($urandom);
    value.lat_class   = mnd_class_e'($urandom_range(2));
    return value;
  endfunction

  // ==========================================================================
  // Model and per-cycle record
  // ==========================================================================

  mnd_stream_model model;

  // Inputs of every cycle, indexed by cycle
  mnd_part_cfg_t   seen_cfg    [$];
  logic            seen_part_en[$];
  logic            seen_gen    [$];
  logic            seen_accept [$];
  logic            seen_reset  [$];
  // Cycles of each partition's settings changes, oldest first
  longint          change_log  [NUM_PARTS][$];

  // Prefetches that left, in order
  typedef struct {
    longint cycle;
    int     part;
    longint line;
    int     entry;
    logic   gen;
    logic   part_en;
  } leave_t;

  leave_t          left_log    [$];
  // Earliest possible stamp cycle of each prefetch in left_log that matched
  longint          stamp_from  [$];
  int              stamp_part  [$];

  // Last cycle with a handshake or a valid prefetch
  longint          last_busy_cycle;

  // Request at the head and the cycle in which it was first offered
  longint          offer_cycle;
  mnd_req_t        offer_req;
  // Prefetches taken after waiting at the head, and those of them taken in
  // the second or a later cycle of a hold
  int              waited_offers = 0;
  int              held_offers = 0;

  // ==========================================================================
  // Monitor and checks
  // ==========================================================================

  logic            prev_valid;
  logic            prev_ready;
  logic            prev_gen;

  // Newest settings change of a partition at or before a cycle, -1 when none
  function automatic longint change_upto(int part, longint c);
    for (int i = change_log[part].size() - 1; i >= 0; i--) begin
      if (change_log[part][i] <= c) return change_log[part][i];
    end
    return -1;
  endfunction

  function automatic bit stamp_seen(mnd_stamp_t stamp, int part, longint from, longint to);
    for (longint s = to; s >= from && s >= 0; s--) begin
      if (seen_cfg[s*NUM_PARTS+part] == stamp.cfg && seen_part_en[s] == stamp.part_en &&
          seen_gen[s] == stamp.gen) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Prefetches of a partition whose stamps surely fall in the PF_WINDOW
  // cycles before this one stay within the window limit
  function automatic void check_window(int part, longint c);
    int count = 0;
    stamp_part.push_back(part);
    for (int i = stamp_from.size() - 1; i >= 0 && i >= stamp_from.size() - 200; i--) begin
      if (stamp_part[i] == part && stamp_from[i] >= c - PF_WINDOW) count++;
    end
    if (count > PF_WINDOW_LIMIT) begin
      fail($sformatf("partition %0d stamped %0d prefetches within %0d cycles", part, count, PF_WINDOW));
    end
  endfunction

  // A prefetch newly offered to the router. The head is a register, so one
  // offered in the first cycle of a hold was loaded before it and counts as
  // already offered. From the second cycle on the port offers nothing new.
  function automatic void check_offer(longint c, mnd_req_t req);
    if (c >= 1 && !seen_accept[c-1]) begin
      fail($sformatf("prefetch of line %09h first offered with cfg.accept low in the cycle before",
                     longint'(req.line)));
    end
    if (trace) $display("trace %0d: offer line %09h partition %0d", c, longint'(req.line), req.stamp.part);
  endfunction

  function automatic void check_leave(longint c, longint offer, mnd_req_t req);
    mnd_stream_entry entry;
    string           why;
    int              part = int'(req.stamp.part);
    longint          line = longint'(req.line);
    longint          from;
    longint          change;
    leave_t          record;

    if (req.write !== 1'b0 || req.port !== PORT_W'(PORT) || req.tag !== '0 || req.axi_id !== '0) begin
      fail($sformatf("prefetch of line %09h: write %b port %0d tag %0d id %0d, expected 0, %0d, 0, 0",
                     line, req.write, req.port, req.tag, req.axi_id, PORT));
    end

    entry = model.accept(offer, part, line, why);
    if (entry == null) begin
      fail($sformatf("prefetch not expected: %s", why));
      record.entry = -1;
    end else begin
      // Stamp from one cycle between the training that made the line due and
      // the cycle before it was offered, and never from before a settings
      // change that came before the offer
      from   = entry.issuable_from(line);
      change = change_upto(part, offer - 1);
      if (change > from) from = change;
      if (!stamp_seen(req.stamp, part, from, offer - 1)) begin
        fail($sformatf("prefetch of line %09h offered in cycle %0d stamped part_en %b gen %b cfg %h, no cycle from %0d to %0d had these settings of partition %0d",
                       line, offer, req.stamp.part_en, req.stamp.gen, req.stamp.cfg, from, offer - 1,
                       part));
      end
      record.entry = entry.id;
      stamp_from.push_back(from);
      check_window(part, c);
    end
    if (trace) begin
      $display("trace %0d: prefetch line %09h partition %0d gen %b part_en %b entry %0d offered %0d",
               c, line, part, req.stamp.gen, req.stamp.part_en, record.entry, offer);
    end
    record.cycle   = c;
    record.part    = part;
    record.line    = line;
    record.gen     = req.stamp.gen;
    record.part_en = req.stamp.part_en;
    left_log.push_back(record);
  endfunction

  always @(posedge clk) begin
    automatic longint c = cycle;
    for (int p = 0; p < NUM_PARTS; p++) seen_cfg.push_back(active_cfg[p]);
    seen_part_en.push_back(part_en);
    seen_gen.push_back(gen);
    seen_accept.push_back(accept);
    seen_reset.push_back(!rst_n);

    if (c >= 1 && seen_reset[c-1]) begin
      if (pf_req.valid !== 1'b0 || pf_gen_busy !== 2'b00) begin
        fail($sformatf("valid %b and pf_gen_busy %b in the cycle after reset", pf_req.valid, pf_gen_busy));
      end
    end

    if (rst_n) begin
      // An offered prefetch stays, unchanged, until the router takes it
      if (prev_valid && prev_ready !== 1'b1) begin
        if (pf_req.valid !== 1'b1) begin
          fail($sformatf("prefetch of line %09h offered from cycle %0d withdrawn before the router took it",
                         longint'(offer_req.line), offer_cycle));
        end else if (pf_req.req !== offer_req) begin
          fail($sformatf("prefetch of line %09h offered from cycle %0d changed to line %09h before the router took it",
                         longint'(offer_req.line), offer_cycle, longint'(pf_req.req.line)));
          offer_req = pf_req.req;
        end
      end else if (pf_req.valid === 1'b1) begin
        offer_cycle = c;
        offer_req   = pf_req.req;
        check_offer(c, pf_req.req);
      end

      if (pf_req.valid === 1'b1 && pf_req.ready === 1'b1) begin
        check_leave(c, offer_cycle, pf_req.req);
        if (offer_cycle < c) waited_offers++;
        if (offer_cycle < c && c >= 1 && !seen_accept[c] && !seen_accept[c-1]) held_offers++;
      end
      if (pf_req.valid === 1'b1) last_busy_cycle = c;

      // pf_gen_busy shows what the queue held in the previous cycle
      if (prev_valid && pf_gen_busy[prev_gen] !== 1'b1) begin
        fail($sformatf("pf_gen_busy %b after a prefetch of generation %0d was at the head",
                       pf_gen_busy, prev_gen));
      end
      // The queue is empty from the second cycle of a hold but for a head
      // offered before it, which the flag shows one cycle later
      if (c >= 3 && !seen_accept[c-1] && !seen_accept[c-2] && !seen_accept[c-3] &&
          pf_gen_busy !== (prev_valid ? 2'b01 << prev_gen : 2'b00)) begin
        fail($sformatf("pf_gen_busy %b with cfg.accept low for three cycles, head valid %b generation %0d",
                       pf_gen_busy, prev_valid, prev_gen));
      end
      if (pf_req.valid === 1'bx || pf_gen_busy[0] === 1'bx || pf_gen_busy[1] === 1'bx) begin
        fail("unknown value on pf_req.valid or pf_gen_busy");
      end
    end
    for (int p = 0; p < NUM_PARTS; p++) if (part_change[p]) change_log[p].push_back(c);
    prev_valid = rst_n && pf_req.valid === 1'b1;
    prev_ready = pf_req.ready;
    prev_gen   = pf_req.req.stamp.gen;
    if (c % 256 == 0) model.prune(prev_valid ? offer_cycle : c);
  end

  // ==========================================================================
  // Backpressure
  // ==========================================================================

  // Percentage of cycles with ready high; 100 and 0 hold it
  int ready_percent = 100;

  always @(negedge clk) begin
    pf_req.ready <= ready_percent >= 100 ? 1'b1 :
        ready_percent <= 0 ? 1'b0 : ($urandom_range(99) < ready_percent);
  end

  // ==========================================================================
  // Stimulus steps, each one cycle from a falling edge
  // ==========================================================================

  int trained_reads = 0;
  int untrained_reads = 0;

  function automatic mnd_req_t make_read(int part, longint line, bit read_alloc);
    mnd_req_t req;
    req                       = '0;
    req.line                  = LINE_ADDR_W'(line);
    req.write                 = 1'b0;
    req.beats                 = '1;
    req.port                  = PORT_W'(PORT);
    req.tag                   = ROB_W'($urandom);
    req.axi_id                = S_ID_W'($urandom);
    req.stamp.part            = PART_W'(part);
    req.stamp.cfg             = random_part_cfg();
    req.stamp.cfg.read_alloc  = read_alloc;
    req.stamp.part_en         = 1'($urandom);
    req.stamp.gen             = 1'($urandom);
    return req;
  endfunction

  // Whether a read of the partition trains now
  function automatic bit trains(int part, bit read_alloc);
    return read_alloc && active_pf[part].enable && accept;
  endfunction

  task automatic idle(int cycles);
    repeat (cycles) begin
      @(negedge clk);
      train_valid = 1'b0;
      part_change = '0;
    end
  endtask

  // One demand read line request
  task automatic demand(int part, longint line, bit read_alloc = 1'b1);
    @(negedge clk);
    part_change = '0;
    train_valid = 1'b1;
    train_req   = make_read(part, line, read_alloc);
    if (trains(part, read_alloc)) begin
      bit unsure;
      if (model.match_count(part, line, unsure) > 1 || unsure) begin
        $fatal(1, "stimulus: line %09h of partition %0d matches several entries or depends on the queue",
               line, part);
      end
      model.train(cycle, part, line, int'(active_pf[part].distance));
      trained_reads++;
      if (trace) $display("trace %0d: read line %09h partition %0d trains", cycle, line, part);
    end else begin
      untrained_reads++;
    end
  endtask

  // A stream of reads, one every gap cycles
  task automatic demand_run(int part, longint first, int dir, int count, int step = 1, int gap = 0);
    for (int i = 0; i < count; i++) begin
      demand(part, first + dir * step * i);
      if (gap > 0) idle(gap);
    end
  endtask

  // New active settings of a partition at an epoch boundary, with quiet
  // cycles around it so that no training straddles the change
  task automatic change_settings(int part, mnd_part_cfg_t part_cfg, bit enable, int distance);
    idle(4);
    @(negedge clk);
    train_valid                = 1'b0;
    part_change                = '0;
    part_change[part]          = 1'b1;
    active_cfg[part]           = part_cfg;
    active_pf[part].enable     = enable;
    active_pf[part].distance   = PF_DIST_W'(distance);
    model.clear_part(part, cycle);
    idle(4);
  endtask

  task automatic set_prefetch(int part, bit enable, int distance);
    mnd_part_cfg_t value = active_cfg[part];
    value.way_mask = value.way_mask ^ 16'h0001;
    change_settings(part, value, enable, distance);
  endtask

  // cfg.accept low for a number of cycles, trainings inside are ignored;
  // hold_ready, when set, is the router's ready percentage from the hold on
  task automatic hold_ports(int cycles, int part = -1, longint line = 0, int hold_ready = -1);
    idle(4);
    @(negedge clk);
    train_valid = 1'b0;
    part_change = '0;
    accept      = 1'b0;
    if (hold_ready >= 0) ready_percent = hold_ready;
    model.clear_all(cycle);
    if (trace) $display("trace %0d: cfg.accept low for %0d cycles", cycle, cycles);
    for (int i = 1; i < cycles; i++) begin
      @(negedge clk);
      // Demand reads already accepted still arrive during the hold
      train_valid = part >= 0 && i > 4 && i < cycles - 4;
      if (train_valid) train_req = make_read(part, line + i, 1'b1);
    end
    @(negedge clk);
    train_valid = 1'b0;
    accept      = 1'b1;
    idle(4);
  endtask

  // ==========================================================================
  // Checkpoints
  // ==========================================================================

  // With ready held high and no training, every line owed must have left
  // and the queue must be empty
  task automatic drain(string where);
    int    saved = ready_percent;
    int    quiet = 0;
    int    waited = 0;
    string text;
    ready_percent = 100;
    while (quiet < QUIET_CYCLES && waited < DRAIN_LIMIT) begin
      idle(1);
      waited++;
      if (cycle - last_busy_cycle > 1) quiet++;
      else quiet = 0;
    end
    if (quiet < QUIET_CYCLES) fail($sformatf("%s: prefetches still leaving after %0d cycles", where, waited));
    if (model.owed(text) != 0) fail($sformatf("%s: entries stopped short of their limit:%s", where, text));
    if (pf_gen_busy !== 2'b00) fail($sformatf("%s: pf_gen_busy %b with the queue drained", where, pf_gen_busy));
    ready_percent = saved;
  endtask

  function automatic int mark();
    return left_log.size();
  endfunction

  // Lines of a partition that left since a mark, against a list
  function automatic void expect_lines(string what, int from, int part, longint lines[$]);
    longint got[$];
    string  text = "";
    for (int i = from; i < left_log.size(); i++) begin
      if (left_log[i].part == part) got.push_back(left_log[i].line);
    end
    if (got != lines) begin
      foreach (got[i]) text = {text, $sformatf(" %0h", got[i])};
      text = {text, " expected"};
      foreach (lines[i]) text = {text, $sformatf(" %0h", lines[i])};
      fail($sformatf("%s: lines left:%s", what, text));
    end
  endfunction

  typedef longint line_list_t[$];

  function automatic line_list_t range_of(longint first, longint last);
    line_list_t lines;
    int dir = last >= first ? 1 : -1;
    for (longint line = first; dir * (last - line) >= 0; line += dir) lines.push_back(line);
    return lines;
  endfunction

  function automatic int left_since(int from, int part);
    int count = 0;
    for (int i = from; i < left_log.size(); i++) if (left_log[i].part == part) count++;
    return count;
  endfunction

  // ==========================================================================
  // Directed cases
  // ==========================================================================

  // A page-aligned line far from every other case
  longint next_area = STREAM_BASE;

  function automatic longint fresh_page();
    longint line = next_area;
    next_area += REGION_LINES;
    return line;
  endfunction

  task automatic case_ascending();
    longint page = fresh_page();
    longint lines[$];
    int     start;
    set_prefetch(1, 1'b1, 32);

    // Two steps confirm, and the second step issues the distance ahead
    start = mark();
    demand(1, page + 5);
    demand(1, page + 6);
    idle(40);
    expect_lines("ascending: before confirmation", start, 1, lines);
    demand(1, page + 7);
    drain("ascending: confirmed");
    lines = range_of(page + 8, page + 39);
    expect_lines("ascending: confirmed at line 7, distance 32", start, 1, lines);

    // One line per demand line, then the page end holds the stream
    start = mark();
    demand_run(1, page + 8, 1, 24, 1, 3);
    drain("ascending: page end");
    lines = range_of(page + 40, page + 63);
    expect_lines("ascending: up to the page end", start, 1, lines);

    start = mark();
    demand_run(1, page + 32, 1, 32, 1, 3);
    drain("ascending: at the page end");
    lines.delete();
    expect_lines("ascending: nothing past the page end before a demand read there", start, 1,
                 lines);

    // A demand read in the next page continues the stream there
    start = mark();
    demand(1, page + 64);
    drain("ascending: next page");
    lines = range_of(page + 65, page + 96);
    expect_lines("ascending: continued into the next page", start, 1, lines);
  endtask

  task automatic case_descending_two_steps();
    longint page = fresh_page() + 128;
    longint lines[$];
    int     start;
    set_prefetch(2, 1'b1, 1);

    // Distance 1 with steps of two: one line below each demand line
    start = mark();
    demand(2, page + 40);
    demand(2, page + 38);
    idle(20);
    expect_lines("descending: one step", start, 2, lines);
    demand(2, page + 36);
    drain("descending: confirmed");
    lines = '{page + 35};
    expect_lines("descending: distance 1 confirmed at line 36", start, 2, lines);
    start = mark();
    for (int k = 0; k < 16; k++) begin
      demand(2, page + 34 - 2 * k);
      idle(8);
    end
    drain("descending: distance 1");
    lines.delete();
    for (int k = 0; k < 16; k++) lines.push_back(page + 33 - 2 * k);
    expect_lines("descending: distance 1, steps of two", start, 2, lines);

    // At the first line of the page the stream waits for a demand read below
    start = mark();
    demand(2, page + 2);
    demand(2, page + 0);
    idle(20);
    demand(2, page + 0);
    drain("descending: page start");
    lines = '{page + 1};
    expect_lines("descending: nothing below the page start", start, 2, lines);
    start = mark();
    demand(2, page - 1);
    drain("descending: previous page");
    lines = '{page - 2};
    expect_lines("descending: continued into the page below", start, 2, lines);
  endtask

  task automatic case_window();
    longint base = fresh_page() + 100 - 64;
    longint lines[$];
    int     start;
    set_prefetch(3, 1'b1, 4);

    // Steps of one and two, with repeated lines between them
    start = mark();
    demand(3, base + 0);
    demand(3, base + 0);
    demand(3, base + 1);
    demand(3, base + 1);
    idle(10);
    expect_lines("window: one step and same lines", start, 3, lines);
    demand(3, base + 3);
    drain("window: confirmed by a step of two");
    lines = range_of(base + 4, base + 7);
    expect_lines("window: confirmed at line 3, distance 4", start, 3, lines);
    start = mark();
    demand(3, base + 5);
    drain("window: step of two");
    demand(3, base + 6);
    drain("window: step of one");
    demand(3, base + 6);
    drain("window: same line");
    lines = range_of(base + 8, base + 10);
    expect_lines("window: limits 9, 10, 10", start, 3, lines);

    // A line ahead that the entry has already issued advances it
    start = mark();
    demand(3, base + 9);
    drain("window: issued line three ahead");
    lines = range_of(base + 11, base + 13);
    expect_lines("window: a read of an issued line advances the entry", start, 3, lines);

    // A line past the limit and the pointer starts a new entry
    start = mark();
    lines.delete();
    demand(3, base + 17);
    demand(3, base + 18);
    drain("window: past the pointer");
    expect_lines("window: a line past the pointer starts a new entry", start, 3, lines);
    demand(3, base + 19);
    drain("window: second stream confirmed");
    lines = range_of(base + 20, base + 23);
    expect_lines("window: second stream confirmed at line 19", start, 3, lines);
  endtask

  // Four streams of a partition, touched in a known order; a fifth line takes
  // the least recently used entry
  task automatic case_lru();
    longint bases[5];
    longint lines[$];
    int     start;
    set_prefetch(4, 1'b1, 8);
    foreach (bases[k]) bases[k] = fresh_page() + 20;
    for (int k = 0; k < 4; k++) demand_run(4, bases[k], 1, 3);
    drain("lru: four streams");
    // Recency: stream 0 and 2 touched again, so 1 is the oldest, then 3
    demand(4, bases[0] + 2);
    demand(4, bases[2] + 2);
    demand(4, bases[4]);
    drain("lru: fifth line");
    start = mark();
    demand(4, bases[0] + 3);
    demand(4, bases[2] + 3);
    demand(4, bases[3] + 3);
    drain("lru: three streams step");
    lines = '{bases[0] + 11, bases[2] + 11, bases[3] + 11};
    lines.sort();
    begin
      longint got[$];
      for (int i = start; i < left_log.size(); i++) if (left_log[i].part == 4) got.push_back(left_log[i].line);
      got.sort();
      if (got != lines) fail($sformatf("lru: %0d lines left after the survivors stepped, expected 3", got.size()));
    end
    start = mark();
    demand(4, bases[1] + 3);
    demand(4, bases[1] + 4);
    drain("lru: replaced stream steps");
    lines.delete();
    expect_lines("lru: the replaced stream must train again", start, 4, lines);
  endtask

  // Another partition's reads, on the same lines, never train or replace
  task automatic case_partitions();
    longint bases[4];
    longint lines[$];
    int     start;
    set_prefetch(5, 1'b1, 6);
    set_prefetch(6, 1'b1, 6);
    foreach (bases[k]) bases[k] = fresh_page() + 10;
    for (int k = 0; k < 4; k++) demand_run(5, bases[k], 1, 3);
    drain("partitions: four streams of 5");
    start = mark();
    // Partition 6 reads the next lines of 5's streams and many other lines
    for (int k = 0; k < 4; k++) demand(6, bases[k] + 3);
    for (int k = 0; k < 24; k++) demand(6, NOISE_BASE + longint'(k) * 97);
    // Partition 7 with its prefetcher off reads them as well
    set_prefetch(7, 1'b0, 32);
    for (int k = 0; k < 4; k++) demand_run(7, bases[k] + 3, 1, 3);
    drain("partitions: foreign reads");
    expect_lines("partitions: partition 5 after foreign reads", start, 5, lines);
    expect_lines("partitions: partition 7 with its prefetcher off", start, 7, lines);
    start = mark();
    for (int k = 0; k < 4; k++) demand(5, bases[k] + 3);
    drain("partitions: own streams step");
    if (left_since(start, 5) != 4) begin
      fail($sformatf("partitions: %0d lines of partition 5 left after each stream stepped once, expected 4",
                     left_since(start, 5)));
    end
  endtask

  // Stamps without READ_ALLOC, or of a partition with ENABLE clear, never train
  task automatic case_no_training();
    longint page = fresh_page() + 8;
    longint lines[$];
    int     start;
    set_prefetch(0, 1'b1, 32);
    start = mark();
    for (int k = 0; k < 6; k++) demand(0, page + k, 1'b0);
    drain("no training: READ_ALLOC clear");
    expect_lines("no training: READ_ALLOC clear", start, 0, lines);
    demand(0, page + 6);
    demand(0, page + 7);
    idle(10);
    expect_lines("no training: first trained read allocates", start, 0, lines);
    demand(0, page + 8);
    drain("no training: confirmed");
    if (left_since(start, 0) != 32) fail("no training: stream confirmed after three trained reads must issue 32 lines");

    set_prefetch(0, 1'b0, 32);
    start = mark();
    demand_run(0, page + 200, 1, 12);
    drain("no training: ENABLE clear");
    expect_lines("no training: ENABLE clear", start, 0, lines);
  endtask

  // Streams and queue forgotten while cfg.accept is low, the head offered
  // before the hold kept until the router takes it
  task automatic case_hold();
    longint page = fresh_page() + 8;
    longint lines[$];
    int     start;
    set_prefetch(1, 1'b1, 32);
    ready_percent = 0;
    demand_run(1, page, 1, 3);
    idle(20);
    start = mark();
    hold_ports(40, 1, page + 3);
    if (pf_req.valid !== 1'b1 || longint'(pf_req.req.line) != page + 3) begin
      fail($sformatf("hold: head valid %b line %09h after the hold, expected line %09h offered before it",
                     pf_req.valid, longint'(pf_req.req.line), page + 3));
    end
    ready_percent = 100;
    idle(20);
    lines = '{page + 3};
    expect_lines("hold: only the head offered before the hold leaves", start, 1, lines);

    // The same with the router taking the head during the hold
    ready_percent = 0;
    demand_run(1, page + 200, 1, 3);
    idle(20);
    start = mark();
    hold_ports(40, 1, page + 203, 60);
    ready_percent = 100;
    idle(10);
    if (left_since(start, 1) != 1) fail($sformatf("hold: %0d prefetches left across the hold, expected the head",
                                                  left_since(start, 1)));
    ready_percent = 0;
    idle(4);
    lines.delete();
    start = mark();
    // The stream must train again: two reads leave nothing
    demand(1, page + 40);
    demand(1, page + 41);
    ready_percent = 100;
    idle(30);
    expect_lines("hold: old stream after the hold", start, 1, lines);
    demand(1, page + 42);
    drain("hold: trained again");
    lines = range_of(page + 43, model.page_last(page + 42));
    expect_lines("hold: trained again after the hold", start, 1, lines);
  endtask

  // A settings change of one partition clears its entries and queued
  // prefetches, and only those; its head offered before the change is kept
  task automatic case_part_change();
    longint page_a = fresh_page() + 4;
    longint page_b = fresh_page() + 4;
    longint lines[$];
    int     start;
    int     from_b;
    set_prefetch(2, 1'b1, 32);
    set_prefetch(3, 1'b1, 32);
    ready_percent = 0;
    demand_run(2, page_a, 1, 3);
    demand_run(3, page_b, 1, 3);
    idle(20);
    start = mark();
    set_prefetch(2, 1'b1, 16);
    ready_percent = 100;
    drain("settings change");
    lines = '{page_a + 3};
    expect_lines("settings change: only the head offered before the change", start, 2, lines);
    from_b = left_since(start, 3);
    if (from_b != 32) fail($sformatf("settings change: %0d prefetches of the other partition left, expected 32", from_b));
    start = mark();
    demand(2, page_a + 3);
    demand(2, page_a + 4);
    idle(20);
    if (left_since(start, 2) != 0) fail("settings change: the changed partition's stream was not forgotten");
    demand(2, page_a + 5);
    drain("settings change: trained again");
    if (left_since(start, 2) != 16) fail($sformatf("settings change: %0d lines at the new distance 16",
                                                   left_since(start, 2)));
  endtask

  longint busy_after_old = -1;
  logic   busy_trace     [longint];

  always @(posedge clk) busy_trace[cycle] = pf_gen_busy[~gen];

  // A full queue holds its stamps through a generation toggle, and
  // pf_gen_busy follows what the queue held
  task automatic case_stamps();
    longint page = fresh_page() + 16;
    int     start;
    int     old_count = 0;
    logic   old_gen = gen;
    logic   old_part_en = part_en;
    longint last_old = -1;
    bit     mixed = 0;
    set_prefetch(4, 1'b1, 32);
    ready_percent = 0;
    demand_run(4, page, 1, 3);
    idle(30);
    if (pf_gen_busy !== 2'b01 << old_gen) fail($sformatf("stamps: pf_gen_busy %b with a full queue of generation %0d",
                                                    pf_gen_busy, old_gen));
    @(negedge clk);
    gen     = ~gen;
    part_en = ~part_en;
    idle(20);
    if (pf_gen_busy !== 2'b01 << old_gen) fail($sformatf("stamps: pf_gen_busy %b with the full queue held after a toggle",
                                                    pf_gen_busy));
    start = mark();
    ready_percent = 100;
    drain("stamps");
    for (int i = start; i < left_log.size(); i++) begin
      if (left_log[i].gen == old_gen && left_log[i].part_en == old_part_en) begin
        if (old_count != i - start) mixed = 1;
        old_count++;
        last_old = left_log[i].cycle;
      end else if (left_log[i].gen != ~old_gen || left_log[i].part_en != ~old_part_en) begin
        fail("stamps: a prefetch mixed the generation and PART_EN of two cycles");
      end
    end
    if (mixed) fail("stamps: a prefetch stamped before the toggle left after one stamped after it");
    if (old_count != PF_QUEUE_DEPTH) fail($sformatf("stamps: %0d prefetches held through the toggle, the queue holds %0d",
                                                  old_count, PF_QUEUE_DEPTH));
    if (left_since(start, 4) != 32) fail($sformatf("stamps: %0d lines left, expected 32", left_since(start, 4)));
    busy_after_old = last_old;
  endtask

  // Two cycles after the last old prefetch left, its generation flag falls
  task automatic check_busy_fall();
    logic old = ~gen;
    idle(2);
    if (busy_after_old < 0) return;
    if (busy_trace[busy_after_old + 1] !== 1'b1 || busy_trace[busy_after_old + 2] !== 1'b0) begin
      fail($sformatf("stamps: pf_gen_busy[%0d] is %b, %b in the two cycles after the last old prefetch left",
                     old, busy_trace[busy_after_old + 1], busy_trace[busy_after_old + 2]));
    end
  endtask

  // One prefetch a cycle from a confirmed stream up to the stamp window's
  // limit, the rest once the first stamps leave the window
  task automatic case_rate();
    longint page = fresh_page() + 8;
    longint page_a = fresh_page() + 8;
    longint page_b = fresh_page() + 8;
    int     start;
    int     runs = 0;
    set_prefetch(5, 1'b1, 32);
    set_prefetch(6, 1'b1, 32);
    ready_percent = 100;
    start = mark();
    demand_run(5, page, 1, 3);
    drain("rate");
    if (left_since(start, 5) == 32) begin
      longint first = left_log[start].cycle;
      longint burst = left_log[start + PF_WINDOW_LIMIT - 1].cycle - first;
      longint resume = left_log[start + PF_WINDOW_LIMIT].cycle - first;
      if (burst > PF_WINDOW_LIMIT - 1 + 4) begin
        fail($sformatf("rate: the first %0d prefetches took %0d cycles", PF_WINDOW_LIMIT, burst + 1));
      end
      if (resume < PF_WINDOW - 2 || resume > PF_WINDOW + 6) begin
        fail($sformatf("rate: prefetch %0d left %0d cycles after the first, the window is %0d cycles",
                       PF_WINDOW_LIMIT + 1, resume, PF_WINDOW));
      end
    end else begin
      fail($sformatf("rate: %0d prefetches, expected 32", left_since(start, 5)));
    end

    // Streams of two partitions with lines due take turns
    ready_percent = 0;
    demand_run(5, page_a, 1, 3);
    demand_run(6, page_b, 1, 3);
    idle(20);
    start = mark();
    ready_percent = 100;
    drain("turns");
    for (int i = start + PF_QUEUE_DEPTH + 1; i < start + 40 && i < left_log.size(); i++) begin
      if (left_log[i].entry == left_log[i-1].entry) runs++;
    end
    if (runs != 0) fail($sformatf("turns: an entry issued twice in a row %0d times while another had lines due", runs));
  endtask

  // Demand faster than the prefetches can leave: overtaken lines are dropped
  task automatic case_overtaken();
    longint page = fresh_page();
    int     gaps_before = model.gaps;
    int     start = mark();
    set_prefetch(6, 1'b1, 8);
    ready_percent = 25;
    demand_run(6, page, 1, 200);
    drain("overtaken");
    if (model.gaps == gaps_before || left_since(start, 6) == 0) begin
      fail("overtaken: no prefetch was overtaken, the case does not test it");
    end
  endtask

  // ==========================================================================
  // Random traffic
  // ==========================================================================

  typedef struct {
    int     part;
    longint line;
    int     dir;
    int     left;
  } stream_t;

  stream_t streams[$];
  int      events_change = 0;
  int      events_hold = 0;
  int      events_toggle = 0;

  function automatic int random_distance();
    int choices[9] = '{1, 2, 3, 4, 7, 8, 16, 31, 32};
    return choices[$urandom_range(8)];
  endfunction

  // A read that either continues one entry or starts one away from every
  // other, so that no two entries of a partition share lines
  function automatic bit fits(int part, longint line);
    bit unsure;
    int count = model.match_count(part, line, unsure);
    return !unsure && (count == 1 || (count == 0 && !model.near_entry(part, line, PF_MAX_DIST + 8)));
  endfunction

  task automatic random_traffic(int unsigned cycles);
    longint stop = cycle + cycles;
    int     rate = 100;
    int     parts_live = 8;
    for (int p = 0; p < NUM_PARTS; p++) begin
      set_prefetch(p, $urandom_range(9) != 0, random_distance());
    end
    while (cycle < stop) begin
      int pick = $urandom_range(9999);

      // Segments of different load and backpressure
      if (cycle % 2048 == 0) begin
        int modes[6] = '{100, 90, 50, 20, 0, 100};
        ready_percent = modes[$urandom_range(5)];
        rate = $urandom_range(1, 4) * 25;
      end
      if (ready_percent == 0 && $urandom_range(199) == 0) ready_percent = 100;

      if (pick < 6) begin
        int part = $urandom_range(NUM_PARTS - 1);
        change_settings(part, random_part_cfg(), $urandom_range(7) != 0, random_distance());
        events_change++;
      end else if (pick < 8) begin
        hold_ports($urandom_range(3, 60), $urandom_range(NUM_PARTS - 1), NOISE_BASE + $urandom_range(1 << 20));
        events_hold++;
      end else if (pick < 20) begin
        @(negedge clk);
        train_valid = 1'b0;
        if ($urandom_range(1)) gen = ~gen;
        else part_en = ~part_en;
        events_toggle++;
      end else if ($urandom_range(99) >= rate) begin
        idle(1);
      end else begin
        int action = $urandom_range(99);
        if (streams.size() < 12 && (action < 8 || streams.size() == 0)) begin
          stream_t stream;
          stream.part = $urandom_range(NUM_PARTS - 1);
          stream.dir  = $urandom_range(1) ? 1 : -1;
          stream.line = fresh_page() + REGION_LINES / 2 + $urandom_range(127) - 64;
          stream.left = $urandom_range(20, 400);
          streams.push_back(stream);
          idle(1);
        end else if (action < 80) begin
          int     index = $urandom_range(streams.size() - 1);
          int     kind = $urandom_range(99);
          int     step = kind < 70 ? 1 : (kind < 90 ? 2 : 0);
          longint line = streams[index].line + streams[index].dir * step;
          bit     read_alloc = $urandom_range(39) != 0;
          if (trains(streams[index].part, read_alloc) && !fits(streams[index].part, line)) begin
            streams.delete(index);
            idle(1);
          end else begin
            demand(streams[index].part, line, read_alloc);
            streams[index].line = line;
            streams[index].left = streams[index].left - 1;
            if (streams[index].left <= 0) streams.delete(index);
          end
        end else if (action < 90) begin
          // A read of another partition on a stream's next line
          int     index = $urandom_range(streams.size() - 1);
          int     part = $urandom_range(NUM_PARTS - 1);
          longint line = streams[index].line + streams[index].dir;
          if (part == streams[index].part || !fits(part, line)) idle(1);
          else demand(part, line);
        end else begin
          int     part = $urandom_range(NUM_PARTS - 1);
          longint line = NOISE_BASE + $urandom_range(1 << 22);
          if (!fits(part, line)) idle(1);
          else demand(part, line);
        end
      end

      if (cycle % 8192 < 2) drain("random traffic");
    end
    drain("random traffic end");
  endtask

  // ==========================================================================
  // Run
  // ==========================================================================

  initial begin
    model = new();
    errors = 0;
    last_busy_cycle = 0;
    prev_valid = 1'b0;
    prev_ready = 1'b0;
    prev_gen = 1'b0;
    offer_cycle = 0;
    offer_req = '0;
    void'($value$plusargs("CYCLES=%d", random_cycles));
    trace = $test$plusargs("TRACE");
    void'($value$plusargs("ERROR_LIMIT=%d", error_print_limit));

    for (int p = 0; p < NUM_PARTS; p++) begin
      active_cfg[p] = random_part_cfg();
      active_pf[p]  = '0;
      active_pf[p].distance = PF_DIST_W'(PF_MAX_DIST);
    end
    part_en     = 1'b0;
    gen         = 1'b0;
    accept      = 1'b0;
    part_change = '0;
    train_valid = 1'b0;
    train_req   = '0;
    rst_n       = 1'b0;
    repeat (8) @(negedge clk);
    rst_n = 1'b1;
    // Initialization keeps accept low for a while after reset
    repeat (8) @(negedge clk);
    accept = 1'b1;
    idle(8);

    case_ascending();
    case_descending_two_steps();
    case_window();
    case_lru();
    case_partitions();
    case_no_training();
    case_hold();
    case_part_change();
    case_stamps();
    check_busy_fall();
    case_rate();
    case_overtaken();
    $display("directed cases done at cycle %0d with %0d errors", cycle, errors);

    random_traffic(random_cycles);
    model.report();
    $display("random traffic: %0d settings changes, %0d holds, %0d toggles, %0d reads trained, %0d not",
             events_change, events_hold, events_toggle, trained_reads, untrained_reads);
    $display("handshakes: %0d after waiting at the head, %0d of them inside a hold", waited_offers, held_offers);
    if (model.ambiguous != 0) fail($sformatf("%0d reads matched several entries", model.ambiguous));
    if (model.replacements == 0 || model.gaps == 0 || model.page_clamps == 0 ||
        model.double_steps == 0 || events_hold == 0 || events_change == 0) begin
      fail("random traffic missed a case: replacement, overtaken line, page clamp, step of two, hold or settings change");
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $finish;
  end

endmodule

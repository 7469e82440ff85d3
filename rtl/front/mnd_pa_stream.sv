// ============================================================================
// mnd_pa_stream.sv : stream table, prefetch issue and prefetch queue
// ============================================================================

module mnd_pa_stream
  import mnd_pkg::*;
#(
    parameter int unsigned PORT_INDEX = 0
) (
    input logic           clk,
    input logic           rst_n,
          mnd_cfg_if.unit cfg,

    // Read line requests as the burst splitter issues them
    input logic     train_valid,
    input mnd_req_t train_req,

    // Prefetches to the router
    mnd_req_if.src pf_req,

    output logic [1:0] pf_gen_busy
);

  // ==========================================================================
  // Types and sizes
  // ==========================================================================
  localparam int unsigned ENTRY_W = $clog2(PF_ENTRIES);
  localparam int unsigned MEMBER_W = $clog2(PF_ENTRIES_PER_PART);
  localparam int unsigned PAGE_W = LINE_ADDR_W - PAGE_LINES_W;
  localparam int unsigned AHEAD_W = PF_DIST_W;
  localparam int unsigned RANK_W = $clog2(PF_QUEUE_DEPTH + 1);
  localparam int unsigned GENS = 2;
  localparam int unsigned COUNT_W = $clog2(PF_WINDOW_LIMIT + 1);

  typedef enum logic [1:0] {
    DIR_NONE = 2'd0,
    DIR_UP   = 2'd1,
    DIR_DOWN = 2'd2
  } dir_e;

  typedef enum logic [1:0] {
    STEPS_NONE      = 2'd0,
    STEPS_ONE       = 2'd1,
    STEPS_CONFIRMED = 2'd2
  } steps_e;

  // Queued prefetch; stale is the registered result of the overtaken compare
  typedef struct packed {
    logic [LINE_ADDR_W-1:0] line;
    logic [ENTRY_W-1:0]     entry;
    mnd_stamp_t             stamp;
    logic                   stale;
  } slot_t;

  // ==========================================================================
  // Settings per partition
  // ==========================================================================
  // A partition's entries and queued prefetches are dropped while the port is
  // held and at an epoch boundary that changes the partition's settings.
  logic [NUM_PARTS-1:0] pf_enable;
  logic [NUM_PARTS-1:0] part_clear;
  logic [  AHEAD_W-1:0] distance   [NUM_PARTS];

  for (genvar p = 0; p < NUM_PARTS; p++) begin : g_part_cfg
    logic [AHEAD_W-1:0] setting;

    assign setting       = cfg.pf_cfg[p].distance;
    assign pf_enable[p]  = cfg.pf_cfg[p].enable;
    assign part_clear[p] = ~cfg.accept | cfg.part_change[p];

    // The register file delivers 1 to 32. Other values are clamped anyway.
    always_comb begin
      if (setting == '0) begin
        distance[p] = AHEAD_W'(1);
      end else if (setting > AHEAD_W'(PF_MAX_DIST)) begin
        distance[p] = AHEAD_W'(PF_MAX_DIST);
      end else begin
        distance[p] = setting;
      end
    end
  end

  // ==========================================================================
  // Stream table
  // ==========================================================================
  // Pointer and limit are kept as line counts ahead of the last line. Both
  // stay inside the last line's page, so the issue test, the page clamp and
  // the issued line's offset are six bits wide.
  logic   [ PF_ENTRIES-1:0] entry_valid_q;
  logic   [LINE_ADDR_W-1:0] entry_last_q  [PF_ENTRIES];
  dir_e                     entry_dir_q   [PF_ENTRIES];
  steps_e                   entry_steps_q [PF_ENTRIES];
  logic   [    AHEAD_W-1:0] entry_ahead_q [PF_ENTRIES];
  logic   [    AHEAD_W-1:0] entry_limit_q [PF_ENTRIES];

  logic   [ PF_ENTRIES-1:0] entry_write;
  logic   [ PF_ENTRIES-1:0] entry_issued;
  logic   [ PF_ENTRIES-1:0] has_lines_q;
  logic   [ PF_ENTRIES-1:0] grant;
  logic                     queue_full;
  logic   [  NUM_PARTS-1:0] window_full_q;

  // ==========================================================================
  // Training register
  // ==========================================================================
  // Only the qualifier is formed on the splitter's issue path. The neighbour
  // lines are formed from the register and registered again, so the table
  // compare sees only equality tests.
  logic                     train_valid_q;
  logic   [     PART_W-1:0] train_part_q;
  logic   [LINE_ADDR_W-1:0] train_line_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      train_valid_q <= 1'b0;
    end else begin
      train_valid_q <= train_valid & train_req.stamp.cfg.read_alloc &
          pf_enable[train_req.stamp.part] & ~part_clear[train_req.stamp.part];
    end
  end

  always_ff @(posedge clk) begin
    if (train_valid) begin
      train_part_q <= train_req.stamp.part;
      train_line_q <= train_req.line;
    end
  end

  // ==========================================================================
  // Candidate register
  // ==========================================================================
  // An entry moving up one or two lines holds the line below by one or two,
  // and one moving down holds the line above.
  logic                   cand_valid_q;
  logic [     PART_W-1:0] cand_part_q;
  logic [LINE_ADDR_W-1:0] cand_line_q;
  logic [LINE_ADDR_W-1:0] cand_below_one_q;
  logic [LINE_ADDR_W-1:0] cand_below_two_q;
  logic [LINE_ADDR_W-1:0] cand_above_one_q;
  logic [LINE_ADDR_W-1:0] cand_above_two_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cand_valid_q <= 1'b0;
    end else begin
      cand_valid_q <= train_valid_q & ~part_clear[train_part_q];
    end
  end

  always_ff @(posedge clk) begin
    if (train_valid_q) begin
      cand_part_q      <= train_part_q;
      cand_line_q      <= train_line_q;
      cand_below_one_q <= train_line_q - LINE_ADDR_W'(1);
      cand_below_two_q <= train_line_q - LINE_ADDR_W'(2);
      cand_above_one_q <= train_line_q + LINE_ADDR_W'(1);
      cand_above_two_q <= train_line_q + LINE_ADDR_W'(2);
    end
  end

  // ==========================================================================
  // Distance from each entry's last line
  // ==========================================================================
  // Formed for every entry from its own registers, beside the partition
  // select. The gap is the candidate's offset from the last line in the
  // entry's direction, modulo the page. The pointer stays inside the last
  // line's page, so rest > 0 only for a line of that page at or behind the
  // pointer, and for a step into the next page rest is never above 0.
  logic [PF_ENTRIES-1:0] entry_behind;
  logic [   AHEAD_W:0] entry_rest [PF_ENTRIES];

  for (genvar e = 0; e < PF_ENTRIES; e++) begin : g_entry_gap
    logic [PAGE_LINES_W-1:0] last_offset;
    logic [PAGE_LINES_W-1:0] gap;

    assign last_offset = entry_last_q[e][PAGE_LINES_W-1:0];
    assign gap = (entry_dir_q[e] == DIR_UP) ? cand_line_q[PAGE_LINES_W-1:0] - last_offset :
        last_offset - cand_line_q[PAGE_LINES_W-1:0];
    assign entry_rest[e] = {1'b0, entry_ahead_q[e]} - (AHEAD_W + 1)'(gap);
    assign entry_behind[e] = (entry_steps_q[e] == STEPS_CONFIRMED) & ~entry_rest[e][AHEAD_W] &
        (entry_rest[e] != '0);
  end

  // ==========================================================================
  // Compare with the partition's entries
  // ==========================================================================
  logic   [PF_ENTRIES_PER_PART-1:0] member_match;
  logic   [PF_ENTRIES_PER_PART-1:0] member_same;
  logic   [PF_ENTRIES_PER_PART-1:0] member_up;
  steps_e                           member_steps [PF_ENTRIES_PER_PART];

  for (genvar m = 0; m < PF_ENTRIES_PER_PART; m++) begin : g_member
    logic [    ENTRY_W-1:0] index;
    logic                   valid;
    logic [LINE_ADDR_W-1:0] last;
    dir_e                   dir;
    logic                   up_one;
    logic                   up_two;
    logic                   down_one;
    logic                   down_two;
    logic                   same_page;
    logic                   issued;
    logic                   up;
    logic                   down;

    assign index           = {cand_part_q, MEMBER_W'(m)};
    assign valid           = entry_valid_q[index];
    assign last            = entry_last_q[index];
    assign dir             = entry_dir_q[index];
    assign member_steps[m] = entry_steps_q[index];

    assign member_same[m]  = (last == cand_line_q);
    assign up_one          = (last == cand_below_one_q);
    assign up_two          = (last == cand_below_two_q);
    assign down_one        = (last == cand_above_one_q);
    assign down_two        = (last == cand_above_two_q);
    assign same_page       = (last[LINE_ADDR_W-1-:PAGE_W] == cand_line_q[LINE_ADDR_W-1-:PAGE_W]);

    // A confirmed entry also takes a line it has already issued
    assign issued          = same_page & entry_behind[index];

    // An entry with no direction yet matches either way
    assign up              = (dir != DIR_DOWN) & (up_one | up_two);
    assign down            = (dir != DIR_UP) & (down_one | down_two);

    assign member_match[m] = valid & (member_same[m] | up | down | issued);
    assign member_up[m]    = up | (issued & (dir == DIR_UP));
  end

  // ==========================================================================
  // Winner and victim
  // ==========================================================================
  logic   [PF_ENTRIES_PER_PART-1:0] winner;
  logic                             hit;
  logic   [           MEMBER_W-1:0] winner_index;
  logic   [PF_ENTRIES_PER_PART-1:0] lru          [NUM_PARTS];
  logic   [PF_ENTRIES_PER_PART-1:0] touch;
  logic                             cand_write;
  logic                             win_same;
  logic                             win_up;
  steps_e                           win_steps;

  mnd_prio_enc #(
      .N(PF_ENTRIES_PER_PART)
  ) u_winner (
      .bits  (member_match),
      .onehot(winner),
      .index (winner_index),
      .valid (hit)
  );

  assign cand_write = cand_valid_q & ~part_clear[cand_part_q];
  assign touch = {PF_ENTRIES_PER_PART{cand_write}} & (hit ? winner : lru[cand_part_q]);

  for (genvar p = 0; p < NUM_PARTS; p++) begin : g_lru
    mnd_age_matrix #(
        .N(PF_ENTRIES_PER_PART)
    ) u_age (
        .clk     (clk),
        .rst_n   (rst_n),
        .alloc   (touch & {PF_ENTRIES_PER_PART{cand_part_q == PART_W'(p)}}),
        .eligible('1),
        .oldest  (lru[p])
    );
  end

  always_comb begin
    win_same  = |(winner & member_same);
    win_up    = |(winner & member_up);
    win_steps = STEPS_NONE;
    for (int m = 0; m < PF_ENTRIES_PER_PART; m++) begin
      win_steps = steps_e'(win_steps | ({2{winner[m]}} & member_steps[m]));
    end
  end

  // ==========================================================================
  // Entry update
  // ==========================================================================
  // A line with no match takes the victim with no direction. A step sets the
  // direction and a count of one, and a second step confirms the entry.
  // Every confirmed advance sets the limit to the distance clamped to the
  // page, and moves the pointer to the line after the demand line when the
  // step has reached it.
  dir_e   new_dir;
  steps_e new_steps;

  always_comb begin
    if (!hit) begin
      new_dir   = DIR_NONE;
      new_steps = STEPS_NONE;
    end else begin
      new_dir   = win_up ? DIR_UP : DIR_DOWN;
      new_steps = (win_steps == STEPS_NONE) ? STEPS_ONE : STEPS_CONFIRMED;
    end
  end

  // Limit of an advance for each partition, as a count ahead of the line
  logic [AHEAD_W-1:0] limit_up  [NUM_PARTS];
  logic [AHEAD_W-1:0] limit_down[NUM_PARTS];

  for (genvar p = 0; p < NUM_PARTS; p++) begin : g_part_limit
    logic [PAGE_LINES_W-1:0] offset;

    assign offset = cand_line_q[PAGE_LINES_W-1:0];
    assign limit_up[p] = (AHEAD_W'(~offset) < distance[p]) ? AHEAD_W'(~offset) : distance[p];
    assign limit_down[p] = (AHEAD_W'(offset) < distance[p]) ? AHEAD_W'(offset) : distance[p];
  end

  logic [PF_ENTRIES_PER_PART-1:0] member_confirms;

  for (genvar m = 0; m < PF_ENTRIES_PER_PART; m++) begin : g_member_outcome
    assign member_confirms[m] = member_match[m] & ~member_same[m] & (member_steps[m] != STEPS_NONE);
  end

  // The issue grant and the write settle late in the cycle, so the next
  // pointer and issue flag are formed for each outcome and they only select.
  // The issue flag holds pointer <= limit for a confirmed valid entry.
  for (genvar e = 0; e < PF_ENTRIES; e++) begin : g_entry
    localparam int unsigned PART = e / PF_ENTRIES_PER_PART;
    localparam int unsigned MEMBER = e % PF_ENTRIES_PER_PART;

    logic                 valid_next;
    steps_e               steps_next;
    logic                 confirmed;
    logic   [  AHEAD_W:0] rest;
    logic   [AHEAD_W-1:0] rest_bumped;
    logic   [AHEAD_W-1:0] limit;
    logic   [AHEAD_W-1:0] ahead_bumped;
    logic   [AHEAD_W-1:0] written_plain;
    logic   [AHEAD_W-1:0] written_bumped;
    logic                 written_lines_plain;
    logic                 written_lines_bumped;
    logic                 lines_bumped;

    assign entry_write[e]  = touch[MEMBER] & ~win_same & (cand_part_q == PART_W'(PART));
    assign entry_issued[e] = grant[e] & ~queue_full & ~part_clear[PART];

    always_comb begin
      if (part_clear[PART]) begin
        valid_next = 1'b0;
        steps_next = STEPS_NONE;
      end else if (entry_write[e]) begin
        valid_next = 1'b1;
        steps_next = new_steps;
      end else begin
        valid_next = entry_valid_q[e];
        steps_next = entry_steps_q[e];
      end
    end

    // A line issued in the cycle of an advance counts before the step. A
    // confirmed entry keeps a pointer that lies beyond the new last line, and
    // otherwise the pointer moves to the line after it.
    assign confirmed = (entry_steps_q[e] == STEPS_CONFIRMED);
    assign rest = entry_rest[e];
    assign rest_bumped = rest[AHEAD_W-1:0] + 1'b1;
    assign limit = (entry_dir_q[e] == DIR_UP) ? limit_up[PART] : limit_down[PART];
    assign ahead_bumped = entry_ahead_q[e] + 1'b1;
    assign written_plain = entry_behind[e] ? rest[AHEAD_W-1:0] : AHEAD_W'(1);
    assign written_bumped = (confirmed & ~rest[AHEAD_W]) ? rest_bumped : AHEAD_W'(1);
    assign written_lines_plain = member_confirms[MEMBER] & (written_plain <= limit);
    assign written_lines_bumped = member_confirms[MEMBER] & (written_bumped <= limit);
    assign lines_bumped = has_lines_q[e] & (entry_ahead_q[e] < entry_limit_q[e]);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        entry_valid_q[e] <= 1'b0;
        entry_steps_q[e] <= STEPS_NONE;
        has_lines_q[e]   <= 1'b0;
      end else begin
        entry_valid_q[e] <= valid_next;
        entry_steps_q[e] <= steps_next;
        if (part_clear[PART]) begin
          has_lines_q[e] <= 1'b0;
        end else if (entry_write[e]) begin
          has_lines_q[e] <= entry_issued[e] ? written_lines_bumped : written_lines_plain;
        end else begin
          has_lines_q[e] <= entry_issued[e] ? lines_bumped : has_lines_q[e];
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        entry_dir_q[e] <= DIR_NONE;
      end else if (part_clear[PART]) begin
        entry_dir_q[e] <= DIR_NONE;
      end else if (entry_write[e]) begin
        entry_dir_q[e] <= new_dir;
      end
    end

    always_ff @(posedge clk) begin
      if (entry_write[e]) begin
        entry_last_q[e]  <= cand_line_q;
        entry_limit_q[e] <= limit;
        entry_ahead_q[e] <= entry_issued[e] ? written_bumped : written_plain;
      end else if (entry_issued[e]) begin
        entry_ahead_q[e] <= ahead_bumped;
      end
    end
  end

  // ==========================================================================
  // Issue
  // ==========================================================================
  // Entries with lines to issue take turns, one line per cycle. Nothing is
  // issued into a full queue, whatever leaves it in the same cycle.
  logic  [     ENTRY_W-1:0] grant_index;
  logic                     grant_any;
  logic  [      PART_W-1:0] issue_part;
  logic                     push;
  logic  [ LINE_ADDR_W-1:0] issue_last;
  logic  [     AHEAD_W-1:0] issue_ahead;
  logic                     issue_up;
  logic  [PAGE_LINES_W-1:0] issue_offset;
  slot_t                    issue_slot;

  logic  [  PF_ENTRIES-1:0] issue_req;

  // A partition at its stamp limit waits, and the others go on
  for (genvar e = 0; e < PF_ENTRIES; e++) begin : g_issue_req
    assign issue_req[e] = has_lines_q[e] & ~window_full_q[e/PF_ENTRIES_PER_PART];
  end

  mnd_rr_arb #(
      .N(PF_ENTRIES)
  ) u_issue_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (issue_req),
      .advance    (push),
      .grant      (grant),
      .grant_index(grant_index),
      .any        (grant_any)
  );

  assign issue_part = grant_index[ENTRY_W-1-:PART_W];
  assign push = |entry_issued;

  always_comb begin
    issue_last  = '0;
    issue_ahead = '0;
    issue_up    = 1'b0;
    for (int e = 0; e < PF_ENTRIES; e++) begin
      issue_last  = issue_last | ({LINE_ADDR_W{grant[e]}} & entry_last_q[e]);
      issue_ahead = issue_ahead | ({AHEAD_W{grant[e]}} & entry_ahead_q[e]);
      issue_up    = issue_up | (grant[e] & (entry_dir_q[e] == DIR_UP));
    end
  end

  // The limit keeps the issued line in the last line's page
  assign issue_offset = issue_up ?
      issue_last[PAGE_LINES_W-1:0] + PAGE_LINES_W'(issue_ahead) :
      issue_last[PAGE_LINES_W-1:0] - PAGE_LINES_W'(issue_ahead);

  // Stamp from the settings of the issue cycle
  assign issue_slot.line = {issue_last[LINE_ADDR_W-1-:PAGE_W], issue_offset};
  assign issue_slot.entry = grant_index;
  assign issue_slot.stamp.part = issue_part;
  assign issue_slot.stamp.cfg = cfg.part_cfg[issue_part];
  assign issue_slot.stamp.part_en = cfg.part_en;
  assign issue_slot.stamp.gen = cfg.gen;
  assign issue_slot.stale = 1'b0;

  // ==========================================================================
  // Stamp window
  // ==========================================================================
  // Each stage holds the partition of one stamp, and a partition's count
  // falls as its stamp leaves the last stage. The full flag is formed from
  // the next count, so a stamp that reaches the limit blocks the next cycle.
  logic [PF_WINDOW-1:0] stamp_valid_q;
  logic [   PART_W-1:0] stamp_part_q  [PF_WINDOW];
  logic [  COUNT_W-1:0] window_count_q[NUM_PARTS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stamp_valid_q <= '0;
    end else begin
      stamp_valid_q <= {stamp_valid_q[PF_WINDOW-2:0], push};
    end
  end

  always_ff @(posedge clk) begin
    stamp_part_q[0] <= issue_part;
    for (int i = 1; i < PF_WINDOW; i++) begin
      stamp_part_q[i] <= stamp_part_q[i-1];
    end
  end

  for (genvar p = 0; p < NUM_PARTS; p++) begin : g_window
    logic               enter;
    logic               leave;
    logic [COUNT_W-1:0] count_next;

    assign enter = push & (issue_part == PART_W'(p));
    assign leave = stamp_valid_q[PF_WINDOW-1] & (stamp_part_q[PF_WINDOW-1] == PART_W'(p));

    always_comb begin
      count_next = window_count_q[p];
      if (enter && !leave) begin
        count_next = window_count_q[p] + 1'b1;
      end else if (leave && !enter) begin
        count_next = window_count_q[p] - 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        window_count_q[p] <= '0;
        window_full_q[p]  <= 1'b0;
      end else begin
        window_count_q[p] <= count_next;
        window_full_q[p]  <= (count_next >= COUNT_W'(PF_WINDOW_LIMIT));
      end
    end
  end

  // ==========================================================================
  // Prefetch queue
  // ==========================================================================
  // Slot 0 is the register offered to the router, and an offered prefetch
  // stays until it is taken. Behind it, slots are filled in order and close
  // up when one leaves, so the valid flags always form a prefix.
  logic  [PF_QUEUE_DEPTH-1:0] slot_valid_q;
  slot_t                      slot_q          [  PF_QUEUE_DEPTH];
  logic  [  PF_QUEUE_DEPTH:0] keep;
  slot_t                      source          [PF_QUEUE_DEPTH+1];
  logic  [        RANK_W-1:0] rank            [PF_QUEUE_DEPTH+1];
  logic  [PF_QUEUE_DEPTH-1:0] slot_valid_next;
  slot_t                      slot_next       [  PF_QUEUE_DEPTH];

  assign queue_full = slot_valid_q[PF_QUEUE_DEPTH-1];

  assign keep[0]    = slot_valid_q[0] & ~pf_req.ready;
  assign source[0]  = slot_q[0];

  // Overtaken compare, registered in the stale flag. A prefetch is still
  // wanted while its entry is confirmed and its last line lies behind the
  // prefetch in the same page. A replaced or cleared entry is unconfirmed
  // for at least one cycle, and the prefetch is discarded after it.
  for (genvar s = 1; s < PF_QUEUE_DEPTH; s++) begin : g_slot_compare
    logic [    ENTRY_W-1:0] entry;
    logic [LINE_ADDR_W-1:0] last;
    logic                   same_page;
    logic                   ahead_up;
    logic                   ahead_down;
    logic                   beyond;

    assign entry = slot_q[s].entry;
    assign last = entry_last_q[entry];
    assign same_page = (slot_q[s].line[LINE_ADDR_W-1-:PAGE_W] == last[LINE_ADDR_W-1-:PAGE_W]);
    assign ahead_up = (slot_q[s].line[PAGE_LINES_W-1:0] > last[PAGE_LINES_W-1:0]);
    assign ahead_down = (slot_q[s].line[PAGE_LINES_W-1:0] < last[PAGE_LINES_W-1:0]);
    assign beyond = entry_valid_q[entry] & (entry_steps_q[entry] == STEPS_CONFIRMED) &
        same_page & (((entry_dir_q[entry] == DIR_UP) & ahead_up) |
                     ((entry_dir_q[entry] == DIR_DOWN) & ahead_down));

    assign keep[s] = slot_valid_q[s] & ~slot_q[s].stale & ~part_clear[slot_q[s].stamp.part];

    always_comb begin
      source[s]       = slot_q[s];
      source[s].stale = ~beyond;
    end
  end

  assign keep[PF_QUEUE_DEPTH]   = push;
  assign source[PF_QUEUE_DEPTH] = issue_slot;

  // Each kept prefetch moves to the slot given by the kept ones ahead of it
  always_comb begin
    rank[0] = '0;
    for (int i = 1; i <= PF_QUEUE_DEPTH; i++) begin
      rank[i] = rank[i-1] + RANK_W'(keep[i-1]);
    end
  end

  always_comb begin
    for (int s = 0; s < PF_QUEUE_DEPTH; s++) begin
      slot_valid_next[s] = 1'b0;
      slot_next[s]       = '0;
      for (int i = s; i <= PF_QUEUE_DEPTH; i++) begin
        if (keep[i] && rank[i] == RANK_W'(s)) begin
          slot_valid_next[s] = 1'b1;
          slot_next[s]       = slot_next[s] | source[i];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_valid_q <= '0;
    end else begin
      slot_valid_q <= slot_valid_next;
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < PF_QUEUE_DEPTH; s++) begin
      if (slot_valid_next[s]) begin
        slot_q[s] <= slot_next[s];
      end
    end
  end

  // ==========================================================================
  // Router side
  // ==========================================================================
  mnd_req_t head;

  always_comb begin
    head            = '0;
    head.line       = slot_q[0].line;
    head.write      = 1'b0;
    head.beats      = '1;
    head.first_beat = 1'b0;
    head.port       = PORT_W'(PORT_INDEX);
    head.stamp      = slot_q[0].stamp;
  end

  assign pf_req.valid = slot_valid_q[0];
  assign pf_req.req   = head;
  assign pf_req.wdata = '0;

  // ==========================================================================
  // Generation flags
  // ==========================================================================
  logic [GENS-1:0] gen_held;

  for (genvar g = 0; g < GENS; g++) begin : g_gen
    logic [PF_QUEUE_DEPTH-1:0] held;

    for (genvar s = 0; s < PF_QUEUE_DEPTH; s++) begin : g_slot
      assign held[s] = slot_valid_q[s] & (slot_q[s].stamp.gen == 1'(g));
    end

    assign gen_held[g] = |held;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pf_gen_busy <= '0;
    end else begin
      pf_gen_busy <= gen_held;
    end
  end

  // ==========================================================================
  // Unused
  // ==========================================================================
  logic unused;
  assign unused = ^{train_req, winner_index, grant_any, slot_q[0].stale, slot_q[0].entry};

endmodule

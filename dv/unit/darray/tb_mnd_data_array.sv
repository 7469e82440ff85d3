// ============================================================================
// tb_mnd_data_array.sv : data array testbench
// ============================================================================

module tb_mnd_data_array;
  import mnd_pkg::*;

  // ==========================================================================
  // Geometry and limits
  // ==========================================================================
  // 16 sets of 16 ways give 128 rows per bank, which the RAM wrapper tiles
  // from 64x256 macros; the error injection below reaches into those models.
  localparam int unsigned NUM_SETS = 16;
  localparam int unsigned NUM_WAYS = 16;
  localparam int unsigned MISS_WAIT_LIMIT = 8;
  localparam int unsigned MISS_WAIT_BOUND = MISS_WAIT_LIMIT + 2;
  localparam int unsigned INFLIGHT_ENTRIES = 8;
  localparam int unsigned LINES = NUM_SETS * NUM_WAYS;
  localparam int unsigned RANDOM_OPS = 6000;
  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned READ_LATENCY = 3;
  localparam int unsigned TILE_DEPTH = 64;
  localparam int unsigned TILE_WIDTH = 256;
  localparam int unsigned QUIET_CYCLES = 16;

  // Word error state kept by the model
  localparam int unsigned ERROR_NONE = 0;
  localparam int unsigned ERROR_SINGLE = 1;
  localparam int unsigned ERROR_DOUBLE = 2;

  logic               clk;
  logic               rst_n;
  int unsigned        cycle;
  int unsigned        errors;
  mnd_err_evt_t [1:0] err_evt;

  mnd_darray_if darray ();
  mnd_rdata_if rdata ();
  mnd_inject_if scrub ();
  mnd_inject_if fixup ();

  mnd_data_array #(
      .NUM_SETS       (NUM_SETS),
      .NUM_WAYS       (NUM_WAYS),
      .MISS_WAIT_LIMIT(MISS_WAIT_LIMIT)
  ) u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .darray (darray.array),
      .rdata  (rdata.src),
      .scrub  (scrub.src),
      .fixup  (fixup.src),
      .err_evt(err_evt)
  );

  assign rdata.ready = 1'b1;

  // Refetch fix-ups stand for the pipeline's S5, which releases the hit's
  // in-flight entry when the fix-up passes
  typedef struct {
    int unsigned set;
    int unsigned way;
    int unsigned entry;
    bit          store;
    mnd_wdata_t  bytes;
  } refetch_expect_t;

  refetch_expect_t refetch_queue     [$];
  int unsigned     refetches_checked;

  // Hits issued while poison_next is set carry the poisoned flag
  bit              poison_next;

  // Hits issued while replace_next is set are no-fill allocations over a
  // dirty victim, which is read out before the new line is written
  bit              replace_next;
  int unsigned     replaces_checked;

  // Scrub requests are taken at once unless a step holds them back
  mnd_inject_t     scrub_log         [$];
  bit              scrub_hold;

  assign scrub.ready = ~scrub_hold;

  always @(posedge clk) begin
    if (rst_n && scrub.valid && scrub.ready) scrub_log.push_back(scrub.op);
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: data array test still running after %0d cycles", WATCHDOG_CYCLES);
  end

  // ==========================================================================
  // Reference model
  // ==========================================================================
  logic        [LINE_W-1:0] model_data [LINES];
  bit                       model_known[LINES];
  int unsigned              model_error[LINES] [BEATS*WORDS_PER_BEAT];
  bit                       line_busy  [LINES];

  function automatic int unsigned line_key(input int unsigned set, input int unsigned way);
    return set * NUM_WAYS + way;
  endfunction

  // Byte-enable merge of a write into a line
  function automatic logic [LINE_W-1:0] merge_bytes(input logic [LINE_W-1:0] old_data,
                                                    input logic [LINE_W-1:0] new_data,
                                                    input logic [LINE_BE_W-1:0] be);
    logic [LINE_W-1:0] result;
    result = old_data;
    for (int i = 0; i < LINE_BE_W; i++) begin
      if (be[i]) result[i*8+:8] = new_data[i*8+:8];
    end
    return result;
  endfunction

  // Error state after a write: a word fully written is clean; a word written
  // in part is corrected on the way, unless its error was uncorrectable.
  task automatic model_write(input int unsigned key, input logic [LINE_W-1:0] data,
                             input logic [LINE_BE_W-1:0] be);
    model_data[key] = merge_bytes(model_data[key], data, be);
    for (int w = 0; w < BEATS * WORDS_PER_BEAT; w++) begin
      logic [7:0] word_be;
      logic       beat_full;
      word_be   = be[w*8+:8];
      beat_full = &be[(w/WORDS_PER_BEAT)*STRB_W+:STRB_W];
      if (&word_be || beat_full) begin
        model_error[key][w] = ERROR_NONE;
      end else if (|be[(w/WORDS_PER_BEAT)*STRB_W+:STRB_W] &&
                   model_error[key][w] == ERROR_SINGLE) begin
        model_error[key][w] = ERROR_NONE;
      end
    end
  endtask

  // ==========================================================================
  // Expectations
  // ==========================================================================
  typedef struct {
    logic [PORT_W-1:0] port;
    logic [ROB_W-1:0]  tag;
    logic [BEATS-1:0]  beats;
    int unsigned       first;
    logic [LINE_W-1:0] data;
    bit                word_unknown[BEATS*WORDS_PER_BEAT];
    mnd_resp_e         resp;
    int unsigned       issue_cycle;
  } read_expect_t;

  typedef struct {
    logic [MSHR_W-1:0] mshr;
    logic [LINE_W-1:0] data;
    bit                word_unknown[BEATS*WORDS_PER_BEAT];
    bit                corrected;
    bit                uncorrectable;
    int unsigned       key;
  } victim_expect_t;

  typedef struct {
    logic [MSHR_W-1:0] mshr;
    int unsigned       key;
  } fill_expect_t;

  read_expect_t   read_queue              [               $];
  victim_expect_t victim_queue            [               $];
  fill_expect_t   fill_queue              [               $];
  bit             inflight_busy           [INFLIGHT_ENTRIES];
  int unsigned    inflight_key            [INFLIGHT_ENTRIES];
  int unsigned    next_tag;
  int unsigned    next_mshr;
  int unsigned    reads_checked;
  int unsigned    victims_checked;
  int unsigned    fills_checked;
  int unsigned    max_miss_wait;
  int unsigned    last_miss_wait;
  longint unsigned last_issue_cycle[2];
  int unsigned    last_first_beat_latency;
  mnd_err_evt_t   err_log                 [               $];

  // ==========================================================================
  // Error injection
  // ==========================================================================
  // One flip request at a time is carried to the macro model that holds the
  // bit. Bank rows are {set[3:1], way}; macro row r holds rows r*64 to
  // r*64+63 and column c holds row bits c*256 to c*256+255.
  int unsigned    flip_pair;
  int unsigned    flip_beat;
  int unsigned    flip_tile_row;
  int unsigned    flip_column;
  int unsigned    flip_address;
  int unsigned    flip_bit;
  event           flip_event;

  for (genvar p = 0; p < 2; p++) begin : g_flip_pair
    for (genvar b = 0; b < 2; b++) begin : g_flip_beat
      for (genvar r = 0; r < 2; r++) begin : g_flip_row
        for (genvar c = 0; c < 2; c++) begin : g_flip_column
          always @(flip_event) begin
            if (flip_pair == p && flip_beat == b && flip_tile_row == r && flip_column == c) begin
              u_dut.g_pair[p].g_bank[b].u_bank.u_ram.g_macro.g_row[r].g_column[c].g_64x256.u_macro
                  .u_core.memory[flip_address][flip_bit] =
                  ~u_dut.g_pair[p].g_bank[b].u_bank.u_ram.g_macro.g_row[r].g_column[c].g_64x256
                  .u_macro.u_core.memory[flip_address][flip_bit];
            end
          end
        end
      end
    end
  end

  // Flip one stored bit of a word: bits 0 to 63 are data, 64 to 71 check bits
  task automatic flip_word_bit(input int unsigned set, input int unsigned way,
                               input int unsigned word, input int unsigned position);
    int unsigned row;
    int unsigned row_bit;
    row           = ((set >> 1) << 4) | way;
    row_bit       = (word % WORDS_PER_BEAT) * ECC_WORD_W + position;
    flip_pair     = set % 2;
    flip_beat     = word / WORDS_PER_BEAT;
    flip_tile_row = row / TILE_DEPTH;
    flip_address  = row % TILE_DEPTH;
    flip_column   = row_bit / TILE_WIDTH;
    flip_bit      = row_bit % TILE_WIDTH;
    ->flip_event;
    #0;
  endtask

  // ==========================================================================
  // Drivers
  // ==========================================================================
  initial begin
    darray.hit_valid  = 1'b0;
    darray.hit        = '0;
    darray.store_release_valid = 1'b0;
    darray.store_release_index = '0;
    darray.miss_valid = 1'b0;
    darray.miss       = '0;
    darray.vread_valid = 1'b0;
    darray.vread       = '0;
  end

  function automatic logic [LINE_W-1:0] random_line();
    logic [LINE_W-1:0] value;
    for (int i = 0; i < LINE_W / 32; i++) value[i*32+:32] = $urandom;
    return value;
  endfunction

  function automatic logic [LINE_BE_W-1:0] random_be();
    logic [LINE_BE_W-1:0] be;
    case ($urandom_range(
        0, 5
    ))
      0: be = '1;
      1: be = {{STRB_W{1'b0}}, {STRB_W{1'b1}}};
      2: be = LINE_BE_W'(64'hFF) << (8 * $urandom_range(0, 7));
      3: be = LINE_BE_W'(1) << $urandom_range(0, LINE_BE_W - 1);
      4: be = {$urandom, $urandom};
      default: be = {{STRB_W{1'b1}}, 16'h0, 16'hF00F};
    endcase
    return be;
  endfunction

  // A hit is driven for one cycle; the array never refuses it
  task automatic issue_hit(input bit write, input int unsigned set, input int unsigned way,
                           input logic [BEATS-1:0] beats, input logic [LINE_W-1:0] data,
                           input logic [LINE_BE_W-1:0] be, input bit dirty);
    int unsigned     key;
    int              entry;
    mnd_darray_hit_t hit;
    read_expect_t    expect_read;

    key = line_key(set, way);
    line_busy[key] = 1'b1;
    @(negedge clk);
    entry = -1;
    while (entry < 0) begin
      for (int e = INFLIGHT_ENTRIES - 1; e >= 0; e--) begin
        if (!inflight_busy[e]) entry = e;
      end
      if (entry < 0) @(negedge clk);
    end
    inflight_busy[entry] = 1'b1;
    inflight_key[entry]  = key;

    hit                  = '0;
    hit.write            = write;
    hit.set              = SET_W'(set);
    hit.way              = WAY_W'(way);
    hit.beats            = beats;
    hit.first_beat       = (beats == 2'b11) ? 1'($urandom) : beats[1];
    hit.port             = PORT_W'($urandom_range(0, MAX_PORTS - 1));
    hit.tag              = ROB_W'(next_tag);
    hit.line             = LINE_ADDR_W'(key) + 34'h100;
    hit.part             = PART_W'($urandom_range(0, NUM_PARTS - 1));
    hit.dirty            = dirty;
    hit.inflight         = 3'(entry);
    hit.wdata.data       = data;
    hit.wdata.be         = be;
    hit.poisoned         = poison_next & ~write;
    next_tag++;

    if (replace_next) begin
      victim_expect_t expect_victim;
      expect_victim.mshr          = MSHR_W'(next_mshr);
      expect_victim.data          = model_data[key];
      expect_victim.corrected     = 1'b0;
      expect_victim.uncorrectable = 1'b0;
      expect_victim.key           = key;
      for (int w = 0; w < BEATS * WORDS_PER_BEAT; w++) begin
        expect_victim.word_unknown[w] = (model_error[key][w] == ERROR_DOUBLE);
        if (model_error[key][w] == ERROR_SINGLE) expect_victim.corrected = 1'b1;
        if (model_error[key][w] == ERROR_DOUBLE) expect_victim.uncorrectable = 1'b1;
      end
      victim_queue.push_back(expect_victim);
      hit.replace = 1'b1;
      hit.mshr    = MSHR_W'(next_mshr);
      next_mshr   = (next_mshr + 1) % MAX_MSHRS;
      replaces_checked++;
    end

    if (write) begin
      logic [LINE_BE_W-1:0] whole_beats;
      bit                   refetch;
      // A beat of a clean line that the store does not write whole is read,
      // and an uncorrectable word in it turns the store into a refetch:
      // whole beats are still written, the merge is dropped
      whole_beats = '0;
      refetch     = 1'b0;
      for (int b = 0; b < BEATS; b++) begin
        if (&be[b*STRB_W+:STRB_W]) whole_beats[b*STRB_W+:STRB_W] = '1;
      end
      for (int w = 0; w < BEATS * WORDS_PER_BEAT; w++) begin
        int b = w / WORDS_PER_BEAT;
        if (!dirty && model_error[key][w] == ERROR_DOUBLE && !(&be[b*STRB_W+:STRB_W])) begin
          refetch = 1'b1;
        end
      end
      if (refetch) begin
        model_write(key, data, be & whole_beats);
        refetch_queue.push_back('{set: set, way: way, entry: entry, store: 1'b1,
                                  bytes: '{data: data, be: be}});
      end else begin
        model_write(key, data, be);
      end
    end else begin
      expect_read.port        = hit.port;
      expect_read.tag         = hit.tag;
      expect_read.beats       = beats;
      expect_read.first       = int'(hit.first_beat);
      expect_read.data        = model_data[key];
      expect_read.resp        = RESP_OKAY;
      expect_read.issue_cycle = cycle;
      for (int w = 0; w < BEATS * WORDS_PER_BEAT; w++) begin
        expect_read.word_unknown[w] = (model_error[key][w] == ERROR_DOUBLE);
        if (model_error[key][w] == ERROR_DOUBLE && beats[w/WORDS_PER_BEAT]) begin
          expect_read.resp = RESP_SLVERR;
        end
      end
      if (hit.poisoned) expect_read.resp = RESP_SLVERR;
      // A clean line with an uncorrectable word in a requested beat is
      // refetched instead of answered
      if (expect_read.resp == RESP_SLVERR && !dirty && !hit.poisoned) begin
        refetch_queue.push_back('{set: set, way: way, entry: entry, store: 1'b0, bytes: '0});
      end else begin
        read_queue.push_back(expect_read);
      end
    end

    darray.hit       = hit;
    darray.hit_valid = 1'b1;
    @(posedge clk);
    #1 darray.hit_valid = 1'b0;
  endtask

  // A scrub rewrites a row with its own bytes: single-bit errors go away and
  // uncorrectable words stay uncorrectable
  task automatic issue_scrub(input int unsigned set, input int unsigned way);
    int unsigned     key;
    int              entry;
    mnd_darray_hit_t hit;

    key = line_key(set, way);
    line_busy[key] = 1'b1;
    @(negedge clk);
    entry = -1;
    while (entry < 0) begin
      for (int e = INFLIGHT_ENTRIES - 1; e >= 0; e--) begin
        if (!inflight_busy[e]) entry = e;
      end
      if (entry < 0) @(negedge clk);
    end
    inflight_busy[entry] = 1'b1;
    inflight_key[entry]  = key;

    hit                  = '0;
    hit.write            = 1'b1;
    hit.scrub            = 1'b1;
    hit.set              = SET_W'(set);
    hit.way              = WAY_W'(way);
    hit.line             = LINE_ADDR_W'(key) + 34'h100;
    hit.inflight         = 3'(entry);
    hit.wdata            = '{data: random_line(), be: '0};
    for (int w = 0; w < BEATS * WORDS_PER_BEAT; w++) begin
      if (model_error[key][w] == ERROR_SINGLE) model_error[key][w] = ERROR_NONE;
    end

    darray.hit       = hit;
    darray.hit_valid = 1'b1;
    @(posedge clk);
    #1 darray.hit_valid = 1'b0;
  endtask

  // A miss-path operation is held until accepted: a fill on the fill port,
  // a victim read on the victim port
  longint unsigned issue_cycle = 0;

  always @(posedge clk) issue_cycle++;

  task automatic issue_miss(input bit fill, input int unsigned set, input int unsigned way,
                            input logic [LINE_W-1:0] data);
    int unsigned      key;
    int unsigned      waited;
    mnd_darray_miss_t miss;

    key = line_key(set, way);
    line_busy[key] = 1'b1;
    @(negedge clk);
    miss              = '0;
    miss.set          = SET_W'(set);
    miss.way          = WAY_W'(way);
    miss.mshr         = MSHR_W'(next_mshr);
    miss.data         = data;
    next_mshr         = (next_mshr + 1) % MAX_MSHRS;

    if (fill) begin
      darray.miss       = miss;
      darray.miss_valid = 1'b1;
    end else begin
      darray.vread       = mnd_darray_vread_t'{set: miss.set, way: miss.way, mshr: miss.mshr};
      darray.vread_valid = 1'b1;
    end
    waited = 0;
    forever begin
      @(posedge clk);
      if (fill ? darray.miss_ready : darray.vread_ready) break;
      waited++;
    end
    last_issue_cycle[fill] = issue_cycle;
    #1;
    if (fill) begin
      darray.miss_valid = 1'b0;
    end else begin
      darray.vread_valid = 1'b0;
    end
    last_miss_wait = waited;
    if (waited > max_miss_wait) max_miss_wait = waited;
    if (waited > MISS_WAIT_BOUND) begin
      $error("miss-path operation waited %0d cycles, bound %0d", waited, MISS_WAIT_BOUND);
      errors++;
    end

    // The model takes the operation at its acceptance
    if (fill) begin
      fill_expect_t expect_fill;
      expect_fill.mshr = miss.mshr;
      expect_fill.key  = key;
      fill_queue.push_back(expect_fill);
      model_data[key]  = data;
      model_known[key] = 1'b1;
      for (int w = 0; w < BEATS * WORDS_PER_BEAT; w++) model_error[key][w] = ERROR_NONE;
    end else begin
      victim_expect_t expect_victim;
      expect_victim.mshr          = miss.mshr;
      expect_victim.data          = model_data[key];
      expect_victim.corrected     = 1'b0;
      expect_victim.uncorrectable = 1'b0;
      expect_victim.key           = key;
      for (int w = 0; w < BEATS * WORDS_PER_BEAT; w++) begin
        expect_victim.word_unknown[w] = (model_error[key][w] == ERROR_DOUBLE);
        if (model_error[key][w] == ERROR_SINGLE) expect_victim.corrected = 1'b1;
        if (model_error[key][w] == ERROR_DOUBLE) expect_victim.uncorrectable = 1'b1;
      end
      victim_queue.push_back(expect_victim);
    end
  endtask

  // No-fill allocations over dirty victims, back to back and beside reads,
  // one over a victim with a corrected word; each line reads back new
  task automatic replaces();
    int unsigned key;
    key = line_key(5, 6);
    flip_word_bit(5, 6, 3, 17);
    model_error[key][3] = ERROR_SINGLE;
    replace_next = 1'b1;
    issue_hit(1'b1, 5, 6, 2'b11, random_line(), '1, 1'b1);
    issue_hit(1'b1, 7, 6, 2'b11, random_line(), '1, 1'b1);
    issue_hit(1'b1, 2, 1, 2'b11, random_line(), '1, 1'b1);
    replace_next = 1'b0;
    issue_hit(1'b0, 3, 1, 2'b11, '0, '0, 1'b1);
    replace_next = 1'b1;
    issue_hit(1'b1, 0, 9, 2'b11, random_line(), '1, 1'b1);
    replace_next = 1'b0;
    wait_idle();
    issue_hit(1'b0, 5, 6, 2'b11, '0, '0, 1'b1);
    issue_hit(1'b0, 7, 6, 2'b01, '0, '0, 1'b1);
    issue_hit(1'b0, 2, 1, 2'b10, '0, '0, 1'b1);
    issue_hit(1'b0, 0, 9, 2'b11, '0, '0, 1'b1);
    wait_idle();
    if (replaces_checked != 4 || err_log.size() != 0) begin
      $error("%0d replaces with %0d error events, expected 4 and none", replaces_checked,
             err_log.size());
      errors++;
    end
    err_log.delete();
    scrub_log.delete();
  endtask

  task automatic wait_idle();
    int unsigned guard;
    guard = 0;
    while (read_queue.size() != 0 || victim_queue.size() != 0 || fill_queue.size() != 0 ||
           inflight_busy.or() != 0) begin
      @(posedge clk);
      guard++;
      if (guard > 2000)
        $fatal(
            1,
            "array did not drain: %0d reads, %0d victims, %0d fills open",
            read_queue.size(),
            victim_queue.size(),
            fill_queue.size()
        );
    end
    repeat (2) @(posedge clk);
  endtask

  // Refetch fix-ups. A store's fix-up reads its bytes from the store rows
  // and releases the row, as S4 and S5 do.
  bit fixup_hold;

  assign fixup.ready = ~fixup_hold;
  assign darray.store_index = fixup.op.mshr[2:0];
  int unsigned store_bytes_checked;

  always @(posedge clk) begin
    if (rst_n && fixup.valid && fixup.ready && fixup.op.dirty) begin
      darray.store_release_index <= fixup.op.mshr[2:0];
      darray.store_release_valid <= 1'b1;
    end else begin
      darray.store_release_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst_n && fixup.valid && fixup.ready) begin
      refetch_expect_t expected;
      if (refetch_queue.size() == 0) begin
        $error("refetch fix-up %p with none expected", fixup.op);
        errors++;
      end else begin
        expected = refetch_queue.pop_front();
        if (fixup.op.op != OP_FIXUP || fixup.op.fixup != FIXUP_REFETCH ||
            fixup.op.set != SET_W'(expected.set) || fixup.op.way != WAY_W'(expected.way) ||
            fixup.op.mshr != MSHR_W'(expected.entry) || fixup.op.dirty != expected.store ||
            fixup.op.line != LINE_ADDR_W'(line_key(
                expected.set, expected.way
            )) + 34'h100) begin
          $error("refetch fix-up %p, expected set %0d way %0d entry %0d store %0b", fixup.op,
                 expected.set, expected.way, expected.entry, expected.store);
          errors++;
        end
        if (!inflight_busy[expected.entry]) begin
          $error("refetch of in-flight entry %0d that is not in use", expected.entry);
          errors++;
        end
        if (expected.store) begin
          if (darray.store_bytes !== expected.bytes) begin
            $error("refetched store on entry %0d: bytes %h/%h, expected %h/%h", expected.entry,
                   darray.store_bytes.data, darray.store_bytes.be, expected.bytes.data,
                   expected.bytes.be);
            errors++;
          end
          store_bytes_checked++;
        end
        inflight_busy[expected.entry] = 1'b0;
        line_busy[inflight_key[expected.entry]] = 1'b0;
        refetches_checked++;
      end
    end
  end

  // ==========================================================================
  // Monitors
  // ==========================================================================
  bit expect_beat_one;

  function automatic bit words_match(input logic [DATA_W-1:0] got, input logic [LINE_W-1:0] line,
                                     input int unsigned beat,
                                     input bit unknown[BEATS*WORDS_PER_BEAT]);
    for (int k = 0; k < WORDS_PER_BEAT; k++) begin
      if (!unknown[beat*WORDS_PER_BEAT+k] &&
          got[k*WORD_W+:WORD_W] !== line[beat*DATA_W+k*WORD_W+:WORD_W]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  always @(posedge clk) begin
    if (rst_n && rdata.valid) begin
      read_expect_t expected;
      int unsigned  beat;
      bit           last;
      if (read_queue.size() == 0) begin
        $error("read beat with no read outstanding");
        errors++;
      end else begin
        expected = read_queue[0];
        // A line wanted whole leaves its first beat first
        if (expected.beats == 2'b11) begin
          beat = expect_beat_one ? 1 - expected.first : expected.first;
          last = expect_beat_one;
        end else begin
          beat = expected.beats[1] ? 1 : 0;
          last = 1'b1;
        end
        if (!expect_beat_one) begin
          last_first_beat_latency = cycle - expected.issue_cycle;
        end
        if (rdata.beat.port !== expected.port || rdata.beat.tag !== expected.tag ||
            rdata.beat.beat !== 1'(beat) || rdata.beat.last !== last ||
            rdata.beat.resp !== expected.resp) begin
          $error(
              "read beat header: port %0d tag %0d beat %0d last %0d resp %0d, expected %0d %0d %0d %0d %0d",
              rdata.beat.port, rdata.beat.tag, rdata.beat.beat, rdata.beat.last, rdata.beat.resp,
              expected.port, expected.tag, beat, last, expected.resp);
          errors++;
        end
        if (!words_match(rdata.beat.data, expected.data, beat, expected.word_unknown)) begin
          $error("read data tag %0d beat %0d: got %h expected %h", expected.tag, beat,
                 rdata.beat.data, expected.data[beat*DATA_W+:DATA_W]);
          errors++;
        end
        if (last) begin
          void'(read_queue.pop_front());
          expect_beat_one <= 1'b0;
          reads_checked++;
        end else begin
          expect_beat_one <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && darray.done_valid) begin
      if (!inflight_busy[darray.done_inflight]) begin
        $error("in-flight entry %0d released while not in use", darray.done_inflight);
        errors++;
      end
      inflight_busy[darray.done_inflight] = 1'b0;
      line_busy[inflight_key[darray.done_inflight]] = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst_n && darray.fill_done) begin
      if (fill_queue.size() == 0 || fill_queue[0].mshr !== darray.fill_done_mshr) begin
        $error("fill done for MSHR %0d not expected", darray.fill_done_mshr);
        errors++;
      end else begin
        line_busy[fill_queue[0].key] = 1'b0;
        void'(fill_queue.pop_front());
        fills_checked++;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && darray.victim_valid) begin
      victim_expect_t expected;
      if (victim_queue.size() == 0) begin
        $error("victim line with no victim read outstanding");
        errors++;
      end else begin
        expected = victim_queue.pop_front();
        if (darray.victim.mshr !== expected.mshr ||
            darray.victim.corrected !== expected.corrected ||
            darray.victim.uncorrectable !== expected.uncorrectable ||
            !words_match(
                darray.victim.data[DATA_W-1:0], expected.data, 0, expected.word_unknown
            ) || !words_match(
                darray.victim.data[LINE_W-1:DATA_W], expected.data, 1, expected.word_unknown
            )) begin
          $error("victim for MSHR %0d: got mshr %0d corrected %0d uncorrectable %0d data %h",
                 expected.mshr, darray.victim.mshr, darray.victim.corrected,
                 darray.victim.uncorrectable, darray.victim.data);
          errors++;
        end
        line_busy[expected.key] = 1'b0;
        victims_checked++;
      end
    end
  end

  always @(posedge clk) begin
    for (int p = 0; p < 2; p++) begin
      if (rst_n && err_evt[p].valid) err_log.push_back(err_evt[p]);
    end
  end

  // ==========================================================================
  // Directed phases
  // ==========================================================================
  task automatic fill_all();
    for (int set = 0; set < NUM_SETS; set++) begin
      for (int way = 0; way < NUM_WAYS; way++) begin
        issue_miss(1'b1, set, way, random_line());
      end
    end
    wait_idle();
  endtask

  task automatic read_all();
    for (int set = 0; set < NUM_SETS; set++) begin
      for (int way = 0; way < NUM_WAYS; way++) begin
        issue_hit(1'b0, set, way, 2'b11, '0, '0, 1'b0);
      end
    end
    wait_idle();
  endtask

  // Unloaded read latency, hit valid to first beat
  task automatic check_read_latency();
    issue_hit(1'b0, 3, 5, 2'b11, '0, '0, 1'b0);
    wait_idle();
    if (last_first_beat_latency != READ_LATENCY) begin
      $error("unloaded read: first beat %0d cycles after the hit, expected %0d",
             last_first_beat_latency, READ_LATENCY);
      errors++;
    end
    issue_hit(1'b0, 4, 2, 2'b10, '0, '0, 1'b0);
    wait_idle();
    if (last_first_beat_latency != READ_LATENCY) begin
      $error("unloaded beat-1 read: %0d cycles, expected %0d", last_first_beat_latency,
             READ_LATENCY);
      errors++;
    end
  endtask

  // 8-byte and 1-byte stores, whole-beat stores and mixed lines, then reads
  task automatic partial_writes();
    logic [LINE_BE_W-1:0] be;
    for (int i = 0; i < 64; i++) begin
      int unsigned set;
      int unsigned way;
      set = i % NUM_SETS;
      way = (i / NUM_SETS) + 4;
      case (i % 4)
        0: be = LINE_BE_W'(64'hFF) << (8 * (i % 8));
        1: be = LINE_BE_W'(1) << (i % LINE_BE_W);
        2: be = {{STRB_W{1'b1}}, {STRB_W{1'b0}}};
        default: be = {{STRB_W{1'b1}}, 24'h0, 8'h81};
      endcase
      issue_hit(1'b1, set, way, 2'b11, random_line(), be, 1'b1);
    end
    // Two stores to different bytes of one word, each read back
    issue_hit(1'b1, 7, 9, 2'b01, random_line(), LINE_BE_W'(64'h01), 1'b1);
    wait_idle();
    issue_hit(1'b1, 7, 9, 2'b01, random_line(), LINE_BE_W'(64'h80), 1'b1);
    wait_idle();
    for (int i = 0; i < 64; i++) begin
      issue_hit(1'b0, i % NUM_SETS, (i / NUM_SETS) + 4, 2'b11, '0, '0, 1'b1);
    end
    issue_hit(1'b0, 7, 9, 2'b11, '0, '0, 1'b1);
    wait_idle();
  endtask

  // Back-to-back hits on one pair and on both pairs
  task automatic bank_conflicts();
    for (int i = 0; i < 40; i++) begin
      issue_hit(1'b0, 2 * (i % 8), i % NUM_WAYS, 2'b11, '0, '0, 1'b0);
    end
    for (int i = 0; i < 40; i++) begin
      int unsigned set;
      set = (2 * (i % 8) + (i % 2)) % NUM_SETS;
      if (i % 3 == 0) begin
        issue_hit(1'b1, set, 8 + (i % 8), 2'b11, random_line(), random_be(), 1'b1);
      end else begin
        issue_hit(1'b0, set, i % 8, 2'($urandom_range(1, 3)), '0, '0, 1'b0);
      end
    end
    wait_idle();
  endtask

  // Error correction on reads, victims and partial stores
  task automatic check_event(input mnd_err_e kind, input int unsigned set, input int unsigned way);
    bit found;
    found = 1'b0;
    foreach (err_log[i]) begin
      if (err_log[i].kind == kind && err_log[i].set == SET_W'(set) &&
          err_log[i].way == WAY_W'(way)) begin
        found = 1'b1;
      end
    end
    if (!found) begin
      $error("no %s event for set %0d way %0d", kind.name(), set, way);
      errors++;
    end
    err_log.delete();
  endtask

  task automatic ecc_errors();
    int unsigned key;

    // Single-bit data and check-bit flips are corrected
    for (int w = 0; w < BEATS * WORDS_PER_BEAT; w++) begin
      key = line_key(5, 3);
      flip_word_bit(5, 3, w, (w * 13) % ECC_WORD_W);
      model_error[key][w] = ERROR_SINGLE;
      err_log.delete();
      issue_hit(1'b0, 5, 3, 2'b11, '0, '0, 1'b0);
      wait_idle();
      check_event(ERR_DATA_CORR, 5, 3);
      flip_word_bit(5, 3, w, (w * 13) % ECC_WORD_W);
      model_error[key][w] = ERROR_NONE;
    end

    // A double-bit flip makes the line's read SLVERR on a dirty line
    key = line_key(6, 1);
    flip_word_bit(6, 1, 5, 3);
    flip_word_bit(6, 1, 5, 40);
    model_error[key][5] = ERROR_DOUBLE;
    err_log.delete();
    issue_hit(1'b0, 6, 1, 2'b11, '0, '0, 1'b1);
    wait_idle();
    check_event(ERR_DATA_UNCORR_DIRTY, 6, 1);

    // Only the requested beat decides the response
    issue_hit(1'b0, 6, 1, 2'b01, '0, '0, 1'b0);
    wait_idle();
    check_event(ERR_DATA_UNCORR_CLEAN, 6, 1);

    // A partial store that does not cover the bad word keeps it uncorrectable
    issue_hit(1'b1, 6, 1, 2'b10, random_line(), LINE_BE_W'(64'h0F) << 32, 1'b1);
    wait_idle();
    err_log.delete();
    issue_hit(1'b0, 6, 1, 2'b11, '0, '0, 1'b1);
    wait_idle();

    // A store covering the whole word clears it
    issue_hit(1'b1, 6, 1, 2'b10, random_line(), LINE_BE_W'(64'hFF) << 40, 1'b1);
    wait_idle();
    issue_hit(1'b0, 6, 1, 2'b11, '0, '0, 1'b1);
    wait_idle();

    // A single-bit error under a partial store is corrected by the merge
    key = line_key(9, 2);
    flip_word_bit(9, 2, 2, 17);
    model_error[key][2] = ERROR_SINGLE;
    issue_hit(1'b1, 9, 2, 2'b01, random_line(), LINE_BE_W'(64'h3) << 16, 1'b1);
    wait_idle();
    issue_hit(1'b0, 9, 2, 2'b11, '0, '0, 1'b1);
    wait_idle();

    // Victim reads report and correct as well
    wait_idle();
    err_log.delete();
    key = line_key(10, 4);
    flip_word_bit(10, 4, 6, 70);
    model_error[key][6] = ERROR_SINGLE;
    issue_miss(1'b0, 10, 4, '0);
    key = line_key(11, 4);
    flip_word_bit(11, 4, 1, 0);
    flip_word_bit(11, 4, 1, 1);
    model_error[key][1] = ERROR_DOUBLE;
    issue_miss(1'b0, 11, 4, '0);
    wait_idle();
    // Victim errors travel with the victim to the write-back unit, which
    // reports them; the array raises no event of its own
    if (err_log.size() != 0) begin
      $error("victim reads raised %0d array error events, expected none", err_log.size());
      errors++;
    end
    err_log.delete();

    // Clean up with fills
    issue_miss(1'b1, 6, 1, random_line());
    issue_miss(1'b1, 10, 4, random_line());
    issue_miss(1'b1, 11, 4, random_line());
    wait_idle();
  endtask

  task automatic expect_scrubs(input int unsigned count, input int unsigned set,
                               input int unsigned way, input string step);
    if (scrub_log.size() != count) begin
      $error("%s: %0d scrub requests, expected %0d", step, scrub_log.size(), count);
      errors++;
    end
    foreach (scrub_log[i]) begin
      if (scrub_log[i].op != OP_SCRUB || scrub_log[i].set != SET_W'(set) ||
          scrub_log[i].way != WAY_W'(way) ||
          scrub_log[i].line != LINE_ADDR_W'(line_key(
              set, way
          )) + 34'h100) begin
        $error("%s: scrub request %p, expected set %0d way %0d", step, scrub_log[i], set, way);
        errors++;
      end
    end
    scrub_log.delete();
  endtask

  task automatic scrubs();
    int unsigned key;
    wait_idle();
    scrub_log.delete();
    err_log.delete();

    // A corrected read asks for a scrub; the scrub rewrites the row without
    // an event of its own, and the next read is clean
    key = line_key(12, 5);
    flip_word_bit(12, 5, 3, 21);
    flip_word_bit(12, 5, 6, 66);
    model_error[key][3] = ERROR_SINGLE;
    model_error[key][6] = ERROR_SINGLE;
    issue_hit(1'b0, 12, 5, 2'b01, '0, '0, 1'b1);
    wait_idle();
    check_event(ERR_DATA_CORR, 12, 5);
    expect_scrubs(1, 12, 5, "corrected read");
    issue_scrub(12, 5);
    wait_idle();
    if (err_log.size() != 0) begin
      $error("scrub raised %0d error events", err_log.size());
      errors++;
    end
    issue_hit(1'b0, 12, 5, 2'b11, '0, '0, 1'b1);
    wait_idle();
    if (err_log.size() != 0 || scrub_log.size() != 0) begin
      $error("read after scrub: %0d events, %0d scrub requests", err_log.size(), scrub_log.size());
      errors++;
    end
    err_log.delete();
    scrub_log.delete();

    // An uncorrectable word stays uncorrectable through a scrub, while the
    // single-bit error beside it is repaired
    key = line_key(13, 2);
    flip_word_bit(13, 2, 1, 4);
    flip_word_bit(13, 2, 5, 7);
    flip_word_bit(13, 2, 5, 50);
    model_error[key][1] = ERROR_SINGLE;
    model_error[key][5] = ERROR_DOUBLE;
    issue_scrub(13, 2);
    wait_idle();
    issue_hit(1'b0, 13, 2, 2'b11, '0, '0, 1'b1);
    wait_idle();
    check_event(ERR_DATA_UNCORR_DIRTY, 13, 2);
    expect_scrubs(0, 13, 2, "read of a scrubbed uncorrectable word");

    // A store before the scrub keeps its bytes
    key = line_key(14, 7);
    flip_word_bit(14, 7, 0, 9);
    model_error[key][0] = ERROR_SINGLE;
    // The pipeline never lets two operations of a line into the array at
    // once, so each waits for the one before it
    issue_hit(1'b1, 14, 7, 2'b01, random_line(), LINE_BE_W'(64'h00F0), 1'b1);
    wait_idle();
    issue_scrub(14, 7);
    wait_idle();
    issue_hit(1'b0, 14, 7, 2'b11, '0, '0, 1'b1);
    wait_idle();
    err_log.delete();
    scrub_log.delete();

    // A clean-line read with an uncorrectable word in a requested beat asks
    // for a refetch and sends no beat; a dirty one answers SLVERR, and so does
    // a poisoned clean line
    key = line_key(4, 11);
    flip_word_bit(4, 11, 6, 2);
    flip_word_bit(4, 11, 6, 70);
    model_error[key][6] = ERROR_DOUBLE;
    err_log.delete();
    issue_hit(1'b0, 4, 11, 2'b11, '0, '0, 1'b0);
    wait_idle();
    check_event(ERR_DATA_UNCORR_CLEAN, 4, 11);
    issue_hit(1'b0, 4, 11, 2'b10, '0, '0, 1'b0);
    issue_hit(1'b0, 4, 11, 2'b01, '0, '0, 1'b0);
    issue_hit(1'b0, 4, 11, 2'b10, '0, '0, 1'b1);
    poison_next = 1'b1;
    issue_hit(1'b0, 4, 11, 2'b10, '0, '0, 1'b0);
    poison_next = 1'b0;
    wait_idle();
    if (refetches_checked != 2 || refetch_queue.size() != 0 || fixup.valid) begin
      $error("%0d refetches seen, expected 2", refetches_checked);
      errors++;
    end
    err_log.delete();
    scrub_log.delete();

    // A store to a clean line asks for a refetch and drops its merge when a
    // beat it does not write whole holds the uncorrectable word: a beat it
    // writes in part, also over the bad word, or one it leaves alone. A
    // store to a dirty line keeps the word uncorrectable, and one that
    // writes the word's beat whole clears it.
    issue_hit(1'b1, 4, 11, 2'b10, random_line(), LINE_BE_W'(64'h0F) << 32, 1'b0);
    wait_idle();
    check_event(ERR_DATA_UNCORR_CLEAN, 4, 11);
    err_log.delete();
    issue_hit(1'b1, 4, 11, 2'b10, random_line(), LINE_BE_W'(64'hFF) << 48, 1'b0);
    wait_idle();
    check_event(ERR_DATA_UNCORR_CLEAN, 4, 11);
    err_log.delete();
    issue_hit(1'b1, 4, 11, 2'b01, random_line(), LINE_BE_W'(64'hF0), 1'b0);
    wait_idle();
    check_event(ERR_DATA_UNCORR_CLEAN, 4, 11);
    err_log.delete();
    issue_hit(1'b1, 4, 11, 2'b01, random_line(), LINE_BE_W'(32'hFFFF_FFFF), 1'b0);
    wait_idle();
    check_event(ERR_DATA_UNCORR_CLEAN, 4, 11);
    issue_hit(1'b1, 4, 11, 2'b10, random_line(), LINE_BE_W'(64'h0F) << 32, 1'b1);
    wait_idle();
    issue_hit(1'b1, 4, 11, 2'b11, random_line(), {32'hFFFF_FFFF, 32'h00FF_0000}, 1'b0);
    wait_idle();
    if (refetches_checked != 6 || refetch_queue.size() != 0 || fixup.valid) begin
      $error("%0d refetches seen after the stores, expected 6", refetches_checked);
      errors++;
    end
    if (store_bytes_checked != 4) begin
      $error("%0d refetched stores had their bytes checked, expected 4", store_bytes_checked);
      errors++;
    end

    // Two refetched stores whose fix-ups wait hold both store rows, so a
    // third store to a clean line waits at the head of the hit queue, and a
    // read behind it waits too, until a fix-up takes its row
    key = line_key(4, 11);
    flip_word_bit(4, 11, 6, 2);
    flip_word_bit(4, 11, 6, 70);
    model_error[key][6] = ERROR_DOUBLE;
    key = line_key(6, 12);
    flip_word_bit(6, 12, 5, 3);
    flip_word_bit(6, 12, 5, 71);
    model_error[key][5] = ERROR_DOUBLE;
    err_log.delete();
    @(negedge clk) fixup_hold = 1'b1;
    issue_hit(1'b1, 4, 11, 2'b10, random_line(), LINE_BE_W'(64'h0F) << 32, 1'b0);
    issue_hit(1'b1, 6, 12, 2'b10, random_line(), LINE_BE_W'(64'hF0) << 32, 1'b0);
    issue_hit(1'b1, 2, 3, 2'b01, random_line(), LINE_BE_W'(64'h0F), 1'b0);
    issue_hit(1'b0, 3, 5, 2'b11, '0, '0, 1'b1);
    repeat (30) @(posedge clk);
    if (inflight_busy.sum() with (int'(item)) != 4 || read_queue.size() != 1) begin
      $error("stores and read behind full store rows: %0d entries held, %0d reads open",
             inflight_busy.sum() with (int'(item)), read_queue.size());
      errors++;
    end
    @(negedge clk) fixup_hold = 1'b0;
    wait_idle();
    if (refetches_checked != 8 || store_bytes_checked != 6) begin
      $error("%0d refetches and %0d store bytes checked after the held rows, expected 8 and 6",
             refetches_checked, store_bytes_checked);
      errors++;
    end
    err_log.delete();
    scrub_log.delete();
    issue_hit(1'b0, 4, 11, 2'b11, '0, '0, 1'b1);
    wait_idle();
    err_log.delete();
    scrub_log.delete();

    // A single-bit error in a beat that a clean-line store only checks is
    // neither reported nor rewritten; the next read corrects it
    key = line_key(4, 11);
    flip_word_bit(4, 11, 1, 33);
    model_error[key][1] = ERROR_SINGLE;
    issue_hit(1'b1, 4, 11, 2'b10, random_line(), {32'hFFFF_FFFF, 32'h0}, 1'b0);
    wait_idle();
    if (err_log.size() != 0) begin
      $error("store that only checked a corrected beat raised %0d events", err_log.size());
      errors++;
    end
    issue_hit(1'b0, 4, 11, 2'b11, '0, '0, 1'b1);
    wait_idle();
    err_log.delete();
    scrub_log.delete();

    // A poisoned read hit answers SLVERR on clean data, with no event
    poison_next = 1'b1;
    issue_hit(1'b0, 2, 9, 2'b11, '0, '0, 1'b0);
    issue_hit(1'b0, 3, 9, 2'b10, '0, '0, 1'b1);
    wait_idle();
    poison_next = 1'b0;
    issue_hit(1'b0, 2, 9, 2'b11, '0, '0, 1'b0);
    wait_idle();
    if (err_log.size() != 0 || scrub_log.size() != 0) begin
      $error("poisoned reads: %0d events, %0d scrub requests", err_log.size(), scrub_log.size());
      errors++;
    end

    // Requests wait while the scheduler holds them, and the queue keeps four
    @(negedge clk);
    scrub_hold = 1'b1;
    for (int i = 0; i < 6; i++) begin
      flip_word_bit(15, i, 2, 11);
      model_error[line_key(15, i)][2] = ERROR_SINGLE;
      issue_hit(1'b0, 15, i, 2'b11, '0, '0, 1'b0);
    end
    wait_idle();
    @(negedge clk);
    scrub_hold  = 1'b0;
    poison_next = 1'b0;
    repeat (8) @(posedge clk);
    if (scrub_log.size() != 4) begin
      $error("held scrub queue delivered %0d requests, expected 4", scrub_log.size());
      errors++;
    end
    for (int i = 0; i < 6; i++) begin
      issue_scrub(15, i);
      wait_idle();
    end
    err_log.delete();
    scrub_log.delete();
  endtask

  // Miss-path operations against a stream of hits on the same pair
  task automatic miss_under_load();
    fork
      begin
        // Whole-line stores keep the pair busy every cycle
        for (int i = 0; i < 300; i++) begin
          issue_hit(i % 5 != 0, 2 * (i % 4), i % 12, 2'b11, random_line(), '1, 1'b1);
        end
      end
      begin
        for (int i = 0; i < 12; i++) begin
          // Victim first, then the fill of the same way
          issue_miss(1'b0, 2 * (i % 8), 12 + (i % 4), '0);
          issue_miss(1'b1, 2 * (i % 8), 12 + (i % 4), random_line());
        end
      end
    join
    wait_idle();
    if (max_miss_wait < MISS_WAIT_LIMIT) begin
      $error("miss-path wait under load peaked at %0d, expected the limit %0d to be reached",
             max_miss_wait, MISS_WAIT_LIMIT);
      errors++;
    end

    // A hit and a miss operation reaching an idle pair together: the hit goes
    // first and the miss operation one cycle later
    for (int i = 0; i < 8; i++) begin
      fork
        issue_hit(1'b0, 4, i, 2'b01, '0, '0, 1'b0);
        issue_miss(1'b0, 4, 8 + i, '0);
      join
      if (last_miss_wait != 1) begin
        $error("miss operation beside an idle-pair hit waited %0d cycles, expected 1",
               last_miss_wait);
        errors++;
      end
      wait_idle();
    end

    // The same for a fill write
    for (int i = 0; i < 4; i++) begin
      fork
        issue_hit(1'b0, 4, i, 2'b01, '0, '0, 1'b0);
        issue_miss(1'b1, 4, 12 + i, random_line());
      join
      if (last_miss_wait != 1) begin
        $error("fill write beside an idle-pair hit waited %0d cycles, expected 1",
               last_miss_wait);
        errors++;
      end
      wait_idle();
    end

    // A victim read and a fill on different pairs issue in the same cycle,
    // and on one pair the victim read goes first
    for (int i = 0; i < 4; i++) begin
      issue_miss(1'b1, 12, 5 + i, random_line());
      issue_miss(1'b1, 14, 5 + i, random_line());
      wait_idle();
      fork
        issue_miss(1'b0, 12, 5 + i, '0);
        issue_miss(1'b1, 13, 5 + i, random_line());
      join
      if (last_issue_cycle[0] != last_issue_cycle[1]) begin
        $error("victim read and fill on different pairs issued %0d cycles apart",
               int'(last_issue_cycle[1]) - int'(last_issue_cycle[0]));
        errors++;
      end
      wait_idle();
      fork
        issue_miss(1'b0, 14, 5 + i, '0);
        issue_miss(1'b1, 10, 5 + i, random_line());
      join
      if (last_issue_cycle[1] != last_issue_cycle[0] + 1) begin
        $error("fill beside a victim read on its pair issued %0d cycles after it, expected 1",
               int'(last_issue_cycle[1]) - int'(last_issue_cycle[0]));
        errors++;
      end
      wait_idle();
    end
  endtask

  // Random mix, one operation per line at a time
  task automatic random_traffic();
    int unsigned done_ops;
    done_ops = 0;
    fork
      begin
        while (done_ops < RANDOM_OPS) begin
          int unsigned set;
          int unsigned way;
          set = $urandom_range(0, NUM_SETS - 1);
          way = $urandom_range(0, NUM_WAYS - 1);
          if (!line_busy[line_key(set, way)]) begin
            if ($urandom_range(0, 1) == 0) begin
              issue_hit(1'b0, set, way, 2'($urandom_range(1, 3)), '0, '0, 1'($urandom));
            end else begin
              issue_hit(1'b1, set, way, 2'b11, random_line(), random_be(), 1'b1);
            end
          end else begin
            @(negedge clk);
          end
          if ($urandom_range(0, 7) == 0) @(negedge clk);
          done_ops++;
        end
      end
      begin
        while (done_ops < RANDOM_OPS) begin
          int unsigned set;
          int unsigned way;
          set = $urandom_range(0, NUM_SETS - 1);
          way = $urandom_range(0, NUM_WAYS - 1);
          if (!line_busy[line_key(set, way)] && $urandom_range(0, 3) == 0) begin
            issue_miss($urandom_range(0, 1) == 0, set, way, random_line());
          end else begin
            @(negedge clk);
          end
        end
      end
    join
    wait_idle();
  endtask

  // No output may move after reset until a request arrives, whatever the
  // registers without reset held at power-up
  task automatic quiet_after_reset();
    for (int after = 0; after < QUIET_CYCLES; after++) begin
      @(posedge clk);
      #1;
      for (int p = 0; p < 2; p++) begin
        if (err_evt[p].valid) begin
          $error("error event of kind %s on pair %0d, cycle %0d after reset with no request",
                 err_evt[p].kind.name(), p, after);
          errors++;
        end
      end
      if (rdata.valid || darray.done_valid || darray.fill_done || darray.victim_valid ||
          scrub.valid || fixup.valid) begin
        $error("output after reset with no request: rdata %0b done %0b fill %0b victim %0b",
               rdata.valid, darray.done_valid, darray.fill_done, darray.victim_valid,
               " scrub %0b fixup %0b", scrub.valid, fixup.valid);
        errors++;
      end
    end
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  int unsigned reset_cycles;

  initial begin
    errors = 0;
    cycle = 0;
    next_tag = 0;
    next_mshr = 0;
    reads_checked = 0;
    victims_checked = 0;
    replaces_checked = 0;
    replace_next = 1'b0;
    fills_checked = 0;
    max_miss_wait = 0;
    expect_beat_one = 1'b0;
    scrub_hold = 1'b0;
    foreach (inflight_busy[e]) inflight_busy[e] = 1'b0;
    foreach (line_busy[i]) line_busy[i] = 1'b0;
    // +RESET_CYCLES=1 gives the shortest reset that the interface allows
    if (!$value$plusargs("RESET_CYCLES=%d", reset_cycles)) reset_cycles = 4;
    rst_n = 1'b0;
    repeat (reset_cycles) @(posedge clk);
    #1 rst_n = 1'b1;

    quiet_after_reset();
    fill_all();
    read_all();
    check_read_latency();
    // Clean lines read without errors ask for no scrub and raise no event
    if (scrub_log.size() != 0 || err_log.size() != 0) begin
      $error("clean reads: %0d scrub requests and %0d error events, expected none",
             scrub_log.size(), err_log.size());
      errors++;
    end
    partial_writes();
    bank_conflicts();
    ecc_errors();
    scrubs();
    replaces();
    miss_under_load();
    random_traffic();
    read_all();

    $display("data array: %0d reads, %0d victims, %0d fills checked, miss wait peak %0d",
             reads_checked, victims_checked, fills_checked, max_miss_wait);
    if (reads_checked < 1000 || victims_checked < 20 || fills_checked < LINES) begin
      $error("too few checks ran");
      errors++;
    end
    if (errors != 0) $fatal(1, "data array test failed with %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule

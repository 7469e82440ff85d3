// ============================================================================
// tb_mnd_lookup_pipe.sv : slice core testbench, lookup pipeline focus
// ============================================================================

module tb_mnd_lookup_pipe;
  import mnd_pkg::*;

  // ==========================================================================
  // Geometry and settings
  // ==========================================================================
  localparam int unsigned NUM_SETS = 8;
  localparam int unsigned NUM_WAYS = 16;
  localparam int unsigned SET_BITS = $clog2(NUM_SETS);
  localparam int unsigned MSHRS = 8;
  localparam int unsigned MERGE_READS = 4;
  localparam int unsigned RD_CAP = 12;
  localparam int unsigned WR_CAP = 12;
  localparam int unsigned MAX_IDS = 40000;
  localparam int unsigned HIT_LATENCY = 7;
  localparam int unsigned WAIT_BOUND = 64;
  localparam int unsigned WATCHDOG_CYCLES = 400000;
  localparam int unsigned INSERT_RRPV = 2;

  logic        clk;
  logic        rst_n;
  int          cycle;
  int unsigned errors;

  // ==========================================================================
  // Slice core
  // ==========================================================================
  mnd_slice_req_if slice_req ();
  mnd_inject_if fixup_mshr ();
  mnd_inject_if fixup_darray ();
  mnd_inject_if scrub ();
  mnd_inject_if maint ();
  mnd_inject_if sweep ();
  mnd_rsp_credit_if rsp_credit ();
  mnd_sched_pipe_if sched_pipe ();
  mnd_mshr_if mshr ();
  mnd_darray_if darray ();
  mnd_wack_if wack ();
  mnd_ser_if ser ();
  mnd_cfg_if cfg ();
  mnd_walk_if walk ();

  // No walk runs here: the selection is idle and no MSHR is bound to a hold.
  // The next allocation takes the lowest free MSHR of the stand-in.
  assign walk.sel      = '0;
  assign mshr.busy     = '0;
  mnd_rdata_if rdata ();
  mnd_count_evt_t count_evt;
  mnd_err_evt_t tag_err;
  mnd_err_evt_t [1:0] data_err;
  logic init_done;
  logic [1:0] pf_gen_held;
  mnd_pf_evt_t pf_evt;

  mnd_slice_sched #(
      .NUM_PORTS(MAX_PORTS)
  ) u_sched (
      .clk         (clk),
      .rst_n       (rst_n),
      .slice_req   (slice_req.slice),
      .fixup_mshr  (fixup_mshr.sched),
      .fixup_darray(fixup_darray.sched),
      .scrub       (scrub.sched),
      .maint       (maint.sched),
      .sweep       (sweep.sched),
      .rsp_credit  (rsp_credit.sched),
      .pipe        (sched_pipe.sched)
  );

  mnd_lookup_pipe #(
      .NUM_SETS(NUM_SETS),
      .NUM_WAYS(NUM_WAYS)
  ) u_pipe (
      .clk       (clk),
      .rst_n     (rst_n),
      .sched     (sched_pipe.pipe),
      .mshr      (mshr.pipe),
      .darray    (darray.pipe),
      .wack      (wack.src),
      .rsp_credit(rsp_credit.pipe),
      .ser       (ser.pipe),
      .cfg       (cfg.unit),
      .walk      (walk.pipe),
      .count_evt (count_evt),
      .err_evt   (tag_err),
      .init_done  (init_done),
      .pf_gen_held(pf_gen_held),
      .pf_evt     (pf_evt)
  );

  mnd_data_array #(
      .NUM_SETS(NUM_SETS),
      .NUM_WAYS(NUM_WAYS)
  ) u_array (
      .clk    (clk),
      .rst_n  (rst_n),
      .darray (darray.array),
      .rdata  (rdata.src),
      .scrub  (scrub.src),
      .fixup  (fixup_darray.src),
      .err_evt(data_err)
  );

  assign rdata.ready = 1'b1;
  assign wack.ready  = 1'b1;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: lookup test still running after %0d cycles", WATCHDOG_CYCLES);
  end

  // ==========================================================================
  // Partition settings
  // ==========================================================================
  mnd_part_cfg_t part_cfg[NUM_PARTS];
  bit            part_en;

  function automatic void default_partitions();
    for (int p = 0; p < NUM_PARTS; p++) begin
      part_cfg[p]             = '0;
      part_cfg[p].way_mask    = '1;
      part_cfg[p].read_alloc  = 1'b1;
      part_cfg[p].write_alloc = 1'b1;
      part_cfg[p].stash_en    = 1'b1;
      part_cfg[p].prot_cap    = 4'd4;
      part_cfg[p].max_age     = 4'd3;
      part_cfg[p].lat_class   = mnd_class_e'(p % 3);
    end
    part_en = 1'b0;
  endfunction

  always_comb begin
    for (int p = 0; p < NUM_PARTS; p++) cfg.max_age[p] = part_cfg[p].max_age;
  end

  // ==========================================================================
  // Requests
  // ==========================================================================
  typedef enum int {
    ST_NEW,
    ST_SENT,
    ST_SERIALIZED,
    ST_DONE
  } req_state_e;

  req_state_e                         req_state   [  MAX_IDS];
  bit                                 req_write   [  MAX_IDS];
  logic             [LINE_ADDR_W-1:0] req_line    [  MAX_IDS];
  logic             [     LINE_W-1:0] req_data    [  MAX_IDS];
  logic             [  LINE_BE_W-1:0] req_be      [  MAX_IDS];
  logic             [      BEATS-1:0] req_beats   [  MAX_IDS];
  bit                                 req_first   [  MAX_IDS];
  int                                 req_port    [  MAX_IDS];
  int                                 req_part    [  MAX_IDS];
  int                                 req_class   [  MAX_IDS];
  int                                 req_tag     [  MAX_IDS];
  bit                                 req_stash   [  MAX_IDS];
  int                                 req_readers [  MAX_IDS];
  mnd_stamp_t                         req_stamp   [  MAX_IDS];
  int                                 send_cycle  [  MAX_IDS];
  int                                 issue_cycle [  MAX_IDS];
  int                                 ser_cycle   [  MAX_IDS];
  logic             [     LINE_W-1:0] expect_data [  MAX_IDS];
  mnd_ser_outcome_e                   req_outcome [  MAX_IDS];
  int                                 next_id;
  int                                 tag_owner   [MAX_PORTS] [64];
  int                                 outstanding;

  // Stream order per (port, class, line), checked at serialization
  int                                 stream_sent [string]    [ $];

  function automatic string stream_key(input int id);
    return $sformatf("%0d/%0d/%0h", req_port[id], req_class[id], req_line[id]);
  endfunction

  function automatic logic [LINE_ADDR_W-1:0] make_line(input int set, input int tag);
    return (LINE_ADDR_W'(tag) << SET_BITS) | LINE_ADDR_W'(set);
  endfunction

  // Credits held by the router stand-in
  int credits   [NUM_CLASSES];
  int send_queue[NUM_CLASSES] [$];

  function automatic int new_request(
      input int part, input int port, input bit write, input logic [LINE_ADDR_W-1:0] line,
      input logic [LINE_BE_W-1:0] be, input bit stash, input int readers);
    int id;
    id = next_id++;
    if (id >= MAX_IDS) $fatal(1, "request table exhausted");
    req_state[id]   = ST_NEW;
    req_write[id]   = write;
    req_line[id]    = line;
    req_be[id]      = write ? be : '0;
    req_port[id]    = port;
    req_part[id]    = part;
    req_class[id]   = int'(part_cfg[part].lat_class);
    req_stash[id]   = stash;
    req_readers[id] = readers;
    req_tag[id]     = -1;
    issue_cycle[id] = -1;
    for (int i = 0; i < LINE_W / 32; i++) req_data[id][i*32+:32] = $urandom;
    if (write) begin
      req_beats[id] = {|be[LINE_BE_W-1:STRB_W], |be[STRB_W-1:0]};
    end else begin
      case ($urandom_range(
          0, 3
      ))
        0: req_beats[id] = 2'b01;
        1: req_beats[id] = 2'b10;
        default: req_beats[id] = 2'b11;
      endcase
    end
    req_first[id]         = (req_beats[id] == 2'b11) ? 1'($urandom) : req_beats[id][1];
    req_stamp[id].part    = PART_W'(part);
    req_stamp[id].cfg     = part_cfg[part];
    req_stamp[id].part_en = part_en;
    req_stamp[id].gen     = 1'b0;
    send_queue[req_class[id]].push_back(id);
    stream_sent[stream_key(id)].push_back(id);
    return id;
  endfunction

  initial begin
    slice_req.valid = 1'b0;
    slice_req.prefetch = 1'b0;
    slice_req.req   = '0;
    slice_req.wdata = '0;
  end

  // One request per cycle with a credit and a free tag on its port. The
  // class is drawn with weights, so lower classes still reach the slice
  // under critical load.
  bit router_hold;
  int class_weight[NUM_CLASSES] = '{6, 2, 2};

  always @(negedge clk) begin
    slice_req.valid <= 1'b0;
    if (rst_n && !router_hold) begin
      int chosen;
      int total;
      int draw;
      bit ready  [NUM_CLASSES];
      chosen = -1;
      total  = 0;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        ready[c] = send_queue[c].size() != 0 && credits[c] > 0;
        if (ready[c]) total += class_weight[c];
      end
      draw = (total > 0) ? $urandom_range(0, total - 1) : 0;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (ready[c] && chosen < 0 && draw >= class_weight[c]) begin
          draw -= class_weight[c];
          ready[c] = 1'b0;
        end
      end
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (chosen < 0 && ready[c]) begin
          int id;
          int tag;
          id  = send_queue[c][0];
          tag = -1;
          for (int t = 63; t >= 0; t--) if (tag_owner[req_port[id]][t] < 0) tag = t;
          if (tag >= 0) begin
            chosen = c;
            req_tag[id] = tag;
            tag_owner[req_port[id]][tag] = id;
          end
        end
      end
      if (chosen >= 0) begin
        int       id;
        mnd_req_t req;
        id              = send_queue[chosen].pop_front();
        credits[chosen] = credits[chosen] - 1;
        req             = '0;
        req.line        = req_line[id];
        req.write       = req_write[id];
        req.beats       = req_beats[id];
        req.first_beat  = req_first[id];
        req.full        = req_write[id] && (&req_be[id]);
        req.stash       = req_stash[id];
        req.readers     = READERS_W'(req_readers[id]);
        req.port        = PORT_W'(req_port[id]);
        req.tag         = ROB_W'(req_tag[id]);
        req.axi_id      = S_ID_W'(id);
        req.stamp       = req_stamp[id];
        slice_req.req   <= req;
        slice_req.wdata <= '{data: req_data[id], be: req_be[id]};
        slice_req.valid <= 1'b1;
        req_state[id]  = ST_SENT;
        send_cycle[id] = cycle;
        outstanding++;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_CLASSES; c++) credits[c] = SLICE_QUEUE_DEPTH;
    end else begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (slice_req.credit[c]) credits[c] = credits[c] + 1;
        if (credits[c] > SLICE_QUEUE_DEPTH) begin
          $error("class %0d credits above the queue depth", c);
          errors++;
        end
      end
    end
  end

  // Id of a request from its port and tag
  function automatic int id_of(input logic [PORT_W-1:0] port, input logic [ROB_W-1:0] tag);
    return tag_owner[port][tag];
  endfunction

  function automatic void finish_request(input int id);
    req_state[id] = ST_DONE;
    tag_owner[req_port[id]][req_tag[id]] = -1;
    outstanding--;
  endfunction

  // ==========================================================================
  // Memory, reference memory
  // ==========================================================================
  // dram holds what memory holds; reference is the memory image in
  // serialization order, against which every read is checked.
  logic [LINE_W-1:0] dram     [logic [LINE_ADDR_W-1:0]];
  logic [LINE_W-1:0] reference[logic [LINE_ADDR_W-1:0]];

  function automatic logic [LINE_W-1:0] initial_line(input logic [LINE_ADDR_W-1:0] line);
    logic [LINE_W-1:0] value;
    for (int i = 0; i < LINE_W / 32; i++) value[i*32+:32] = 32'(line) * 32'h9E3779B1 + i;
    return value;
  endfunction

  function automatic logic [LINE_W-1:0] dram_read(input logic [LINE_ADDR_W-1:0] line);
    if (!dram.exists(line)) dram[line] = initial_line(line);
    return dram[line];
  endfunction

  function automatic logic [LINE_W-1:0] reference_read(input logic [LINE_ADDR_W-1:0] line);
    if (!reference.exists(line)) reference[line] = initial_line(line);
    return reference[line];
  endfunction

  function automatic logic [LINE_W-1:0] merge(input logic [LINE_W-1:0] old_data,
                                              input logic [LINE_W-1:0] new_data,
                                              input logic [LINE_BE_W-1:0] be);
    logic [LINE_W-1:0] result;
    result = old_data;
    for (int i = 0; i < LINE_BE_W; i++) if (be[i]) result[i*8+:8] = new_data[i*8+:8];
    return result;
  endfunction

  // Read data check on the beats asked for
  int reads_checked;

  function automatic void check_read(input int id, input int beat, input logic [DATA_W-1:0] data,
                                     input string source);
    if (data !== expect_data[id][beat*DATA_W+:DATA_W]) begin
      $error("%s read %0d line %h beat %0d: got %h expected %h", source, id, req_line[id], beat,
             data, expect_data[id][beat*DATA_W+:DATA_W]);
      errors++;
    end
  endfunction

  // ==========================================================================
  // Tag and state model
  // ==========================================================================
  typedef struct {
    bit     valid;
    bit     dirty;
    int     owner;
    longint tag;
    int     rrpv;
    bit     pending;
    bit     prot;
    int     readers;
    int     age;
  } way_model_t;

  way_model_t rows         [NUM_SETS] [NUM_WAYS];

  // In-flight hits, from their S5 cycle to the cycle of their release
  int         inflight_set [       8];
  int         inflight_way [       8];
  int         inflight_from[       8];
  int         inflight_to  [       8];

  function automatic bit in_flight(input int set, input int way, input int s4_cycle);
    for (int e = 0; e < 8; e++) begin
      if (inflight_from[e] >= 0 && inflight_from[e] <= s4_cycle &&
          (inflight_to[e] < 0 || inflight_to[e] >= s4_cycle) &&
          inflight_set[e] == set && inflight_way[e] == way) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic int set_of(input logic [LINE_ADDR_W-1:0] line);
    return int'(line[SET_BITS-1:0]);
  endfunction

  function automatic longint tag_of(input logic [LINE_ADDR_W-1:0] line);
    return longint'(line >> SET_BITS);
  endfunction

  function automatic int hit_way(input logic [LINE_ADDR_W-1:0] line);
    for (int w = 0; w < NUM_WAYS; w++) begin
      if (rows[set_of(line)][w].valid && rows[set_of(line)][w].tag == tag_of(line)) return w;
    end
    return -1;
  endfunction

  function automatic int owned_protected(input int set, input int part, input int skip);
    int count;
    count = 0;
    for (int w = 0; w < NUM_WAYS; w++) begin
      if (w != skip && rows[set][w].valid && rows[set][w].prot && rows[set][w].owner == part) begin
        count++;
      end
    end
    return count;
  endfunction

  // Stash rules: the hint counts only with STASH_EN, protection needs a
  // reader count and a MAX_AGE above zero, and the cap is at most 8
  function automatic bit stash_of(input int id);
    return req_write[id] && req_stash[id] && req_stamp[id].cfg.stash_en;
  endfunction

  function automatic bit protects(input int id);
    return stash_of(id) && req_readers[id] != 0 && req_stamp[id].cfg.max_age != 0;
  endfunction

  function automatic int cap_of(input int id);
    return (req_stamp[id].cfg.prot_cap > 8) ? 8 : int'(req_stamp[id].cfg.prot_cap);
  endfunction

  // Protection of a line stashed by its owner, by hit, merge or allocation.
  // Returns whether the cap refused it.
  function automatic bit stash_line(input int id, input int set, input int way, input int skip);
    bit room;
    room = owned_protected(set, req_part[id], skip) < cap_of(id);
    rows[set][way].prot    = protects(id) && room;
    rows[set][way].readers = rows[set][way].prot ? req_readers[id] : 0;
    rows[set][way].age     = 0;
    return protects(id) && !room;
  endfunction

  // Victim per the replacement rules: candidates in the way mask, owned or
  // invalid with partitioning on, not pending, protected or in flight;
  // invalid first, else the highest RRPV, lowest way on ties
  function automatic int choose_victim(input int id, input int s4_cycle, output int step);
    int set;
    int best;
    int best_rrpv;
    bit candidate [NUM_WAYS];
    set  = set_of(req_line[id]);
    step = 0;
    for (int w = 0; w < NUM_WAYS; w++) begin
      candidate[w] = req_stamp[id].cfg.way_mask[w] &&
          (!req_stamp[id].part_en || !rows[set][w].valid || rows[set][w].owner == req_part[id]) &&
          !rows[set][w].pending && !rows[set][w].prot && !in_flight(set, w, s4_cycle);
    end
    for (int w = 0; w < NUM_WAYS; w++) if (candidate[w] && !rows[set][w].valid) return w;
    best = -1;
    best_rrpv = -1;
    for (int w = 0; w < NUM_WAYS; w++) begin
      if (candidate[w] && rows[set][w].rrpv > best_rrpv) begin
        best = w;
        best_rrpv = rows[set][w].rrpv;
      end
    end
    if (best >= 0) step = 3 - best_rrpv;
    for (int w = 0; w < NUM_WAYS; w++) begin
      if (candidate[w] && rows[set][w].valid && w != best) begin
        rows[set][w].rrpv = (rows[set][w].rrpv + step > 3) ? 3 : rows[set][w].rrpv + step;
      end
    end
    return best;
  endfunction

  // ==========================================================================
  // MSHR file stand-in
  // ==========================================================================
  typedef enum int {
    M_FREE,
    M_ACTIVE,
    M_RETIRED
  } mshr_state_e;

  mshr_state_e                     m_state           [MSHRS];
  mnd_mshr_cmd_e                   m_kind            [MSHRS];
  logic          [LINE_ADDR_W-1:0] m_line            [MSHRS];
  int                              m_set             [MSHRS];
  int                              m_way             [MSHRS];
  int                              m_targets         [MSHRS] [$];
  int                              m_reads           [MSHRS];
  bit                              m_seen_write      [MSHRS];
  bit                              m_read_after_write[MSHRS];
  bit                              m_closed          [MSHRS];
  bit                              m_victim_wait     [MSHRS];
  bit                              m_data_ready      [MSHRS];
  int                              m_data_at         [MSHRS];
  logic          [     LINE_W-1:0] m_data            [MSHRS];
  bit                              m_fill_issued     [MSHRS];
  bit                              m_fill_done       [MSHRS];
  bit                              m_fixup_sent      [MSHRS];
  bit                              m_reads_sent      [MSHRS];
  int                              m_owner           [MSHRS];
  bit                              m_stash           [MSHRS];
  int                              m_merged_reads    [MSHRS];
  int                              m_latency_extra;
  bit                              memory_hold;
  int                              mshr_allocs;
  int                              merges;
  int                              bypasses;
  int                              nofill_allocs;
  int                              nofill_replaces;

  // Memory operations per line, in serialization order
  typedef struct {
    int                   kind;   // 0 write-back, 1 fill read, 2 bypass write, 3 bypass read
    int                   mshr;
    logic [LINE_W-1:0]    data;
    logic [LINE_BE_W-1:0] be;
    bit                   ready;
  } mem_op_t;

  mem_op_t          line_ops  [logic   [LINE_ADDR_W-1:0]] [$];
  int               fill_reads[logic   [LINE_ADDR_W-1:0]];

  // Miss-path operations to the data array, one at a time
  mnd_darray_miss_t miss_queue[    $];
  mnd_darray_vread_t vread_queue[   $];
  int               victim_for[MSHRS];

  // S4 answers, taking the S5 command of the same cycle into account
  always @(negedge clk) begin
    int found;
    bit merge_ok;
    bit match_bypass;
    int free_count;
    bit allocating;
    mnd_mshr_cmd_t cmd;

    cmd = mshr.cmd;
    allocating = mshr.cmd_valid && cmd.cmd inside {MSHR_ALLOC_FILL, MSHR_ALLOC_NOFILL,
                                                   MSHR_BYPASS_READ, MSHR_BYPASS_WRITE};
    free_count = 0;
    for (int e = 0; e < MSHRS; e++) if (m_state[e] == M_FREE) free_count++;
    begin
      int lowest;
      lowest = 0;
      for (int e = MSHRS - 1; e >= 0; e--) if (m_state[e] == M_FREE) lowest = e;
      mshr.alloc_id <= MSHR_W'(lowest);
    end

    found = -1;
    merge_ok = 1'b0;
    match_bypass = 1'b0;
    for (int e = 0; e < MSHRS; e++) begin
      if (m_state[e] == M_ACTIVE && m_line[e] == mshr.s4_line &&
          !(mshr.cmd_valid && cmd.cmd == MSHR_RETIRE && cmd.id == MSHR_W'(e))) begin
        int reads;
        bit seen_write;
        bit read_after_write;
        found            = e;
        match_bypass     = m_kind[e] inside {MSHR_BYPASS_READ, MSHR_BYPASS_WRITE};
        reads            = m_reads[e];
        seen_write       = m_seen_write[e];
        read_after_write = m_read_after_write[e];
        if (mshr.cmd_valid && cmd.cmd == MSHR_MERGE && cmd.id == MSHR_W'(e)) begin
          if (cmd.req.write) seen_write = 1'b1;
          else begin
            reads++;
            if (seen_write) read_after_write = 1'b1;
          end
        end
        if (m_closed[e]) merge_ok = 1'b0;
        else if (mshr.s4_write) begin
          merge_ok = (m_kind[e] inside {MSHR_ALLOC_FILL, MSHR_ALLOC_NOFILL}) && !read_after_write;
        end else begin
          merge_ok = (m_kind[e] != MSHR_BYPASS_WRITE) && reads < MERGE_READS;
        end
      end
    end
    // A miss allocating in S5 this cycle
    if (found < 0 && allocating && cmd.line == mshr.s4_line) begin
      found = 0;
      for (int e = MSHRS - 1; e >= 0; e--) if (m_state[e] == M_FREE) found = e;
      match_bypass = cmd.cmd inside {MSHR_BYPASS_READ, MSHR_BYPASS_WRITE};
      if (mshr.s4_write) begin
        merge_ok = cmd.cmd inside {MSHR_ALLOC_FILL, MSHR_ALLOC_NOFILL};
      end else begin
        merge_ok = cmd.cmd != MSHR_BYPASS_WRITE;
      end
    end
    // An entry that answered a merge now must take it in S5, so it stays open
    merge_answered <= (found >= 0 && merge_ok && mshr.s4_valid) ? found : -1;
    mshr.s4_match <= (found >= 0);
    mshr.s4_match_id <= MSHR_W'(found < 0 ? 0 : found);
    mshr.s4_match_bypass <= match_bypass;
    mshr.s4_merge_ok <= merge_ok;
    mshr.s4_alloc_ok <= (free_count > ((allocating || (mshr.cmd_valid &&
                                                       cmd.cmd == MSHR_WRITEBACK)) ? 1 : 0));
    mshr.s4_alloc_spare <= (free_count > ((allocating || (mshr.cmd_valid &&
                                                          cmd.cmd == MSHR_WRITEBACK)) ? 2 : 1));
    mshr.s4_poisoned <= 1'b0;
    // The scheduler here issues no prefetch, so the stand-in holds none
    mshr.s4_pf_free_ok <= (free_count >= ((allocating || (mshr.cmd_valid &&
                                                         cmd.cmd == MSHR_WRITEBACK)) ?
                                          pf_min_free(MSHRS) + 1 : pf_min_free(MSHRS)));
    mshr.s4_pf_slice_room <= 1'b1;
    mshr.s4_pf_part_room <= '1;
  end

  assign mshr.cmd_pf_useful = 1'b0;
  assign mshr.cmd_pf_part   = '0;

  // Wake one cycle after an entry retires or frees
  logic wake_next;
  int   merge_answered;

  always @(posedge clk) begin
    if (!rst_n) mshr.wake <= 1'b0;
    else mshr.wake <= wake_next;
  end

  // Victim data and fills from the array
  always @(posedge clk) begin
    if (rst_n && darray.victim_valid) begin
      int e;
      e = int'(darray.victim.mshr);
      foreach (line_ops[l]) begin
        foreach (line_ops[l][i]) begin
          if (line_ops[l][i].kind == 0 && line_ops[l][i].mshr == e && !line_ops[l][i].ready) begin
            line_ops[l][i].data  = darray.victim.data;
            line_ops[l][i].ready = 1'b1;
          end
        end
      end
      m_victim_wait[e] = 1'b0;
    end
  end

  // ==========================================================================
  // Response stand-in
  // ==========================================================================
  int rd_count[MAX_PORTS];
  int wr_count[MAX_PORTS];
  int max_rd_count;

  always @(negedge clk) begin
    for (int p = 0; p < MAX_PORTS; p++) begin
      rsp_credit.rd_space[p] <= rd_count[p] < RD_CAP;
      rsp_credit.wr_space[p] <= wr_count[p] < WR_CAP;
    end
  end

  // ==========================================================================
  // Injected operations other than fills
  // ==========================================================================
  mnd_inject_t fixup_queue[$];
  mnd_inject_t sweep_queue[$];

  initial begin
    fixup_mshr.valid  = 1'b0;
    fixup_mshr.op     = '0;
    maint.valid       = 1'b0;
    maint.op          = '0;
    sweep.valid       = 1'b0;
    sweep.op          = '0;
    darray.miss_valid = 1'b0;
    darray.miss       = '0;
    darray.vread_valid = 1'b0;
    darray.vread      = '0;
  end

  always @(negedge clk) begin
    if (rst_n) begin
      if (!fixup_mshr.valid && fixup_queue.size() != 0) begin
        fixup_mshr.op    <= fixup_queue.pop_front();
        fixup_mshr.valid <= 1'b1;
      end
      if (!sweep.valid && sweep_queue.size() != 0) begin
        sweep.op    <= sweep_queue.pop_front();
        sweep.valid <= 1'b1;
      end
      if (!darray.miss_valid && miss_queue.size() != 0) begin
        darray.miss       <= miss_queue.pop_front();
        darray.miss_valid <= 1'b1;
      end
      if (!darray.vread_valid && vread_queue.size() != 0) begin
        darray.vread       <= vread_queue.pop_front();
        darray.vread_valid <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (fixup_mshr.valid && fixup_mshr.ready) #1 fixup_mshr.valid = 1'b0;
    end
  end

  mnd_inject_t sweep_sent[$];

  always @(posedge clk) begin
    if (rst_n) begin
      if (sweep.valid && sweep.ready) begin
        sweep_sent.push_back(sweep.op);
        #1 sweep.valid = 1'b0;
      end
    end
  end

  function automatic mnd_inject_t sweep_op(input int set, input logic [NUM_PARTS-1:0] parts);
    mnd_inject_t op;
    op             = '0;
    op.op          = OP_SWEEP;
    op.line        = LINE_ADDR_W'(set);
    op.set         = SET_W'(set);
    op.sweep_parts = parts;
    return op;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (darray.miss_valid && darray.miss_ready) #1 darray.miss_valid = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (darray.vread_valid && darray.vread_ready) #1 darray.vread_valid = 1'b0;
    end
  end

  // ==========================================================================
  // Serialization and row check
  // ==========================================================================
  int     serialized;
  int     outcome_count [6];
  bit     expect_overflow;
  int     overflows;
  int     merged_unprotects;
  int     aged_out;
  int     last_s5_cycle;
  longint rows_checked;

  function automatic void check_rows(input int set);
    mnd_tag_t   [NUM_WAYS-1:0] tags;
    mnd_state_t [NUM_WAYS-1:0] states;
    tags   = u_pipe.s5_tags;
    states = u_pipe.s5_states;
    if (u_pipe.s5_set != SET_W'(set)) begin
      $error("S5 writes set %0d, the serialized op is in set %0d", u_pipe.s5_set, set);
      errors++;
    end
    for (int w = 0; w < NUM_WAYS; w++) begin
      way_model_t m;
      m = rows[set][w];
      if (tags[w].valid !== m.valid || (m.valid &&
          (tags[w].dirty !== m.dirty || tags[w].owner !== PART_W'(m.owner) ||
           tags[w].tag !== TAG_W'(m.tag))) ||
          states[w].pending !== m.pending || states[w].prot !== m.prot ||
          (m.valid && states[w].rrpv !== RRPV_W'(m.rrpv)) ||
          states[w].readers !== READERS_W'(m.readers) ||
          (m.prot && states[w].age !== AGE_W'(m.age))) begin
        $error(
            "set %0d way %0d row: valid %0d dirty %0d owner %0d tag %h rrpv %0d pending %0d prot %0d readers %0d age %0d, model %0d %0d %0d %h %0d %0d %0d %0d %0d",
            set, w, tags[w].valid, tags[w].dirty, tags[w].owner, tags[w].tag, states[w].rrpv,
            states[w].pending, states[w].prot, states[w].readers, states[w].age, m.valid, m.dirty,
            m.owner, m.tag, m.rrpv, m.pending, m.prot, m.readers, m.age);
        errors++;
      end
    end
    rows_checked++;
  endfunction

  // No-fill allocation of the request just serialized, and its victim
  bit expect_nofill;
  bit expect_victim_dirty;

  // Apply one serialized request to the model and the stand-ins
  task automatic serialize_request(input mnd_ser_t rec);
    int               id;
    int               set;
    int               way;
    int               match;
    mnd_ser_outcome_e expected;
    int               step;
    int               victim;

    id = id_of(rec.port, rec.tag);
    set = set_of(req_line[id]);
    ser_cycle[id] = cycle;
    req_state[id] = ST_SERIALIZED;
    serialized++;

    // Order per port, class and line
    begin
      string key;
      key = stream_key(id);
      if (stream_sent[key].size() == 0 || stream_sent[key][0] != id) begin
        $error("request %0d serialized out of order on %s", id, key);
        errors++;
      end else begin
        void'(stream_sent[key].pop_front());
      end
    end

    // Expected outcome
    match = -1;
    for (int e = 0; e < MSHRS; e++)
      if (m_state[e] == M_ACTIVE && m_line[e] == req_line[id]) match = e;
    way = hit_way(req_line[id]);
    victim = -1;
    if (match >= 0) begin
      expected = SER_MISS_MERGE;
    end else if (way >= 0 && !rows[set][way].pending) begin
      expected = SER_HIT;
    end else begin
      bit allocate;
      allocate = req_write[id] ? (req_stamp[id].cfg.write_alloc ||
                                  (req_stash[id] && req_stamp[id].cfg.stash_en)) :
          req_stamp[id].cfg.read_alloc;
      victim = allocate ? choose_victim(id, cycle - 1, step) : -1;
      expected = (victim >= 0) ? SER_MISS_ALLOC : SER_BYPASS;
    end
    if (rec.outcome != expected) begin
      $error("request %0d line %h: outcome %s, model %s", id, req_line[id], rec.outcome.name(),
             expected.name());
      errors++;
    end
    if (expected == SER_MISS_ALLOC && rec.way != WAY_W'(victim)) begin
      $error("request %0d line %h: victim way %0d, model %0d", id, req_line[id], rec.way, victim);
      errors++;
    end
    if (expected == SER_HIT && rec.way != WAY_W'(way)) begin
      $error("request %0d: hit way %0d, model %0d", id, rec.way, way);
      errors++;
    end
    req_outcome[id] = rec.outcome;
    outcome_count[int'(rec.outcome)]++;
    expect_overflow = 1'b0;
    expect_nofill = (expected == SER_MISS_ALLOC) && req_write[id] && (&req_be[id]);
    expect_victim_dirty = (expected == SER_MISS_ALLOC) && rows[set][victim].valid &&
        rows[set][victim].dirty;
    if (expect_nofill) nofill_allocs++;
    if (expect_nofill && expect_victim_dirty) nofill_replaces++;

    // Reference memory in serialization order
    if (req_write[id]) begin
      reference[req_line[id]] = merge(reference_read(req_line[id]), req_data[id], req_be[id]);
    end else begin
      expect_data[id] = reference_read(req_line[id]);
    end

    // Row model
    case (expected)
      SER_HIT: begin
        rows[set][way].rrpv = 0;
        if (req_write[id]) begin
          rows[set][way].dirty = 1'b1;
          if (stash_of(id) && rows[set][way].owner == req_part[id]) begin
            expect_overflow = stash_line(id, set, way, way);
          end
        end else if (rows[set][way].prot && rows[set][way].owner != req_part[id] &&
                     rows[set][way].readers > 0) begin
          rows[set][way].readers--;
          if (rows[set][way].readers == 0) rows[set][way].prot = 1'b0;
        end
      end
      SER_MISS_ALLOC: begin
        rows[set][victim].valid = 1'b1;
        rows[set][victim].dirty = expect_nofill;
        rows[set][victim].owner = req_part[id];
        rows[set][victim].tag = tag_of(req_line[id]);
        rows[set][victim].rrpv = INSERT_RRPV;
        rows[set][victim].pending = !expect_nofill;
        rows[set][victim].prot = 1'b0;
        rows[set][victim].readers = 0;
        if (stash_of(id)) expect_overflow = stash_line(id, set, victim, -1);
        rows[set][victim].age = 0;
      end
      SER_MISS_MERGE: begin
        // A stash merged into its own partition's fill protects the line
        if (way >= 0 && stash_of(id) && rows[set][way].owner == req_part[id]) begin
          expect_overflow = stash_line(id, set, way, way);
        end
      end
      default: begin
      end
    endcase
  endtask

  // MSHR command of a serialized op, checked against its outcome
  task automatic take_command(input int id, input mnd_mshr_cmd_t cmd);
    int e;
    case (cmd.cmd)
      MSHR_ALLOC_FILL, MSHR_ALLOC_NOFILL, MSHR_BYPASS_READ, MSHR_BYPASS_WRITE: begin
        e = -1;
        for (int i = MSHRS - 1; i >= 0; i--) if (m_state[i] == M_FREE) e = i;
        if (e < 0) begin
          $error("MSHR command with every MSHR busy");
          errors++;
          return;
        end
        m_state[e] = M_ACTIVE;
        m_kind[e]  = cmd.cmd;
        m_line[e]  = cmd.line;
        m_set[e]   = int'(cmd.set);
        m_way[e]   = int'(cmd.way);
        m_targets[e].delete();
        m_targets[e].push_back(id);
        m_reads[e]            = req_write[id] ? 0 : 1;
        m_seen_write[e]       = req_write[id];
        m_read_after_write[e] = 1'b0;
        m_closed[e]           = 1'b0;
        m_data_ready[e]       = 1'b0;
        m_fill_issued[e]      = 1'b0;
        m_fill_done[e]        = 1'b0;
        m_fixup_sent[e]       = 1'b0;
        m_reads_sent[e]       = 1'b0;
        m_victim_wait[e]      = 1'b0;
        m_data_at[e]          = 32'h7FFF_FFFF;
        m_owner[e]            = req_part[id];
        m_stash[e]            = stash_of(id);
        m_merged_reads[e]     = 0;
        mshr_allocs++;
        if (cmd.cmd inside {MSHR_BYPASS_READ, MSHR_BYPASS_WRITE}) bypasses++;
        if (cmd.cmd inside {MSHR_ALLOC_FILL, MSHR_ALLOC_NOFILL} && cmd.victim_dirty) begin
          mnd_darray_vread_t victim_read;
          mem_op_t           write_back;
          victim_read      = '0;
          victim_read.set  = cmd.set;
          victim_read.way  = cmd.way;
          victim_read.mshr = MSHR_W'(e);
          vread_queue.push_back(victim_read);
          write_back = '{kind: 0, mshr: e, data: '0, be: '1, ready: 1'b0};
          line_ops[cmd.victim_line].push_back(write_back);
          m_victim_wait[e] = 1'b1;
        end
        case (cmd.cmd)
          MSHR_ALLOC_NOFILL: begin
            m_data[e]       = '0;
            m_data_ready[e] = 1'b1;
            m_data_at[e]    = cycle;
          end
          MSHR_ALLOC_FILL, MSHR_BYPASS_READ: begin
            line_ops[cmd.line].push_back('{kind: 1, mshr: e, data: '0, be: '0, ready: 1'b1});
            fill_reads[cmd.line] = fill_reads.exists(cmd.line) ? fill_reads[cmd.line] + 1 : 1;
          end
          default: begin
            line_ops[cmd.line].push_back('{kind: 2, mshr: e, data: req_data[id], be: req_be[id],
                                         ready: 1'b1});
          end
        endcase
      end
      MSHR_WRITEBACK: begin
        e = -1;
        for (int i = MSHRS - 1; i >= 0; i--) if (m_state[i] == M_FREE) e = i;
        if (e < 0 || !expect_nofill || !expect_victim_dirty || !cmd.victim_dirty) begin
          $error("write-back MSHR for request %0d that is no no-fill allocation over a dirty victim",
                 id);
          errors++;
          return;
        end
        m_state[e] = M_RETIRED;
        m_kind[e] = cmd.cmd;
        m_line[e] = cmd.victim_line;
        m_targets[e].delete();
        m_victim_wait[e] = 1'b1;
        mshr_allocs++;
        line_ops[cmd.victim_line].push_back('{kind: 0, mshr: e, data: '0, be: '1, ready: 1'b0});
      end
      MSHR_MERGE: begin
        e = int'(cmd.id);
        if (m_state[e] != M_ACTIVE || m_line[e] != cmd.line || m_closed[e]) begin
          $error("merge of request %0d into MSHR %0d that cannot take it", id, e);
          errors++;
          return;
        end
        m_targets[e].push_back(id);
        merges++;
        // Reads of other partitions after the owner's stash count at fill done
        if (stash_of(id) && req_part[id] == m_owner[e]) begin
          m_stash[e]        = 1'b1;
          m_merged_reads[e] = 0;
        end else if (!req_write[id] && m_stash[e] && req_part[id] != m_owner[e]) begin
          m_merged_reads[e]++;
        end
        if (req_write[id]) begin
          if (m_read_after_write[e] || !(m_kind[e] inside {MSHR_ALLOC_FILL, MSHR_ALLOC_NOFILL})) begin
            $error("write %0d merged against the merge order", id);
            errors++;
          end
          m_seen_write[e] = 1'b1;
        end else begin
          m_reads[e]++;
          if (m_seen_write[e]) m_read_after_write[e] = 1'b1;
          if (m_reads[e] > MERGE_READS || m_kind[e] == MSHR_BYPASS_WRITE) begin
            $error("read %0d merged past the target list", id);
            errors++;
          end
        end
      end
      default: begin
        $error("unexpected MSHR command %s for request %0d", cmd.cmd.name(), id);
        errors++;
      end
    endcase
  endtask

  // Read data of the targets of an entry, in order, over its line buffer
  task automatic deliver_targets(input int e, input logic [LINE_W-1:0] base);
    logic [LINE_W-1:0] line;
    line = base;
    foreach (m_targets[e][i]) begin
      int id;
      id = m_targets[e][i];
      if (req_write[id]) begin
        line = merge(line, req_data[id], req_be[id]);
      end else if (!m_reads_sent[e]) begin
        for (int b = 0; b < BEATS; b++) begin
          if (req_beats[id][b]) check_read(id, b, line[b*DATA_W+:DATA_W], "miss");
        end
        reads_checked++;
        finish_request(id);
      end
    end
    m_data[e] = line;
    m_reads_sent[e] = 1'b1;
  endtask

  // ==========================================================================
  // Monitors
  // ==========================================================================
  int hit_reads_open[$];
  int beat_expect_one;
  int worst_crit_hit;
  int crit_hits_measured;
  int max_bulk_wait;

  always @(posedge clk) begin
    wake_next = 1'b0;
    if (rst_n) begin
      // Issue into S1
      if (sched_pipe.issue_valid &&
          (sched_pipe.issue_op == OP_READ || sched_pipe.issue_op == OP_WRITE)) begin
        int id;
        id = id_of(sched_pipe.issue_req.port, sched_pipe.issue_req.tag);
        if (issue_cycle[id] < 0) begin
          issue_cycle[id] = cycle;
          if (req_class[id] == 2 && cycle - send_cycle[id] > max_bulk_wait) begin
            max_bulk_wait = cycle - send_cycle[id];
          end
        end
        if (!init_done) begin
          $error("issue before the initialization sweep finished");
          errors++;
        end
      end
      if (rsp_credit.take_valid) begin
        if (rsp_credit.take_read) rd_count[rsp_credit.take_port]++;
        else wr_count[rsp_credit.take_port]++;
        if (rd_count[rsp_credit.take_port] > max_rd_count)
          max_rd_count = rd_count[rsp_credit.take_port];
      end
      if (rsp_credit.give_valid) begin
        if (rsp_credit.give_read) rd_count[rsp_credit.give_port]--;
        else wr_count[rsp_credit.give_port]--;
      end

      // In-flight table release
      if (darray.done_valid) inflight_to[darray.done_inflight] = cycle;


      // Serialization, S5
      if (ser.valid) begin
        if (ser.rec.op == OP_READ || ser.rec.op == OP_WRITE) begin
          int id;
          bit merged_bypass;
          id = id_of(ser.rec.port, ser.rec.tag);
          serialize_request(ser.rec);
          // Dispatch from S5 agrees with the outcome
          // A no-fill allocation goes to the array as a write hit does, and
          // takes an MSHR only for a dirty victim
          if ((ser.rec.outcome == SER_HIT || expect_nofill) != darray.hit_valid) begin
            $error("request %0d: hit dispatch %0d for outcome %s", id, darray.hit_valid,
                   ser.rec.outcome.name());
            errors++;
          end
          if ((ser.rec.outcome != SER_HIT && !(expect_nofill && !expect_victim_dirty)) !=
              mshr.cmd_valid) begin
            $error("request %0d: MSHR command %0d for outcome %s", id, mshr.cmd_valid,
                   ser.rec.outcome.name());
            errors++;
          end
          if (darray.hit_valid && (darray.hit.replace != (expect_nofill && expect_victim_dirty) ||
                                   (darray.hit.replace && (!mshr.cmd_valid ||
                                    mshr.cmd.cmd != MSHR_WRITEBACK ||
                                    darray.hit.mshr != mshr.alloc_id)))) begin
            $error("request %0d: replace %0d for MSHR %0d, victim dirty %0d", id,
                   darray.hit.replace, darray.hit.mshr, expect_victim_dirty);
            errors++;
          end
          merged_bypass = mshr.cmd_valid && mshr.cmd.cmd == MSHR_MERGE &&
              m_kind[mshr.cmd.id] inside {MSHR_BYPASS_READ, MSHR_BYPASS_WRITE};
          if (mshr.cmd_valid) take_command(id, mshr.cmd);
          if (darray.hit_valid) begin
            inflight_set[darray.hit.inflight]  = set_of(req_line[id]);
            inflight_way[darray.hit.inflight]  = int'(darray.hit.way);
            inflight_from[darray.hit.inflight] = cycle;
            inflight_to[darray.hit.inflight]   = -1;
            if (req_write[id] && (darray.hit.wdata.data !== req_data[id] ||
                                  darray.hit.wdata.be !== req_be[id])) begin
              $error("request %0d: write data at S5 differs from the data sent", id);
              errors++;
            end
            if (!req_write[id]) hit_reads_open.push_back(id);
          end
          if (req_write[id] != wack.valid) begin
            $error("request %0d: write acknowledgement %0d", id, wack.valid);
            errors++;
          end
          if (wack.valid) begin
            if (id_of(wack.ack.port, wack.ack.tag) != id || wack.ack.resp != RESP_OKAY) begin
              $error("write acknowledgement for the wrong request");
              errors++;
            end
            wr_count[req_port[id]]--;
            finish_request(id);
          end
          // Counter event: a merge into a bypass MSHR counts as a bypass
          if (!count_evt.valid || count_evt.hit != (ser.rec.outcome == SER_HIT) ||
              count_evt.miss != (ser.rec.outcome == SER_MISS_ALLOC ||
                                 (ser.rec.outcome == SER_MISS_MERGE && !merged_bypass)) ||
              count_evt.bypass != (ser.rec.outcome == SER_BYPASS ||
                                   (ser.rec.outcome == SER_MISS_MERGE && merged_bypass)) ||
              count_evt.prot_overflow != expect_overflow ||
              count_evt.part != PART_W'(req_part[id])) begin
            $error("request %0d: counter event does not match its outcome", id);
            errors++;
          end
          if (expect_overflow) overflows++;
        end else begin
          // Injected operations
          int set;
          set = int'(u_pipe.s5_set);
          if (ser.rec.op == OP_FIXUP) begin
            int e;
            e = int'(mshr.cmd.id);
            if (!mshr.cmd_valid || mshr.cmd.cmd != MSHR_RETIRE || m_state[e] != M_ACTIVE) begin
              $error("fill fix-up without a retire of an active MSHR");
              errors++;
            end else begin
              rows[m_set[e]][m_way[e]].pending = 1'b0;
              if (m_seen_write[e] || m_kind[e] == MSHR_ALLOC_NOFILL) begin
                rows[m_set[e]][m_way[e]].dirty = 1'b1;
              end
              if (rows[m_set[e]][m_way[e]].prot) begin
                if (rows[m_set[e]][m_way[e]].readers <= m_merged_reads[e]) begin
                  rows[m_set[e]][m_way[e]].prot    = 1'b0;
                  rows[m_set[e]][m_way[e]].readers = 0;
                  if (m_merged_reads[e] != 0) merged_unprotects++;
                end else begin
                  rows[m_set[e]][m_way[e]].readers -= m_merged_reads[e];
                end
              end
              m_state[e] = M_FREE;
              wake_next  = 1'b1;
            end
          end else if (ser.rec.op == OP_SWEEP) begin
            mnd_inject_t op;
            if (sweep_sent.size() == 0) begin
              $error("sweep serialized that was never accepted");
              errors++;
              op = '0;
            end else begin
              op = sweep_sent.pop_front();
            end
            if (int'(op.set) != set || ser.rec.sweep_parts != op.sweep_parts ||
                int'(ser.rec.line[SET_BITS-1:0]) != set) begin
              $error("sweep of set %0d for %b recorded in set %0d line %h for %b", op.set,
                     op.sweep_parts, set, ser.rec.line, ser.rec.sweep_parts);
              errors++;
            end
            for (int w = 0; w < NUM_WAYS; w++) begin
              int owner;
              owner = rows[set][w].owner;
              if (rows[set][w].valid && rows[set][w].prot && op.sweep_parts[owner]) begin
                if (rows[set][w].age < 15) rows[set][w].age++;
                if (rows[set][w].age >= int'(part_cfg[owner].max_age)) begin
                  rows[set][w].prot    = 1'b0;
                  rows[set][w].readers = 0;
                  aged_out++;
                end
              end
            end
          end
          if (count_evt.valid) begin
            $error("counter event for an injected operation");
            errors++;
          end
        end
        if (u_pipe.s5_valid) check_rows(int'(u_pipe.s5_set));
      end else if (count_evt.valid || darray.hit_valid || mshr.cmd_valid || wack.valid) begin
        $error("dispatch from S5 without a serialization record");
        errors++;
      end

      // A write-back-only entry is done once its line has left the array. It
      // frees after this cycle's S5 command, which took the entry named before.
      if (darray.victim_valid && m_state[darray.victim.mshr] == M_RETIRED &&
          m_kind[darray.victim.mshr] == MSHR_WRITEBACK) begin
        m_state[darray.victim.mshr] = M_FREE;
        wake_next = 1'b1;
      end

      // Hit read beats
      if (rdata.valid) begin
        if (hit_reads_open.size() == 0) begin
          $error("read beat with no hit read open");
          errors++;
        end else begin
          int id;
          int beat;
          bit last;
          id = hit_reads_open[0];
          // A line wanted whole leaves its first beat first
          if (req_beats[id] == 2'b11) begin
            beat = beat_expect_one ? 1 - int'(req_first[id]) : int'(req_first[id]);
            last = beat_expect_one;
          end else begin
            beat = req_beats[id][1] ? 1 : 0;
            last = 1'b1;
          end
          if (id_of(
                  rdata.beat.port, rdata.beat.tag
              ) != id || rdata.beat.beat != 1'(beat) || rdata.beat.last != last ||
                  rdata.beat.resp != RESP_OKAY) begin
            $error("hit beat for request %0d: port %0d tag %0d beat %0d last %0d resp %0d", id,
                   rdata.beat.port, rdata.beat.tag, rdata.beat.beat, rdata.beat.last,
                   rdata.beat.resp);
            errors++;
          end
          check_read(id, beat, rdata.beat.data, "hit");
          if (!beat_expect_one) begin
            if (req_class[id] == 0) begin
              crit_hits_measured++;
              if (cycle - send_cycle[id] > worst_crit_hit) worst_crit_hit = cycle - send_cycle[id];
            end
          end
          if (last) begin
            void'(hit_reads_open.pop_front());
            beat_expect_one = 0;
            rd_count[req_port[id]]--;
            reads_checked++;
            finish_request(id);
          end else begin
            beat_expect_one = 1;
          end
        end
      end

      if (tag_err.valid || data_err[0].valid || data_err[1].valid) begin
        $error("error event without an injected error");
        errors++;
      end

      // Memory operations per line, head first
      foreach (line_ops[l]) begin
        while (line_ops[l].size() != 0 && line_ops[l][0].ready) begin
          mem_op_t op;
          op = line_ops[l].pop_front();
          case (op.kind)
            0: dram[l] = op.data;
            1: begin
              m_data[op.mshr]    = dram_read(l);
              m_data_at[op.mshr] = cycle + $urandom_range(4, 30) + m_latency_extra;
            end
            2: begin
              dram[l] = merge(dram_read(l), op.data, op.be);
              m_data_at[op.mshr] = cycle + $urandom_range(2, 10);
            end
            default: begin
            end
          endcase
        end
      end

      // MSHR progress
      for (int e = 0; e < MSHRS; e++) begin
        if (m_state[e] == M_ACTIVE && !memory_hold && m_data_at[e] <= cycle &&
            !m_reads_sent[e] && merge_answered != e &&
            (m_kind[e] == MSHR_ALLOC_NOFILL || !line_waiting(
                e
            ))) begin
          case (m_kind[e])
            MSHR_BYPASS_READ: begin
              deliver_targets(e, m_data[e]);
              m_state[e] = M_FREE;
              wake_next  = 1'b1;
            end
            MSHR_BYPASS_WRITE: begin
              m_reads_sent[e] = 1'b1;
              m_state[e] = M_FREE;
              wake_next = 1'b1;
            end
            default: begin
              if (!m_victim_wait[e]) begin
                mnd_darray_miss_t fill;
                deliver_targets(e, m_data[e]);
                fill      = '0;
                fill.set  = SET_W'(m_set[e]);
                fill.way  = WAY_W'(m_way[e]);
                fill.mshr = MSHR_W'(e);
                fill.data = m_data[e];
                miss_queue.push_back(fill);
                m_closed[e] = 1'b1;
                m_fill_issued[e] = 1'b1;
              end
            end
          endcase
        end
      end

      // Fill written: the entry injects its fix-up
      if (darray.fill_done) begin
        int          e;
        mnd_inject_t op;
        e        = int'(darray.fill_done_mshr);
        op       = '0;
        op.op    = OP_FIXUP;
        op.fixup = FIXUP_FILL_DONE;
        op.line  = m_line[e];
        op.set   = SET_W'(m_set[e]);
        op.way   = WAY_W'(m_way[e]);
        op.mshr  = MSHR_W'(e);
        op.dirty = m_seen_write[e] || m_kind[e] == MSHR_ALLOC_NOFILL;
        op.merged_reads = MERGE_COUNT_W'(m_merged_reads[e]);
        fixup_queue.push_back(op);
      end
    end
  end

  // ==========================================================================
  // S4 decisions of watched requests
  // ==========================================================================
  int                     parks        [MAX_IDS];
  int                     watch_id;
  logic [LINE_ADDR_W-1:0] watch_line;
  int                     watch_s4     [      $];
  int                     watch_retire;

  always @(posedge clk) begin
    if (rst_n && u_pipe.s4_valid && u_pipe.s4_request) begin
      int id;
      id = id_of(u_pipe.s4_req.port, u_pipe.s4_req.tag);
      if (u_pipe.s4_park) parks[id]++;
      if (id == watch_id) watch_s4.push_back(cycle);
    end
    if (rst_n && ser.valid && ser.rec.op == OP_FIXUP && ser.rec.line == watch_line) begin
      watch_retire = cycle;
    end
  end

  // A fill read still behind an earlier memory operation of its line
  function automatic bit line_waiting(input int e);
    if (!line_ops.exists(m_line[e])) return 1'b0;
    foreach (line_ops[m_line[e]][i]) if (line_ops[m_line[e]][i].mshr == e) return 1'b1;
    return 1'b0;
  endfunction

  // ==========================================================================
  // Traffic helpers
  // ==========================================================================
  function automatic logic [LINE_BE_W-1:0] random_be();
    case ($urandom_range(
        0, 6
    ))
      0, 1: return '1;
      2: return LINE_BE_W'(64'hFF) << (8 * $urandom_range(0, 7));
      3: return LINE_BE_W'(1) << $urandom_range(0, LINE_BE_W - 1);
      4: return {{STRB_W{1'b0}}, {STRB_W{1'b1}}};
      5: return {$urandom, $urandom};
      default: return {{STRB_W{1'b1}}, 24'h0, 8'h81};
    endcase
  endfunction

  task automatic wait_quiet(input int limit);
    int waited;
    waited = 0;
    while (outstanding != 0 || send_queue[0].size() + send_queue[1].size() +
           send_queue[2].size() != 0 || busy_mshrs() != 0 || fixup_queue.size() != 0 ||
           fixup_mshr.valid || miss_queue.size() != 0 || darray.miss_valid ||
           vread_queue.size() != 0 || darray.vread_valid ||
           sweep_queue.size() != 0 || sweep.valid) begin
      @(posedge clk);
      waited++;
      if (waited > limit) begin
        $fatal(1, "slice core did not drain: %0d requests, %0d MSHRs", outstanding, busy_mshrs());
      end
    end
    repeat (8) @(posedge clk);
  endtask

  function automatic int busy_mshrs();
    int count;
    count = 0;
    for (int e = 0; e < MSHRS; e++) if (m_state[e] != M_FREE) count++;
    return count;
  endfunction

  task automatic send_gap(input int part, input int port, input bit write,
                          input logic [LINE_ADDR_W-1:0] line, input logic [LINE_BE_W-1:0] be,
                          input int gap);
    void'(new_request(part, port, write, line, be, 1'b0, 0));
    repeat (gap) @(posedge clk);
  endtask

  // ==========================================================================
  // Phases
  // ==========================================================================
  // Initialization: nothing issues before the sweep, which takes a cycle per set
  task automatic phase_init();
    int start;
    start = cycle;
    void'(new_request(0, 0, 1'b0, make_line(1, 3), '0, 1'b0, 0));
    void'(new_request(1, 1, 1'b1, make_line(2, 3), '1, 1'b0, 0));
    while (!init_done) @(posedge clk);
    if (cycle - start < NUM_SETS || cycle - start > NUM_SETS + 4) begin
      $error("initialization took %0d cycles for %0d sets", cycle - start, NUM_SETS);
      errors++;
    end
    wait_quiet(2000);
  endtask

  // Unloaded read hit: slice request to first beat
  task automatic phase_hit_latency();
    int id;
    void'(new_request(0, 2, 1'b1, make_line(5, 77), '1, 1'b0, 0));
    wait_quiet(2000);
    worst_crit_hit = 0;
    id = new_request(0, 2, 1'b0, make_line(5, 77), '0, 1'b0, 0);
    wait_quiet(2000);
    if (worst_crit_hit != HIT_LATENCY) begin
      $error("unloaded read hit took %0d cycles from the slice request, expected %0d",
             worst_crit_hit, HIT_LATENCY);
      errors++;
    end
  endtask

  // Two ops of one set at every distance, including the S1 read in the
  // cycle of the S5 write (distance 4)
  task automatic phase_forwarding();
    for (int distance = 1; distance <= 6; distance++) begin
      // Allocation then allocation: the second must see the first's way pending
      send_gap(0, 0, 1'b0, make_line(3, 100 + 2 * distance), '0, distance);
      send_gap(0, 1, 1'b0, make_line(3, 101 + 2 * distance), '0, 20);
      wait_quiet(4000);
      // Store hit then read hit: the read's row write keeps the dirty bit
      send_gap(0, 0, 1'b1, make_line(3, 100 + 2 * distance), random_be(), distance);
      send_gap(0, 1, 1'b0, make_line(3, 101 + 2 * distance), '0, 20);
      // Read hit then store hit then read of the same line
      send_gap(1, 2, 1'b0, make_line(3, 101 + 2 * distance), '0, distance);
      send_gap(1, 3, 1'b1, make_line(3, 101 + 2 * distance), random_be(), distance);
      send_gap(0, 0, 1'b0, make_line(3, 101 + 2 * distance), '0, 20);
      wait_quiet(4000);
    end
  endtask

  // Stash protection with reads from another partition at every distance
  task automatic phase_stash_readers();
    for (int distance = 1; distance <= 5; distance++) begin
      logic [LINE_ADDR_W-1:0] line;
      line = make_line(6, 300 + distance);
      void'(new_request(0, 0, 1'b1, line, '1, 1'b1, 3));
      wait_quiet(4000);
      for (int r = 0; r < 3; r++) send_gap(1, 1 + r % 3, 1'b0, line, '0, distance);
      wait_quiet(4000);
    end
  endtask

  // DR-01 and DR-02: stores to different bytes of one word back to back,
  // a read between them, a one-way-mask miss in the same set
  task automatic phase_partial_stores();
    logic [LINE_ADDR_W-1:0] line;
    default_partitions();
    part_cfg[5].way_mask  = 16'h0010;
    part_cfg[5].lat_class = CLASS_RT;
    for (int round = 0; round < 8; round++) begin
      line = make_line(4, 500 + round);
      void'(new_request(0, 0, 1'b0, line, '0, 1'b0, 0));
      wait_quiet(4000);
      void'(new_request(0, 0, 1'b1, line, LINE_BE_W'(1) << (8 * round), 1'b0, 0));
      void'(new_request(1, 2, 1'b0, line, '0, 1'b0, 0));
      void'(new_request(2, 1, 1'b1, line, LINE_BE_W'(2) << (8 * round), 1'b0, 0));
      void'(new_request(5, 3, 1'b0, make_line(4, 600 + round), '0, 1'b0, 0));
      void'(new_request(0, 0, 1'b1, line, LINE_BE_W'(64'hFF) << (8 * (round % 8)), 1'b0, 0));
      void'(new_request(1, 2, 1'b0, line, '0, 1'b0, 0));
      wait_quiet(4000);
    end
    default_partitions();
  endtask

  // Victim exclusion: in flight, pending and protected ways of a one-way mask
  task automatic expect_outcome(input int id, input mnd_ser_outcome_e outcome, input string why);
    if (req_outcome[id] != outcome) begin
      $error("%s: request %0d ended %s, expected %s", why, id, req_outcome[id].name(),
             outcome.name());
      errors++;
    end
  endtask

  task automatic phase_exclusion();
    logic [LINE_ADDR_W-1:0] line;
    int                     id;
    default_partitions();
    part_cfg[4].way_mask = 16'h0001;
    part_cfg[4].lat_class = CLASS_CRIT;
    // Way 0 of set 7 holds a line; stream reads of it while misses of the
    // one-way partition arrive, so way 0 is often in flight
    line = make_line(7, 700);
    void'(new_request(4, 0, 1'b0, line, '0, 1'b0, 0));
    wait_quiet(4000);
    for (int i = 0; i < 40; i++) begin
      void'(new_request(0, i % 4, 1'b1, line, random_be(), 1'b0, 0));
      if (i % 4 == 0) void'(new_request(4, 3, 1'b0, make_line(7, 710 + i), '0, 1'b0, 0));
    end
    wait_quiet(8000);
    // Pending: a slow fill holds way 0, the next one-way miss bypasses
    m_latency_extra = 200;
    id = new_request(4, 0, 1'b0, make_line(7, 800), '0, 1'b0, 0);
    repeat (20) @(posedge clk);
    expect_outcome(id, SER_MISS_ALLOC, "one-way miss");
    id = new_request(4, 1, 1'b0, make_line(7, 801), '0, 1'b0, 0);
    wait_quiet(8000);
    expect_outcome(id, SER_BYPASS, "miss while the only way is pending");
    m_latency_extra = 0;
    // Protected: a stash in the only way, then a miss of the same partition
    id = new_request(4, 0, 1'b1, make_line(7, 900), '1, 1'b1, 2);
    wait_quiet(4000);
    expect_outcome(id, SER_MISS_ALLOC, "stash allocation");
    id = new_request(4, 1, 1'b0, make_line(7, 901), '0, 1'b0, 0);
    wait_quiet(4000);
    expect_outcome(id, SER_BYPASS, "miss while the only way is protected");
    // The sweep ages it out, then the miss allocates
    for (int s = 0; s < 4; s++) begin
      sweep_queue.push_back(sweep_op(7, NUM_PARTS'(1) << 4));
    end
    wait_quiet(4000);
    id = new_request(4, 1, 1'b0, make_line(7, 902), '0, 1'b0, 0);
    wait_quiet(4000);
    expect_outcome(id, SER_MISS_ALLOC, "miss after the protection aged out");
    default_partitions();
  endtask

  // Partitioning on: victims stay in the mask and with the owner
  task automatic phase_partitions();
    default_partitions();
    part_en = 1'b1;
    for (int p = 0; p < NUM_PARTS; p++) part_cfg[p].way_mask = 16'h000F << (4 * (p % 4));
    part_cfg[6].way_mask = 16'hFFFF;
    part_cfg[7].read_alloc = 1'b0;
    part_cfg[7].write_alloc = 1'b0;
    for (int i = 0; i < 1500; i++) begin
      int part;
      part = $urandom_range(0, NUM_PARTS - 1);
      void'(new_request(
          part,
          $urandom_range(
              0, 3
          ),
          $urandom_range(
              0, 2
          ) == 0,
          make_line(
              $urandom_range(0, 1), $urandom_range(0, 40)
          ),
          random_be(),
          $urandom_range(
              0, 5
          ) == 0,
          $urandom_range(
              0, 3)
      ));
      if (send_queue[0].size() + send_queue[1].size() + send_queue[2].size() > 6) begin
        @(posedge clk);
      end
    end
    wait_quiet(20000);
    default_partitions();
  endtask

  // DR-04: every MSHR busy, misses park, critical hits keep going
  task automatic phase_mshrs_busy();
    logic [LINE_ADDR_W-1:0] hot[8];
    default_partitions();
    // Reads of one line follow each other through the in-flight table, so
    // the critical stream spreads over eight lines
    foreach (hot[i]) begin
      hot[i] = make_line(i, 5);
      void'(new_request(0, 0, 1'b1, hot[i], '1, 1'b0, 0));
    end
    wait_quiet(4000);
    memory_hold = 1'b1;
    for (int i = 0; i < 30; i++) begin
      void'(new_request(2, i % 4, i % 3 == 0, make_line(i % NUM_SETS, 1000 + i), random_be(), 1'b0,
                        0));
    end
    // Requests leave the last free MSHR to refetch fix-ups
    repeat (60) @(posedge clk);
    if (busy_mshrs() != MSHRS - 1) begin
      $error("%0d of %0d MSHRs busy under held memory, expected all but one", busy_mshrs(), MSHRS);
      errors++;
    end
    worst_crit_hit = 0;
    crit_hits_measured = 0;
    for (int i = 0; i < 60; i++) begin
      void'(new_request(0, i % 4, 1'b0, hot[i%8], '0, 1'b0, 0));
      repeat (2) @(posedge clk);
    end
    repeat (40) @(posedge clk);
    if (crit_hits_measured < 60 || worst_crit_hit > 24) begin
      $error("critical hits under busy MSHRs: %0d done, worst %0d cycles", crit_hits_measured,
             worst_crit_hit);
      errors++;
    end
    memory_hold = 1'b0;
    wait_quiet(20000);
  endtask

  // DR-13: critical load with bulk and injected traffic
  task automatic phase_aging();
    int start;
    default_partitions();
    max_bulk_wait = 0;
    start = cycle;
    while (cycle < start + 2500) begin
      if (send_queue[0].size() < 3) begin
        void'(new_request(0, $urandom_range(0, 3), 1'b0, make_line($urandom_range(0, 7), 1), '0,
                          1'b0, 0));
      end
      if (send_queue[2].size() < 2 && $urandom_range(0, 2) == 0) begin
        void'(new_request(
            2,
            $urandom_range(
                0, 3
            ),
            $urandom_range(
                0, 1
            ),
            make_line(
                $urandom_range(0, 7), $urandom_range(0, 2)
            ),
            random_be(),
            1'b0,
            0
        ));
      end
      if ($urandom_range(0, 15) == 0 && sweep_queue.size() < 2) begin
        sweep_queue.push_back(sweep_op($urandom_range(0, 7), NUM_PARTS'($urandom_range(1, 255))));
      end
      @(posedge clk);
    end
    wait_quiet(20000);
    $display("aging: bulk waited at most %0d cycles in the scheduler", max_bulk_wait);
    if (max_bulk_wait > WAIT_BOUND) begin
      $error("bulk request waited %0d cycles, bound %0d", max_bulk_wait, WAIT_BOUND);
      errors++;
    end
  endtask

  // Random streams on few sets and lines
  task automatic phase_random(input int count, input int sets, input int lines_per_set);
    default_partitions();
    for (int i = 0; i < count; i++) begin
      int part;
      bit write;
      part  = $urandom_range(0, NUM_PARTS - 1);
      write = $urandom_range(0, 2) == 0;
      void'(new_request(
          part,
          $urandom_range(
              0, 3
          ),
          write,
          make_line(
              $urandom_range(0, sets - 1), $urandom_range(0, lines_per_set - 1)
          ),
          random_be(),
          write && $urandom_range(
              0, 7
          ) == 0,
          $urandom_range(
              0, 3)
      ));
      if (send_queue[0].size() + send_queue[1].size() + send_queue[2].size() > 8) begin
        @(posedge clk);
      end
      if ($urandom_range(0, 20) == 0) m_latency_extra = $urandom_range(0, 60);
    end
    m_latency_extra = 0;
    wait_quiet(40000);
  endtask

  // ==========================================================================
  // Protocol model counterexamples
  // ==========================================================================
  function automatic int ways_holding(input logic [LINE_ADDR_W-1:0] line);
    int count;
    count = 0;
    for (int w = 0; w < NUM_WAYS; w++) begin
      if (rows[set_of(line)][w].valid && rows[set_of(line)][w].tag == tag_of(line)) count++;
    end
    return count;
  endfunction

  task automatic expect_fills(input logic [LINE_ADDR_W-1:0] line, input int count,
                              input string why);
    int seen;
    seen = fill_reads.exists(line) ? fill_reads[line] : 0;
    if (seen != count) begin
      $error("%s: %0d fill reads of line %h, expected %0d", why, seen, line, count);
      errors++;
    end
  endtask

  // C1: a read of a line one or more cycles behind a read miss of it must see
  // the MSHR and the pending way that S5 takes in that cycle
  task automatic phase_c1_second_miss();
    default_partitions();
    for (int gap = 1; gap <= 6; gap++) begin
      for (int write = 0; write < 2; write++) begin
        logic [LINE_ADDR_W-1:0] line;
        int                     first;
        int                     second;
        line  = make_line(2, 1200 + 2 * gap + write);
        first = new_request(0, 0, 1'b0, line, '0, 1'b0, 0);
        repeat (gap) @(posedge clk);
        second = new_request(1, 1, 1'(write), line, random_be(), 1'b0, 0);
        wait_quiet(4000);
        expect_outcome(first, SER_MISS_ALLOC, "C1 first read");
        if (gap == 1) expect_outcome(second, SER_MISS_MERGE, "C1 request in S4 beside the miss");
        expect_fills(line, 1, "C1");
        if (ways_holding(line) != 1) begin
          $error("C1: line %h held in %0d ways", line, ways_holding(line));
          errors++;
        end
        first = new_request(2, 2, 1'b0, line, '0, 1'b0, 0);
        wait_quiet(4000);
        expect_outcome(first, SER_HIT, "C1 read after");
      end
    end
  endtask

  // C2: every MSHR but one busy, two misses one cycle apart. The second must
  // not count the MSHR that the first takes in S5, so it parks and is woken
  // once an entry frees.
  task automatic phase_c2_last_mshr();
    default_partitions();
    for (int gap = 1; gap <= 3; gap++) begin
      int first;
      int second;
      memory_hold = 1'b1;
      for (int i = 0; i < MSHRS - 1; i++) begin
        void'(new_request(
            2, i % 4, 1'b0, make_line(i % NUM_SETS, 1300 + 10 * gap + i), '0, 1'b0, 0
        ));
        @(posedge clk);
      end
      repeat (30) @(posedge clk);
      if (busy_mshrs() != MSHRS - 1) begin
        $error("C2: %0d MSHRs busy, expected %0d", busy_mshrs(), MSHRS - 1);
        errors++;
      end
      first = new_request(0, 0, 1'b0, make_line(5, 1400 + gap), '0, 1'b0, 0);
      repeat (gap) @(posedge clk);
      second = new_request(1, 1, 1'(gap == 2), make_line(6, 1400 + gap), 64'h00FF, 1'b0, 0);
      repeat (40) @(posedge clk);
      expect_outcome(first, SER_MISS_ALLOC, "C2 miss taking the last MSHR");
      if (parks[second] == 0 || req_state[second] != ST_SENT) begin
        $error("C2: miss %0d behind the last MSHR parked %0d times, state %s", second,
               parks[second], req_state[second].name());
        errors++;
      end
      memory_hold = 1'b0;
      wait_quiet(8000);
      expect_outcome(second, SER_MISS_ALLOC, "C2 parked miss after the wake");
    end
  endtask

  // C3: a one-way miss and a hit on the line in that way, at every distance.
  // A hit ahead of the miss keeps its way out of the victim choice, so the
  // miss bypasses; a hit behind it compares again and misses on the evicted
  // line, whose dirty data must come back through the write-back.
  task automatic phase_c3_victim_hit();
    default_partitions();
    part_cfg[4].way_mask = 16'h0001;
    for (int offset = -3; offset <= 4; offset++) begin
      logic [LINE_ADDR_W-1:0] victim_line;
      logic [LINE_ADDR_W-1:0] miss_line;
      int                     miss;
      int                     hit;
      if (offset == 0) continue;
      victim_line = make_line(1, 1500 + offset + 3);
      miss_line   = make_line(1, 1600 + offset + 3);
      void'(new_request(4, 0, 1'b1, victim_line, '1, 1'b0, 0));
      wait_quiet(4000);
      if (rows[1][0].tag != tag_of(victim_line) || !rows[1][0].dirty) begin
        $error("C3: set-up left way 0 without the dirty line %h", victim_line);
        errors++;
      end
      if (offset < 0) begin
        hit = new_request(1, 1, 1'b0, victim_line, '0, 1'b0, 0);
        repeat (-offset) @(posedge clk);
        miss = new_request(4, 0, 1'b0, miss_line, '0, 1'b0, 0);
      end else begin
        miss = new_request(4, 0, 1'b0, miss_line, '0, 1'b0, 0);
        repeat (offset) @(posedge clk);
        hit = new_request(1, 1, 1'b0, victim_line, '0, 1'b0, 0);
      end
      wait_quiet(4000);
      if (offset < 0) begin
        expect_outcome(hit, SER_HIT, "C3 read ahead of the miss");
        expect_outcome(miss, SER_BYPASS, "C3 miss behind a hit on the only way");
      end else begin
        expect_outcome(miss, SER_MISS_ALLOC, "C3 miss ahead of the read");
        expect_outcome(hit, SER_MISS_ALLOC, "C3 read of the evicted line");
      end
      void'(new_request(1, 2, 1'b0, victim_line, '0, 1'b0, 0));
      void'(new_request(1, 3, 1'b0, miss_line, '0, 1'b0, 0));
      wait_quiet(4000);
    end
    default_partitions();
  endtask

  // C5: a write to a line whose fill is being written, swept over the
  // cycles around the fill and its fix-up. Each write must be acknowledged
  // and read back; the sweep must both park a write behind the closed MSHR
  // and put one in S4 in the cycle in which the fix-up retires the MSHR.
  task automatic phase_c5_park_wake();
    int parked_runs;
    int retire_meetings;
    default_partitions();
    parked_runs     = 0;
    retire_meetings = 0;
    for (int offset = 0; offset <= 14; offset++) begin
      logic [LINE_ADDR_W-1:0] line;
      int                     write;
      bit                     filling;
      line         = make_line(3, 1700 + offset);
      watch_line   = line;
      watch_retire = -1;
      watch_s4.delete();
      void'(new_request(0, 0, 1'b0, line, '0, 1'b0, 0));
      filling = 1'b0;
      while (!filling) begin
        @(posedge clk);
        for (int e = 0; e < MSHRS; e++) begin
          if (m_state[e] == M_ACTIVE && m_line[e] == line && m_fill_issued[e]) filling = 1'b1;
        end
      end
      repeat (offset) @(posedge clk);
      write    = new_request(3, 0, 1'b1, line, (offset % 2 == 0) ? '1 : random_be(), 1'b0, 0);
      watch_id = write;
      wait_quiet(4000);
      if (parks[write] != 0) parked_runs++;
      foreach (watch_s4[i]) if (watch_s4[i] == watch_retire) retire_meetings++;
      void'(new_request(1, 1, 1'b0, line, '0, 1'b0, 0));
      wait_quiet(4000);
    end
    watch_id = -1;
    $display("C5: %0d writes parked behind the closed MSHR, %0d met the retire in S4", parked_runs,
             retire_meetings);
    if (parked_runs == 0 || retire_meetings == 0) begin
      $error("C5 sweep missed its cases: %0d parked, %0d met the retire", parked_runs,
             retire_meetings);
      errors++;
    end
  endtask

  // ==========================================================================
  // Stash protection in S4
  // ==========================================================================
  function automatic void expect_protection(input logic [LINE_ADDR_W-1:0] line, input bit prot,
                                            input int readers, input string why);
    int way;
    way = hit_way(line);
    if (way < 0 || rows[set_of(line)][way].prot != prot ||
        rows[set_of(line)][way].readers != readers) begin
      $error("%s: line %h way %0d prot %0d readers %0d, expected %0d %0d", why, line, way,
             (way < 0) ? 0 : rows[set_of(line)][way].prot,
             (way < 0) ? 0 : rows[set_of(line)][way].readers, prot, readers);
      errors++;
    end
  endfunction

  function automatic logic [LINE_BE_W-1:0] partial_be();
    return LINE_BE_W'(64'h0000_00FF_0000_FF00);
  endfunction

  // Partition 0 stashes, partition 1 reads. The row model follows every case
  // and is compared at each S5 write; the checks below make sure each case
  // really took place.
  task automatic phase_stash_protection();
    int                     mark;
    logic [LINE_ADDR_W-1:0] line;
    default_partitions();
    part_cfg[0].max_age = 4'd15;
    part_cfg[1].max_age = 4'd15;

    // Cap of 2: the third stash of the set is unprotected and overflows
    part_cfg[0].prot_cap = 4'd2;
    mark = overflows;
    for (int i = 0; i < 3; i++) void'(new_request(0, 0, 1'b1, make_line(2, 600 + i), '1, 1'b1, 2));
    wait_quiet(4000);
    expect_protection(make_line(2, 602), 1'b0, 0, "stash past a cap of 2");
    if (overflows != mark + 1) begin
      $error("cap of 2: %0d overflows, expected 1", overflows - mark);
      errors++;
    end

    // An owner stash hit re-protects a line that holds its place under the
    // cap, and a count of 0 leaves it unprotected
    void'(new_request(0, 1, 1'b1, make_line(2, 601), '1, 1'b1, 3));
    wait_quiet(4000);
    expect_protection(make_line(2, 601), 1'b1, 3, "owner stash hit at the cap");
    void'(new_request(0, 1, 1'b1, make_line(2, 601), '1, 1'b1, 0));
    wait_quiet(4000);
    expect_protection(make_line(2, 601), 1'b0, 0, "owner stash hit with no readers");
    // A stash of another partition on a protected line is a plain write hit
    void'(new_request(1, 2, 1'b1, make_line(2, 600), '1, 1'b1, 1));
    wait_quiet(4000);
    expect_protection(make_line(2, 600), 1'b1, 2, "stash hit by another partition");

    // Values of PROT_CAP above 8 act as 8
    part_cfg[0].prot_cap = 4'd12;
    mark = overflows;
    for (int i = 0; i < 9; i++) void'(new_request(0, i % 4, 1'b1, make_line(3, 620 + i), '1, 1'b1, 1));
    wait_quiet(8000);
    if (overflows != mark + 1) begin
      $error("cap of 12: %0d overflows after 9 stashes, expected 1", overflows - mark);
      errors++;
    end

    // MAX_AGE 0 leaves stashes unprotected, without an overflow
    part_cfg[0].max_age = 4'd0;
    mark = overflows;
    void'(new_request(0, 0, 1'b1, make_line(4, 640), '1, 1'b1, 3));
    wait_quiet(4000);
    expect_protection(make_line(4, 640), 1'b0, 0, "stash with MAX_AGE 0");
    if (overflows != mark) begin
      $error("stash with MAX_AGE 0 counted as an overflow");
      errors++;
    end
    part_cfg[0].max_age = 4'd15;
    part_cfg[0].prot_cap = 4'd8;

    // Reads of another partition merged into a partial stash's fill count
    // when the fill completes
    mark = merged_unprotects;
    memory_hold = 1'b1;
    line = make_line(5, 660);
    void'(new_request(0, 0, 1'b1, line, partial_be(), 1'b1, 2));
    repeat (30) @(posedge clk);
    void'(new_request(1, 1, 1'b0, line, '0, 1'b0, 0));
    void'(new_request(0, 2, 1'b0, line, '0, 1'b0, 0));
    void'(new_request(1, 3, 1'b0, line, '0, 1'b0, 0));
    repeat (60) @(posedge clk);
    memory_hold = 1'b0;
    wait_quiet(4000);
    expect_protection(line, 1'b0, 0, "two foreign reads merged into a 2-reader stash fill");
    if (merged_unprotects != mark + 1) begin
      $error("merged reads did not end the protection at fill done");
      errors++;
    end

    // One merged read of a 3-reader stash leaves 2
    memory_hold = 1'b1;
    line = make_line(5, 661);
    void'(new_request(0, 0, 1'b1, line, partial_be(), 1'b1, 3));
    repeat (30) @(posedge clk);
    void'(new_request(1, 1, 1'b0, line, '0, 1'b0, 0));
    repeat (60) @(posedge clk);
    memory_hold = 1'b0;
    wait_quiet(4000);
    expect_protection(line, 1'b1, 2, "one foreign read merged into a 3-reader stash fill");

    // A stash merged into another partition's fill leaves the line
    // unprotected, and one merged into its own partition's fill protects it,
    // counting the foreign reads merged after it
    memory_hold = 1'b1;
    void'(new_request(1, 1, 1'b0, make_line(6, 680), '0, 1'b0, 0));
    void'(new_request(0, 0, 1'b0, make_line(6, 681), '0, 1'b0, 0));
    repeat (30) @(posedge clk);
    void'(new_request(1, 3, 1'b0, make_line(6, 681), '0, 1'b0, 0));
    repeat (30) @(posedge clk);
    void'(new_request(0, 2, 1'b1, make_line(6, 680), partial_be(), 1'b1, 3));
    void'(new_request(0, 0, 1'b1, make_line(6, 681), partial_be(), 1'b1, 3));
    repeat (30) @(posedge clk);
    void'(new_request(1, 1, 1'b0, make_line(6, 681), '0, 1'b0, 0));
    repeat (60) @(posedge clk);
    memory_hold = 1'b0;
    wait_quiet(4000);
    expect_protection(make_line(6, 680), 1'b0, 0, "stash merged into another partition's fill");
    expect_protection(make_line(6, 681), 1'b1, 2, "stash merged into its own partition's fill");
    default_partitions();
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    errors = 0;
    next_id = 0;
    outstanding = 0;
    serialized = 0;
    reads_checked = 0;
    rows_checked = 0;
    mshr_allocs = 0;
    merges = 0;
    bypasses = 0;
    nofill_allocs = 0;
    nofill_replaces = 0;
    m_latency_extra = 0;
    memory_hold = 1'b0;
    router_hold = 1'b0;
    beat_expect_one = 0;
    max_rd_count = 0;
    worst_crit_hit = 0;
    crit_hits_measured = 0;
    max_bulk_wait = 0;
    watch_id = -1;
    watch_line = '0;
    watch_retire = -1;
    overflows = 0;
    merged_unprotects = 0;
    aged_out = 0;
    foreach (outcome_count[i]) outcome_count[i] = 0;
    foreach (tag_owner[p, t]) tag_owner[p][t] = -1;
    foreach (m_state[e]) m_state[e] = M_FREE;
    foreach (inflight_from[e]) begin
      inflight_from[e] = -1;
      inflight_to[e]   = -1;
    end
    foreach (rows[s, w]) rows[s][w] = '{default: 0};
    foreach (rd_count[p]) begin
      rd_count[p] = 0;
      wr_count[p] = 0;
    end
    default_partitions();
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;

    phase_init();
    phase_hit_latency();
    phase_forwarding();
    phase_stash_readers();
    phase_stash_protection();
    phase_partial_stores();
    phase_exclusion();
    phase_mshrs_busy();
    phase_c1_second_miss();
    phase_c2_last_mshr();
    phase_c3_victim_hit();
    phase_c5_park_wake();
    phase_aging();
    phase_partitions();
    phase_random(3000, 2, 24);
    phase_random(3000, 8, 40);

    $display(
        "lookup: %0d serialized, %0d reads checked, %0d rows checked, %0d MSHRs, %0d merges, %0d bypasses",
        serialized, reads_checked, rows_checked, mshr_allocs, merges, bypasses);
    $display("outcomes: hit %0d alloc %0d merge %0d bypass %0d", outcome_count[SER_HIT],
             outcome_count[SER_MISS_ALLOC], outcome_count[SER_MISS_MERGE],
             outcome_count[SER_BYPASS]);
    $display("protection: %0d cap overflows, %0d ended by merged reads, %0d aged out", overflows,
             merged_unprotects, aged_out);
    $display("no-fill allocations: %0d, %0d over a dirty victim", nofill_allocs, nofill_replaces);
    if (reads_checked < 3000 || merges < 50 || outcome_count[SER_BYPASS] < 20 ||
        outcome_count[SER_HIT] < 1000 || nofill_allocs < 20 || nofill_replaces < 10) begin
      $error("traffic too thin to mean anything");
      errors++;
    end
    for (int p = 0; p < MAX_PORTS; p++) begin
      if (rd_count[p] != 0 || wr_count[p] != 0) begin
        $error("port %0d ended with response space %0d/%0d held", p, rd_count[p], wr_count[p]);
        errors++;
      end
    end
    if (errors != 0) $fatal(1, "lookup test failed with %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule

// ============================================================================
// tb_mnd_slice_sched.sv : slice scheduler testbench
// ============================================================================

module tb_mnd_slice_sched;
  import mnd_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================
  localparam int unsigned HOLD_PER_CLASS = 8;
  localparam int unsigned AGE_THRESHOLD = 36;
  localparam int unsigned WAIT_BOUND = 64;
  localparam int unsigned INJECTORS = 5;
  localparam int unsigned MAX_IDS = 24000;
  localparam int unsigned INJECT_ID_BASE = 12000;
  localparam int unsigned PF_ID_BASE = 20000;
  localparam int unsigned RD_CAP = 8;
  localparam int unsigned WR_CAP = 4;
  localparam int unsigned MSHRS = 4;
  localparam int unsigned WATCHDOG_CYCLES = 60000;

  // Level of a waiting request, lower wins
  localparam int LEVEL_AGED = 0;
  localparam int LEVEL_FIXUP = 1;
  localparam int LEVEL_REPLAY = 2;
  localparam int LEVEL_WOKEN = 3;
  localparam int LEVEL_CLASS = 4;
  localparam int LEVEL_INJECT = 7;

  // Critical, then real-time and bulk
  function automatic int class_level(input int class_index);
    return LEVEL_CLASS + class_index;
  endfunction
  localparam int LEVEL_NONE = 99;

  // Model states
  typedef enum int {
    R_NONE,
    R_QUEUED,
    R_PIPE,
    R_REPLAY,
    R_REPLAY_PIPE,
    R_PARKED,
    R_WOKEN,
    R_WOKEN_PIPE,
    R_DONE
  } rstate_e;

  // What the pipeline stand-in does with a request in S4
  typedef enum int {
    PLAN_HIT,
    PLAN_REPLAY,
    PLAN_MISS
  } plan_e;

  logic        clk;
  logic        rst_n;
  int          cycle;
  int unsigned errors;

  mnd_slice_req_if slice_req ();
  mnd_inject_if inject[INJECTORS] ();
  mnd_rsp_credit_if rsp_credit ();
  mnd_sched_pipe_if sched_pipe ();

  logic        [1:0] pf_gen_held;
  mnd_pf_evt_t       pf_timeout;

  mnd_slice_sched #(
      .NUM_PORTS     (MAX_PORTS),
      .HOLD_PER_CLASS(HOLD_PER_CLASS),
      .AGE_THRESHOLD (AGE_THRESHOLD)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .slice_req   (slice_req.slice),
      .fixup_mshr  (inject[0].sched),
      .fixup_darray(inject[1].sched),
      .scrub       (inject[2].sched),
      .maint       (inject[3].sched),
      .sweep       (inject[4].sched),
      .rsp_credit  (rsp_credit.sched),
      .pipe        (sched_pipe.sched),
      .pf_gen_held (pf_gen_held),
      .pf_timeout  (pf_timeout)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: scheduler test still running after %0d cycles", WATCHDOG_CYCLES);
  end

  // ==========================================================================
  // Request model
  // ==========================================================================
  rstate_e                   state             [MAX_IDS];
  int                        req_class         [MAX_IDS];
  int                        req_port          [MAX_IDS];
  bit                        req_write         [MAX_IDS];
  logic    [LINE_ADDR_W-1:0] req_line          [MAX_IDS];
  int                        order             [MAX_IDS];
  int                        arrive_cycle      [MAX_IDS];
  int                        first_issue       [MAX_IDS];
  plan_e                     plan              [MAX_IDS];
  int                        replays_left      [MAX_IDS];
  bit                        mshr_wait         [MAX_IDS];
  bit                        holds_mshr        [MAX_IDS];
  int                        since             [MAX_IDS];
  int                        since_level       [MAX_IDS];
  int                        elig_since        [MAX_IDS];
  int                        slot_owner        [     64];
  int                        active            [      $];

  int                        next_request;
  int                        next_inject;
  int                        next_order;
  int                        max_wait          [      4];
  int                        issued_count;
  int                        marker_checks;
  int                        replay_marks_seen;
  int                        park_marks_seen;
  int                        waiter_seen;
  int                        mshr_grant_order  [      $];

  function automatic bit is_inject(input int id);
    return id >= INJECT_ID_BASE && id < PF_ID_BASE;
  endfunction

  function automatic bit is_prefetch(input int id);
    return id >= PF_ID_BASE;
  endfunction

  // ==========================================================================
  // Prefetch model
  // ==========================================================================
  // A prefetch that arrives in cycle a waits in the FIFO from cycle a + 1. It
  // is offered to S1 for PF_FIFO_TIMEOUT cycles, up to cycle a + 64, and
  // dropped at the end of that cycle if it has not issued by then. Its drop
  // event and its credit come from registers in the next cycle.
  int                     next_prefetch;
  int                     pf_port             [  MAX_IDS];
  logic [LINE_ADDR_W-1:0] pf_line             [  MAX_IDS];
  bit                     pf_gen              [  MAX_IDS];
  logic [     PART_W-1:0] pf_part             [  MAX_IDS];
  int                     pf_arrive           [  MAX_IDS];
  int                     pf_issue_cycle      [  MAX_IDS];
  bit                     pf_dropped          [  MAX_IDS];
  int                     pf_send_queue       [        $];
  int                     pf_fifo             [        $];
  int                     pf_credits          [MAX_PORTS];
  bit                     pf_first;
  int                     pf_sending_id;
  int                     pf_sent;
  int                     pf_issued;
  int                     pf_drops;
  int                     pf_marker_checks;
  int                     pf_replay_marks;
  int                     pf_park_marks;
  int                     pf_waiter_marks;
  bit                     expect_timeout;
  logic [     PART_W-1:0] expect_timeout_part;
  logic [  MAX_PORTS-1:0] expect_pf_credit;

  function automatic int new_prefetch(input int port, input logic [LINE_ADDR_W-1:0] line);
    int id;
    id                 = PF_ID_BASE + next_prefetch++;
    pf_port[id]        = port;
    pf_line[id]        = line;
    pf_gen[id]         = $urandom_range(0, 1);
    pf_part[id]        = PART_W'($urandom_range(0, NUM_PARTS - 1));
    pf_arrive[id]      = -1;
    pf_issue_cycle[id] = -1;
    pf_dropped[id]     = 1'b0;
    pf_send_queue.push_back(id);
    return id;
  endfunction

  // Oldest prefetch waiting at the router whose port holds its credit
  function automatic int prefetch_to_send();
    foreach (pf_send_queue[i]) begin
      int id;
      bit older_same_port;
      id = pf_send_queue[i];
      older_same_port = 1'b0;
      for (int j = 0; j < i; j++) begin
        if (pf_port[pf_send_queue[j]] == pf_port[id]) older_same_port = 1'b1;
      end
      if (!older_same_port && pf_credits[pf_port[id]] > 0) return i;
    end
    return -1;
  endfunction

  // ==========================================================================
  // Router stand-in: four credits per class
  // ==========================================================================
  int credits[NUM_CLASSES];
  int send_queue[NUM_CLASSES][$];

  initial begin
    slice_req.valid    = 1'b0;
    slice_req.req      = '0;
    slice_req.wdata    = '0;
    slice_req.prefetch = 1'b0;
  end

  // Create a request and queue it for the router
  function automatic int new_request(input int class_index, input int port, input bit write,
                                     input logic [LINE_ADDR_W-1:0] line, input plan_e how,
                                     input int replays);
    int id;
    id               = next_request++;
    state[id]        = R_NONE;
    req_class[id]    = class_index;
    req_port[id]     = port;
    req_write[id]    = write;
    req_line[id]     = line;
    plan[id]         = how;
    replays_left[id] = replays;
    first_issue[id]  = -1;
    mshr_wait[id]    = 1'b0;
    holds_mshr[id]   = 1'b0;
    since[id]        = -1;
    since_level[id]  = LEVEL_NONE;
    elig_since[id]   = -1;
    send_queue[class_index].push_back(id);
    return id;
  endfunction

  // One request per cycle, only with a credit. The class is drawn with
  // weights so that lower classes still reach the slice under critical load.
  int class_weight[NUM_CLASSES] = '{6, 2, 2};

  function automatic int draw_class();
    int total;
    int pick;
    total = 0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (send_queue[c].size() != 0 && credits[c] > 0) total += class_weight[c];
    end
    if (total == 0) return -1;
    pick = $urandom_range(0, total - 1);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (send_queue[c].size() != 0 && credits[c] > 0) begin
        if (pick < class_weight[c]) return c;
        pick -= class_weight[c];
      end
    end
    return -1;
  endfunction

  always @(negedge clk) begin
    slice_req.valid    <= 1'b0;
    slice_req.prefetch <= 1'b0;
    if (rst_n) begin
      int c;
      int pf_index;
      c        = draw_class();
      pf_index = prefetch_to_send();
      if (pf_index >= 0 && (c < 0 || pf_first || $urandom_range(0, 3) == 0)) begin
        int       id;
        mnd_req_t req;
        id = pf_send_queue[pf_index];
        pf_send_queue.delete(pf_index);
        pf_credits[pf_port[id]]--;
        pf_sending_id            = id;
        req                      = '0;
        req.line                 = pf_line[id];
        req.beats                = 2'b11;
        req.port                 = PORT_W'(pf_port[id]);
        req.stamp.part           = pf_part[id];
        req.stamp.gen            = pf_gen[id];
        req.stamp.cfg.read_alloc = 1'b1;
        req.stamp.cfg.way_mask   = '1;
        // The class field is left at critical, which a prefetch must ignore
        req.stamp.cfg.lat_class  = CLASS_CRIT;
        slice_req.req      <= req;
        slice_req.wdata    <= '0;
        slice_req.prefetch <= 1'b1;
        slice_req.valid    <= 1'b1;
        pf_sent++;
      end else if (c >= 0) begin
        begin
          int       id;
          mnd_req_t req;
          id                      = send_queue[c].pop_front();
          credits[c]              = credits[c] - 1;
          req                     = '0;
          req.line                = req_line[id];
          req.write               = req_write[id];
          req.beats               = 2'b11;
          req.full                = req_write[id];
          req.port                = PORT_W'(req_port[id]);
          req.tag                 = ROB_W'(id);
          req.axi_id              = S_ID_W'(id >> ROB_W);
          req.stamp.cfg.lat_class = mnd_class_e'(c);
          req.stamp.cfg.way_mask  = '1;
          slice_req.req   <= req;
          slice_req.wdata <= '{data: LINE_W'(id), be: '1};
          slice_req.valid <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_CLASSES; c++) credits[c] = SLICE_QUEUE_DEPTH;
      for (int p = 0; p < MAX_PORTS; p++) pf_credits[p] = 1;
    end else begin
      for (int p = 0; p < MAX_PORTS; p++) begin
        if (slice_req.pf_credit[p]) begin
          pf_credits[p]++;
          if (pf_credits[p] > 1) begin
            $error("port %0d prefetch credit returned twice", p);
            errors++;
          end
        end
      end
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (slice_req.credit[c]) begin
          credits[c] = credits[c] + 1;
          if (credits[c] > SLICE_QUEUE_DEPTH) begin
            $error("class %0d credit returned beyond the queue depth", c);
            errors++;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Injector stand-ins
  // ==========================================================================
  int                     inject_queue[INJECTORS] [$];
  int                     valid_cycle [  MAX_IDS];
  logic [  INJECTORS-1:0] inj_valid;
  logic [  INJECTORS-1:0] inj_ready;
  logic [LINE_ADDR_W-1:0] inj_line    [INJECTORS];

  bit                     inject_fixup[int];
  int                     inject_port [int];

  function automatic int new_inject(input int port, input logic [LINE_ADDR_W-1:0] line);
    int id;
    id               = INJECT_ID_BASE + next_inject++;
    state[id]        = R_NONE;
    req_class[id]    = 3;
    req_port[id]     = 0;
    req_write[id]    = 1'b0;
    req_line[id]     = line;
    plan[id]         = PLAN_HIT;
    first_issue[id]  = -1;
    mshr_wait[id]    = 1'b0;
    holds_mshr[id]   = 1'b0;
    since[id]        = -1;
    since_level[id]  = LEVEL_NONE;
    elig_since[id]   = -1;
    // The two fix-up ports go ahead of requests
    inject_fixup[id] = (port <= 1);
    inject_port[id]  = port;
    inject_queue[port].push_back(id);
    return id;
  endfunction

  for (genvar k = 0; k < INJECTORS; k++) begin : g_injector
    initial begin
      inject[k].valid = 1'b0;
      inject[k].op    = '0;
    end

    assign inj_valid[k] = inject[k].valid;
    assign inj_ready[k] = inject[k].ready;
    assign inj_line[k]  = inject[k].op.line;

    always @(negedge clk) begin
      if (rst_n && !inject[k].valid && inject_queue[k].size() != 0) begin
        int          id;
        mnd_inject_t op;
        id      = inject_queue[k].pop_front();
        op      = '0;
        op.op   = (k == 4) ? OP_SWEEP : (k == 3) ? OP_MAINT : (k == 2) ? OP_SCRUB : OP_FIXUP;
        op.line = LINE_ADDR_W'(id);
        op.mshr = MSHR_W'(k);
        inject[k].op    <= op;
        inject[k].valid <= 1'b1;
        valid_cycle[id] = cycle;
      end
    end

    always @(posedge clk) begin
      if (rst_n && inject[k].valid && inject[k].ready) begin
        #1 inject[k].valid = 1'b0;
      end
    end
  end

  // ==========================================================================
  // Response-space stand-in
  // ==========================================================================
  int rd_count[MAX_PORTS];
  int wr_count[MAX_PORTS];
  bit port_closed[MAX_PORTS];
  int drain_queue[$];
  int drain_at[$];

  always @(negedge clk) begin
    for (int p = 0; p < MAX_PORTS; p++) begin
      rsp_credit.rd_space[p] <= !port_closed[p] && rd_count[p] < RD_CAP;
      rsp_credit.wr_space[p] <= !port_closed[p] && wr_count[p] < WR_CAP;
    end
  end

  // ==========================================================================
  // Pipeline stand-in
  // ==========================================================================
  // S2 to S5 registers of the ops issued by the scheduler. The probe leaves
  // in S3, the outcome is taken in S4 and reaches the scheduler from S5, as
  // in the lookup pipeline.
  int  stage_id   [2:5];
  int  stage_slot [2:5];
  bit  stage_valid[2:5];
  bit  decided_replay;
  bit  decided_park;
  bit  decided_park_mshr;
  bit  s5_replay;
  bit  s5_park;
  bit  s5_park_mshr;
  bit  mshr_free_now;
  int  mshr_used;
  int  mshr_release[$];
  bit  wake_now_q;
  bit  wake_now_q2;
  bit  internal_wake_q;
  bit  hold_mshrs;
  int  give_pending[$];
  int  c5_id;
  int  c5_delay;
  int  c5_countdown;
  int  c5_parks;

  initial begin
    sched_pipe.probe_valid      = 1'b0;
    sched_pipe.probe_slot       = '0;
    sched_pipe.probe_line       = '0;
    sched_pipe.probe_write      = 1'b0;
    sched_pipe.probe_prefetch   = 1'b0;
    sched_pipe.decide_valid     = 1'b0;
    sched_pipe.decide_slot      = '0;
    sched_pipe.decide_replay    = 1'b0;
    sched_pipe.decide_park      = 1'b0;
    sched_pipe.decide_park_mshr = 1'b0;
    sched_pipe.wake             = 1'b0;
    sched_pipe.init_done        = 1'b0;
  end

  // The op in S5 counts with the decision it carries, which the scheduler
  // has not applied yet
  function automatic rstate_e state_seen(input int id);
    if (stage_valid[5] && stage_id[5] == id) begin
      if (s5_replay) return R_REPLAY;
      if (s5_park) return R_PARKED;
      return R_DONE;
    end
    return state[id];
  endfunction

  function automatic bit wait_seen(input int id);
    if (stage_valid[5] && stage_id[5] == id) return s5_park & s5_park_mshr;
    return mshr_wait[id];
  endfunction

  // Older requests of one line in the given states, from the model. MSHR
  // waiters count maintenance visits too.
  function automatic bit older_in(input int id, input bit same_line, input rstate_e a,
                                  input rstate_e b, input rstate_e c, input bit waiters_only);
    foreach (active[i]) begin
      int      other;
      rstate_e seen;
      other = active[i];
      seen  = state_seen(other);
      if (other != id && (!is_inject(
              other
          ) || waiters_only) && order[other] < order[id] &&
              (!same_line || req_line[other] == req_line[id]) &&
              (seen == a || seen == b || seen == c) && (!waiters_only || wait_seen(
              other
          ))) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Requests of a line in the given states, of any age, for a prefetch. MSHR
  // waiters count maintenance visits too.
  function automatic bit any_in(input logic [LINE_ADDR_W-1:0] line, input bit same_line,
                                input rstate_e a, input rstate_e b, input rstate_e c,
                                input bit waiters_only);
    foreach (active[i]) begin
      int      other;
      rstate_e seen;
      other = active[i];
      seen  = state_seen(other);
      if ((!is_inject(
              other
          ) || waiters_only) && (!same_line || req_line[other] == line) &&
              (seen == a || seen == b || seen == c) && (!waiters_only || wait_seen(
              other
          ))) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // MSHRs free for S4, less the one the op in S5 takes
  function automatic bit mshr_free_for_s4();
    int taken;
    taken = mshr_used;
    if (stage_valid[5] && !s5_replay && !s5_park && plan[stage_id[5]] == PLAN_MISS) taken++;
    return taken < MSHRS;
  endfunction

  function automatic bit is_visit(input int id);
    return is_inject(id) && inject_port[id] == 3;
  endfunction

  // Probe in S3, outcome in S4, applied from S5
  always @(negedge clk) begin
    sched_pipe.probe_valid <= stage_valid[3] && (!is_inject(stage_id[3]) || is_visit(stage_id[3]));
    sched_pipe.probe_slot <= 6'(stage_slot[3]);
    sched_pipe.probe_line <= !stage_valid[3] ? '0 : is_prefetch(
        stage_id[3]
    ) ? pf_line[stage_id[3]] : req_line[stage_id[3]];
    sched_pipe.probe_write <= stage_valid[3] && !is_prefetch(
        stage_id[3]
    ) ? req_write[stage_id[3]] : 1'b0;
    sched_pipe.probe_prefetch <= stage_valid[3] && is_prefetch(stage_id[3]);
    sched_pipe.wake <= 1'b0;

    // A prefetch holds no slot: its markers come from every slot of its line,
    // whatever the age, and S4 decides nothing for the scheduler
    if (rst_n && stage_valid[4] && is_prefetch(stage_id[4])) begin
      int id;
      bit expect_replay_marker;
      bit expect_park_marker;
      bit expect_waiter;
      id = stage_id[4];
      expect_replay_marker =
          any_in(pf_line[id], 1'b1, R_REPLAY, R_REPLAY_PIPE, R_REPLAY_PIPE, 1'b0);
      expect_park_marker = any_in(pf_line[id], 1'b1, R_PARKED, R_WOKEN, R_WOKEN_PIPE, 1'b0);
      expect_waiter = any_in(pf_line[id], 1'b0, R_PARKED, R_WOKEN, R_WOKEN_PIPE, 1'b1);
      pf_marker_checks++;
      if (sched_pipe.replay_marker !== expect_replay_marker ||
          sched_pipe.park_marker !== expect_park_marker ||
          sched_pipe.mshr_waiter !== expect_waiter) begin
        $error("prefetch %0d in S4: markers replay %0d park %0d waiter %0d, expected %0d %0d %0d",
               id, sched_pipe.replay_marker, sched_pipe.park_marker, sched_pipe.mshr_waiter,
               expect_replay_marker, expect_park_marker, expect_waiter);
        errors++;
      end
      if (expect_replay_marker) pf_replay_marks++;
      if (expect_park_marker) pf_park_marks++;
      if (expect_waiter) pf_waiter_marks++;
      decided_replay    = 1'b0;
      decided_park      = 1'b0;
      decided_park_mshr = 1'b0;
    end else if (rst_n && stage_valid[4]) begin
      int id;
      bit replay;
      bit park;
      bit park_mshr;
      bit expect_replay_marker;
      bit expect_park_marker;
      bit expect_waiter;
      id        = stage_id[4];
      replay    = 1'b0;
      park      = 1'b0;
      park_mshr = 1'b0;

      if (!is_inject(id)) begin
        expect_replay_marker = older_in(id, 1'b1, R_REPLAY, R_REPLAY_PIPE, R_REPLAY_PIPE, 1'b0);
        expect_park_marker   = older_in(id, 1'b1, R_PARKED, R_WOKEN, R_WOKEN_PIPE, 1'b0);
        expect_waiter        = older_in(id, 1'b0, R_PARKED, R_WOKEN, R_WOKEN_PIPE, 1'b1);
        marker_checks++;
        if (sched_pipe.replay_marker !== expect_replay_marker ||
            sched_pipe.park_marker !== expect_park_marker ||
            sched_pipe.mshr_waiter !== expect_waiter) begin
          $error("request %0d in S4: markers replay %0d park %0d waiter %0d, expected %0d %0d %0d",
                 id, sched_pipe.replay_marker, sched_pipe.park_marker, sched_pipe.mshr_waiter,
                 expect_replay_marker, expect_park_marker, expect_waiter);
          errors++;
        end
        if (expect_replay_marker) replay_marks_seen++;
        if (expect_park_marker) park_marks_seen++;
        if (expect_waiter) waiter_seen++;

        // The decision S4 would take with these answers
        if (sched_pipe.replay_marker) begin
          replay = 1'b1;
        end else if (sched_pipe.park_marker) begin
          park = 1'b1;
        end else if (plan[id] == PLAN_REPLAY && replays_left[id] > 0) begin
          replay = 1'b1;
          replays_left[id]--;
        end else if (plan[id] == PLAN_MISS && (!mshr_free_for_s4() || sched_pipe.mshr_waiter)) begin
          park      = 1'b1;
          park_mshr = 1'b1;
        end
      end else if (is_visit(id)) begin
        // A visit with a dirty line to write back is an MSHR waiter too
        expect_waiter = older_in(id, 1'b0, R_PARKED, R_WOKEN, R_WOKEN_PIPE, 1'b1);
        marker_checks++;
        if (sched_pipe.mshr_waiter !== expect_waiter) begin
          $error("visit %0d in S4: waiter %0d, expected %0d", id, sched_pipe.mshr_waiter,
                 expect_waiter);
          errors++;
        end
        if (expect_waiter) waiter_seen++;
        if (plan[id] == PLAN_MISS && (!mshr_free_for_s4() || sched_pipe.mshr_waiter)) begin
          park      = 1'b1;
          park_mshr = 1'b1;
        end
      end

      if (id == c5_id && park) begin
        c5_parks++;
        c5_countdown = c5_delay;
      end

      decided_replay    = replay;
      decided_park      = park;
      decided_park_mshr = park_mshr;
    end

    // One MSHR frees at a set distance after the park of the watched miss,
    // with the wake in the park cycle itself at distance zero
    if (rst_n && c5_countdown == 0) begin
      c5_countdown = -1;
      void'(mshr_release.pop_front());
      mshr_used--;
      sched_pipe.wake <= 1'b1;
    end else if (c5_countdown > 0) begin
      c5_countdown--;
    end

    // MSHR release with a wake, unless the MSHRs are held busy
    if (rst_n && !hold_mshrs && mshr_release.size() != 0 && mshr_release[0] <= cycle) begin
      void'(mshr_release.pop_front());
      mshr_used--;
      sched_pipe.wake <= 1'b1;
    end
  end

  assign mshr_free_now = (mshr_used < MSHRS);

  // ==========================================================================
  // Levels and priority
  // ==========================================================================
  function automatic int class_held(input int class_index);
    int held;
    held = 0;
    foreach (active[i]) begin
      int id;
      id = active[i];
      if (!is_inject(id) && req_class[id] == class_index && state[id] != R_QUEUED) held++;
    end
    return held;
  endfunction

  // Level at which the request could issue in this cycle, or none
  function automatic int level_now(input int id, input int held[NUM_CLASSES]);
    bit space;
    if (!sched_pipe.init_done) return LEVEL_NONE;
    if (is_inject(id)) begin
      space = 1'b1;
    end else begin
      space = req_write[id] ? rsp_credit.wr_space[req_port[id]] : rsp_credit.rd_space[req_port[id]];
    end
    if (!space) return LEVEL_NONE;
    case (state[id])
      R_REPLAY: return LEVEL_REPLAY;
      R_WOKEN:  return LEVEL_WOKEN;
      R_QUEUED: begin
        if (!is_inject(id) && held[req_class[id]] >= HOLD_PER_CLASS) return LEVEL_NONE;
        // An injected operation ages from the cycle it was offered
        if (cycle - (is_inject(id) ? valid_cycle[id] : arrive_cycle[id]) >= AGE_THRESHOLD + 1) begin
          return LEVEL_AGED;
        end
        if (is_inject(id)) return inject_fixup[id] ? LEVEL_FIXUP : LEVEL_INJECT;
        return class_level(req_class[id]);
      end
      default:  return LEVEL_NONE;
    endcase
  endfunction

  // ==========================================================================
  // Observation at each clock edge
  // ==========================================================================
  always @(posedge clk) begin
    if (rst_n) begin
      int held[NUM_CLASSES];
      int levels[$];
      int issued_id;
      bit wake_now;

      for (int c = 0; c < NUM_CLASSES; c++) held[c] = class_held(c);

      // Levels of this cycle
      levels.delete();
      foreach (active[i]) levels.push_back(level_now(active[i], held));

      // Slots held: one per request or injected operation, none per prefetch
      if ($countones(~u_dut.is_free) != active.size()) begin
        $error("%0d slots held for %0d operations", $countones(~u_dut.is_free), active.size());
        errors++;
      end

      // Generations of the prefetches in the FIFO in this cycle
      begin
        logic [1:0] gens;
        gens = '0;
        foreach (pf_fifo[i]) gens[pf_gen[pf_fifo[i]]] = 1'b1;
        if (pf_gen_held !== gens) begin
          $error("prefetch generations held %b, expected %b", pf_gen_held, gens);
          errors++;
        end
      end

      // Drop events and credits of the prefetches that left in the cycle before
      if (pf_timeout.valid !== expect_timeout || (expect_timeout &&
          (pf_timeout.kind != PF_EVT_DROPPED || pf_timeout.reason != PF_DROP_TIMEOUT ||
           pf_timeout.part != expect_timeout_part))) begin
        $error("prefetch time-out event %0d kind %s reason %s part %0d, expected %0d part %0d",
               pf_timeout.valid, pf_timeout.kind.name(), pf_timeout.reason.name(), pf_timeout.part,
               expect_timeout, expect_timeout_part);
        errors++;
      end
      if (slice_req.pf_credit !== expect_pf_credit) begin
        $error("prefetch credits %b, expected %b", slice_req.pf_credit, expect_pf_credit);
        errors++;
      end
      expect_timeout = 1'b0;
      expect_pf_credit = '0;

      // Issue
      issued_id = -1;
      if (sched_pipe.issue_valid) begin
        if (!sched_pipe.init_done) begin
          $error("issue before the initialization sweep finished");
          errors++;
        end
        if (sched_pipe.issue_op == OP_PREFETCH) begin
          // Only the oldest prefetch, held since an earlier cycle, and only
          // when no other operation has been able to issue for two cycles
          if (pf_fifo.size() == 0) begin
            $error("prefetch issued with none waiting in the FIFO");
            errors++;
          end else begin
            int id;
            id = pf_fifo.pop_front();
            if (sched_pipe.issue_req.line != pf_line[id] ||
                sched_pipe.issue_req.port != PORT_W'(pf_port[id]) ||
                sched_pipe.issue_req.stamp.gen != pf_gen[id] ||
                sched_pipe.issue_req.stamp.part != pf_part[id] ||
                sched_pipe.issue_req.write || sched_pipe.issue_req.tag != '0 ||
                sched_pipe.issue_req.axi_id != '0) begin
              $error("issued prefetch line %h port %0d is not the oldest, %0d",
                     sched_pipe.issue_req.line, sched_pipe.issue_req.port, id);
              errors++;
            end
            pf_issue_cycle[id] = cycle;
            expect_pf_credit[pf_port[id]] = 1'b1;
            pf_issued++;
            issued_id = id;
          end
          foreach (active[i]) begin
            if (levels[i] != LEVEL_NONE && elig_since[active[i]] >= 0 &&
                elig_since[active[i]] <= cycle - 2) begin
              $error("prefetch issued while %0d could issue since cycle %0d", active[i],
                     elig_since[active[i]]);
              errors++;
            end
          end
        end else if (sched_pipe.issue_op == OP_READ || sched_pipe.issue_op == OP_WRITE) begin
          issued_id = {sched_pipe.issue_req.axi_id, sched_pipe.issue_req.tag};
        end else begin
          issued_id = int'(sched_pipe.issue_inject.line);
        end
      end

      // The oldest prefetch is dropped at the end of its last offered cycle
      if (pf_fifo.size() != 0 && cycle - pf_arrive[pf_fifo[0]] >= PF_FIFO_TIMEOUT) begin
        int id;
        id = pf_fifo.pop_front();
        pf_dropped[id] = 1'b1;
        expect_timeout = 1'b1;
        expect_timeout_part = pf_part[id];
        expect_pf_credit[pf_port[id]] = 1'b1;
        pf_drops++;
      end

      if (slice_req.valid && slice_req.prefetch) begin
        int id;
        id = pf_sending_id;
        if (pf_line[id] != slice_req.req.line) begin
          $error("prefetch stand-in lost track of prefetch %0d", id);
          errors++;
        end
        pf_arrive[id] = cycle;
        pf_fifo.push_back(id);
        if (pf_fifo.size() > MAX_PORTS) begin
          $error("stand-in sent a prefetch into a full FIFO");
          errors++;
        end
      end

      // New arrival and injected acceptances take their order
      if (slice_req.valid && !slice_req.prefetch) begin
        int id;
        id               = {slice_req.req.axi_id, slice_req.req.tag};
        state[id]        = R_QUEUED;
        order[id]        = next_order++;
        arrive_cycle[id] = cycle;
        active.push_back(id);
        levels.push_back(LEVEL_NONE);
        // Empty-queue bypass: alone and ahead of nothing, it issues at once
        if (issued_id != id && sched_pipe.init_done && active.size() == 1 &&
            (req_write[id] ? rsp_credit.wr_space[req_port[id]] :
             rsp_credit.rd_space[req_port[id]])) begin
          $error("request %0d arrived at an idle scheduler and was not bypassed", id);
          errors++;
        end
      end
      for (int k = 0; k < INJECTORS; k++) begin
        if (inj_valid[k] && inj_ready[k]) begin
          int id;
          id               = int'(inj_line[k]);
          state[id]        = R_QUEUED;
          order[id]        = next_order++;
          arrive_cycle[id] = cycle;
          active.push_back(id);
          levels.push_back(LEVEL_NONE);
        end
      end

      if (issued_id >= 0 && !is_prefetch(issued_id)) begin
        int issued_level;
        int issued_index;
        issued_index = -1;
        foreach (active[i]) if (active[i] == issued_id) issued_index = i;
        if (issued_index < 0) begin
          $error("issued request %0d is unknown", issued_id);
          errors++;
        end else begin
          issued_level = levels[issued_index];
          if (state[issued_id] == R_QUEUED && issued_level == LEVEL_NONE &&
              cycle == arrive_cycle[issued_id]) begin
            issued_level = class_level(req_class[issued_id]);
          end
          if (!(state[issued_id] inside {R_QUEUED, R_REPLAY, R_WOKEN})) begin
            $error("request %0d issued from state %s", issued_id, state[issued_id].name());
            errors++;
          end
          if (issued_level == LEVEL_NONE) begin
            $error("request %0d issued while it could not proceed", issued_id);
            errors++;
          end

          // No request of a higher level, or older at the same level, may have
          // waited able to issue for two cycles
          foreach (active[i]) begin
            int other;
            other = active[i];
            if (other != issued_id && levels[i] != LEVEL_NONE && since[other] >= 0 &&
                since[other] <= cycle - 2 && since_level[other] == levels[i] &&
                (levels[i] < issued_level ||
                 (levels[i] == issued_level && order[other] < order[issued_id]))) begin
              $error("request %0d (level %0d) issued ahead of %0d (level %0d, waiting since %0d)",
                     issued_id, issued_level, other, levels[i], since[other]);
              errors++;
            end
          end

          if (first_issue[issued_id] < 0) begin
            int waited;
            first_issue[issued_id] = cycle;
            waited = cycle -
                (is_inject(issued_id) ? valid_cycle[issued_id] : arrive_cycle[issued_id]);
            if (waited > max_wait[req_class[issued_id]]) max_wait[req_class[issued_id]] = waited;
          end
          slot_owner[sched_pipe.issue_slot] = issued_id;
          case (state[issued_id])
            R_REPLAY: state[issued_id] = R_REPLAY_PIPE;
            R_WOKEN:  state[issued_id] = R_WOKEN_PIPE;
            default:  state[issued_id] = R_PIPE;
          endcase
          issued_count++;
        end
      end

      // Time spent able to issue at one level, and at any level
      foreach (active[i]) begin
        int id;
        id = active[i];
        if (id == issued_id || i >= levels.size() || levels[i] == LEVEL_NONE) begin
          since[id]       = -1;
          since_level[id] = LEVEL_NONE;
          elig_since[id]  = -1;
        end else begin
          if (since[id] < 0 || since_level[id] != levels[i]) begin
            since[id]       = cycle;
            since_level[id] = levels[i];
          end
          if (elig_since[id] < 0) elig_since[id] = cycle;
        end
      end

      // Response space taken
      if (rsp_credit.take_valid) begin
        if (rsp_credit.take_read) rd_count[rsp_credit.take_port]++;
        else wr_count[rsp_credit.take_port]++;
        if (issued_id < 0 || is_inject(
                issued_id
            ) || is_prefetch(
                issued_id
            ) || rsp_credit.take_port != req_port[issued_id] ||
                rsp_credit.take_read == req_write[issued_id]) begin
          $error("response space taken for the wrong request");
          errors++;
        end
      end else if (issued_id >= 0 && !is_inject(issued_id) && !is_prefetch(issued_id)) begin
        $error("request %0d issued without taking response space", issued_id);
        errors++;
      end

      // Outcome in S4
      wake_now = sched_pipe.wake | internal_wake_q;
      if (sched_pipe.decide_valid) begin
        int id;
        id = slot_owner[sched_pipe.decide_slot];
        if (!stage_valid[5] || id != stage_id[5]) begin
          $error("decide slot %0d does not hold the S5 request", sched_pipe.decide_slot);
          errors++;
        end
        internal_wake_q <= (state[id] == R_WOKEN_PIPE) && !sched_pipe.decide_park;
        if (sched_pipe.decide_replay) begin
          state[id] = R_REPLAY;
          if (!is_inject(id)) give_pending.push_back(id);
        end else if (sched_pipe.decide_park) begin
          // A park applied in the cycle of a wake or the two after is woken
          state[id]     = (wake_now || wake_now_q || wake_now_q2) ? R_WOKEN : R_PARKED;
          mshr_wait[id] = sched_pipe.decide_park_mshr;
          if (!is_inject(id)) give_pending.push_back(id);
        end else begin
          state[id] = R_DONE;
          if (plan[id] == PLAN_MISS) begin
            mshr_used++;
            mshr_grant_order.push_back(id);
            mshr_release.push_back(cycle + $urandom_range(5, 40));
            // A visit's write-back has no response
            if (!is_inject(id) && !req_write[id]) begin
              give_pending.push_back(id);
            end else if (!is_inject(id)) begin
              drain_queue.push_back(id);
              drain_at.push_back(cycle + $urandom_range(1, 12));
            end
          end else if (!is_inject(id)) begin
            drain_queue.push_back(id);
            drain_at.push_back(cycle + $urandom_range(1, 12));
          end
        end
      end else begin
        internal_wake_q <= 1'b0;
      end
      wake_now_q  <= wake_now;
      wake_now_q2 <= wake_now_q;
      if (wake_now) begin
        foreach (active[i]) if (state[active[i]] == R_PARKED) state[active[i]] = R_WOKEN;
      end

      // Retire finished requests from the active list
      for (int i = active.size() - 1; i >= 0; i--) begin
        if (state[active[i]] == R_DONE) active.delete(i);
      end

      // Pipeline stand-in advances
      stage_valid[5] <= stage_valid[4];
      stage_id[5] <= stage_id[4];
      stage_slot[5] <= stage_slot[4];
      s5_replay <= decided_replay;
      s5_park <= decided_park;
      s5_park_mshr <= decided_park_mshr;
      // The S5 registers drive the outcome to the scheduler
      sched_pipe.decide_valid <= stage_valid[4] & !is_prefetch(stage_id[4]);
      sched_pipe.decide_slot <= 6'(stage_slot[4]);
      sched_pipe.decide_replay <= stage_valid[4] & decided_replay;
      sched_pipe.decide_park <= stage_valid[4] & decided_park;
      sched_pipe.decide_park_mshr <= stage_valid[4] & decided_park_mshr;
      stage_valid[4] <= stage_valid[3];
      stage_id[4] <= stage_id[3];
      stage_slot[4] <= stage_slot[3];
      stage_valid[3] <= stage_valid[2];
      stage_id[3] <= stage_id[2];
      stage_slot[3] <= stage_slot[2];
      stage_valid[2] <= (issued_id >= 0);
      stage_id[2] <= issued_id;
      // A prefetch's slot number means nothing, so the probe gets any
      stage_slot[2] <= is_prefetch(issued_id) ? $urandom_range(0, 43) : sched_pipe.issue_slot;

      // Returned response space, one cycle after the outcome
      while (give_pending.size() != 0) begin
        int id;
        id = give_pending.pop_front();
        if (req_write[id]) wr_count[req_port[id]]--;
        else rd_count[req_port[id]]--;
      end

      // Responses leaving the stand-in response queues
      for (int i = drain_queue.size() - 1; i >= 0; i--) begin
        int id;
        id = drain_queue[i];
        if (drain_at[i] <= cycle && !port_closed[req_port[id]]) begin
          if (req_write[id]) wr_count[req_port[id]]--;
          else rd_count[req_port[id]]--;
          drain_queue.delete(i);
          drain_at.delete(i);
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
  end

  // ==========================================================================
  // Phases
  // ==========================================================================
  task automatic wait_drained(input int limit);
    int waited;
    waited = 0;
    while (active.size() != 0 || send_queue[0].size() != 0 || send_queue[1].size() != 0 ||
           send_queue[2].size() != 0 || inject_pending() || pf_send_queue.size() != 0 ||
           pf_fifo.size() != 0) begin
      @(posedge clk);
      waited++;
      if (waited > limit) begin
        $fatal(1, "scheduler did not drain: %0d requests active", active.size());
      end
    end
    repeat (4) @(posedge clk);
  endtask

  function automatic bit inject_pending();
    for (int k = 0; k < INJECTORS; k++) begin
      if (inject_queue[k].size() != 0 || inj_valid[k]) return 1'b1;
    end
    return 1'b0;
  endfunction

  logic [LINE_ADDR_W-1:0] unique_line;

  function automatic logic [LINE_ADDR_W-1:0] fresh_line();
    unique_line = unique_line + 1;
    return unique_line;
  endfunction

  // Requests sent before the sweep ends wait; then the classes go in order
  task automatic phase_init_and_order();
    int ids[$];
    repeat (20) @(posedge clk);
    for (int i = 0; i < 4; i++) ids.push_back(new_request(2, i, 1'b0, fresh_line(), PLAN_HIT, 0));
    for (int i = 0; i < 4; i++) ids.push_back(new_request(1, i, 1'b1, fresh_line(), PLAN_HIT, 0));
    for (int i = 0; i < 4; i++) ids.push_back(new_request(0, i, 1'b0, fresh_line(), PLAN_HIT, 0));
    void'(new_inject(0, LINE_ADDR_W'(INJECT_ID_BASE + next_inject)));
    void'(new_inject(2, LINE_ADDR_W'(INJECT_ID_BASE + next_inject)));
    while (send_queue[0].size() + send_queue[1].size() + send_queue[2].size() != 0 ||
           inject_pending()) begin
      @(posedge clk);
    end
    repeat (5) @(posedge clk);
    if (issued_count != 0) begin
      $error("%0d issues before the initialization sweep finished", issued_count);
      errors++;
    end
    @(negedge clk);
    sched_pipe.init_done = 1'b1;
    wait_drained(500);
    // The fix-up, critical, real-time, bulk, then the scrub, each class in
    // arrival order
    for (int i = 0; i < 4; i++) begin
      if (!(first_issue[INJECT_ID_BASE] < first_issue[ids[8+i]] &&
            first_issue[ids[8+i]] < first_issue[ids[4]] && first_issue[ids[4+i]] <
            first_issue[ids[0]] && first_issue[ids[i]] < first_issue[INJECT_ID_BASE+1])) begin
        $error("class order broken after the sweep");
        errors++;
      end
      if (i > 0 && !(first_issue[ids[i]] > first_issue[ids[i-1]] &&
                     first_issue[ids[4+i]] > first_issue[ids[3+i]] &&
                     first_issue[ids[8+i]] > first_issue[ids[7+i]])) begin
        $error("arrival order inside a class broken");
        errors++;
      end
    end
  endtask

  // A lone request issues in its arrival cycle
  task automatic phase_bypass();
    for (int c = 0; c < NUM_CLASSES; c++) begin
      int id;
      id = new_request(c, c, c == 1, fresh_line(), PLAN_HIT, 0);
      wait_drained(100);
      if (first_issue[id] != arrive_cycle[id]) begin
        $error("lone class %0d request issued %0d cycles after arrival", c,
               first_issue[id] - arrive_cycle[id]);
        errors++;
      end
    end
  endtask

  // Saturating critical load with bulk, real-time and injected traffic
  task automatic phase_aging();
    int start;
    for (int c = 0; c < NUM_CLASSES; c++) max_wait[c] = 0;
    max_wait[3] = 0;
    start = cycle;
    fork
      begin
        while (cycle < start + 3000) begin
          if (send_queue[0].size() < 4) begin
            void'(new_request(
                0,
                $urandom_range(
                    0, 3
                ),
                $urandom_range(
                    0, 3
                ) == 0,
                fresh_line(),
                ($urandom_range(
                    0, 1
                ) == 0) ? PLAN_REPLAY : PLAN_HIT,
                $urandom_range(
                    1, 2)
            ));
          end
          @(posedge clk);
        end
      end
      begin
        while (cycle < start + 3000) begin
          if (send_queue[2].size() < 2) begin
            void'(new_request(2, $urandom_range(0, 3), $urandom_range(0, 1), fresh_line(), PLAN_HIT,
                              0));
          end
          if (send_queue[1].size() < 2 && $urandom_range(0, 1) == 0) begin
            void'(new_request(1, $urandom_range(0, 3), 1'b0, fresh_line(), PLAN_HIT, 0));
          end
          @(posedge clk);
        end
      end
      begin
        while (cycle < start + 3000) begin
          int k;
          k = $urandom_range(0, INJECTORS - 1);
          if (inject_queue[k].size() < 2) begin
            void'(new_inject(k, LINE_ADDR_W'(INJECT_ID_BASE + next_inject)));
          end
          repeat ($urandom_range(0, 3)) @(posedge clk);
        end
      end
      begin
        logic [LINE_ADDR_W-1:0] no_lines[4];
        no_lines = '{default: '0};
        prefetch_traffic(3000, no_lines, 1'b0);
      end
    join
    wait_drained(2000);
    $display("aging: max wait critical %0d, real-time %0d, bulk %0d, injected %0d", max_wait[0],
             max_wait[1], max_wait[2], max_wait[3]);
    for (int c = 0; c < 4; c++) begin
      if (max_wait[c] > WAIT_BOUND) begin
        $error("class %0d waited %0d cycles, bound %0d", c, max_wait[c], WAIT_BOUND);
        errors++;
      end
    end
    if (max_wait[2] < AGE_THRESHOLD) begin
      $error("bulk never reached the aging threshold, the load did not saturate");
      errors++;
    end
  endtask

  // Misses park while the MSHRs are held; hits keep flowing; freed MSHRs go
  // to the oldest waiter
  task automatic phase_park_wake();
    int misses[$];
    int hits[$];
    int worst_hit;
    mshr_grant_order.delete();
    hold_mshrs = 1'b1;
    // Fill the MSHRs first
    for (int i = 0; i < 12; i++) begin
      misses.push_back(new_request(2, i % 4, i % 3 == 0, fresh_line(), PLAN_MISS, 0));
      repeat (2) @(posedge clk);
    end
    for (int i = 0; i < 40; i++) begin
      hits.push_back(new_request(0, i % 4, 1'b0, fresh_line(), PLAN_HIT, 0));
      @(posedge clk);
    end
    repeat (40) @(posedge clk);
    worst_hit = 0;
    foreach (hits[i]) begin
      if (first_issue[hits[i]] < 0) begin
        $error("critical hit %0d did not issue while misses were parked", hits[i]);
        errors++;
      end else if (first_issue[hits[i]] - arrive_cycle[hits[i]] > worst_hit) begin
        worst_hit = first_issue[hits[i]] - arrive_cycle[hits[i]];
      end
    end
    if (worst_hit > 8) begin
      $error("critical hits waited up to %0d cycles behind parked misses", worst_hit);
      errors++;
    end
    hold_mshrs = 1'b0;
    wait_drained(4000);
    // MSHRs are granted in arrival order among the misses that waited
    for (int i = 1; i < mshr_grant_order.size(); i++) begin
      if (order[mshr_grant_order[i]] < order[mshr_grant_order[i-1]]) begin
        $error("MSHR went to request %0d ahead of older waiter %0d", mshr_grant_order[i-1],
               mshr_grant_order[i]);
        errors++;
      end
    end
    if (waiter_seen == 0) begin
      $error("no request met an older MSHR waiter");
      errors++;
    end
  endtask

  // C5: the only wake comes in the cycle in which S4 parks the miss, or a
  // few cycles later. The miss must be re-issued and take the freed MSHR.
  task automatic phase_c5_wake_in_park_cycle();
    hold_mshrs = 1'b0;
    while (mshr_release.size() != 0) @(posedge clk);
    hold_mshrs = 1'b1;
    while (mshr_used < MSHRS) begin
      void'(new_request(2, 0, 1'b0, fresh_line(), PLAN_MISS, 0));
      repeat (8) @(posedge clk);
    end
    for (int delay = 0; delay <= 3; delay++) begin
      int id;
      int waited;
      c5_parks = 0;
      id       = new_request(delay % 3, 1, 1'b0, fresh_line(), PLAN_MISS, 0);
      c5_delay = delay;
      c5_id    = id;
      waited   = 0;
      while (state[id] != R_DONE && waited < 300) begin
        @(posedge clk);
        waited++;
      end
      if (c5_parks != 1 || state[id] != R_DONE) begin
        $error("C5: miss %0d woken %0d cycles after its park: parked %0d times, state %s", id,
               delay, c5_parks, state[id].name());
        errors++;
      end
    end
    c5_id = -1;
    hold_mshrs = 1'b0;
    wait_drained(2000);
  endtask

  // A maintenance visit parked for an MSHR is a waiter like a request. The
  // requests behind it see its mark and park, and the freed MSHRs go to the
  // oldest waiter, the visit first.
  task automatic phase_visit_waiter();
    int visit;
    int misses[$];
    int seen_before;
    hold_mshrs = 1'b0;
    while (mshr_release.size() != 0) @(posedge clk);
    wait_drained(2000);
    mshr_grant_order.delete();
    hold_mshrs = 1'b1;
    while (mshr_used < MSHRS) begin
      void'(new_request(2, 0, 1'b0, fresh_line(), PLAN_MISS, 0));
      repeat (8) @(posedge clk);
    end
    repeat (10) @(posedge clk);
    mshr_grant_order.delete();
    visit = new_inject(3, LINE_ADDR_W'(INJECT_ID_BASE + next_inject));
    plan[visit] = PLAN_MISS;
    while (state[visit] != R_PARKED && state[visit] != R_WOKEN) @(posedge clk);
    seen_before = waiter_seen;
    // Later decisions of other slots must leave the visit's mark in place
    for (int i = 0; i < 6; i++) begin
      misses.push_back(new_request(i % 3, i % 4, 1'b0, fresh_line(), PLAN_MISS, 0));
      repeat (3) @(posedge clk);
    end
    repeat (40) @(posedge clk);
    if (waiter_seen - seen_before < misses.size()) begin
      $error("visit %0d: only %0d of %0d later misses met it as an MSHR waiter", visit,
             waiter_seen - seen_before, misses.size());
      errors++;
    end
    hold_mshrs = 1'b0;
    wait_drained(4000);
    if (mshr_grant_order.size() == 0 || mshr_grant_order[0] != visit) begin
      $error("first freed MSHR went to %0d, not to the oldest waiter, visit %0d",
             (mshr_grant_order.size() == 0) ? -1 : mshr_grant_order[0], visit);
      errors++;
    end
    for (int i = 1; i < mshr_grant_order.size(); i++) begin
      if (order[mshr_grant_order[i]] < order[mshr_grant_order[i-1]]) begin
        $error("MSHR went to %0d ahead of older waiter %0d", mshr_grant_order[i-1],
               mshr_grant_order[i]);
        errors++;
      end
    end
  endtask

  // Requests on a few lines with replays and parks, so markers form
  task automatic phase_same_line();
    logic [LINE_ADDR_W-1:0] lines[4];
    foreach (lines[i]) lines[i] = fresh_line();
    fork
      prefetch_traffic(600, lines, 1'b1);
    join_none
    for (int i = 0; i < 600; i++) begin
      int    c;
      plan_e how;
      c = $urandom_range(0, 2);
      case ($urandom_range(
          0, 3
      ))
        0: how = PLAN_REPLAY;
        1: how = PLAN_MISS;
        default: how = PLAN_HIT;
      endcase
      if (send_queue[c].size() < 3) begin
        void'(new_request(
            c,
            $urandom_range(
                0, 3
            ),
            $urandom_range(
                0, 1
            ),
            lines[$urandom_range(
                0, 3
            )],
            how,
            $urandom_range(
                1, 4)
        ));
      end
      if ($urandom_range(0, 2) == 0) begin
        int k;
        k = $urandom_range(0, INJECTORS - 1);
        if (inject_queue[k].size() == 0) begin
          void'(new_inject(k, LINE_ADDR_W'(INJECT_ID_BASE + next_inject)));
        end
      end
      @(posedge clk);
    end
    wait_drained(4000);
    if (replay_marks_seen == 0 || park_marks_seen == 0) begin
      $error("markers never formed: replay %0d park %0d", replay_marks_seen, park_marks_seen);
      errors++;
    end
  endtask

  // A port without response space holds its requests, the others go on
  task automatic phase_space_gating();
    int blocked[$];
    int others [$];
    port_closed[2] = 1'b1;
    for (int i = 0; i < 8; i++) begin
      blocked.push_back(new_request(i % 3, 2, i % 2, fresh_line(), PLAN_HIT, 0));
      others.push_back(new_request(i % 3, i % 2, i % 2, fresh_line(), PLAN_HIT, 0));
      repeat (3) @(posedge clk);
    end
    repeat (200) @(posedge clk);
    foreach (blocked[i]) begin
      if (first_issue[blocked[i]] >= 0) begin
        $error("request %0d for a port without space was issued", blocked[i]);
        errors++;
      end
    end
    foreach (others[i]) begin
      if (first_issue[others[i]] < 0) begin
        $error("request %0d was held behind a port without space", others[i]);
        errors++;
      end
    end
    port_closed[2] = 1'b0;
    wait_drained(2000);
  endtask

  // ==========================================================================
  // Prefetch phases
  // ==========================================================================
  // An idle scheduler offers each prefetch in the cycle after its arrival,
  // never in the arrival cycle, and an arrival's bypass goes first
  task automatic phase_prefetch_idle();
    int ids[$];
    int demand;
    int late;
    wait_drained(500);
    pf_first = 1'b1;
    for (int p = 0; p < MAX_PORTS; p++) ids.push_back(new_prefetch(p, fresh_line()));
    wait_drained(500);
    foreach (ids[i]) begin
      if (pf_issue_cycle[ids[i]] != pf_arrive[ids[i]] + 1) begin
        $error("prefetch %0d at an idle scheduler issued %0d cycles after arrival", ids[i],
               pf_issue_cycle[ids[i]] - pf_arrive[ids[i]]);
        errors++;
      end
    end

    // A demand request arriving in the cycle after a prefetch takes the
    // bypass, and the prefetch follows
    late = new_prefetch(1, fresh_line());
    @(negedge clk);
    demand = new_request(0, 2, 1'b0, fresh_line(), PLAN_HIT, 0);
    wait_drained(500);
    pf_first = 1'b0;
    if (first_issue[demand] != arrive_cycle[demand] || arrive_cycle[demand] != pf_arrive[late] + 1
        || pf_issue_cycle[late] != pf_arrive[late] + 2) begin
      $error("prefetch %0d (arrived %0d, issued %0d) and bypass %0d (arrived %0d, issued %0d)",
             late, pf_arrive[late], pf_issue_cycle[late], demand, arrive_cycle[demand],
             first_issue[demand]);
      errors++;
    end
  endtask

  // Requests that replay on their own lines keep the pick busy, so every
  // prefetch waits out its 64 cycles and is dropped
  task automatic phase_prefetch_timeout();
    int ids[$];
    int drops_before;
    int issued_before;
    wait_drained(500);
    drops_before  = pf_drops;
    issued_before = pf_issued;
    for (int i = 0; i < 10; i++) begin
      void'(new_request(i % 3, i % 4, 1'b0, fresh_line(), PLAN_REPLAY, 50));
    end
    repeat (40) @(posedge clk);
    for (int i = 0; i < 2 * MAX_PORTS; i++)
      ids.push_back(new_prefetch(i % MAX_PORTS, fresh_line()));
    wait_drained(4000);
    foreach (ids[i]) begin
      if (!pf_dropped[ids[i]]) begin
        $error("prefetch %0d issued at cycle %0d under a load that leaves no idle pick", ids[i],
               pf_issue_cycle[ids[i]]);
        errors++;
      end
    end
    $display("prefetch time-out: %0d dropped, %0d issued", pf_drops - drops_before,
             pf_issued - issued_before);
    if (pf_drops - drops_before != ids.size()) begin
      $error("%0d of %0d prefetches dropped", pf_drops - drops_before, ids.size());
      errors++;
    end
  endtask

  // Prefetches meet parked misses, MSHR waiters and a replaying request on
  // their lines. They hold no slot, so a waiter or marker of any age counts.
  task automatic phase_prefetch_markers();
    logic [LINE_ADDR_W-1:0] parked_line;
    logic [LINE_ADDR_W-1:0] replay_line;
    int                     first_miss;
    wait_drained(2000);
    parked_line = fresh_line();
    replay_line = fresh_line();
    hold_mshrs  = 1'b1;
    while (mshr_used < MSHRS) begin
      void'(new_request(2, 0, 1'b0, fresh_line(), PLAN_MISS, 0));
      repeat (8) @(posedge clk);
    end
    // A prefetch of the line before any request of it waits, then the misses
    for (int i = 0; i < MAX_PORTS; i++)
      void'(new_prefetch(i, (i % 2) ? parked_line : fresh_line()));
    first_miss = next_request;
    for (int i = 0; i < 3; i++) begin
      void'(new_request(i, 1, 1'b0, parked_line, PLAN_MISS, 0));
      repeat (2) @(posedge clk);
    end
    repeat (30) @(posedge clk);
    for (int i = 0; i < 12; i++) begin
      void'(new_prefetch(i % MAX_PORTS, (i % 3 == 0) ? parked_line : fresh_line()));
      repeat ($urandom_range(0, 3)) @(posedge clk);
    end
    // One request replays on its line, and prefetches of the line take the
    // cycles in which it is in the pipeline
    void'(new_request(0, 3, 1'b0, replay_line, PLAN_REPLAY, 30));
    for (int i = 0; i < 24; i++) begin
      void'(new_prefetch(i % MAX_PORTS, replay_line));
      repeat ($urandom_range(0, 2)) @(posedge clk);
    end
    repeat (100) @(posedge clk);
    hold_mshrs = 1'b0;
    wait_drained(4000);
    $display("prefetch markers: %0d checks, replay %0d, park %0d, waiter %0d", pf_marker_checks,
             pf_replay_marks, pf_park_marks, pf_waiter_marks);
    if (pf_replay_marks == 0 || pf_park_marks == 0 || pf_waiter_marks == 0) begin
      $error("prefetch markers never formed: replay %0d park %0d waiter %0d", pf_replay_marks,
             pf_park_marks, pf_waiter_marks);
      errors++;
    end
  endtask

  // Prefetches of random ports and generations beside the other traffic
  task automatic prefetch_traffic(input int cycles, input logic [LINE_ADDR_W-1:0] lines[4],
                                  input bit use_lines);
    int start;
    start = cycle;
    while (cycle < start + cycles) begin
      if (pf_send_queue.size() < 2 && $urandom_range(0, 3) == 0) begin
        void'(new_prefetch($urandom_range(0, MAX_PORTS - 1),
                           use_lines ? lines[$urandom_range(0, 3)] : fresh_line()));
      end
      @(posedge clk);
    end
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    errors = 0;
    next_prefetch = 0;
    pf_first = 1'b0;
    pf_sending_id = -1;
    pf_sent = 0;
    pf_issued = 0;
    pf_drops = 0;
    pf_marker_checks = 0;
    pf_replay_marks = 0;
    pf_park_marks = 0;
    pf_waiter_marks = 0;
    expect_timeout = 1'b0;
    expect_timeout_part = '0;
    expect_pf_credit = '0;
    next_request = 1;
    next_inject = 0;
    next_order = 0;
    issued_count = 0;
    marker_checks = 0;
    replay_marks_seen = 0;
    park_marks_seen = 0;
    waiter_seen = 0;
    mshr_used = 0;
    hold_mshrs = 1'b0;
    c5_id = -1;
    c5_countdown = -1;
    c5_parks = 0;
    wake_now_q = 1'b0;
    wake_now_q2 = 1'b0;
    decided_replay = 1'b0;
    decided_park = 1'b0;
    decided_park_mshr = 1'b0;
    internal_wake_q = 1'b0;
    unique_line = 34'h1000;
    foreach (stage_valid[i]) stage_valid[i] = 1'b0;
    foreach (port_closed[p]) port_closed[p] = 1'b0;
    foreach (rd_count[p]) begin
      rd_count[p] = 0;
      wr_count[p] = 0;
    end
    for (int c = 0; c < 4; c++) max_wait[c] = 0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;

    phase_init_and_order();
    phase_bypass();
    phase_aging();
    phase_park_wake();
    phase_same_line();
    phase_space_gating();
    phase_c5_wake_in_park_cycle();
    phase_visit_waiter();
    phase_prefetch_idle();
    phase_prefetch_timeout();
    phase_prefetch_markers();

    // Everything returned
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (credits[c] != SLICE_QUEUE_DEPTH) begin
        $error("class %0d ended with %0d credits", c, credits[c]);
        errors++;
      end
    end
    if (u_dut.is_free != '1) begin
      $error("slots %b not free at the end", ~u_dut.is_free);
      errors++;
    end
    for (int p = 0; p < MAX_PORTS; p++) begin
      if (pf_credits[p] != 1) begin
        $error("port %0d ended with %0d prefetch credits", p, pf_credits[p]);
        errors++;
      end
    end
    if (pf_issued + pf_drops != next_prefetch || pf_sent != next_prefetch) begin
      $error("%0d prefetches made, %0d sent, %0d issued, %0d dropped", next_prefetch, pf_sent,
             pf_issued, pf_drops);
      errors++;
    end
    if (pf_issued == 0 || pf_drops == 0) begin
      $error("prefetches never both issued and dropped: %0d issued, %0d dropped", pf_issued,
             pf_drops);
      errors++;
    end
    $display("scheduler: %0d issues, %0d marker checks", issued_count, marker_checks);
    $display("prefetch: %0d sent, %0d issued, %0d dropped, %0d marker checks", pf_sent, pf_issued,
             pf_drops, pf_marker_checks);
    if (errors != 0) $fatal(1, "scheduler test failed with %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule

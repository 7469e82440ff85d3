// ============================================================================
// mnd_slice_sched.sv : slice input queues, replay, park and issue
// ============================================================================

module mnd_slice_sched
  import mnd_pkg::*;
#(
    parameter int unsigned NUM_PORTS      = DEF_PORTS,
    parameter int unsigned HOLD_PER_CLASS = 8,
    parameter int unsigned INJECT_SLOTS   = 8,
    parameter int unsigned AGE_THRESHOLD  = 36
) (
    input  logic                         clk,
    input  logic                         rst_n,
           mnd_slice_req_if.slice        slice_req,
           mnd_inject_if.sched           fixup_mshr,
           mnd_inject_if.sched           fixup_darray,
           mnd_inject_if.sched           scrub,
           mnd_inject_if.sched           maint,
           mnd_inject_if.sched           sweep,
           mnd_rsp_credit_if.sched       rsp_credit,
           mnd_sched_pipe_if.sched       pipe,
    // Generations of the prefetches in the FIFO, and its time-out drops
    output logic                   [1:0] pf_gen_held,
    output mnd_pf_evt_t                  pf_timeout
);

  // ==========================================================================
  // Slot pool geometry
  // ==========================================================================
  // Every request lives in one slot from arrival until it leaves S4 without a
  // replay or park. Each class owns SLICE_QUEUE_DEPTH queue places and
  // HOLD_PER_CLASS places for issued requests; injected operations share
  // their own group.
  localparam int unsigned CLASS_SLOTS = SLICE_QUEUE_DEPTH + HOLD_PER_CLASS;
  localparam int unsigned REQ_SLOTS = NUM_CLASSES * CLASS_SLOTS;
  localparam int unsigned SLOTS = REQ_SLOTS + INJECT_SLOTS;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned CLASS_SLOT_W = $clog2(CLASS_SLOTS);
  localparam int unsigned INJECT_SLOT_W = $clog2(INJECT_SLOTS);
  localparam int unsigned HELD_W = $clog2(CLASS_SLOTS + 1);
  localparam int unsigned QUEUED_W = $clog2(SLICE_QUEUE_DEPTH + 1);
  localparam int unsigned INJECTORS = 5;
  // A slot that has waited AGE_THRESHOLD cycles goes ahead of the critical
  // class. At 36 the 64-cycle bound keeps 28 cycles for the aged slots that
  // can be ahead of it (12 class queue places, 8 injected slots) and for the
  // registered pick.
  localparam int unsigned WAIT_W = $clog2(AGE_THRESHOLD + 1);
  localparam logic [WAIT_W-1:0] AGED = WAIT_W'(AGE_THRESHOLD);

  if (pipe.SLOTS != SLOTS) begin : g_slots_mismatch
    $error("mnd_sched_pipe_if SLOTS must equal the scheduler pool size");
  end

  if (SLOT_W > 8 || AGE_THRESHOLD >= 64 || NUM_PORTS > MAX_PORTS) begin : g_bad_parameters
    $error("scheduler parameters out of range");
  end

  typedef enum logic [2:0] {
    SLOT_FREE          = 3'd0,
    SLOT_QUEUED        = 3'd1,
    SLOT_ISSUED        = 3'd2,
    SLOT_REPLAY        = 3'd3,
    SLOT_REPLAY_ISSUED = 3'd4,
    SLOT_PARKED        = 3'd5,
    SLOT_WOKEN         = 3'd6,
    SLOT_WOKEN_ISSUED  = 3'd7
  } slot_state_e;


  // ==========================================================================
  // Slot state
  // ==========================================================================
  slot_state_e [    SLOTS-1:0] state_q;
  logic        [REQ_SLOTS-1:0] mshr_wait_q;
  logic        [   WAIT_W-1:0] wait_q        [       SLOTS];
  mnd_req_t                    req_q         [   REQ_SLOTS];
  mnd_inject_t                 inject_q      [INJECT_SLOTS];

  logic        [    SLOTS-1:0] is_free;
  logic        [    SLOTS-1:0] is_queued;
  logic        [    SLOTS-1:0] is_replay;
  logic        [    SLOTS-1:0] is_woken;
  logic        [    SLOTS-1:0] is_aged;
  logic        [REQ_SLOTS-1:0] replay_marked;
  logic        [REQ_SLOTS-1:0] park_marked;
  logic        [    SLOTS-1:0] in_class      [ NUM_CLASSES];
  logic        [    SLOTS-1:0] is_fixup;

  for (genvar i = 0; i < SLOTS; i++) begin : g_state_decode
    assign is_free[i]   = (state_q[i] == SLOT_FREE);
    assign is_queued[i] = (state_q[i] == SLOT_QUEUED);
    assign is_replay[i] = (state_q[i] == SLOT_REPLAY);
    assign is_woken[i]  = (state_q[i] == SLOT_WOKEN);
    assign is_aged[i]   = is_queued[i] & (wait_q[i] == AGED);
  end

  for (genvar i = 0; i < SLOTS; i++) begin : g_fixup_decode
    if (i < REQ_SLOTS) begin : g_request
      assign is_fixup[i] = 1'b0;
    end else begin : g_injected
      assign is_fixup[i] = (inject_q[i-REQ_SLOTS].op == OP_FIXUP);
    end
  end

  // Only requests replay or park, so only request slots carry markers
  for (genvar i = 0; i < REQ_SLOTS; i++) begin : g_marker_decode
    assign replay_marked[i] = (state_q[i] == SLOT_REPLAY) | (state_q[i] == SLOT_REPLAY_ISSUED);
    assign park_marked[i]   = (state_q[i] == SLOT_PARKED) | (state_q[i] == SLOT_WOKEN) |
        (state_q[i] == SLOT_WOKEN_ISSUED);
  end

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class_group
    for (genvar i = 0; i < SLOTS; i++) begin : g_member
      assign in_class[c][i] = (i >= c * CLASS_SLOTS) && (i < (c + 1) * CLASS_SLOTS);
    end
  end

  // ==========================================================================
  // Class occupancy
  // ==========================================================================
  // Counted in registers so that the issue path does not wait for a
  // population count over the slot states.
  logic [NUM_CLASSES-1:0][HELD_W-1:0] held_q;
  logic [NUM_CLASSES-1:0][QUEUED_W-1:0] queued_q;
  logic [NUM_CLASSES-1:0] hold_ok;
  logic [NUM_CLASSES-1:0] class_queued;

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_occupancy
    assign hold_ok[c]      = (held_q[c] < HELD_W'(HOLD_PER_CLASS));
    assign class_queued[c] = (queued_q[c] != '0);
  end

  // ==========================================================================
  // Response space per slot
  // ==========================================================================
  // The pick reads a registered copy of each slot's space, one cycle behind
  // the flags, so the port select of every slot stays off the pick path. Issue
  // still checks the live flag of the picked port, and a pick made on a stale
  // flag waits one cycle and is made again.
  logic [MAX_PORTS-1:0] rd_space;
  logic [MAX_PORTS-1:0] wr_space;
  logic [    SLOTS-1:0] space_ok_q;

  assign rd_space = rsp_credit.rd_space;
  assign wr_space = rsp_credit.wr_space;

  // ==========================================================================
  // Slot order
  // ==========================================================================
  // One flop per pair i < j holds "i arrived before j". Slots allocated in the
  // same cycle are ordered by index, so an arrival counts as older than an
  // injected operation accepted with it. older[j][i] reads "j before i".
  logic [SLOTS-1:0] alloc_onehot;
  logic [SLOTS-1:0] older        [SLOTS];

  for (genvar i = 0; i < SLOTS; i++) begin : g_order_row
    assign older[i][i] = 1'b0;

    for (genvar j = i + 1; j < SLOTS; j++) begin : g_order_col
      logic i_before_j_q;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          i_before_j_q <= 1'b1;
        end else if (alloc_onehot[i] || alloc_onehot[j]) begin
          i_before_j_q <= alloc_onehot[j];
        end
      end

      assign older[i][j] = i_before_j_q;
      assign older[j][i] = ~i_before_j_q;
    end
  end

  // ==========================================================================
  // Arrival
  // ==========================================================================
  logic                         arrival_valid;
  mnd_req_t                     arrival_req;
  logic     [  NUM_CLASSES-1:0] arrival_class_onehot;
  logic     [ CLASS_SLOT_W-1:0] class_free_index     [NUM_CLASSES];
  logic     [  NUM_CLASSES-1:0] class_free_any;
  logic     [INJECT_SLOT_W-1:0] inject_free_index;
  logic                         inject_free_any;
  logic     [       SLOT_W-1:0] arrival_slot;
  logic                         arrival_slot_found;
  logic                         arrival_space;

  // A prefetch goes to its own FIFO, never to a class queue or the bypass
  assign arrival_valid = slice_req.valid & ~slice_req.prefetch;
  assign arrival_req   = slice_req.req;

  // An unknown class code is served as bulk
  always_comb begin
    case (arrival_req.stamp.cfg.lat_class)
      CLASS_CRIT: arrival_class_onehot = 3'b001;
      CLASS_RT:   arrival_class_onehot = 3'b010;
      default:    arrival_class_onehot = 3'b100;
    endcase
  end


  /* verilator lint_off PINCONNECTEMPTY */
  // Only the index of the free slot is needed.
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class_free
    mnd_prio_enc #(
        .N(CLASS_SLOTS)
    ) u_free (
        .bits  (is_free[c*CLASS_SLOTS+:CLASS_SLOTS]),
        .onehot(),
        .index (class_free_index[c]),
        .valid (class_free_any[c])
    );
  end

  mnd_prio_enc #(
      .N(INJECT_SLOTS)
  ) u_inject_free (
      .bits  (is_free[REQ_SLOTS+:INJECT_SLOTS]),
      .onehot(),
      .index (inject_free_index),
      .valid (inject_free_any)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_comb begin
    arrival_slot       = '0;
    arrival_slot_found = 1'b0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (arrival_class_onehot[c]) begin
        arrival_slot       = SLOT_W'(c * CLASS_SLOTS) + SLOT_W'(class_free_index[c]);
        arrival_slot_found = class_free_any[c];
      end
    end
  end

  assign arrival_space = arrival_req.write ? wr_space[arrival_req.port] :
      rd_space[arrival_req.port];

  // ==========================================================================
  // Injected operations
  // ==========================================================================
  logic        [INJECTORS-1:0] inject_valid;
  mnd_inject_t                 inject_op          [INJECTORS];
  logic        [INJECTORS-1:0] inject_grant;
  logic                        inject_accept;
  mnd_inject_t                 inject_accepted_op;
  logic        [   SLOT_W-1:0] inject_slot;

  assign inject_valid = {
    sweep.valid, maint.valid, scrub.valid, fixup_darray.valid, fixup_mshr.valid
  };
  assign inject_op[0] = fixup_mshr.op;
  assign inject_op[1] = fixup_darray.op;
  assign inject_op[2] = scrub.op;
  assign inject_op[3] = maint.op;
  assign inject_op[4] = sweep.op;

  /* verilator lint_off PINCONNECTEMPTY */
  // One injected operation is accepted per cycle, round robin over the ports;
  // the one-hot grant steers the muxes, so the index is not used.
  mnd_rr_arb #(
      .N(INJECTORS)
  ) u_inject_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (inject_valid & {INJECTORS{inject_free_any}}),
      .advance    (inject_accept),
      .grant      (inject_grant),
      .grant_index(),
      .any        (inject_accept)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign inject_slot = SLOT_W'(REQ_SLOTS) + SLOT_W'(inject_free_index);

  // An operation's wait starts when it is offered, not when a slot takes it,
  // so each port counts its offer time and hands it to the slot.
  logic [WAIT_W-1:0] offer_wait_q      [INJECTORS];
  logic [WAIT_W-1:0] inject_offer_wait;

  for (genvar k = 0; k < INJECTORS; k++) begin : g_offer_wait
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        offer_wait_q[k] <= '0;
      end else if (!inject_valid[k] || inject_grant[k]) begin
        offer_wait_q[k] <= '0;
      end else if (offer_wait_q[k] != AGED) begin
        offer_wait_q[k] <= offer_wait_q[k] + 1'b1;
      end
    end
  end

  // Grant-selected offer, as a one-hot mux so no index passes the ports
  always_comb begin
    inject_accepted_op = '0;
    inject_offer_wait  = '0;
    for (int k = 0; k < INJECTORS; k++) begin
      inject_accepted_op = inject_accepted_op |
          ({$bits(mnd_inject_t) {inject_grant[k]}} & inject_op[k]);
      inject_offer_wait = inject_offer_wait | ({WAIT_W{inject_grant[k]}} & offer_wait_q[k]);
    end
  end

  assign fixup_mshr.ready = inject_grant[0];
  assign fixup_darray.ready = inject_grant[1];
  assign scrub.ready = inject_grant[2];
  assign maint.ready = inject_grant[3];
  assign sweep.ready = inject_grant[4];

  // ==========================================================================
  // Prefetch FIFO
  // ==========================================================================
  logic     prefetch_valid;
  mnd_req_t prefetch_req;
  logic     prefetch_issue;

  mnd_sched_prefetch #(
      .NUM_PORTS(NUM_PORTS)
  ) u_prefetch (
      .clk          (clk),
      .rst_n        (rst_n),
      .arrival_valid(slice_req.valid & slice_req.prefetch),
      .arrival_req  (slice_req.req),
      .head_valid   (prefetch_valid),
      .head_req     (prefetch_req),
      .head_issue   (prefetch_issue),
      .pf_credit    (slice_req.pf_credit),
      .pf_timeout   (pf_timeout),
      .pf_gen_held  (pf_gen_held)
  );

  // ==========================================================================
  // Issue
  // ==========================================================================
  // The pool pick is chosen one cycle ahead and registered, so the set that
  // reaches the tag arrays in S1 comes from flops. An arrival into empty
  // queues overtakes the registered pick when its level is higher. Only the
  // fields that issue needs early are registered with the pick; the rest of
  // the record is read from the slot in the issue cycle, on its way to S2.
  logic                               pick_valid_q;
  logic             [     SLOT_W-1:0] pick_slot_q;
  mnd_sched_level_e                   pick_level_q;
  logic                               pick_queued_q;
  logic                               pick_injected_q;
  logic             [NUM_CLASSES-1:0] pick_class_q;
  mnd_op_e                            pick_op;
  logic             [     PORT_W-1:0] pick_port_q;
  logic                               pick_write_q;
  logic             [      SET_W-1:0] pick_set_q;
  mnd_req_t                           pick_req;
  mnd_inject_t                        pick_inject;

  logic                               pick_space;
  logic                               pick_ok;
  logic                               bypass;
  logic                               issue_pick;
  logic                               issue_valid;
  logic             [      SLOTS-1:0] issue_onehot;
  logic             [      SLOTS-1:0] pick_onehot_q;

  assign pick_space = pick_injected_q | (pick_write_q ? wr_space[pick_port_q] :
      rd_space[pick_port_q]);
  assign pick_ok = pick_valid_q & pipe.init_done & pick_space &
      (~pick_queued_q | pick_injected_q | |(pick_class_q & hold_ok));
  // Empty-queue bypass. Whether an arrival of each class would overtake the
  // registered pick is found from the slice's own registers, so the request
  // from the router only selects its class and its response space.
  localparam mnd_sched_level_e CLASS_LEVEL[NUM_CLASSES] = '{LEVEL_CRIT, LEVEL_RT, LEVEL_BULK};

  logic [NUM_CLASSES-1:0] class_bypass_ok;

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class_bypass
    assign class_bypass_ok[c] = hold_ok[c] & ~class_queued[c] &
        (~pick_ok | (CLASS_LEVEL[c] < pick_level_q));
  end

  assign bypass = arrival_valid & pipe.init_done & arrival_space &
      |(arrival_class_onehot & class_bypass_ok);
  assign issue_pick = pick_ok & ~bypass;

  // The prefetch is the last choice of the pick. A cycle whose registered
  // pick found no eligible slot at any level is left to the FIFO head, and
  // only an arrival's bypass can still take it.
  assign prefetch_issue = ~pick_valid_q & prefetch_valid & pipe.init_done & ~bypass;
  assign issue_valid = bypass | issue_pick | prefetch_issue;

  for (genvar i = 0; i < SLOTS; i++) begin : g_issue_onehot
    assign issue_onehot[i] = issue_pick & pick_onehot_q[i];
  end

  // The set's last gate is copied for every macro row of the tag store, so
  // the inputs of that gate are kept and the copies stop there.
  (* keep *)
  logic             issue_bypass;
  (* keep *)
  logic [SET_W-1:0] issue_arrival_set;
  (* keep *)
  logic [SET_W-1:0] issue_pool_set;

  assign issue_bypass      = bypass;
  assign issue_arrival_set = arrival_req.line[SET_W-1:0];
  assign issue_pool_set    = pick_valid_q ? pick_set_q : prefetch_req.line[SET_W-1:0];

  // Picked record, read by the registered one-hot. Without a pick the
  // one-hot is empty and the prefetch head fills the request.
  always_comb begin
    pick_req    = {$bits(mnd_req_t) {~pick_valid_q & prefetch_valid}} & prefetch_req;
    pick_inject = '0;
    for (int i = 0; i < REQ_SLOTS; i++) begin
      pick_req = pick_req | ({$bits(mnd_req_t) {pick_onehot_q[i]}} & req_q[i]);
    end
    for (int i = 0; i < INJECT_SLOTS; i++) begin
      pick_inject = pick_inject |
          ({$bits(mnd_inject_t) {pick_onehot_q[REQ_SLOTS+i]}} & inject_q[i]);
    end
  end

  assign pipe.issue_valid = issue_valid;
  assign pipe.issue_slot = bypass ? arrival_slot : pick_slot_q;
  assign pick_op = ~pick_valid_q ? OP_PREFETCH : pick_injected_q ? pick_inject.op :
      (pick_write_q ? OP_WRITE : OP_READ);

  assign pipe.issue_op = bypass ? (arrival_req.write ? OP_WRITE : OP_READ) : pick_op;
  assign pipe.issue_set = issue_bypass ? issue_arrival_set : issue_pool_set;
  assign pipe.issue_req = bypass ? arrival_req : pick_req;
  assign pipe.issue_inject = bypass ? '0 : pick_inject;

  // Response space taken at issue
  assign rsp_credit.take_valid = bypass | (issue_pick & ~pick_injected_q);
  assign rsp_credit.take_port = bypass ? arrival_req.port : pick_port_q;
  assign rsp_credit.take_read = bypass ? ~arrival_req.write : ~pick_write_q;

  // ==========================================================================
  // Next pick
  // ==========================================================================
  logic [SLOTS-1:0]             can_issue;
  logic [SLOTS-1:0]             next_onehot;
  logic [SLOTS-1:0]             replay_pick;
  logic [SLOTS-1:0]             slot_write;
  logic [SLOTS-1:0][PORT_W-1:0] slot_port;
  logic [SLOTS-1:0][ SET_W-1:0] slot_set;

  for (genvar i = 0; i < SLOTS; i++) begin : g_issue_fields
    if (i < REQ_SLOTS) begin : g_request
      assign slot_write[i] = req_q[i].write;
      assign slot_port[i]  = req_q[i].port;
      assign slot_set[i]   = req_q[i].line[SET_W-1:0];
    end else begin : g_injected
      assign slot_write[i] = 1'b0;
      assign slot_port[i]  = '0;
      assign slot_set[i]   = inject_q[i-REQ_SLOTS].set;
    end
  end

  mnd_sched_pick #(
      .SLOTS       (SLOTS),
      .CLASS_SLOTS (CLASS_SLOTS),
      .INJECT_SLOTS(INJECT_SLOTS)
  ) u_pick (
      .clk            (clk),
      .rst_n          (rst_n),
      .is_aged        (is_aged),
      .is_queued      (is_queued),
      .is_replay      (replay_pick),
      .is_woken       (is_woken),
      .is_fixup       (is_fixup),
      .space_ok       (space_ok_q),
      .hold_ok        (hold_ok),
      .older          (older),
      .slot_write     (slot_write),
      .slot_port      (slot_port),
      .slot_set       (slot_set),
      .issue_pick     (issue_pick),
      .can_issue      (can_issue),
      .next_onehot    (next_onehot),
      .pick_valid_q   (pick_valid_q),
      .pick_onehot_q  (pick_onehot_q),
      .pick_slot_q    (pick_slot_q),
      .pick_level_q   (pick_level_q),
      .pick_queued_q  (pick_queued_q),
      .pick_injected_q(pick_injected_q),
      .pick_class_q   (pick_class_q),
      .pick_port_q    (pick_port_q),
      .pick_write_q   (pick_write_q),
      .pick_set_q     (pick_set_q)
  );

  // ==========================================================================
  // Allocation and slot updates
  // ==========================================================================
  logic [SLOTS-1:0] arrival_onehot;
  logic [SLOTS-1:0] inject_onehot;
  logic [SLOTS-1:0] decide_onehot;
  logic             wake_q;
  logic             wake_late_q;
  logic             internal_wake_q;
  logic             wake_now;
  logic             wake_recent;
  logic             internal_wake;

  // A prefetch holds no slot, and S5 of a prefetch must change none. Its
  // issue is followed down to S5 and any decision there is ignored, because
  // the slot number it carried is not its own.
  localparam int unsigned ISSUE_TO_S5 = 4;

  logic [ISSUE_TO_S5-1:0] prefetch_stage_q;
  logic                   decide_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prefetch_stage_q <= '0;
    end else begin
      prefetch_stage_q <= {prefetch_stage_q[ISSUE_TO_S5-2:0], prefetch_issue};
    end
  end

  assign decide_valid = pipe.decide_valid & ~prefetch_stage_q[ISSUE_TO_S5-1];

  for (genvar i = 0; i < SLOTS; i++) begin : g_alloc_onehot
    assign arrival_onehot[i] = arrival_valid & arrival_slot_found & (arrival_slot == SLOT_W'(i));
    assign inject_onehot[i]  = inject_accept & (inject_slot == SLOT_W'(i));
    assign decide_onehot[i]  = decide_valid & (pipe.decide_slot == SLOT_W'(i));
  end

  assign alloc_onehot = arrival_onehot | inject_onehot;

  // A replay decided in S5 is a candidate of the next pick already, so the
  // replay loop stays at five cycles. A loop of six phase-locked with the
  // data array's releases and starved a replayed hit behind a full in-flight
  // table for over 80 cycles.
  assign replay_pick  = is_replay | (decide_onehot & {SLOTS{pipe.decide_replay}});

  // Space of each slot for the next pick
  for (genvar i = 0; i < SLOTS; i++) begin : g_space
    if (i < REQ_SLOTS) begin : g_request
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          space_ok_q[i] <= 1'b0;
        end else if (arrival_onehot[i]) begin
          space_ok_q[i] <= arrival_space;
        end else begin
          space_ok_q[i] <= req_q[i].write ? wr_space[req_q[i].port] : rd_space[req_q[i].port];
        end
      end
    end else begin : g_injected
      assign space_ok_q[i] = 1'b1;
    end
  end

  // A request parked while a wake is under way must not miss it, so a park
  // applied in the cycle of a wake or the two after goes straight to woken.
  // The decision was made a cycle before it is applied, and a wake in that
  // cycle found the slot still issued.
  assign wake_now = pipe.wake | internal_wake_q;
  assign wake_recent = wake_now | wake_q | wake_late_q;

  // A woken request that leaves the park group releases the requests parked
  // behind its line, so it wakes the park queue once more.
  always_comb begin
    internal_wake = 1'b0;
    for (int i = 0; i < SLOTS; i++) begin
      if (decide_onehot[i] && state_q[i] == SLOT_WOKEN_ISSUED && !pipe.decide_park) begin
        internal_wake = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wake_q          <= 1'b0;
      wake_late_q     <= 1'b0;
      internal_wake_q <= 1'b0;
    end else begin
      wake_q          <= wake_now;
      wake_late_q     <= wake_q;
      internal_wake_q <= internal_wake;
    end
  end

  for (genvar i = 0; i < SLOTS; i++) begin : g_slot
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        state_q[i] <= SLOT_FREE;
        wait_q[i]  <= '0;
      end else begin
        if (arrival_onehot[i]) begin
          state_q[i] <= bypass ? SLOT_ISSUED : SLOT_QUEUED;
          wait_q[i]  <= '0;
        end else if (inject_onehot[i]) begin
          state_q[i] <= SLOT_QUEUED;
          wait_q[i]  <= inject_offer_wait;
        end else if (issue_onehot[i]) begin
          case (state_q[i])
            SLOT_REPLAY: state_q[i] <= SLOT_REPLAY_ISSUED;
            SLOT_WOKEN:  state_q[i] <= SLOT_WOKEN_ISSUED;
            default:     state_q[i] <= SLOT_ISSUED;
          endcase
        end else if (decide_onehot[i]) begin
          if (pipe.decide_replay) begin
            state_q[i] <= SLOT_REPLAY;
          end else if (pipe.decide_park) begin
            state_q[i] <= wake_recent ? SLOT_WOKEN : SLOT_PARKED;
          end else begin
            state_q[i] <= SLOT_FREE;
          end
        end else if (wake_now && state_q[i] == SLOT_PARKED) begin
          state_q[i] <= SLOT_WOKEN;
        end

        if (is_queued[i] && !issue_onehot[i] && wait_q[i] != AGED) begin
          wait_q[i] <= wait_q[i] + 1'b1;
        end
      end
    end
  end

  // Class counters: queued waits for its first issue, held is issued and not
  // yet gone past S4
  logic [NUM_CLASSES-1:0] first_issue_class;
  logic [NUM_CLASSES-1:0] queued_class;
  logic [NUM_CLASSES-1:0] dequeued_class;
  logic [NUM_CLASSES-1:0] done_class;

  always_comb begin
    first_issue_class = '0;
    queued_class      = '0;
    dequeued_class    = '0;
    done_class        = '0;
    if (bypass) begin
      first_issue_class = arrival_class_onehot;
    end else if (issue_pick && pick_queued_q && !pick_injected_q) begin
      first_issue_class = pick_class_q;
      dequeued_class    = pick_class_q;
    end
    if (arrival_valid && arrival_slot_found && !bypass) begin
      queued_class = arrival_class_onehot;
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      done_class[c] = decide_valid & ~pipe.decide_replay & ~pipe.decide_park &
          |(decide_onehot & in_class[c]);
    end
  end

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class_count
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        held_q[c]   <= '0;
        queued_q[c] <= '0;
      end else begin
        held_q[c]   <= held_q[c] + HELD_W'(first_issue_class[c]) - HELD_W'(done_class[c]);
        queued_q[c] <= queued_q[c] + QUEUED_W'(queued_class[c]) - QUEUED_W'(dequeued_class[c]);
      end
    end
  end

  // Park reason. A maintenance visit parked for an MSHR is a waiter like a
  // request, so the freed MSHR goes to the oldest of them.
  logic [INJECT_SLOTS-1:0] inject_mshr_wait_q;
  logic [INJECT_SLOTS-1:0] inject_parked;

  for (genvar i = 0; i < INJECT_SLOTS; i++) begin : g_inject_park_reason
    assign inject_parked[i] = (state_q[REQ_SLOTS+i] == SLOT_PARKED) |
        (state_q[REQ_SLOTS+i] == SLOT_WOKEN) | (state_q[REQ_SLOTS+i] == SLOT_WOKEN_ISSUED);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        inject_mshr_wait_q[i] <= 1'b0;
      end else if (decide_onehot[REQ_SLOTS+i] && pipe.decide_park) begin
        inject_mshr_wait_q[i] <= pipe.decide_park_mshr;
      end
    end
  end

  for (genvar i = 0; i < REQ_SLOTS; i++) begin : g_park_reason
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        mshr_wait_q[i] <= 1'b0;
      end else if (decide_onehot[i] && pipe.decide_park) begin
        mshr_wait_q[i] <= pipe.decide_park_mshr;
      end
    end
  end

  // Records
  for (genvar i = 0; i < REQ_SLOTS; i++) begin : g_req_record
    always_ff @(posedge clk) begin
      if (arrival_onehot[i]) begin
        req_q[i] <= arrival_req;
      end
    end
  end

  for (genvar i = 0; i < INJECT_SLOTS; i++) begin : g_inject_record
    always_ff @(posedge clk) begin
      if (inject_onehot[REQ_SLOTS+i]) begin
        inject_q[i] <= inject_accepted_op;
      end
    end
  end

  // ==========================================================================
  // Credits to the router
  // ==========================================================================
  // A credit returns when a queue place empties, which is at the first issue.
  logic [NUM_CLASSES-1:0] credit_q;
  logic [NUM_CLASSES-1:0] credit_next;

  always_comb begin
    credit_next = '0;
    if (bypass) begin
      credit_next = arrival_class_onehot;
    end else if (issue_pick && pick_queued_q && !pick_injected_q) begin
      credit_next = pick_class_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credit_q <= '0;
    end else begin
      credit_q <= credit_next;
    end
  end

  assign slice_req.credit = credit_q;

  // ==========================================================================
  // S3 probe, S4 answers and write data
  // ==========================================================================
  logic [REQ_SLOTS-1:0][LINE_ADDR_W-1:0] slot_line;

  for (genvar i = 0; i < REQ_SLOTS; i++) begin : g_slot_line
    assign slot_line[i] = req_q[i].line;
  end

  mnd_sched_probe #(
      .SLOTS       (SLOTS),
      .REQ_SLOTS   (REQ_SLOTS),
      .INJECT_SLOTS(INJECT_SLOTS)
  ) u_probe (
      .clk             (clk),
      .rst_n           (rst_n),
      .pipe            (pipe),
      .older           (older),
      .slot_line       (slot_line),
      .replay_marked   (replay_marked),
      .park_marked     (park_marked),
      .mshr_wait       (mshr_wait_q),
      .inject_parked   (inject_parked),
      .inject_mshr_wait(inject_mshr_wait_q),
      .decide_onehot   (decide_onehot),
      .wdata_write     (arrival_valid & arrival_slot_found & arrival_req.write),
      .wdata_slot      (arrival_slot),
      .wdata           (slice_req.wdata)
  );

endmodule

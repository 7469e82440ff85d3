// ============================================================================
// mnd_pa_rob.sv : read reorder buffer and R channel
// ============================================================================

module mnd_pa_rob
  import mnd_pkg::*;
#(
    parameter int unsigned TXN_W = 6
) (
    input logic clk,
    input logic rst_n,

    // Slot reservation by the splitter
    output logic                           alloc_ready,
    output logic       [        ROB_W-1:0] alloc_slot,
    input  logic                           alloc_valid,
    input  logic       [       S_ID_W-1:0] alloc_id,
    input  logic       [        TXN_W-1:0] alloc_txn,
    input  logic       [LINE_OFFSET_W-1:0] alloc_offset,
    input  logic       [        LEN_W-1:0] alloc_left,
    input  mnd_burst_e                     alloc_mode,
    input  logic       [       SIZE_W-1:0] alloc_size,
    input  logic       [LINE_OFFSET_W-1:0] alloc_wrap_mask,
    input  logic                           alloc_last,

    // Line data from the router
    input  logic       rsp_valid,
    output logic       rsp_ready,
    input  mnd_rdata_t rsp_beat,

    // AXI R channel
    output logic [S_ID_W-1:0] s_rid,
    output logic [DATA_W-1:0] s_rdata,
    output logic [       1:0] s_rresp,
    output logic              s_rlast,
    output logic              s_rvalid,
    input  logic              s_rready,

    // Transaction finished with its RLAST handshake
    output logic             retire_valid,
    output logic [TXN_W-1:0] retire_txn
);

  // ==========================================================================
  // Types and sizes
  // ==========================================================================
  localparam int unsigned SLOTS = ROB_LINES;
  localparam int unsigned RAM_DEPTH = ROB_LINES * BEATS;
  localparam int unsigned RAM_WIDTH = DATA_W + 2;
  localparam int unsigned OUT_DEPTH = 3;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  // Everything the R engine needs to walk one line segment
  typedef struct packed {
    logic [S_ID_W-1:0]        id;
    logic [TXN_W-1:0]         txn;
    logic [LINE_OFFSET_W-1:0] offset;
    logic [LEN_W-1:0]         left;
    mnd_burst_e               mode;
    logic [SIZE_W-1:0]        size;
    logic [LINE_OFFSET_W-1:0] wrap_mask;
    logic                     last;
  } segment_t;

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [1:0]        resp;
    logic [S_ID_W-1:0] id;
    logic              last;
    logic [TXN_W-1:0]  txn;
  } beat_out_t;

  // ==========================================================================
  // Slot table
  // ==========================================================================
  // Slots of one AXI ID form a list in issue order. head marks the oldest
  // slot of its ID, the only one whose beats may be returned. Each slot
  // behind a head keeps its predecessor, so the successor of a slot is found
  // by compares rather than by a read at that slot.
  logic     [SLOTS-1:0] busy_q;
  logic     [SLOTS-1:0] head_q;
  logic     [SLOTS-1:0] has_next_q;
  logic     [ROB_W-1:0] prev_q        [SLOTS];
  logic     [BEATS-1:0] arrived_q     [SLOTS];
  segment_t             segment_q     [SLOTS];

  logic     [SLOTS-1:0] first_arrived;
  logic     [SLOTS-1:0] arrive_onehot;
  logic     [SLOTS-1:0] arrive_first;

  for (genvar s = 0; s < SLOTS; s++) begin : g_first
    assign first_arrived[s] = arrived_q[s][segment_q[s].offset[LINE_OFFSET_W-1]];
    assign arrive_onehot[s] = rsp_valid & (rsp_beat.tag == ROB_W'(s));
    assign arrive_first[s]  = arrive_onehot[s] &
        (segment_q[s].offset[LINE_OFFSET_W-1] == rsp_beat.beat);
  end

  // A finished segment reaches the busy and head flags one cycle late, from
  // a register, which keeps the arriving beat off the flag update. Until
  // then the flags are read through the pending free and promotion, which
  // are decoded before their registers so that the slot pick starts from
  // flops.
  logic [SLOTS-1:0] free_onehot_q;
  logic [SLOTS-1:0] promote_match_q;
  logic [SLOTS-1:0] promote_onehot;
  logic [SLOTS-1:0] busy;
  logic [SLOTS-1:0] head;

  for (genvar s = 0; s < SLOTS; s++) begin : g_done
    assign promote_onehot[s] = promote_match_q[s] & busy_q[s] & ~head_q[s];
    assign busy[s]           = busy_q[s] & ~free_onehot_q[s];
    assign head[s]           = (head_q[s] | promote_onehot[s]) & ~free_onehot_q[s];
  end

  // ==========================================================================
  // Reservation
  // ==========================================================================
  // The slot is handed out at once, but the slot table takes the reservation
  // a cycle later from a register, which keeps the burst split off the table
  // update. No line data can come back for a slot that early.
  logic     [SLOTS-1:0] alloc_onehot;
  logic                 alloc_fire;
  logic     [SLOTS-1:0] tail_hit;
  logic                 tail_any;
  logic     [ROB_W-1:0] tail_slot;
  segment_t             alloc_segment;
  logic                 pend_valid_q;
  logic     [SLOTS-1:0] pend_onehot_q;
  segment_t             pend_segment_q;
  logic     [SLOTS-1:0] taken;

  assign taken = busy_q | ({SLOTS{pend_valid_q}} & pend_onehot_q);

  mnd_prio_enc #(
      .N(SLOTS)
  ) u_free_slot (
      .bits  (~taken),
      .onehot(alloc_onehot),
      .index (alloc_slot),
      .valid (alloc_ready)
  );

  assign alloc_fire = alloc_valid & alloc_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pend_valid_q <= 1'b0;
    end else begin
      pend_valid_q <= alloc_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_fire) begin
      pend_onehot_q  <= alloc_onehot;
      pend_segment_q <= alloc_segment;
    end
  end

  // The tail of the same ID gets the new slot as its successor. A tail that
  // finishes in this cycle still links it, and its pending free promotes the
  // new slot in the next cycle.
  for (genvar s = 0; s < SLOTS; s++) begin : g_tail
    assign tail_hit[s] = busy[s] & ~has_next_q[s] & (segment_q[s].id == pend_segment_q.id);
  end

  assign tail_any = |tail_hit;

  mnd_onehot_to_bin #(
      .N(SLOTS)
  ) u_tail_slot (
      .onehot(tail_hit),
      .index (tail_slot)
  );

  assign alloc_segment.id        = alloc_id;
  assign alloc_segment.txn       = alloc_txn;
  assign alloc_segment.offset    = alloc_offset;
  assign alloc_segment.left      = alloc_left;
  assign alloc_segment.mode      = alloc_mode;
  assign alloc_segment.size      = alloc_size;
  assign alloc_segment.wrap_mask = alloc_wrap_mask;
  assign alloc_segment.last      = alloc_last;

  // ==========================================================================
  // Output queue and RAM read in flight
  // ==========================================================================
  logic                        out_push;
  beat_out_t                   out_push_data;
  logic                        out_valid;
  beat_out_t                   out_head;
  logic      [OUT_COUNT_W-1:0] out_count;
  logic                        out_empty;
  logic                        out_full;
  logic                        out_push_ready;
  logic                        out_idle;
  logic                        out_space;

  logic                        inflight_q;
  logic      [     S_ID_W-1:0] inflight_id_q;
  logic                        inflight_last_q;
  logic      [      TXN_W-1:0] inflight_txn_q;

  assign out_idle = out_empty & ~inflight_q;
  assign out_space = ((OUT_COUNT_W + 1)'(out_count) + (OUT_COUNT_W + 1)'(inflight_q)) <
      (OUT_COUNT_W + 1)'(OUT_DEPTH);

  // ==========================================================================
  // Segment in service
  // ==========================================================================
  logic                         seg_valid_q;
  logic     [        ROB_W-1:0] seg_slot_q;
  segment_t                     seg_q;

  logic     [        ROB_W-1:0] arrive_slot;
  segment_t                     arrive_segment;
  logic     [        SLOTS-1:0] ready_base;
  logic                         bypass_start;
  logic                         bypass_hit;
  logic                         bypass;
  logic                         ram_issue;
  logic                         issue;
  logic                         finish;
  logic     [        ROB_W-1:0] view_slot;
  segment_t                     view;
  logic                         view_beat;
  logic                         view_left_zero;
  logic     [LINE_OFFSET_W-1:0] step_offset;
  logic     [LINE_OFFSET_W-1:0] next_offset;
  logic     [        LEN_W-1:0] next_left;

  assign arrive_slot    = rsp_beat.tag;
  assign arrive_segment = segment_q[arrive_slot];

  // Each slot's answers for its first beat are prepared from the slot table,
  // so the arriving tag only selects them and the step and length compare
  // stay off the path from the router's beat register.
  logic [        SLOTS-1:0] slot_left_zero;
  logic [LINE_OFFSET_W-1:0] slot_step_offset[SLOTS];
  logic [        LEN_W-1:0] slot_next_left  [SLOTS];

  for (genvar s = 0; s < SLOTS; s++) begin : g_first_step
    assign slot_left_zero[s] = (segment_q[s].left == '0);
    assign slot_next_left[s] = segment_q[s].left - 1'b1;

    mnd_pa_step u_first_step (
        .offset     (segment_q[s].offset),
        .size       (segment_q[s].size),
        .mode       (segment_q[s].mode),
        .wrap_mask  (segment_q[s].wrap_mask),
        .next_offset(slot_step_offset[s])
    );
  end

  // The slot in service is also kept one-hot, and all zero while no segment
  // is in service, so the pick masks it without a compare.
  logic [SLOTS-1:0] seg_onehot_q;

  for (genvar s = 0; s < SLOTS; s++) begin : g_ready
    assign ready_base[s] = busy[s] & head[s] & first_arrived[s] & ~seg_onehot_q[s];
  end

  // Empty-ROB bypass: the beat arriving now is the first one its ID owes,
  // and nothing else is waiting to go out. The slot and idle conditions come
  // from open_q and quiet_q (below), so the arriving tag only selects flops.
  logic [SLOTS-1:0] open_q;
  logic             quiet_q;

  assign bypass_start = ~seg_valid_q & quiet_q & out_idle & rsp_valid & open_q[arrive_slot] &
      (arrive_segment.offset[LINE_OFFSET_W-1] == rsp_beat.beat);

  assign view_slot = seg_valid_q ? seg_slot_q : arrive_slot;
  assign view = seg_valid_q ? seg_q : arrive_segment;
  assign view_beat = view.offset[LINE_OFFSET_W-1];

  assign bypass_hit = seg_valid_q & rsp_valid & out_idle & (rsp_beat.tag == seg_slot_q) &
      (rsp_beat.beat == view_beat);
  assign bypass = bypass_hit | bypass_start;
  assign ram_issue = seg_valid_q & arrived_q[seg_slot_q][view_beat] & out_space;
  assign issue = bypass | ram_issue;
  assign view_left_zero = seg_valid_q ? (seg_q.left == '0) : slot_left_zero[arrive_slot];
  assign finish = issue & view_left_zero;

  mnd_pa_step u_step (
      .offset     (seg_q.offset),
      .size       (seg_q.size),
      .mode       (seg_q.mode),
      .wrap_mask  (seg_q.wrap_mask),
      .next_offset(step_offset)
  );

  assign next_offset = seg_valid_q ? step_offset : slot_step_offset[arrive_slot];
  assign next_left   = seg_valid_q ? seg_q.left - 1'b1 : slot_next_left[arrive_slot];

  // ==========================================================================
  // Next segment
  // ==========================================================================
  // When a slot finishes, its successor of the same ID may follow in the next
  // cycle, so it counts as head already. The successor of the segment in
  // service is offered to the pick whether or not the segment finishes now,
  // which keeps the arriving beat off the pick; load uses the pick only at a
  // finish.
  //
  // The successor compare is registered, so the pick starts from flops. In
  // the first cycle of a segment the register still describes the one
  // before, so no successor is offered then, and a slot allocated at that
  // edge has no beat yet. The successor then waits for its head flag.
  // seg_settled_q marks a segment in service past its first cycle. It is
  // set from the segment that stays in service, neither loaded nor finished,
  // so the pick sees one flop rather than two.
  logic [SLOTS-1:0] successor;
  logic [SLOTS-1:0] successor_q;
  logic             seg_settled_q;
  logic [SLOTS-1:0] chain;
  logic [SLOTS-1:0] ready_select;
  logic [SLOTS-1:0] select_onehot;
  logic [ROB_W-1:0] select_slot;
  logic             select_any;
  logic             load;

  for (genvar s = 0; s < SLOTS; s++) begin : g_chain
    assign successor[s] = ~head[s] & (prev_q[s] == seg_slot_q);
    assign chain[s] = seg_settled_q & successor_q[s] & busy[s] & first_arrived[s];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      successor_q   <= '0;
      seg_settled_q <= 1'b0;
    end else begin
      successor_q   <= successor;
      seg_settled_q <= seg_valid_q & ~load & ~finish;
    end
  end

  // Pending free and promotion. A slot allocated in this cycle takes the
  // tail's slot as its predecessor at the same edge.
  logic [SLOTS-1:0] free_next;
  logic [SLOTS-1:0] promote_next;
  logic             tail_finish;

  assign tail_finish = (tail_slot == view_slot);

  for (genvar s = 0; s < SLOTS; s++) begin : g_done_next
    assign free_next[s] = finish & (view_slot == ROB_W'(s));
    assign promote_next[s] = finish &
        ((pend_valid_q & pend_onehot_q[s]) ? tail_finish : (prev_q[s] == view_slot));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_onehot_q   <= '0;
      promote_match_q <= '0;
    end else begin
      free_onehot_q   <= free_next;
      promote_match_q <= promote_next;
    end
  end

  assign ready_select = ready_base | chain;

  // ==========================================================================
  // Bypass flags
  // ==========================================================================
  // open_q marks the slots that will be busy and head of their ID in the next
  // cycle, and quiet_q says that no slot will be ready to load. Both are set
  // from this cycle's flags and the arriving beat's slot compare, not from
  // the bypass, so they leave out what a beat may change. A first owed beat
  // that arrives outside the segment in service closes its slot and clears
  // quiet_q for a cycle, since it may be bypassed and finish, or make its
  // slot ready. A successor of the segment in service counts as open,
  // because a finish promotes it. If the segment does not finish, it blocks
  // the bypass itself. A beat that these flags hold back goes out through
  // the RAM, as it does while the output queue is busy.
  logic [SLOTS-1:0] open_next;
  logic             quiet_next;

  for (genvar s = 0; s < SLOTS; s++) begin : g_open
    assign open_next[s] = (busy[s] & head[s] & ~seg_onehot_q[s] & ~arrive_first[s]) |
        (pend_valid_q & pend_onehot_q[s] & ~tail_any) | (seg_valid_q & successor[s] & busy[s]);
  end

  assign quiet_next = ~|ready_base & ~(seg_valid_q & |(successor & busy & first_arrived)) &
      ~|(arrive_first & ~seg_onehot_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q  <= '0;
      quiet_q <= 1'b0;
    end else begin
      open_q  <= open_next;
      quiet_q <= quiet_next;
    end
  end

  mnd_rr_arb #(
      .N(SLOTS)
  ) u_select (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (ready_select),
      .advance    (load),
      .grant      (select_onehot),
      .grant_index(select_slot),
      .any        (select_any)
  );

  assign load = select_any & (~seg_valid_q | finish);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seg_valid_q <= 1'b0;
    end else if (load) begin
      seg_valid_q <= 1'b1;
    end else if (finish) begin
      seg_valid_q <= 1'b0;
    end else if (bypass_start) begin
      seg_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seg_onehot_q <= '0;
    end else if (load) begin
      seg_onehot_q <= select_onehot;
    end else if (finish) begin
      seg_onehot_q <= '0;
    end else if (bypass_start) begin
      seg_onehot_q <= SLOTS'(1) << arrive_slot;
    end
  end

  // Segment of the picked slot, by its one-hot grant
  segment_t select_segment;

  always_comb begin
    select_segment = '0;
    for (int s = 0; s < SLOTS; s++) begin
      select_segment = select_segment | ({$bits(segment_t) {select_onehot[s]}} & segment_q[s]);
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      seg_slot_q <= select_slot;
      seg_q      <= select_segment;
    end else if (issue) begin
      seg_slot_q   <= view_slot;
      seg_q        <= view;
      seg_q.offset <= next_offset;
      seg_q.left   <= next_left;
    end
  end

  // ==========================================================================
  // Slot state
  // ==========================================================================
  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    logic allocate;
    logic link;
    logic arrive;

    assign allocate = pend_valid_q & pend_onehot_q[s];
    assign link     = pend_valid_q & tail_hit[s];
    assign arrive   = arrive_onehot[s];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        busy_q[s]     <= 1'b0;
        head_q[s]     <= 1'b0;
        has_next_q[s] <= 1'b0;
        arrived_q[s]  <= '0;
      end else if (allocate) begin
        busy_q[s]     <= 1'b1;
        head_q[s]     <= ~tail_any;
        has_next_q[s] <= 1'b0;
        arrived_q[s]  <= '0;
      end else begin
        if (free_onehot_q[s]) begin
          busy_q[s] <= 1'b0;
          head_q[s] <= 1'b0;
        end
        if (promote_onehot[s]) begin
          head_q[s] <= 1'b1;
        end
        if (link) begin
          has_next_q[s] <= 1'b1;
        end
        if (arrive) begin
          arrived_q[s][rsp_beat.beat] <= 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (allocate) begin
        segment_q[s] <= pend_segment_q;
        prev_q[s]    <= tail_slot;
      end
    end
  end

  // ==========================================================================
  // Line data RAM
  // ==========================================================================
  logic [RAM_WIDTH-1:0] ram_rdata;

  assign rsp_ready = 1'b1;

  mnd_ram_1r1w #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(RAM_WIDTH)
  ) u_data (
      .clk  (clk),
      .ren  (ram_issue),
      .raddr({seg_slot_q, view_beat}),
      .rdata(ram_rdata),
      .wen  (rsp_valid),
      .waddr({rsp_beat.tag, rsp_beat.beat}),
      .wdata({rsp_beat.resp, rsp_beat.data})
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inflight_q <= 1'b0;
    end else begin
      inflight_q <= ram_issue;
    end
  end

  always_ff @(posedge clk) begin
    if (ram_issue) begin
      inflight_id_q   <= view.id;
      inflight_last_q <= finish & view.last;
      inflight_txn_q  <= view.txn;
    end
  end

  // ==========================================================================
  // R channel
  // ==========================================================================
  // A bypassed beat that is not taken at once waits in the output queue, so
  // RVALID and RDATA hold until RREADY.
  beat_out_t bypass_out;
  beat_out_t r_out;

  assign bypass_out.data = rsp_beat.data;
  assign bypass_out.resp = rsp_beat.resp;
  assign bypass_out.id   = view.id;
  assign bypass_out.last = finish & view.last;
  assign bypass_out.txn  = view.txn;

  always_comb begin
    if (inflight_q) begin
      out_push_data.data = ram_rdata[DATA_W-1:0];
      out_push_data.resp = ram_rdata[RAM_WIDTH-1:DATA_W];
      out_push_data.id   = inflight_id_q;
      out_push_data.last = inflight_last_q;
      out_push_data.txn  = inflight_txn_q;
    end else begin
      out_push_data = bypass_out;
    end
  end

  assign out_push = inflight_q | (bypass & ~s_rready);

  mnd_fifo #(
      .WIDTH($bits(beat_out_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(out_push),
      .push_ready(out_push_ready),
      .push_data (out_push_data),
      .pop_valid (out_valid),
      .pop_ready (s_rready),
      .pop_data  (out_head),
      .count     (out_count),
      .empty     (out_empty),
      .full      (out_full)
  );

  assign r_out        = out_valid ? out_head : bypass_out;
  assign s_rvalid     = rst_n & (out_valid | bypass);
  assign s_rid        = r_out.id;
  assign s_rdata      = r_out.data;
  assign s_rresp      = r_out.resp;
  assign s_rlast      = r_out.last;

  assign retire_valid = s_rvalid & s_rready & r_out.last;
  assign retire_txn   = r_out.txn;

  // ==========================================================================
  // Unused
  // ==========================================================================
  logic unused;
  assign unused = ^{out_push_ready, out_full, rsp_beat.port, rsp_beat.last};

endmodule

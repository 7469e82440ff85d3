// ============================================================================
// mnd_pa_write.sv : AW admission, W collection per line and B
// ============================================================================

module mnd_pa_write
  import mnd_pkg::*;
#(
    parameter int unsigned PORT_INDEX = 0
) (
    input logic           clk,
    input logic           rst_n,
          mnd_cfg_if.unit cfg,

    // AXI AW channel
    input  logic [ S_ID_W-1:0] s_awid,
    input  logic [ ADDR_W-1:0] s_awaddr,
    input  logic [  LEN_W-1:0] s_awlen,
    input  logic [ SIZE_W-1:0] s_awsize,
    input  logic [BURST_W-1:0] s_awburst,
    input  logic [  QOS_W-1:0] s_awqos,
    input  logic [ USER_W-1:0] s_awuser,
    input  logic               s_awvalid,
    output logic               s_awready,

    // AXI W channel
    input  logic [DATA_W-1:0] s_wdata,
    input  logic [STRB_W-1:0] s_wstrb,
    input  logic              s_wvalid,
    output logic              s_wready,

    // AXI B channel
    output logic [S_ID_W-1:0] s_bid,
    output logic [       1:0] s_bresp,
    output logic              s_bvalid,
    input  logic              s_bready,

    // Write line requests, one queue per latency class
    output logic       [NUM_CLASSES-1:0] line_valid,
    input  logic       [NUM_CLASSES-1:0] line_ready,
    output mnd_req_t                     line_req  [NUM_CLASSES],
    output mnd_wdata_t                   line_wdata[NUM_CLASSES],

    // Write acknowledgements from the router
    input  logic      ack_valid,
    output logic      ack_ready,
    input  mnd_wack_t ack,

    output logic old_gen_busy
);

  // ==========================================================================
  // Types and sizes
  // ==========================================================================
  localparam int unsigned TXN_W = WR_TXN_W;
  localparam int unsigned COUNT_W = $clog2(WR_TXNS + 1);
  localparam int unsigned ORDER_DEPTH = 6;
  localparam int unsigned LINE_QUEUE_DEPTH = 2;
  localparam int unsigned STASH_BIT = 3;
  localparam int unsigned READERS_LSB = 4;

  // AW payload as taken at the handshake, with its stamp and latency class
  typedef struct packed {
    logic [S_ID_W-1:0]  id;
    logic [ADDR_W-1:0]  addr;
    logic [LEN_W-1:0]   len;
    logic [SIZE_W-1:0]  size;
    logic [BURST_W-1:0] burst;
    logic [USER_W-1:0]  user;
    mnd_stamp_t         stamp;
    logic [CLASS_W-1:0] lat_class;
  } aw_reg_t;

  typedef struct packed {
    logic [S_ID_W-1:0]    id;
    logic [TXN_W-1:0]     txn;
    logic [ADDR_W-1:0]    addr;
    logic [LEN_W-1:0]     len;
    logic [SIZE_W-1:0]    size;
    logic [BURST_W-1:0]   burst;
    logic                 stash;
    logic [READERS_W-1:0] readers;
    logic [CLASS_W-1:0]   lat_class;
    mnd_stamp_t           stamp;
  } wtxn_t;

  typedef struct packed {
    mnd_req_t   req;
    mnd_wdata_t wdata;
  } line_entry_t;

  // ==========================================================================
  // Address register
  // ==========================================================================
  // AWREADY looks only at the register and the limits, never at the AW
  // payload. A transaction held by the class rule keeps the register, so no
  // later AW is taken until it leaves.
  logic                  aw_valid_q;
  aw_reg_t               aw_q;
  logic                  aw_fire;
  logic                  aw_admit;
  logic                  b_fire;
  logic    [COUNT_W-1:0] outstanding_q;

  assign s_awready = rst_n & cfg.accept & (outstanding_q < COUNT_W'(WR_TXNS)) &
      (~aw_valid_q | aw_admit);
  assign aw_fire = s_awvalid & s_awready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
    end else if (aw_fire) begin
      aw_valid_q <= 1'b1;
    end else if (aw_admit) begin
      aw_valid_q <= 1'b0;
    end
  end

  // The partition is looked up at the handshake and registered with the AW
  // payload, so that admission in the next cycle starts from flops.
  mnd_stamp_t               aw_stamp;
  logic       [CLASS_W-1:0] aw_lookup_class;

  mnd_pa_lookup #(
      .PORT_INDEX(PORT_INDEX)
  ) u_lookup (
      .cfg      (cfg),
      .part_id  (s_awuser[PART_ID_W-1:0]),
      .qos      (s_awqos),
      .gen      (cfg.gen),
      .stamp    (aw_stamp),
      .lat_class(aw_lookup_class)
  );

  always_ff @(posedge clk) begin
    if (aw_fire) begin
      aw_q.id        <= s_awid;
      aw_q.addr      <= s_awaddr;
      aw_q.len       <= s_awlen;
      aw_q.size      <= s_awsize;
      aw_q.burst     <= s_awburst;
      aw_q.user      <= s_awuser;
      aw_q.stamp     <= aw_stamp;
      aw_q.lat_class <= aw_lookup_class;
    end
  end

  // The register counts as outstanding, so the table always has an entry for it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else if (aw_fire && !b_fire) begin
      outstanding_q <= outstanding_q + 1'b1;
    end else if (b_fire && !aw_fire) begin
      outstanding_q <= outstanding_q - 1'b1;
    end
  end

  // ==========================================================================
  // Transaction table
  // ==========================================================================
  // Transactions of one ID are linked in AW order; head marks the one whose
  // B goes next.
  logic [    WR_TXNS-1:0] txn_valid_q;
  logic [    WR_TXNS-1:0] txn_gen_q;
  logic [    WR_TXNS-1:0] txn_head_q;
  logic [    WR_TXNS-1:0] txn_has_next_q;
  logic [    WR_TXNS-1:0] txn_issued_q;
  logic [     S_ID_W-1:0] txn_id_q         [WR_TXNS];
  logic [      TXN_W-1:0] txn_next_q       [WR_TXNS];
  logic [        LEN_W:0] txn_pending_q    [WR_TXNS];
  logic [            1:0] txn_resp_q       [WR_TXNS];
  logic [    CLASS_W-1:0] txn_class_q      [WR_TXNS];

  logic [    WR_TXNS-1:0] same_id;
  logic [    WR_TXNS-1:0] tail_hit;
  logic                   tail_any;
  logic                   conflict;
  logic [    WR_TXNS-1:0] free_onehot;
  logic [      TXN_W-1:0] free_index;
  logic                   free_any;
  logic [    WR_TXNS-1:0] b_free_onehot;
  logic [      TXN_W-1:0] b_txn_q;
  logic                   order_push_ready;

  // Same-ID class rule: wait while the ID is outstanding in another class.
  // The clash is found for every class, and the registered class then only
  // selects one.
  logic [    CLASS_W-1:0] aw_class;
  logic [NUM_CLASSES-1:0] clash_by_class;
  logic [NUM_CLASSES-1:0] aw_class_onehot;

  assign aw_class = aw_q.lat_class;

  for (genvar t = 0; t < WR_TXNS; t++) begin : g_match
    assign same_id[t]       = txn_valid_q[t] & (txn_id_q[t] == aw_q.id);
    assign b_free_onehot[t] = b_fire & (b_txn_q == TXN_W'(t));
    assign tail_hit[t]      = same_id[t] & ~txn_has_next_q[t] & ~b_free_onehot[t];
  end

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_clash
    logic [WR_TXNS-1:0] clash;

    for (genvar t = 0; t < WR_TXNS; t++) begin : g_entry
      assign clash[t] = same_id[t] & (txn_class_q[t] != CLASS_W'(c));
    end

    assign clash_by_class[c]  = |clash;
    assign aw_class_onehot[c] = (aw_class == CLASS_W'(c));
  end

  assign conflict = |(clash_by_class & aw_class_onehot);
  assign tail_any = |tail_hit;

  mnd_prio_enc #(
      .N(WR_TXNS)
  ) u_txn_free (
      .bits  (~txn_valid_q),
      .onehot(free_onehot),
      .index (free_index),
      .valid (free_any)
  );

  // ==========================================================================
  // Admission into the AW order queue
  // ==========================================================================
  wtxn_t                               aw_txn;
  wtxn_t                               order_head;
  logic                                order_valid;
  logic                                order_pop;
  logic  [$clog2(ORDER_DEPTH + 1)-1:0] order_count;
  logic                                order_empty;
  logic                                order_full;

  assign aw_txn.id = aw_q.id;
  assign aw_txn.txn = free_index;
  assign aw_txn.addr = aw_q.addr;
  assign aw_txn.len = aw_q.len;
  assign aw_txn.size = aw_q.size;
  assign aw_txn.burst = aw_q.burst;
  assign aw_txn.stash = aw_q.user[STASH_BIT];
  assign aw_txn.readers = aw_q.user[READERS_LSB+:READERS_W];
  assign aw_txn.lat_class = aw_class;
  assign aw_txn.stamp = aw_q.stamp;

  assign aw_admit = aw_valid_q & ~conflict & free_any & order_push_ready;

  mnd_fifo #(
      .WIDTH($bits(wtxn_t)),
      .DEPTH(ORDER_DEPTH)
  ) u_order (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(aw_admit),
      .push_ready(order_push_ready),
      .push_data (aw_txn),
      .pop_valid (order_valid),
      .pop_ready (order_pop),
      .pop_data  (order_head),
      .count     (order_count),
      .empty     (order_empty),
      .full      (order_full)
  );

  // ==========================================================================
  // W collection
  // ==========================================================================
  // W beats arrive in AW order. Each beat lands in the line buffer on its own
  // byte lanes, and a line request leaves with the last beat of its line.
  logic                           cursor_valid_q;
  logic       [       ADDR_W-1:0] cursor_addr_q;
  logic       [          LEN_W:0] cursor_remaining_q;
  logic       [          LEN_W:0] seg_pos_q;
  logic       [LINE_OFFSET_W-1:0] xfer_offset_q;
  logic       [       LINE_W-1:0] buffer_data_q;
  logic       [    LINE_BE_W-1:0] buffer_be_q;

  logic       [       ADDR_W-1:0] view_addr;
  logic       [          LEN_W:0] view_remaining;
  logic       [  LINE_ADDR_W-1:0] seg_line;
  logic       [        BEATS-1:0] seg_beats;
  logic       [          LEN_W:0] seg_count;
  logic                           seg_last;
  logic       [       ADDR_W-1:0] seg_next_addr;
  logic       [          LEN_W:0] seg_next_remaining;
  mnd_burst_e                     seg_step_mode;
  logic       [       SIZE_W-1:0] seg_step_size;
  logic       [LINE_OFFSET_W-1:0] seg_wrap_mask;

  logic                           seg_first;
  logic                           seg_end;
  logic       [LINE_OFFSET_W-1:0] xfer_offset;
  logic       [LINE_OFFSET_W-1:0] step_offset;
  logic       [  NUM_CLASSES-1:0] line_push_ready;
  logic                           line_room;
  logic                           w_fire;
  logic                           line_push;

  assign view_addr = cursor_valid_q ? cursor_addr_q : order_head.addr;
  assign view_remaining = cursor_valid_q ? cursor_remaining_q : (LEN_W + 1)'(order_head.len) + 1'b1;

  mnd_pa_burst u_burst (
      .addr          (view_addr),
      .remaining     (view_remaining),
      .size          (order_head.size),
      .burst         (order_head.burst),
      .len           (order_head.len),
      .line          (seg_line),
      .beats         (seg_beats),
      .count         (seg_count),
      .last          (seg_last),
      .next_addr     (seg_next_addr),
      .next_remaining(seg_next_remaining),
      .step_mode     (seg_step_mode),
      .step_size     (seg_step_size),
      .wrap_mask     (seg_wrap_mask)
  );

  assign seg_first   = (seg_pos_q == '0);
  assign seg_end     = (seg_pos_q == seg_count - 1'b1);
  assign xfer_offset = seg_first ? view_addr[LINE_OFFSET_W-1:0] : xfer_offset_q;

  mnd_pa_step u_step (
      .offset     (xfer_offset),
      .size       (seg_step_size),
      .mode       (seg_step_mode),
      .wrap_mask  (seg_wrap_mask),
      .next_offset(step_offset)
  );

  logic [NUM_CLASSES-1:0] order_class_onehot;

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_order_class
    assign order_class_onehot[c] = (order_head.lat_class == CLASS_W'(c));
  end

  assign line_room = |(order_class_onehot & line_push_ready);
  assign s_wready  = rst_n & order_valid & (~seg_end | line_room);
  assign w_fire    = s_wvalid & s_wready;
  assign line_push = w_fire & seg_end;
  assign order_pop = line_push & seg_last;

  // Byte lanes of this transfer
  // Lanes below the start address of an unaligned transfer are masked off.
  localparam int unsigned LANE_W = $clog2(STRB_W);

  logic [     LANE_W:0] size_bytes;
  logic [   LANE_W-1:0] lane_start;
  logic [   LANE_W-1:0] lane_aligned;
  logic [     LANE_W:0] lane_end;
  logic [   STRB_W-1:0] lane_mask;
  logic [   STRB_W-1:0] beat_enable;
  logic [LINE_BE_W-1:0] line_enable;
  logic [   LINE_W-1:0] beat_pair;
  logic [   LINE_W-1:0] merged_data;
  logic [LINE_BE_W-1:0] merged_be;

  assign size_bytes = (LANE_W + 1)'(1) << seg_step_size;
  assign lane_start = xfer_offset[LANE_W-1:0];
  assign lane_aligned = lane_start & ~LANE_W'(size_bytes - 1'b1);
  assign lane_end = (LANE_W + 1)'(lane_aligned) + size_bytes;
  assign lane_mask = ({STRB_W{1'b1}} << lane_start) & ~({STRB_W{1'b1}} << lane_end);

  assign beat_enable = s_wstrb & lane_mask;
  assign line_enable = xfer_offset[LINE_OFFSET_W-1] ? {beat_enable, {STRB_W{1'b0}}} :
      {{STRB_W{1'b0}}, beat_enable};
  assign beat_pair = {s_wdata, s_wdata};

  // Bytes never written in this line read as zero rather than stale data
  for (genvar b = 0; b < LINE_BE_W; b++) begin : g_merge
    always_comb begin
      if (line_enable[b]) begin
        merged_data[8*b+:8] = beat_pair[8*b+:8];
      end else if (buffer_be_q[b]) begin
        merged_data[8*b+:8] = buffer_data_q[8*b+:8];
      end else begin
        merged_data[8*b+:8] = 8'h00;
      end
    end
  end

  assign merged_be = buffer_be_q | line_enable;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cursor_valid_q <= 1'b0;
      seg_pos_q      <= '0;
      buffer_be_q    <= '0;
    end else if (w_fire) begin
      if (seg_end) begin
        cursor_valid_q <= ~seg_last;
        seg_pos_q      <= '0;
        buffer_be_q    <= '0;
      end else begin
        seg_pos_q   <= seg_pos_q + 1'b1;
        buffer_be_q <= merged_be;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (w_fire) begin
      if (seg_end) begin
        cursor_addr_q      <= seg_next_addr;
        cursor_remaining_q <= seg_next_remaining;
      end else begin
        xfer_offset_q <= step_offset;
        buffer_data_q <= merged_data;
      end
    end
  end

  // ==========================================================================
  // Line queues
  // ==========================================================================
  line_entry_t line_entry;

  assign line_entry.req.line       = seg_line;
  assign line_entry.req.write      = 1'b1;
  assign line_entry.req.beats      = seg_beats;
  assign line_entry.req.first_beat = view_addr[LINE_OFFSET_W-1];
  assign line_entry.req.full       = &merged_be;
  assign line_entry.req.stash      = order_head.stash;
  assign line_entry.req.readers    = order_head.readers;
  assign line_entry.req.port       = PORT_W'(PORT_INDEX);
  assign line_entry.req.tag        = ROB_W'(order_head.txn);
  assign line_entry.req.axi_id     = order_head.id;
  assign line_entry.req.stamp      = order_head.stamp;
  assign line_entry.wdata.data     = merged_data;
  assign line_entry.wdata.be       = merged_be;

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_line_queue
    line_entry_t                                  head;
    logic        [$clog2(LINE_QUEUE_DEPTH+1)-1:0] count;
    logic                                         empty;
    logic                                         full;

    mnd_fifo #(
        .WIDTH($bits(line_entry_t)),
        .DEPTH(LINE_QUEUE_DEPTH)
    ) u_line_queue (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(line_push & order_class_onehot[c]),
        .push_ready(line_push_ready[c]),
        .push_data (line_entry),
        .pop_valid (line_valid[c]),
        .pop_ready (line_ready[c]),
        .pop_data  (head),
        .count     (count),
        .empty     (empty),
        .full      (full)
    );

    assign line_req[c]   = head.req;
    assign line_wdata[c] = head.wdata;

    logic unused_line_queue;
    assign unused_line_queue = ^{count, empty, full};
  end

  // ==========================================================================
  // Write acknowledgements
  // ==========================================================================
  logic [TXN_W-1:0] ack_txn;

  assign ack_ready = 1'b1;
  assign ack_txn   = ack.tag[TXN_W-1:0];

  // ==========================================================================
  // B channel
  // ==========================================================================
  // A transaction is done once every line was issued and acknowledged. B
  // follows AW order within an ID.
  logic [WR_TXNS-1:0] done;
  logic [WR_TXNS-1:0] done_onehot;
  logic [  TXN_W-1:0] done_index;
  logic               done_any;
  logic               b_load;
  logic               b_valid_q;
  logic [ S_ID_W-1:0] b_id_q;
  logic [        1:0] b_resp_q;
  logic [WR_TXNS-1:0] promote_onehot;

  for (genvar t = 0; t < WR_TXNS; t++) begin : g_done
    assign done[t] = txn_valid_q[t] & txn_head_q[t] & txn_issued_q[t] &
        (txn_pending_q[t] == '0) & ~(b_valid_q & (b_txn_q == TXN_W'(t)));
    assign promote_onehot[t] = b_fire & txn_has_next_q[b_txn_q] &
        (txn_next_q[b_txn_q] == TXN_W'(t));
  end

  mnd_rr_arb #(
      .N(WR_TXNS)
  ) u_b_select (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (done),
      .advance    (b_load),
      .grant      (done_onehot),
      .grant_index(done_index),
      .any        (done_any)
  );

  assign b_load = done_any & (~b_valid_q | s_bready);
  assign b_fire = b_valid_q & s_bready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
    end else if (b_load) begin
      b_valid_q <= 1'b1;
    end else if (s_bready) begin
      b_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (b_load) begin
      b_id_q   <= txn_id_q[done_index];
      b_resp_q <= txn_resp_q[done_index];
      b_txn_q  <= done_index;
    end
  end

  assign s_bvalid = rst_n & b_valid_q;
  assign s_bid    = b_id_q;
  assign s_bresp  = b_resp_q;

  // ==========================================================================
  // Transaction state
  // ==========================================================================
  // A pushed line is counted in its transaction one cycle later, which keeps
  // the burst arithmetic of the order head off the pending counters. Its
  // acknowledgement takes several cycles more, so the count cannot go below
  // zero, and the last line still raises the issued flag together with the
  // count that includes it.
  logic             issue_valid_q;
  logic [TXN_W-1:0] issue_txn_q;
  logic             issue_last_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_valid_q <= 1'b0;
    end else begin
      issue_valid_q <= line_push;
    end
  end

  always_ff @(posedge clk) begin
    issue_txn_q  <= order_head.txn;
    issue_last_q <= seg_last;
  end

  for (genvar t = 0; t < WR_TXNS; t++) begin : g_txn
    logic allocate;
    logic link;
    logic issue;
    logic acknowledge;

    assign allocate    = aw_admit & free_onehot[t];
    assign link        = aw_admit & tail_hit[t];
    assign issue       = issue_valid_q & (issue_txn_q == TXN_W'(t));
    assign acknowledge = ack_valid & (ack_txn == TXN_W'(t));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        txn_valid_q[t]    <= 1'b0;
        txn_head_q[t]     <= 1'b0;
        txn_has_next_q[t] <= 1'b0;
        txn_issued_q[t]   <= 1'b0;
        txn_pending_q[t]  <= '0;
        txn_resp_q[t]     <= RESP_OKAY;
      end else if (allocate) begin
        txn_valid_q[t]    <= 1'b1;
        txn_head_q[t]     <= ~tail_any;
        txn_has_next_q[t] <= 1'b0;
        txn_issued_q[t]   <= 1'b0;
        txn_pending_q[t]  <= '0;
        txn_resp_q[t]     <= RESP_OKAY;
      end else begin
        if (b_free_onehot[t]) begin
          txn_valid_q[t] <= 1'b0;
          txn_head_q[t]  <= 1'b0;
        end
        if (promote_onehot[t]) begin
          txn_head_q[t] <= 1'b1;
        end
        if (link) begin
          txn_has_next_q[t] <= 1'b1;
        end
        if (issue && issue_last_q) begin
          txn_issued_q[t] <= 1'b1;
        end
        if (issue && !acknowledge) begin
          txn_pending_q[t] <= txn_pending_q[t] + 1'b1;
        end else if (acknowledge && !issue) begin
          txn_pending_q[t] <= txn_pending_q[t] - 1'b1;
        end
        // Worst response wins: DECERR over SLVERR over OKAY
        if (acknowledge && (ack.resp > txn_resp_q[t])) begin
          txn_resp_q[t] <= ack.resp;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (allocate) begin
        txn_id_q[t]    <= aw_q.id;
        txn_class_q[t] <= aw_class;
        txn_gen_q[t]   <= aw_q.stamp.gen;
      end
      if (link) begin
        txn_next_q[t] <= free_index;
      end
    end
  end

  // ==========================================================================
  // Admission generation
  // ==========================================================================
  assign old_gen_busy = |(txn_valid_q & (txn_gen_q ^ {WR_TXNS{cfg.gen}})) |
      (aw_valid_q & (aw_q.stamp.gen ^ cfg.gen));

  // ==========================================================================
  // Unused
  // ==========================================================================
  logic unused;
  assign unused = ^{
    order_count,
    order_empty,
    order_full,
    done_onehot,
    ack.port,
    ack.tag[ROB_W-1:TXN_W]
  };

endmodule

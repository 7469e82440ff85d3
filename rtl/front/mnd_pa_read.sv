// ============================================================================
// mnd_pa_read.sv : AR admission, burst split and read line queues
// ============================================================================

module mnd_pa_read
  import mnd_pkg::*;
#(
    parameter int unsigned PORT_INDEX = 0
) (
    input logic           clk,
    input logic           rst_n,
          mnd_cfg_if.unit cfg,

    // AXI AR channel
    input  logic [   S_ID_W-1:0] s_arid,
    input  logic [   ADDR_W-1:0] s_araddr,
    input  logic [    LEN_W-1:0] s_arlen,
    input  logic [   SIZE_W-1:0] s_arsize,
    input  logic [  BURST_W-1:0] s_arburst,
    input  logic [    QOS_W-1:0] s_arqos,
    input  logic [PART_ID_W-1:0] s_arpart,
    input  logic                 s_arvalid,
    output logic                 s_arready,

    // AXI R channel
    output logic [S_ID_W-1:0] s_rid,
    output logic [DATA_W-1:0] s_rdata,
    output logic [       1:0] s_rresp,
    output logic              s_rlast,
    output logic              s_rvalid,
    input  logic              s_rready,

    // Read line requests, one queue per latency class
    output logic     [NUM_CLASSES-1:0] line_valid,
    input  logic     [NUM_CLASSES-1:0] line_ready,
    output mnd_req_t                   line_req  [NUM_CLASSES],

    // Line data from the router
    input  logic       rsp_valid,
    output logic       rsp_ready,
    input  mnd_rdata_t rsp_beat,

    output logic old_gen_busy
);

  // ==========================================================================
  // Types and sizes
  // ==========================================================================
  localparam int unsigned TXN_W = $clog2(RD_TXNS);
  localparam int unsigned COUNT_W = $clog2(RD_TXNS + 1);
  localparam int unsigned TXN_QUEUE_DEPTH = 4;
  localparam int unsigned LINE_QUEUE_DEPTH = 2;

  // Admitted transaction; addr and remaining advance line by line
  typedef struct packed {
    logic [S_ID_W-1:0]  id;
    logic [TXN_W-1:0]   txn;
    logic [ADDR_W-1:0]  addr;
    logic [LEN_W:0]     remaining;
    logic [LEN_W-1:0]   len;
    logic [SIZE_W-1:0]  size;
    logic [BURST_W-1:0] burst;
    mnd_stamp_t         stamp;
  } txn_t;

  // ==========================================================================
  // Partition lookup and stamp
  // ==========================================================================
  // The lookup runs on the AR payload before the handshake, because the
  // same-ID class rule holds ARREADY low for an AR of the wrong class.
  mnd_stamp_t                   ar_stamp;
  logic       [    CLASS_W-1:0] ar_class;
  logic       [NUM_CLASSES-1:0] ar_class_onehot;

  mnd_pa_lookup #(
      .PORT_INDEX(PORT_INDEX)
  ) u_lookup (
      .cfg      (cfg),
      .part_id  (s_arpart),
      .qos      (s_arqos),
      .stamp    (ar_stamp),
      .lat_class(ar_class)
  );

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class_decode
    assign ar_class_onehot[c] = (ar_class == CLASS_W'(c));
  end

  // ==========================================================================
  // Transaction table
  // ==========================================================================
  logic [RD_TXNS-1:0] txn_valid_q;
  logic [RD_TXNS-1:0] txn_gen_q;
  logic [ S_ID_W-1:0] txn_id_q        [RD_TXNS];
  logic [CLASS_W-1:0] txn_class_q     [RD_TXNS];

  logic [RD_TXNS-1:0] class_clash;
  logic               conflict;
  logic [RD_TXNS-1:0] txn_free_onehot;
  logic [  TXN_W-1:0] txn_free_index;
  logic               txn_free_any;
  logic [COUNT_W-1:0] outstanding_q;
  logic               slot_free;
  logic               retire_valid;
  logic [  TXN_W-1:0] retire_txn;

  // Same-ID class rule: wait while the ID is outstanding in another class
  for (genvar t = 0; t < RD_TXNS; t++) begin : g_clash
    assign class_clash[t] = txn_valid_q[t] & (txn_id_q[t] == s_arid) & (txn_class_q[t] != ar_class);
  end

  assign conflict = |class_clash;

  mnd_prio_enc #(
      .N(RD_TXNS)
  ) u_txn_free (
      .bits  (~txn_valid_q),
      .onehot(txn_free_onehot),
      .index (txn_free_index),
      .valid (txn_free_any)
  );

  // ==========================================================================
  // AR acceptance into the class queues
  // ==========================================================================
  logic [NUM_CLASSES-1:0] queue_push_ready;
  logic [NUM_CLASSES-1:0] queue_valid;
  logic [NUM_CLASSES-1:0] queue_pop;
  txn_t                   queue_head       [NUM_CLASSES];
  txn_t                   ar_txn;
  logic                   queue_room;
  logic                   ar_fire;

  assign ar_txn.id = s_arid;
  assign ar_txn.txn = txn_free_index;
  assign ar_txn.addr = s_araddr;
  assign ar_txn.remaining = (LEN_W + 1)'(s_arlen) + 1'b1;
  assign ar_txn.len = s_arlen;
  assign ar_txn.size = s_arsize;
  assign ar_txn.burst = s_arburst;
  assign ar_txn.stamp = ar_stamp;

  // Accept gating: reset, initialization or remap hold, limits, class rule
  assign queue_room = |(ar_class_onehot & queue_push_ready);
  assign s_arready        = rst_n & cfg.accept & (outstanding_q < COUNT_W'(RD_TXNS)) &
      slot_free & txn_free_any & ~conflict & queue_room;
  assign ar_fire = s_arvalid & s_arready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else if (ar_fire && !retire_valid) begin
      outstanding_q <= outstanding_q + 1'b1;
    end else if (retire_valid && !ar_fire) begin
      outstanding_q <= outstanding_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    for (int t = 0; t < RD_TXNS; t++) begin
      if (!rst_n) begin
        txn_valid_q[t] <= 1'b0;
      end else if (ar_fire && txn_free_onehot[t]) begin
        txn_valid_q[t] <= 1'b1;
      end else if (retire_valid && retire_txn == TXN_W'(t)) begin
        txn_valid_q[t] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int t = 0; t < RD_TXNS; t++) begin
      if (ar_fire && txn_free_onehot[t]) begin
        txn_id_q[t]    <= s_arid;
        txn_class_q[t] <= ar_class;
        txn_gen_q[t]   <= ar_stamp.gen;
      end
    end
  end

  // The queue head is the AR register of the hit path
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_queue
    logic [$clog2(TXN_QUEUE_DEPTH+1)-1:0] count;
    logic                                 empty;
    logic                                 full;

    mnd_fifo #(
        .WIDTH($bits(txn_t)),
        .DEPTH(TXN_QUEUE_DEPTH)
    ) u_txn_queue (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(ar_fire & ar_class_onehot[c]),
        .push_ready(queue_push_ready[c]),
        .push_data (ar_txn),
        .pop_valid (queue_valid[c]),
        .pop_ready (queue_pop[c]),
        .pop_data  (queue_head[c]),
        .count     (count),
        .empty     (empty),
        .full      (full)
    );

    logic unused_queue;
    assign unused_queue = ^{count, empty, full};
  end

  // ==========================================================================
  // Burst split, critical first
  // ==========================================================================
  logic       [  NUM_CLASSES-1:0] source_valid;
  txn_t                           source             [NUM_CLASSES];
  logic       [  NUM_CLASSES-1:0] line_push_ready;
  logic       [  NUM_CLASSES-1:0] can_split;
  logic       [  NUM_CLASSES-1:0] pick_onehot;
  logic       [      CLASS_W-1:0] pick_index;
  logic                           pick_valid;
  txn_t                           split;

  logic       [        ROB_W-1:0] alloc_slot;
  logic       [  LINE_ADDR_W-1:0] seg_line;
  logic       [        BEATS-1:0] seg_beats;
  logic       [          LEN_W:0] seg_count;
  logic                           seg_last;
  logic       [       ADDR_W-1:0] seg_next_addr;
  logic       [          LEN_W:0] seg_next_remaining;
  mnd_burst_e                     seg_step_mode;
  logic       [       SIZE_W-1:0] seg_step_size;
  logic       [LINE_OFFSET_W-1:0] seg_wrap_mask;
  mnd_req_t                       split_req;

  // A transaction is split from its queue head; once its first line has left,
  // the rest of it moves into the class cursor.
  logic       [  NUM_CLASSES-1:0] cur_valid_q;
  txn_t                           cur_q              [NUM_CLASSES];

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_source
    assign source_valid[c] = cur_valid_q[c] | queue_valid[c];
    assign source[c]       = cur_valid_q[c] ? cur_q[c] : queue_head[c];
    assign can_split[c]    = source_valid[c] & line_push_ready[c] & slot_free;
  end

  mnd_prio_enc #(
      .N(NUM_CLASSES)
  ) u_pick (
      .bits  (can_split),
      .onehot(pick_onehot),
      .index (pick_index),
      .valid (pick_valid)
  );

  always_comb begin
    split = '0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      split = split | ({$bits(txn_t) {pick_onehot[c]}} & source[c]);
    end
  end

  mnd_pa_burst u_burst (
      .addr          (split.addr),
      .remaining     (split.remaining),
      .size          (split.size),
      .burst         (split.burst),
      .len           (split.len),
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

  assign split_req.line    = seg_line;
  assign split_req.write   = 1'b0;
  assign split_req.beats   = seg_beats;
  assign split_req.full    = 1'b0;
  assign split_req.stash   = 1'b0;
  assign split_req.readers = '0;
  assign split_req.port    = PORT_W'(PORT_INDEX);
  assign split_req.tag     = alloc_slot;
  assign split_req.axi_id  = split.id;
  assign split_req.stamp   = split.stamp;

  // ==========================================================================
  // Class cursors
  // ==========================================================================
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_cursor
    assign queue_pop[c] = pick_onehot[c] & ~cur_valid_q[c];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        cur_valid_q[c] <= 1'b0;
      end else if (pick_onehot[c]) begin
        cur_valid_q[c] <= ~seg_last;
      end
    end

    always_ff @(posedge clk) begin
      if (pick_onehot[c] && !seg_last) begin
        cur_q[c]           <= split;
        cur_q[c].addr      <= seg_next_addr;
        cur_q[c].remaining <= seg_next_remaining;
      end
    end
  end

  // ==========================================================================
  // Line queues
  // ==========================================================================
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_line_queue
    logic [$clog2(LINE_QUEUE_DEPTH+1)-1:0] count;
    logic                                  empty;
    logic                                  full;

    mnd_fifo #(
        .WIDTH($bits(mnd_req_t)),
        .DEPTH(LINE_QUEUE_DEPTH)
    ) u_line_queue (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(pick_onehot[c]),
        .push_ready(line_push_ready[c]),
        .push_data (split_req),
        .pop_valid (line_valid[c]),
        .pop_ready (line_ready[c]),
        .pop_data  (line_req[c]),
        .count     (count),
        .empty     (empty),
        .full      (full)
    );

    logic unused_line_queue;
    assign unused_line_queue = ^{count, empty, full};
  end

  // ==========================================================================
  // Reorder buffer
  // ==========================================================================
  mnd_pa_rob #(
      .TXN_W(TXN_W)
  ) u_rob (
      .clk            (clk),
      .rst_n          (rst_n),
      .alloc_ready    (slot_free),
      .alloc_slot     (alloc_slot),
      .alloc_valid    (pick_valid),
      .alloc_id       (split.id),
      .alloc_txn      (split.txn),
      .alloc_offset   (split.addr[LINE_OFFSET_W-1:0]),
      .alloc_left     (LEN_W'(seg_count - 1'b1)),
      .alloc_mode     (seg_step_mode),
      .alloc_size     (seg_step_size),
      .alloc_wrap_mask(seg_wrap_mask),
      .alloc_last     (seg_last),
      .rsp_valid      (rsp_valid),
      .rsp_ready      (rsp_ready),
      .rsp_beat       (rsp_beat),
      .s_rid          (s_rid),
      .s_rdata        (s_rdata),
      .s_rresp        (s_rresp),
      .s_rlast        (s_rlast),
      .s_rvalid       (s_rvalid),
      .s_rready       (s_rready),
      .retire_valid   (retire_valid),
      .retire_txn     (retire_txn)
  );

  // ==========================================================================
  // Admission generation
  // ==========================================================================
  assign old_gen_busy = |(txn_valid_q & (txn_gen_q ^{RD_TXNS{cfg.gen}}));

  // ==========================================================================
  // Unused
  // ==========================================================================
  logic unused;
  assign unused = ^{pick_index};

endmodule

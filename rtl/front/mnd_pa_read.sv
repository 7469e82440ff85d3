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

    // Each read line as it enters its class line queue, for the stream table
    output logic     train_valid,
    output mnd_req_t train_req,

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

  // AR payload as taken at the handshake, with its stamp and latency class
  typedef struct packed {
    logic [S_ID_W-1:0]  id;
    logic [ADDR_W-1:0]  addr;
    logic [LEN_W-1:0]   len;
    logic [SIZE_W-1:0]  size;
    logic [BURST_W-1:0] burst;
    mnd_stamp_t         stamp;
    logic [CLASS_W-1:0] lat_class;
  } ar_reg_t;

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

  // Next line of a class, with what the reorder buffer keeps of it
  typedef struct packed {
    mnd_req_t                 req;
    logic [TXN_W-1:0]         txn;
    logic [LINE_OFFSET_W-1:0] offset;
    logic [LEN_W-1:0]         left;
    mnd_burst_e               mode;
    logic [SIZE_W-1:0]        size;
    logic [LINE_OFFSET_W-1:0] wrap_mask;
    logic                     last;
  } line_t;

  // ==========================================================================
  // Address register
  // ==========================================================================
  // ARREADY looks only at the register and the limits, never at the AR
  // payload. A transaction held by the class rule keeps the register, so no
  // later AR is taken until it leaves.
  logic                  ar_valid_q;
  ar_reg_t               ar_q;
  logic                  ar_fire;
  logic                  ar_admit;
  logic    [COUNT_W-1:0] outstanding_q;
  logic                  retire_valid;
  logic    [  TXN_W-1:0] retire_txn;

  assign s_arready = rst_n & cfg.accept & (outstanding_q < COUNT_W'(RD_TXNS)) &
      (~ar_valid_q | ar_admit);
  assign ar_fire = s_arvalid & s_arready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
    end else if (ar_fire) begin
      ar_valid_q <= 1'b1;
    end else if (ar_admit) begin
      ar_valid_q <= 1'b0;
    end
  end

  // The partition is looked up at the handshake and registered with the AR
  // payload, so that admission in the next cycle starts from flops.
  mnd_stamp_t               ar_stamp;
  logic       [CLASS_W-1:0] ar_lookup_class;

  mnd_pa_lookup #(
      .PORT_INDEX(PORT_INDEX)
  ) u_lookup (
      .cfg      (cfg),
      .part_id  (s_arpart),
      .qos      (s_arqos),
      .gen      (cfg.gen),
      .stamp    (ar_stamp),
      .lat_class(ar_lookup_class)
  );

  always_ff @(posedge clk) begin
    if (ar_fire) begin
      ar_q.id        <= s_arid;
      ar_q.addr      <= s_araddr;
      ar_q.len       <= s_arlen;
      ar_q.size      <= s_arsize;
      ar_q.burst     <= s_arburst;
      ar_q.stamp     <= ar_stamp;
      ar_q.lat_class <= ar_lookup_class;
    end
  end

  // The register counts as outstanding, so the table always has an entry for it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else if (ar_fire && !retire_valid) begin
      outstanding_q <= outstanding_q + 1'b1;
    end else if (retire_valid && !ar_fire) begin
      outstanding_q <= outstanding_q - 1'b1;
    end
  end

  // ==========================================================================
  // Latency class
  // ==========================================================================
  logic [    CLASS_W-1:0] ar_class;
  logic [NUM_CLASSES-1:0] ar_class_onehot;

  assign ar_class = ar_q.lat_class;

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class_decode
    assign ar_class_onehot[c] = (ar_class == CLASS_W'(c));
  end

  // ==========================================================================
  // Transaction table
  // ==========================================================================
  logic [    RD_TXNS-1:0] txn_valid_q;
  logic [    RD_TXNS-1:0] txn_gen_q;
  logic [     S_ID_W-1:0] txn_id_q        [RD_TXNS];
  logic [    CLASS_W-1:0] txn_class_q     [RD_TXNS];

  logic [    RD_TXNS-1:0] same_id;
  logic                   conflict;
  logic                   ar_clear;
  logic [    RD_TXNS-1:0] txn_free_onehot;
  logic [      TXN_W-1:0] txn_free_index;
  logic                   txn_free_any;
  logic                   slot_free;

  // Same-ID class rule: wait while the ID is outstanding in another class.
  // The clash is found for every class, and the registered class then only
  // selects one.
  logic [NUM_CLASSES-1:0] clash_by_class;

  for (genvar t = 0; t < RD_TXNS; t++) begin : g_same_id
    assign same_id[t] = txn_valid_q[t] & (txn_id_q[t] == ar_q.id);
  end

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_clash
    logic [RD_TXNS-1:0] clash;

    for (genvar t = 0; t < RD_TXNS; t++) begin : g_entry
      assign clash[t] = same_id[t] & (txn_class_q[t] != CLASS_W'(c));
    end

    assign clash_by_class[c] = |clash;
  end

  assign conflict = |(clash_by_class & ar_class_onehot);
  assign ar_clear = ar_valid_q & ~conflict & txn_free_any;

  mnd_prio_enc #(
      .N(RD_TXNS)
  ) u_txn_free (
      .bits  (~txn_valid_q),
      .onehot(txn_free_onehot),
      .index (txn_free_index),
      .valid (txn_free_any)
  );

  always_ff @(posedge clk) begin
    for (int t = 0; t < RD_TXNS; t++) begin
      if (!rst_n) begin
        txn_valid_q[t] <= 1'b0;
      end else if (ar_admit && txn_free_onehot[t]) begin
        txn_valid_q[t] <= 1'b1;
      end else if (retire_valid && retire_txn == TXN_W'(t)) begin
        txn_valid_q[t] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int t = 0; t < RD_TXNS; t++) begin
      if (ar_admit && txn_free_onehot[t]) begin
        txn_id_q[t]    <= ar_q.id;
        txn_class_q[t] <= ar_class;
        txn_gen_q[t]   <= ar_q.stamp.gen;
      end
    end
  end

  // ==========================================================================
  // Admission into the class queues
  // ==========================================================================
  // A transaction whose class has nothing queued is split straight from the
  // register, which keeps the line request two cycles after the handshake.
  logic [NUM_CLASSES-1:0] queue_push_ready;
  logic [NUM_CLASSES-1:0] queue_valid;
  logic [NUM_CLASSES-1:0] queue_pop;
  txn_t                   queue_head       [NUM_CLASSES];
  txn_t                   ar_txn;
  logic [NUM_CLASSES-1:0] ar_direct;
  logic [NUM_CLASSES-1:0] ar_push;
  logic [NUM_CLASSES-1:0] cur_valid_q;
  logic [NUM_CLASSES-1:0] pick_onehot;

  assign ar_txn.id = ar_q.id;
  assign ar_txn.txn = txn_free_index;
  assign ar_txn.addr = ar_q.addr;
  assign ar_txn.remaining = (LEN_W + 1)'(ar_q.len) + 1'b1;
  assign ar_txn.len = ar_q.len;
  assign ar_txn.size = ar_q.size;
  assign ar_txn.burst = ar_q.burst;
  assign ar_txn.stamp = ar_q.stamp;

  assign ar_admit = ar_clear & |(ar_class_onehot & queue_push_ready);

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_queue
    logic [$clog2(TXN_QUEUE_DEPTH+1)-1:0] count;
    logic                                 empty;
    logic                                 full;

    assign ar_direct[c] = ar_clear & ar_class_onehot[c] & ~cur_valid_q[c] & ~queue_valid[c];
    assign ar_push[c]   = ar_admit & ar_class_onehot[c] & ~(ar_direct[c] & pick_onehot[c]);
    assign queue_pop[c] = pick_onehot[c] & ~cur_valid_q[c] & queue_valid[c];

    mnd_fifo #(
        .WIDTH($bits(txn_t)),
        .DEPTH(TXN_QUEUE_DEPTH)
    ) u_txn_queue (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(ar_push[c]),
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
  // Each class splits its own source, so the pick only selects a finished
  // line and stays off the path through the burst arithmetic.
  logic  [NUM_CLASSES-1:0] source_valid;
  txn_t                    source          [NUM_CLASSES];
  line_t                   class_line      [NUM_CLASSES];
  logic  [     ADDR_W-1:0] next_addr       [NUM_CLASSES];
  logic  [        LEN_W:0] next_remaining  [NUM_CLASSES];
  logic  [NUM_CLASSES-1:0] line_push_ready;
  logic  [NUM_CLASSES-1:0] can_split;
  logic  [    CLASS_W-1:0] pick_index;
  logic                    pick_valid;
  line_t                   split;
  logic  [      ROB_W-1:0] alloc_slot;
  txn_t                    cur_q           [NUM_CLASSES];

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_source
    logic       [          LEN_W:0] count;
    mnd_burst_e                     mode;
    logic       [       SIZE_W-1:0] size;
    logic       [LINE_OFFSET_W-1:0] wrap_mask;

    assign source_valid[c] = cur_valid_q[c] | queue_valid[c] | ar_direct[c];

    always_comb begin
      if (cur_valid_q[c]) begin
        source[c] = cur_q[c];
      end else if (queue_valid[c]) begin
        source[c] = queue_head[c];
      end else begin
        source[c] = ar_txn;
      end
    end

    mnd_pa_burst u_burst (
        .addr          (source[c].addr),
        .remaining     (source[c].remaining),
        .size          (source[c].size),
        .burst         (source[c].burst),
        .len           (source[c].len),
        .line          (class_line[c].req.line),
        .beats         (class_line[c].req.beats),
        .count         (count),
        .last          (class_line[c].last),
        .next_addr     (next_addr[c]),
        .next_remaining(next_remaining[c]),
        .step_mode     (mode),
        .step_size     (size),
        .wrap_mask     (wrap_mask)
    );

    assign class_line[c].req.write      = 1'b0;
    assign class_line[c].req.first_beat = source[c].addr[LINE_OFFSET_W-1];
    assign class_line[c].req.full       = 1'b0;
    assign class_line[c].req.stash      = 1'b0;
    assign class_line[c].req.readers    = '0;
    assign class_line[c].req.port       = PORT_W'(PORT_INDEX);
    assign class_line[c].req.tag        = alloc_slot;
    assign class_line[c].req.axi_id     = source[c].id;
    assign class_line[c].req.stamp      = source[c].stamp;
    assign class_line[c].txn            = source[c].txn;
    assign class_line[c].offset         = source[c].addr[LINE_OFFSET_W-1:0];
    assign class_line[c].left           = LEN_W'(count - 1'b1);
    assign class_line[c].mode           = mode;
    assign class_line[c].size           = size;
    assign class_line[c].wrap_mask      = wrap_mask;

    assign can_split[c]                 = source_valid[c] & line_push_ready[c] & slot_free;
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
      split = split | ({$bits(line_t) {pick_onehot[c]}} & class_line[c]);
    end
  end

  // ==========================================================================
  // Class cursors
  // ==========================================================================
  // Once the first line of a transaction has left, the rest of it moves into
  // the class cursor. The record is loaded at every pick, last line or not,
  // so the end-of-burst compare only reaches the valid flag.
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_cursor
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        cur_valid_q[c] <= 1'b0;
      end else if (pick_onehot[c]) begin
        cur_valid_q[c] <= ~class_line[c].last;
      end
    end

    always_ff @(posedge clk) begin
      if (pick_onehot[c]) begin
        cur_q[c]           <= source[c];
        cur_q[c].addr      <= next_addr[c];
        cur_q[c].remaining <= next_remaining[c];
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
        .push_data (class_line[c].req),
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

  assign train_valid = pick_valid;
  assign train_req   = split.req;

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
      .alloc_id       (split.req.axi_id),
      .alloc_txn      (split.txn),
      .alloc_offset   (split.offset),
      .alloc_left     (split.left),
      .alloc_mode     (split.mode),
      .alloc_size     (split.size),
      .alloc_wrap_mask(split.wrap_mask),
      .alloc_last     (split.last),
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
  assign old_gen_busy = |(txn_valid_q & (txn_gen_q ^ {RD_TXNS{cfg.gen}})) |
      (ar_valid_q & (ar_q.stamp.gen ^ cfg.gen));

  // ==========================================================================
  // Unused
  // ==========================================================================
  logic unused;
  assign unused = ^{pick_index};

endmodule

// ============================================================================
// tb_port_adapter.sv : port adapter unit testbench
// ============================================================================

`timescale 1ns / 1ps

module tb_port_adapter;
  import mnd_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================
  localparam int unsigned PORT = 1;
  localparam int unsigned IDS = 1 << S_ID_W;
  localparam longint WATCHDOG_CYCLES = 3_000_000;
  localparam int unsigned PHASE_TIMEOUT = 400_000;
  localparam longint unsigned HOLD_FOREVER = 64'hFFFF_FFFF_FFFF_FFFF;

  // ==========================================================================
  // Expected transactions
  // ==========================================================================
  // A transaction is split into segments, runs of consecutive transfers in
  // one line. Every expected value below comes from the AXI burst rules and
  // the line request format, not from the adapter.
  class Segment;
    longint unsigned                 line;
    logic            [    BEATS-1:0] beats;
    int unsigned                     first_beat;
    logic            [LINE_BE_W-1:0] be;
    logic            [   LINE_W-1:0] data;
    logic            [          1:0] resp;
    logic            [    ROB_W-1:0] tag;
    bit                              requested;
    bit                              acked;
    logic            [    BEATS-1:0] sent;
    longint                          first_data_cycle;
    longint                          need_data_cycle;
    longint                          request_cycle;
  endclass

  class Txn;
    bit                           write;
    int unsigned                  id;
    longint unsigned              addr;
    int unsigned                  len;
    int unsigned                  size;
    int unsigned                  burst;
    // Reserved value driven in place of size
    int                           wire_size            = -1;
    int unsigned                  qos;
    int unsigned                  user;
    int unsigned                  lat_class;
    mnd_stamp_t                   stamp;
    Segment                       segs            [$];
    longint unsigned              xfer_addr       [$];
    int unsigned                  xfer_seg        [$];
    logic            [DATA_W-1:0] wdata           [$];
    logic            [STRB_W-1:0] wstrb           [$];
    int unsigned                  next_seg;
    int unsigned                  next_xfer;
    longint                       addr_cycle;
    longint                       first_req_cycle;
    longint                       first_r_cycle;
    longint                       last_r_cycle;
    longint                       done_cycle;
    bit                           done;
  endclass

  class Pending;
    Txn                          txn;
    Segment                      seg;
    longint unsigned             due;
    logic            [BEATS-1:0] left;
  endclass

  // ==========================================================================
  // Clock, reset, cycle count
  // ==========================================================================
  logic   clk;
  logic   rst_n;
  bit     reset_req;
  longint cycle;
  longint reset_release_cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    rst_n <= ~reset_req;
    if (cycle >= WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  // ==========================================================================
  // Device under test
  // ==========================================================================
  mnd_cfg_if cfg ();
  mnd_req_if req[NUM_CLASSES] ();
  mnd_req_if pf_req ();
  mnd_rdata_if rdata ();
  mnd_wack_if wack ();

  logic [ S_ID_W-1:0] s_awid;
  logic [ ADDR_W-1:0] s_awaddr;
  logic [  LEN_W-1:0] s_awlen;
  logic [ SIZE_W-1:0] s_awsize;
  logic [BURST_W-1:0] s_awburst;
  logic [  QOS_W-1:0] s_awqos;
  logic [ USER_W-1:0] s_awuser;
  logic               s_awvalid;
  logic               s_awready;
  logic [ DATA_W-1:0] s_wdata;
  logic [ STRB_W-1:0] s_wstrb;
  logic               s_wlast;
  logic               s_wvalid;
  logic               s_wready;
  logic [ S_ID_W-1:0] s_bid;
  logic [        1:0] s_bresp;
  logic               s_bvalid;
  logic               s_bready;
  logic [ S_ID_W-1:0] s_arid;
  logic [ ADDR_W-1:0] s_araddr;
  logic [  LEN_W-1:0] s_arlen;
  logic [ SIZE_W-1:0] s_arsize;
  logic [BURST_W-1:0] s_arburst;
  logic [  QOS_W-1:0] s_arqos;
  logic [ USER_W-1:0] s_aruser;
  logic               s_arvalid;
  logic               s_arready;
  logic [ S_ID_W-1:0] s_rid;
  logic [ DATA_W-1:0] s_rdata;
  logic [        1:0] s_rresp;
  logic               s_rlast;
  logic               s_rvalid;
  logic               s_rready;
  logic               old_gen_busy;
  logic [        1:0] pf_gen_busy;

  mnd_port_adapter #(
      .PORT_INDEX(PORT)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg         (cfg),
      .s_awid      (s_awid),
      .s_awaddr    (s_awaddr),
      .s_awlen     (s_awlen),
      .s_awsize    (s_awsize),
      .s_awburst   (s_awburst),
      .s_awlock    (1'b0),
      .s_awcache   (4'b0011),
      .s_awprot    (3'b000),
      .s_awqos     (s_awqos),
      .s_awuser    (s_awuser),
      .s_awvalid   (s_awvalid),
      .s_awready   (s_awready),
      .s_wdata     (s_wdata),
      .s_wstrb     (s_wstrb),
      .s_wlast     (s_wlast),
      .s_wvalid    (s_wvalid),
      .s_wready    (s_wready),
      .s_bid       (s_bid),
      .s_bresp     (s_bresp),
      .s_bvalid    (s_bvalid),
      .s_bready    (s_bready),
      .s_arid      (s_arid),
      .s_araddr    (s_araddr),
      .s_arlen     (s_arlen),
      .s_arsize    (s_arsize),
      .s_arburst   (s_arburst),
      .s_arlock    (1'b0),
      .s_arcache   (4'b0011),
      .s_arprot    (3'b000),
      .s_arqos     (s_arqos),
      .s_aruser    (s_aruser),
      .s_arvalid   (s_arvalid),
      .s_arready   (s_arready),
      .s_rid       (s_rid),
      .s_rdata     (s_rdata),
      .s_rresp     (s_rresp),
      .s_rlast     (s_rlast),
      .s_rvalid    (s_rvalid),
      .s_rready    (s_rready),
      .req         (req),
      .pf_req      (pf_req),
      .rdata       (rdata),
      .wack        (wack),
      .old_gen_busy(old_gen_busy),
      .pf_gen_busy (pf_gen_busy)
  );

  // ==========================================================================
  // Settings model
  // ==========================================================================
  mnd_part_cfg_t              part_cfg[      NUM_PARTS];
  logic          [PART_W-1:0] qos_map [QOS_MAP_ENTRIES];
  logic                       part_en;
  logic                       gen;
  logic                       accept;
  mnd_pf_cfg_t                pf_cfg  [      NUM_PARTS];

  always_comb begin
    for (int p = 0; p < NUM_PARTS; p++) begin
      cfg.part_cfg[p] = part_cfg[p];
      cfg.max_age[p]  = part_cfg[p].max_age;
      cfg.pf_cfg[p]   = pf_cfg[p];
    end
    for (int port = 0; port < MAX_PORTS; port++) begin
      for (int e = 0; e < QOS_MAP_ENTRIES; e++) begin
        // Other ports see a rotated table, so a wrong port index shows up
        cfg.qos_map[port][e] = (port == PORT) ? qos_map[e] : qos_map[e] + PART_W'(port + 1);
      end
    end
    for (int r = 0; r < NUM_REGIONS; r++) begin
      cfg.region[r] = '0;
    end
    cfg.part_en     = part_en;
    cfg.gen         = gen;
    cfg.accept      = accept;
    cfg.epoch_pulse = '0;
    cfg.pf_disable  = '0;
    cfg.part_change = '0;
  end

  function automatic void randomize_settings();
    for (int p = 0; p < NUM_PARTS; p++) begin
      part_cfg[p].way_mask    = MAX_WAYS'($urandom());
      part_cfg[p].read_alloc  = 1'($urandom());
      part_cfg[p].write_alloc = 1'($urandom());
      part_cfg[p].stash_en    = 1'($urandom());
      part_cfg[p].prot_cap    = PROT_CAP_W'($urandom());
      part_cfg[p].max_age     = AGE_W'($urandom());
      part_cfg[p].lat_class   = mnd_class_e'($urandom_range(2));
      pf_cfg[p].enable        = 1'($urandom());
      pf_cfg[p].distance      = PF_DIST_W'($urandom_range(PF_MAX_DIST, 1));
    end
    for (int e = 0; e < QOS_MAP_ENTRIES; e++) begin
      qos_map[e] = PART_W'($urandom());
    end
    part_en = 1'($urandom());
  endfunction

  function automatic void stamp_txn(Txn t);
    logic [PART_W-1:0] part;
    part            = qos_map[{PART_ID_W'(t.user), QOS_W'(t.qos)}];
    t.stamp.part    = part;
    t.stamp.cfg     = part_cfg[part];
    t.stamp.part_en = part_en;
    t.stamp.gen     = gen;
    t.lat_class     = int'(part_cfg[part].lat_class);
  endfunction

  // ==========================================================================
  // Burst rules
  // ==========================================================================
  function automatic longint unsigned transfer_address(Txn t, int unsigned i);
    longint unsigned bytes;
    longint unsigned aligned;
    longint unsigned total;
    longint unsigned lower;
    longint unsigned a;
    bytes   = 64'd1 << t.size;
    aligned = t.addr & ~(bytes - 1);
    case (t.burst)
      0:       return t.addr;
      2: begin
        total = bytes * (t.len + 1);
        lower = (t.addr / total) * total;
        a     = t.addr + i * bytes;
        if (a >= lower + total) a -= total;
        return a;
      end
      default: return (i == 0) ? t.addr : aligned + i * bytes;
    endcase
  endfunction

  function automatic logic [DATA_W-1:0] pattern(longint unsigned line, int unsigned beat);
    logic [DATA_W-1:0] d;
    logic [      63:0] x;
    for (int w = 0; w < DATA_W / 64; w++) begin
      x = (line * 64'd16 + 64'(beat) * 64'd8 + 64'(w) + 64'd1) * 64'h9E37_79B9_7F4A_7C15;
      x = x ^ (x >> 29);
      d[64*w+:64] = x;
    end
    return d;
  endfunction

  // Segments, transfer addresses, and for writes the W beats and line bytes
  function automatic void build(Txn t, int unsigned strobe_pct);
    Segment                       seg;
    longint unsigned              a;
    longint unsigned              bytes;
    int unsigned                  beat;
    int unsigned                  lane_low;
    int unsigned                  lane_high;
    logic            [DATA_W-1:0] d;
    logic            [STRB_W-1:0] s;
    seg   = null;
    bytes = 64'd1 << t.size;
    for (int unsigned i = 0; i <= t.len; i++) begin
      a    = transfer_address(t, i);
      beat = int'((a >> 5) & 1);
      if (seg == null || seg.line != (a >> 6)) begin
        seg            = new();
        seg.line       = a >> 6;
        seg.beats      = '0;
        seg.first_beat = beat;
        seg.be         = '0;
        seg.data       = '0;
        seg.resp       = RESP_OKAY;
        seg.sent       = '0;
        t.segs.push_back(seg);
      end
      seg.beats[beat] = 1'b1;
      t.xfer_addr.push_back(a);
      t.xfer_seg.push_back(t.segs.size() - 1);
      if (t.write) begin
        lane_low  = int'(a % 32);
        lane_high = int'((a & ~(bytes - 1)) % 32 + bytes - 1);
        for (int w = 0; w < DATA_W / 32; w++) d[32*w+:32] = $urandom();
        s = '0;
        for (int unsigned lane = lane_low; lane <= lane_high; lane++) begin
          s[lane] = ($urandom_range(99) < strobe_pct) ? 1'b1 : 1'($urandom());
        end
        t.wdata.push_back(d);
        t.wstrb.push_back(s);
        for (int unsigned lane = 0; lane < STRB_W; lane++) begin
          if (s[lane]) begin
            seg.be[beat*STRB_W+lane]          = 1'b1;
            seg.data[8*(beat*STRB_W+lane)+:8] = d[8*lane+:8];
          end
        end
      end
    end
  endfunction

  function automatic Txn make_txn(bit write, int unsigned id, longint unsigned base);
    Txn              t;
    int unsigned     pick;
    longint unsigned bytes;
    longint unsigned room;
    t       = new();
    t.write = write;
    t.id    = id;
    t.size  = $urandom_range(5);
    bytes   = 64'd1 << t.size;
    pick    = $urandom_range(99);
    t.addr  = base + {$urandom_range(255), 12'h000} + $urandom_range(4095);
    if (pick < 12) begin
      t.burst = 0;
      t.len   = $urandom_range(15);
    end else if (pick < 40) begin
      t.burst = 2;
      t.len   = (1 << $urandom_range(1, 4)) - 1;
      t.addr  = t.addr & ~(bytes - 1);
    end else begin
      t.burst = 1;
      t.len   = ($urandom_range(9) == 0) ? $urandom_range(255) : $urandom_range(15);
      // INCR bursts stay inside their 4 KiB page
      room    = (4096 - ((t.addr & 12'hFFF) & ~(bytes - 1))) / bytes;
      if (t.len + 1 > room) t.len = int'(room - 1);
    end
    t.qos  = $urandom_range(15);
    t.user = write ? $urandom_range(63) : $urandom_range(7) + 8 * $urandom_range(7);
    stamp_txn(t);
    build(t, 80);
    return t;
  endfunction

  function automatic Txn make_line_read(int unsigned id, longint unsigned line, int unsigned qos,
                                        int unsigned user);
    Txn t;
    t       = new();
    t.write = 1'b0;
    t.id    = id;
    t.addr  = line << 6;
    t.size  = 5;
    t.burst = 1;
    t.len   = 1;
    t.qos   = qos;
    t.user  = user;
    stamp_txn(t);
    build(t, 100);
    return t;
  endfunction

  function automatic Txn make_line_write(int unsigned id, longint unsigned line, int unsigned qos,
                                         int unsigned user, int unsigned len);
    Txn t;
    t       = new();
    t.write = 1'b1;
    t.id    = id;
    t.addr  = line << 6;
    t.size  = 5;
    t.burst = 1;
    t.len   = len;
    t.qos   = qos;
    t.user  = user;
    stamp_txn(t);
    build(t, 100);
    return t;
  endfunction

  // ==========================================================================
  // Scoreboard state
  // ==========================================================================
  Txn          read_by_id       [        IDS] [$];
  Txn          write_by_id      [        IDS] [$];
  Txn          ar_plan          [          $];
  Txn          aw_plan          [          $];
  Txn          w_plan           [          $];
  Pending      read_pending     [          $];
  Pending      write_pending    [          $];
  int unsigned reads_open;
  int unsigned writes_open;
  int unsigned ar_handshakes;
  int unsigned aw_handshakes;
  int unsigned reads_done;
  int unsigned writes_done;
  int unsigned segments_checked;
  int unsigned r_beats_checked;
  int unsigned errors;

  // Knobs of the current phase
  int unsigned rready_pct;
  int unsigned bready_pct;
  int unsigned req_ready_pct;
  int unsigned pf_ready_pct;
  int unsigned addr_gap_max;
  int unsigned w_gap_pct;
  int unsigned delay_max;
  int unsigned delay_min;
  int unsigned error_pct;
  int unsigned class_delay      [NUM_CLASSES];
  bit          hold;
  bit          fixed_delay;
  bit          fill_order;

  function automatic void fail(string message);
    errors++;
    $error("[%0d] %s", cycle, message);
  endfunction

  function automatic void clear_scoreboard();
    for (int id = 0; id < IDS; id++) begin
      read_by_id[id].delete();
      write_by_id[id].delete();
    end
    ar_plan.delete();
    aw_plan.delete();
    w_plan.delete();
    read_pending.delete();
    write_pending.delete();
    reads_open  = 0;
    writes_open = 0;
  endfunction

  function automatic void plan(Txn t);
    if (t.write) begin
      aw_plan.push_back(t);
      w_plan.push_back(t);
    end else begin
      ar_plan.push_back(t);
    end
  endfunction

  // ==========================================================================
  // AXI master: AR
  // ==========================================================================
  Txn          ar_cur;
  int unsigned ar_gap;

  // The payload is unknown whenever ARVALID is low, as AXI allows
  task automatic ar_idle();
    s_arvalid <= 1'b0;
    s_arid    <= 'x;
    s_araddr  <= 'x;
    s_arlen   <= 'x;
    s_arsize  <= 'x;
    s_arburst <= 'x;
    s_arqos   <= 'x;
    s_aruser  <= 'x;
  endtask

  always @(posedge clk) begin
    if (reset_req) begin
      ar_idle();
      ar_cur = null;
      ar_gap = 0;
    end else begin
      if (s_arvalid && s_arready) begin
        ar_cur.addr_cycle = cycle;
        read_by_id[ar_cur.id].push_back(ar_cur);
        reads_open++;
        ar_handshakes++;
        ar_cur = null;
        ar_idle();
        ar_gap = $urandom_range(addr_gap_max);
      end
      if (ar_cur == null && ar_plan.size() != 0) begin
        if (ar_gap != 0) begin
          ar_gap--;
        end else begin
          ar_cur = ar_plan.pop_front();
          s_arid    <= S_ID_W'(ar_cur.id);
          s_araddr  <= ADDR_W'(ar_cur.addr);
          s_arlen   <= LEN_W'(ar_cur.len);
          s_arsize  <= SIZE_W'(ar_cur.wire_size >= 0 ? ar_cur.wire_size : ar_cur.size);
          s_arburst <= BURST_W'(ar_cur.burst);
          s_arqos   <= QOS_W'(ar_cur.qos);
          s_aruser  <= USER_W'(ar_cur.user);
          s_arvalid <= 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // AXI master: AW and W
  // ==========================================================================
  Txn          aw_cur;
  int unsigned aw_gap;
  Txn          w_cur;
  int unsigned w_beat;

  task automatic aw_idle();
    s_awvalid <= 1'b0;
    s_awid    <= 'x;
    s_awaddr  <= 'x;
    s_awlen   <= 'x;
    s_awsize  <= 'x;
    s_awburst <= 'x;
    s_awqos   <= 'x;
    s_awuser  <= 'x;
  endtask

  always @(posedge clk) begin
    if (reset_req) begin
      aw_idle();
      aw_cur = null;
      aw_gap = 0;
    end else begin
      if (s_awvalid && s_awready) begin
        aw_cur.addr_cycle = cycle;
        write_by_id[aw_cur.id].push_back(aw_cur);
        writes_open++;
        aw_handshakes++;
        aw_cur = null;
        aw_idle();
        aw_gap = $urandom_range(addr_gap_max);
      end
      if (aw_cur == null && aw_plan.size() != 0) begin
        if (aw_gap != 0) begin
          aw_gap--;
        end else begin
          aw_cur = aw_plan.pop_front();
          s_awid    <= S_ID_W'(aw_cur.id);
          s_awaddr  <= ADDR_W'(aw_cur.addr);
          s_awlen   <= LEN_W'(aw_cur.len);
          s_awsize  <= SIZE_W'(aw_cur.wire_size >= 0 ? aw_cur.wire_size : aw_cur.size);
          s_awburst <= BURST_W'(aw_cur.burst);
          s_awqos   <= QOS_W'(aw_cur.qos);
          s_awuser  <= USER_W'(aw_cur.user);
          s_awvalid <= 1'b1;
        end
      end
    end
  end

  // W beats follow the planned AW order and may start before their AW
  task automatic w_idle();
    s_wvalid <= 1'b0;
    s_wdata  <= 'x;
    s_wstrb  <= 'x;
    s_wlast  <= 'x;
  endtask

  always @(posedge clk) begin
    if (reset_req) begin
      w_idle();
      w_cur  = null;
      w_beat = 0;
    end else begin
      if (s_wvalid && s_wready) begin
        w_beat++;
        w_idle();
        if (w_beat > w_cur.len) begin
          w_cur = null;
        end
      end
      if (w_cur == null && w_plan.size() != 0) begin
        w_cur  = w_plan.pop_front();
        w_beat = 0;
      end
      if (w_cur != null && (!s_wvalid || s_wready) && $urandom_range(99) >= w_gap_pct) begin
        s_wdata  <= w_cur.wdata[w_beat];
        s_wstrb  <= w_cur.wstrb[w_beat];
        s_wlast  <= (w_beat == w_cur.len);
        s_wvalid <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // AXI master: R and B
  // ==========================================================================
  function automatic void check_r();
    Txn              t;
    Segment          seg;
    longint unsigned a;
    int unsigned     beat;
    if (read_by_id[s_rid].size() == 0) begin
      fail($sformatf("R with ID %0h and no read outstanding", s_rid));
      return;
    end
    t    = read_by_id[s_rid][0];
    a    = t.xfer_addr[t.next_xfer];
    seg  = t.segs[t.xfer_seg[t.next_xfer]];
    beat = int'((a >> 5) & 1);
    if (!seg.sent[beat]) begin
      fail($sformatf("R for line %0h beat %0d before its data arrived", seg.line, beat));
    end
    if (s_rdata !== pattern(seg.line, beat)) begin
      fail($sformatf("RDATA wrong: ID %0h transfer %0d address %0h", t.id, t.next_xfer, a));
    end
    if (s_rresp !== seg.resp) begin
      fail($sformatf("RRESP %0d, expected %0d: ID %0h address %0h", s_rresp, seg.resp, t.id, a));
    end
    if (s_rlast !== (t.next_xfer == t.len)) begin
      fail($sformatf(
           "RLAST %0b at transfer %0d of %0d, ID %0h", s_rlast, t.next_xfer, t.len + 1, t.id));
    end
    if (t.next_xfer == 0) t.first_r_cycle = cycle;
    t.next_xfer++;
    r_beats_checked++;
    if (t.next_xfer > t.len) begin
      void'(read_by_id[s_rid].pop_front());
      t.done         = 1'b1;
      t.done_cycle   = cycle;
      t.last_r_cycle = cycle;
      reads_open--;
      reads_done++;
    end
  endfunction

  always @(posedge clk) begin
    if (reset_req) begin
      s_rready <= 1'b0;
    end else begin
      if (s_rvalid && s_rready) begin
        check_r();
      end
      s_rready <= ($urandom_range(99) < rready_pct);
    end
  end

  function automatic void check_b();
    Txn         t;
    logic [1:0] worst;
    if (write_by_id[s_bid].size() == 0) begin
      fail($sformatf("B with ID %0h and no write outstanding", s_bid));
      return;
    end
    t     = write_by_id[s_bid][0];
    worst = RESP_OKAY;
    foreach (t.segs[i]) begin
      if (!t.segs[i].acked) begin
        fail($sformatf("B for ID %0h before line %0h was acknowledged", t.id, t.segs[i].line));
      end
      if (t.segs[i].resp > worst) worst = t.segs[i].resp;
    end
    if (s_bresp !== worst) begin
      fail($sformatf("BRESP %0d, expected %0d for ID %0h", s_bresp, worst, t.id));
    end
    void'(write_by_id[s_bid].pop_front());
    t.done       = 1'b1;
    t.done_cycle = cycle;
    writes_open--;
    writes_done++;
  endfunction

  always @(posedge clk) begin
    if (reset_req) begin
      s_bready <= 1'b0;
    end else begin
      if (s_bvalid && s_bready) begin
        check_b();
      end
      s_bready <= ($urandom_range(99) < bready_pct);
    end
  end

  // ==========================================================================
  // Slice side: line requests
  // ==========================================================================
  logic       [NUM_CLASSES-1:0] req_valid;
  logic       [NUM_CLASSES-1:0] req_ready;
  mnd_req_t                     req_req   [NUM_CLASSES];
  mnd_wdata_t                   req_wdata [NUM_CLASSES];

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_req
    assign req_valid[c] = req[c].valid;
    assign req_req[c]   = req[c].req;
    assign req_wdata[c] = req[c].wdata;
    assign req[c].ready = req_ready[c];
  end

  function automatic void check_request(int unsigned c, mnd_req_t r, mnd_wdata_t wd);
    Txn          t;
    Txn          older;
    Segment      seg;
    Pending      p;
    int          index;
    int unsigned roll;
    index = -1;
    if (!r.write) demand_page[page_key(r.stamp.part, r.line)] = 1'b1;
    if (r.write) begin
      for (int i = 0; i < write_by_id[r.axi_id].size(); i++) begin
        t = write_by_id[r.axi_id][i];
        if (index < 0 && t.next_seg < t.segs.size()) index = i;
      end
    end else begin
      for (int i = 0; i < read_by_id[r.axi_id].size(); i++) begin
        t = read_by_id[r.axi_id][i];
        if (index < 0 && t.next_seg < t.segs.size()) index = i;
      end
    end
    if (index < 0) begin
      fail($sformatf(
           "unexpected %s request for ID %0h line %0h", r.write ? "write" : "read", r.axi_id, r.line
           ));
      return;
    end
    t   = r.write ? write_by_id[r.axi_id][index] : read_by_id[r.axi_id][index];
    seg = t.segs[t.next_seg];

    // Same-ID class rule: every older transaction of the ID shares the class
    for (int i = 0; i < index; i++) begin
      older = r.write ? write_by_id[r.axi_id][i] : read_by_id[r.axi_id][i];
      if (older.lat_class != t.lat_class) begin
        fail($sformatf(
             "ID %0h issued in class %0d while class %0d is outstanding",
             t.id,
             t.lat_class,
             older.lat_class
             ));
      end
    end

    if (r.line !== LINE_ADDR_W'(seg.line)) begin
      fail($sformatf(
           "line %0h, expected %0h (ID %0h segment %0d)", r.line, seg.line, t.id, t.next_seg));
    end
    if (r.beats !== seg.beats) begin
      fail($sformatf("beats %b, expected %b for line %0h", r.beats, seg.beats, seg.line));
    end
    if (r.first_beat !== 1'(seg.first_beat)) begin
      fail($sformatf(
           "first beat %0d, expected %0d for line %0h (ID %0h address %0h)",
           r.first_beat,
           seg.first_beat,
           seg.line,
           t.id,
           t.addr
           ));
    end
    if (c != t.lat_class) begin
      fail($sformatf("line %0h on class queue %0d, expected %0d", seg.line, c, t.lat_class));
    end
    if (r.port !== PORT_W'(PORT)) begin
      fail($sformatf("port %0d", r.port));
    end
    if (r.stamp !== t.stamp) begin
      fail($sformatf("stamp %h, expected %h for ID %0h", r.stamp, t.stamp, t.id));
    end
    if (t.write) begin
      if (wd.be !== seg.be) begin
        fail($sformatf("byte enables %h, expected %h for line %0h", wd.be, seg.be, seg.line));
      end
      for (int b = 0; b < LINE_BE_W; b++) begin
        if (seg.be[b] && wd.data[8*b+:8] !== seg.data[8*b+:8]) begin
          fail($sformatf("write byte %0d of line %0h wrong", b, seg.line));
          break;
        end
      end
      if (r.full !== (&seg.be)) fail($sformatf("full %0b for line %0h", r.full, seg.line));
      if (r.stash !== t.user[3]) fail("stash hint wrong");
      if (r.readers !== READERS_W'(t.user >> 4)) fail("reader count wrong");
    end else begin
      if (r.full || r.stash || r.readers != 0) fail("read request with write fields set");
    end

    if (t.next_seg == 0) t.first_req_cycle = cycle;
    seg.request_cycle = cycle;
    seg.tag           = r.tag;
    seg.requested     = 1'b1;
    t.next_seg++;
    segments_checked++;

    roll = $urandom_range(99);
    seg.resp = (roll < error_pct) ? (($urandom_range(1) == 0) ? RESP_SLVERR : RESP_DECERR) :
        RESP_OKAY;

    p = new();
    p.txn = t;
    p.seg = seg;
    p.left = seg.beats;
    if (hold) begin
      p.due = HOLD_FOREVER;
    end else if (fixed_delay) begin
      p.due = cycle + delay_min;
    end else begin
      p.due = cycle + $urandom_range(delay_max, delay_min) + class_delay[c];
    end
    if (t.write) write_pending.push_back(p);
    else read_pending.push_back(p);
  endfunction

  always @(posedge clk) begin
    if (reset_req) begin
      req_ready <= '0;
    end else begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (req_valid[c] && req_ready[c]) begin
          check_request(c, req_req[c], req_wdata[c]);
        end
        req_ready[c] <= ($urandom_range(99) < req_ready_pct);
      end
    end
  end

  // ==========================================================================
  // Slice side: prefetches
  // ==========================================================================
  // A prefetch must lie in a page that its partition has read. During a
  // stream phase its stamp must be the stream's, and its lines are counted.
  logic                     pf_ready;
  bit                       demand_page   [longint unsigned];
  int unsigned              pf_count      [longint unsigned];
  int unsigned              pf_taken;
  int unsigned              pf_taken_held;
  bit                       stream_active;
  logic        [PART_W-1:0] stream_part;
  logic                     accept_q;
  logic        [       1:0] head_gen_q;

  assign pf_req.ready = pf_ready;

  typedef struct {
    longint                 cycle;
    logic [PART_W-1:0]      part;
    logic [LINE_ADDR_W-1:0] line;
  } Taken;

  Taken pf_log[$];

  function automatic longint unsigned page_key(logic [PART_W-1:0] part,
                                               logic [LINE_ADDR_W-1:0] line);
    return (longint'(part) << LINE_ADDR_W) | longint'(line >> PAGE_LINES_W);
  endfunction

  function automatic void check_prefetch(mnd_req_t r);
    if (r.write || r.beats != '1 || r.first_beat || r.full || r.stash || r.readers != '0 ||
        r.tag != '0 || r.axi_id != '0 || r.port != PORT_W'(PORT)) begin
      fail($sformatf("prefetch of line %h has wrong fixed fields", r.line));
    end
    if (!demand_page.exists(page_key(r.stamp.part, r.line))) begin
      fail($sformatf(
           "prefetch of line %h in a page that partition %0d has not read", r.line, r.stamp.part));
    end
    if (stream_active && (r.stamp.part != stream_part || r.stamp.cfg != part_cfg[stream_part] ||
                          r.stamp.part_en != part_en || r.stamp.gen != gen)) begin
      fail($sformatf("prefetch of line %h carries a stamp other than the stream's", r.line));
    end
    if (pf_count.exists(r.line)) pf_count[r.line]++;
    else pf_count[r.line] = 1;
    pf_taken++;
    pf_log.push_back('{cycle: cycle, part: r.stamp.part, line: r.line});
  endfunction

  always @(posedge clk) begin
    accept_q <= accept;
    if (reset_req) begin
      pf_ready   <= 1'b0;
      head_gen_q <= '0;
    end else begin
      if (pf_req.valid && pf_ready) begin
        check_prefetch(pf_req.req);
        if (!accept && !accept_q) pf_taken_held++;
      end
      // The flags show the queue of the cycle before
      if ((pf_gen_busy & head_gen_q) != head_gen_q) begin
        fail($sformatf(
             "pf_gen_busy %b misses generation flags %b of the prefetch offered",
             pf_gen_busy,
             head_gen_q
             ));
      end
      head_gen_q <= pf_req.valid ? 2'(1 << pf_req.req.stamp.gen) : '0;
      pf_ready   <= ($urandom_range(99) < pf_ready_pct);
    end
  end

  // ==========================================================================
  // Slice side: read data, out of order
  // ==========================================================================
  // A hit sends the beat of the first transfer first, a fill sends beat 0
  // first. Fixed-delay runs model hits only. In the other runs the second
  // beat of a line may come later, after beats of other lines, as fill data
  // does when memory interleaves its responses.
  Pending      rd_cur;
  int unsigned rd_beat;

  function automatic Pending take_due(ref Pending list[$]);
    int eligible[$];
    int pick;
    Pending p;
    foreach (list[i]) begin
      if (list[i].due <= cycle) eligible.push_back(i);
    end
    if (eligible.size() == 0) return null;
    // Fixed-delay runs answer in request order, the others out of order
    pick = fixed_delay ? eligible[0] : eligible[$urandom_range(eligible.size() - 1)];
    p    = list[pick];
    list.delete(pick);
    return p;
  endfunction

  function automatic void release_all();
    foreach (read_pending[i]) read_pending[i].due = cycle;
    foreach (write_pending[i]) write_pending[i].due = cycle;
  endfunction

  always @(posedge clk) begin
    if (reset_req) begin
      rdata.valid <= 1'b0;
      rd_cur = null;
    end else begin
      if (rdata.valid && rdata.ready) begin
        rd_cur.left[rd_beat] = 1'b0;
        if (rd_cur.left == '0) begin
          rd_cur = null;
        end else if (!fixed_delay && $urandom_range(1) == 0) begin
          rd_cur.due = cycle + $urandom_range(8);
          read_pending.push_back(rd_cur);
          rd_cur = null;
        end else begin
          rd_beat = 1 - rd_beat;
        end
      end
      if (rd_cur == null) begin
        rd_cur = take_due(read_pending);
        if (rd_cur != null) begin
          if (rd_cur.left != 2'b11) begin
            rd_beat = rd_cur.left[0] ? 0 : 1;
          end else if (!fill_order && (fixed_delay || $urandom_range(1) == 0)) begin
            rd_beat = rd_cur.seg.first_beat;
          end else begin
            rd_beat = 0;
          end
        end
      end
      if (rd_cur != null) begin
        rdata.valid     <= 1'b1;
        rdata.beat.port <= PORT_W'(PORT);
        rdata.beat.tag  <= rd_cur.seg.tag;
        rdata.beat.beat <= 1'(rd_beat);
        rdata.beat.last <= (rd_cur.left != 2'b11);
        rdata.beat.resp <= mnd_resp_e'(rd_cur.seg.resp);
        rdata.beat.data <= pattern(rd_cur.seg.line, rd_beat);
        if (rd_cur.seg.sent == '0) rd_cur.seg.first_data_cycle = cycle + 1;
        if (rd_beat == rd_cur.seg.first_beat) rd_cur.seg.need_data_cycle = cycle + 1;
        rd_cur.seg.sent[rd_beat] = 1'b1;
      end else begin
        rdata.valid <= 1'b0;
        rdata.beat  <= 'x;
      end
    end
  end

  // ==========================================================================
  // Slice side: write acknowledgements, out of order
  // ==========================================================================
  Pending wk_cur;

  always @(posedge clk) begin
    if (reset_req) begin
      wack.valid <= 1'b0;
      wk_cur = null;
    end else begin
      if (wack.valid && wack.ready) begin
        wk_cur = null;
      end
      if (wk_cur == null) begin
        wk_cur = take_due(write_pending);
      end
      if (wk_cur != null) begin
        wack.valid    <= 1'b1;
        wack.ack.port <= PORT_W'(PORT);
        wack.ack.tag  <= wk_cur.seg.tag;
        wack.ack.resp <= mnd_resp_e'(wk_cur.seg.resp);
        wk_cur.seg.acked = 1'b1;
      end else begin
        wack.valid <= 1'b0;
        wack.ack   <= 'x;
      end
    end
  end

  // ==========================================================================
  // Quiet outputs in reset, known outputs out of reset
  // ==========================================================================
  always @(posedge clk) begin
    if (!rst_n && (s_arready || s_awready || s_wready || s_rvalid || s_bvalid)) begin
      fail("AXI handshake signal active in reset");
    end
    if (rst_n && $isunknown({s_arready, s_awready, s_wready, s_rvalid, s_bvalid})) begin
      fail($sformatf(
           "unknown handshake output: ARREADY %b AWREADY %b WREADY %b RVALID %b BVALID %b",
           s_arready,
           s_awready,
           s_wready,
           s_rvalid,
           s_bvalid
           ));
    end
    if (rst_n && s_rvalid && $isunknown({s_rid, s_rlast, s_rresp})) begin
      fail("RID, RLAST or RRESP unknown with RVALID");
    end
    if (rst_n && s_bvalid && $isunknown({s_bid, s_bresp})) begin
      fail("BID or BRESP unknown with BVALID");
    end
  end

  // ==========================================================================
  // Phase control
  // ==========================================================================
  function automatic void set_knobs(int unsigned rready, int unsigned bready,
                                    int unsigned req_ready, int unsigned gap, int unsigned w_gap,
                                    int unsigned dmin, int unsigned dmax, int unsigned err);
    rready_pct    = rready;
    bready_pct    = bready;
    req_ready_pct = req_ready;
    pf_ready_pct  = req_ready;
    addr_gap_max  = gap;
    w_gap_pct     = w_gap;
    delay_min     = dmin;
    delay_max     = dmax;
    error_pct     = err;
    hold          = 1'b0;
    fixed_delay   = 1'b0;
    fill_order    = 1'b0;
    for (int c = 0; c < NUM_CLASSES; c++) class_delay[c] = 0;
  endfunction

  function automatic bit idle();
    return ar_plan.size() == 0 && aw_plan.size() == 0 && w_plan.size() == 0 &&
        ar_cur == null && aw_cur == null && w_cur == null && reads_open == 0 &&
        writes_open == 0;
  endfunction

  task automatic wait_idle(string name);
    longint start;
    start = cycle;
    while (!idle()) begin
      @(posedge clk);
      if (cycle - start > PHASE_TIMEOUT) begin
        $fatal(1, "%s: not idle after %0d cycles (%0d reads, %0d writes open)", name,
               PHASE_TIMEOUT, reads_open, writes_open);
      end
    end
    repeat (5) @(posedge clk);
    if (old_gen_busy) fail($sformatf("%s: old_gen_busy high with nothing outstanding", name));
    $display("[%0d] %s done: %0d reads, %0d writes, %0d segments, %0d R beats", cycle, name,
             reads_done, writes_done, segments_checked, r_beats_checked);
  endtask

  task automatic do_reset(int unsigned cycles);
    @(negedge clk);
    reset_req = 1'b1;
    repeat (cycles) @(negedge clk);
    clear_scoreboard();
    reset_req = 1'b0;
    @(posedge clk);
    reset_release_cycle = cycle;
  endtask

  // ==========================================================================
  // Random traffic
  // ==========================================================================
  // Reserved values are served by the rules of section 3.2: AxBURST 2'b11 as
  // INCR, AxSIZE above 5 as 5, and a line request without byte enables as a
  // partial write. A WLAST that disagrees with AWLEN is not driven, because
  // the port's bound checker refuses it as a protocol error.
  task automatic reserved_phase();
    for (int k = 0; k < 48; k++) begin
      Txn t;
      t = make_txn(k % 2 == 1, k % 8, 64'h30_0000_0000);
      case (k % 6)
        0, 1: begin
          t.burst = 3;
          t.len   = $urandom_range(7);
          t.addr  = t.addr & ~64'hFFF;
        end
        2, 3: begin
          t.burst     = 1;
          t.size      = 5;
          t.wire_size = 6 + (k % 2);
          t.len       = $urandom_range(5);
          t.addr      = t.addr & ~64'hFFF;
        end
        default: begin
          t.burst = 1;
          t.size  = 5;
          t.len   = $urandom_range(1, 5);
          t.addr  = t.addr & ~64'hFFF;
        end
      endcase
      t.segs.delete();
      t.xfer_addr.delete();
      t.xfer_seg.delete();
      t.wdata.delete();
      t.wstrb.delete();
      build(t, 80);
      if (t.write && k % 6 >= 4) begin
        foreach (t.wstrb[i]) t.wstrb[i] = '0;
        foreach (t.segs[i]) begin
          t.segs[i].be   = '0;
          t.segs[i].data = '0;
        end
      end
      plan(t);
    end
    wait_idle("reserved values");
  endtask

  task automatic random_phase(string name, int unsigned reads, int unsigned writes,
                              int unsigned id_range);
    for (int i = 0; i < reads; i++) begin
      plan(make_txn(1'b0, $urandom_range(id_range - 1), 64'h10_0000_0000));
    end
    for (int i = 0; i < writes; i++) begin
      plan(make_txn(1'b1, $urandom_range(id_range - 1), 64'h20_0000_0000));
    end
    wait_idle(name);
  endtask

  // ==========================================================================
  // Directed: hit-path timing
  // ==========================================================================
  // One-line reads of several shapes, four of them starting in the upper beat
  function automatic Txn make_shaped_read(int unsigned k);
    Txn              t;
    longint unsigned line;
    line = 64'h40_0000 + k;
    t    = make_line_read(k, line, $urandom_range(15), $urandom_range(7));
    case (k % 6)
      1: begin  // WRAP of two 32-byte transfers from the upper beat
        t.addr  = (line << 6) + 32;
        t.burst = 2;
      end
      2: begin  // unaligned INCR inside the upper beat
        t.addr = (line << 6) + 41;
        t.size = 3;
        t.len  = 2;
      end
      3: begin  // FIXED in the upper beat
        t.addr  = (line << 6) + 48;
        t.size  = 2;
        t.burst = 0;
        t.len   = 3;
      end
      4: begin  // WRAP of four 16-byte transfers from the upper beat
        t.addr  = (line << 6) + 48;
        t.size  = 4;
        t.burst = 2;
        t.len   = 3;
      end
      5: begin  // INCR into the upper beat from the lower one
        t.addr = (line << 6) + 24;
        t.size = 3;
        t.len  = 4;
      end
      default: ;
    endcase
    t.segs.delete();
    t.xfer_addr.delete();
    t.xfer_seg.delete();
    build(t, 100);
    return t;
  endfunction

  // The first R beat leaves in the cycle its beat arrives, whether the line
  // comes in hit order (needed beat first) or fill order (beat 0 first).
  task automatic hit_latency_phase();
    Txn t;
    set_knobs(100, 100, 100, 0, 0, 8, 8, 0);
    fixed_delay = 1'b1;
    for (int k = 0; k < 24; k++) begin
      fill_order = (k >= 12);
      t = make_shaped_read(k % 12);
      t.id = k;
      plan(t);
      wait_idle(fill_order ? "fill-order latency" : "hit latency");
      if (t.first_req_cycle - t.addr_cycle != 2) begin
        fail($sformatf(
             "line request %0d cycles after the AR handshake, expected 2",
             t.first_req_cycle - t.addr_cycle
             ));
      end
      if (t.first_r_cycle != t.segs[0].need_data_cycle) begin
        fail($sformatf(
             "first R beat in cycle %0d, its line beat arrived in cycle %0d",
             t.first_r_cycle,
             t.segs[0].need_data_cycle
             ));
      end
      if (!fill_order && t.segs[0].need_data_cycle != t.segs[0].first_data_cycle) begin
        fail("hit-order model sent another beat first");
      end
    end
    fill_order = 1'b0;
  endtask

  // ==========================================================================
  // Directed: one line request per cycle per channel
  // ==========================================================================
  function automatic void check_request_rate(string name, Segment segs[$]);
    for (int i = 1; i < segs.size(); i++) begin
      if (segs[i].request_cycle != segs[i-1].request_cycle + 1) begin
        fail($sformatf(
             "%s: line request %0d in cycle %0d, previous in cycle %0d",
             name,
             i,
             segs[i].request_cycle,
             segs[i-1].request_cycle
             ));
        return;
      end
    end
  endfunction

  task automatic throughput_phase();
    Txn     burst;
    Txn     lines [$];
    Segment segs  [$];
    set_knobs(100, 100, 100, 0, 0, 6, 6, 0);
    fixed_delay = 1'b1;

    // One 4 KiB read burst: 64 lines in 64 cycles, then 128 R beats back to back
    burst = new();
    burst.write = 1'b0;
    burst.id    = 11;
    burst.addr  = 64'hA0_0000 << 6;
    burst.size  = 5;
    burst.burst = 1;
    burst.len   = 127;
    burst.qos   = 0;
    burst.user  = 0;
    stamp_txn(burst);
    build(burst, 100);
    plan(burst);
    wait_idle("read burst rate");
    check_request_rate("read burst", burst.segs);
    if (burst.last_r_cycle - burst.first_r_cycle != 127) begin
      fail($sformatf("128 R beats took %0d cycles", burst.last_r_cycle - burst.first_r_cycle + 1));
    end

    // Single-line reads of one class back to back
    segs.delete();
    for (int i = 0; i < 32; i++) begin
      lines.push_back(make_line_read(32 + i, 64'hA1_0000 + i, 0, 0));
      plan(lines[i]);
    end
    wait_idle("read line rate");
    foreach (lines[i]) segs.push_back(lines[i].segs[0]);
    check_request_rate("single-line reads", segs);

    // Single-beat writes back to back, one line each
    lines.delete();
    segs.delete();
    for (int i = 0; i < 32; i++) begin
      lines.push_back(make_line_write(i, 64'hA2_0000 + i, 0, 0, 0));
      plan(lines[i]);
    end
    wait_idle("write line rate");
    foreach (lines[i]) segs.push_back(lines[i].segs[0]);
    check_request_rate("single-beat writes", segs);
  endtask

  // ==========================================================================
  // Directed: outstanding limits
  // ==========================================================================
  task automatic wait_stall(ref int unsigned handshakes);
    int unsigned last;
    int unsigned still;
    still = 0;
    last  = handshakes;
    while (still < 200) begin
      @(posedge clk);
      if (handshakes == last) begin
        still++;
      end else begin
        still = 0;
        last  = handshakes;
      end
    end
  endtask

  task automatic limit_phase();
    set_knobs(100, 100, 100, 0, 0, 1, 20, 0);
    hold          = 1'b1;
    ar_handshakes = 0;
    for (int i = 0; i < RD_TXNS + 6; i++) begin
      // Distinct IDs, so the same-ID class rule cannot hold the channel
      plan(make_line_read(i, 64'h50_0000 + i, $urandom_range(15), $urandom_range(7)));
    end
    wait_stall(ar_handshakes);
    if (ar_handshakes != RD_TXNS) begin
      fail($sformatf("%0d reads accepted with responses held, expected %0d", ar_handshakes, RD_TXNS
           ));
    end
    hold = 1'b0;
    release_all();
    wait_idle("read limit");

    set_knobs(100, 100, 100, 0, 0, 1, 20, 0);
    hold          = 1'b1;
    aw_handshakes = 0;
    for (int i = 0; i < WR_TXNS + 6; i++) begin
      plan(make_line_write(i, 64'h60_0000 + i, $urandom_range(15), $urandom_range(63), 0));
    end
    wait_stall(aw_handshakes);
    if (aw_handshakes != WR_TXNS) begin
      fail($sformatf("%0d writes accepted with acks held, expected %0d", aw_handshakes, WR_TXNS));
    end
    hold = 1'b0;
    release_all();
    wait_idle("write limit");
  endtask

  // ==========================================================================
  // Directed: same-ID class rule
  // ==========================================================================
  // The second transaction of an ID in another class is taken into the
  // address register at once and waits there, and the port takes no further
  // address until it has left.
  // The bound on the first request after the wait covers the W beats of a
  // two-beat write.
  function automatic void check_class_wait(string kind, Txn slow, Txn fast, Txn next,
                                           int unsigned issue_bound);
    if (fast.addr_cycle > slow.addr_cycle + 4) begin
      fail($sformatf(
           "%s of the second class accepted only in cycle %0d, the first in %0d",
           kind,
           fast.addr_cycle,
           slow.addr_cycle
           ));
    end
    if (fast.first_req_cycle <= slow.done_cycle) begin
      fail($sformatf(
           "%s of the second class issued in cycle %0d, the first finished in %0d",
           kind,
           fast.first_req_cycle,
           slow.done_cycle
           ));
    end
    if (fast.first_req_cycle > slow.done_cycle + issue_bound) begin
      fail($sformatf(
           "%s held until cycle %0d after the first finished in %0d",
           kind,
           fast.first_req_cycle,
           slow.done_cycle
           ));
    end
    if (next.addr_cycle <= slow.done_cycle) begin
      fail($sformatf(
           "%s of another ID accepted in cycle %0d while one waited until %0d",
           kind,
           next.addr_cycle,
           slow.done_cycle
           ));
    end
    if (next.addr_cycle > slow.done_cycle + 2) begin
      fail($sformatf(
           "%s of another ID accepted only in cycle %0d, the wait ended in %0d",
           kind,
           next.addr_cycle,
           slow.done_cycle
           ));
    end
  endfunction

  task automatic class_rule_phase();
    Txn slow_read;
    Txn fast_read;
    Txn next_read;
    Txn slow_write;
    Txn fast_write;
    Txn next_write;
    // Partition 0 is bulk and partition 1 critical
    @(negedge clk);
    part_cfg[0].lat_class = CLASS_BULK;
    part_cfg[1].lat_class = CLASS_CRIT;
    qos_map[{3'd0, 4'd0}] = 3'd0;
    qos_map[{3'd0, 4'd1}] = 3'd1;
    set_knobs(100, 100, 100, 0, 0, 1, 4, 0);
    class_delay[CLASS_BULK] = 150;
    slow_read = make_line_read(5, 64'h70_0000, 0, 0);
    fast_read = make_line_read(5, 64'h70_0001, 1, 0);
    next_read = make_line_read(6, 64'h70_0002, 1, 0);
    slow_write = make_line_write(9, 64'h71_0000, 0, 0, 1);
    fast_write = make_line_write(9, 64'h71_0001, 1, 0, 1);
    next_write = make_line_write(10, 64'h71_0002, 1, 0, 1);
    plan(slow_read);
    plan(fast_read);
    plan(next_read);
    plan(slow_write);
    plan(fast_write);
    plan(next_write);
    wait_idle("class rule");
    check_class_wait("AR", slow_read, fast_read, next_read, 2);
    check_class_wait("AW", slow_write, fast_write, next_write, 4);
  endtask

  // ==========================================================================
  // Directed: accept gating
  // ==========================================================================
  task automatic accept_phase();
    set_knobs(100, 100, 100, 0, 0, 1, 10, 0);
    @(negedge clk);
    accept        = 1'b0;
    ar_handshakes = 0;
    aw_handshakes = 0;
    for (int i = 0; i < 8; i++) begin
      plan(make_txn(1'b0, $urandom_range(15), 64'h10_0000_0000));
      plan(make_txn(1'b1, $urandom_range(15), 64'h20_0000_0000));
    end
    pf_taken_held = 0;
    repeat (300) @(negedge clk);
    if (ar_handshakes != 0 || aw_handshakes != 0) begin
      fail($sformatf("%0d AR and %0d AW accepted while accept was low", ar_handshakes, aw_handshakes
           ));
    end
    // With the router always ready, no prefetch can still wait from before
    if (pf_taken_held != 0) begin
      fail($sformatf("%0d prefetches taken while accept was low", pf_taken_held));
    end
    accept = 1'b1;
    wait_idle("accept gating");
  endtask

  // ==========================================================================
  // Directed: stream prefetch
  // ==========================================================================
  // One stream of single-line reads in a fresh page, stepping by stride lines.
  // Once the reads stop, every line after the last read up to the distance,
  // clamped to the page, must have been prefetched exactly once. Prefetching
  // starts after the confirming read, the third, and no line is prefetched
  // twice.
  task automatic wait_prefetch_drain(string name);
    longint      start;
    int unsigned quiet;
    start = cycle;
    quiet = 0;
    // A partition at its stamp limit pauses for up to PF_WINDOW cycles
    while (quiet < PF_WINDOW + 8) begin
      @(posedge clk);
      quiet = (pf_req.valid || pf_gen_busy != '0) ? 0 : quiet + 1;
      if (cycle - start > PHASE_TIMEOUT) begin
        $fatal(1, "%s: prefetch queue not drained after %0d cycles", name, PHASE_TIMEOUT);
      end
    end
  endtask

  task automatic stream_phase(string name, bit down, longint unsigned page,
                              int unsigned first_offset, int unsigned reads, int unsigned stride,
                              int unsigned distance, int unsigned router_pct);
    Txn              t;
    longint unsigned page_first;
    longint unsigned line;
    longint unsigned last;
    longint unsigned want_low;
    longint unsigned want_high;
    longint unsigned allow_low;
    longint unsigned allow_high;
    int unsigned     taken_before;
    set_knobs(100, 100, 100, 0, 0, 1, 10, 0);
    pf_ready_pct = router_pct;
    for (int p = 0; p < NUM_PARTS; p++) begin
      part_cfg[p].read_alloc = 1'b1;
      pf_cfg[p].enable       = 1'b1;
      pf_cfg[p].distance     = PF_DIST_W'(distance);
    end

    // A held port clears the table of earlier streams
    @(negedge clk);
    accept = 1'b0;
    repeat (4) @(negedge clk);
    accept = 1'b1;
    wait_prefetch_drain(name);
    pf_count.delete();
    taken_before = pf_taken;

    page_first   = page << PAGE_LINES_W;
    line         = page_first + first_offset;
    for (int k = 0; k < reads; k++) begin
      t    = make_line_read(5, line, 2, 1);
      last = line;
      if (k == 0) stream_part = t.stamp.part;
      plan(t);
      line = down ? line - stride : line + stride;
    end
    stream_active = 1'b1;
    wait_idle(name);
    wait_prefetch_drain(name);
    stream_active = 1'b0;

    if (down) begin
      want_high  = last - 1;
      want_low   = (last - page_first > distance) ? last - distance : page_first;
      allow_high = page_first + first_offset - 2 * stride - 1;
      allow_low  = want_low;
    end else begin
      want_low   = last + 1;
      want_high  = (page_first + 63 - last > distance) ? last + distance : page_first + 63;
      allow_low  = page_first + first_offset + 2 * stride + 1;
      allow_high = want_high;
    end
    for (longint unsigned l = want_low; l <= want_high; l++) begin
      if (!pf_count.exists(l)) fail($sformatf("%s: line %h not prefetched", name, l));
    end
    foreach (pf_count[l]) begin
      if (pf_count[l] != 1)
        fail($sformatf("%s: line %h prefetched %0d times", name, l, pf_count[l]));
      if (l < allow_low || l > allow_high) begin
        fail($sformatf("%s: line %h prefetched outside %h to %h", name, l, allow_low, allow_high));
      end
    end
    $display("[%0d] %s: %0d prefetches", cycle, name, pf_taken - taken_before);
  endtask


  // ==========================================================================
  // Directed: stamp window and advance over issued lines
  // ==========================================================================
  // Settings of the stream phases, with every partition prefetching
  task automatic window_setup(string name, int unsigned distance);
    set_knobs(100, 100, 100, 0, 0, 1, 10, 0);
    pf_ready_pct = 100;
    for (int p = 0; p < NUM_PARTS; p++) begin
      part_cfg[p].read_alloc = 1'b1;
      pf_cfg[p].enable       = 1'b1;
      pf_cfg[p].distance     = PF_DIST_W'(distance);
    end
    @(negedge clk);
    accept = 1'b0;
    repeat (4) @(negedge clk);
    accept = 1'b1;
    wait_prefetch_drain(name);
    pf_count.delete();
    pf_log.delete();
  endtask

  // Stamps of one partition in any PF_WINDOW cycles, from the prefetches
  // taken at once by a router that is always ready
  function automatic int unsigned window_peak(logic [PART_W-1:0] part);
    int unsigned peak = 0;
    foreach (pf_log[i]) begin
      int unsigned count = 0;
      if (pf_log[i].part != part) continue;
      for (int j = i; j < pf_log.size() && pf_log[j].cycle < pf_log[i].cycle + PF_WINDOW; j++) begin
        if (pf_log[j].part == part) count++;
      end
      if (count > peak) peak = count;
    end
    return peak;
  endfunction

  function automatic int unsigned taken_of(logic [PART_W-1:0] part);
    int unsigned count = 0;
    foreach (pf_log[i]) if (pf_log[i].part == part) count++;
    return count;
  endfunction

  function automatic void check_once(string name);
    foreach (pf_count[l]) begin
      if (pf_count[l] != 1)
        fail($sformatf("%s: line %h prefetched %0d times", name, l, pf_count[l]));
    end
  endfunction

  // Three reads at one line per cycle confirm a stream of distance 32 at
  // the page start. The first 24 lines leave at once, the rest only after
  // the first stamps have left the window.
  task automatic window_pause_phase();
    Txn                           t;
    longint unsigned              first;
    logic            [PART_W-1:0] part;
    window_setup("stamp window pause", 32);
    first = 64'h0AC_0000 << PAGE_LINES_W;
    for (int k = 0; k < 3; k++) begin
      t = make_line_read(5, first + k, 2, 1);
      if (k == 0) part = t.stamp.part;
      plan(t);
    end
    wait_idle("stamp window pause");
    wait_prefetch_drain("stamp window pause");

    for (longint unsigned l = first + 3; l <= first + 34; l++) begin
      if (!pf_count.exists(l)) fail($sformatf("stamp window pause: line %h not prefetched", l));
    end
    check_once("stamp window pause");
    if (taken_of(part) != 32) begin
      fail($sformatf("stamp window pause: %0d prefetches, expected 32", taken_of(part)));
    end else begin
      longint burst = pf_log[PF_WINDOW_LIMIT-1].cycle - pf_log[0].cycle;
      longint resume = pf_log[PF_WINDOW_LIMIT].cycle - pf_log[0].cycle;
      if (burst > PF_WINDOW_LIMIT + 2) begin
        fail($sformatf(
             "stamp window pause: the first %0d prefetches took %0d cycles",
             PF_WINDOW_LIMIT,
             burst + 1
             ));
      end
      if (resume < PF_WINDOW || resume > PF_WINDOW + 4) begin
        fail($sformatf(
             "stamp window pause: prefetch %0d left %0d cycles after the first",
             PF_WINDOW_LIMIT + 1,
             resume
             ));
      end
    end
    if (window_peak(part) > PF_WINDOW_LIMIT) begin
      fail($sformatf(
           "stamp window pause: %0d prefetches in %0d cycles", window_peak(part), PF_WINDOW));
    end
    $display("[%0d] stamp window pause: %0d prefetches", cycle, pf_log.size());
  endtask

  // A partition at its limit does not hold back another partition
  task automatic window_partitions_phase();
    Txn                           t;
    longint unsigned              page_a;
    longint unsigned              page_b;
    logic            [PART_W-1:0] part_a;
    logic            [PART_W-1:0] part_b;
    int unsigned                  qos_b;
    longint                       pause_end;
    int unsigned                  b_in_pause;
    window_setup("stamp window, two partitions", 32);
    page_a = 64'h0AC_0001 << PAGE_LINES_W;
    page_b = 64'h0AC_0002 << PAGE_LINES_W;
    part_a = qos_map[{PART_ID_W'(1), QOS_W'(2)}];
    qos_b  = 16;
    for (int q = 0; q < (1 << QOS_W); q++) begin
      if (qos_map[{PART_ID_W'(1), QOS_W'(q)}] != part_a) qos_b = q;
    end
    if (qos_b == 16) begin
      fail("stamp window, two partitions: every QoS value maps to one partition");
      return;
    end
    part_b = qos_map[{PART_ID_W'(1), QOS_W'(qos_b)}];

    // B starts as soon as A's first prefetch is taken
    for (int k = 0; k < 3; k++) plan(make_line_read(5, page_a + k, 2, 1));
    while (pf_log.size() == 0) @(posedge clk);
    for (int k = 0; k < 3; k++) plan(make_line_read(6, page_b + k, qos_b, 1));
    wait_idle("stamp window, two partitions");
    wait_prefetch_drain("stamp window, two partitions");

    check_once("stamp window, two partitions");
    if (taken_of(part_a) != 32 || taken_of(part_b) != 32) begin
      fail($sformatf(
           "stamp window, two partitions: %0d and %0d prefetches, expected 32 each",
           taken_of(
               part_a
           ),
           taken_of(
               part_b
           )
           ));
      return;
    end
    // Partition B issues while A waits for its first stamps to leave
    pause_end  = -1;
    b_in_pause = 0;
    foreach (pf_log[i]) begin
      if (pf_log[i].part == part_a && pause_end < 0 && i > 0 &&
          pf_log[i].cycle - pf_log[0].cycle >= PF_WINDOW) begin
        pause_end = pf_log[i].cycle;
      end
    end
    foreach (pf_log[i]) begin
      if (pf_log[i].part == part_b && pf_log[i].cycle < pause_end) b_in_pause++;
    end
    if (b_in_pause < PF_WINDOW_LIMIT) begin
      fail($sformatf(
           "stamp window, two partitions: %0d prefetches of B while A was at its limit, expected %0d",
           b_in_pause,
           PF_WINDOW_LIMIT
           ));
    end
    if (window_peak(part_a) > PF_WINDOW_LIMIT || window_peak(part_b) > PF_WINDOW_LIMIT) begin
      fail("stamp window, two partitions: a partition passed its window limit");
    end
    $display("[%0d] stamp window, two partitions: %0d prefetches, %0d of B during the pause",
             cycle, pf_log.size(), b_in_pause);
  endtask

  // Bursts of four lines with gaps of four lines, distance 8. Each burst
  // starts on a line that the entry has already issued, so the stream keeps
  // one entry and no line is prefetched twice.
  task automatic burst_gap_phase();
    Txn              t;
    longint unsigned first;
    longint unsigned line;
    longint unsigned last;
    window_setup("bursts with gaps", 8);
    first = 64'h0AC_0003 << PAGE_LINES_W;
    line = first;
    stream_active = 1'b1;
    for (int b = 0; b < 6; b++) begin
      for (int k = 0; k < 4; k++) begin
        t = make_line_read(5, line + k, 2, 1);
        if (b == 0 && k == 0) stream_part = t.stamp.part;
        plan(t);
        last = line + k;
      end
      wait_idle("bursts with gaps");
      repeat (20) @(posedge clk);
      line += 8;
    end
    wait_prefetch_drain("bursts with gaps");
    stream_active = 1'b0;

    check_once("bursts with gaps");
    for (longint unsigned l = first + 3; l <= last + 8; l++) begin
      if (!pf_count.exists(l)) fail($sformatf("bursts with gaps: line %h not prefetched", l));
    end
    foreach (pf_count[l]) begin
      if (l < first + 3 || l > last + 8) fail($sformatf("bursts with gaps: line %h prefetched", l));
    end
    $display("[%0d] bursts with gaps: %0d prefetches", cycle, pf_log.size());
  endtask

  // ==========================================================================
  // Directed: admission generation
  // ==========================================================================
  task automatic generation_phase();
    Txn          old_reads     [$];
    Txn          new_read;
    int unsigned seen;
    int unsigned reads_before;
    int unsigned writes_before;
    set_knobs(100, 100, 100, 0, 0, 1, 4, 0);
    @(negedge clk);
    hold          = 1'b1;
    gen           = 1'b0;
    seen          = segments_checked;
    reads_before  = reads_done;
    writes_before = writes_done;
    for (int i = 0; i < 4; i++) begin
      old_reads.push_back(make_line_read(i, 64'h80_0000 + i, $urandom_range(15), 0));
      plan(old_reads[i]);
    end
    plan(make_line_write(7, 64'h81_0000, 0, 0, 0));
    while (segments_checked < seen + 5) @(negedge clk);
    repeat (3) @(negedge clk);
    if (old_gen_busy) fail("old_gen_busy high before the generation changed");
    gen = 1'b1;
    #1;
    if (!old_gen_busy) fail("old_gen_busy low with generation 0 transactions outstanding");
    new_read = make_line_read(20, 64'h82_0000, 0, 0);
    plan(new_read);
    while (new_read.next_seg == 0) @(negedge clk);
    // Release the old generation only
    foreach (read_pending[i]) begin
      if (read_pending[i].txn != new_read) read_pending[i].due = cycle;
    end
    foreach (write_pending[i]) write_pending[i].due = cycle;
    while (reads_done < reads_before + 4 || writes_done < writes_before + 1) @(negedge clk);
    repeat (3) @(negedge clk);
    if (old_gen_busy) fail("old_gen_busy high with only new-generation work outstanding");
    if (!new_read.segs[0].requested || new_read.done) fail("new-generation read not held");
    gen = 1'b0;
    #1;
    if (!old_gen_busy) fail("old_gen_busy low after the generation changed back");
    hold = 1'b0;
    release_all();
    wait_idle("admission generation");
  endtask

  // A transaction accepted before the generation changes belongs to the old
  // generation, also while it waits in the address register for the class rule
  task automatic generation_wait_phase();
    Txn slow_read;
    Txn fast_read;
    set_knobs(100, 100, 100, 0, 0, 1, 4, 0);
    @(negedge clk);
    part_cfg[0].lat_class = CLASS_BULK;
    part_cfg[1].lat_class = CLASS_CRIT;
    qos_map[{3'd0, 4'd0}] = 3'd0;
    qos_map[{3'd0, 4'd1}] = 3'd1;
    hold                  = 1'b1;
    gen                   = 1'b0;
    slow_read             = make_line_read(12, 64'h83_0000, 0, 0);
    fast_read             = make_line_read(12, 64'h83_0001, 1, 0);
    plan(slow_read);
    plan(fast_read);
    while (!slow_read.segs[0].requested || fast_read.addr_cycle == 0) @(negedge clk);
    repeat (3) @(negedge clk);
    if (fast_read.segs[0].requested) fail("critical read issued while its ID was bulk");
    gen = 1'b1;
    #1;
    if (!old_gen_busy) fail("old_gen_busy low with an old read waiting in the address register");
    foreach (read_pending[i]) begin
      if (read_pending[i].txn == slow_read) read_pending[i].due = cycle;
    end
    while (!slow_read.done) @(negedge clk);
    while (!fast_read.segs[0].requested) @(negedge clk);
    repeat (3) @(negedge clk);
    if (!old_gen_busy) fail("old_gen_busy low with the formerly waiting read outstanding");
    hold = 1'b0;
    release_all();
    wait_idle("generation of a waiting read");
    gen = 1'b0;
  endtask

  // ==========================================================================
  // Directed: reset in mid-traffic, then an access in the first cycle
  // ==========================================================================
  task automatic reset_phase();
    Txn first_read;
    Txn first_write;
    set_knobs(70, 70, 70, 2, 20, 1, 40, 5);
    for (int i = 0; i < 60; i++) begin
      plan(make_txn(1'b0, $urandom_range(7), 64'h10_0000_0000));
      plan(make_txn(1'b1, $urandom_range(7), 64'h20_0000_0000));
    end
    repeat ($urandom_range(400, 150)) @(posedge clk);
    if (reads_open == 0 && writes_open == 0) fail("reset phase found no traffic in flight");
    set_knobs(100, 100, 100, 0, 0, 1, 10, 0);
    first_read  = make_line_read(3, 64'h90_0000, 1, 0);
    first_write = make_line_write(4, 64'h91_0000, 1, 0, 1);
    @(negedge clk);
    reset_req = 1'b1;
    repeat (4) @(negedge clk);
    clear_scoreboard();
    plan(first_read);
    plan(first_write);
    reset_req = 1'b0;
    @(posedge clk);
    reset_release_cycle = cycle;
    wait_idle("reset in traffic");
    if (first_read.addr_cycle != reset_release_cycle + 1) begin
      fail($sformatf(
           "AR presented in the first cycle after reset taken in cycle %0d, not %0d",
           first_read.addr_cycle,
           reset_release_cycle + 1
           ));
    end
    if (first_write.addr_cycle != reset_release_cycle + 1) begin
      fail($sformatf(
           "AW presented in the first cycle after reset taken in cycle %0d, not %0d",
           first_write.addr_cycle,
           reset_release_cycle + 1
           ));
    end
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    errors           = 0;
    reads_done       = 0;
    writes_done      = 0;
    segments_checked = 0;
    r_beats_checked  = 0;
    ar_handshakes    = 0;
    aw_handshakes    = 0;
    pf_taken         = 0;
    pf_taken_held    = 0;
    stream_active    = 1'b0;
    accept           = 1'b1;
    gen              = 1'b0;
    rst_n            = 1'b0;
    reset_req        = 1'b1;
    rdata.valid      = 1'b0;
    wack.valid       = 1'b0;
    randomize_settings();
    set_knobs(100, 100, 100, 0, 0, 1, 10, 0);
    clear_scoreboard();
    repeat (5) @(negedge clk);
    reset_req = 1'b0;
    @(posedge clk);

    hit_latency_phase();
    throughput_phase();

    randomize_settings();
    set_knobs(100, 100, 100, 0, 0, 0, 30, 5);
    random_phase("reads, no backpressure", 300, 0, 8);

    set_knobs(60, 60, 60, 3, 30, 0, 80, 5);
    random_phase("reads with backpressure", 300, 0, 6);

    randomize_settings();
    set_knobs(100, 100, 100, 0, 0, 0, 30, 5);
    random_phase("writes, no backpressure", 0, 300, 8);

    set_knobs(50, 50, 60, 3, 40, 0, 80, 5);
    random_phase("writes with backpressure", 0, 300, 6);

    randomize_settings();
    set_knobs(75, 75, 80, 2, 25, 0, 120, 5);
    random_phase("mixed, many IDs", 400, 400, 64);

    set_knobs(30, 30, 40, 1, 10, 0, 200, 10);
    random_phase("mixed, heavy backpressure", 300, 300, 4);

    reserved_phase();
    limit_phase();
    class_rule_phase();
    accept_phase();
    stream_phase("stream up", 1'b0, 64'h0AB_CDE0, 4, 24, 1, 8, 100);
    stream_phase("stream down to the page start", 1'b1, 64'h0AB_CDE1, 30, 20, 1, 32, 100);
    stream_phase("stream up by two lines to the page end", 1'b0, 64'h0AB_CDE2, 20, 18, 2, 24, 100);
    stream_phase("stream down, slow router", 1'b1, 64'h0AB_CDE3, 60, 30, 1, 6, 20);
    window_pause_phase();
    window_partitions_phase();
    burst_gap_phase();
    generation_phase();
    generation_wait_phase();

    randomize_settings();
    reset_phase();

    set_knobs(80, 80, 80, 1, 20, 0, 60, 5);
    random_phase("mixed after reset", 200, 200, 16);

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule

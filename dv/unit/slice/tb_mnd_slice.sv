// ============================================================================
// tb_mnd_slice.sv : one slice against a memory model and a reference
// ============================================================================

module tb_mnd_slice;
  import mnd_pkg::*;
  import mnd_miss_tb_pkg::*;

  localparam int unsigned NUM_SETS = 8;
  localparam int unsigned NUM_WAYS = 4;
  localparam int unsigned NUM_MSHRS = 8;
  localparam int unsigned NUM_PORTS = 2;
  localparam int unsigned SET_BITS = $clog2(NUM_SETS);
  localparam int unsigned HOT_SETS = 3;
  localparam int unsigned LINES_PER_SET = 7;
  localparam int unsigned POOL_LINES = HOT_SETS * LINES_PER_SET;
  localparam int unsigned TAGS = 1 << ROB_W;
  localparam int unsigned REQUEST_BOUND = 6000;
  localparam int unsigned LINE_GAP_BOUND = 2;
  localparam int unsigned WATCHDOG_CYCLES = 600000;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ==========================================================================
  // Design
  // ==========================================================================
  mnd_slice_req_if slice_req ();
  mnd_rdata_if port_rdata[NUM_PORTS] ();
  mnd_wack_if port_wack[NUM_PORTS] ();
  mnd_mem_if slice_mem[1] ();
  mnd_mem_if port_mem[1] ();
  mnd_cfg_if cfg ();
  mnd_evt_if evt ();
  mnd_maint_if maint ();

  mnd_slice #(
      .NUM_SETS   (NUM_SETS),
      .NUM_WAYS   (NUM_WAYS),
      .NUM_MSHRS  (NUM_MSHRS),
      .NUM_PORTS  (NUM_PORTS),
      .SLICE_INDEX(0)
  ) dut (
      .clk       (clk),
      .rst_top_n (rst_n),
      .slice_req (slice_req),
      .port_rdata(port_rdata),
      .port_wack (port_wack),
      .mem       (slice_mem[0]),
      .cfg       (cfg),
      .evt       (evt),
      .maint     (maint)
  );

  mnd_mem_xbar #(
      .NUM_SLICES   (1),
      .NUM_MEM_PORTS(1)
  ) dut_xbar (
      .clk      (clk),
      .rst_n    (rst_n),
      .slice_mem(slice_mem),
      .port_mem (port_mem)
  );

  mnd_miss_axi_memory u_memory (
      .clk  (clk),
      .rst_n(rst_n),
      .mem  (port_mem[0])
  );

  // Settings: the requests carry their own stamps, so only the sweep age
  // limit is read from here.
  always_comb begin
    for (int part = 0; part < NUM_PARTS; part++) begin
      cfg.part_cfg[part] = '0;
      cfg.max_age[part]  = '0;
    end
    for (int port = 0; port < MAX_PORTS; port++) begin
      for (int entry = 0; entry < QOS_MAP_ENTRIES; entry++) cfg.qos_map[port][entry] = '0;
    end
    for (int region = 0; region < NUM_REGIONS; region++) cfg.region[region] = '0;
    for (int part = 0; part < NUM_PARTS; part++) cfg.pf_cfg[part] = '0;
    cfg.part_en     = 1'b0;
    cfg.gen         = 1'b0;
    cfg.accept      = 1'b1;
    cfg.epoch_pulse = '0;
    cfg.pf_disable  = '0;
    cfg.part_change = '0;
  end


  assign maint.valid = 1'b0;
  assign maint.cmd   = '0;

  // ==========================================================================
  // Knobs
  // ==========================================================================
  int unsigned request_percent;
  int unsigned write_percent;
  int unsigned allocate_percent;
  int unsigned response_ready_percent;
  int          stalled_port;
  bit          traffic_on;
  int unsigned prefetch_percent;

  // ==========================================================================
  // Reference model
  // ==========================================================================
  typedef struct {
    bit              open;
    bit              serialized;
    line_t           line;
    logic [1:0]      beats;
    logic [1:0]      seen;
    line_data_t      expected;
    longint unsigned issued;
  } read_t;

  typedef struct {
    bit              open;
    bit              serialized;
    line_t           line;
    line_data_t      data;
    line_be_t        be;
    longint unsigned issued;
  } write_t;

  line_t           pool         [ POOL_LINES];
  line_data_t      reference    [     line_t];
  read_t           reads        [  NUM_PORTS] [TAGS];
  write_t          writes       [  NUM_PORTS] [TAGS];
  int unsigned     open_count;
  int              credits      [NUM_CLASSES];
  longint unsigned now;

  int unsigned     reads_done;
  int unsigned     writes_done;
  int unsigned     outcome_count[          8];

  function automatic line_data_t reference_value(line_t line);
    if (reference.exists(line)) return reference[line];
    return dram_read(line);
  endfunction

  // ==========================================================================
  // Request driver
  // ==========================================================================
  typedef struct {
    bit         write;
    line_t      line;
    int         port;
    logic [1:0] beats;
    line_data_t data;
    line_be_t   be;
    bit         allocate;
    int         class_index;
  } request_t;

  request_t directed[$];

  function automatic int free_tag(int port, bit write);
    int start;
    start = $urandom_range(TAGS - 1);
    for (int step = 0; step < TAGS; step++) begin
      int tag;
      tag = (start + step) % TAGS;
      if (write ? !writes[port][tag].open : !reads[port][tag].open) return tag;
    end
    return -1;
  endfunction

  function automatic request_t random_request();
    request_t request;
    request.write = ($urandom_range(99) < write_percent);
    request.line  = pool[$urandom_range(POOL_LINES-1)];
    request.port  = $urandom_range(NUM_PORTS - 1);
    request.beats = 2'($urandom_range(3, 1));
    for (int word = 0; word < LINE_W / 32; word++) request.data[word*32+:32] = $urandom;
    case ($urandom_range(
        4
    ))
      0, 1: request.be = '1;
      2: request.be = {32'h0, 32'($urandom) | 32'h1};
      3: request.be = 64'(8'hFF) << (8 * $urandom_range(7));
      default: request.be = {32'($urandom), 32'($urandom) | 32'h1};
    endcase
    request.allocate = ($urandom_range(99) < allocate_percent);
    request.class_index = $urandom_range(NUM_CLASSES - 1);
    return request;
  endfunction

  // ==========================================================================
  // Prefetches
  // ==========================================================================
  // Every prefetch sent ends exactly once, as present, filled or dropped in
  // S5 or dropped by the FIFO's wait limit, and returns its port's credit.
  // Prefetches change timing only, so the demand model above stays exact.
  int                pf_credits   [NUM_PORTS];
  int unsigned       pf_sent      [NUM_PARTS];
  int unsigned       pf_ended     [NUM_PARTS];
  int unsigned       pf_kind_count[        8];
  int unsigned       pf_timeouts;
  logic        [1:0] pf_busy_seen;

  function automatic bit send_prefetch();
    int       port;
    mnd_req_t req;
    port = $urandom_range(NUM_PORTS - 1);
    if (pf_credits[port] == 0) return 1'b0;
    req                       = '0;
    req.line                  = pool[$urandom_range(POOL_LINES-1)];
    req.beats                 = 2'b11;
    req.port                  = PORT_W'(port);
    req.stamp.part            = PART_W'(port);
    req.stamp.gen             = 1'($urandom_range(1));
    req.stamp.cfg.way_mask    = '1;
    req.stamp.cfg.read_alloc  = ($urandom_range(99) < allocate_percent);
    req.stamp.cfg.write_alloc = req.stamp.cfg.read_alloc;
    req.stamp.cfg.lat_class   = mnd_class_e'($urandom_range(NUM_CLASSES - 1));
    slice_req.valid    <= 1'b1;
    slice_req.prefetch <= 1'b1;
    slice_req.req      <= req;
    slice_req.wdata    <= '0;
    pf_credits[port]--;
    pf_sent[port]++;
    return 1'b1;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      // Prefetches in flight are gone with the reset
      foreach (pf_credits[port]) pf_credits[port] = 1;
      foreach (pf_sent[part]) begin
        pf_sent[part]  = 0;
        pf_ended[part] = 0;
      end
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (slice_req.pf_credit[port]) pf_credits[port]++;
        if (pf_credits[port] > 1) check_fail($sformatf("port %0d prefetch credit twice", port));
      end
      for (int port = NUM_PORTS; port < MAX_PORTS; port++) begin
        if (slice_req.pf_credit[port]) check_fail($sformatf("credit for absent port %0d", port));
      end
      if (evt.pf.valid) begin
        pf_kind_count[evt.pf.kind]++;
        if (evt.pf.kind inside {PF_EVT_PRESENT, PF_EVT_FILLED, PF_EVT_DROPPED}) begin
          pf_ended[evt.pf.part]++;
        end
      end
      if (evt.pf_timeout.valid) begin
        pf_timeouts++;
        pf_ended[evt.pf_timeout.part]++;
        if (evt.pf_timeout.kind != PF_EVT_DROPPED || evt.pf_timeout.reason != PF_DROP_TIMEOUT) begin
          check_fail("prefetch time-out event record wrong");
        end
      end
      pf_busy_seen = pf_busy_seen | evt.pf_gen_busy;
    end
  end

  task automatic check_prefetches();
    int waited;
    bit ended;
    waited = 0;
    ended  = 1'b0;
    while (!ended && waited < 2000) begin
      ended = (evt.pf_gen_busy == '0);
      foreach (pf_sent[part]) if (pf_sent[part] != pf_ended[part]) ended = 1'b0;
      foreach (pf_credits[port]) if (pf_credits[port] != 1) ended = 1'b0;
      wait_cycles(1);
      waited++;
    end
    foreach (pf_sent[part]) begin
      if (pf_sent[part] != pf_ended[part]) begin
        check_fail(
            $sformatf(
            "partition %0d: %0d prefetches sent, %0d ended", part, pf_sent[part], pf_ended[part]));
      end
    end
    foreach (pf_credits[port]) begin
      if (pf_credits[port] != 1)
        check_fail($sformatf("port %0d prefetch credit not returned", port));
    end
    if (evt.pf_gen_busy != '0) check_fail("prefetch generation busy with none outstanding");
  endtask

  function automatic bit send(request_t request);
    int       tag;
    mnd_req_t req;
    if (credits[request.class_index] == 0) return 1'b0;
    tag = free_tag(request.port, request.write);
    if (tag < 0) return 1'b0;
    req = '0;
    req.line = request.line;
    req.write = request.write;
    req.beats = request.write ? {|request.be[63:32], |request.be[31:0]} : request.beats;
    req.full = request.write && (request.be == '1);
    req.port = PORT_W'(request.port);
    req.tag = ROB_W'(tag);
    req.axi_id = S_ID_W'(tag);
    req.stamp.part = PART_W'(request.port);
    req.stamp.cfg.way_mask = '1;
    req.stamp.cfg.read_alloc = request.allocate;
    req.stamp.cfg.write_alloc = request.allocate;
    req.stamp.cfg.lat_class = mnd_class_e'(request.class_index);
    slice_req.valid <= 1'b1;
    slice_req.req   <= req;
    slice_req.wdata <= request.write ? mnd_wdata_t'{data: request.data, be: request.be} : '0;
    credits[request.class_index]--;
    if (request.write) begin
      writes[request.port][tag] = '{
          open: 1'b1,
          serialized: 1'b0,
          line: request.line,
          data: request.data,
          be: request.be,
          issued: now
      };
    end else begin
      reads[request.port][tag] = '{
          open: 1'b1,
          serialized: 1'b0,
          line: request.line,
          beats: request.beats,
          seen: 2'b00,
          expected: '0,
          issued: now
      };
    end
    open_count++;
    return 1'b1;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      slice_req.valid    <= 1'b0;
      slice_req.prefetch <= 1'b0;
      slice_req.req      <= '0;
      slice_req.wdata    <= '0;
      for (int index = 0; index < NUM_CLASSES; index++) credits[index] = SLICE_QUEUE_DEPTH;
    end else begin
      for (int index = 0; index < NUM_CLASSES; index++) begin
        if (slice_req.credit[index]) credits[index]++;
      end
      slice_req.valid    <= 1'b0;
      slice_req.prefetch <= 1'b0;
      if (directed.size() != 0) begin
        if (send(directed[0])) void'(directed.pop_front());
      end else if (traffic_on && evt.init_done && $urandom_range(99) < request_percent) begin
        void'(send(random_request()));
      end else if (traffic_on && evt.init_done && $urandom_range(99) < prefetch_percent) begin
        void'(send_prefetch());
      end
    end
  end

  // ==========================================================================
  // Serialization order and responses
  // ==========================================================================
  logic       [NUM_PORTS-1:0] rdata_valid;
  logic       [NUM_PORTS-1:0] rdata_ready;
  mnd_rdata_t                 rdata_beat  [NUM_PORTS];
  logic       [NUM_PORTS-1:0] wack_valid;
  logic       [NUM_PORTS-1:0] wack_ready;
  mnd_wack_t                  wack_ack    [NUM_PORTS];

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    assign rdata_valid[port]      = port_rdata[port].valid;
    assign rdata_beat[port]       = port_rdata[port].beat;
    assign port_rdata[port].ready = rdata_ready[port];
    assign wack_valid[port]       = port_wack[port].valid;
    assign wack_ack[port]         = port_wack[port].ack;
    assign port_wack[port].ready  = wack_ready[port];
  end

  int         line_tag    [NUM_PORTS];
  int         line_wait   [NUM_PORTS];
  bit         offered     [NUM_PORTS];
  mnd_rdata_t offered_beat[NUM_PORTS];

  always @(posedge clk) begin
    if (!rst_n) begin
      rdata_ready <= '0;
      wack_ready  <= '0;
      now = 0;
      for (int port = 0; port < NUM_PORTS; port++) begin
        line_tag[port]  = -1;
        line_wait[port] = 0;
        offered[port]   = 1'b0;
      end
    end else begin
      now++;

      // No-fill allocations, and those that read a dirty victim out first
      if (dut.darray.hit_valid && dut.u_pipe.s5_nofill) begin
        nofill_allocs++;
        if (dut.darray.hit.replace) nofill_replaces++;
      end

      // The serialization record fixes each request's place in the order
      if (dut.ser.valid && (dut.ser.rec.op == OP_READ || dut.ser.rec.op == OP_WRITE)) begin
        int port;
        int tag;
        port = int'(dut.ser.rec.port);
        tag  = int'(dut.ser.rec.tag);
        outcome_count[dut.ser.rec.outcome]++;
        if (dut.ser.rec.write) begin
          if (!writes[port][tag].open || writes[port][tag].serialized ||
              writes[port][tag].line != dut.ser.rec.line) begin
            check_fail($sformatf("serialized write port %0d tag %0d does not match", port, tag));
          end else begin
            writes[port][tag].serialized = 1'b1;
            reference[writes[port][tag].line] =
                merge_line(reference_value(writes[port][tag].line), writes[port][tag].data,
                           writes[port][tag].be);
          end
        end else begin
          if (!reads[port][tag].open || reads[port][tag].serialized ||
              reads[port][tag].line != dut.ser.rec.line) begin
            check_fail($sformatf("serialized read port %0d tag %0d does not match", port, tag));
          end else begin
            reads[port][tag].serialized = 1'b1;
            reads[port][tag].expected   = reference_value(reads[port][tag].line);
          end
        end
      end

      for (int port = 0; port < NUM_PORTS; port++) begin
        // Write acknowledgements
        if (wack_valid[port] && wack_ready[port]) begin
          int tag;
          tag = int'(wack_ack[port].tag);
          if (int'(wack_ack[port].port) != port || !writes[port][tag].open ||
              !writes[port][tag].serialized) begin
            check_fail($sformatf("port %0d: acknowledgement for tag %0d not expected", port, tag));
          end else begin
            if (wack_ack[port].resp != RESP_OKAY) begin
              check_fail($sformatf(
                         "port %0d tag %0d: write response %0d", port, tag, wack_ack[port].resp));
            end
            writes[port][tag].open = 1'b0;
            open_count--;
            writes_done++;
          end
        end

        // Read data, two beats of a line together
        if (rdata_valid[port] && rdata_ready[port]) begin
          int         tag;
          int         beat;
          bit         last_expected;
          mnd_rdata_t data_beat;
          data_beat = rdata_beat[port];
          tag = int'(data_beat.tag);
          beat = int'(data_beat.beat);
          if (line_tag[port] >= 0 && line_tag[port] != tag) begin
            check_fail($sformatf(
                       "port %0d: tag %0d inside the line of tag %0d", port, tag, line_tag[port]));
          end
          line_tag[port] = data_beat.last ? -1 : tag;
          if (int'(data_beat.port) != port || !reads[port][tag].open ||
              !reads[port][tag].serialized) begin
            check_fail($sformatf("port %0d: read data for tag %0d not expected", port, tag));
          end else begin
            if (!reads[port][tag].beats[beat] || reads[port][tag].seen[beat] ||
                (beat == 1 && reads[port][tag].beats[0] && !reads[port][tag].seen[0])) begin
              check_fail($sformatf("port %0d tag %0d: beat %0d out of order", port, tag, beat));
            end
            reads[port][tag].seen[beat] = 1'b1;
            last_expected = (reads[port][tag].seen == reads[port][tag].beats);
            if (data_beat.last != last_expected) begin
              check_fail($sformatf("port %0d tag %0d: last %b", port, tag, data_beat.last));
            end
            if (data_beat.resp != RESP_OKAY) begin
              check_fail($sformatf("port %0d tag %0d: response %0d", port, tag, data_beat.resp));
            end
            if (data_beat.data != reads[port][tag].expected[beat*DATA_W+:DATA_W]) begin
              check_fail($sformatf(
                         "port %0d tag %0d line %h beat %0d: data mismatch",
                         port,
                         tag,
                         reads[port][tag].line,
                         beat
                         ));
            end
            if (last_expected) begin
              reads[port][tag].open = 1'b0;
              open_count--;
              reads_done++;
            end
          end
        end
      end

      // The router keeps a port with this slice from the first beat of a
      // line to its last, so a started line must finish whatever the other
      // ports do.
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (line_tag[port] < 0 || rdata_valid[port]) begin
          line_wait[port] = 0;
        end else begin
          line_wait[port]++;
          if (line_wait[port] == LINE_GAP_BOUND + 1) begin
            check_fail($sformatf(
                       "port %0d tag %0d: last beat not offered within %0d cycles of the first",
                       port,
                       line_tag[port],
                       LINE_GAP_BOUND
                       ));
          end
        end
      end

      // A beat once offered stays offered, unchanged, until it is taken
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (offered[port] && (!rdata_valid[port] || rdata_beat[port] != offered_beat[port])) begin
          check_fail($sformatf("port %0d: offered read beat withdrawn or changed", port));
        end
        offered[port]      = rdata_valid[port] && !rdata_ready[port];
        offered_beat[port] = rdata_beat[port];
      end

      // Every request completes within a bound
      for (int port = 0; port < NUM_PORTS; port++) begin
        for (int tag = 0; tag < TAGS; tag++) begin
          if ((reads[port][tag].open && now - reads[port][tag].issued > REQUEST_BOUND) ||
              (writes[port][tag].open && now - writes[port][tag].issued > REQUEST_BOUND)) begin
            check_fail($sformatf(
                       "port %0d tag %0d: request older than %0d cycles", port, tag, REQUEST_BOUND
                       ));
            reads[port][tag].issued  = now;
            writes[port][tag].issued = now;
          end
        end
      end

      for (int port = 0; port < NUM_PORTS; port++) begin
        rdata_ready[port] <= (port != stalled_port) && ($urandom_range(
            99
        ) < response_ready_percent);
        wack_ready[port] <= ($urandom_range(99) < response_ready_percent);
      end
    end
  end

  // Same-line memory operations that had to wait for an earlier write
  int unsigned ordered_reads;
  int unsigned nofill_allocs;
  int unsigned nofill_replaces;
  int unsigned ordered_writes;

  always @(posedge clk) begin
    if (rst_n && dut.miss_wb.fill_req_valid && dut.u_writeback.fill_same_line != '0) begin
      ordered_reads++;
    end
    if (rst_n && dut.u_writeback.xfer_fire && dut.u_writeback.xfer_same_line != '0) begin
      ordered_writes++;
    end
  end

  // ==========================================================================
  // Miss latency
  // ==========================================================================
  // S5 to the read address on the AXI side, and the first AXI read beat to
  // the slice output, for the directed unloaded miss.
  longint unsigned mark_request;
  longint unsigned mark_ar;
  longint unsigned mark_r;
  longint unsigned mark_data;
  bit              measuring;

  always @(posedge clk) begin
    if (rst_n && measuring) begin
      if (slice_req.valid && mark_request == 0) mark_request = now;
      if (u_memory.arvalid && u_memory.arready && mark_ar == 0) mark_ar = now;
      if (u_memory.rvalid && mark_r == 0) mark_r = now;
      if (rdata_valid[0] && mark_data == 0) mark_data = now;
    end
  end

  task automatic measure_read(line_t line, output longint unsigned total,
                              output longint unsigned memory);
    request_t request;
    request = '{
        write: 1'b0,
        line: line,
        port: 0,
        beats: 2'b11,
        data: '0,
        be: '0,
        allocate: 1'b1,
        class_index: 0
    };
    mark_request = 0;
    mark_ar = 0;
    mark_r = 0;
    mark_data = 0;
    measuring = 1'b1;
    directed.push_back(request);
    wait (mark_data != 0);
    @(posedge clk);
    measuring = 1'b0;
    total = mark_data - mark_request;
    memory = (mark_ar != 0) ? mark_r - mark_ar : 0;
    wait (open_count == 0);
    repeat (20) @(posedge clk);
  endtask

  // ==========================================================================
  // Phases
  // ==========================================================================
  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic drain();
    traffic_on = 1'b0;
    wait (directed.size() == 0);
    while (open_count != 0) wait_cycles(10);
  endtask

  // A dirty line is evicted, then written around the cache while its
  // write-back is still in flight, then read back.
  task automatic ordering_case(int unsigned index);
    line_t    line;
    request_t request;
    line = pool[index];
    request = random_request();
    request.write = 1'b1;
    request.line = line;
    request.allocate = 1'b1;
    directed.push_back(request);
    for (int step = 0; step < 2 * NUM_WAYS; step++) begin
      request = random_request();
      request.write = 1'b0;
      request.allocate = 1'b1;
      request.line = {3'b000, 27'($urandom), 4'(0)} | line_t'(line[SET_BITS-1:0]);
      directed.push_back(request);
    end
    request = random_request();
    request.write = 1'b1;
    request.line = line;
    request.allocate = 1'b0;
    directed.push_back(request);
    request = random_request();
    request.write = 1'b0;
    request.line = line;
    request.allocate = 1'b0;
    directed.push_back(request);
  endtask

  task automatic reset_in_traffic();
    @(posedge clk);
    rst_n <= 1'b0;
    wait_cycles(3);
    // Requests in flight are gone with the reset, and so are the cache
    // contents: the memory image is the reference from here on.
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int tag = 0; tag < TAGS; tag++) begin
        reads[port][tag].open  = 1'b0;
        writes[port][tag].open = 1'b0;
      end
    end
    reference.delete();
    directed.delete();
    open_count = 0;
    rst_n <= 1'b1;
    wait (evt.init_done);
  endtask

  initial begin
    longint unsigned hit_total;
    longint unsigned miss_total;
    longint unsigned memory_latency;
    longint unsigned unused;

    rst_n = 1'b0;
    traffic_on = 1'b0;
    prefetch_percent = 0;
    pf_timeouts = 0;
    pf_busy_seen = '0;
    foreach (pf_kind_count[kind]) pf_kind_count[kind] = 0;
    measuring = 1'b0;
    request_percent = 60;
    write_percent = 40;
    allocate_percent = 85;
    response_ready_percent = 100;
    stalled_port = -1;
    open_count = 0;
    ordered_reads = 0;
    nofill_allocs = 0;
    nofill_replaces = 0;
    ordered_writes = 0;
    reads_done = 0;
    writes_done = 0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int tag = 0; tag < TAGS; tag++) begin
        reads[port][tag]  = '{default: '0};
        writes[port][tag] = '{default: '0};
      end
    end
    for (int index = 0; index < POOL_LINES; index++) begin
      // Tags hold 28 bits, so lines stay below 2**(28 + SET_BITS)
      pool[index] = {3'b000, 25'($urandom), 3'(0), 3'(index % HOT_SETS)};
    end
    u_memory.ready_percent = 100;
    u_memory.response_percent = 100;
    u_memory.min_latency = 20;
    u_memory.max_latency = 20;
    wait_cycles(4);
    rst_n <= 1'b1;
    wait (evt.init_done);
    wait_cycles(4);

    // Unloaded miss, then the same line as a hit
    measure_read(pool[0], miss_total, memory_latency);
    measure_read(pool[0], hit_total, unused);
    $display("unloaded hit %0d cycles, miss %0d cycles with memory latency %0d", hit_total,
             miss_total, memory_latency);
    if (hit_total != 7) begin
      check_fail($sformatf("unloaded hit took %0d cycles, expected 7", hit_total));
    end
    if (miss_total > hit_total + memory_latency + 8) begin
      check_fail($sformatf("unloaded miss adds %0d cycles", miss_total - hit_total - memory_latency
                 ));
    end

    // Random traffic with backpressure and reordering memory, prefetches
    // in the cycles without a demand request
    prefetch_percent = 50;
    u_memory.ready_percent = 70;
    u_memory.response_percent = 70;
    u_memory.min_latency = 5;
    u_memory.max_latency = 120;
    response_ready_percent = 70;
    traffic_on = 1'b1;
    wait_cycles(30000);

    // One port stalled for long stretches while the other streams, as when
    // the router keeps that port with another slice
    response_ready_percent = 100;
    write_percent = 20;
    for (int round = 0; round < 12; round++) begin
      stalled_port = $urandom_range(NUM_PORTS - 1);
      wait_cycles($urandom_range(1500, 300));
      stalled_port = -1;
      wait_cycles($urandom_range(200, 20));
    end
    response_ready_percent = 70;
    write_percent = 40;

    // Write-heavy with no-allocate traffic
    write_percent = 70;
    allocate_percent = 50;
    wait_cycles(20000);
    drain();

    // Same-line write ordering against a slow, reordering memory
    u_memory.min_latency = 100;
    u_memory.max_latency = 400;
    for (int repeat_index = 0; repeat_index < 40; repeat_index++) begin
      ordering_case($urandom_range(POOL_LINES - 1));
      wait (directed.size() == 0);
    end
    drain();

    // Reset with traffic in flight, then traffic again at once
    u_memory.min_latency = 5;
    u_memory.max_latency = 80;
    write_percent = 40;
    allocate_percent = 85;
    traffic_on = 1'b1;
    wait_cycles(5000);
    reset_in_traffic();
    wait_cycles(15000);
    drain();

    // Every line read back
    prefetch_percent = 0;
    check_prefetches();
    for (int index = 0; index < POOL_LINES; index++) begin
      request_t request;
      request = random_request();
      request.write = 1'b0;
      request.line = pool[index];
      request.beats = 2'b11;
      directed.push_back(request);
    end
    drain();

    $display("reads %0d writes %0d, outcomes hit %0d alloc %0d merge %0d bypass %0d", reads_done,
             writes_done, outcome_count[SER_HIT], outcome_count[SER_MISS_ALLOC],
             outcome_count[SER_MISS_MERGE], outcome_count[SER_BYPASS]);
    $display("fills behind a write %0d, writes behind a write %0d", ordered_reads, ordered_writes);
    $display("no-fill allocations %0d, %0d over a dirty victim", nofill_allocs, nofill_replaces);
    $display("prefetch events: present %0d filled %0d dropped %0d timed out %0d useful %0d",
             pf_kind_count[PF_EVT_PRESENT], pf_kind_count[PF_EVT_FILLED],
             pf_kind_count[PF_EVT_DROPPED], pf_timeouts,
             pf_kind_count[PF_EVT_USEFUL_HIT] + pf_kind_count[PF_EVT_USEFUL_MERGE]);
    if (pf_kind_count[PF_EVT_PRESENT] == 0 || pf_kind_count[PF_EVT_FILLED] == 0 ||
        pf_kind_count[PF_EVT_DROPPED] == 0 || pf_busy_seen != 2'b11) begin
      check_fail("prefetch outcomes or generations never reached");
    end
    if (reads_done < 5000 || writes_done < 5000 || outcome_count[SER_MISS_MERGE] == 0 ||
        outcome_count[SER_BYPASS] == 0 || ordered_reads == 0 || ordered_writes == 0 ||
        nofill_replaces == 0) begin
      check_fail("too little traffic or a case never reached");
    end
    if (errors != 0) begin
      $fatal(1, "slice test failed with %0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    wait_cycles(WATCHDOG_CYCLES);
    $fatal(1, "watchdog: slice test still running after %0d cycles", WATCHDOG_CYCLES);
  end

endmodule

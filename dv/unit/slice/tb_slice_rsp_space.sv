// ============================================================================
// tb_slice_rsp_space.sv : response space under port backpressure
// ============================================================================

module tb_slice_rsp_space;
  import mnd_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================
  localparam int unsigned NUM_PORTS = DEF_PORTS;
  localparam int unsigned HIT_LATENCY = 4;
  localparam int unsigned GIVE_LATENCY = 3;
  localparam int unsigned ACK_LATENCY = 3;
  localparam int unsigned TRAFFIC_CYCLES = 20000;
  localparam int unsigned DRAIN_CYCLES = 2000;
  localparam int unsigned WATCHDOG_CYCLES = 40000;

  logic        clk;
  logic        rst_n;
  int          cycle;
  int unsigned errors;

  // ==========================================================================
  // Response unit
  // ==========================================================================
  mnd_rsp_credit_if credit ();
  mnd_rdata_if hit_rdata ();
  mnd_rdata_if miss_rdata ();
  mnd_wack_if wack_in ();
  mnd_rdata_if port_rdata[NUM_PORTS] ();
  mnd_wack_if port_wack[NUM_PORTS] ();

  mnd_slice_rsp #(
      .NUM_PORTS(NUM_PORTS)
  ) u_rsp (
      .clk       (clk),
      .rst_n     (rst_n),
      .credit    (credit.rsp),
      .hit_rdata (hit_rdata.dst),
      .miss_rdata(miss_rdata.dst),
      .wack_in   (wack_in.dst),
      .port_rdata(port_rdata),
      .port_wack (port_wack)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: response space test still running after %0d cycles", WATCHDOG_CYCLES);
  end

  always @(posedge clk) cycle <= cycle + 1;

  // ==========================================================================
  // Traffic shape
  // ==========================================================================
  // One port at a time is stalled for a long stretch while reads keep being
  // issued to it whenever its space allows. Most reads hit, the rest miss and
  // give their space back before their fill beats arrive.
  int stalled_port;
  int stall_left;
  int hit_percent;
  int issue_percent;

  // ==========================================================================
  // Expected beats and acknowledgements per port
  // ==========================================================================
  typedef struct {
    logic [ROB_W-1:0]  tag;
    logic              beat;
    logic              last;
    logic [DATA_W-1:0] data;
  } beat_t;

  typedef struct {
    int                due;
    logic [PORT_W-1:0] port;
    beat_t             beats[$];
  } line_t;

  typedef struct {
    int                due;
    logic [PORT_W-1:0] port;
    logic              read;
    logic [ROB_W-1:0]  tag;
  } late_t;

  beat_t             expect_beats  [NUM_PORTS] [$];
  logic  [ROB_W-1:0] expect_ack    [NUM_PORTS] [$];
  int                next_tag      [NUM_PORTS];

  // Producers: the data array sends one hit beat per cycle in issue order,
  // the MSHR file offers fill lines with a handshake, the pipeline returns
  // space and acknowledgements a few cycles after issue.
  line_t             hit_lines     [        $];
  line_t             miss_lines    [        $];
  late_t             gives         [        $];
  late_t             acks          [        $];

  int                reads_issued;
  int                writes_issued;
  int                beats_out;
  int                acks_out;
  int                stalled_reads;

  function automatic line_t make_line(input int port, input int due, input bit two_beats);
    line_t line;
    line.due  = due;
    line.port = PORT_W'(port);
    for (int b = 0; b < 2; b++) begin
      beat_t beat;
      if (b == 1 && !two_beats) break;
      beat.tag  = ROB_W'(next_tag[port]);
      beat.beat = 1'(b);
      beat.last = (b == 1) || !two_beats;
      beat.data = {8{$urandom}};
      line.beats.push_back(beat);
    end
    next_tag[port] = (next_tag[port] + 1) % (1 << ROB_W);
    return line;
  endfunction

  // ==========================================================================
  // Scheduler, pipeline, data array and MSHR file stand-ins
  // ==========================================================================
  localparam int unsigned FILL_BACKLOG = 16;

  logic                 miss_offer;
  logic [NUM_PORTS-1:0] rdata_ready;
  logic [NUM_PORTS-1:0] wack_ready;

  always @(negedge clk) begin
    credit.take_valid <= 1'b0;
    credit.give_valid <= 1'b0;
    hit_rdata.valid   <= 1'b0;
    wack_in.valid     <= 1'b0;
    if (rst_n) begin
      int port;
      bit read;
      int hit_percent_now;

      // Issue at most one request, only into space that the unit shows
      port = ($urandom_range(0, 99) < 70) ? stalled_port : $urandom_range(0, NUM_PORTS - 1);
      read = $urandom_range(0, 99) < 85;
      if (miss_lines.size() >= FILL_BACKLOG) hit_percent_now = 100;
      else hit_percent_now = hit_percent;
      if ($urandom_range(
              0, 99
          ) < issue_percent && (read ? credit.rd_space[port] : credit.wr_space[port])) begin
        credit.take_valid <= 1'b1;
        credit.take_port  <= PORT_W'(port);
        credit.take_read  <= read;
        if (read && port == stalled_port && stall_left != 0) stalled_reads++;
        if (read && $urandom_range(0, 99) < hit_percent_now) begin
          hit_lines.push_back(make_line(port, cycle + HIT_LATENCY, $urandom_range(0, 3) != 0));
          reads_issued++;
        end else if (read) begin
          gives.push_back('{cycle + GIVE_LATENCY, PORT_W'(port), 1'b1, '0});
          miss_lines.push_back(make_line(port, cycle + GIVE_LATENCY + $urandom_range(2, 30), 1'b1));
          reads_issued++;
        end else if ($urandom_range(0, 1)) begin
          acks.push_back('{cycle + ACK_LATENCY, PORT_W'(port), 1'b0, ROB_W'(next_tag[port])});
          next_tag[port] = (next_tag[port] + 1) % (1 << ROB_W);
          writes_issued++;
        end else begin
          gives.push_back('{cycle + GIVE_LATENCY, PORT_W'(port), 1'b0, '0});
          writes_issued++;
        end
      end

      // Space given back, one return per cycle in issue order
      if (gives.size() != 0 && gives[0].due <= cycle) begin
        late_t give;
        give = gives.pop_front();
        credit.give_valid <= 1'b1;
        credit.give_port  <= give.port;
        credit.give_read  <= give.read;
      end

      // Write acknowledgements from S5
      if (acks.size() != 0 && acks[0].due <= cycle) begin
        late_t ack;
        ack = acks.pop_front();
        wack_in.valid    <= 1'b1;
        wack_in.ack.port <= ack.port;
        wack_in.ack.tag  <= ack.tag;
        wack_in.ack.resp <= RESP_OKAY;
        expect_ack[ack.port].push_back(ack.tag);
      end

      // Hit beats, never held back
      if (hit_lines.size() != 0 && hit_lines[0].due <= cycle) begin
        beat_t beat;
        beat = hit_lines[0].beats.pop_front();
        hit_rdata.valid     <= 1'b1;
        hit_rdata.beat.port <= hit_lines[0].port;
        hit_rdata.beat.tag  <= beat.tag;
        hit_rdata.beat.beat <= beat.beat;
        hit_rdata.beat.last <= beat.last;
        hit_rdata.beat.resp <= RESP_OKAY;
        hit_rdata.beat.data <= beat.data;
        expect_beats[hit_lines[0].port].push_back(beat);
        if (hit_lines[0].beats.size() == 0) void'(hit_lines.pop_front());
      end

      // Fill beats, offered until taken
      if (!miss_offer && miss_lines.size() != 0 && miss_lines[0].due <= cycle) begin
        beat_t beat;
        beat = miss_lines[0].beats[0];
        miss_rdata.valid     <= 1'b1;
        miss_rdata.beat.port <= miss_lines[0].port;
        miss_rdata.beat.tag  <= beat.tag;
        miss_rdata.beat.beat <= beat.beat;
        miss_rdata.beat.last <= beat.last;
        miss_rdata.beat.resp <= RESP_OKAY;
        miss_rdata.beat.data <= beat.data;
        miss_offer = 1'b1;
      end

      // Port readiness
      for (int p = 0; p < NUM_PORTS; p++) begin
        rdata_ready[p] <= (p != stalled_port || stall_left == 0) && $urandom_range(0, 99) < 80;
        wack_ready[p]  <= $urandom_range(0, 99) < 60;
      end
    end
  end

  // A generate loop gives constant indices into the interface arrays
  logic       [NUM_PORTS-1:0] rdata_valid;
  mnd_rdata_t                 rdata_beat  [NUM_PORTS];
  logic       [NUM_PORTS-1:0] wack_valid;
  mnd_wack_t                  wack_ack    [NUM_PORTS];

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign rdata_valid[p]      = port_rdata[p].valid;
    assign port_rdata[p].ready = rdata_ready[p];
    assign rdata_beat[p]       = port_rdata[p].beat;
    assign wack_valid[p]       = port_wack[p].valid;
    assign port_wack[p].ready  = wack_ready[p];
    assign wack_ack[p]         = port_wack[p].ack;
  end

  // ==========================================================================
  // Checks
  // ==========================================================================
  // Each port delivers every beat and acknowledgement it was given exactly
  // once, in any order.
  function automatic bit same_beat(input mnd_rdata_t seen, input beat_t want);
    return seen.tag == want.tag && seen.beat == want.beat && seen.last == want.last &&
        seen.data == want.data && seen.resp == RESP_OKAY;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (hit_rdata.ready !== 1'b1) begin
        $error("cycle %0d: hit data refused", cycle);
        errors++;
      end
      if (wack_in.ready !== 1'b1) begin
        $error("cycle %0d: write acknowledgement refused", cycle);
        errors++;
      end

      // Fill beat taken
      if (miss_offer && miss_rdata.valid && miss_rdata.ready) begin
        beat_t beat;
        beat = miss_lines[0].beats.pop_front();
        expect_beats[miss_lines[0].port].push_back(beat);
        if (miss_lines[0].beats.size() == 0) void'(miss_lines.pop_front());
        miss_rdata.valid <= 1'b0;
        miss_offer = 1'b0;
      end

      for (int p = 0; p < NUM_PORTS; p++) begin
        if (rdata_valid[p] === 1'b1 && rdata_ready[p] === 1'b1) begin
          int found;
          beats_out++;
          found = -1;
          foreach (expect_beats[p][i]) begin
            if (found < 0 && same_beat(rdata_beat[p], expect_beats[p][i])) found = i;
          end
          if (rdata_beat[p].port != PORT_W'(p)) begin
            $error("cycle %0d: port %0d delivered a beat of port %0d", cycle, p,
                   rdata_beat[p].port);
            errors++;
          end
          if (found < 0) begin
            $error("cycle %0d: port %0d delivered tag %0d beat %0d, which it was never given",
                   cycle, p, rdata_beat[p].tag, rdata_beat[p].beat);
            errors++;
          end else begin
            expect_beats[p].delete(found);
          end
        end

        if (wack_valid[p] === 1'b1 && wack_ready[p] === 1'b1) begin
          int found;
          acks_out++;
          found = -1;
          foreach (expect_ack[p][i])
          if (found < 0 && wack_ack[p].tag == expect_ack[p][i]) found = i;
          if (found < 0 || wack_ack[p].port != PORT_W'(p) || wack_ack[p].resp != RESP_OKAY) begin
            $error("cycle %0d: port %0d acknowledged tag %0d, which it was never given", cycle, p,
                   wack_ack[p].tag);
            errors++;
          end else begin
            expect_ack[p].delete(found);
          end
        end
      end

      if (stall_left != 0) stall_left--;
    end
  end

  // ==========================================================================
  // Steps
  // ==========================================================================
  task automatic traffic(input int cycles);
    repeat (cycles) begin
      @(posedge clk);
      if (stall_left == 0 && $urandom_range(0, 99) < 2) begin
        stalled_port  = $urandom_range(0, NUM_PORTS - 1);
        stall_left    = $urandom_range(20, 300);
        hit_percent   = $urandom_range(60, 100);
        issue_percent = $urandom_range(50, 100);
      end
    end
  endtask

  task automatic drain();
    issue_percent = 0;
    stall_left    = 0;
    repeat (DRAIN_CYCLES) @(posedge clk);
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (expect_beats[p].size() != 0 || expect_ack[p].size() != 0) begin
        $error("port %0d: %0d beats and %0d acknowledgements never left", p,
               expect_beats[p].size(), expect_ack[p].size());
        errors++;
      end
    end
    if (hit_lines.size() != 0 || miss_lines.size() != 0 || gives.size() != 0 ||
        acks.size() != 0) begin
      $error("producers still hold work after the drain");
      errors++;
    end
  endtask

  initial begin
    errors            = 0;
    cycle             = 0;
    reads_issued      = 0;
    writes_issued     = 0;
    beats_out         = 0;
    acks_out          = 0;
    stalled_reads     = 0;
    miss_offer        = 1'b0;
    stalled_port      = 0;
    stall_left        = 200;
    hit_percent       = 100;
    issue_percent     = 100;
    credit.take_valid = 1'b0;
    credit.take_port  = '0;
    credit.take_read  = 1'b0;
    credit.give_valid = 1'b0;
    credit.give_port  = '0;
    credit.give_read  = 1'b0;
    hit_rdata.valid   = 1'b0;
    hit_rdata.beat    = '0;
    miss_rdata.valid  = 1'b0;
    miss_rdata.beat   = '0;
    wack_in.valid     = 1'b0;
    wack_in.ack       = '0;
    foreach (next_tag[p]) next_tag[p] = 0;
    rdata_ready = '0;
    wack_ready = '0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;

    traffic(TRAFFIC_CYCLES);
    drain();

    $display(
        "response space: %0d reads (%0d into a stalled port), %0d writes, %0d beats, %0d acknowledgements",
        reads_issued, stalled_reads, writes_issued, beats_out, acks_out);
    if (reads_issued < 3000 || writes_issued < 500 || stalled_reads < 200) begin
      $error("traffic too thin to mean anything");
      errors++;
    end
    if (errors != 0) $fatal(1, "response space test failed with %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule

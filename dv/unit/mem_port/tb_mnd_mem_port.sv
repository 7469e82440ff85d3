// ============================================================================
// tb_mnd_mem_port.sv : memory crossbar and ports against AXI memory models
// ============================================================================

module tb_mnd_mem_port;
  import mnd_pkg::*;
  import mnd_miss_tb_pkg::*;

  localparam int unsigned NUM_SLICES = 2;
  localparam int unsigned NUM_MEM_PORTS = 2;
  localparam int unsigned MEM_BITS = $clog2(NUM_MEM_PORTS);
  localparam int unsigned WATCHDOG_CYCLES = 200000;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ==========================================================================
  // Design
  // ==========================================================================
  mnd_mem_if slice_mem[NUM_SLICES] ();
  mnd_mem_if port_mem[NUM_MEM_PORTS] ();

  mnd_mem_xbar #(
      .NUM_SLICES   (NUM_SLICES),
      .NUM_MEM_PORTS(NUM_MEM_PORTS)
  ) dut_xbar (
      .clk      (clk),
      .rst_n    (rst_n),
      .slice_mem(slice_mem),
      .port_mem (port_mem)
  );

  int unsigned              source_request_percent;
  int unsigned              source_ready_percent;
  bit                       source_enable;
  int unsigned              memory_ready_percent;
  int unsigned              memory_response_percent;
  int unsigned              memory_min_latency;
  int unsigned              memory_max_latency;

  int unsigned              reads_done              [   NUM_SLICES];
  int unsigned              writes_done             [   NUM_SLICES];
  int unsigned              outstanding             [   NUM_SLICES];
  int unsigned              memory_interleave       [NUM_MEM_PORTS];

  // ==========================================================================
  // Response check counts and fault knobs
  // ==========================================================================
  int unsigned              stray_permille;
  int unsigned              flip_percent;
  int unsigned              fault_reads;
  int unsigned              third_percent;
  bit                       quiet;
  int unsigned              reports                 [NUM_MEM_PORTS];
  int unsigned              expected_reports        [NUM_MEM_PORTS];
  int unsigned              stray_reads             [NUM_MEM_PORTS];
  int unsigned              padded_reads            [NUM_MEM_PORTS];
  int unsigned              stray_writes            [NUM_MEM_PORTS];
  int unsigned              last_early              [NUM_MEM_PORTS];
  int unsigned              last_missing            [NUM_MEM_PORTS];
  int unsigned              third_beats             [NUM_MEM_PORTS];
  logic        [M_ID_W-1:0] closed_read             [NUM_MEM_PORTS];
  bit                       closed_now              [NUM_MEM_PORTS];

  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_source
    mnd_mem_port_source #(
        .SLICE_INDEX(slice)
    ) u_source (
        .clk            (clk),
        .rst_n          (rst_n),
        .request_percent(source_request_percent),
        .ready_percent  (source_ready_percent),
        .enable         (source_enable),
        .mem            (slice_mem[slice]),
        .reads_done     (reads_done[slice]),
        .writes_done    (writes_done[slice]),
        .outstanding    (outstanding[slice])
    );
  end

  for (genvar port = 0; port < NUM_MEM_PORTS; port++) begin : g_port
    mnd_miss_axi_memory #(
        .PORT_INDEX(port),
        .MEM_BITS  (MEM_BITS)
    ) u_memory (
        .clk  (clk),
        .rst_n(rst_n),
        .mem  (port_mem[port])
    );

    // Settings shared by every memory
    always_comb begin
      u_memory.ready_percent    = memory_ready_percent;
      u_memory.response_percent = memory_response_percent;
      u_memory.min_latency      = memory_min_latency;
      u_memory.max_latency      = memory_max_latency;
      u_memory.hold_writes      = 1'b0;
      u_memory.flip_percent     = flip_percent;
    end

    assign memory_interleave[port] = u_memory.u_dram.interleaves;

    // Fixed attributes the memory model does not look at
    logic odd_read;
    logic odd_write;

    assign odd_read  = u_memory.arlock || u_memory.arprot != 3'b000 || u_memory.arqos != '0;
    assign odd_write = u_memory.awlock || u_memory.awprot != 3'b000 || u_memory.awqos != '0;

    always @(posedge clk) begin
      if (rst_n && u_memory.arvalid && odd_read) begin
        check_fail($sformatf(
                   "port %0d: read attributes lock %b prot %b qos %h",
                   port,
                   u_memory.arlock,
                   u_memory.arprot,
                   u_memory.arqos
                   ));
      end
      if (rst_n && u_memory.awvalid && odd_write) begin
        check_fail($sformatf(
                   "port %0d: write attributes lock %b prot %b qos %h",
                   port,
                   u_memory.awlock,
                   u_memory.awprot,
                   u_memory.awqos
                   ));
      end
      if (rst_n && u_memory.wvalid && u_memory.wdata === 'x) begin
        check_fail($sformatf("port %0d: unknown write data", port));
      end
    end
  end

  // ==========================================================================
  // Latency through the crossbar and port
  // ==========================================================================
  // A read address leaves on the AXI side two cycles after the slice hands it
  // to its lane, or later when another slice's address to the same port is
  // ahead of it, and read data reaches the slice the cycle after its AXI
  // handshake while nothing is queued ahead of it.
  longint unsigned cycle;
  longint unsigned slice_ar_cycle [NUM_SLICES][1<<MSHR_W];
  int unsigned     latency_checks;
  int unsigned     latency_exact;

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
    end
  end

  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_ar_latency
    always @(posedge clk) begin
      if (rst_n && slice_mem[slice].ar_valid && slice_mem[slice].ar_ready) begin
        slice_ar_cycle[slice][slice_mem[slice].ar.id] <= cycle;
      end
    end
  end

  for (genvar port = 0; port < NUM_MEM_PORTS; port++) begin : g_port_latency
    logic first_q;
    always @(posedge clk) begin
      if (!rst_n) begin
        first_q <= 1'b1;
      end else begin
        // First cycle of each AXI read address
        if (g_port[port].u_memory.arvalid && first_q) begin
          int slice;
          slice = int'(g_port[port].u_memory.arid[M_ID_W-1-:SLICE_W]);
          if (cycle < slice_ar_cycle[slice][g_port[port].u_memory.arid[MSHR_W-1:0]] + 2) begin
            check_fail($sformatf("port %0d: ARVALID before its lane and port registers", port));
          end
          if (cycle == slice_ar_cycle[slice][g_port[port].u_memory.arid[MSHR_W-1:0]] + 2) begin
            latency_exact++;
          end
          latency_checks++;
        end
        first_q <= !g_port[port].u_memory.arvalid || g_port[port].u_memory.arready;
      end
    end

    // Response check reference: flags over the whole ID space, from the
    // addresses and responses at the pins. A response taken for an
    // outstanding ID is in the port's register in the next cycle, with LAST
    // from the beat count. Any other is dropped and reported.
    bit                        ref_read_open  [1<<M_ID_W];
    bit                        ref_read_second[1<<M_ID_W];
    bit                        ref_write_open [1<<M_ID_W];
    logic                      r_check_q;
    logic                      r_pass_q;
    logic         [M_ID_W-1:0] r_id_q;
    logic         [DATA_W-1:0] r_data_q;
    logic         [       1:0] r_resp_q;
    logic                      r_last_q;
    logic                      b_check_q;
    logic                      b_pass_q;
    logic         [M_ID_W-1:0] b_id_q;
    logic         [       1:0] b_resp_q;
    mnd_mem_err_t              err_expected_q;

    always @(posedge clk) begin
      if (!rst_n) begin
        foreach (ref_read_open[id]) begin
          ref_read_open[id]   = 1'b0;
          ref_read_second[id] = 1'b0;
          ref_write_open[id]  = 1'b0;
        end
        r_check_q      <= 1'b0;
        b_check_q      <= 1'b0;
        err_expected_q <= '0;
      end else begin
        logic                      r_fire;
        logic                      b_fire;
        logic                      r_error;
        logic                      b_error;
        logic         [M_ID_W-1:0] rid;
        logic         [M_ID_W-1:0] bid;
        mnd_mem_err_t              err_expected;

        // Responses taken in the last cycle
        if (r_check_q) begin
          if (port_mem[port].r_valid !== r_pass_q) begin
            check_fail($sformatf(
                       "port %0d: read beat of ID %h passed %b, expected %b",
                       port,
                       r_id_q,
                       port_mem[port].r_valid,
                       r_pass_q
                       ));
          end else if (r_pass_q && (port_mem[port].r_slice != r_id_q[M_ID_W-1-:SLICE_W] ||
                                    port_mem[port].r.id != r_id_q[MSHR_W-1:0] ||
                                    port_mem[port].r.data != r_data_q ||
                                    port_mem[port].r.resp != r_resp_q ||
                                    port_mem[port].r.last != r_last_q)) begin
            check_fail($sformatf(
                       "port %0d: read beat of ID %h passed with other fields (last %b, expected %b)",
                       port,
                       r_id_q,
                       port_mem[port].r.last,
                       r_last_q
                       ));
          end
        end
        if (b_check_q) begin
          if (port_mem[port].b_valid !== b_pass_q) begin
            check_fail($sformatf(
                       "port %0d: write response of ID %h passed %b, expected %b",
                       port,
                       b_id_q,
                       port_mem[port].b_valid,
                       b_pass_q
                       ));
          end else if (b_pass_q && (port_mem[port].b_slice != b_id_q[M_ID_W-1-:SLICE_W] ||
                                    port_mem[port].b.id != b_id_q[WSLOT_W-1:0] ||
                                    port_mem[port].b.resp != b_resp_q)) begin
            check_fail($sformatf(
                       "port %0d: write response of ID %h passed with other fields", port, b_id_q));
          end
        end
        if (g_port[port].u_memory.err.valid !== err_expected_q.valid ||
            (err_expected_q.valid && (g_port[port].u_memory.err.several !== err_expected_q.several ||
                                      g_port[port].u_memory.err.slice !== err_expected_q.slice))) begin
          check_fail($sformatf(
                     "port %0d: error report %b/%b/%0d, expected %b/%b/%0d",
                     port,
                     g_port[port].u_memory.err.valid,
                     g_port[port].u_memory.err.several,
                     g_port[port].u_memory.err.slice,
                     err_expected_q.valid,
                     err_expected_q.several,
                     err_expected_q.slice
                     ));
        end
        if (g_port[port].u_memory.err.valid === 1'b1) begin
          reports[port] += g_port[port].u_memory.err.several ? 2 : 1;
        end

        // Responses taken in this cycle, looked up before this cycle's
        // addresses are entered
        r_fire  = g_port[port].u_memory.rvalid && g_port[port].u_memory.rready;
        b_fire  = g_port[port].u_memory.bvalid && g_port[port].u_memory.bready;
        rid     = g_port[port].u_memory.rid;
        bid     = g_port[port].u_memory.bid;
        r_error = 1'b0;
        b_error = 1'b0;
        r_check_q <= r_fire;
        b_check_q <= b_fire;
        if (r_fire) begin
          r_id_q   <= rid;
          r_data_q <= g_port[port].u_memory.rdata;
          r_resp_q <= g_port[port].u_memory.rresp;
          r_last_q <= ref_read_second[rid];
          r_pass_q <= ref_read_open[rid];
          if (!ref_read_open[rid]) begin
            r_error = 1'b1;
            stray_reads[port]++;
            if (rid[MEM_ID_W-1:MSHR_W] != 0) padded_reads[port]++;
          end else begin
            if (g_port[port].u_memory.rlast != ref_read_second[rid]) begin
              r_error = 1'b1;
              if (ref_read_second[rid]) last_missing[port]++;
              else last_early[port]++;
            end
            if (ref_read_second[rid]) begin
              ref_read_open[rid]   = 1'b0;
              ref_read_second[rid] = 1'b0;
              closed_read[port]    = rid;
              closed_now[port]     = 1'b1;
            end else begin
              ref_read_second[rid] = 1'b1;
            end
          end
        end
        if (b_fire) begin
          b_id_q   <= bid;
          b_resp_q <= g_port[port].u_memory.bresp;
          b_pass_q <= ref_write_open[bid];
          if (!ref_write_open[bid]) begin
            b_error = 1'b1;
            stray_writes[port]++;
          end
          ref_write_open[bid] = 1'b0;
        end
        if (g_port[port].u_memory.arvalid && g_port[port].u_memory.arready) begin
          ref_read_open[g_port[port].u_memory.arid]   = 1'b1;
          ref_read_second[g_port[port].u_memory.arid] = 1'b0;
        end
        if (g_port[port].u_memory.awvalid && g_port[port].u_memory.awready) begin
          ref_write_open[g_port[port].u_memory.awid] = 1'b1;
        end
        err_expected.valid   = r_error | b_error;
        err_expected.several = r_error & b_error;
        err_expected.slice   = r_error ? rid[M_ID_W-1-:SLICE_W] : bid[M_ID_W-1-:SLICE_W];
        err_expected_q <= err_expected;
        expected_reports[port] += int'(r_error) + int'(b_error);
      end
    end

    // ID that no outstanding operation holds now and that no address at the
    // pins can take before the beat is shown: a slice the sources do not
    // drive, or a read ID with the bit between slice and MSHR set. With the
    // sources quiet, an idle ID of a driven slice is drawn as well.
    function automatic logic [M_ID_W-1:0] stray_id(bit read, bit quiet);
      logic [M_ID_W-1:0] id;
      do begin
        id = M_ID_W'($urandom);
        if (!quiet) begin
          case ($urandom_range(
              read ? 1 : 0
          ))
            0: id[M_ID_W-1-:SLICE_W] = SLICE_W'($urandom_range(MAX_SLICES - 1, NUM_SLICES));
            default: id[MSHR_W] = 1'b1;
          endcase
        end else if (read && $urandom_range(1)) begin
          id[MSHR_W] = 1'b0;
        end
      end while (read ? ref_read_open[id] : ref_write_open[id]);
      return id;
    endfunction

    // Fault injection at the pins. A fault starts only where the pins show
    // no response or take one, so the memory's own waiting response is never
    // withdrawn, and it holds until taken.
    always @(posedge clk) begin
      if (!rst_n) begin
        g_port[port].u_memory.inject_r <= 1'b0;
        g_port[port].u_memory.inject_b <= 1'b0;
      end else begin
        if (g_port[port].u_memory.inject_r) begin
          if (g_port[port].u_memory.rready) begin
            g_port[port].u_memory.inject_r <= 1'b0;
          end
        end else if (!g_port[port].u_memory.rvalid || g_port[port].u_memory.rready) begin
          if (closed_now[port] && $urandom_range(99) < third_percent) begin
            g_port[port].u_memory.inject_r     <= 1'b1;
            g_port[port].u_memory.inject_rid   <= closed_read[port];
            g_port[port].u_memory.inject_rdata <= {8{32'($urandom)}};
            g_port[port].u_memory.inject_rlast <= 1'b1;
            third_beats[port]++;
          end else if ($urandom_range(999) < stray_permille) begin
            g_port[port].u_memory.inject_r     <= 1'b1;
            g_port[port].u_memory.inject_rid   <= stray_id(1'b1, quiet);
            g_port[port].u_memory.inject_rdata <= {8{32'($urandom)}};
            g_port[port].u_memory.inject_rlast <= 1'($urandom);
          end
        end
        if (g_port[port].u_memory.inject_b) begin
          if (g_port[port].u_memory.bready) begin
            g_port[port].u_memory.inject_b <= 1'b0;
          end
        end else if (!g_port[port].u_memory.bvalid || g_port[port].u_memory.bready) begin
          if ($urandom_range(999) < stray_permille) begin
            g_port[port].u_memory.inject_b   <= 1'b1;
            g_port[port].u_memory.inject_bid <= stray_id(1'b0, quiet);
          end
        end
        closed_now[port] = 1'b0;
      end
    end
  end

  // ==========================================================================
  // Response backpressure toward the memories
  // ==========================================================================
  // RREADY and BREADY drop only while another memory port delivers to the
  // same slice, so while every slice takes its beats neither stays low for
  // more than NUM_MEM_PORTS cycles in a row: NUM_MEM_PORTS - 1 turns of the
  // other ports, and one cycle in which the crossbar's lane shows its freed
  // place in its registered ready.
  int unsigned                  ready_drops;
  logic        [NUM_SLICES-1:0] slice_r_ready;
  logic        [NUM_SLICES-1:0] slice_b_ready;

  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_slice_ready
    assign slice_r_ready[slice] = slice_mem[slice].r_ready;
    assign slice_b_ready[slice] = slice_mem[slice].b_ready;
  end

  for (genvar port = 0; port < NUM_MEM_PORTS; port++) begin : g_port_ready
    int unsigned rready_low_q;
    int unsigned bready_low_q;

    always @(posedge clk) begin
      if (!rst_n) begin
        rready_low_q <= 0;
        bready_low_q <= 0;
      end else begin
        if (!(&slice_r_ready) || !(&slice_b_ready)) begin
          rready_low_q <= 0;
          bready_low_q <= 0;
        end else begin
          rready_low_q <= g_port[port].u_memory.rready ? 0 : rready_low_q + 1;
          bready_low_q <= g_port[port].u_memory.bready ? 0 : bready_low_q + 1;
          if (!g_port[port].u_memory.rready) ready_drops++;
          if (!g_port[port].u_memory.rready && rready_low_q >= NUM_MEM_PORTS) begin
            check_fail($sformatf("port %0d: RREADY low for %0d cycles", port, rready_low_q + 1));
          end
          if (!g_port[port].u_memory.bready && bready_low_q >= NUM_MEM_PORTS) begin
            check_fail($sformatf("port %0d: BREADY low for %0d cycles", port, bready_low_q + 1));
          end
        end
      end
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic drain();
    int unsigned total;
    source_enable = 1'b0;
    do begin
      wait_cycles(10);
      total = 0;
      foreach (outstanding[slice]) total += outstanding[slice];
    end while (total != 0);
  endtask

  task automatic set_flip_percent(int unsigned percent);
    flip_percent = percent;
  endtask

  task automatic reset_pulse();
    @(posedge clk);
    rst_n <= 1'b0;
    wait_cycles(3);
    rst_n <= 1'b1;
  endtask

  initial begin
    int unsigned total_reads;
    int unsigned total_writes;
    int unsigned total_interleaves;

    rst_n = 1'b0;
    source_enable = 1'b0;
    source_request_percent = 100;
    source_ready_percent = 100;
    memory_ready_percent = 100;
    memory_response_percent = 100;
    memory_min_latency = 4;
    memory_max_latency = 4;
    latency_checks = 0;
    latency_exact = 0;
    ready_drops = 0;
    flip_percent = 0;
    fault_reads = 0;
    foreach (reports[port]) begin
      reports[port]          = 0;
      expected_reports[port] = 0;
      stray_reads[port]      = 0;
      padded_reads[port]     = 0;
      stray_writes[port]     = 0;
      last_early[port]       = 0;
      last_missing[port]     = 0;
      third_beats[port]      = 0;
      closed_now[port]       = 1'b0;
    end
    stray_permille = 0;
    third_percent = 0;
    quiet = 1'b0;
    wait_cycles(4);
    rst_n <= 1'b1;
    wait_cycles(2);

    // Full rate, no backpressure
    source_enable = 1'b1;
    wait_cycles(3000);

    // Backpressure on every channel, long and reordered latencies
    memory_min_latency = 2;
    memory_max_latency = 60;
    for (int phase = 0; phase < 8; phase++) begin
      source_ready_percent = $urandom_range(100, 20);
      memory_ready_percent = $urandom_range(100, 15);
      memory_response_percent = $urandom_range(100, 30);
      source_request_percent = $urandom_range(100, 40);
      wait_cycles(2500);
    end

    // Reset in the middle of traffic, then an access right after it
    reset_pulse();
    source_request_percent = 100;
    wait_cycles(2000);

    // Error responses on reads and writes, switched while nothing is in flight
    drain();
    read_errors_on  = 1'b1;
    write_errors_on = 1'b1;
    source_enable   = 1'b1;
    wait_cycles(4000);
    drain();
    read_errors_on  = 1'b0;
    write_errors_on = 1'b0;

    // Stray R and B on every ID with no traffic, then the same faults with
    // RLAST inverted on some beats and a third beat after some reads, under
    // traffic, and clean traffic after them
    quiet           = 1'b1;
    stray_permille  = 200;
    wait_cycles(600);
    stray_permille = 0;
    wait_cycles(10);
    quiet          = 1'b0;
    source_enable  = 1'b1;
    stray_permille = 20;
    third_percent  = 20;
    set_flip_percent(5);
    wait_cycles(5000);
    stray_permille = 0;
    third_percent  = 0;
    set_flip_percent(0);
    wait_cycles(10);
    fault_reads = 0;
    foreach (reads_done[slice]) fault_reads += reads_done[slice];
    wait_cycles(2000);
    drain();

    // Final balance
    total_reads = 0;
    total_writes = 0;
    total_interleaves = 0;
    foreach (reads_done[slice]) total_reads += reads_done[slice];
    foreach (writes_done[slice]) total_writes += writes_done[slice];
    foreach (memory_interleave[port]) total_interleaves += memory_interleave[port];
    $display(
        "reads %0d, writes %0d, interleaved read beats %0d, latency checks %0d (%0d at two cycles)",
        total_reads, total_writes, total_interleaves, latency_checks, latency_exact);
    $display("cycles with RREADY low while the slices take data %0d", ready_drops);
    if (total_reads < 5000 || total_writes < 5000) begin
      check_fail("too little traffic completed");
    end
    if (total_interleaves == 0) begin
      check_fail("read beats of different IDs were never interleaved");
    end
    if (ready_drops == 0) begin
      check_fail("two memory ports never returned to one slice in the same cycle");
    end
    if (latency_checks == 0 || latency_exact == 0) begin
      check_fail("read address latency never checked at its least");
    end
    if (total_reads < fault_reads + 500) begin
      check_fail($sformatf(
                 "%0d reads after the faults, expected 500 or more", total_reads - fault_reads));
    end
    foreach (reports[port]) begin
      $display(
          "port %0d: stray R %0d (%0d with the pad bit), stray B %0d, RLAST early %0d, missing %0d, third beats %0d, reports %0d",
          port, stray_reads[port], padded_reads[port], stray_writes[port], last_early[port],
          last_missing[port], third_beats[port], reports[port]);
      if (reports[port] != expected_reports[port]) begin
        check_fail($sformatf(
                   "port %0d: %0d errors reported, %0d expected",
                   port,
                   reports[port],
                   expected_reports[port]
                   ));
      end
      if (stray_reads[port] == 0 || padded_reads[port] == 0 || stray_writes[port] == 0 ||
          last_early[port] == 0 || last_missing[port] == 0 || third_beats[port] == 0) begin
        check_fail($sformatf("port %0d: a response fault was never taken", port));
      end
    end
    if (errors != 0) begin
      $fatal(1, "memory port test failed with %0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    wait_cycles(WATCHDOG_CYCLES);
    $fatal(1, "watchdog: memory port test still running after %0d cycles", WATCHDOG_CYCLES);
  end

endmodule

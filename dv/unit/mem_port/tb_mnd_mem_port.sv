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

  int unsigned source_request_percent;
  int unsigned source_ready_percent;
  bit          source_enable;
  int unsigned memory_ready_percent;
  int unsigned memory_response_percent;
  int unsigned memory_min_latency;
  int unsigned memory_max_latency;

  int unsigned reads_done              [   NUM_SLICES];
  int unsigned writes_done             [   NUM_SLICES];
  int unsigned outstanding             [   NUM_SLICES];
  int unsigned memory_interleave       [NUM_MEM_PORTS];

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

    // Read data waits one cycle in the port's input register
    logic              handshake_q;
    logic              was_empty_q;
    logic [DATA_W-1:0] beat_q;
    always @(posedge clk) begin
      if (!rst_n) begin
        handshake_q <= 1'b0;
      end else begin
        if (handshake_q && was_empty_q &&
            !(port_mem[port].r_valid && port_mem[port].r.data == beat_q)) begin
          check_fail($sformatf("port %0d: read data not offered the cycle after RVALID", port));
        end
        handshake_q <= g_port[port].u_memory.rvalid && g_port[port].u_memory.rready;
        was_empty_q <= !port_mem[port].r_valid;
        beat_q      <= g_port[port].u_memory.rdata;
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
    read_errors_on = 1'b0;
    write_errors_on = 1'b0;

    // Final balance
    total_reads = 0;
    total_writes = 0;
    total_interleaves = 0;
    foreach (reads_done[slice]) total_reads += reads_done[slice];
    foreach (writes_done[slice]) total_writes += writes_done[slice];
    foreach (memory_interleave[port]) total_interleaves += memory_interleave[port];
    $display("reads %0d, writes %0d, interleaved read beats %0d, latency checks %0d (%0d at two cycles)",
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

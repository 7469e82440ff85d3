// ============================================================================
// tb_bfm_loopback.sv : requester model wired straight to a memory model
// ============================================================================

module tb_bfm_loopback;
  timeunit 1ns; timeprecision 1ps;

  import mnd_pkg::*;
  import mnd_tb_pkg::*;

  logic                 clk = 1'b0;
  logic                 rst_n = 1'b0;
  longint               cycle = 0;

  logic   [ S_ID_W-1:0] awid;
  logic   [ ADDR_W-1:0] awaddr;
  logic   [  LEN_W-1:0] awlen;
  logic   [ SIZE_W-1:0] awsize;
  logic   [BURST_W-1:0] awburst;
  logic                 awlock;
  logic   [        3:0] awcache;
  logic   [        2:0] awprot;
  logic   [  QOS_W-1:0] awqos;
  logic   [ USER_W-1:0] awuser;
  logic                 awvalid;
  logic                 awready;
  logic   [ DATA_W-1:0] wdata;
  logic   [ STRB_W-1:0] wstrb;
  logic                 wlast;
  logic                 wvalid;
  logic                 wready;
  logic   [ S_ID_W-1:0] bid;
  logic   [        1:0] bresp;
  logic                 bvalid;
  logic                 bready;
  logic   [ S_ID_W-1:0] arid;
  logic   [ ADDR_W-1:0] araddr;
  logic   [  LEN_W-1:0] arlen;
  logic   [ SIZE_W-1:0] arsize;
  logic   [BURST_W-1:0] arburst;
  logic                 arlock;
  logic   [        3:0] arcache;
  logic   [        2:0] arprot;
  logic   [  QOS_W-1:0] arqos;
  logic   [ USER_W-1:0] aruser;
  logic                 arvalid;
  logic                 arready;
  logic   [ S_ID_W-1:0] rid;
  logic   [ DATA_W-1:0] rdata;
  logic   [        1:0] rresp;
  logic                 rlast;
  logic                 rvalid;
  logic                 rready;

  always #1.302ns clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  mnd_axi_master_bfm #(
      .PORT_INDEX(0)
  ) u_master (
      .clk    (clk),
      .rst_n  (rst_n),
      .awid   (awid),
      .awaddr (awaddr),
      .awlen  (awlen),
      .awsize (awsize),
      .awburst(awburst),
      .awlock (awlock),
      .awcache(awcache),
      .awprot (awprot),
      .awqos  (awqos),
      .awuser (awuser),
      .awvalid(awvalid),
      .awready(awready),
      .wdata  (wdata),
      .wstrb  (wstrb),
      .wlast  (wlast),
      .wvalid (wvalid),
      .wready (wready),
      .bid    (bid),
      .bresp  (bresp),
      .bvalid (bvalid),
      .bready (bready),
      .arid   (arid),
      .araddr (araddr),
      .arlen  (arlen),
      .arsize (arsize),
      .arburst(arburst),
      .arlock (arlock),
      .arcache(arcache),
      .arprot (arprot),
      .arqos  (arqos),
      .aruser (aruser),
      .arvalid(arvalid),
      .arready(arready),
      .rid    (rid),
      .rdata  (rdata),
      .rresp  (rresp),
      .rlast  (rlast),
      .rvalid (rvalid),
      .rready (rready)
  );

  // Any burst is served, so the cache's attribute and ordering checks are off
  mnd_axi_mem_model #(
      .PORT_INDEX   (0),
      .NUM_MEM_PORTS(1),
      .ID_W         (S_ID_W),
      .STRICT       (1'b0)
  ) u_memory (
      .clk    (clk),
      .rst_n  (rst_n),
      .awid   (awid),
      .awaddr (awaddr),
      .awlen  (awlen),
      .awsize (awsize),
      .awburst(awburst),
      .awlock (awlock),
      .awcache(awcache),
      .awprot (awprot),
      .awqos  (awqos),
      .awvalid(awvalid),
      .awready(awready),
      .wdata  (wdata),
      .wstrb  (wstrb),
      .wlast  (wlast),
      .wvalid (wvalid),
      .wready (wready),
      .bid    (bid),
      .bresp  (bresp),
      .bvalid (bvalid),
      .bready (bready),
      .arid   (arid),
      .araddr (araddr),
      .arlen  (arlen),
      .arsize (arsize),
      .arburst(arburst),
      .arlock (arlock),
      .arcache(arcache),
      .arprot (arprot),
      .arqos  (arqos),
      .arvalid(arvalid),
      .arready(arready),
      .rid    (rid),
      .rdata  (rdata),
      .rresp  (rresp),
      .rlast  (rlast),
      .rvalid (rvalid),
      .rready (rready)
  );

  // ==========================================================================
  // Expected memory, written by whole phases of writes to distinct lines
  // ==========================================================================

  line_data_t expected[line_addr_t];

  function automatic line_data_t expected_line(line_addr_t line);
    return expected.exists(line) ? expected[line] : initial_line(line);
  endfunction

  function automatic void apply_write(mnd_axi_txn txn);
    for (int n = 0; n < txn.beats(); n++) begin
      addr_t      address = txn.beat_addr(n);
      line_be_t   enables = beat_to_line_be(address, txn.beat_lanes(n) & txn.wstrb[n]);
      line_data_t mask = be_to_bits(enables);
      line_addr_t line = line_of(address);
      expected[line] = (expected_line(line) & ~mask) |
          (beat_to_line_data(address, txn.wdata[n]) & mask);
    end
  endfunction

  function automatic void check_read(mnd_axi_txn txn, mnd_resp_e error_resp,
                                     line_addr_t error_line);
    for (int n = 0; n < txn.beats(); n++) begin
      addr_t      address = txn.beat_addr(n);
      line_addr_t line = line_of(address);
      line_data_t image = expected_line(line);
      beat_data_t want = image[address[LINE_OFFSET_W-1]*DATA_W+:DATA_W];
      beat_data_t mask;
      mnd_resp_e  resp = line == error_line ? error_resp : RESP_OKAY;
      beat_strb_t lanes = txn.beat_lanes(n);
      for (int lane = 0; lane < STRB_W; lane++) mask[lane*8+:8] = {8{lanes[lane]}};
      if (txn.rresp[n] != resp) begin
        tb_error(
            $sformatf(
            "loopback: %s beat %0d RRESP %0d, expected %0d", txn.describe(), n, txn.rresp[n], resp
            ));
      end else if (resp == RESP_OKAY && ((txn.rdata[n] ^ want) & mask) != '0) begin
        tb_error($sformatf(
                 "loopback: %s beat %0d data %064h, expected %064h",
                 txn.describe(),
                 n,
                 txn.rdata[n] & mask,
                 want & mask
                 ));
      end
    end
  endfunction

  // ==========================================================================
  // Phases of writes and reads of every burst shape under backpressure
  // ==========================================================================

  task automatic run();
    mnd_axi_master_state master;
    mnd_mem_state        memory;
    mnd_traffic          traffic;
    mnd_axi_txn          reads           [          $];
    mnd_axi_txn          writes          [          $];
    bit                  used            [line_addr_t];
    line_addr_t          error_line;
    int                  checked = 0;
    int                  interleaved = 0;
    int                  phases = 12;

    void'($value$plusargs("PHASES=%d", phases));
    master = get_master(0);
    memory = get_memory(0);
    traffic = new();
    traffic.tags = 16;
    traffic.recent_percent = 0;
    master.rready_percent = 70;
    master.bready_percent = 70;
    master.w_gap_percent = 20;
    master.ar_gap_max = 2;
    master.keep_done = 1'b1;
    memory.latency_min = 5;
    memory.latency_max = 40;
    memory.ready_percent = 70;
    memory.r_gap_percent = 20;
    memory.b_gap_percent = 20;

    // Sending in the cycle of the release would race the models' reset
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    for (int phase = 0; phase < phases; phase++) begin
      // Writes to lines no other write of the phase touches
      used.delete();
      writes.delete();
      while (writes.size() < 24) begin
        mnd_axi_txn txn = traffic.make(PROFILE_BULK);
        bit         clash = 1'b0;
        if (!txn.write) continue;
        for (int n = 0; n < txn.beats(); n++)
        if (used.exists(line_of(txn.beat_addr(n)))) clash = 1'b1;
        if (clash) continue;
        for (int n = 0; n < txn.beats(); n++) used[line_of(txn.beat_addr(n))] = 1'b1;
        writes.push_back(txn);
        master.send(txn);
      end
      while (master.busy()) @(posedge clk);
      foreach (writes[i]) begin
        if (!writes[i].done)
          tb_error($sformatf("loopback: %s never completed", writes[i].describe()));
        if (writes[i].bresp != RESP_OKAY)
          tb_error($sformatf("loopback: %s BRESP %0d", writes[i].describe(), writes[i].bresp));
        apply_write(writes[i]);
      end

      // Reads, with one line answering an error response
      reads.delete();
      error_line = line_of(traffic.random_line_addr());
      memory.read_error[error_line] = (phase % 2 == 0) ? RESP_SLVERR : RESP_DECERR;
      for (int k = 0; k < 32; k++) begin
        mnd_axi_txn txn = traffic.make(k % 3 == 0 ? PROFILE_NPU : PROFILE_BULK);
        txn.write = 1'b0;
        txn.id = S_ID_W'(k % 6);
        reads.push_back(txn);
        master.send(txn);
      end
      while (master.busy()) @(posedge clk);
      foreach (reads[i]) begin
        if (!reads[i].done)
          tb_error($sformatf("loopback: %s never completed", reads[i].describe()));
        check_read(reads[i], memory.read_error[error_line], error_line);
        checked++;
      end
      memory.clear_errors();
    end

    // Same-ID read order and interleaving across IDs
    foreach (master.done_queue[i]) begin
      if (i > 0 && !master.done_queue[i].write && !master.done_queue[i-1].write &&
          master.done_queue[i].first_cycle < master.done_queue[i-1].done_cycle &&
          master.done_queue[i].id != master.done_queue[i-1].id) begin
        interleaved++;
      end
    end
    if (interleaved == 0) tb_error("loopback: no R beats of different IDs were interleaved");
    if (memory.max_read_latency < memory.latency_min) begin
      tb_error($sformatf(
               "loopback: longest memory read %0d cycles, below the minimum latency %0d",
               memory.max_read_latency,
               memory.latency_min
               ));
    end
    $display("loopback: %0d reads checked, %0d reads overlapped another ID, %0d memory writes",
             checked, interleaved, memory.writes);
    if (error_count == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", error_count);
    $finish;
  endtask

  initial run();

  // Watchdog
  initial begin
    #(1.302ns * 2 * 400000);
    tb_error("loopback: watchdog expired");
    $finish;
  end

endmodule

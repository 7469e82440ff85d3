// ============================================================================
// tb_mshr_scrub.sv : merged-row upset read by a delivery, then filled
// ============================================================================

module tb_mshr_scrub;
  import mnd_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================
  localparam int unsigned NUM_MSHRS = 4;
  localparam int unsigned NUM_PORTS = 4;
  localparam int unsigned INDEX_W = $clog2(NUM_MSHRS);
  localparam int unsigned WATCHDOG_CYCLES = 2000;

  localparam logic [LINE_ADDR_W-1:0] LINE = LINE_ADDR_W'('h2a5c3);
  localparam logic [LINE_ADDR_W-1:0] VICTIM_LINE = LINE_ADDR_W'('h1b7e1);
  localparam logic [SET_W-1:0] SET = SET_W'(3);
  localparam logic [WAY_W-1:0] WAY = WAY_W'(5);
  localparam logic [PART_W-1:0] OWNER = PART_W'(2);

  // The store covers data word 0 (bytes 0 to 7), which is row codeword 1
  localparam int unsigned STORE_CODEWORD = 1;
  localparam int unsigned FLIP_BIT = 37;

  logic        clk;
  logic        rst_n;
  int unsigned errors;
  int unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ==========================================================================
  // MSHR file
  // ==========================================================================
  mnd_mshr_if mshr ();
  mnd_darray_if darray ();
  mnd_inject_if inject ();
  mnd_rdata_if rdata ();
  mnd_miss_wb_if #(.NUM_MSHRS(NUM_MSHRS)) miss_wb ();

  mnd_err_evt_t fill_err;
  mnd_err_evt_t buffer_err;

  mnd_mshr_file #(
      .NUM_MSHRS(NUM_MSHRS),
      .NUM_PORTS(NUM_PORTS)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .mshr         (mshr),
      .darray       (darray),
      .inject       (inject),
      .rdata        (rdata),
      .line_poisoned(1'b0),
      .wb           (miss_wb),
      .err          (fill_err),
      .buffer_err   (buffer_err)
  );

  // Pipeline, array and write-back sides held still
  assign mshr.s4_valid          = 1'b0;
  assign mshr.s4_line           = '0;
  assign mshr.s4_write          = 1'b0;
  assign mshr.s4_full           = 1'b0;
  assign darray.miss_ready      = 1'b1;
  assign darray.vread_ready     = 1'b1;
  assign inject.ready           = 1'b1;
  assign rdata.ready            = 1'b1;
  assign miss_wb.xfer_ready     = 1'b1;
  assign miss_wb.write_busy     = '0;
  assign miss_wb.mem_r_poisoned = 1'b0;

  function automatic void check_fail(string message);
    $error("%s", message);
    errors++;
  endfunction

  // ==========================================================================
  // Drivers
  // ==========================================================================
  task automatic idle_inputs();
    mshr.cmd_valid        = 1'b0;
    mshr.cmd              = '0;
    miss_wb.mem_r_valid   = 1'b0;
    miss_wb.mem_r         = '0;
    darray.fill_done      = 1'b0;
    darray.fill_done_mshr = '0;
    darray.victim_valid   = 1'b0;
    darray.victim         = '0;
  endtask

  // Inputs set after a falling edge are taken at the next rising edge
  task automatic step(int unsigned count = 1);
    repeat (count) begin
      @(negedge clk);
      idle_inputs();
    end
  endtask

  function automatic mnd_mshr_cmd_t command(mnd_mshr_cmd_e kind, bit write, int unsigned port,
                                            int unsigned tag);
    mnd_mshr_cmd_t result;
    result                = '0;
    result.cmd            = kind;
    result.id             = MSHR_W'(0);
    result.line           = LINE;
    result.set            = SET;
    result.way            = WAY;
    result.req.line       = LINE;
    result.req.write      = write;
    result.req.beats      = 2'b11;
    result.req.port       = PORT_W'(port);
    result.req.tag        = ROB_W'(tag);
    result.req.stamp.part = (kind == MSHR_MERGE) ? PART_W'(port) : OWNER;
    return result;
  endfunction

  task automatic send_command(mnd_mshr_cmd_t value);
    mshr.cmd_valid = 1'b1;
    mshr.cmd       = value;
    step();
  endtask

  task automatic send_beat(bit beat, logic [DATA_W-1:0] data);
    miss_wb.mem_r_valid = 1'b1;
    miss_wb.mem_r       = mnd_mem_r_t'{id: MSHR_W'(0), last: beat, resp: RESP_OKAY, data: data};
    step();
  endtask

  // ==========================================================================
  // Monitors
  // ==========================================================================
  logic        [DATA_W-1:0] delivered                 [NUM_PORTS] [BEATS];
  logic        [ BEATS-1:0] delivered_seen            [NUM_PORTS];
  int unsigned              corrected_events;
  int unsigned              uncorrectable_events;
  int unsigned              fill_writes;
  logic        [LINE_W-1:0] fill_data;
  int unsigned              delivery_reads_with_error;
  int unsigned              fill_reads;
  int unsigned              done_fixups;

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
      corrected_events          = 0;
      uncorrectable_events      = 0;
      fill_writes               = 0;
      delivery_reads_with_error = 0;
      fill_reads                = 0;
      done_fixups               = 0;
      for (int port = 0; port < NUM_PORTS; port++) delivered_seen[port] = '0;
    end else begin
      cycle <= cycle + 1;

      if (rdata.valid && rdata.ready) begin
        int unsigned port;
        port = int'(rdata.beat.port);
        if (rdata.beat.resp != RESP_OKAY) begin
          check_fail($sformatf(
                     "port %0d beat %0d: response %0d", port, rdata.beat.beat, rdata.beat.resp));
        end
        delivered[port][rdata.beat.beat] = rdata.beat.data;
        delivered_seen[port][rdata.beat.beat] = 1'b1;
      end

      // The read-outs of the row and what each reported
      if (dut.deliver_check && (|dut.buffer_merge_single)) begin
        delivery_reads_with_error++;
        $display(
            "cycle %0d: delivery read of entry %0d finds corrected merged words %b, reports %b",
            cycle, dut.deliver_check_entry, dut.buffer_merge_single, dut.deliver_corrected);
      end
      if (dut.stage_fill_check) begin
        fill_reads++;
        $display("cycle %0d: fill read of entry %0d, merged words corrected %b", cycle,
                 dut.stage_entry, dut.buffer_merge_single);
      end
      if (dut.u_buffer.scrub) begin
        $display(
            "cycle %0d: row of entry %0d rewritten, reported by delivery %b line-out %b (stage valid %b entry %0d)",
            cycle, dut.u_buffer.reader_entry_q, dut.deliver_row_corrected, dut.stage_row_corrected,
            dut.u_lineout.stage_valid_q, dut.u_lineout.stage_entry_q);
      end

      if (buffer_err.valid) begin
        $display("cycle %0d: buffer error kind %0d line %h part %0d", cycle, buffer_err.kind,
                 buffer_err.line, buffer_err.part);
        if (buffer_err.kind == ERR_DATA_CORR) corrected_events++;
        else uncorrectable_events++;
        if (buffer_err.line != LINE || buffer_err.part != OWNER) begin
          check_fail($sformatf(
                     "buffer error logged for line %h part %0d", buffer_err.line, buffer_err.part));
        end
      end
      if (fill_err.valid) check_fail("fill response error logged");

      if (darray.miss_valid && darray.miss_ready) begin
        fill_writes++;
        fill_data = darray.miss.data;
        if (darray.miss.mshr != MSHR_W'(0) || darray.miss.set != SET || darray.miss.way != WAY) begin
          check_fail("fill write to the wrong entry, set or way");
        end
      end

      if (inject.valid && inject.ready) begin
        if (inject.op.fixup == FIXUP_FILL_DONE && inject.op.dirty) done_fixups++;
        else check_fail("fix-up other than a dirty fill done");
      end
    end
  end

  // ==========================================================================
  // Case
  // ==========================================================================
  // A read misses and allocates entry 0 over a dirty victim, whose read-out
  // the array holds back, so the fill write waits. A second read merges
  // while beat 1 is still out, then a store merges bytes 0 to 7. The store's
  // word of the merged-write row takes one flipped bit. After beat 1 the
  // second read takes both beats from the buffer without the merged bytes,
  // so it does not use the word and must not report it. The fill write
  // then uses it, corrects it and reports one DATA_CORR.
  logic          [DATA_W-1:0] beat_data     [BEATS];
  mnd_wdata_t                 store;
  mnd_mshr_cmd_t              value;
  logic          [LINE_W-1:0] expected_fill;
  int unsigned                position;

  initial begin
    errors = 0;
    for (int beat = 0; beat < BEATS; beat++) begin
      for (int word = 0; word < DATA_W / 32; word++) beat_data[beat][word*32+:32] = $urandom;
    end
    store = '0;
    for (int word = 0; word < LINE_W / 32; word++) store.data[word*32+:32] = $urandom;
    store.be = LINE_BE_W'(8'hff);
    expected_fill = {beat_data[1], beat_data[0]};
    expected_fill[63:0] = store.data[63:0];

    idle_inputs();
    rst_n = 1'b0;
    step(4);
    rst_n = 1'b1;
    step(2);

    // Allocating read, port 0
    if (dut.alloc_entry != INDEX_W'(0)) check_fail("first allocation is not entry 0");
    value = command(MSHR_ALLOC_FILL, 1'b0, 0, 1);
    value.victim_dirty = 1'b1;
    value.victim_line = VICTIM_LINE;
    value.victim_owner = OWNER;
    send_command(value);
    step(3);
    send_beat(1'b0, beat_data[0]);
    step(2);

    // Merged read from port 1, then the store from port 2
    send_command(command(MSHR_MERGE, 1'b0, 1, 2));
    value = command(MSHR_MERGE, 1'b1, 2, 3);
    value.wdata = store;
    send_command(value);
    step(6);

    // One flip in the store's word of the merged-write row
    position = STORE_CODEWORD * ECC_WORD_W + FLIP_BIT;
    dut.u_buffer.u_line_buffer.g_flop.memory_q[0][position] =
        ~dut.u_buffer.u_line_buffer.g_flop.memory_q[0][position];
    step(2);

    // Beat 1, then both reads drain
    send_beat(1'b1, beat_data[1]);
    step(20);
    if (delivered_seen[0] != 2'b11 || delivered_seen[1] != 2'b11) begin
      check_fail($sformatf(
                 "beats delivered: port 0 %b, port 1 %b", delivered_seen[0], delivered_seen[1]));
    end
    if (fill_reads != 0) check_fail("fill read before the victim left");

    // The victim leaves, so the fill is written
    darray.victim_valid = 1'b1;
    darray.victim = mnd_victim_t'{
        mshr: MSHR_W'(0),
        data: '0,
        corrected: 1'b0,
        uncorrectable: 1'b0
    };
    step();
    step(12);
    darray.fill_done      = 1'b1;
    darray.fill_done_mshr = MSHR_W'(0);
    step();
    step(12);

    // Results
    for (int port = 0; port < 2; port++) begin
      for (int beat = 0; beat < BEATS; beat++) begin
        if (delivered[port][beat] != beat_data[beat]) begin
          check_fail($sformatf("port %0d beat %0d: data mismatch", port, beat));
        end
      end
    end
    if (delivery_reads_with_error == 0) begin
      check_fail("no delivery read found the flipped word, the case was not reached");
    end
    if (fill_writes != 1) check_fail($sformatf("%0d fill writes, expected 1", fill_writes));
    else if (fill_data != expected_fill) check_fail("fill write carries wrong data");
    if (done_fixups != 1) check_fail($sformatf("%0d fill-done fix-ups, expected 1", done_fixups));
    if (uncorrectable_events != 0) begin
      check_fail($sformatf("%0d uncorrectable events, expected none", uncorrectable_events));
    end
    $display("corrected events: expected 1, seen %0d", corrected_events);
    if (corrected_events != 1) begin
      check_fail($sformatf("%0d DATA_CORR events for the one upset, expected 1", corrected_events));
    end
    if (errors != 0) $fatal(1, "MSHR scrub test failed with %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: MSHR scrub test still running after %0d cycles", WATCHDOG_CYCLES);
  end

endmodule

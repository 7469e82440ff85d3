// ============================================================================
// tb_mshr_buffer.sv : MSHR line buffer SECDED, merges and forwarding
// ============================================================================

module tb_mshr_buffer;
  import mnd_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================
  localparam int unsigned NUM_MSHRS = 4;
  localparam int unsigned INDEX_W = $clog2(NUM_MSHRS);
  localparam int unsigned CYCLES = 20000;
  localparam int unsigned CHECK_W = ECC_WORD_W - WORD_W;
  localparam int unsigned WORD_BYTES = WORD_W / 8;
  // A row write lands two cycles after its command, so a flip is made only
  // in rows with no write in the last SETTLE cycles.
  localparam int unsigned SETTLE = 3;

  logic                          clk;
  logic                          rst_n;
  int unsigned                   errors;
  int unsigned                   cycle;

  // ==========================================================================
  // Buffer
  // ==========================================================================
  logic                          write_valid;
  logic                          write_fresh;
  logic                          write_empty;
  logic        [    INDEX_W-1:0] write_entry;
  mnd_wdata_t                    write_data;
  logic                          fill_valid;
  logic        [    INDEX_W-1:0] fill_entry;
  logic                          fill_beat;
  logic        [     DATA_W-1:0] fill_data;
  logic                          read_valid;
  logic                          read_ready;
  logic        [    INDEX_W-1:0] read_entry;
  logic        [     LINE_W-1:0] read_fill;
  logic        [ LINE_WORDS-1:0] read_fill_single;
  logic        [ LINE_WORDS-1:0] read_fill_double;
  mnd_wdata_t                    read_merge;
  logic        [WDATA_WORDS-1:0] read_merge_single;
  logic        [WDATA_WORDS-1:0] read_merge_double;
  logic                          read_reported;
  logic                          modify_check;
  logic        [    INDEX_W-1:0] modify_check_entry;
  logic                          modify_corrected;
  logic                          modify_uncorrectable;

  mnd_mshr_buffer #(
      .NUM_MSHRS(NUM_MSHRS)
  ) dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .write_valid         (write_valid),
      .write_fresh         (write_fresh),
      .write_empty         (write_empty),
      .write_entry         (write_entry),
      .write_data          (write_data),
      .fill_valid          (fill_valid),
      .fill_entry          (fill_entry),
      .fill_beat           (fill_beat),
      .fill_data           (fill_data),
      .read_valid          (read_valid),
      .read_ready          (read_ready),
      .read_entry          (read_entry),
      .read_fill           (read_fill),
      .read_fill_single    (read_fill_single),
      .read_fill_double    (read_fill_double),
      .read_merge          (read_merge),
      .read_merge_single   (read_merge_single),
      .read_merge_double   (read_merge_double),
      .read_reported       (read_reported),
      .modify_check        (modify_check),
      .modify_check_entry  (modify_check_entry),
      .modify_corrected    (modify_corrected),
      .modify_uncorrectable(modify_uncorrectable)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ==========================================================================
  // Reference
  // ==========================================================================
  // Rows as the readers must see them: corrected data, with the raw data of
  // a word that holds a double error. Each word keeps the number of flipped
  // bits that the RAM holds for it, or 2 for a word written spoiled.
  typedef int unsigned flips_t[WDATA_WORDS];
  typedef int unsigned fill_flips_t[WORDS_PER_BEAT];

  mnd_wdata_t               row_model  [NUM_MSHRS];
  flips_t                   row_flips  [NUM_MSHRS];
  int                       row_written[NUM_MSHRS];
  logic        [DATA_W-1:0] fill_model [NUM_MSHRS] [BEATS];
  fill_flips_t              fill_flips [NUM_MSHRS] [BEATS];

  function automatic logic [63:0] random_word();
    return {$urandom(), $urandom()};
  endfunction

  function automatic mnd_wdata_t random_row(bit full);
    mnd_wdata_t row;
    for (int word = 0; word < LINE_WORDS; word++) row.data[word*WORD_W+:WORD_W] = random_word();
    row.be = full ? '1 : random_word() & random_word();
    return row;
  endfunction

  function automatic logic [WDATA_WORDS-1:0] covered(logic [LINE_BE_W-1:0] be);
    logic [WDATA_WORDS-1:0] result;
    result[0] = &be;
    for (int word = 1; word < WDATA_WORDS; word++) begin
      result[word] = &be[(word-1)*WORD_BYTES+:WORD_BYTES];
    end
    return result;
  endfunction

  // A merge keeps every uncorrectable word it does not cover as it was
  function automatic void apply_write(int entry, bit fresh, mnd_wdata_t update);
    mnd_wdata_t                   base = fresh ? '0 : row_model[entry];
    mnd_wdata_t                   merged;
    logic       [WDATA_WORDS-1:0] whole = covered(update.be);
    for (int byte_index = 0; byte_index < LINE_BE_W; byte_index++) begin
      merged.data[byte_index*8+:8] = update.be[byte_index] ? update.data[byte_index*8+:8] :
          base.data[byte_index*8+:8];
    end
    merged.be = base.be | update.be;
    for (int word = 0; word < WDATA_WORDS; word++) begin
      if (!fresh && row_flips[entry][word] >= 2 && !whole[word]) begin
        merged[word*WORD_W+:WORD_W] = base[word*WORD_W+:WORD_W];
        row_flips[entry][word] = 2;
      end else begin
        row_flips[entry][word] = 0;
      end
    end
    row_model[entry]   = merged;
    row_written[entry] = cycle;
  endfunction

  // ==========================================================================
  // Bit flips in the stored rows
  // ==========================================================================
  // One flip anywhere in a clean codeword is corrected. A second flip in a
  // data bit makes it uncorrectable, and the reader then sees the raw data.
  task automatic flip_row(int entry, int word, int position);
    dut.u_line_buffer.g_flop.memory_q[entry][word*ECC_WORD_W+position] =
        ~dut.u_line_buffer.g_flop.memory_q[entry][word*ECC_WORD_W+position];
  endtask

  // Generate scopes take constant indexes only
  task automatic flip_fill(int entry, int beat, int word, int position);
    if (beat == 0) begin
      dut.g_bank[0].u_fill_bank.g_flop.memory_q[entry][word*ECC_WORD_W+position] =
          ~dut.g_bank[0].u_fill_bank.g_flop.memory_q[entry][word*ECC_WORD_W+position];
    end else begin
      dut.g_bank[1].u_fill_bank.g_flop.memory_q[entry][word*ECC_WORD_W+position] =
          ~dut.g_bank[1].u_fill_bank.g_flop.memory_q[entry][word*ECC_WORD_W+position];
    end
  endtask

  task automatic inject();
    int entry = $urandom_range(NUM_MSHRS - 1);
    if ($urandom_range(1)) begin
      int word = $urandom_range(WDATA_WORDS - 1);
      if (cycle - row_written[entry] < SETTLE || row_flips[entry][word] != 0) return;
      if ($urandom_range(1)) begin
        flip_row(entry, word, $urandom_range(ECC_WORD_W - 1));
        row_flips[entry][word] = 1;
      end else begin
        int first = $urandom_range(WORD_W - 1);
        int second = (first + 1 + $urandom_range(WORD_W - 2)) % WORD_W;
        flip_row(entry, word, first);
        flip_row(entry, word, second);
        row_model[entry][word*WORD_W+first] = ~row_model[entry][word*WORD_W+first];
        row_model[entry][word*WORD_W+second] = ~row_model[entry][word*WORD_W+second];
        row_flips[entry][word] = 2;
      end
    end else begin
      int beat = $urandom_range(BEATS - 1);
      int word = $urandom_range(WORDS_PER_BEAT - 1);
      if (fill_flips[entry][beat][word] != 0) return;
      if ($urandom_range(1)) begin
        flip_fill(entry, beat, word, $urandom_range(ECC_WORD_W - 1));
        fill_flips[entry][beat][word] = 1;
      end else begin
        int first = $urandom_range(WORD_W - 1);
        int second = (first + 1 + $urandom_range(WORD_W - 2)) % WORD_W;
        flip_fill(entry, beat, word, first);
        flip_fill(entry, beat, word, second);
        fill_model[entry][beat][word*WORD_W+first] = ~fill_model[entry][beat][word*WORD_W+first];
        fill_model[entry][beat][word*WORD_W+second] = ~fill_model[entry][beat][word*WORD_W+second];
        fill_flips[entry][beat][word] = 2;
      end
    end
  endtask

  // ==========================================================================
  // Expected read-outs
  // ==========================================================================
  typedef struct {
    bit                     valid;
    int                     entry;
    mnd_wdata_t             merge;
    logic [WDATA_WORDS-1:0] merge_single;
    logic [WDATA_WORDS-1:0] merge_double;
    logic [LINE_W-1:0]      fill;
    logic [LINE_WORDS-1:0]  fill_single;
    logic [LINE_WORDS-1:0]  fill_double;
  } expect_read_t;

  typedef struct {
    bit valid;
    int entry;
    bit corrected;
    bit uncorrectable;
  } expect_modify_t;

  function automatic expect_read_t snapshot(int entry);
    expect_read_t expected;
    expected.valid = 1'b1;
    expected.entry = entry;
    expected.merge = row_model[entry];
    for (int word = 0; word < WDATA_WORDS; word++) begin
      expected.merge_single[word] = (row_flips[entry][word] == 1);
      expected.merge_double[word] = (row_flips[entry][word] >= 2);
    end
    for (int beat = 0; beat < BEATS; beat++) begin
      expected.fill[beat*DATA_W+:DATA_W] = fill_model[entry][beat];
      for (int word = 0; word < WORDS_PER_BEAT; word++) begin
        expected.fill_single[beat*WORDS_PER_BEAT+word] = (fill_flips[entry][beat][word] == 1);
        expected.fill_double[beat*WORDS_PER_BEAT+word] = (fill_flips[entry][beat][word] >= 2);
      end
    end
    return expected;
  endfunction

  function automatic void compare(expect_read_t expected);
    if (read_merge !== expected.merge || read_merge_single !== expected.merge_single ||
        read_merge_double !== expected.merge_double) begin
      $error("cycle %0d: row %0d read %h single %b double %b, expected %h single %b double %b",
             cycle, expected.entry, read_merge, read_merge_single, read_merge_double,
             expected.merge, expected.merge_single, expected.merge_double);
      errors++;
    end
    if (read_fill !== expected.fill || read_fill_single !== expected.fill_single ||
        read_fill_double !== expected.fill_double) begin
      $error("cycle %0d: fill %0d read %h single %b double %b, expected %h single %b double %b",
             cycle, expected.entry, read_fill, read_fill_single, read_fill_double, expected.fill,
             expected.fill_single, expected.fill_double);
      errors++;
    end
  endfunction

  function automatic void compare_modify(expect_modify_t expected);
    if (modify_check !== expected.valid ||
        (expected.valid && (modify_check_entry !== INDEX_W'(expected.entry) ||
                            modify_corrected !== expected.corrected ||
                            modify_uncorrectable !== expected.uncorrectable))) begin
      $error(
          "cycle %0d: merge check %b entry %0d corrected %b uncorrectable %b, expected %b %0d %b %b",
          cycle, modify_check, modify_check_entry, modify_corrected, modify_uncorrectable,
          expected.valid, expected.entry, expected.corrected, expected.uncorrectable);
      errors++;
    end
  endfunction

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  // Inputs change on the falling edge. Each read is predicted from the
  // reference before the writes of its own cycle, which land later.
  expect_read_t   pending_read;
  expect_modify_t pending_modify;
  int unsigned    reads;
  int unsigned    merge_reads;
  int unsigned    forwarded;
  int unsigned    scrubs;
  int unsigned    unreported;
  bit             report_next;

  task automatic idle_inputs();
    write_valid = 1'b0;
    write_fresh = 1'b0;
    write_empty = 1'b0;
    write_entry = '0;
    write_data  = '0;
    fill_valid  = 1'b0;
    fill_entry  = '0;
    fill_beat   = 1'b0;
    fill_data   = '0;
    read_valid  = 1'b0;
    read_entry  = '0;
  endtask

  task automatic step(bit random_ops);
    @(negedge clk);
    cycle++;
    if (pending_read.valid) compare(pending_read);
    read_reported = report_next;
    report_next   = 1'b0;
    compare_modify(pending_modify);
    pending_read.valid = 1'b0;
    pending_modify = '{valid: 1'b0, entry: 0, corrected: 1'b0, uncorrectable: 1'b0};
    if (!random_ops) return;

    idle_inputs();
    if ($urandom_range(7) == 0) inject();

    // Same entries often, so that reads meet merges in flight
    write_valid = $urandom_range(2) == 0;
    write_fresh = $urandom_range(5) == 0;
    write_empty = !write_fresh && $urandom_range(5) == 0;
    write_entry = INDEX_W'($urandom_range(NUM_MSHRS - 1));
    write_data  = random_row($urandom_range(9) == 0);
    read_valid  = $urandom_range(1);
    read_entry  = INDEX_W'($urandom_range(NUM_MSHRS - 1));
    fill_valid  = $urandom_range(3) == 0;
    fill_entry  = INDEX_W'($urandom_range(NUM_MSHRS - 1));
    fill_beat   = $urandom_range(1);
    for (int word = 0; word < WORDS_PER_BEAT; word++) begin
      fill_data[word*WORD_W+:WORD_W] = random_word();
    end

    if (read_valid && !(write_valid && !write_fresh)) begin
      pending_read = snapshot(read_entry);
      reads++;
      if (cycle - row_written[read_entry] < SETTLE) forwarded++;

      // A single-bit error that the reader reports goes back corrected,
      // unless a fresh row takes the write stage
      report_next = $urandom_range(3) != 0;
      if (!report_next) begin
        foreach (row_flips[read_entry][word]) begin
          if (row_flips[read_entry][word] == 1) unreported++;
        end
      end
      if (!write_valid && report_next) begin
        bit scrubbed = 1'b0;
        for (int word = 0; word < WDATA_WORDS; word++) begin
          if (row_flips[read_entry][word] == 1) begin
            row_flips[read_entry][word] = 0;
            scrubbed = 1'b1;
          end
        end
        if (scrubbed) begin
          row_written[read_entry] = cycle;
          scrubs++;
        end
      end
    end
    if (write_valid && !write_fresh && !write_empty) begin
      pending_modify.valid = 1'b1;
      pending_modify.entry = write_entry;
      for (int word = 0; word < WDATA_WORDS; word++) begin
        if (row_flips[write_entry][word] == 1) pending_modify.corrected = 1'b1;
        if (row_flips[write_entry][word] >= 2) pending_modify.uncorrectable = 1'b1;
      end
      merge_reads++;
    end

    // A write into an empty row starts from zero, whatever the row holds
    if (write_valid) apply_write(write_entry, write_fresh || write_empty, write_data);
    if (fill_valid) begin
      fill_model[fill_entry][fill_beat] = fill_data;
      for (int word = 0; word < WORDS_PER_BEAT; word++) fill_flips[fill_entry][fill_beat][word] = 0;
    end
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================
  initial begin
    errors             = 0;
    cycle              = 0;
    reads              = 0;
    merge_reads        = 0;
    forwarded          = 0;
    scrubs             = 0;
    unreported         = 0;
    report_next        = 1'b0;
    read_reported      = 1'b0;
    pending_read.valid = 1'b0;
    pending_modify     = '{valid: 1'b0, entry: 0, corrected: 1'b0, uncorrectable: 1'b0};
    idle_inputs();
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Every row and beat written once before any read
    for (int entry = 0; entry < NUM_MSHRS; entry++) begin
      for (int beat = 0; beat < BEATS; beat++) begin
        idle_inputs();
        fill_valid = 1'b1;
        fill_entry = INDEX_W'(entry);
        fill_beat  = beat[0];
        for (int word = 0; word < WORDS_PER_BEAT; word++) begin
          fill_data[word*WORD_W+:WORD_W] = random_word();
        end
        fill_model[entry][beat] = fill_data;
        for (int word = 0; word < WORDS_PER_BEAT; word++) fill_flips[entry][beat][word] = 0;
        if (beat == 0) begin
          write_valid = 1'b1;
          write_fresh = 1'b1;
          write_entry = INDEX_W'(entry);
          write_data  = random_row(1'b0);
          apply_write(entry, 1'b1, write_data);
        end
        step(1'b0);
      end
    end
    idle_inputs();
    repeat (SETTLE) step(1'b0);

    // The last random inputs are taken at the next edge, then the bus idles
    repeat (CYCLES) step(1'b1);
    @(posedge clk);
    #1 idle_inputs();
    step(1'b0);
    step(1'b0);

    $display("%0d reads, %0d of them within %0d cycles of a write, %0d merge reads", reads,
             forwarded, SETTLE, merge_reads);
    $display("%0d rows corrected, %0d single-bit errors read and not reported", scrubs, unreported);
    if (reads < CYCLES / 8 || forwarded < CYCLES / 100 || merge_reads < CYCLES / 8 ||
        scrubs == 0 || unreported == 0) begin
      $error("too few reads, forwarded reads, merge reads, corrected or unreported rows");
      errors++;
    end
    if (errors != 0) $fatal(1, "MSHR buffer test failed with %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule

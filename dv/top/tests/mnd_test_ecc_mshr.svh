// ============================================================================
// mnd_test_ecc_mshr.svh : upsets in the MSHR line buffers
// ============================================================================

// The second R beat of a watched fill is held back by the memory, so the
// first beat waits in its fill bank and merged write bytes wait in the
// merged-write row while the test flips their bits. Rows are indexed by the
// MSHR, which is the low part of the fill's memory ID.

localparam int unsigned FILL_HOLD = 100;
localparam int unsigned ENABLE_CODEWORD = 0;

// ============================================================================
// Fill of one watched line at the memory ports
// ============================================================================

line_addr_t fill_line;
bit         fill_watching = 1'b0;
int         fill_id = -1;
longint     fill_beats[$];

always @(posedge clk) begin
  if (rst_n && fill_watching) begin
    for (int m = 0; m < NUM_MEM_PORTS; m++) begin
      if (m_arvalid[m] && m_arready[m] === 1'b1 && line_of(m_araddr[m]) == fill_line) begin
        fill_id = int'(m_arid[m]);
      end
      if (m_rvalid[m] === 1'b1 && m_rready[m] && fill_id >= 0 && int'(m_rid[m]) == fill_id) begin
        fill_beats.push_back(cycle);
      end
    end
  end
end

// A miss of the line from the given port and partition, whose second beat
// the memory holds back. Returns once the first beat sits in its fill bank,
// with the MSHR of the fill.
task automatic start_held_fill(line_addr_t line, int port, int partition, output mnd_axi_txn read,
                               output int mshr);
  longint start = cycle;
  mnd_mem_state memory = get_memory(model.memory_port_of(line));
  memory.beat_hold[line] = FILL_HOLD;
  fill_line = line;
  fill_id = -1;
  fill_beats.delete();
  fill_watching = 1'b1;
  read = make_line_read(addr_of(line), 4, partition);
  send(port, read);
  while (fill_beats.size() == 0 && cycle - start < 1000) @(posedge clk);
  require(fill_beats.size() != 0, $sformatf("mshr: no fill beat of line %09h", line));
  // The beat is written into its bank two cycles after the R handshake
  repeat (4) @(posedge clk);
  mshr = fill_id % NUM_MSHRS;
endtask

task automatic finish_fill();
  wait_all_idle();
  fill_watching = 1'b0;
  settle(60);
endtask

function automatic ram_row_t word_mask(int codeword, bit uncorrectable, int bit_index);
  return uncorrectable ? codeword_mask(codeword, DOUBLE_FIRST, DOUBLE_SECOND) :
      codeword_mask(codeword, bit_index);
endfunction

// Events of the MSHR buffer, logged with the partition that allocated the
// MSHR and the way it allocates
function automatic void expect_buffer_events(line_addr_t line, int owner, int way, mnd_err_e kind,
                                             int count);
  for (int i = 0; i < count; i++) begin
    model.log_event(kind, model.slice_of(line), owner, line, model.set_of(line), way, cycle);
  end
endfunction

// ============================================================================
// Fill data
// ============================================================================

// A flip in the waiting first beat of a fill. A read merged after the beat
// arrived takes the beat from the buffer, so it sees the flip. The fill write
// into the data array reads both beats and sees it too. A single-bit error is
// corrected at each of these read-outs. A double-bit error answers SLVERR on
// the merged read's transfers of that beat, and the fill write drops the fill,
// so the line stays uncached and the next read fetches it again. The
// allocating read gets its beats from memory and is always OKAY.
task automatic test_ecc_mshr_fill();
  ecc_setup();
  for (int round = 0; round < 8; round++) begin
    line_addr_t  line = fresh_line();
    bit          uncorrectable = round % 2;
    int          merged_beats = (round / 2) % 4;
    int          codeword = round % WORDS_PER_BEAT;
    int          owner = round % 3 == 0 ? ANY_WAY_PART : 2;
    string       where = $sformatf("mshr_fill round %0d (%s, merged read of beats %0b)", round,
                                   uncorrectable ? "double" : "single", merged_beats);
    mnd_axi_txn  first;
    mnd_axi_txn  merged;
    int          mshr;
    int          way;
    int          readouts = 0;
    int unsigned memory_reads;
    ram_row_t    original;

    start_held_fill(line, 0, owner, first, mshr);
    way = model.way_of(model.slice_of(line), line);
    original = mnd_inject_pkg::ram_peek(mshr_fill_ram(model.slice_of(line), 0), mshr);
    flip_ram(mshr_fill_ram(model.slice_of(line), 0), mshr, word_mask(codeword, uncorrectable,
                                                                     9 + round));
    require(mnd_inject_pkg::ram_peek(mshr_fill_ram(model.slice_of(line), 0), mshr) !== original,
            $sformatf("%s: fill bank row %0d did not change", where, mshr));

    // A merged read of beat 0, of beat 1 or of both
    if (merged_beats != 0) begin
      if (uncorrectable) model.expect_buffer_error(line, merged_beats[0] ? 2'b01 : 2'b00);
      merged = merged_beats == 3 ? make_line_read(addr_of(line), 5, 1) :
          make_txn(1'b0, addr_of(line) + addr_t'(merged_beats == 2 ? BEAT_BYTES : 0), 0, 5,
                   BURST_INCR, 5, 1);
      send(1, merged);
      if (merged_beats[0]) readouts++;
    end
    repeat (20) @(posedge clk);
    model.clear_buffer_error(line);
    expect_buffer_events(line, owner, way, uncorrectable ? ERR_DATA_UNCORR_CLEAN : ERR_DATA_CORR,
                         readouts + 1);
    if (uncorrectable) model.fill_dropped(line);
    finish_fill();

    foreach (first.rresp[n]) begin
      require(first.rresp[n] == RESP_OKAY, $sformatf("%s: allocating read beat %0d RRESP %0d",
                                                     where, n, first.rresp[n]));
    end
    require(model.expect_irq_uncorr == 1'b0, $sformatf("%s: ERR_UNCORR expected", where));

    // A dropped fill leaves the line uncached, a corrected one cached
    memory_reads = memory_reads_of(line);
    read_line_now(2, line, ANY_WAY_PART, RESP_OKAY, {where, " reread"});
    require(memory_reads_of(line) == memory_reads + (uncorrectable ? 1 : 0), $sformatf(
            "%s: %0d memory reads for the reread", where, memory_reads_of(line) - memory_reads));
    check_err_state({where, " reread"});
    clear_err_state();
  end
endtask

// ============================================================================
// Merged write bytes
// ============================================================================

// A partial store merges into a fill that waits for its second beat, and the
// merged-write row then takes a flip in the store's word or in the byte
// enables. A single-bit error is reported by the first read-out that uses the
// word, the delivery of a beat to a read merged after the store, which writes
// the row back corrected, so it is counted once. A double-bit error answers
// SLVERR on those transfers; at the fill write the line is not allocated,
// and the row goes to memory as read and poisons the line until a full-line
// write. A second partial store into the damaged word keeps it damaged and
// reports at its merge, and one that covers the word reports and rewrites it
// clean. A flip in the row before any write merged has no effect, in the
// store's word or another.
task automatic test_ecc_mshr_merge();
  ecc_setup();
  for (int round = 0; round < 8; round++) begin
    line_addr_t  line = fresh_line();
    int          slice = model.slice_of(line);
    bit          uncorrectable = round inside {1, 2, 4, 5, 6, 7};
    bit          enables = round inside {3, 4};
    bit          early = round inside {5, 6};
    bit          covering = round == 7;
    int          beat = round % BEATS;
    int          word = (round + 1) % WORDS_PER_BEAT;
    int          damaged_word = round == 5 ? (word + 1) % WORDS_PER_BEAT : word;
    int          codeword = enables ? ENABLE_CODEWORD : 1 + beat * WORDS_PER_BEAT + damaged_word;
    addr_t       address = addr_of(line) + addr_t'(beat * BEAT_BYTES + word * 8);
    int          owner = ANY_WAY_PART;
    string       where = $sformatf("mshr_merge round %0d (%s in %s%s)", round,
                                   uncorrectable ? "double" : "single",
                                   enables ? "the byte enables" :
                                   damaged_word == word ? "the store's word" : "another word",
                                   early ? ", before the store" :
                                   covering ? ", then a store over it" : "");
    mnd_axi_txn  first;
    mnd_axi_txn  merged;
    mnd_axi_txn  store;
    int          mshr;
    int          way;
    int          readouts;
    logic [BEATS-1:0] damaged;
    bit          poisoned;

    start_held_fill(line, 0, owner, first, mshr);
    way = model.way_of(slice, line);
    if (early) flip_ram(mshr_line_ram(slice), mshr, word_mask(codeword, 1'b1, 0));
    store = make_store(address, 3, 6, ANY_WAY_PART);
    send(2, store);
    wait_txn(store);
    // The row is written two cycles after the store's S5
    repeat (6) @(posedge clk);
    if (!early) flip_ram(mshr_line_ram(slice), mshr, word_mask(codeword, uncorrectable, 20 + round));
    damaged = enables ? 2'b11 : (2'b01 << beat);
    poisoned = uncorrectable && !early && !covering;

    if (round == 2 || covering) begin
      // A second store into the damaged word, part of it or all of it
      store = covering ? make_store(address, 3, 7, ANY_WAY_PART) :
          make_store(address + 4, 2, 7, ANY_WAY_PART);
      send(3, store);
      wait_txn(store);
      repeat (6) @(posedge clk);
      expect_buffer_events(line, owner, way, ERR_DATA_UNCORR_DIRTY, 1);
      readouts = 0;
    end else begin
      // A read merged after the store takes both beats from the buffer
      if (poisoned) model.expect_buffer_error(line, damaged);
      merged = make_line_read(addr_of(line), 5, 1);
      send(1, merged);
      repeat (12) @(posedge clk);
      readouts = early ? 0 : uncorrectable ? $countones(damaged) : 1;
      expect_buffer_events(line, owner, way, poisoned ? ERR_DATA_UNCORR_DIRTY : ERR_DATA_CORR,
                           readouts);
    end
    finish_fill();
    model.clear_buffer_error(line);
    if (poisoned) begin
      model.fill_dropped(line);
      model.buffer_row_poisoned(slice, owner, line, model.set_of(line), way, cycle);
    end

    read_line_now(3, line, ANY_WAY_PART, poisoned ? RESP_SLVERR : RESP_OKAY, {where, " reread"});
    if (poisoned) begin
      check_poison(where);
      write_line_now(0, line, ANY_WAY_PART);
      read_line_now(1, line, ANY_WAY_PART, RESP_OKAY, {where, " after a full-line write"});
    end
    check_err_state({where, " at the end"});
    clear_err_state();
  end
endtask

// ============================================================================
// Rows of no-allocate writes
// ============================================================================

// A dirty line is evicted and the memory holds back the B of its write-back,
// so a partial store of the no-allocate partition to the line waits until
// that B (section 4.3). Its row, bytes and byte enables, is written into its
// MSHR row and a few cycles later into the victim-buffer entry of that MSHR,
// where it waits. A single-bit flip in the MSHR row, made in the first cycle
// that the row held the store, was never reported, so the row is found as
// the MSHR row that changes with the store, and the flip goes into one of
// its words or its byte enables in the victim-buffer entry once that holds
// the row. A single-bit upset is corrected on the way
// to memory and reported as DATA_CORR. A double-bit upset sends the row to
// memory as read and poisons the line, so reads answer SLVERR until a
// full-line write. Either event is logged for the store's partition, with no
// defined way.
task automatic test_ecc_mshr_no_alloc();
  ecc_setup();
  for (int round = 0; round < 4; round++) begin
    line_addr_t   lines[$];
    line_addr_t   line;
    int           slice = round % NUM_SLICES;
    bit           uncorrectable = round >= 2;
    bit           enables = round == 3;
    int           beat = round % BEATS;
    int           word = (round + 2) % WORDS_PER_BEAT;
    int           codeword = enables ? ENABLE_CODEWORD : 1 + beat * WORDS_PER_BEAT + word;
    string        where = $sformatf("mshr_no_alloc round %0d (%s in %s)", round,
                                    uncorrectable ? "double" : "single",
                                    enables ? "the byte enables" : "the store's word");
    mnd_mem_state memory;
    mnd_axi_txn   store;
    ram_row_t     rows_before[NUM_MSHRS];
    ram_row_t     victim_before[NUM_MSHRS];
    int           row = -1;
    int           changed = 0;
    bit           copied = 1'b0;
    int unsigned  writes_before;
    fresh_set_lines(slice, 30 + round, 2, lines);
    line   = lines[0];
    memory = get_memory(model.memory_port_of(line));
    place_in_way0(line, 1'b1, where);
    extra_bound = 1000;
    update_bound();

    // Write-back of the line with its B held back
    memory.commit_delay[line] = 700;
    writes_before = memory.writes_seen.exists(line) ? memory.writes_seen[line] : 0;
    write_line_now(1, lines[1], ONE_WAY_PART);
    repeat (60) @(posedge clk);
    require(memory.writes_seen.exists(line) && memory.writes_seen[line] == writes_before + 1,
            $sformatf("%s: the write-back of line %09h is not at the memory", where, line));

    // The store's MSHR row, then the victim-buffer entry of that MSHR, which
    // takes the row a few cycles later and holds it until the B
    for (int entry = 0; entry < NUM_MSHRS; entry++) begin
      rows_before[entry]   = mnd_inject_pkg::ram_peek(mshr_line_ram(slice), entry);
      victim_before[entry] = mnd_inject_pkg::ram_peek(victim_ram(slice), entry);
    end
    store = make_store(addr_of(line) + addr_t'(beat * BEAT_BYTES + word * 8), 3, 6, NO_ALLOC_PART);
    send(2, store);
    for (int wait_cycles = 0; wait_cycles < 500 && row < 0; wait_cycles++) begin
      @(negedge clk);
      for (int entry = 0; entry < NUM_MSHRS; entry++) begin
        if (mnd_inject_pkg::ram_peek(mshr_line_ram(slice), entry) !== rows_before[entry]) begin
          row = entry;
          changed++;
        end
      end
    end
    require(changed == 1, $sformatf("%s: %0d MSHR rows of slice %0d changed with the store",
                                    where, changed, slice));
    if (row < 0) return;
    for (int wait_cycles = 0; wait_cycles < 50 && !copied; wait_cycles++) begin
      @(negedge clk);
      copied = mnd_inject_pkg::ram_peek(victim_ram(slice), row) !== victim_before[row];
    end
    require(copied, $sformatf("%s: victim-buffer entry %0d never took the row of MSHR %0d", where,
                              row, row));
    if (!copied) return;
    flip_ram(victim_ram(slice), row, word_mask(codeword, uncorrectable, 11 + round));
    if (uncorrectable) begin
      model.buffer_row_poisoned(slice, NO_ALLOC_PART, line, model.set_of(line), -1, cycle);
    end else begin
      model.log_event(ERR_DATA_CORR, slice, NO_ALLOC_PART, line, model.set_of(line), -1, cycle);
    end
    wait_txn(store);
    require(store.bresp == RESP_OKAY, $sformatf("%s: store BRESP %0d", where, store.bresp));
    require(memory.writes_seen[line] == writes_before + 1, $sformatf(
            "%s: the no-allocate write left before the write-back's B", where));

    // The row reaches memory after the B
    settle(800);
    require(memory.writes_seen[line] == writes_before + 2, $sformatf(
            "%s: %0d memory writes of line %09h, the write-back and the store expected", where,
            memory.writes_seen[line] - writes_before, line));
    check_err_state(where);
    read_line_now(3, line, ANY_WAY_PART, uncorrectable ? RESP_SLVERR : RESP_OKAY,
                  {where, " reread"});
    if (uncorrectable) begin
      write_line_now(0, line, ANY_WAY_PART);
      read_line_now(1, line, ANY_WAY_PART, RESP_OKAY, {where, " after a full-line write"});
    end
    check_err_state({where, " at the end"});
    extra_bound = 0;
    update_bound();
    clear_err_state();
  end
endtask

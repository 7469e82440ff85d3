// ============================================================================
// mnd_mshr_buffer.sv : MSHR line buffer and fill beat storage
// ============================================================================

module mnd_mshr_buffer
  import mnd_pkg::*;
#(
    parameter  int unsigned NUM_MSHRS = DEF_MSHRS,
    localparam int unsigned INDEX_W   = (NUM_MSHRS > 1) ? $clog2(NUM_MSHRS) : 1
) (
    input logic clk,
    input logic rst_n,

    // Write data from S5
    input logic                     write_valid,
    input logic                     write_fresh,
    input logic                     write_empty,
    input logic       [INDEX_W-1:0] write_entry,
    input mnd_wdata_t               write_data,

    // Memory read beats
    input logic               fill_valid,
    input logic [INDEX_W-1:0] fill_entry,
    input logic               fill_beat,
    input logic [ DATA_W-1:0] fill_data,

    // Shared read port, corrected data one cycle after the read
    input  logic                         read_valid,
    output logic                         read_ready,
    input  logic       [    INDEX_W-1:0] read_entry,
    output logic       [     LINE_W-1:0] read_fill,
    output logic       [ LINE_WORDS-1:0] read_fill_single,
    output logic       [ LINE_WORDS-1:0] read_fill_double,
    output mnd_wdata_t                   read_merge,
    output logic       [WDATA_WORDS-1:0] read_merge_single,
    output logic       [WDATA_WORDS-1:0] read_merge_double,

    // The reader reported a corrected word of the row read out this cycle
    input logic read_reported,

    // Errors found by the read of a merge
    output logic               modify_check,
    output logic [INDEX_W-1:0] modify_check_entry,
    output logic               modify_corrected,
    output logic               modify_uncorrectable
);

  localparam int unsigned ROW_W = $bits(mnd_wdata_t);
  localparam int unsigned CHECK_W = ECC_WORD_W - WORD_W;
  localparam int unsigned CODE_ROW_W = WDATA_WORDS * ECC_WORD_W;
  localparam int unsigned WORD_BYTES = WORD_W / 8;

  // Two flipped Hamming bits give an even codeword with a nonzero syndrome,
  // which the decoder always reads as a double error.
  localparam logic [CHECK_W-1:0] SPOIL_CHECK = CHECK_W'(3);

  if (mnd_secded_pkg::check_width(WORD_W) != CHECK_W) begin : g_code_mismatch
    $error("buffer word check width disagrees with the SECDED code");
  end

  // ==========================================================================
  // Merge of written bytes
  // ==========================================================================
  function automatic mnd_wdata_t merge_bytes(input mnd_wdata_t base, input mnd_wdata_t update);
    mnd_wdata_t result;
    for (int unsigned byte_index = 0; byte_index < LINE_BE_W; byte_index++) begin
      result.data[byte_index*8+:8] = update.be[byte_index] ? update.data[byte_index*8+:8] :
          base.data[byte_index*8+:8];
    end
    result.be = base.be | update.be;
    return result;
  endfunction

  // Row word k covers bits [64k +: 64] of the row. Word 0 holds the byte
  // enables, which only a whole-line write replaces.
  function automatic logic [WDATA_WORDS-1:0] covered_words(input logic [LINE_BE_W-1:0] be);
    logic [WDATA_WORDS-1:0] covered;
    covered[0] = &be;
    for (int unsigned word = 1; word < WDATA_WORDS; word++) begin
      covered[word] = &be[(word-1)*WORD_BYTES+:WORD_BYTES];
    end
    return covered;
  endfunction

  // ==========================================================================
  // Line buffer read port
  // ==========================================================================
  // A merge into an existing row reads the row in S5, merges in the next
  // cycle and writes the row in the cycle after. That read has the port, so
  // other readers wait a cycle.
  logic                  modify_read;
  logic                  buffer_ren;
  logic [   INDEX_W-1:0] buffer_raddr;
  logic [CODE_ROW_W-1:0] buffer_code_rdata;
  logic                  buffer_wen;
  logic [   INDEX_W-1:0] buffer_waddr;
  logic [CODE_ROW_W-1:0] buffer_code_wdata;

  assign modify_read  = write_valid & ~write_fresh;
  assign read_ready   = ~modify_read;
  assign buffer_ren   = modify_read | read_valid;
  assign buffer_raddr = modify_read ? write_entry : read_entry;

  mnd_ram_1r1w #(
      .DEPTH(NUM_MSHRS),
      .WIDTH(CODE_ROW_W)
  ) u_line_buffer (
      .clk  (clk),
      .ren  (buffer_ren),
      .raddr(buffer_raddr),
      .rdata(buffer_code_rdata),
      .wen  (buffer_wen),
      .waddr(buffer_waddr),
      .wdata(buffer_code_wdata)
  );

  // Check and correct
  logic [      ROW_W-1:0] ram_row;
  logic [WDATA_WORDS-1:0] ram_single;
  logic [WDATA_WORDS-1:0] ram_double;

  /* verilator lint_off PINCONNECTEMPTY */
  // Only the corrected row and the error flags are used.
  mnd_secded_row_dec #(
      .WORDS (WDATA_WORDS),
      .DATA_W(WORD_W)
  ) u_row_dec (
      .code_row    (buffer_code_rdata),
      .raw         (),
      .check       (),
      .corrected   (ram_row),
      .single_error(ram_single),
      .double_error(ram_double)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ==========================================================================
  // Merge and write stages
  // ==========================================================================
  // The merge stage works on corrected data and registers the row, and the
  // write stage encodes it, so decode and encode never share a cycle. A word
  // with a double error that the write does not cover keeps its data as read
  // and is written with spoiled check bits, so the error stays visible.
  logic                         modify_valid_q;
  logic                         modify_fresh_q;
  logic       [    INDEX_W-1:0] modify_entry_q;
  mnd_wdata_t                   modify_data_q;
  mnd_wdata_t                   buffer_row;
  logic       [WDATA_WORDS-1:0] buffer_single;
  logic       [WDATA_WORDS-1:0] buffer_double;
  mnd_wdata_t                   modify_base;
  mnd_wdata_t                   modify_row;
  logic       [WDATA_WORDS-1:0] modify_keep;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      modify_valid_q <= 1'b0;
    end else begin
      modify_valid_q <= write_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (write_valid) begin
      modify_fresh_q <= write_fresh | write_empty;
      modify_entry_q <= write_entry;
      modify_data_q  <= write_data;
    end
  end

  // A fresh row starts from zero so that unwritten bytes never carry unknowns.
  // So does the first write into a row with no written bytes. Its read still
  // takes the port, which keeps the entry's write flag off the read
  // arbitration, and an error in the empty row is dropped.
  assign modify_base = modify_fresh_q ? '0 : buffer_row;
  assign modify_keep = modify_fresh_q ? '0 : buffer_double & ~covered_words(modify_data_q.be);

  always_comb begin
    modify_row = merge_bytes(modify_base, modify_data_q);
    for (int unsigned word = 0; word < WDATA_WORDS; word++) begin
      if (modify_keep[word]) begin
        modify_row[word*WORD_W+:WORD_W] = modify_base[word*WORD_W+:WORD_W];
      end
    end
  end

  assign modify_check         = modify_valid_q & ~modify_fresh_q;
  assign modify_check_entry   = modify_entry_q;
  assign modify_corrected     = modify_check & (|buffer_single);
  assign modify_uncorrectable = modify_check & (|buffer_double);

  // Corrected rows written back
  // A row whose single-bit error a reader reports goes back through the
  // write stage corrected, so the upset is reported once. An error in words
  // the reader does not use stays until a reader reports it. The port was
  // the reader's in the read cycle, so only a fresh row can compete for the
  // write stage, and it goes first.
  logic               reader_valid_q;
  logic [INDEX_W-1:0] reader_entry_q;
  logic               scrub;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reader_valid_q <= 1'b0;
      reader_entry_q <= '0;
    end else begin
      reader_valid_q <= read_valid & read_ready;
      reader_entry_q <= read_entry;
    end
  end

  assign scrub = reader_valid_q & ~modify_valid_q & read_reported & (|buffer_single);

  // Write stage
  logic                         store_valid_q;
  logic       [    INDEX_W-1:0] store_entry_q;
  mnd_wdata_t                   store_row_q;
  logic       [WDATA_WORDS-1:0] store_keep_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      store_valid_q <= 1'b0;
    end else begin
      store_valid_q <= modify_valid_q | scrub;
    end
  end

  always_ff @(posedge clk) begin
    if (modify_valid_q) begin
      store_entry_q <= modify_entry_q;
      store_row_q   <= modify_row;
      store_keep_q  <= modify_keep;
    end else if (scrub) begin
      store_entry_q <= reader_entry_q;
      store_row_q   <= buffer_row;
      store_keep_q  <= buffer_double;
    end
  end

  for (genvar word = 0; word < WDATA_WORDS; word++) begin : g_row_encode
    logic [CHECK_W-1:0] check;

    mnd_secded_enc #(
        .DATA_W(WORD_W)
    ) u_enc (
        .data (store_row_q[word*WORD_W+:WORD_W]),
        .check(check)
    );

    assign buffer_code_wdata[word*ECC_WORD_W+:ECC_WORD_W] = {
      store_keep_q[word] ? check ^ SPOIL_CHECK : check, store_row_q[word*WORD_W+:WORD_W]
    };
  end

  assign buffer_wen   = store_valid_q;
  assign buffer_waddr = store_entry_q;

  // ==========================================================================
  // Forwarding of rows not yet in the RAM
  // ==========================================================================
  // A row read in the cycle its merge or its corrected copy is formed takes
  // the write stage's row one cycle later. A row read in the cycle it is written gets the old row
  // from the RAM, so the written row is kept for one cycle and replaces it.
  // Forwarded rows are already corrected, and kept words read as double
  // errors.
  logic                         ahead_q;
  logic                         forward_q;
  mnd_wdata_t                   forward_row_q;
  logic       [WDATA_WORDS-1:0] forward_keep_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ahead_q   <= 1'b0;
      forward_q <= 1'b0;
    end else begin
      ahead_q <= buffer_ren & ((modify_valid_q & (buffer_raddr == modify_entry_q)) |
                               (scrub & (buffer_raddr == reader_entry_q)));
      forward_q <= buffer_ren & store_valid_q & (buffer_raddr == store_entry_q);
    end
  end

  always_ff @(posedge clk) begin
    if (store_valid_q) begin
      forward_row_q  <= store_row_q;
      forward_keep_q <= store_keep_q;
    end
  end

  always_comb begin
    if (ahead_q) begin
      buffer_row    = store_row_q;
      buffer_single = '0;
      buffer_double = store_keep_q;
    end else if (forward_q) begin
      buffer_row    = forward_row_q;
      buffer_single = '0;
      buffer_double = forward_keep_q;
    end else begin
      buffer_row    = mnd_wdata_t'(ram_row);
      buffer_single = ram_single;
      buffer_double = ram_double;
    end
  end

  assign read_merge        = buffer_row;
  assign read_merge_single = buffer_single;
  assign read_merge_double = buffer_double;

  // ==========================================================================
  // Fill beat banks
  // ==========================================================================
  // A beat is never read in the cycle it is written, because readers wait for
  // its present bit, so the banks need no forwarding.
  logic [CHECK_W-1:0] fill_check[WORDS_PER_BEAT];
  logic [BANK_ROW_W-1:0] fill_code;

  for (genvar word = 0; word < WORDS_PER_BEAT; word++) begin : g_fill_encode
    mnd_secded_enc #(
        .DATA_W(WORD_W)
    ) u_enc (
        .data (fill_data[word*WORD_W+:WORD_W]),
        .check(fill_check[word])
    );

    assign fill_code[word*ECC_WORD_W+:ECC_WORD_W] = {
      fill_check[word], fill_data[word*WORD_W+:WORD_W]
    };
  end

  for (genvar beat = 0; beat < BEATS; beat++) begin : g_bank
    logic                  bank_wen;
    logic [BANK_ROW_W-1:0] bank_code_rdata;

    assign bank_wen = fill_valid & (fill_beat == beat[0]);

    mnd_ram_1r1w #(
        .DEPTH(NUM_MSHRS),
        .WIDTH(BANK_ROW_W)
    ) u_fill_bank (
        .clk  (clk),
        .ren  (read_valid & read_ready),
        .raddr(read_entry),
        .rdata(bank_code_rdata),
        .wen  (bank_wen),
        .waddr(fill_entry),
        .wdata(fill_code)
    );

    /* verilator lint_off PINCONNECTEMPTY */
    mnd_secded_row_dec #(
        .WORDS (WORDS_PER_BEAT),
        .DATA_W(WORD_W)
    ) u_fill_dec (
        .code_row    (bank_code_rdata),
        .raw         (),
        .check       (),
        .corrected   (read_fill[beat*DATA_W+:DATA_W]),
        .single_error(read_fill_single[beat*WORDS_PER_BEAT+:WORDS_PER_BEAT]),
        .double_error(read_fill_double[beat*WORDS_PER_BEAT+:WORDS_PER_BEAT])
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end

endmodule

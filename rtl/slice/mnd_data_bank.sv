// ============================================================================
// mnd_data_bank.sv : one data bank with per-word SECDED
// ============================================================================

module mnd_data_bank
  import mnd_pkg::*;
#(
    parameter  int unsigned ROWS    = 4096,
    localparam int unsigned ROW_W   = $clog2(ROWS),
    localparam int unsigned CHECK_W = ECC_WORD_W - WORD_W
) (
    input  logic                                   clk,
    input  logic                                   en,
    input  logic                                   we,
    input  logic [         ROW_W-1:0]              row,
    // Write words; a kept word is written with the given check bits
    input  logic [WORDS_PER_BEAT-1:0][ WORD_W-1:0] write_data,
    input  logic [WORDS_PER_BEAT-1:0][CHECK_W-1:0] write_check,
    input  logic [WORDS_PER_BEAT-1:0]              write_keep,
    // Read words, the cycle after a read
    output logic [WORDS_PER_BEAT-1:0][ WORD_W-1:0] read_raw,
    output logic [WORDS_PER_BEAT-1:0][CHECK_W-1:0] read_check,
    output logic [WORDS_PER_BEAT-1:0][ WORD_W-1:0] read_corrected,
    output logic [WORDS_PER_BEAT-1:0]              read_single,
    output logic [WORDS_PER_BEAT-1:0]              read_double
);

  if (mnd_secded_pkg::check_width(WORD_W) != CHECK_W) begin : g_code_mismatch
    $error("data word check width disagrees with the SECDED code");
  end

  logic [BANK_ROW_W-1:0] row_wdata;
  logic [BANK_ROW_W-1:0] row_rdata;

  // ==========================================================================
  // Encode
  // ==========================================================================
  for (genvar k = 0; k < WORDS_PER_BEAT; k++) begin : g_encode
    logic [CHECK_W-1:0] check;

    mnd_secded_enc #(
        .DATA_W(WORD_W)
    ) u_enc (
        .data (write_data[k]),
        .check(check)
    );

    assign row_wdata[k*ECC_WORD_W+:ECC_WORD_W] = {
      write_keep[k] ? write_check[k] : check, write_data[k]
    };
  end

  // ==========================================================================
  // Macro
  // ==========================================================================
  mnd_ram_1rw #(
      .DEPTH(ROWS),
      .WIDTH(BANK_ROW_W)
  ) u_ram (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (row),
      .wdata(row_wdata),
      .rdata(row_rdata)
  );

  // ==========================================================================
  // Check and correct
  // ==========================================================================
  mnd_secded_row_dec #(
      .WORDS (WORDS_PER_BEAT),
      .DATA_W(WORD_W)
  ) u_row_dec (
      .code_row    (row_rdata),
      .raw         (read_raw),
      .check       (read_check),
      .corrected   (read_corrected),
      .single_error(read_single),
      .double_error(read_double)
  );

endmodule

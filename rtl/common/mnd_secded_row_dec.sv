// ============================================================================
// mnd_secded_row_dec.sv : SECDED check and correct of a codeword row
// ============================================================================

module mnd_secded_row_dec #(
    parameter  int unsigned WORDS   = 4,
    parameter  int unsigned DATA_W  = 64,
    localparam int unsigned CHECK_W = mnd_secded_pkg::check_width(DATA_W),
    localparam int unsigned CODE_W  = DATA_W + CHECK_W
) (
    // Codeword k at [k * CODE_W +: CODE_W], check bits above the data
    input  logic [WORDS*CODE_W-1:0]              code_row,
    output logic [       WORDS-1:0][ DATA_W-1:0] raw,
    output logic [       WORDS-1:0][CHECK_W-1:0] check,
    output logic [       WORDS-1:0][ DATA_W-1:0] corrected,
    output logic [       WORDS-1:0]              single_error,
    output logic [       WORDS-1:0]              double_error
);

  for (genvar k = 0; k < WORDS; k++) begin : g_word
    assign {check[k], raw[k]} = code_row[k*CODE_W+:CODE_W];

    /* verilator lint_off PINCONNECTEMPTY */
    // The error flags carry all that the users need of the syndrome.
    mnd_secded_dec #(
        .DATA_W(DATA_W)
    ) u_dec (
        .data        (raw[k]),
        .check       (check[k]),
        .corrected   (corrected[k]),
        .single_error(single_error[k]),
        .double_error(double_error[k]),
        .syndrome    ()
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end

endmodule

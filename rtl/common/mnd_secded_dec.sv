// ============================================================================
// mnd_secded_dec.sv : extended Hamming SECDED check and correct
// ============================================================================

module mnd_secded_dec #(
    parameter  int unsigned DATA_W  = 64,
    localparam int unsigned CHECK_W = mnd_secded_pkg::check_width(DATA_W)
) (
    input  logic [ DATA_W-1:0] data,
    input  logic [CHECK_W-1:0] check,
    output logic [ DATA_W-1:0] corrected,
    output logic               single_error,
    output logic               double_error,
    output logic [CHECK_W-1:0] syndrome
);

  localparam int unsigned HAMMING_W = CHECK_W - 1;
  localparam int unsigned LAST_POSITION = mnd_secded_pkg::last_position(DATA_W);

  // Data bits covered by Hamming bit c
  function automatic logic [DATA_W-1:0] cover_mask(int unsigned check_index);
    logic [DATA_W-1:0] mask;
    for (int unsigned i = 0; i < DATA_W; i++) begin
      mask[i] = ((mnd_secded_pkg::data_position(i) >> check_index) & 1) != 0;
    end
    return mask;
  endfunction

  // ==========================================================================
  // Syndrome
  // ==========================================================================
  logic [HAMMING_W-1:0] position;
  logic                 parity_error;

  for (genvar c = 0; c < HAMMING_W; c++) begin : g_syndrome
    localparam logic [DATA_W-1:0] COVER = cover_mask(c);
    assign position[c] = check[c] ^ ^(data & COVER);
  end

  assign parity_error = ^{data, check};
  assign syndrome     = {parity_error, position};

  // ==========================================================================
  // Classification
  // ==========================================================================
  // A parity error that points past the last codeword position can only come
  // from three or more flips, so it is reported as uncorrectable.
  logic position_in_range;

  if ((2 ** HAMMING_W) - 1 > LAST_POSITION) begin : g_range_check
    assign position_in_range = (position <= HAMMING_W'(LAST_POSITION));
  end else begin : g_full_range
    assign position_in_range = 1'b1;
  end
  assign single_error = parity_error & position_in_range;
  assign double_error = parity_error ? ~position_in_range : (position != '0);

  // ==========================================================================
  // Correction
  // ==========================================================================
  for (genvar i = 0; i < DATA_W; i++) begin : g_correct
    localparam logic [HAMMING_W-1:0] BIT_POSITION = HAMMING_W'(mnd_secded_pkg::data_position(i));
    assign corrected[i] = data[i] ^ (parity_error & (position == BIT_POSITION));
  end

endmodule

// ============================================================================
// mnd_secded_enc.sv : extended Hamming SECDED check bit generator
// ============================================================================

module mnd_secded_enc #(
    parameter  int unsigned DATA_W  = 64,
    localparam int unsigned CHECK_W = mnd_secded_pkg::check_width(DATA_W)
) (
    input  logic [ DATA_W-1:0] data,
    output logic [CHECK_W-1:0] check
);

  localparam int unsigned HAMMING_W = CHECK_W - 1;

  // Data bits covered by Hamming bit c
  function automatic logic [DATA_W-1:0] cover_mask(int unsigned check_index);
    logic [DATA_W-1:0] mask;
    for (int unsigned i = 0; i < DATA_W; i++) begin
      mask[i] = ((mnd_secded_pkg::data_position(i) >> check_index) & 1) != 0;
    end
    return mask;
  endfunction

  // Hamming bits
  logic [HAMMING_W-1:0] hamming;

  for (genvar c = 0; c < HAMMING_W; c++) begin : g_hamming
    localparam logic [DATA_W-1:0] COVER = cover_mask(c);
    assign hamming[c] = ^(data & COVER);
  end

  // Overall parity makes the whole codeword even
  assign check = {^{data, hamming}, hamming};

endmodule

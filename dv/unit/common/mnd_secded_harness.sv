// ============================================================================
// mnd_secded_harness.sv : exhaustive single and double flips for one width
// ============================================================================

module mnd_secded_harness #(
    parameter int unsigned DATA_W   = 64,
    parameter int unsigned PATTERNS = 6,
    parameter int unsigned TRIPLES  = 500
) (
    input  logic        clk,
    output logic        done,
    output int unsigned errors
);

  localparam int unsigned CHECK_W = mnd_secded_pkg::check_width(DATA_W);
  localparam int unsigned CODE_W = DATA_W + CHECK_W;

  logic [ DATA_W-1:0] data;
  logic [CHECK_W-1:0] check;
  logic [ CODE_W-1:0] flips;
  logic [ DATA_W-1:0] received_data;
  logic [CHECK_W-1:0] received_check;
  logic [ DATA_W-1:0] corrected;
  logic               single_error;
  logic               double_error;
  logic [CHECK_W-1:0] syndrome;

  mnd_secded_enc #(
      .DATA_W(DATA_W)
  ) dut_enc (
      .data (data),
      .check(check)
  );

  assign {received_check, received_data} = {check, data} ^ flips;

  mnd_secded_dec #(
      .DATA_W(DATA_W)
  ) dut_dec (
      .data        (received_data),
      .check       (received_check),
      .corrected   (corrected),
      .single_error(single_error),
      .double_error(double_error),
      .syndrome    (syndrome)
  );

  // ==========================================================================
  // Reference code
  // ==========================================================================
  // Codeword positions 1..n with Hamming bit c at position 2**c and data bits
  // in the other positions in order. The top check bit is even parity over the
  // whole codeword.
  localparam int unsigned HAMMING_W = CHECK_W - 1;

  int unsigned data_place[DATA_W];
  int unsigned check_place[HAMMING_W];

  function automatic bit is_power_of_two(int unsigned value);
    return value != 0 && (value & (value - 1)) == 0;
  endfunction

  task automatic place_bits();
    int unsigned position;
    int unsigned power;
    position = 1;
    for (int unsigned i = 0; i < DATA_W; i++) begin
      while (is_power_of_two(position)) position++;
      data_place[i] = position;
      position++;
    end
    power = 1;
    for (int unsigned c = 0; c < HAMMING_W; c++) begin
      check_place[c] = power;
      power = power * 2;
    end
    if ((1 << HAMMING_W) < DATA_W + HAMMING_W + 1 || (1 << (HAMMING_W - 1)) >= DATA_W + HAMMING_W)
    begin
      errors++;
      $error("DATA_W %0d: %0d Hamming bits is not the smallest code", DATA_W, HAMMING_W);
    end
  endtask

  function automatic logic [CHECK_W-1:0] reference_check(logic [DATA_W-1:0] value);
    logic [CHECK_W-1:0] result;
    result = '0;
    for (int unsigned c = 0; c < HAMMING_W; c++) begin
      for (int unsigned i = 0; i < DATA_W; i++) begin
        if (((data_place[i] >> c) & 1) != 0) result[c] ^= value[i];
      end
    end
    result[HAMMING_W] = ^{value, result[HAMMING_W-1:0]};
    return result;
  endfunction

  // Position named by a flip of codeword bit k (data bits first)
  function automatic int unsigned flip_position(int unsigned k);
    if (k < DATA_W) return data_place[k];
    if (k - DATA_W < HAMMING_W) return check_place[k-DATA_W];
    return 0;
  endfunction

  // ==========================================================================
  // Vectors
  // ==========================================================================
  int unsigned singles;
  int unsigned doubles;
  int unsigned triples_caught;

  task automatic apply(logic [DATA_W-1:0] value, logic [CODE_W-1:0] flip_mask);
    @(negedge clk);
    data  = value;
    flips = flip_mask;
    #1;
  endtask

  task automatic fail(string what);
    errors++;
    $error("DATA_W %0d data %h flips %h: %s (corrected %h single %b double %b syndrome %h)",
           DATA_W, data, flips, what, corrected, single_error, double_error, syndrome);
  endtask

  initial begin
    logic [DATA_W-1:0] value;
    logic [CODE_W-1:0] mask;

    errors         = 0;
    done           = 1'b0;
    singles        = 0;
    doubles        = 0;
    triples_caught = 0;
    data           = '0;
    flips          = '0;
    place_bits();

    // Instances start from one seed, so each mixes in its own parameters.
    process::self().srandom($urandom ^ DATA_W);

    for (int unsigned pattern = 0; pattern < PATTERNS; pattern++) begin
      case (pattern)
        0: value = '0;
        1: value = '1;
        2: value = DATA_W'({(DATA_W + 1) / 2{2'b01}});
        default: begin
          for (int unsigned i = 0; i < DATA_W; i++) value[i] = 1'($urandom);
        end
      endcase

      // Clean word
      apply(value, '0);
      if (check !== reference_check(value))
        fail($sformatf("check, expected %h", reference_check(value)));
      if (corrected !== value || single_error !== 1'b0 || double_error !== 1'b0 || syndrome !== '0)
        fail("clean word flagged");

      // Every single flip
      for (int unsigned k = 0; k < CODE_W; k++) begin
        mask = '0;
        mask[k] = 1'b1;
        apply(value, mask);
        singles++;
        if (corrected !== value) fail("single flip not corrected");
        if (single_error !== 1'b1 || double_error !== 1'b0) fail("single flip misclassified");
        if (syndrome !== {1'b1, HAMMING_W'(flip_position(k))}) fail("single flip syndrome");
      end

      // Every double flip
      for (int unsigned k = 0; k < CODE_W; k++) begin
        for (int unsigned m = k + 1; m < CODE_W; m++) begin
          mask = '0;
          mask[k] = 1'b1;
          mask[m] = 1'b1;
          apply(value, mask);
          doubles++;
          if (single_error !== 1'b0 || double_error !== 1'b1) fail("double flip misclassified");
        end
      end

      // Random triple flips: one that names a position past the codeword must
      // be flagged, any other is indistinguishable from a single flip.
      for (int unsigned trial = 0; trial < TRIPLES; trial++) begin
        int unsigned first;
        int unsigned second;
        int unsigned third;
        int unsigned named;
        first  = $urandom_range(0, CODE_W - 1);
        second = (first + $urandom_range(1, CODE_W - 1)) % CODE_W;
        do third = $urandom_range(0, CODE_W - 1); while (third == first || third == second);
        mask = '0;
        mask[first] = 1'b1;
        mask[second] = 1'b1;
        mask[third] = 1'b1;
        named = flip_position(first) ^ flip_position(second) ^ flip_position(third);
        apply(value, mask);
        if (named > DATA_W + HAMMING_W) begin
          triples_caught++;
          if (single_error !== 1'b0 || double_error !== 1'b1) fail("triple flip past the codeword");
        end else if (single_error !== 1'b1 || double_error !== 1'b0) begin
          fail("triple flip inside the codeword");
        end
      end
    end

    $display(
        "secded DATA_W %0d (%0d check bits): %0d single, %0d double, %0d flagged triple flips, errors %0d",
        DATA_W, CHECK_W, singles, doubles, triples_caught, errors);
    done = 1'b1;
  end

endmodule

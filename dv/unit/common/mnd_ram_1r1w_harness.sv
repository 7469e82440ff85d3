// ============================================================================
// mnd_ram_1r1w_harness.sv : random two-port traffic against a model
// ============================================================================

module mnd_ram_1r1w_harness #(
    parameter int unsigned DEPTH        = 32,
    parameter int unsigned WIDTH        = 64,
    parameter int unsigned EXPECT_TILES = 0,
    parameter int unsigned CYCLES       = 20000
) (
    input  logic        clk,
    output logic        done,
    output int unsigned errors
);

  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned HOT_ADDRESSES = 24;

  logic              ren;
  logic [ADDR_W-1:0] raddr;
  logic [ WIDTH-1:0] rdata;
  logic              wen;
  logic [ADDR_W-1:0] waddr;
  logic [ WIDTH-1:0] wdata;

  mnd_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .clk  (clk),
      .ren  (ren),
      .raddr(raddr),
      .rdata(rdata),
      .wen  (wen),
      .waddr(waddr),
      .wdata(wdata)
  );

  // ==========================================================================
  // Organization
  // ==========================================================================
  // Arrays of 4,096 bits or less are flops, larger ones macro tiles.
  if (EXPECT_TILES == 0) begin : g_expect_flop
    initial $display("ram_1r1w %0dx%0d: flops", DEPTH, WIDTH);
  end else begin : g_expect_macro
    initial begin
      int unsigned tiles;
      tiles = dut.g_macro.ROWS * dut.g_macro.COLUMNS;
      $display("ram_1r1w %0dx%0d: %0d x %0d tiles of %0dx%0d", DEPTH, WIDTH, dut.g_macro.ROWS,
               dut.g_macro.COLUMNS, dut.g_macro.TILE_DEPTH, dut.g_macro.TILE_WIDTH);
      if (tiles != EXPECT_TILES) begin
        errors++;
        $error("ram_1r1w %0dx%0d: %0d tiles, expected %0d", DEPTH, WIDTH, tiles, EXPECT_TILES);
      end
    end
  end

  // ==========================================================================
  // Reference
  // ==========================================================================
  logic        [WIDTH-1:0] model          [int];
  logic        [WIDTH-1:0] expected;
  bit                      expected_known;
  int unsigned             hot            [HOT_ADDRESSES];
  int unsigned             checked_reads;
  int unsigned             checked_holds;
  int unsigned             old_data_reads;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int unsigned i = 0; i < WIDTH; i++) word[i] = 1'($urandom);
    return word;
  endfunction

  // Hot addresses cover both ends and random rows so that reads hit writes.
  function automatic int unsigned pick_address();
    if ($urandom_range(0, 99) < 75) return hot[$urandom_range(0, HOT_ADDRESSES-1)];
    return $urandom_range(0, DEPTH - 1);
  endfunction

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  // A quarter of the cycles that read and write use one address for both.
  initial begin
    bit was_read;

    errors         = 0;
    done           = 1'b0;
    checked_reads  = 0;
    checked_holds  = 0;
    old_data_reads = 0;
    expected_known = 1'b0;
    expected       = '0;
    was_read       = 1'b0;
    ren            = 1'b0;
    wen            = 1'b0;
    raddr          = '0;
    waddr          = '0;
    wdata          = '0;

    // Instances start from one seed, so each mixes in its own parameters.
    process::self().srandom($urandom ^ (DEPTH << 12) ^ WIDTH);

    hot[0] = 0;
    hot[1] = DEPTH - 1;
    for (int unsigned i = 2; i < HOT_ADDRESSES; i++) hot[i] = $urandom_range(0, DEPTH - 1);

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // Read data of the last read, held until the next one
      if (expected_known) begin
        if (rdata !== expected) begin
          errors++;
          $error("ram_1r1w %0dx%0d: rdata %h, expected %h", DEPTH, WIDTH, rdata, expected);
        end
        if (was_read) checked_reads++;
        else checked_holds++;
      end

      ren   = ($urandom_range(0, 99) < 60);
      wen   = ($urandom_range(0, 99) < 60);
      raddr = ADDR_W'(pick_address());
      waddr = ($urandom_range(0, 3) == 0) ? raddr : ADDR_W'(pick_address());
      wdata = random_word();

      // Model update at the edge: the read sees the row before this write
      @(posedge clk);
      was_read = ren;
      if (ren) begin
        expected_known = model.exists(int'(raddr));
        if (expected_known) expected = model[int'(raddr)];
        if (expected_known && wen && waddr == raddr && wdata != expected) old_data_reads++;
      end
      if (wen) model[int'(waddr)] = wdata;
    end

    if (checked_reads < CYCLES / 10 || checked_holds < CYCLES / 20 ||
        old_data_reads < CYCLES / 100) begin
      errors++;
      $error("ram_1r1w %0dx%0d: weak stimulus, %0d reads, %0d holds, %0d same-address", DEPTH,
             WIDTH, checked_reads, checked_holds, old_data_reads);
    end
    $display(
        "ram_1r1w %0dx%0d: %0d reads, %0d holds and %0d same-address reads checked, errors %0d",
        DEPTH, WIDTH, checked_reads, checked_holds, old_data_reads, errors);
    done = 1'b1;
  end

endmodule

// ============================================================================
// tb_line_model.sv : line model checks on made-up records
// ============================================================================

module tb_line_model;
  import mnd_pkg::*;
  import mnd_tb_pkg::*;
  import mnd_ref_model_pkg::*;

  localparam int SLICES = 2;
  localparam int SETS = 64;
  localparam int STASHER = 1;
  localparam int OTHER = 2;

  mnd_line_model lines;
  longint        now = 100;
  int unsigned   failures = 0;

  // Line of the given set with the given tag
  function automatic line_addr_t line_at(int set, int tag);
    return line_addr_t'(tag * SETS + set);
  endfunction

  function automatic mnd_ser_t record(mnd_op_e op, mnd_ser_outcome_e outcome, line_addr_t line,
                                      int part, int way);
    mnd_ser_t rec = '0;
    rec.op      = op;
    rec.outcome = outcome;
    rec.line    = line;
    rec.write   = op == OP_WRITE;
    rec.full    = op == OP_WRITE;
    rec.part    = PART_W'(part);
    rec.way     = WAY_W'(way);
    return rec;
  endfunction

  // One serialized request, with the fill completion of an allocation
  function automatic void request(mnd_op_e op, mnd_ser_outcome_e outcome, line_addr_t line,
                                  int part, int way, int readers = -1);
    mnd_ser_t          rec = record(op, outcome, line, part, way);
    logic [USER_W-1:0] user = USER_W'(part);
    if (readers >= 0) begin
      user = USER_W'({2'(readers), 1'b1, 3'(part)});
      rec.stash = 1'b1;
    end
    now += 10;
    lines.request(0, rec, user, now - 5, now, $sformatf("%s of line %09h", op.name(), line));
    if (outcome == SER_MISS_ALLOC) begin
      now += 10;
      lines.injected(0, record(OP_FIXUP, SER_OTHER, line, part, way), now);
    end
  endfunction

  function automatic void sweep(int set, int unsigned parts);
    mnd_ser_t rec = record(OP_SWEEP, SER_OTHER, line_addr_t'(set), 0, 0);
    rec.sweep_parts = NUM_PARTS'(parts);
    now += 10;
    lines.injected(0, rec, now);
  endfunction

  function automatic void expect_violations(int expected, string what);
    static int unsigned seen = 0;
    int unsigned found = lines.violations - seen;
    seen = lines.violations;
    if (found != expected) begin
      failures++;
      $display("FAIL %s: %0d violations, expected %0d", what, found, expected);
    end else begin
      $display("ok   %s: %0d violations", what, found);
    end
  endfunction

  initial begin
    // Expected violations go through tb_error, which must not stop the run
    error_print_limit = 0;
    lines = new(SLICES, SETS, 16);

    // Stasher on ways 0 to 7 with STASH_EN, PROT_CAP 2 and MAX_AGE 2, the
    // other partition on ways 8 to 15, partitioning on
    lines.write_way_mask(STASHER, 16'h00FF);
    lines.write_policy(STASHER, 32'h0000_1227);
    lines.write_way_mask(OTHER, 16'hFF00);
    lines.write_policy(OTHER, 32'h0000_2003);
    lines.write_commit(32'h6);
    lines.epoch_boundary(32'h6, 10);
    lines.write_part_en(1'b1, 20);
    sweep(0, 32'h6);

    // Ownership
    request(OP_READ, SER_MISS_ALLOC, line_at(1, 1), OTHER, 8);
    request(OP_READ, SER_MISS_ALLOC, line_at(1, 2), OTHER, 8);
    expect_violations(0, "a partition evicts its own line");
    request(OP_READ, SER_MISS_ALLOC, line_at(2, 1), OTHER, 9);
    request(OP_READ, SER_MISS_ALLOC, line_at(2, 2), STASHER, 9);
    expect_violations(2, "a partition evicts another's line, outside its way mask");
    request(OP_READ, SER_MISS_ALLOC, line_at(3, 1), OTHER, 3);
    expect_violations(1, "allocation outside the way mask");

    // Protection, reader count and cap
    request(OP_WRITE, SER_MISS_ALLOC, line_at(4, 1), STASHER, 0, 1);
    request(OP_READ, SER_MISS_ALLOC, line_at(4, 2), STASHER, 0);
    expect_violations(1, "eviction of a protected stash");
    request(OP_WRITE, SER_MISS_ALLOC, line_at(5, 1), STASHER, 0, 1);
    request(OP_READ, SER_HIT, line_at(5, 1), STASHER, 0);
    request(OP_READ, SER_MISS_ALLOC, line_at(5, 2), STASHER, 0);
    expect_violations(1, "owner read takes no reader");
    request(OP_WRITE, SER_MISS_ALLOC, line_at(6, 1), STASHER, 0, 1);
    request(OP_READ, SER_HIT, line_at(6, 1), OTHER, 0);
    request(OP_READ, SER_MISS_ALLOC, line_at(6, 2), STASHER, 0);
    expect_violations(0, "eviction after the last reader");
    request(OP_WRITE, SER_MISS_ALLOC, line_at(7, 1), STASHER, 0, 1);
    request(OP_WRITE, SER_MISS_ALLOC, line_at(7, 2), STASHER, 1, 1);
    request(OP_WRITE, SER_MISS_ALLOC, line_at(7, 3), STASHER, 2, 1);
    request(OP_READ, SER_MISS_ALLOC, line_at(7, 4), STASHER, 2);
    expect_violations(0, "third stash over cap 2 is unprotected");
    if (lines.overflow_low[STASHER] != 1 || lines.overflow_high[STASHER] != 1) begin
      failures++;
      $display("FAIL overflow expected %0d..%0d, should be 1", lines.overflow_low[STASHER],
               lines.overflow_high[STASHER]);
    end
    request(OP_READ, SER_MISS_ALLOC, line_at(7, 5), STASHER, 1);
    expect_violations(1, "second stash under cap 2 is protected");

    // Residency
    request(OP_READ, SER_MISS_ALLOC, line_at(8, 1), OTHER, 10);
    request(OP_READ, SER_MISS_ALLOC, line_at(8, 1), OTHER, 11);
    expect_violations(1, "resident line misses without an eviction");
    request(OP_READ, SER_MISS_ALLOC, line_at(9, 1), OTHER, 10);
    now += 10;
    lines.injected(0, record(OP_MAINT, SER_OTHER, line_at(9, 0), OTHER, 0), now);
    request(OP_READ, SER_MISS_ALLOC, line_at(9, 1), OTHER, 11);
    request(OP_WRITE, SER_MISS_ALLOC, line_at(9, 2), STASHER, 10, 1);
    expect_violations(1, "maintenance of the set is no eviction, the stasher's way mask still holds");

    // Aging: MAX_AGE 2, ages move at the sweep visits of the line's set
    request(OP_WRITE, SER_MISS_ALLOC, line_at(10, 1), STASHER, 0, 3);
    lines.epoch_boundary(32'h2, now);
    sweep(0, 32'h2);
    sweep(10, 32'h2);
    request(OP_READ, SER_MISS_ALLOC, line_at(10, 2), STASHER, 0);
    expect_violations(1, "protected after one of two boundaries");
    request(OP_WRITE, SER_MISS_ALLOC, line_at(11, 1), STASHER, 0, 3);
    lines.epoch_boundary(32'h2, now);
    lines.epoch_boundary(32'h2, now + 1);
    sweep(0, 32'h2);
    sweep(11, 32'h2);
    request(OP_READ, SER_MISS_ALLOC, line_at(11, 2), STASHER, 0);
    expect_violations(1, "protected after one of two sweep passes");
    sweep(0, 32'h2);
    sweep(11, 32'h2);
    request(OP_READ, SER_MISS_ALLOC, line_at(11, 3), STASHER, 0);
    expect_violations(0, "unprotected after two sweep passes");
    sweep(0, 32'h2);
    expect_violations(1, "sweep pass without a boundary");

    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d checks", failures);
    $finish;
  end
endmodule

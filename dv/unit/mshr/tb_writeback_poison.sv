// ============================================================================
// tb_writeback_poison.sv : poison table adds, clears and lookups
// ============================================================================

module tb_writeback_poison;
  import mnd_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================
  localparam int unsigned NUM_MSHRS = 4;
  localparam int unsigned TABLE_ENTRIES = 4;
  localparam int unsigned RANDOM_ROUNDS = 200;
  localparam int unsigned WATCHDOG_CYCLES = 100000;

  logic                                             clk;
  logic                                             rst_n;
  int unsigned                                      errors;
  int unsigned                                      checks;

  // ==========================================================================
  // Poison table
  // ==========================================================================
  logic                                             add_valid;
  logic        [  LINE_ADDR_W-1:0]                  offer_line;
  logic                                             add_entered;
  logic                                             add_full;
  logic                                             clear_valid;
  logic        [  LINE_ADDR_W-1:0]                  clear_line;
  logic        [  LINE_ADDR_W-1:0]                  s4_line;
  logic                                             s4_poisoned;
  logic        [  LINE_ADDR_W-1:0]                  fill_line;
  logic                                             check_hit;
  logic                                             poison_full;
  logic        [TABLE_ENTRIES-1:0]                  entry_valid;
  logic        [TABLE_ENTRIES-1:0][LINE_ADDR_W-1:0] entry_line;

  mnd_poison_table #(
      .ENTRIES(TABLE_ENTRIES)
  ) u_table (
      .clk        (clk),
      .rst_n      (rst_n),
      .add_valid  (add_valid),
      .add_line   (offer_line),
      .add_entered(add_entered),
      .add_full   (add_full),
      .clear_valid(clear_valid),
      .clear_line (clear_line),
      .lookup_line(s4_line),
      .lookup_hit (s4_poisoned),
      .check_line (fill_line),
      .check_hit  (check_hit),
      .full       (poison_full),
      .entry_valid(entry_valid),
      .entry_line (entry_line)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: poison test still running after %0d cycles", WATCHDOG_CYCLES);
  end

  // ==========================================================================
  // Table model
  // ==========================================================================
  // The table holds up to four lines. A line offered while it is full is not
  // recorded, and a reset empties it.
  logic [LINE_ADDR_W-1:0] table_lines[$];

  function automatic bit in_table(input logic [LINE_ADDR_W-1:0] line);
    foreach (table_lines[i]) if (table_lines[i] == line) return 1'b1;
    return 1'b0;
  endfunction

  function automatic logic [LINE_ADDR_W-1:0] random_line();
    return {$urandom, $urandom};
  endfunction

  function automatic logic [LINE_ADDR_W-1:0] fresh_line();
    logic [LINE_ADDR_W-1:0] line;
    do line = random_line(); while (in_table(line));
    return line;
  endfunction

  // ==========================================================================
  // Stimulus and checks
  // ==========================================================================
  // Inputs change after the clock edge and outputs are sampled just before
  // the next one.
  // The offer's outcome is checked in its cycle: a new line takes a free
  // entry or is reported as dropped, a listed line does neither.
  task automatic add_line(input logic [LINE_ADDR_W-1:0] line);
    bit expect_entered;
    bit expect_full;
    expect_entered = rst_n && !in_table(line) && table_lines.size() < TABLE_ENTRIES;
    expect_full    = rst_n && !in_table(line) && table_lines.size() == TABLE_ENTRIES;
    add_valid = 1'b1;
    offer_line = line;
    #1;
    if (rst_n && (add_entered !== expect_entered || add_full !== expect_full)) begin
      $error("add %h: entered %b full %b, expected %b %b", line, add_entered, add_full,
             expect_entered, expect_full);
      errors++;
    end
    @(posedge clk);
    #1;
    add_valid  = 1'b0;
    offer_line = '0;
    if (expect_entered) table_lines.push_back(line);
  endtask

  // A clear removes the line; a lookup of it in the clear's own cycle
  // already misses
  task automatic clear_entry(input logic [LINE_ADDR_W-1:0] line);
    clear_valid = 1'b1;
    clear_line  = line;
    s4_line     = line;
    #1;
    checks++;
    if (s4_poisoned !== 1'b0) begin
      $error("lookup of %h in the cycle of its clear: poisoned %b", line, s4_poisoned);
      errors++;
    end
    @(posedge clk);
    #1;
    clear_valid = 1'b0;
    clear_line  = '0;
    foreach (table_lines[i]) begin
      if (table_lines[i] == line) begin
        table_lines.delete(i);
        break;
      end
    end
  endtask

  task automatic check_line(input logic [LINE_ADDR_W-1:0] line, input string step);
    s4_line   = line;
    fill_line = line;
    #1;
    checks++;
    if (s4_poisoned !== in_table(line) || check_hit !== in_table(line)) begin
      $error("%s: line %h poisoned %b check %b, expected %b", step, line, s4_poisoned, check_hit,
             in_table(line));
      errors++;
    end
  endtask

  // Readback: each listed line is valid in exactly one entry, others read zero
  task automatic check_entries(input string step);
    int unsigned listed;
    listed = 0;
    for (int entry = 0; entry < TABLE_ENTRIES; entry++) begin
      if (entry_valid[entry]) begin
        listed++;
        if (!in_table(entry_line[entry])) begin
          $error("%s: entry %0d holds %h, not in the table", step, entry, entry_line[entry]);
          errors++;
        end
      end else if (entry_line[entry] !== '0) begin
        $error("%s: free entry %0d reads %h", step, entry, entry_line[entry]);
        errors++;
      end
    end
    if (listed != table_lines.size()) begin
      $error("%s: %0d valid entries, expected %0d", step, listed, table_lines.size());
      errors++;
    end
  endtask

  task automatic check_full(input string step);
    if (poison_full !== (table_lines.size() == TABLE_ENTRIES)) begin
      $error("%s: poison_full %b with %0d lines in the table", step, poison_full,
             table_lines.size());
      errors++;
    end
  endtask

  // Every recorded line, every line one bit away from one, and random lines
  task automatic check_table(input string step);
    check_full(step);
    check_entries(step);
    foreach (table_lines[i]) begin
      check_line(table_lines[i], step);
      for (int bit_index = 0; bit_index < LINE_ADDR_W; bit_index++) begin
        check_line(table_lines[i] ^ (LINE_ADDR_W'(1) << bit_index), step);
      end
    end
    repeat (16) check_line(random_line(), step);
  endtask

  task automatic apply_reset(input int length);
    rst_n = 1'b0;
    repeat (length) @(posedge clk);
    #1;
    rst_n = 1'b1;
    table_lines.delete();
  endtask

  initial begin
    errors      = 0;
    checks      = 0;
    s4_line     = '0;
    fill_line   = '0;
    add_valid   = 1'b0;
    offer_line  = '0;
    clear_valid = 1'b0;
    clear_line  = '0;

    // Empty after reset
    apply_reset(4);
    check_table("after reset");

    // Fill one entry at a time
    for (int i = 0; i < TABLE_ENTRIES; i++) begin
      add_line(fresh_line());
      check_table($sformatf("%0d lines", i + 1));
    end

    // Full table records nothing more
    for (int i = 0; i < 3; i++) begin
      logic [LINE_ADDR_W-1:0] extra;
      extra = fresh_line();
      add_line(extra);
      check_line(extra, "line offered to a full table");
      check_table("full table");
    end

    // Reset empties it, and an add during reset is dropped
    apply_reset(1);
    check_table("second reset");
    add_line(fresh_line());
    rst_n = 1'b0;
    add_line(fresh_line());
    #1;
    rst_n = 1'b1;
    table_lines.delete();
    check_table("add during reset");

    // A listed line offered again takes no second entry
    apply_reset(1);
    begin
      logic [LINE_ADDR_W-1:0] line;
      line = fresh_line();
      add_line(line);
      add_line(line);
      check_table("line offered twice");
    end

    // Clears free their entry for a new line, and a clear of an unlisted
    // line changes nothing
    apply_reset(1);
    for (int i = 0; i < TABLE_ENTRIES; i++) add_line(fresh_line());
    clear_entry(table_lines[1]);
    check_table("one entry cleared");
    clear_entry(fresh_line());
    check_table("unlisted line cleared");
    add_line(fresh_line());
    check_table("cleared entry reused");

    // An offer and a clear of the same line in one cycle: the clear wins
    apply_reset(1);
    begin
      logic [LINE_ADDR_W-1:0] line;
      line        = fresh_line();
      add_valid   = 1'b1;
      offer_line  = line;
      clear_valid = 1'b1;
      clear_line  = line;
      #1;
      if (add_entered !== 1'b0 || add_full !== 1'b0) begin
        $error("offer beside its own clear: entered %b full %b", add_entered, add_full);
        errors++;
      end
      @(posedge clk);
      #1;
      add_valid   = 1'b0;
      clear_valid = 1'b0;
      check_table("offer beside its clear");
    end

    // Neighbouring addresses and random rounds
    for (int round = 0; round < RANDOM_ROUNDS; round++) begin
      logic [LINE_ADDR_W-1:0] base;
      apply_reset($urandom_range(1, 3));
      base = random_line();
      for (int i = 0; i < $urandom_range(1, TABLE_ENTRIES + 1); i++) begin
        logic [LINE_ADDR_W-1:0] line;
        line = base ^ LINE_ADDR_W'($urandom_range(0, 15));
        if ($urandom_range(3) == 0 && table_lines.size() != 0) begin
          clear_entry(table_lines[$urandom_range(table_lines.size()-1)]);
        end else begin
          add_line(line);
        end
        check_line(base ^ LINE_ADDR_W'($urandom_range(0, 15)), "random round");
      end
      check_table("random round");
    end

    $display("poison table: %0d lookups checked", checks);
    if (errors != 0) $fatal(1, "poison table test failed with %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule

// ============================================================================
// tb_writeback_poison.sv : write-back unit poison table lookups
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

  logic        clk;
  logic        rst_n;
  int unsigned errors;
  int unsigned checks;

  // ==========================================================================
  // Write-back unit
  // ==========================================================================
  // The memory side and the data array stay idle, so only the poison table
  // moves.
  mnd_mem_if mem ();
  mnd_darray_if darray ();

  logic         [LINE_ADDR_W-1:0] s4_line;
  logic                           s4_poisoned;
  logic                           poison_add_valid;
  logic         [LINE_ADDR_W-1:0] poison_add_line;
  logic                           poison_full;
  logic                           xfer_ready;
  logic         [  NUM_MSHRS-1:0] write_busy;
  logic                           mem_r_valid;
  mnd_mem_r_t                     mem_r;
  mnd_err_evt_t                   err;

  mnd_writeback #(
      .NUM_MSHRS  (NUM_MSHRS),
      .SLICE_INDEX(0)
  ) u_writeback (
      .clk             (clk),
      .rst_n           (rst_n),
      .mem             (mem.master),
      .darray          (darray.mon),
      .s4_line         (s4_line),
      .s4_poisoned     (s4_poisoned),
      .poison_add_valid(poison_add_valid),
      .poison_add_line (poison_add_line),
      .poison_full     (poison_full),
      .fill_req_valid  (1'b0),
      .fill_req_entry  ('0),
      .fill_req_line   ('0),
      .victim_req_valid(1'b0),
      .victim_req_entry('0),
      .victim_req_line ('0),
      .victim_req_set  ('0),
      .victim_req_way  ('0),
      .victim_req_part ('0),
      .xfer_valid      (1'b0),
      .xfer_ready      (xfer_ready),
      .xfer_entry      ('0),
      .xfer_line       ('0),
      .xfer_set        ('0),
      .xfer_way        ('0),
      .xfer_part       ('0),
      .xfer_lost       (1'b0),
      .xfer_data       ('0),
      .write_busy      (write_busy),
      .mem_r_valid     (mem_r_valid),
      .mem_r           (mem_r),
      .err             (err)
  );

  initial begin
    mem.ar_ready          = 1'b1;
    mem.aw_ready          = 1'b1;
    mem.r_valid           = 1'b0;
    mem.r                 = '0;
    mem.r_slice           = '0;
    mem.b_valid           = 1'b0;
    mem.b                 = '0;
    mem.b_slice           = '0;
    darray.hit_valid      = 1'b0;
    darray.hit            = '0;
    darray.done_valid     = 1'b0;
    darray.done_inflight  = '0;
    darray.miss_valid     = 1'b0;
    darray.miss           = '0;
    darray.miss_ready     = 1'b0;
    darray.fill_done      = 1'b0;
    darray.fill_done_mshr = '0;
    darray.victim_valid   = 1'b0;
    darray.victim         = '0;
  end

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
  task automatic add_line(input logic [LINE_ADDR_W-1:0] line);
    poison_add_valid = 1'b1;
    poison_add_line  = line;
    @(posedge clk);
    #1;
    poison_add_valid = 1'b0;
    poison_add_line  = '0;
    if (rst_n && table_lines.size() < TABLE_ENTRIES) table_lines.push_back(line);
  endtask

  task automatic check_line(input logic [LINE_ADDR_W-1:0] line, input string step);
    s4_line = line;
    #1;
    checks++;
    if (s4_poisoned !== in_table(line)) begin
      $error("%s: line %h poisoned %b, expected %b", step, line, s4_poisoned, in_table(line));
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
    errors           = 0;
    checks           = 0;
    s4_line          = '0;
    poison_add_valid = 1'b0;
    poison_add_line  = '0;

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

    // Neighbouring addresses and random rounds
    for (int round = 0; round < RANDOM_ROUNDS; round++) begin
      logic [LINE_ADDR_W-1:0] base;
      apply_reset($urandom_range(1, 3));
      base = random_line();
      for (int i = 0; i < $urandom_range(1, TABLE_ENTRIES + 1); i++) begin
        logic [LINE_ADDR_W-1:0] line;
        line = base ^ LINE_ADDR_W'($urandom_range(0, 15));
        if (!in_table(line)) add_line(line);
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

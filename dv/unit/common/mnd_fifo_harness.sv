// ============================================================================
// mnd_fifo_harness.sv : random FIFO traffic against a queue model
// ============================================================================

module mnd_fifo_harness #(
    parameter int unsigned DEPTH  = 4,
    parameter int unsigned WIDTH  = 16,
    parameter int unsigned CYCLES = 20000,
    parameter bit          RAM    = 1'b0
) (
    input  logic        clk,
    output logic        done,
    output int unsigned errors
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic               rst_n;
  logic               push_valid;
  logic               push_ready;
  logic [  WIDTH-1:0] push_data;
  logic               pop_valid;
  logic               pop_ready;
  logic [  WIDTH-1:0] pop_data;
  logic [COUNT_W-1:0] count;
  logic               empty;
  logic               full;

  if (RAM) begin : g_ram
    mnd_ram_fifo #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) dut (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(push_valid),
        .push_ready(push_ready),
        .push_data (push_data),
        .pop_valid (pop_valid),
        .pop_ready (pop_ready),
        .pop_data  (pop_data),
        .count     (count),
        .empty     (empty),
        .full      (full)
    );
  end else begin : g_flop
    mnd_fifo #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) dut (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(push_valid),
        .push_ready(push_ready),
        .push_data (push_data),
        .pop_valid (pop_valid),
        .pop_ready (pop_ready),
        .pop_data  (pop_data),
        .count     (count),
        .empty     (empty),
        .full      (full)
    );
  end

  // ==========================================================================
  // Reference queue and checks
  // ==========================================================================
  logic        [WIDTH-1:0] model        [$];
  int unsigned             full_cycles;
  int unsigned             empty_cycles;
  int unsigned             pass_through;
  int unsigned             resets;

  task automatic check_outputs();
    int unsigned size;
    size = model.size();
    if (count !== COUNT_W'(size)) begin
      errors++;
      $error("depth %0d: count %0d, model %0d", DEPTH, count, size);
    end
    if (empty !== (size == 0) || pop_valid !== (size != 0)) begin
      errors++;
      $error("depth %0d: empty %b pop_valid %b with %0d entries", DEPTH, empty, pop_valid, size);
    end
    if (full !== (size == DEPTH) || push_ready !== (size != DEPTH)) begin
      errors++;
      $error("depth %0d: full %b push_ready %b with %0d entries", DEPTH, full, push_ready, size);
    end
    if (size != 0 && pop_data !== model[0]) begin
      errors++;
      $error("depth %0d: pop_data %h, model %h", DEPTH, pop_data, model[0]);
    end
  endtask

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  // Push and pop rates change every phase so that the queue sits full, sits
  // empty and streams through at one entry per cycle.
  initial begin
    int unsigned push_rate;
    int unsigned pop_rate;
    bit          push_taken;
    bit          pop_taken;

    errors       = 0;
    done         = 1'b0;
    full_cycles  = 0;
    empty_cycles = 0;
    pass_through = 0;
    resets       = 0;
    rst_n        = 1'b0;
    push_valid   = 1'b0;
    pop_ready    = 1'b0;
    push_data    = '0;
    push_rate    = 50;
    pop_rate     = 50;

    // Instances start from one seed, so each mixes in its own parameters.
    process::self().srandom($urandom ^ (DEPTH << 16) ^ WIDTH);

    repeat (3) @(posedge clk);

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (rst_n) begin
        check_outputs();
      end

      // Phase rates
      if (cycle % 400 == 0) begin
        push_rate = 10 * $urandom_range(0, 10);
        pop_rate  = 10 * $urandom_range(0, 10);
      end

      // Reset in mid-traffic now and then
      rst_n      = ($urandom_range(0, 999) != 0);
      push_valid = ($urandom_range(0, 99) < push_rate);
      pop_ready  = ($urandom_range(0, 99) < pop_rate);
      for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
        push_data = (push_data << 32) | WIDTH'($urandom);
      end

      // Model update at the edge
      @(posedge clk);
      if (!rst_n) begin
        model.delete();
        resets++;
      end else begin
        push_taken = push_valid && (model.size() < DEPTH);
        pop_taken  = pop_ready && (model.size() != 0);
        if (model.size() == DEPTH) full_cycles++;
        if (model.size() == 0) empty_cycles++;
        if (push_taken && pop_taken) pass_through++;
        if (pop_taken) void'(model.pop_front());
        if (push_taken) model.push_back(push_data);
      end
    end

    // Coverage of the interesting states
    // A one-entry FIFO refuses a push while full, so it never pushes and pops
    // in one cycle.
    if (full_cycles == 0 || empty_cycles == 0 || resets == 0 || (DEPTH > 1 && pass_through == 0))
    begin
      errors++;
      $error("depth %0d: weak stimulus, full %0d empty %0d push+pop %0d resets %0d", DEPTH,
             full_cycles, empty_cycles, pass_through, resets);
    end
    $display(
        "fifo depth %0d: %0d cycles, full %0d, empty %0d, push+pop %0d, resets %0d, errors %0d",
        DEPTH, CYCLES, full_cycles, empty_cycles, pass_through, resets, errors);
    done = 1'b1;
  end

endmodule

// ============================================================================
// mnd_stash_sweep.sv : per-slice aging sweep of protected lines
// ============================================================================

module mnd_stash_sweep
  import mnd_pkg::*;
#(
    parameter int unsigned NUM_SETS    = DEF_SETS,
    parameter int unsigned OUTSTANDING = 2
) (
    input logic clk,
    input logic rst_n,

    // Epoch boundary per partition, one cycle
    input logic [NUM_PARTS-1:0] epoch_pulse,

    // One sweep operation per set into the scheduler
    mnd_inject_if.src inject,

    // A sweep operation left S4 (its serialization record)
    input logic visited
);

  localparam int unsigned SET_BITS = $clog2(NUM_SETS);
  localparam int unsigned PENDING_W = AGE_W;
  localparam logic [PENDING_W-1:0] PENDING_MAX = '1;
  localparam int unsigned OUT_W = $clog2(OUTSTANDING + 1);

  if (NUM_SETS < MIN_SETS || NUM_SETS > MAX_SETS || OUTSTANDING < 1) begin : g_bad_parameters
    $error("stash sweep parameters out of range");
  end

  // ==========================================================================
  // Boundaries waiting per partition
  // ==========================================================================
  // A pass takes one boundary of every partition that has one waiting.
  // Boundaries that arrive during a pass wait for the next pass. The count
  // saturates at the largest age, beyond which a further boundary cannot
  // change a line.
  logic [PENDING_W-1:0] pending_q   [NUM_PARTS];
  logic [NUM_PARTS-1:0] waiting;
  logic                 pass_start;
  logic                 pass_end;
  logic                 active_q;
  logic [NUM_PARTS-1:0] parts_q;

  for (genvar p = 0; p < NUM_PARTS; p++) begin : g_pending
    logic taken;

    assign waiting[p] = (pending_q[p] != '0);
    assign taken      = pass_start & waiting[p];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        pending_q[p] <= '0;
      end else if (epoch_pulse[p] && !taken) begin
        if (pending_q[p] != PENDING_MAX) begin
          pending_q[p] <= pending_q[p] + 1'b1;
        end
      end else if (taken && !epoch_pulse[p]) begin
        pending_q[p] <= pending_q[p] - 1'b1;
      end
    end
  end

  assign pass_start = ~active_q & |waiting;

  // ==========================================================================
  // Pass over the sets
  // ==========================================================================
  logic [SET_BITS-1:0] set_q;
  logic [OUT_W-1:0] credit_q;
  logic                offer;
  logic                accepted;

  assign offer    = active_q & (credit_q != OUT_W'(OUTSTANDING));
  assign accepted = offer & inject.ready;
  assign pass_end = accepted & (set_q == SET_BITS'(NUM_SETS - 1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      parts_q  <= '0;
      set_q    <= '0;
    end else if (pass_start) begin
      active_q <= 1'b1;
      parts_q  <= waiting;
      set_q    <= '0;
    end else if (accepted) begin
      set_q <= set_q + 1'b1;
      if (pass_end) begin
        active_q <= 1'b0;
      end
    end
  end

  // Operations accepted by the scheduler and not yet through S4, which is
  // when their injected slot frees. Keeping this small stops the sweep from
  // taking the injected slots that fill fix-ups need.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credit_q <= '0;
    end else if (accepted && !visited) begin
      credit_q <= credit_q + 1'b1;
    end else if (visited && !accepted) begin
      credit_q <= credit_q - 1'b1;
    end
  end

  // ==========================================================================
  // Operation
  // ==========================================================================
  always_comb begin
    inject.op             = '0;
    inject.op.op          = OP_SWEEP;
    inject.op.line        = LINE_ADDR_W'(set_q);
    inject.op.set         = SET_W'(set_q);
    inject.op.sweep_parts = parts_q;
  end

  assign inject.valid = offer;

endmodule

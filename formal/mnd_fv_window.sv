// ============================================================================
// mnd_fv_window.sv : checker reset window proof harness
// ============================================================================

module mnd_fv_window #(
    parameter bit START_RESET = 1'b1,
    parameter bit ANY_RESET   = 1'b1
) (
    input logic clk,
    input logic rst_n
);

  // ==========================================================================
  // Windows under proof
  // ==========================================================================
  logic window;
  logic level;

  mnd_chk_reset_window u_window (
      .clk  (clk),
      .rst_n(rst_n),
      .reset(window)
  );

  mnd_chk_reset_window #(
      .EDGES_AFTER(0)
  ) u_level (
      .clk  (clk),
      .rst_n(rst_n),
      .reset(level)
  );

  // ==========================================================================
  // Harness state
  // ==========================================================================
  localparam int unsigned CYCLE_W = 3;

  logic [CYCLE_W-1:0] cycle_q = '0;
  logic [        1:0] low_q = '0;

  always_ff @(posedge clk) begin
    if (cycle_q != '1) begin
      cycle_q <= cycle_q + 1'b1;
    end
    low_q <= {low_q[0], ~rst_n};
  end

  // Reset at the start, as the other harnesses assume it. Later resets of
  // any length stay free.
  always_comb begin
    if (START_RESET && cycle_q == '0) begin
      assume (!rst_n);
    end
    if (!ANY_RESET) begin
      assume (rst_n);
    end
  end

  // ==========================================================================
  // Rules
  // ==========================================================================
  // From the second edge after the first reset, the level is the reset alone
  // and the window is the reset and its two edges, as before the guard.
  always_comb begin
    if (cycle_q >= CYCLE_W'(2)) begin
      assert (level == !rst_n);
      assert (window == (!rst_n | (|low_q)));
    end
  end

  // Both open in the first cycles out of the starting reset
  always_comb begin
    cover (cycle_q == CYCLE_W'(2) && !level);
    cover (cycle_q == CYCLE_W'(3) && !window);
  end

endmodule

// ============================================================================
// mnd_chk_fifo.sv : FIFO occupancy and flow rules
// ============================================================================

module mnd_chk_fifo #(
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               push_valid,
    input logic               push_ready,
    input logic               pop_valid,
    input logic               pop_ready,
    input logic [COUNT_W-1:0] count,
    input logic               empty,
    input logic               full
);

  // Reset and the two edges after it
  logic reset;

  mnd_chk_reset_window u_reset_window (
      .clk  (clk),
      .rst_n(rst_n),
      .reset(reset)
  );

  // Reset alone, for the rule at the first edge out of reset
  logic in_reset;

  mnd_chk_reset_window #(
      .EDGES_AFTER(0)
  ) u_reset_level (
      .clk  (clk),
      .rst_n(rst_n),
      .reset(in_reset)
  );

  logic               push;
  logic               pop;
  logic [COUNT_W-1:0] count_up;
  logic [COUNT_W-1:0] count_down;

  assign push       = push_valid & push_ready;
  assign pop        = pop_valid & pop_ready;
  assign count_up   = count + 1'b1;
  assign count_down = count - 1'b1;

  // Flow
  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (reset) push |-> !full)
  else $error("push accepted while full");

  a_no_pop_when_empty :
  assert property (@(posedge clk) disable iff (reset) pop |-> !empty)
  else $error("pop taken while empty");

  // Occupancy
  if ((2 ** COUNT_W) - 1 > DEPTH) begin : g_count_range
    a_count_in_range :
    assert property (@(posedge clk) disable iff (reset) count <= COUNT_W'(DEPTH))
    else $error("count %0d above depth %0d", count, DEPTH);
  end

  a_empty_flag :
  assert property (@(posedge clk) disable iff (reset) empty == (count == '0))
  else $error("empty disagrees with count %0d", count);

  a_full_flag :
  assert property (@(posedge clk) disable iff (reset) full == (count == COUNT_W'(DEPTH)))
  else $error("full disagrees with count %0d", count);

  // This one runs at the first edge out of reset, which the others skip
  a_count_after_reset :
  assert property (@(posedge clk) disable iff (in_reset) $rose(rst_n) |-> count == '0)
  else $error("count %0d not zero after reset", count);

  a_count_up :
  assert property (@(posedge clk) disable iff (reset) push && !pop |=> count == $past(count_up))
  else $error("count %0d did not rise on a push", count);

  a_count_down :
  assert property (@(posedge clk) disable iff (reset) pop && !push |=> count == $past(count_down))
  else $error("count %0d did not fall on a pop", count);

  a_count_held :
  assert property (@(posedge clk) disable iff (reset) push == pop |=> $stable(count))
  else $error("count %0d moved without a lone push or pop", count);

endmodule

// ============================================================================
// mnd_chk_ram_fifo.sv : RAM-body FIFO row and count rules
// ============================================================================

module mnd_chk_ram_fifo #(
    parameter  int unsigned DEPTH       = 8,
    parameter  int unsigned ROWS        = 3,
    localparam int unsigned COUNT_W     = $clog2(DEPTH + 1),
    localparam int unsigned ROW_COUNT_W = $clog2(ROWS + 1)
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [    COUNT_W-1:0] count,
    input logic [ROW_COUNT_W-1:0] row_count,
    input logic [ROW_COUNT_W-1:0] row_count_next,
    input logic                   read_flight,
    input logic [    COUNT_W-1:0] ram_count,
    input logic                   ram_read,
    input logic                   ram_write
);

  // Reset and the two edges after it
  logic reset;

  mnd_chk_reset_window u_reset_window (
      .clk  (clk),
      .rst_n(rst_n),
      .reset(reset)
  );

  // Every entry is in a row, in flight from the RAM, or in the RAM
  a_count_sum :
  assert property (@(posedge clk) disable iff (reset)
      32'(count) == 32'(row_count) + 32'(read_flight) + 32'(ram_count))
  else
    $error("count %0d, rows %0d, in flight %0d, RAM %0d", count, row_count, read_flight, ram_count);

  // The head row is filled whenever the FIFO holds anything, so pop_valid
  // follows the count as in the flop FIFO
  a_head_filled :
  assert property (@(posedge clk) disable iff (reset) (count != '0) |-> (row_count != '0))
  else $error("%0d entries but the head row is empty", count);

  a_rows_bound :
  assert property (@(posedge clk) disable iff (reset) 32'(row_count_next) <= ROWS)
  else $error("output rows overflow");

  a_ram_bound :
  assert property (@(posedge clk) disable iff (reset)
      !(ram_write && !ram_read && 32'(ram_count) == DEPTH))
  else $error("RAM body written while full");

  c_read_and_write :
  cover property (@(posedge clk) disable iff (reset) ram_read && ram_write);

endmodule

// ============================================================================
// mnd_model_sram_1rw.sv : behavioral core of the single-port macros
// ============================================================================

module mnd_model_sram_1rw #(
    parameter int unsigned DEPTH  = 64,
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              ce_in,
    input  logic              we_in,
    input  logic [ADDR_W-1:0] addr_in,
    input  logic [ WIDTH-1:0] wd_in,
    output logic [ WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] memory[DEPTH];

  // Read data is launched on the rising clock edge and then held while the
  // macro is deselected or writing. The Liberty gives the launch edge only, so
  // the hold is the common compiled-SRAM behavior that the wrapper relies on.
  // Unknown controls make the read data unknown.
  always @(posedge clk) begin
    if ($isunknown(ce_in)) begin
      rd_out <= 'x;
    end else if (ce_in) begin
      if ($isunknown(we_in) || $isunknown(addr_in)) begin
        rd_out <= 'x;
      end else if (we_in) begin
        memory[addr_in] <= wd_in;
      end else begin
        rd_out <= memory[addr_in];
      end
    end
  end

  // Error injection
  // Stored bits flip at once, as an upset in the cell array would. The
  // testbench reaches this through a bound tap, not through a product port.
  function automatic void flip_bits(input logic [ADDR_W-1:0] row, input logic [WIDTH-1:0] mask);
    memory[row] = memory[row] ^ mask;
  endfunction

  function automatic logic [WIDTH-1:0] peek_row(input logic [ADDR_W-1:0] row);
    return memory[row];
  endfunction

endmodule

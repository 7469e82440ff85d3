// ============================================================================
// mnd_model_sram_1r1w.sv : behavioral core of the register-file macros
// ============================================================================

module mnd_model_sram_1r1w #(
    parameter int unsigned DEPTH  = 64,
    parameter int unsigned WIDTH  = 64,
    parameter int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              rclk,
    input  logic              ren_in,
    input  logic [ADDR_W-1:0] raddr_in,
    output logic [ WIDTH-1:0] rdata_out,
    input  logic              wclk,
    input  logic              wen_in,
    input  logic [ADDR_W-1:0] waddr_in,
    input  logic [ WIDTH-1:0] wdata_in,
    input  logic [ WIDTH-1:0] wmask_in
);

  logic [WIDTH-1:0] memory[DEPTH];

  // Read port
  // Read data is launched on the rising edge of rclk and held until the next
  // read. A read and a write of one row on the same edge return the old row.
  always @(posedge rclk) begin
    if ($isunknown(ren_in)) begin
      rdata_out <= 'x;
    end else if (ren_in) begin
      if ($isunknown(raddr_in)) begin
        rdata_out <= 'x;
      end else begin
        rdata_out <= memory[raddr_in];
      end
    end
  end

  // Write port
  always @(posedge wclk) begin
    if (wen_in === 1'b1 && !$isunknown(waddr_in)) begin
      memory[waddr_in] <= (memory[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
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

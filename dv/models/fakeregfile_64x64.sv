// ============================================================================
// fakeregfile_64x64.sv : simulation model of the ASAP7 64x64 register file
// ============================================================================

// Liberty: rdata_out launched on the rising edge of rclk (218 ps), read
// inputs set up 50 ps before rclk rises and write inputs before wclk rises.
module fakeregfile_64x64 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 5:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 5:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  mnd_model_sram_1r1w #(
      .DEPTH(64),
      .WIDTH(64)
  ) u_core (
      .rclk     (rclk),
      .ren_in   (ren_in),
      .raddr_in (raddr_in),
      .rdata_out(rdata_out),
      .wclk     (wclk),
      .wen_in   (wen_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in)
  );

  // Error injection
  function automatic void flip_bits(input logic [5:0] row, input logic [63:0] mask);
    u_core.flip_bits(row, mask);
  endfunction

  function automatic logic [63:0] peek_row(input logic [5:0] row);
    return u_core.peek_row(row);
  endfunction

endmodule

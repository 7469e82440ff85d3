// ============================================================================
// fakeram7_256x34.sv : simulation model of the ASAP7 256x34 SRAM
// ============================================================================

// Liberty: rd_out launched on the rising edge of clk (218 ps), inputs set up
// 50 ps before that edge.
module fakeram7_256x34 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [33:0] wd_in,
    output logic [33:0] rd_out
);

  mnd_model_sram_1rw #(
      .DEPTH(256),
      .WIDTH(34)
  ) u_core (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

  // Error injection
  function automatic void flip_bits(input logic [7:0] row, input logic [33:0] mask);
    u_core.flip_bits(row, mask);
  endfunction

  function automatic logic [33:0] peek_row(input logic [7:0] row);
    return u_core.peek_row(row);
  endfunction

endmodule

// ============================================================================
// mnd_macro_tap_1r1w.sv : injection handle bound into register-file macro cores
// ============================================================================

module mnd_macro_tap_1r1w
  import mnd_inject_pkg::*;
#(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32
) ();

  localparam int unsigned ROW_W = $clog2(DEPTH);

  class tap_handle extends mnd_macro_handle;
    function void flip(int unsigned row, macro_row_t mask);
      mnd_model_sram_1r1w.flip_bits(ROW_W'(row), mask[WIDTH-1:0]);
    endfunction

    function macro_row_t peek(int unsigned row);
      return macro_row_t'(mnd_model_sram_1r1w.peek_row(ROW_W'(row)));
    endfunction
  endclass

  // The tap sits in the core, which sits in the macro wrapper
  localparam string TAP_SUFFIX = ".u_core.u_tap";

  initial begin
    automatic tap_handle handle = new();
    automatic string path = $sformatf("%m");
    handle.depth = DEPTH;
    handle.width = WIDTH;
    handle.path  = path.substr(0, path.len() - 1 - TAP_SUFFIX.len());
    register(handle);
  end

endmodule

// ============================================================================
// mnd_macro_tap_1rw.sv : injection handle bound into single-port macro cores
// ============================================================================

module mnd_macro_tap_1rw
  import mnd_inject_pkg::*;
#(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32
) ();

  localparam int unsigned ROW_W = $clog2(DEPTH);

`ifdef VERILATOR
  export "DPI-C" function mnd_macro_access_1rw;

  function automatic void mnd_macro_access_1rw(input int unsigned row, input macro_row_t mask,
                                                 input int peek, output macro_row_t value);
    value = '0;
    if (peek != 0) value = macro_row_t'(mnd_model_sram_1rw.peek_row(ROW_W'(row)));
    else mnd_model_sram_1rw.flip_bits(ROW_W'(row), mask[WIDTH-1:0]);
  endfunction
`else
  class tap_handle extends mnd_macro_handle;
    function void flip(int unsigned row, macro_row_t mask);
      mnd_model_sram_1rw.flip_bits(ROW_W'(row), mask[WIDTH-1:0]);
    endfunction

    function macro_row_t peek(int unsigned row);
      return macro_row_t'(mnd_model_sram_1rw.peek_row(ROW_W'(row)));
    endfunction
  endclass
`endif

  // The tap sits in the core, which sits in the macro wrapper
  localparam string SCOPE_SUFFIX = ".tap_scope";
  localparam string TAP_SUFFIX = ".u_core.u_tap";

  function automatic string tap_scope();
    return $sformatf("%m");
  endfunction

  initial begin
    automatic string scope = tap_scope();
`ifdef VERILATOR
    automatic mnd_dpi_handle handle = new(scope.substr(0, scope.len() - 1 - SCOPE_SUFFIX.len()),
                                          TAP_1RW);
`else
    automatic tap_handle handle = new();
`endif
    handle.depth = DEPTH;
    handle.width = WIDTH;
    handle.path  = scope.substr(0, find_text(scope, TAP_SUFFIX) - 1);
    register(handle);
  end

endmodule

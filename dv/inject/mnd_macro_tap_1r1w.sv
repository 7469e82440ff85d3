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

  // Access from the registry
  export "DPI-C" function mnd_macro_access_1r1w;

  function automatic void mnd_macro_access_1r1w(input int unsigned row, input macro_row_t mask,
                                                 input int peek, output macro_row_t value);
    value = '0;
    if (peek != 0) value = macro_row_t'(mnd_model_sram_1r1w.peek_row(ROW_W'(row)));
    else mnd_model_sram_1r1w.flip_bits(ROW_W'(row), mask[WIDTH-1:0]);
  endfunction

  // Registration
  // The tap sits in the core, which sits in the macro wrapper
  localparam string SCOPE_SUFFIX = ".tap_scope";
  localparam string TAP_SUFFIX = ".u_core.u_tap";

  function automatic string tap_scope();
    return $sformatf("%m");
  endfunction

  initial begin
    automatic mnd_macro_handle handle = new();
    automatic string scope = tap_scope();
    handle.scope = scope.substr(0, scope.len() - 1 - SCOPE_SUFFIX.len());
    handle.kind  = TAP_1R1W;
    handle.depth = DEPTH;
    handle.width = WIDTH;
    handle.path  = handle.scope.substr(0, find_text(handle.scope, TAP_SUFFIX) - 1);
    register(handle);
  end

endmodule

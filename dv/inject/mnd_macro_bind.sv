// ============================================================================
// mnd_macro_bind.sv : injection taps in every RAM macro model
// ============================================================================

bind mnd_model_sram_1rw mnd_macro_tap_1rw #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_tap ();

bind mnd_model_sram_1r1w mnd_macro_tap_1r1w #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_tap ();

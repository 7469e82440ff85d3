// ============================================================================
// mnd_stash_bind.sv : checker binds for the aging sweep
// ============================================================================

bind mnd_stash_sweep mnd_chk_stash_sweep #(
    .NUM_SETS   (NUM_SETS),
    .OUTSTANDING(OUTSTANDING)
) u_chk_stash_sweep (
    .clk            (clk),
    .rst_n          (rst_n),
    .epoch_pulse_any(|epoch_pulse),
    .inject_valid   (inject.valid),
    .inject_ready   (inject.ready),
    .inject_op      (inject.op),
    .visited        (visited),
    .active         (active_q),
    .pass_start     (pass_start),
    .credit         (credit_q)
);

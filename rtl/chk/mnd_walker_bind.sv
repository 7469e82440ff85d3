// ============================================================================
// mnd_walker_bind.sv : checker binds for the slice walker
// ============================================================================

bind mnd_slice_walker mnd_chk_walker #(
    .WALK_DEPTH(WALK_DEPTH)
) u_chk_walker (
    .clk         (clk),
    .rst_n       (rst_n),
    .maint_valid (maint.valid),
    .maint_ready (maint.ready),
    .maint_done  (maint.done),
    .idle        (state_q == WALK_IDLE),
    .offer_valid (inject.valid),
    .offer_ready (inject.ready),
    .offer_op    (inject.op.op),
    .result_valid(walk.result_valid),
    .result_again(walk.result_again),
    .tokens      (tokens_q),
    .revisit_full(u_revisit.full),
    .sel         (walk.sel)
);

bind mnd_slice_walker mnd_chk_valid_ready #(
    .WIDTH($bits(mnd_pkg::mnd_inject_t))
) u_chk_walk_offer (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (inject.valid),
    .ready  (inject.ready),
    .payload(inject.op)
);

// ============================================================================
// mnd_common_bind.sv : checker binds for the common library
// ============================================================================

// FIFO occupancy and pop handshake
bind mnd_fifo mnd_chk_fifo #(
    .DEPTH(DEPTH)
) u_chk_fifo (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_valid(push_valid),
    .push_ready(push_ready),
    .pop_valid (pop_valid),
    .pop_ready (pop_ready),
    .count     (count),
    .empty     (empty),
    .full      (full)
);

bind mnd_fifo mnd_chk_valid_ready #(
    .WIDTH(WIDTH)
) u_chk_pop (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (pop_valid),
    .ready  (pop_ready),
    .payload(pop_data)
);

// Arbiter grant
bind mnd_rr_arb mnd_chk_onehot #(
    .N         (N),
    .ALLOW_ZERO(1'b0)
) u_chk_grant (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(any),
    .bits (grant)
);

// Age matrix pick
bind mnd_age_matrix mnd_chk_onehot #(
    .N         (N),
    .ALLOW_ZERO(1'b0)
) u_chk_oldest (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(|eligible),
    .bits (oldest)
);

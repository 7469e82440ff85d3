// ============================================================================
// mnd_ram_fifo_bind.sv : checker binds for the RAM-body FIFO
// ============================================================================

// Occupancy and pop handshake, as for the flop FIFO
bind mnd_ram_fifo mnd_chk_fifo #(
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

bind mnd_ram_fifo mnd_chk_valid_ready #(
    .WIDTH(WIDTH)
) u_chk_pop (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (pop_valid),
    .ready  (pop_ready),
    .payload(pop_data)
);

// Output rows and RAM count
bind mnd_ram_fifo mnd_chk_ram_fifo #(
    .DEPTH(DEPTH),
    .ROWS (ROWS)
) u_chk_ram_fifo (
    .clk           (clk),
    .rst_n         (rst_n),
    .count         (count),
    .row_count     (row_count_q),
    .row_count_next(row_count_next),
    .read_flight   (read_flight_q),
    .ram_count     (ram_count_q),
    .ram_read      (ram_read),
    .ram_write     (ram_write)
);

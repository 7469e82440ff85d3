// ============================================================================
// mnd_miss_bind.sv : checker binds for the miss path
// ============================================================================

// ============================================================================
// MSHR rules, seen from the slice
// ============================================================================
bind mnd_slice mnd_chk_mshr #(
    .NUM_MSHRS(NUM_MSHRS)
) u_chk_mshr (
    .clk                  (clk),
    .rst_n                (rst_n),
    .cmd_valid            (mshr.cmd_valid),
    .cmd_kind             (mshr.cmd.cmd),
    .cmd_id               (mshr.cmd.id),
    .cmd_write            (mshr.cmd.req.write),
    .cmd_line             (mshr.cmd.line),
    .cmd_set              (mshr.cmd.set),
    .cmd_way              (mshr.cmd.way),
    .cmd_victim_dirty     (mshr.cmd.victim_dirty),
    .cmd_victim_line      (mshr.cmd.victim_line),
    .alloc_entry          (u_mshr.alloc_entry),
    .entry_free           (u_mshr.free),
    .entry_active         (u_mshr.active),
    .entry_line           (u_mshr.line_q),
    .miss_valid           (darray.miss_valid),
    .miss_ready           (darray.miss_ready),
    .miss_mshr            (darray.miss.mshr),
    .miss_set             (darray.miss.set),
    .miss_way             (darray.miss.way),
    .vread_valid          (darray.vread_valid),
    .vread_ready          (darray.vread_ready),
    .vread_mshr           (darray.vread.mshr),
    .vread_set            (darray.vread.set),
    .vread_way            (darray.vread.way),
    .victim_valid         (darray.victim_valid),
    .victim_mshr          (darray.victim.mshr),
    .victim_waiting       (u_mshr.victim_read_q),
    .fill_done            (darray.fill_done),
    .fill_done_mshr       (darray.fill_done_mshr),
    .r_valid              (miss_wb.mem_r_valid),
    .r_id                 (miss_wb.mem_r.id),
    .r_last               (miss_wb.mem_r.last),
    .fixup_valid          (fixup_mshr.valid),
    .fixup_ready          (fixup_mshr.ready),
    .fixup_kind           (fixup_mshr.op.fixup),
    .fixup_mshr           (fixup_mshr.op.mshr),
    .xfer_valid           (miss_wb.xfer_valid),
    .xfer_ready           (miss_wb.xfer_ready),
    .xfer_entry           (miss_wb.xfer_entry),
    .xfer_line            (miss_wb.xfer_line),
    .ar_valid             (mem.ar_valid),
    .ar_ready             (mem.ar_ready),
    .ar_line              (mem.ar.line),
    .ar_id                (mem.ar.id),
    .aw_valid             (mem.aw_valid),
    .aw_ready             (mem.aw_ready),
    .aw_line              (mem.aw.line),
    .aw_id                (mem.aw.id),
    .aw_entry             (u_writeback.aw_entry_q),
    .b_valid              (mem.b_valid),
    .b_ready              (mem.b_ready),
    .b_id                 (mem.b.id),
    .buffer_modify_check  (u_mshr.modify_check),
    .buffer_deliver_check (u_mshr.deliver_check),
    .buffer_line_out      (u_mshr.u_lineout.stage_valid_q),
    .deliver_uncorrectable(u_mshr.deliver_uncorrectable),
    .deliver_resp         (u_mshr.u_targets.stage_resp),
    .fill_spoiled         (u_mshr.fill_spoiled_q),
    .xfer_uncorrectable   (miss_wb.xfer_uncorrectable),
    .written_uncorrectable(u_writeback.write_uncorrectable_q),
    .buffer_err_valid     (mshr_buffer_err.valid),
    .walk_snapshot        (walk.write_snapshot),
    .walk_pending         (walk.write_pending),
    .write_owed           (u_mshr.send_needed),
    .entry_leave          (u_mshr.retire_event | u_mshr.free_event),
    .write_recorded       (u_writeback.write_recorded),
    .write_candidate      (u_writeback.write_candidate),
    .write_issue          (u_writeback.write_issue),
    .spare_kept           (1'b1),
    .cmd_prefetch         (mshr.cmd.prefetch),
    .pf_hold              (u_mshr.pf_hold_q),
    .pf_mark              (u_mshr.pf_mark_q),
    .entry_part           (u_mshr.part_q),
    .entry_targets        (u_mshr.target_count)
);

// ============================================================================
// MSHR file handshakes
// ============================================================================
bind mnd_mshr_file mnd_chk_valid_ready #(
    .WIDTH($bits(mnd_pkg::mnd_rdata_t))
) u_chk_rdata (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (rdata.valid),
    .ready  (rdata.ready),
    .payload(rdata.beat)
);

bind mnd_mshr_file mnd_chk_valid_ready #(
    .WIDTH($bits(mnd_pkg::mnd_inject_t))
) u_chk_inject (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (inject.valid),
    .ready  (inject.ready),
    .payload(inject.op)
);

bind mnd_mshr_file mnd_chk_valid_ready #(
    .WIDTH($bits(mnd_pkg::mnd_darray_miss_t))
) u_chk_miss (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (darray.miss_valid),
    .ready  (darray.miss_ready),
    .payload(darray.miss)
);

bind mnd_mshr_file mnd_chk_valid_ready #(
    .WIDTH($bits(mnd_pkg::mnd_darray_vread_t))
) u_chk_vread (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (darray.vread_valid),
    .ready  (darray.vread_ready),
    .payload(darray.vread)
);

bind mnd_mshr_file mnd_chk_valid_ready #(
    .WIDTH($bits(mnd_pkg::mnd_wdata_t) + mnd_pkg::LINE_ADDR_W)
) u_chk_xfer (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (wb.xfer_valid),
    .ready  (wb.xfer_ready),
    .payload({wb.xfer_data, wb.xfer_line})
);

// ============================================================================
// Victims into the victim buffer
// ============================================================================
// The victim buffer has one write port. The array returns at most one victim
// read-out per cycle over both pairs, and a row handed over by the MSHR file
// waits for a cycle without one.
bind mnd_data_array mnd_chk_onehot #(
    .N         (2),
    .ALLOW_ZERO(1'b1)
) u_chk_victim_return (
    .clk(clk),
    .rst_n(rst_n),
    .valid(1'b1),
    .bits({
      (ret_kind_q[1] == BANK_VICTIM) | (ret_kind_q[1] == BANK_REPLACE),
      (ret_kind_q[0] == BANK_VICTIM) | (ret_kind_q[0] == BANK_REPLACE)
    })
);

bind mnd_writeback mnd_chk_onehot #(
    .N         (2),
    .ALLOW_ZERO(1'b1)
) u_chk_buffer_write (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(1'b1),
    .bits ({darray.victim_valid, xfer_fire})
);

// ============================================================================
// Slice memory channels
// ============================================================================
bind mnd_writeback mnd_chk_valid_ready #(
    .WIDTH($bits(mnd_pkg::mnd_mem_ar_t))
) u_chk_ar (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (mem.ar_valid),
    .ready  (mem.ar_ready),
    .payload(mem.ar)
);

bind mnd_writeback mnd_chk_valid_ready #(
    .WIDTH($bits(mnd_pkg::mnd_mem_aw_t))
) u_chk_aw (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (mem.aw_valid),
    .ready  (mem.aw_ready),
    .payload(mem.aw)
);

// ============================================================================
// Memory port
// ============================================================================
bind mnd_mem_port mnd_chk_mem_port #(
    .NUM_SLICES (NUM_SLICES),
    .NUM_MSHRS  (NUM_MSHRS),
    .WRITE_SLOTS(WRITE_SLOTS)
) u_chk_axi (
    .clk        (clk),
    .rst_n      (rst_n),
    .m_awid     (m_awid),
    .m_awaddr   (m_awaddr),
    .m_awlen    (m_awlen),
    .m_awsize   (m_awsize),
    .m_awburst  (m_awburst),
    .m_awcache  (m_awcache),
    .m_awvalid  (m_awvalid),
    .m_awready  (m_awready),
    .m_wdata    (m_wdata),
    .m_wstrb    (m_wstrb),
    .m_wlast    (m_wlast),
    .m_wvalid   (m_wvalid),
    .m_wready   (m_wready),
    .m_bid      (m_bid),
    .m_bvalid   (m_bvalid),
    .m_bready   (m_bready),
    .m_arid     (m_arid),
    .m_araddr   (m_araddr),
    .m_arlen    (m_arlen),
    .m_arsize   (m_arsize),
    .m_arburst  (m_arburst),
    .m_arcache  (m_arcache),
    .m_arvalid  (m_arvalid),
    .m_arready  (m_arready),
    .m_rid      (m_rid),
    .m_rlast    (m_rlast),
    .m_rvalid   (m_rvalid),
    .m_rready   (m_rready),
    .r_held     (mem.r_valid),
    .r_taken    (mem.r_ready),
    .r_last     (mem.r.last),
    .b_held     (mem.b_valid),
    .b_taken    (mem.b_ready),
    .read_open  (read_open_q),
    .read_second(read_second_q),
    .write_open (write_open_q),
    .err        (err)
);

// ============================================================================
// Memory responses back to the slices
// ============================================================================
bind mnd_mem_xbar mnd_chk_mem_xbar #(
    .NUM_SLICES   (NUM_SLICES),
    .NUM_MEM_PORTS(NUM_MEM_PORTS),
    .CHANNEL      ("R")
) u_chk_r_return (
    .clk        (clk),
    .rst_n      (rst_n),
    .port_valid (r_valid),
    .port_slice (r_slice),
    .port_taken (port_r_ready),
    .slice_ready(r_ready)
);

bind mnd_mem_xbar mnd_chk_mem_xbar #(
    .NUM_SLICES   (NUM_SLICES),
    .NUM_MEM_PORTS(NUM_MEM_PORTS),
    .CHANNEL      ("B")
) u_chk_b_return (
    .clk        (clk),
    .rst_n      (rst_n),
    .port_valid (b_valid),
    .port_slice (b_slice),
    .port_taken (port_b_ready),
    .slice_ready(b_ready)
);

// ============================================================================
// Poison table, poisoned fills and error events
// ============================================================================
bind mnd_slice mnd_chk_poison #(
    .NUM_MSHRS(NUM_MSHRS)
) u_chk_poison (
    .clk               (clk),
    .rst_n             (rst_n),
    .add_valid         (u_writeback.poison_add),
    .add_entered       (u_writeback.poison_entered),
    .add_full          (u_writeback.poison_dropped),
    .clear_valid       (poison_clear_valid),
    .clear_line        (poison_clear_line),
    .full              (poison_full),
    .entry_valid       (poison_valid),
    .entry_line        (poison_line),
    .s4_line           (mshr.s4_line),
    .s4_poisoned       (line_poisoned),
    .ar_valid          (mem.ar_valid),
    .ar_ready          (mem.ar_ready),
    .ar_line           (mem.ar.line),
    .ar_id             (mem.ar.id),
    .ar_waited_poisoned(u_writeback.read_waited_poison_q),
    .r_valid           (miss_wb.mem_r_valid),
    .r_id              (miss_wb.mem_r.id),
    .r_resp            (miss_wb.mem_r.resp),
    .r_resp_in         (u_writeback.mem_r_q.resp),
    .err_in            (err_in),
    .err_valid         (evt.err.valid),
    .err_sum           (evt.err_sum)
);

// ============================================================================
// Refetched stores, seen from the slice
// ============================================================================
bind mnd_slice mnd_chk_refetch #(
    .NUM_MSHRS(NUM_MSHRS)
) u_chk_refetch (
    .clk          (clk),
    .rst_n        (rst_n),
    .hit_valid    (darray.hit_valid),
    .hit          (darray.hit),
    .refetch_index(u_pipe.s5_refetch_index),
    .cmd_valid    (mshr.cmd_valid),
    .cmd          (mshr.cmd),
    .alloc_entry  (u_mshr.alloc_entry),
    .miss_valid   (darray.miss_valid),
    .miss_ready   (darray.miss_ready),
    .miss         (darray.miss),
    .xfer_valid   (miss_wb.xfer_valid),
    .xfer_ready   (miss_wb.xfer_ready),
    .xfer_entry   (miss_wb.xfer_entry),
    .xfer_data    (miss_wb.xfer_data),
    .fixup_valid  (fixup_mshr.valid),
    .fixup_ready  (fixup_mshr.ready),
    .fixup        (fixup_mshr.op)
);

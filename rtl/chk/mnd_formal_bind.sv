// ============================================================================
// mnd_formal_bind.sv : binds of the formally proved properties
// ============================================================================

// ============================================================================
// MSHR file
// ============================================================================
bind mnd_mshr_file mnd_chk_formal_mshr #(
    .NUM_MSHRS(NUM_MSHRS)
) u_chk_formal_mshr (
    .clk              (clk),
    .rst_n            (rst_n),
    .s4_valid         (mshr.s4_valid),
    .s4_line          (mshr.s4_line),
    .s4_write         (mshr.s4_write),
    .s4_match         (mshr.s4_match),
    .s4_match_id      (mshr.s4_match_id),
    .s4_merge_ok      (mshr.s4_merge_ok),
    .s4_alloc_ok      (mshr.s4_alloc_ok),
    .cmd_valid        (mshr.cmd_valid),
    .cmd_kind         (mshr.cmd.cmd),
    .cmd_id           (mshr.cmd.id),
    .cmd_line         (mshr.cmd.line),
    .cmd_write        (mshr.cmd.req.write),
    .cmd_beats        (mshr.cmd.req.beats),
    .cmd_port         (mshr.cmd.req.port),
    .cmd_tag          (mshr.cmd.req.tag),
    .cmd_victim_dirty (mshr.cmd.victim_dirty),
    .cmd_prefetch     (mshr.cmd.prefetch),
    .alloc_entry      (alloc_entry),
    .entry_free       (free),
    .entry_targets    (target_count),
    .rdata_valid      (rdata.valid),
    .rdata_ready      (rdata.ready),
    .rdata_port       (rdata.beat.port),
    .rdata_tag        (rdata.beat.tag),
    .rdata_beat       (rdata.beat.beat),
    .rdata_last       (rdata.beat.last),
    .fill_done        (darray.fill_done),
    .fill_done_mshr   (darray.fill_done_mshr),
    .mem_r_valid      (wb.mem_r_valid),
    .mem_r_id         (wb.mem_r.id),
    .mem_r_last       (wb.mem_r.last),
    .mem_r_error      (r_resp[1]),
    .xfer_valid       (wb.xfer_valid),
    .xfer_ready       (wb.xfer_ready),
    .xfer_entry       (wb.xfer_entry),
    .write_busy       (wb.write_busy),
    .fill_spoiled     (fill_spoiled_q),
    .cmd_part         (mshr.cmd.req.stamp.part),
    .cmd_pf_useful    (mshr.cmd_pf_useful),
    .s4_pf_free_ok    (mshr.s4_pf_free_ok),
    .pf_hold          (pf_hold_q),
    .pf_mark          (pf_mark_q),
    .inject_valid     (inject.valid),
    .inject_fixup     (inject.op.fixup),
    .inject_mshr      (inject.op.mshr),
    .inject_prefetched(inject.op.prefetched)
);

// ============================================================================
// Per-line memory order
// ============================================================================
bind mnd_writeback mnd_chk_formal_order #(
    .NUM_MSHRS  (NUM_MSHRS),
    .WRITE_SLOTS(WRITE_SLOTS)
) u_chk_formal_order (
    .clk             (clk),
    .rst_n           (rst_n),
    .fill_req_valid  (wb.fill_req_valid),
    .fill_req_entry  (wb.fill_req_entry),
    .fill_req_line   (wb.fill_req_line),
    .victim_req_valid(wb.victim_req_valid),
    .victim_req_entry(wb.victim_req_entry),
    .victim_req_line (wb.victim_req_line),
    .xfer_valid      (wb.xfer_valid),
    .xfer_ready      (wb.xfer_ready),
    .xfer_entry      (wb.xfer_entry),
    .xfer_line       (wb.xfer_line),
    .ar_valid        (mem.ar_valid),
    .ar_ready        (mem.ar_ready),
    .ar_id           (mem.ar.id),
    .ar_line         (mem.ar.line),
    .aw_valid        (mem.aw_valid),
    .aw_ready        (mem.aw_ready),
    .aw_id           (mem.aw.id),
    .aw_line         (mem.aw.line),
    .aw_entry        (aw_entry_q),
    .b_valid         (mem.b_valid),
    .b_ready         (mem.b_ready),
    .b_id            (mem.b.id),
    .write_busy      (wb.write_busy)
);

// ============================================================================
// Victim selection
// ============================================================================
bind mnd_lookup_pipe mnd_chk_formal_victim #(
    .NUM_WAYS(NUM_WAYS)
) u_chk_formal_victim (
    .clk               (clk),
    .rst_n             (rst_n),
    .valid             (s4_valid),
    .op                (s4_op),
    .part              (s4_req.stamp.part),
    .part_en           (s4_req.stamp.part_en),
    .way_mask          (s4_req.stamp.cfg.way_mask[NUM_WAYS-1:0]),
    .tags              (s4_tags),
    .states            (s4_states),
    .inflight_busy_ways(inflight_busy_ways[NUM_WAYS-1:0]),
    .go                (s4_go),
    .write             (s4_req.write),
    .stash             (s4_req.stash & s4_req.stamp.cfg.stash_en),
    .prot_cap          (s4_req.stamp.cfg.prot_cap),
    .match             (s4_match),
    .full              (s4_req.full),
    .inject_fixup      (s4_inject.fixup),
    .inject_way        (s4_inject.way),
    .merged_reads      (s4_inject.merged_reads),
    .sweep_parts       (s4_inject.sweep_parts),
    .max_age           (cfg.max_age),
    .outcome           (s4_outcome),
    .way               (s4_way),
    .next_tags         (s4_next_tags),
    .next_states       (s4_next_states),
    .inflight_full     (inflight_full),
    .mshr_cmd_valid    (s4_cmd_valid),
    .mshr_cmd          (s4_cmd),
    .select_candidates (u_s4.u_victim.candidates),
    .select_valid      (u_s4.u_victim.valid),
    .select_rrpv       (u_s4.u_victim.rrpv),
    .select_found      (u_s4.u_victim.found),
    .select_onehot     (u_s4.u_victim.victim_onehot),
    .select_way        (u_s4.u_victim.victim_way),
    .pf_bound          (1'b1),
    .replay            (s4_replay),
    .park              (s4_park),
    .read_alloc        (s4_req.stamp.cfg.read_alloc),
    .inflight_line_busy(inflight_line_busy),
    .replay_marker     (sched.replay_marker),
    .park_marker       (sched.park_marker),
    .mshr_match        (mshr.s4_match),
    .mshr_waiter       (sched.mshr_waiter),
    .waiter_ahead      (s5_waiter),
    .poisoned          (mshr.s4_poisoned),
    .pf_free_ok        (mshr.s4_pf_free_ok),
    .pf_slice_room     (mshr.s4_pf_slice_room),
    .pf_part_room      (mshr.s4_pf_part_room),
    .pf_valid          (s4_pf_valid),
    .pf_kind           (s4_pf_kind),
    .pf_reason         (s4_pf_reason),
    .inject_prefetched (s4_inject.prefetched),
    .useful_hit        (s4_useful_hit)
);

// ============================================================================
// Data array bounds
// ============================================================================
bind mnd_data_array mnd_chk_formal_darray #(
    .MISS_WAIT_LIMIT(MISS_WAIT_LIMIT),
    .QUEUE_DEPTH    (HIT_QUEUE_DEPTH)
) u_chk_formal_darray (
    .clk             (clk),
    .rst_n           (rst_n),
    .hit_valid       (darray.hit_valid),
    .hit_inflight    (darray.hit.inflight),
    .done_valid      (darray.done_valid),
    .done_inflight   (darray.done_inflight),
    .refetch_valid   (u_requests.refetch_wanted_q),
    .refetch_inflight(INFLIGHT_W'(u_requests.refetch_request_q.mshr)),
    .miss_valid      (darray.miss_valid),
    .miss_ready      (darray.miss_ready),
    .arbiter_wait    (fill_wait_q),
    .release_pending (done_pending_q),
    .hit_nofill      (darray.hit.write & ~darray.hit.scrub & (&darray.hit.wdata.be)),
    .hit_set         (darray.hit.set),
    .hit_way         (darray.hit.way),
    .issue_read      ({|(bank_enable[1] & ~bank_write[1]), |(bank_enable[0] & ~bank_write[0])}),
    .issue_write     ({|bank_write[1], |bank_write[0]}),
    .issue_replace   ({iss_kind_q[1] == BANK_REPLACE, iss_kind_q[0] == BANK_REPLACE}),
    .issue_set       ({iss_q[1].set, iss_q[0].set}),
    .issue_way       ({iss_q[1].way, iss_q[0].way}),
    .issue_inflight  ({iss_q[1].inflight, iss_q[0].inflight}),
    .queue_count     (u_hit_queue.count_q),
    .queue_read      (u_hit_queue.g_body.read_pointer_q),
    .queue_write     (u_hit_queue.g_body.write_pointer_q),
    .queue_rows      (u_hit_queue.g_body.body_q),
    .queue_head      (hit_head.inflight),
    .issue_kind      ({iss_kind_q[1], iss_kind_q[0]}),
    .return_kind     ({ret_kind_q[1], ret_kind_q[0]}),
    .return_read     ({|ret_q[1].read_bank, |ret_q[0].read_bank}),
    .return_merge    ({|ret_q[1].merge_bank, |ret_q[0].merge_bank}),
    .return_inflight ({ret_q[1].inflight, ret_q[0].inflight})
);

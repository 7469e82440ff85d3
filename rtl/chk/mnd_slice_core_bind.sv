// ============================================================================
// mnd_slice_core_bind.sv : checker binds for the slice core
// ============================================================================

// ============================================================================
// Scheduler
// ============================================================================
bind mnd_slice_sched mnd_chk_sched #(
    .SLOTS      (SLOTS),
    .CLASS_SLOTS(CLASS_SLOTS),
    .WAIT_BOUND (64)
) u_chk_sched (
    .clk                 (clk),
    .rst_n               (rst_n),
    .init_done           (pipe.init_done),
    .arrival_valid       (arrival_valid),
    .arrival_slot_found  (arrival_slot_found),
    .arrival_class_onehot(arrival_class_onehot),
    .credit              (slice_req.credit),
    .issue_valid         (issue_valid),
    .issue_slot          (pipe.issue_slot),
    .bypass              (bypass),
    .issue_pick          (issue_pick),
    .take_valid          (rsp_credit.take_valid),
    .take_port           (rsp_credit.take_port),
    .take_read           (rsp_credit.take_read),
    .rd_space            (rsp_credit.rd_space),
    .wr_space            (rsp_credit.wr_space),
    .pick_onehot         (pick_onehot_q),
    .next_onehot         (next_onehot),
    .prefetch_issue      (prefetch_issue),
    .slot_state          (state_q),
    .held_count          ({8'(held_q[2]), 8'(held_q[1]), 8'(held_q[0])}),
    .queued_count        ({8'(queued_q[2]), 8'(queued_q[1]), 8'(queued_q[0])}),
    .slot_can_issue      (can_issue),
    .decide_valid        (pipe.decide_valid),
    .decide_slot         (pipe.decide_slot),
    .decide_replay       (pipe.decide_replay),
    .decide_park         (pipe.decide_park)
);

// Prefetch FIFO
bind mnd_slice_sched mnd_chk_sched_prefetch #(
    .ENTRIES(NUM_PORTS)
) u_chk_prefetch (
    .clk          (clk),
    .rst_n        (rst_n),
    .arrival_valid(slice_req.valid & slice_req.prefetch),
    .arrival_req  (slice_req.req),
    .head_issue   (prefetch_issue),
    .issue_req    (pipe.issue_req),
    .entry_valid  (u_prefetch.valid_q),
    .entry_req    (u_prefetch.req_q),
    .pf_credit    (slice_req.pf_credit),
    .pf_timeout   (pf_timeout),
    .pf_gen_held  (pf_gen_held)
);

// Injected operations keep valid and payload until accepted
bind mnd_slice_sched mnd_chk_valid_ready #(
    .WIDTH($bits(mnd_pkg::mnd_inject_t))
) u_chk_fixup_mshr (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (fixup_mshr.valid),
    .ready  (fixup_mshr.ready),
    .payload(fixup_mshr.op)
);

bind mnd_slice_sched mnd_chk_valid_ready #(
    .WIDTH($bits(mnd_pkg::mnd_inject_t))
) u_chk_fixup_darray (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (fixup_darray.valid),
    .ready  (fixup_darray.ready),
    .payload(fixup_darray.op)
);

bind mnd_slice_sched mnd_chk_valid_ready #(
    .WIDTH($bits(mnd_pkg::mnd_inject_t))
) u_chk_scrub (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (scrub.valid),
    .ready  (scrub.ready),
    .payload(scrub.op)
);

bind mnd_slice_sched mnd_chk_valid_ready #(
    .WIDTH($bits(mnd_pkg::mnd_inject_t))
) u_chk_maint (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (maint.valid),
    .ready  (maint.ready),
    .payload(maint.op)
);

bind mnd_slice_sched mnd_chk_valid_ready #(
    .WIDTH($bits(mnd_pkg::mnd_inject_t))
) u_chk_sweep (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (sweep.valid),
    .ready  (sweep.ready),
    .payload(sweep.op)
);

// One injected operation accepted per cycle
bind mnd_slice_sched mnd_chk_onehot #(
    .N         (5),
    .ALLOW_ZERO(1'b1)
) u_chk_inject_grant (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(1'b1),
    .bits (inject_grant)
);

// ============================================================================
// Lookup pipeline and in-flight table
// ============================================================================
bind mnd_lookup_pipe mnd_chk_lookup #(
    .NUM_WAYS        (NUM_WAYS),
    .INFLIGHT_ENTRIES(INFLIGHT_ENTRIES)
) u_chk_lookup (
    .clk           (clk),
    .rst_n         (rst_n),
    .s4_valid      (s4_valid),
    .s4_request    (s4_request),
    .s4_maint      (s4_op == mnd_pkg::OP_MAINT),
    .s4_maint_hold (s4_maint_hold),
    .s4_go         (s4_go),
    .s4_replay     (s4_replay),
    .s4_park       (s4_park),
    .s4_hit        (s4_hit),
    .s4_nofill     (s4_nofill),
    .s4_outcome    (s4_outcome),
    .s4_way        (s4_way),
    .s4_set        (s4_set),
    .s4_match      (s4_match),
    .s4_tags       (s4_tags),
    .s4_states     (s4_states),
    .s4_next_tags  (s4_next_tags),
    .s4_next_states(s4_next_states),
    .s4_way_mask   (s4_req.stamp.cfg.way_mask),
    .s4_part_en    (s4_req.stamp.part_en),
    .s4_part       (s4_req.stamp.part),
    .busy_ways     (inflight_busy_ways[NUM_WAYS-1:0]),
    .line_busy     (inflight_line_busy),
    .inflight_full (~u_inflight.free_any),
    .inflight_alloc(s5_inflight_alloc),
    .inflight_valid(u_inflight.valid_q),
    .inflight_line (u_inflight.line_q),
    .release_valid (darray.done_valid),
    .release_index (darray.done_inflight),
    .s5_valid      (s5_valid),
    .ser_valid     (ser.valid),
    .wack_valid    (wack.valid),
    .wack_ready    (wack.ready),
    .hit_valid     (darray.hit_valid),
    .hit_nofill    (s5_nofill),
    .hit_inflight  (darray.hit.inflight),
    .hit_set       (darray.hit.set),
    .hit_way       (darray.hit.way),
    .cmd_valid     (mshr.cmd_valid),
    .tag_write     (s5_valid),
    .init_done     (init_done),
    .s4_prefetch   (s4_prefetch),
    .s5_prefetch   (s5_pf_valid),
    .decide_valid  (sched.decide_valid),
    .rsp_give      (rsp_credit.give_valid),
    .ser_op        (ser.rec.op)
);

// Victim choice
bind mnd_lookup_pipe mnd_chk_onehot #(
    .N         (NUM_WAYS),
    .ALLOW_ZERO(1'b1)
) u_chk_victim_onehot (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(s4_valid),
    .bits (u_s4.victim_onehot)
);

// ============================================================================
// Data array
// ============================================================================
bind mnd_data_array mnd_chk_data_array #(
    .MISS_WAIT_BOUND (MISS_WAIT_LIMIT + 3),
    .INFLIGHT_ENTRIES(INFLIGHT_ENTRIES),
    .QUEUE_DEPTH     (HIT_QUEUE_DEPTH)
) u_chk_data_array (
    .clk(clk),
    .rst_n(rst_n),
    .hit_valid(darray.hit_valid),
    .hit_write(darray.hit.write),
    .hit_beats(darray.hit.beats),
    .hit_inflight(darray.hit.inflight),
    .hit_queue_push(hit_queue_push),
    .hit_queue_full(u_hit_queue.full),
    .hit_control_count(u_hit_queue.count_q),
    .hit_data_count(u_hit_data.u_count.count_q),
    .hit_control_valid(hit_head_valid),
    .hit_data_valid(u_hit_data.pop_valid),
    .miss_valid(darray.miss_valid),
    .miss_ready(darray.miss_ready),
    .miss_pair(darray.miss.set[0]),
    .vread_valid(darray.vread_valid),
    .vread_ready(darray.vread_ready),
    .vread_pair(darray.vread.set[0]),
    .rdata_valid(rdata.valid),
    .rdata_ready(rdata.ready),
    .out_load(out_load),
    .out_send(out_send),
    .out_last(out_last),
    .done_valid(darray.done_valid),
    .done_inflight(darray.done_inflight),
    .refetch_valid(u_requests.refetch_wanted_q),
    .refetch_inflight(INFLIGHT_W'(u_requests.refetch_request_q.mshr)),
    .merge_due(merge_due),
    .merge_issued({iss_next[1].kind == BANK_MERGE_WRITE, iss_next[0].kind == BANK_MERGE_WRITE}),
    .merge_dropped(store_refetch & merge_due),
    .merge_store({~ret_q[1].scrub, ~ret_q[0].scrub}),
    .merge_keep({merge_op[1].keep, merge_op[0].keep}),
    .merge_banks({merge_op[1].write_bank, merge_op[0].write_bank}),
    .merge_line_dirty({ret_q[1].dirty, ret_q[0].dirty}),
    .refetch_store(u_requests.refetch_request_q.dirty),
    .store_return({ret_kind_q[1] == BANK_HIT_WRITE, ret_kind_q[0] == BANK_HIT_WRITE}),
    .store_read_banks({ret_q[1].read_bank, ret_q[0].read_bank}),
    .store_full_banks({ret_q[1].write_bank, ret_q[0].write_bank})
);

bind mnd_data_array mnd_chk_valid_ready #(
    .WIDTH($bits(mnd_pkg::mnd_darray_miss_t))
) u_chk_miss (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (darray.miss_valid),
    .ready  (darray.miss_ready),
    .payload(darray.miss)
);

bind mnd_data_array mnd_chk_valid_ready #(
    .WIDTH($bits(mnd_pkg::mnd_darray_vread_t))
) u_chk_vread (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (darray.vread_valid),
    .ready  (darray.vread_ready),
    .payload(darray.vread)
);

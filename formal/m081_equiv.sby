# ============================================================================
# m081_equiv.sby : mutant m081 proved equal to the slice
# ============================================================================

# Mutant m081 against the full-size slice, whose interface ports become flat
# ports. The two copies are built by separate runs of Yosys, so that the names
# given to unnamed registers match between them. In each copy every register
# but wake_late_q, the S5 decision register s5_decide_valid and the slice's
# reset copies becomes a shared input (its Q) and a compared output (its D),
# so the miter holds from any common state, and each RAM macro is cut from
# both copies as the same free memory. The kept registers start at zero in
# both copies, so the slice starts in reset, and the reset may come again in
# any cycle. Undefined values are taken as zero in both. The control task
# frees s5_decide_valid from its reset as well and must find the difference.
# The copy of s4_line kept for the MSHR file's timing is exposed under its
# port's name and leaves its register behind with no reader, so each copy
# counts one register more.

[tasks]
proof
control

[options]
proof: mode prove
control: mode bmc
control: depth 3
control: expect fail

[engines]
proof: abc scorr -F 3; pdr
control: abc bmc3

[script]
exec -q -expect-return 0 -- yosys -ql gold.log gold.ys
exec -q -expect-return 0 -- yosys -ql gate.log gate.ys
read_rtlil gold.il
read_rtlil gate.il
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
prep -top miter

[file gold.ys]
read_slang --allow-toplevel-iface-ports --top mnd_slice mnd_pkg.sv mnd_cfg_if.sv mnd_darray_if.sv mnd_evt_if.sv mnd_inject_if.sv mnd_maint_if.sv mnd_mem_if.sv mnd_mshr_if.sv mnd_miss_wb_if.sv mnd_rdata_if.sv mnd_rsp_credit_if.sv mnd_sched_pipe_if.sv mnd_walk_if.sv mnd_ser_if.sv mnd_slice_req_if.sv mnd_wack_if.sv mnd_secded_pkg.sv mnd_onehot_to_bin.sv mnd_prio_enc.sv mnd_popcount.sv mnd_fifo_count.sv mnd_fifo.sv mnd_ram_fifo.sv mnd_rr_arb.sv mnd_reset_stage.sv mnd_age_matrix.sv mnd_secded_enc.sv mnd_secded_dec.sv mnd_secded_row_dec.sv mnd_ram_1rw.sv mnd_ram_1r1w.sv mnd_sched_pick.sv mnd_sched_probe.sv mnd_sched_prefetch.sv mnd_fv_macro_cuts.sv mnd_slice_sched.sv mnd_tag_store.sv mnd_inflight_table.sv mnd_refetch_targets.sv mnd_victim_select.sv mnd_lookup_maint.sv mnd_lookup_s4.sv mnd_lookup_read.sv mnd_lookup_pipe.sv mnd_data_bank.sv mnd_darray_store_rows.sv mnd_darray_requests.sv mnd_darray_errors.sv mnd_data_array.sv mnd_mshr_buffer.sv mnd_mshr_targets.sv mnd_mshr_lookup.sv mnd_mshr_lineout.sv mnd_mshr_fixup.sv mnd_mshr_file.sv mnd_poison_table.sv mnd_write_slots.sv mnd_writeback.sv mnd_slice_rsp.sv mnd_err_merge.sv mnd_slice_walker.sv mnd_stash_sweep.sv mnd_slice.sv
prep -top mnd_slice
memory_map
opt_clean
dffunmap
flatten
expose -evert t:fakeram7_* t:fakeregfile_* %u
splitnets -driver
autoname
proof: expose -evert-dff t:$dff w:u_sched.wake_late_q w:u_pipe.s5_decide_valid w:u_reset.stage_n_q* %u %u %ci1:+$dff[Q] t:$dff %i %d
control: expose -evert-dff t:$dff w:u_sched.wake_late_q w:u_reset.stage_n_q* %u %ci1:+$dff[Q] t:$dff %i %d
opt_clean
proof: select -assert-count 4 t:$dff
control: select -assert-count 3 t:$dff
setundef -init -zero t:$dff
techmap t:$shiftx
setundef -zero
opt_clean
rename -hide w:* c:*
rename mnd_slice gold
write_rtlil gold.il

[file gate.ys]
read_slang --allow-toplevel-iface-ports --top mnd_slice mnd_pkg.sv mnd_cfg_if.sv mnd_darray_if.sv mnd_evt_if.sv mnd_inject_if.sv mnd_maint_if.sv mnd_mem_if.sv mnd_mshr_if.sv mnd_miss_wb_if.sv mnd_rdata_if.sv mnd_rsp_credit_if.sv mnd_sched_pipe_if.sv mnd_walk_if.sv mnd_ser_if.sv mnd_slice_req_if.sv mnd_wack_if.sv mnd_secded_pkg.sv mnd_onehot_to_bin.sv mnd_prio_enc.sv mnd_popcount.sv mnd_fifo_count.sv mnd_fifo.sv mnd_ram_fifo.sv mnd_rr_arb.sv mnd_reset_stage.sv mnd_age_matrix.sv mnd_secded_enc.sv mnd_secded_dec.sv mnd_secded_row_dec.sv mnd_ram_1rw.sv mnd_ram_1r1w.sv mnd_sched_pick.sv mnd_sched_probe.sv mnd_sched_prefetch.sv mnd_fv_macro_cuts.sv mutant/mnd_slice_sched.sv mnd_tag_store.sv mnd_inflight_table.sv mnd_refetch_targets.sv mnd_victim_select.sv mnd_lookup_maint.sv mnd_lookup_s4.sv mnd_lookup_read.sv mnd_lookup_pipe.sv mnd_data_bank.sv mnd_darray_store_rows.sv mnd_darray_requests.sv mnd_darray_errors.sv mnd_data_array.sv mnd_mshr_buffer.sv mnd_mshr_targets.sv mnd_mshr_lookup.sv mnd_mshr_lineout.sv mnd_mshr_fixup.sv mnd_mshr_file.sv mnd_poison_table.sv mnd_write_slots.sv mnd_writeback.sv mnd_slice_rsp.sv mnd_err_merge.sv mnd_slice_walker.sv mnd_stash_sweep.sv mnd_slice.sv
prep -top mnd_slice
memory_map
opt_clean
dffunmap
flatten
expose -evert t:fakeram7_* t:fakeregfile_* %u
splitnets -driver
autoname
proof: expose -evert-dff t:$dff w:u_sched.wake_late_q w:u_pipe.s5_decide_valid w:u_reset.stage_n_q* %u %u %ci1:+$dff[Q] t:$dff %i %d
control: expose -evert-dff t:$dff w:u_sched.wake_late_q w:u_reset.stage_n_q* %u %ci1:+$dff[Q] t:$dff %i %d
opt_clean
proof: select -assert-count 4 t:$dff
control: select -assert-count 3 t:$dff
setundef -init -zero t:$dff
techmap t:$shiftx
setundef -zero
opt_clean
rename -hide w:* c:*
rename mnd_slice gate
write_rtlil gate.il

[files]
rtl/pkg/mnd_pkg.sv
rtl/if/mnd_cfg_if.sv
rtl/if/mnd_darray_if.sv
rtl/if/mnd_evt_if.sv
rtl/if/mnd_inject_if.sv
rtl/if/mnd_maint_if.sv
rtl/if/mnd_mem_if.sv
rtl/if/mnd_mshr_if.sv
rtl/if/mnd_miss_wb_if.sv
rtl/if/mnd_rdata_if.sv
rtl/if/mnd_rsp_credit_if.sv
rtl/if/mnd_sched_pipe_if.sv
rtl/if/mnd_walk_if.sv
rtl/if/mnd_ser_if.sv
rtl/if/mnd_slice_req_if.sv
rtl/if/mnd_wack_if.sv
rtl/common/mnd_secded_pkg.sv
rtl/common/mnd_onehot_to_bin.sv
rtl/common/mnd_prio_enc.sv
rtl/common/mnd_popcount.sv
rtl/common/mnd_fifo_count.sv
rtl/common/mnd_fifo.sv
rtl/common/mnd_ram_fifo.sv
rtl/common/mnd_rr_arb.sv
rtl/common/mnd_reset_stage.sv
rtl/common/mnd_age_matrix.sv
rtl/common/mnd_secded_enc.sv
rtl/common/mnd_secded_dec.sv
rtl/common/mnd_secded_row_dec.sv
rtl/ram/mnd_ram_1rw.sv
rtl/ram/mnd_ram_1r1w.sv
rtl/slice/mnd_sched_pick.sv
rtl/slice/mnd_sched_probe.sv
rtl/slice/mnd_sched_prefetch.sv
rtl/slice/mnd_slice_sched.sv
rtl/slice/mnd_tag_store.sv
rtl/slice/mnd_inflight_table.sv
rtl/slice/mnd_refetch_targets.sv
rtl/slice/mnd_victim_select.sv
rtl/slice/mnd_lookup_maint.sv
rtl/slice/mnd_lookup_s4.sv
rtl/slice/mnd_lookup_read.sv
rtl/slice/mnd_lookup_pipe.sv
rtl/slice/mnd_data_bank.sv
rtl/slice/mnd_darray_store_rows.sv
rtl/slice/mnd_darray_requests.sv
rtl/slice/mnd_darray_errors.sv
rtl/slice/mnd_data_array.sv
rtl/slice/mnd_mshr_buffer.sv
rtl/slice/mnd_mshr_targets.sv
rtl/slice/mnd_mshr_lookup.sv
rtl/slice/mnd_mshr_lineout.sv
rtl/slice/mnd_mshr_fixup.sv
rtl/slice/mnd_mshr_file.sv
rtl/slice/mnd_poison_table.sv
rtl/slice/mnd_write_slots.sv
rtl/slice/mnd_writeback.sv
rtl/slice/mnd_slice_rsp.sv
rtl/slice/mnd_err_merge.sv
rtl/slice/mnd_slice_walker.sv
rtl/slice/mnd_stash_sweep.sv
rtl/slice/mnd_slice.sv
formal/mnd_fv_macro_cuts.sv
mutant/mnd_slice_sched.sv ${MUTANT_DIR}/mnd_slice_sched.sv

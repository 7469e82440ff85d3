# ============================================================================
# m132_equiv.sby : mutant m132 proved equal to the lookup pipeline
# ============================================================================

# Mutant m132 against the full-size lookup pipeline, whose interface ports
# become flat ports. The two copies are built by separate runs of Yosys, so
# that the names given to unnamed registers match between them. In each copy
# every register but s4_row_error_q and s4_valid becomes a shared input (its
# Q) and a compared output (its D), so the miter holds from any common state,
# and each tag store macro is cut from both copies as the same free memory.
# The kept registers start equal in both copies and may be reset in any cycle,
# and undefined values are taken as zero in both. The control task frees
# s4_valid from its reset as well and must find the difference. The copy of
# s4_line kept for the MSHR file's timing is exposed under its port's name and
# leaves its register behind with no reader, so each copy counts one register
# more.

[tasks]
proof
control

[options]
proof: mode prove
control: mode bmc
control: depth 3
control: expect fail

[engines]
proof: abc pdr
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
read_slang --allow-toplevel-iface-ports --top mnd_lookup_pipe mnd_pkg.sv mnd_secded_pkg.sv mnd_cfg_if.sv mnd_darray_if.sv mnd_inject_if.sv mnd_mshr_if.sv mnd_rsp_credit_if.sv mnd_ser_if.sv mnd_wack_if.sv mnd_sched_pipe_if.sv mnd_walk_if.sv mnd_onehot_to_bin.sv mnd_prio_enc.sv mnd_popcount.sv mnd_rr_arb.sv mnd_age_matrix.sv mnd_secded_enc.sv mnd_secded_dec.sv mnd_secded_row_dec.sv mnd_ram_1rw.sv mnd_ram_1r1w.sv mnd_fv_macro_cuts.sv mnd_tag_store.sv mnd_inflight_table.sv mnd_refetch_targets.sv mnd_victim_select.sv mnd_lookup_maint.sv mnd_lookup_s4.sv mnd_lookup_read.sv mnd_lookup_pipe.sv
prep -top mnd_lookup_pipe
memory_map
opt_clean
dffunmap
flatten
expose -evert t:fakeram7_* t:fakeregfile_* %u
splitnets -driver
autoname
proof: expose -evert-dff t:$dff w:s4_row_error_q w:s4_valid %u %ci1:+$dff[Q] t:$dff %i %d
control: expose -evert-dff t:$dff w:s4_row_error_q %ci1:+$dff[Q] t:$dff %i %d
opt_clean
proof: select -assert-count 3 t:$dff
control: select -assert-count 2 t:$dff
setundef -init -zero t:$dff
techmap t:$shiftx
setundef -zero
opt_clean
rename -hide w:* c:*
rename mnd_lookup_pipe gold
write_rtlil gold.il

[file gate.ys]
read_slang --allow-toplevel-iface-ports --top mnd_lookup_pipe mnd_pkg.sv mnd_secded_pkg.sv mnd_cfg_if.sv mnd_darray_if.sv mnd_inject_if.sv mnd_mshr_if.sv mnd_rsp_credit_if.sv mnd_ser_if.sv mnd_wack_if.sv mnd_sched_pipe_if.sv mnd_walk_if.sv mnd_onehot_to_bin.sv mnd_prio_enc.sv mnd_popcount.sv mnd_rr_arb.sv mnd_age_matrix.sv mnd_secded_enc.sv mnd_secded_dec.sv mnd_secded_row_dec.sv mnd_ram_1rw.sv mnd_ram_1r1w.sv mnd_fv_macro_cuts.sv mnd_tag_store.sv mnd_inflight_table.sv mnd_refetch_targets.sv mnd_victim_select.sv mnd_lookup_maint.sv mnd_lookup_s4.sv mnd_lookup_read.sv mutant/mnd_lookup_pipe.sv
prep -top mnd_lookup_pipe
memory_map
opt_clean
dffunmap
flatten
expose -evert t:fakeram7_* t:fakeregfile_* %u
splitnets -driver
autoname
proof: expose -evert-dff t:$dff w:s4_row_error_q w:s4_valid %u %ci1:+$dff[Q] t:$dff %i %d
control: expose -evert-dff t:$dff w:s4_row_error_q %ci1:+$dff[Q] t:$dff %i %d
opt_clean
proof: select -assert-count 3 t:$dff
control: select -assert-count 2 t:$dff
setundef -init -zero t:$dff
techmap t:$shiftx
setundef -zero
opt_clean
rename -hide w:* c:*
rename mnd_lookup_pipe gate
write_rtlil gate.il

[files]
rtl/pkg/mnd_pkg.sv
rtl/common/mnd_secded_pkg.sv
rtl/if/mnd_cfg_if.sv
rtl/if/mnd_darray_if.sv
rtl/if/mnd_inject_if.sv
rtl/if/mnd_mshr_if.sv
rtl/if/mnd_rsp_credit_if.sv
rtl/if/mnd_ser_if.sv
rtl/if/mnd_wack_if.sv
rtl/if/mnd_sched_pipe_if.sv
rtl/if/mnd_walk_if.sv
rtl/common/mnd_onehot_to_bin.sv
rtl/common/mnd_prio_enc.sv
rtl/common/mnd_popcount.sv
rtl/common/mnd_rr_arb.sv
rtl/common/mnd_age_matrix.sv
rtl/common/mnd_secded_enc.sv
rtl/common/mnd_secded_dec.sv
rtl/common/mnd_secded_row_dec.sv
rtl/ram/mnd_ram_1rw.sv
rtl/ram/mnd_ram_1r1w.sv
rtl/slice/mnd_tag_store.sv
rtl/slice/mnd_inflight_table.sv
rtl/slice/mnd_refetch_targets.sv
rtl/slice/mnd_victim_select.sv
rtl/slice/mnd_lookup_maint.sv
rtl/slice/mnd_lookup_s4.sv
rtl/slice/mnd_lookup_read.sv
rtl/slice/mnd_lookup_pipe.sv
formal/mnd_fv_macro_cuts.sv
mutant/mnd_lookup_pipe.sv ${MUTANT_DIR}/mnd_lookup_pipe.sv

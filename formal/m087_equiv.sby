# ============================================================================
# m087_equiv.sby : mutant m087 proved equal to the MSHR file
# ============================================================================

# The MSHR file and its mutated copy at 4 entries, given flat ports by a
# harness. Every register but poisoned_q becomes a shared input (its Q) and a
# compared output (its D), so only poisoned_q and the harness's own registers
# keep a reset.
# The control task drops the write-back unit's read assumption and must find
# the difference.

[tasks]
proof
control

[options]
mode prove
control: expect fail

[engines]
abc pdr

[script]
proof: read_slang --top mnd_fv_mshr_ports mnd_pkg.sv mnd_secded_pkg.sv mnd_darray_if.sv mnd_inject_if.sv mnd_mshr_if.sv mnd_miss_wb_if.sv mnd_rdata_if.sv mnd_onehot_to_bin.sv mnd_prio_enc.sv mnd_fifo_count.sv mnd_fifo.sv mnd_rr_arb.sv mnd_age_matrix.sv mnd_popcount.sv mnd_ram_1r1w.sv mnd_secded_enc.sv mnd_secded_dec.sv mnd_secded_row_dec.sv mnd_mshr_buffer.sv mnd_mshr_targets.sv mnd_mshr_lookup.sv mnd_mshr_lineout.sv mnd_mshr_fixup.sv mnd_mshr_file.sv mnd_fv_mshr_ports.sv
control: read_slang --top mnd_fv_mshr_ports -G SLICE_INPUTS=0 mnd_pkg.sv mnd_secded_pkg.sv mnd_darray_if.sv mnd_inject_if.sv mnd_mshr_if.sv mnd_miss_wb_if.sv mnd_rdata_if.sv mnd_onehot_to_bin.sv mnd_prio_enc.sv mnd_fifo_count.sv mnd_fifo.sv mnd_rr_arb.sv mnd_age_matrix.sv mnd_popcount.sv mnd_ram_1r1w.sv mnd_secded_enc.sv mnd_secded_dec.sv mnd_secded_row_dec.sv mnd_mshr_buffer.sv mnd_mshr_targets.sv mnd_mshr_lookup.sv mnd_mshr_lineout.sv mnd_mshr_fixup.sv mnd_mshr_file.sv mnd_fv_mshr_ports.sv
prep -top mnd_fv_mshr_ports
memory_map
opt_clean
dffunmap
flatten
splitnets -driver
autoname
expose -evert-dff t:$dff w:u_mshr.poisoned_q w:requested_q w:start_q %u %u %ci1:+$dff[Q] t:$dff %i %d
opt_clean
rename -hide w:* c:*
rename mnd_fv_mshr_ports gold
design -stash gold
proof: read_slang --top mnd_fv_mshr_ports mnd_pkg.sv mnd_secded_pkg.sv mnd_darray_if.sv mnd_inject_if.sv mnd_mshr_if.sv mnd_miss_wb_if.sv mnd_rdata_if.sv mnd_onehot_to_bin.sv mnd_prio_enc.sv mnd_fifo_count.sv mnd_fifo.sv mnd_rr_arb.sv mnd_age_matrix.sv mnd_popcount.sv mnd_ram_1r1w.sv mnd_secded_enc.sv mnd_secded_dec.sv mnd_secded_row_dec.sv mnd_mshr_buffer.sv mnd_mshr_targets.sv mnd_mshr_lookup.sv mnd_mshr_lineout.sv mnd_mshr_fixup.sv mutant/mnd_mshr_file.sv mnd_fv_mshr_ports.sv
control: read_slang --top mnd_fv_mshr_ports -G SLICE_INPUTS=0 mnd_pkg.sv mnd_secded_pkg.sv mnd_darray_if.sv mnd_inject_if.sv mnd_mshr_if.sv mnd_miss_wb_if.sv mnd_rdata_if.sv mnd_onehot_to_bin.sv mnd_prio_enc.sv mnd_fifo_count.sv mnd_fifo.sv mnd_rr_arb.sv mnd_age_matrix.sv mnd_popcount.sv mnd_ram_1r1w.sv mnd_secded_enc.sv mnd_secded_dec.sv mnd_secded_row_dec.sv mnd_mshr_buffer.sv mnd_mshr_targets.sv mnd_mshr_lookup.sv mnd_mshr_lineout.sv mnd_mshr_fixup.sv mutant/mnd_mshr_file.sv mnd_fv_mshr_ports.sv
prep -top mnd_fv_mshr_ports
memory_map
opt_clean
dffunmap
flatten
splitnets -driver
autoname
expose -evert-dff t:$dff w:u_mshr.poisoned_q w:requested_q w:start_q %u %u %ci1:+$dff[Q] t:$dff %i %d
opt_clean
rename -hide w:* c:*
rename mnd_fv_mshr_ports gate
design -copy-from gold -as gold gold
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
select -assert-max 6 t:$dff
proof: select -assert-count 4 t:$dff r:WIDTH=4 %i
control: select -assert-count 2 t:$dff r:WIDTH=4 %i
prep -top miter

[files]
rtl/pkg/mnd_pkg.sv
rtl/common/mnd_secded_pkg.sv
rtl/if/mnd_darray_if.sv
rtl/if/mnd_inject_if.sv
rtl/if/mnd_mshr_if.sv
rtl/if/mnd_miss_wb_if.sv
rtl/if/mnd_rdata_if.sv
rtl/common/mnd_onehot_to_bin.sv
rtl/common/mnd_prio_enc.sv
rtl/common/mnd_fifo_count.sv
rtl/common/mnd_fifo.sv
rtl/common/mnd_rr_arb.sv
rtl/common/mnd_age_matrix.sv
rtl/common/mnd_popcount.sv
rtl/ram/mnd_ram_1r1w.sv
rtl/common/mnd_secded_enc.sv
rtl/common/mnd_secded_dec.sv
rtl/common/mnd_secded_row_dec.sv
rtl/slice/mnd_mshr_buffer.sv
rtl/slice/mnd_mshr_targets.sv
rtl/slice/mnd_mshr_lookup.sv
rtl/slice/mnd_mshr_lineout.sv
rtl/slice/mnd_mshr_fixup.sv
rtl/slice/mnd_mshr_file.sv
formal/mnd_fv_mshr_ports.sv
mutant/mnd_mshr_file.sv ${MUTANT_DIR}/mnd_mshr_file.sv

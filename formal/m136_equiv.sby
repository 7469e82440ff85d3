# ============================================================================
# m136_equiv.sby : mutant m136 proved equal to the write-back unit
# ============================================================================

# Mutant m136 against the full-size write-back unit, whose interface ports
# become flat ports. The two copies are built by separate runs of Yosys, so
# that the names given to unnamed registers match between them. In each copy
# every register but taken_slot_q and taken_entry_q becomes a shared input
# (its Q) and a compared output (its D), so the miter holds from any common
# state, and the victim buffer is read through the proof model of its macro.
# The kept registers start equal in both copies and may be reset in any cycle,
# and undefined values are taken as zero in both. The control task frees
# taken_entry_q from its reset as well and must find the difference.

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
read_slang --allow-toplevel-iface-ports --top mnd_writeback mnd_pkg.sv mnd_secded_pkg.sv mnd_mem_if.sv mnd_darray_if.sv mnd_miss_wb_if.sv mnd_onehot_to_bin.sv mnd_prio_enc.sv mnd_fifo_count.sv mnd_fifo.sv mnd_rr_arb.sv mnd_age_matrix.sv mnd_popcount.sv mnd_ram_1r1w.sv mnd_fv_regfile_32x46.sv mnd_secded_enc.sv mnd_secded_dec.sv mnd_secded_row_dec.sv mnd_poison_table.sv mnd_write_slots.sv mnd_writeback.sv
prep -top mnd_writeback
memory_map
opt_clean
dffunmap
flatten
splitnets -driver
autoname
proof: expose -evert-dff t:$dff w:taken_slot_q w:taken_entry_q %u %ci1:+$dff[Q] t:$dff %i %d
control: expose -evert-dff t:$dff w:taken_slot_q %ci1:+$dff[Q] t:$dff %i %d
opt_clean
proof: select -assert-count 2 t:$dff
control: select -assert-count 1 t:$dff
setundef -init -zero t:$dff
techmap t:$shiftx
setundef -zero
opt_clean
rename -hide w:* c:*
rename mnd_writeback gold
write_rtlil gold.il

[file gate.ys]
read_slang --allow-toplevel-iface-ports --top mnd_writeback mnd_pkg.sv mnd_secded_pkg.sv mnd_mem_if.sv mnd_darray_if.sv mnd_miss_wb_if.sv mnd_onehot_to_bin.sv mnd_prio_enc.sv mnd_fifo_count.sv mnd_fifo.sv mnd_rr_arb.sv mnd_age_matrix.sv mnd_popcount.sv mnd_ram_1r1w.sv mnd_fv_regfile_32x46.sv mnd_secded_enc.sv mnd_secded_dec.sv mnd_secded_row_dec.sv mnd_poison_table.sv mnd_write_slots.sv mutant/mnd_writeback.sv
prep -top mnd_writeback
memory_map
opt_clean
dffunmap
flatten
splitnets -driver
autoname
proof: expose -evert-dff t:$dff w:taken_slot_q w:taken_entry_q %u %ci1:+$dff[Q] t:$dff %i %d
control: expose -evert-dff t:$dff w:taken_slot_q %ci1:+$dff[Q] t:$dff %i %d
opt_clean
proof: select -assert-count 2 t:$dff
control: select -assert-count 1 t:$dff
setundef -init -zero t:$dff
techmap t:$shiftx
setundef -zero
opt_clean
rename -hide w:* c:*
rename mnd_writeback gate
write_rtlil gate.il

[files]
rtl/pkg/mnd_pkg.sv
rtl/common/mnd_secded_pkg.sv
rtl/if/mnd_mem_if.sv
rtl/if/mnd_darray_if.sv
rtl/if/mnd_miss_wb_if.sv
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
rtl/slice/mnd_poison_table.sv
rtl/slice/mnd_write_slots.sv
rtl/slice/mnd_writeback.sv
formal/mnd_fv_regfile_32x46.sv
mutant/mnd_writeback.sv ${MUTANT_DIR}/mnd_writeback.sv

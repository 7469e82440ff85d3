# ============================================================================
# m111_equiv.sby : mutant m111 proved equal to the read reorder buffer
# ============================================================================

# Mutant m111 against the full-size reorder buffer. The two copies are built
# by separate runs of Yosys, so that the names given to unnamed registers
# match between them. In each copy every register but promote_match_q and
# busy_q becomes a shared input (its Q) and a compared output (its D), so the
# miter holds from any common state, and each line data macro is cut from both
# copies as the same free memory. The kept registers start equal in both
# copies and may be reset in any cycle, and undefined values are taken as zero
# in both. The control task frees busy_q from its reset as well and must find
# the difference.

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
read_slang --allow-toplevel-iface-ports --top mnd_pa_rob mnd_pkg.sv mnd_onehot_to_bin.sv mnd_prio_enc.sv mnd_rr_arb.sv mnd_fifo_count.sv mnd_fifo.sv mnd_ram_1r1w.sv mnd_fv_macro_cuts.sv mnd_pa_step.sv mnd_pa_rob.sv
prep -top mnd_pa_rob
memory_map
opt_clean
dffunmap
flatten
expose -evert t:fakeram7_* t:fakeregfile_* %u
splitnets -driver
autoname
proof: expose -evert-dff t:$dff w:promote_match_q w:busy_q* %u %ci1:+$dff[Q] t:$dff %i %d
control: expose -evert-dff t:$dff w:promote_match_q %ci1:+$dff[Q] t:$dff %i %d
opt_clean
proof: select -assert-count 65 t:$dff
control: select -assert-count 1 t:$dff
setundef -init -zero t:$dff
techmap t:$shiftx
setundef -zero
opt_clean
rename -hide w:* c:*
rename mnd_pa_rob gold
write_rtlil gold.il

[file gate.ys]
read_slang --allow-toplevel-iface-ports --top mnd_pa_rob mnd_pkg.sv mnd_onehot_to_bin.sv mnd_prio_enc.sv mnd_rr_arb.sv mnd_fifo_count.sv mnd_fifo.sv mnd_ram_1r1w.sv mnd_fv_macro_cuts.sv mnd_pa_step.sv mutant/mnd_pa_rob.sv
prep -top mnd_pa_rob
memory_map
opt_clean
dffunmap
flatten
expose -evert t:fakeram7_* t:fakeregfile_* %u
splitnets -driver
autoname
proof: expose -evert-dff t:$dff w:promote_match_q w:busy_q* %u %ci1:+$dff[Q] t:$dff %i %d
control: expose -evert-dff t:$dff w:promote_match_q %ci1:+$dff[Q] t:$dff %i %d
opt_clean
proof: select -assert-count 65 t:$dff
control: select -assert-count 1 t:$dff
setundef -init -zero t:$dff
techmap t:$shiftx
setundef -zero
opt_clean
rename -hide w:* c:*
rename mnd_pa_rob gate
write_rtlil gate.il

[files]
rtl/pkg/mnd_pkg.sv
rtl/common/mnd_onehot_to_bin.sv
rtl/common/mnd_prio_enc.sv
rtl/common/mnd_rr_arb.sv
rtl/common/mnd_fifo_count.sv
rtl/common/mnd_fifo.sv
rtl/ram/mnd_ram_1r1w.sv
rtl/front/mnd_pa_step.sv
rtl/front/mnd_pa_rob.sv
formal/mnd_fv_macro_cuts.sv
mutant/mnd_pa_rob.sv ${MUTANT_DIR}/mnd_pa_rob.sv

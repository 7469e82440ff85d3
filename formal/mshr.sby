# ============================================================================
# mshr.sby : MSHR ownership, completion and S4 answers, prefetch entries
# ============================================================================

[tasks]
proof
cover

[options]
proof: mode bmc
cover: mode cover
depth 20

[engines]
proof: abc bmc3
cover: smtbmc boolector

[script]
read_slang --top mnd_fv_miss -G CHECK_ANSWERS=0 -G CHECK_ORDER=0 -G PREFETCH=1 mnd_pkg.sv mnd_darray_if.sv mnd_inject_if.sv mnd_mem_if.sv mnd_mshr_if.sv mnd_miss_wb_if.sv mnd_rdata_if.sv mnd_onehot_to_bin.sv mnd_prio_enc.sv mnd_fifo_count.sv mnd_fifo.sv mnd_rr_arb.sv mnd_age_matrix.sv mnd_popcount.sv mnd_ram_1r1w.sv mnd_mshr_buffer.sv mnd_mshr_targets.sv mnd_mshr_lookup.sv mnd_mshr_lineout.sv mnd_mshr_fixup.sv mnd_mshr_file.sv mnd_secded_pkg.sv mnd_secded_enc.sv mnd_secded_dec.sv mnd_secded_row_dec.sv mnd_poison_table.sv mnd_write_slots.sv mnd_writeback.sv mnd_fv_mshr_props.sv mnd_fv_answer_props.sv mnd_fv_order_props.sv mnd_fv_miss.sv
prep -top mnd_fv_miss
cutpoint w:*u_line_buffer.rdata w:*u_fill_bank.rdata w:*u_victim_buffer.rdata

[files]
rtl/pkg/mnd_pkg.sv
rtl/if/mnd_darray_if.sv
rtl/if/mnd_inject_if.sv
rtl/if/mnd_mem_if.sv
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
rtl/slice/mnd_mshr_buffer.sv
rtl/slice/mnd_mshr_targets.sv
rtl/slice/mnd_mshr_lookup.sv
rtl/slice/mnd_mshr_lineout.sv
rtl/slice/mnd_mshr_fixup.sv
rtl/slice/mnd_mshr_file.sv
rtl/common/mnd_secded_pkg.sv
rtl/common/mnd_secded_enc.sv
rtl/common/mnd_secded_dec.sv
rtl/common/mnd_secded_row_dec.sv
rtl/slice/mnd_poison_table.sv
rtl/slice/mnd_write_slots.sv
rtl/slice/mnd_writeback.sv
formal/mnd_fv_mshr_props.sv
formal/mnd_fv_answer_props.sv
formal/mnd_fv_order_props.sv
formal/mnd_fv_miss.sv

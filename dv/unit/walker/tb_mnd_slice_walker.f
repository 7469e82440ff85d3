rtl/pkg/mnd_pkg.sv
rtl/if/mnd_inject_if.sv
rtl/if/mnd_maint_if.sv
rtl/if/mnd_walk_if.sv
rtl/common/mnd_onehot_to_bin.sv
rtl/common/mnd_prio_enc.sv
rtl/common/mnd_fifo_count.sv
rtl/common/mnd_fifo.sv
rtl/common/mnd_rr_arb.sv
rtl/common/mnd_age_matrix.sv
rtl/slice/mnd_slice_walker.sv
rtl/chk/mnd_chk_reset_window.sv
rtl/chk/mnd_chk_valid_ready.sv
rtl/chk/mnd_chk_fifo.sv
rtl/chk/mnd_chk_onehot.sv
rtl/chk/mnd_common_bind.sv
rtl/chk/mnd_chk_walker.sv
rtl/chk/mnd_walker_bind.sv
dv/unit/walker/tb_mnd_slice_walker.sv

rtl/pkg/mnd_pkg.sv
rtl/if/mnd_inject_if.sv
rtl/slice/mnd_stash_sweep.sv
rtl/chk/mnd_chk_reset_window.sv
rtl/chk/mnd_chk_stash_sweep.sv
rtl/chk/mnd_stash_bind.sv
dv/unit/sweep/tb_mnd_stash_sweep.sv

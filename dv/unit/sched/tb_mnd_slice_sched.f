-f dv/unit/lookup/slice_core.f
rtl/slice/mnd_sched_prefetch.sv
rtl/chk/mnd_chk_sched_prefetch.sv
dv/unit/sched/tb_mnd_slice_sched.sv

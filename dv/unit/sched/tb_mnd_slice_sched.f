-f dv/unit/lookup/slice_core.f
dv/unit/sched/tb_mnd_slice_sched.sv

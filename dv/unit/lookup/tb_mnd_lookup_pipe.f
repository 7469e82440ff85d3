-f dv/unit/lookup/slice_core.f
dv/unit/lookup/tb_mnd_lookup_pipe.sv

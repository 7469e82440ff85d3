-f dv/unit/lookup/slice_core.f
dv/unit/lookup/tb_lookup_prefetch.sv

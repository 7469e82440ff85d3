-f dv/unit/lookup/slice_core.f
dv/unit/lookup/tb_lookup_s4_refetch.sv

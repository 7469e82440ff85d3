-f dv/unit/lookup/slice_core.f
dv/unit/darray/tb_mnd_data_array.sv

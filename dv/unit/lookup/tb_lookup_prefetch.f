-f dv/unit/lookup/slice_core.f
dv/inject/mnd_inject_pkg.sv
dv/inject/mnd_macro_tap_1rw.sv
dv/inject/mnd_macro_tap_1r1w.sv
dv/inject/mnd_macro_bind.sv
dv/unit/lookup/tb_lookup_prefetch.sv

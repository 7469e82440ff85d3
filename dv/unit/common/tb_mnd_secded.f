rtl/common/mnd_secded_pkg.sv
rtl/common/mnd_secded_enc.sv
rtl/common/mnd_secded_dec.sv
dv/unit/common/mnd_secded_harness.sv
dv/unit/common/tb_mnd_secded.sv

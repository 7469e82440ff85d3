rtl/common/mnd_onehot_to_bin.sv
rtl/common/mnd_prio_enc.sv
rtl/common/mnd_popcount.sv
dv/unit/common/mnd_bitops_harness.sv
dv/unit/common/tb_mnd_bitops.sv

rtl/ram/mnd_ram_1r1w.sv
dv/models/fakeregfile_128x64.sv
dv/models/fakeregfile_32x46.sv
dv/models/fakeregfile_64x64.sv
dv/models/mnd_model_sram_1r1w.sv
dv/unit/common/mnd_ram_1r1w_harness.sv
dv/unit/common/tb_mnd_ram_1r1w.sv

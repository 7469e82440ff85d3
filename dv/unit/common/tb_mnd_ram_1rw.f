rtl/ram/mnd_ram_1rw.sv
dv/models/fakeram7_128x64.sv
dv/models/fakeram7_2048x39.sv
dv/models/fakeram7_256x256.sv
dv/models/fakeram7_256x32.sv
dv/models/fakeram7_256x34.sv
dv/models/fakeram7_64x21.sv
dv/models/fakeram7_64x25.sv
dv/models/fakeram7_64x256.sv
dv/models/fakeram7_64x28.sv
dv/models/mnd_model_sram_1rw.sv
dv/unit/common/mnd_ram_1rw_harness.sv
dv/unit/common/tb_mnd_ram_1rw.sv

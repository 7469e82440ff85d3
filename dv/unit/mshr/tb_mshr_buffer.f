rtl/pkg/mnd_pkg.sv
rtl/ram/mnd_ram_1r1w.sv
dv/models/mnd_model_sram_1r1w.sv
dv/models/fakeregfile_128x64.sv
dv/models/fakeregfile_64x64.sv
dv/models/fakeregfile_32x46.sv
rtl/common/mnd_secded_pkg.sv
rtl/common/mnd_secded_enc.sv
rtl/common/mnd_secded_dec.sv
rtl/common/mnd_secded_row_dec.sv
rtl/slice/mnd_mshr_buffer.sv
dv/unit/mshr/tb_mshr_buffer.sv

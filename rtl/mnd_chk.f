rtl/chk/mnd_chk_valid_ready.sv
rtl/chk/mnd_chk_fifo.sv
rtl/chk/mnd_chk_onehot.sv
rtl/chk/mnd_common_bind.sv

rtl/bfh_pkg.sv
rtl/common/bfh_ram_sp.sv
rtl/units/bfh_aes_sbox.sv
rtl/units/bfh_aes_key_step.sv
rtl/units/bfh_aes_mix.sv
rtl/units/bfh_key_aes.sv
rtl/units/bfh_gf_serial.sv
rtl/common/bfh_fifo.sv
rtl/units/bfh_key_store.sv
dv/unit/key_store/tb_key_store.sv

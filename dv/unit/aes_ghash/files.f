rtl/bfh_pkg.sv
rtl/common/bfh_fifo.sv
rtl/units/bfh_aes_sbox.sv
rtl/units/bfh_aes_key_step.sv
rtl/units/bfh_aes_mix.sv
rtl/units/bfh_aes_stage.sv
rtl/units/bfh_aes_ctr.sv
rtl/units/bfh_gf_mult.sv
rtl/units/bfh_ghash.sv
dv/unit/aes_ghash/tb_aes_ghash.sv

rtl/bfh_pkg.sv
rtl/units/bfh_csr_pkg.sv
rtl/units/bfh_csr_chan_cnt.sv
rtl/units/bfh_csr_err_cnt.sv
rtl/units/bfh_csr_config.sv
rtl/units/bfh_csr_keys.sv
rtl/units/bfh_csr.sv
dv/unit/csr/tb_csr.sv

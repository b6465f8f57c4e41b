[gold]
read_slang -DSYNTHESIS gold/rtl/bfh_pkg.sv gold/rtl/units/bfh_csr_pkg.sv gold/rtl/units/bfh_csr_chan_cnt.sv gold/rtl/units/bfh_csr_err_cnt.sv gold/rtl/units/bfh_csr_config.sv gold/rtl/units/bfh_csr_keys.sv gold/rtl/units/bfh_csr.sv --top bfh_csr
prep -flatten -top bfh_csr
memory_map
opt_clean

[gate]
read_slang -DSYNTHESIS gate/rtl/bfh_pkg.sv gate/rtl/units/bfh_csr_pkg.sv gate/rtl/units/bfh_csr_chan_cnt.sv gate/rtl/units/bfh_csr_err_cnt.sv gate/rtl/units/bfh_csr_config.sv gate/rtl/units/bfh_csr_keys.sv gate/rtl/units/bfh_csr.sv --top bfh_csr
prep -flatten -top bfh_csr
memory_map
opt_clean

# One partition, cut at the matched registers
[collect *]
group *

[strategy smt]
use sby
depth 1
engine smtbmc bitwuzla

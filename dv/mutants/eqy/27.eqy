# The counters, the configuration registers and the key registers are
# unchanged submodules. They stay boxes on both sides, so only bfh_csr's own
# logic is compared, which keeps the proof well inside its time limit.
[gold]
read_slang -DSYNTHESIS --keep-hierarchy gold/rtl/bfh_pkg.sv gold/rtl/units/bfh_csr_pkg.sv gold/rtl/units/bfh_csr_chan_cnt.sv gold/rtl/units/bfh_csr_err_cnt.sv gold/rtl/units/bfh_csr_config.sv gold/rtl/units/bfh_csr_keys.sv gold/rtl/units/bfh_csr.sv --top bfh_csr
blackbox bfh_csr_chan_cnt* bfh_csr_err_cnt* bfh_csr_config* bfh_csr_keys*
prep -top bfh_csr
memory_map
opt_clean

[gate]
read_slang -DSYNTHESIS --keep-hierarchy gate/rtl/bfh_pkg.sv gate/rtl/units/bfh_csr_pkg.sv gate/rtl/units/bfh_csr_chan_cnt.sv gate/rtl/units/bfh_csr_err_cnt.sv gate/rtl/units/bfh_csr_config.sv gate/rtl/units/bfh_csr_keys.sv gate/rtl/units/bfh_csr.sv --top bfh_csr
blackbox bfh_csr_chan_cnt* bfh_csr_err_cnt* bfh_csr_config* bfh_csr_keys*
prep -top bfh_csr
memory_map
opt_clean

# One partition, cut at the matched registers
[collect *]
group *

[strategy smt]
use sby
depth 1
engine smtbmc bitwuzla

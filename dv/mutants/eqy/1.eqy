# Unchanged submodules are boxed on both sides, so only bfh_aes_ctr is compared.
[gold]
read_slang -DSYNTHESIS --blackboxed-module bfh_fifo --blackboxed-module bfh_aes_key_step --blackboxed-module bfh_aes_stage gold/rtl/bfh_pkg.sv gold/rtl/common/bfh_fifo.sv gold/rtl/units/bfh_aes_sbox.sv gold/rtl/units/bfh_aes_key_step.sv gold/rtl/units/bfh_aes_mix.sv gold/rtl/units/bfh_aes_stage.sv gold/rtl/units/bfh_aes_ctr.sv --top bfh_aes_ctr
prep -flatten -top bfh_aes_ctr
memory_map
opt_clean

[gate]
read_slang -DSYNTHESIS --blackboxed-module bfh_fifo --blackboxed-module bfh_aes_key_step --blackboxed-module bfh_aes_stage gate/rtl/bfh_pkg.sv gate/rtl/common/bfh_fifo.sv gate/rtl/units/bfh_aes_sbox.sv gate/rtl/units/bfh_aes_key_step.sv gate/rtl/units/bfh_aes_mix.sv gate/rtl/units/bfh_aes_stage.sv gate/rtl/units/bfh_aes_ctr.sv --top bfh_aes_ctr
prep -flatten -top bfh_aes_ctr
memory_map
opt_clean

# One partition, cut at the matched registers
[collect *]
group *

[strategy smt]
use sby
depth 1
engine smtbmc bitwuzla

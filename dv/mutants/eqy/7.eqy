# Unchanged submodules are boxed on both sides, so only bfh_key_store is
# compared, at the two-channel size of the formal build. At the shipped size
# its per-channel timers kept the proof past its time limit.
[gold]
read_slang -DSYNTHESIS --blackboxed-module bfh_ram_sp --blackboxed-module bfh_key_aes --blackboxed-module bfh_gf_serial gold/rtl/bfh_pkg.sv gold/rtl/common/bfh_ram_sp.sv gold/rtl/common/bfh_fifo.sv gold/rtl/units/bfh_aes_sbox.sv gold/rtl/units/bfh_aes_key_step.sv gold/rtl/units/bfh_aes_mix.sv gold/rtl/units/bfh_key_aes.sv gold/rtl/units/bfh_gf_serial.sv gold/rtl/units/bfh_key_store.sv gold/dv/mutants/eqy/bfh_key_store_small.sv --top bfh_key_store_small
prep -flatten -top bfh_key_store_small
memory_map
opt_clean

[gate]
read_slang -DSYNTHESIS --blackboxed-module bfh_ram_sp --blackboxed-module bfh_key_aes --blackboxed-module bfh_gf_serial gate/rtl/bfh_pkg.sv gate/rtl/common/bfh_ram_sp.sv gate/rtl/common/bfh_fifo.sv gate/rtl/units/bfh_aes_sbox.sv gate/rtl/units/bfh_aes_key_step.sv gate/rtl/units/bfh_aes_mix.sv gate/rtl/units/bfh_key_aes.sv gate/rtl/units/bfh_gf_serial.sv gate/rtl/units/bfh_key_store.sv gold/dv/mutants/eqy/bfh_key_store_small.sv --top bfh_key_store_small
prep -flatten -top bfh_key_store_small
memory_map
opt_clean

# One partition, cut at the matched registers
[collect *]
group *

[strategy smt]
use sby
depth 1
engine smtbmc bitwuzla

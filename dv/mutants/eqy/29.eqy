# The row changes the key output of the last round stage, which only drives an
# unused net in bfh_aes_ctr, so the stages are compared inside their parent. The
# S-boxes, mixers and key steps are unchanged and boxed on both sides.
[gold]
read_slang -DSYNTHESIS --blackboxed-module bfh_fifo --blackboxed-module bfh_aes_key_step --blackboxed-module bfh_aes_sbox --blackboxed-module bfh_aes_mix gold/rtl/bfh_pkg.sv gold/rtl/common/bfh_fifo.sv gold/rtl/units/bfh_aes_sbox.sv gold/rtl/units/bfh_aes_key_step.sv gold/rtl/units/bfh_aes_mix.sv gold/rtl/units/bfh_aes_stage.sv gold/rtl/units/bfh_aes_ctr.sv --top bfh_aes_ctr
prep -flatten -top bfh_aes_ctr
memory_map
opt_clean

[gate]
read_slang -DSYNTHESIS --blackboxed-module bfh_fifo --blackboxed-module bfh_aes_key_step --blackboxed-module bfh_aes_sbox --blackboxed-module bfh_aes_mix gate/rtl/bfh_pkg.sv gate/rtl/common/bfh_fifo.sv gate/rtl/units/bfh_aes_sbox.sv gate/rtl/units/bfh_aes_key_step.sv gate/rtl/units/bfh_aes_mix.sv gate/rtl/units/bfh_aes_stage.sv gate/rtl/units/bfh_aes_ctr.sv --top bfh_aes_ctr
prep -flatten -top bfh_aes_ctr
memory_map
opt_clean

# The last stage's key output and the net it drives in the parent are the
# mutated ones, so they are left out of the matching.
[match *]
gold-nomatch gen_round\[14\].keys_out
gold-nomatch gen_round\[14\].stage.keys_o
gold-nomatch unused_keys
gate-nomatch gen_round\[14\].keys_out
gate-nomatch gen_round\[14\].stage.keys_o
gate-nomatch unused_keys

# One partition, cut at the matched registers
[collect *]
group *

[strategy smt]
use sby
depth 1
engine smtbmc bitwuzla

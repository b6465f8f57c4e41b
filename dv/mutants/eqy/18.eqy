[gold]
read_slang -DSYNTHESIS gold/rtl/bfh_pkg.sv gold/rtl/common/bfh_skid.sv gold/rtl/units/bfh_deliver_split.sv --top bfh_deliver_split
prep -top bfh_deliver_split
memory_map
opt_clean

[gate]
read_slang -DSYNTHESIS gate/rtl/bfh_pkg.sv gate/rtl/common/bfh_skid.sv gate/rtl/units/bfh_deliver_split.sv --top bfh_deliver_split
prep -top bfh_deliver_split
memory_map
opt_clean

# One partition, cut at the matched registers
[partition *]
merge *

[strategy smt]
use sby
depth 1
engine smtbmc bitwuzla

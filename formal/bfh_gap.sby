[tasks]
bounded

[options]
bounded: mode bmc
bounded: depth 14
multiclock off

[engines]
bounded: abc bmc3

[script]
# Bounded to depth 14, which holds a whole gap life for the small timers.
read_slang -DSYNTHESIS -DFORMAL bfh_pkg.sv bfh_small_pkg.sv bfh_seq_argmax.sv bfh_gap_rr.sv bfh_gap_mgr.sv bfh_seq_props.sv bfh_gap_fv.sv --top bfh_gap_fv
prep -flatten -top bfh_gap_fv
chformal -assert -remove t:$check c:u_props.g_progress* %d
opt_clean

[files]
../rtl/bfh_pkg.sv
bfh_small_pkg.sv
../rtl/units/bfh_seq_argmax.sv
../rtl/units/bfh_gap_rr.sv
../rtl/units/bfh_gap_mgr.sv
bfh_seq_props.sv
bfh_gap_fv.sv

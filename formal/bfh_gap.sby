[tasks]
progress

[options]
progress: mode bmc
progress: depth 14
multiclock off

[engines]
progress: abc bmc3

[script]
# Bounded to depth 14. A gap opened right after reset runs its whole life
# within that depth when its age limit is at most 11 cycles. abc pdr on the
# same property had reached frame 11 after 24 minutes of solver time without
# a result. k-induction (smtbmc yices) at depth 14 failed its induction step on
# progress_bound from an unreachable state, in which an entry's age is not
# tied to its timers. No strengthening invariant was written.
read_slang -DSYNTHESIS -DFORMAL bfh_pkg.sv bfh_small_pkg.sv bfh_seq_argmax.sv bfh_gap_rr.sv bfh_gap_lookup.sv bfh_gap_req.sv bfh_gap_evt.sv bfh_gap_free.sv bfh_gap_mgr.sv bfh_seq_props.sv bfh_gap_fv.sv --top bfh_gap_fv
prep -flatten -top bfh_gap_fv
chformal -assert -remove t:$check c:u_props.g_progress* %d
# A task that lost its properties to a renamed check must not pass.
select -assert-min 1 t:$check r:FLAVOR=assert %i
opt_clean

[files]
../rtl/bfh_pkg.sv
bfh_small_pkg.sv
../rtl/units/bfh_seq_argmax.sv
../rtl/units/bfh_gap_rr.sv
../rtl/units/bfh_gap_lookup.sv
../rtl/units/bfh_gap_req.sv
../rtl/units/bfh_gap_evt.sv
../rtl/units/bfh_gap_free.sv
../rtl/units/bfh_gap_mgr.sv
bfh_seq_props.sv
bfh_gap_fv.sv

[tasks]
generation
bounded
cover

[options]
generation: mode prove
bounded: mode bmc
bounded: depth 10
cover: mode cover
cover: depth 14
multiclock off

[engines]
generation: abc pdr
bounded: abc bmc3
cover: smtbmc yices

[script]
# The hold-off compare, the line-stale sweep and the gap due flags are cut to
# free values, so these runs cover any time input. The bounded run reaches
# depth 10 within the time budget. Depth 11 ran past seven minutes. abc pdr on
# the bounded task's properties had reached frame 8 after 11 minutes of solver
# time without a result. k-induction (smtbmc yices) at depth 10 failed its
# induction step on table_exactly_one from an unreachable state, in which the
# gap table and the channels' gap counts disagree, and its base case had not
# finished after 25 minutes. No strengthening invariant was written, so the
# task stays bounded at depth 10. The wait bound of the source select is proved on the
# select alone (bfh_select.sby), at one gap entry, because abc pdr on the
# whole core was at frame 37 after an hour.
read_slang -DSYNTHESIS -DFORMAL bfh_pkg.sv bfh_small_pkg.sv bfh_seq_pkg.sv bfh_fifo.sv bfh_ram_1r1w.sv bfh_seq_argmax.sv bfh_seq_stale.sv bfh_seq_select.sv bfh_seq_classify.sv bfh_seq_read.sv bfh_seq_decide.sv bfh_seq_park.sv bfh_seq_release.sv bfh_seq_wait.sv bfh_seq_state.sv bfh_seq_exhaust.sv bfh_seq_arb.sv bfh_gap_rr.sv bfh_gap_lookup.sv bfh_gap_req.sv bfh_gap_evt.sv bfh_gap_free.sv bfh_gap_mgr.sv bfh_seq_core_fv.sv bfh_seq_props.sv bfh_seq_fv.sv --top bfh_seq_fv
prep -flatten -top bfh_seq_fv
cutpoint w:u_core.u_seq.u_read.hold_live w:u_core.u_seq.hold_clear w:u_core.u_seq.u_stale.expire
cutpoint w:u_core.u_gap.due_q
generation: chformal -assert -remove t:$check c:u_props.generation_* %d
bounded: chformal -assert -remove c:u_props.generation_* c:u_props.g_progress* c:*low_wait_bound %u %u
cover: chformal -assert -remove c:*low_wait_bound
# A task that lost its properties to a renamed check must not pass.
generation: select -assert-min 1 t:$check r:FLAVOR=assert %i
bounded: select -assert-min 1 t:$check r:FLAVOR=assert %i
cover: select -assert-min 1 t:$check r:FLAVOR=cover %i
opt_clean

[files]
../rtl/bfh_pkg.sv
bfh_small_pkg.sv
../rtl/units/bfh_seq_pkg.sv
../rtl/common/bfh_fifo.sv
../rtl/common/bfh_ram_1r1w.sv
../rtl/units/bfh_seq_argmax.sv
../rtl/units/bfh_seq_stale.sv
../rtl/units/bfh_seq_select.sv
../rtl/units/bfh_seq_classify.sv
../rtl/units/bfh_seq_read.sv
../rtl/units/bfh_seq_decide.sv
../rtl/units/bfh_seq_park.sv
../rtl/units/bfh_seq_release.sv
../rtl/units/bfh_seq_wait.sv
../rtl/units/bfh_seq_state.sv
../rtl/units/bfh_seq_exhaust.sv
../rtl/units/bfh_seq_arb.sv
../rtl/units/bfh_gap_rr.sv
../rtl/units/bfh_gap_lookup.sv
../rtl/units/bfh_gap_req.sv
../rtl/units/bfh_gap_evt.sv
../rtl/units/bfh_gap_free.sv
../rtl/units/bfh_gap_mgr.sv
bfh_seq_core_fv.sv
bfh_seq_props.sv
bfh_seq_fv.sv

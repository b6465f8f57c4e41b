[tasks]
helpers
passes given
small_helpers small
wait_gap given small
wait_flush_0 given small
wait_flush_1 given small
wait_exhaust_0 given small
wait_exhaust_1 given small
wait small

[options]
helpers: mode prove
helpers: depth 2
given: mode prove
small_helpers: mode prove
small_helpers: depth 2
wait: mode prove
wait: depth 1
multiclock off

[engines]
helpers: smtbmc yices
given: abc pdr
small_helpers: smtbmc yices
wait: smtbmc yices

[script]
# The select runs with free requests. Its pipeline, the follow-up steps and
# the gap entries keep to the rules that bfh_select_props checks on seq_arb in
# the seq_arb unit test. The invariants (inv_*) are proved by induction and
# then taken as given by the other tasks of their size.
# The wait bound is proved at one gap entry (bound 52), one source per task,
# the flush and the exhaustion request once for each channel they may hold,
# and low_wait_bound then follows from the five. At the formal size of four
# entries (bound 70), abc pdr on the whole bound ran past 40 minutes without a
# result, and k-induction (smtbmc yices) failed its induction step at depth 24
# from an unreachable state.
~small: read_slang -DSYNTHESIS -DFORMAL bfh_pkg.sv bfh_seq_pkg.sv bfh_seq_select.sv bfh_select_fv.sv --top bfh_select_fv
small: read_slang -DSYNTHESIS -DFORMAL -G GapEntries=1 bfh_pkg.sv bfh_seq_pkg.sv bfh_seq_select.sv bfh_select_fv.sv --top bfh_select_fv
prep -flatten -top bfh_select_fv
helpers: chformal -assert -remove t:$check c:*inv_* %d
small_helpers: chformal -assert -remove t:$check c:*inv_* %d
given: chformal -assert -assert2assume c:*inv_*
passes: chformal -assert -remove t:$check c:*turn_passes c:*inv_* %u %d
wait_gap: chformal -assert -remove t:$check c:*wait_gap c:*inv_* %u %d
wait_flush_0: chformal -assert -remove t:$check c:*wait_flush_0 c:*inv_* %u %d
wait_flush_1: chformal -assert -remove t:$check c:*wait_flush_1 c:*inv_* %u %d
wait_exhaust_0: chformal -assert -remove t:$check c:*wait_exhaust_0 c:*inv_* %u %d
wait_exhaust_1: chformal -assert -remove t:$check c:*wait_exhaust_1 c:*inv_* %u %d
wait: chformal -assert -assert2assume c:*wait_gap c:*wait_flush_* c:*wait_exhaust_* %u %u
wait: chformal -assert -remove t:$check c:*low_wait_bound %d
# A task that lost its properties to a renamed check must not pass.
helpers: select -assert-count 11 t:$check r:FLAVOR=assert %i
small_helpers: select -assert-count 11 t:$check r:FLAVOR=assert %i
passes: select -assert-count 3 t:$check r:FLAVOR=assert %i
wait_gap: select -assert-count 1 t:$check r:FLAVOR=assert %i
wait_flush_0: select -assert-count 1 t:$check r:FLAVOR=assert %i
wait_flush_1: select -assert-count 1 t:$check r:FLAVOR=assert %i
wait_exhaust_0: select -assert-count 1 t:$check r:FLAVOR=assert %i
wait_exhaust_1: select -assert-count 1 t:$check r:FLAVOR=assert %i
wait: select -assert-count 1 t:$check r:FLAVOR=assert %i
wait: select -assert-count 5 t:$check r:FLAVOR=assume %i c:*wait_gap c:*wait_flush_* c:*wait_exhaust_* %u %u %i
opt_clean

[files]
../rtl/bfh_pkg.sv
../rtl/units/bfh_seq_pkg.sv
../rtl/units/bfh_seq_select.sv
bfh_select_fv.sv

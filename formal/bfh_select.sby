[tasks]
helpers
wait given
passes given

[options]
helpers: mode prove
helpers: depth 2
given: mode prove
multiclock off

[engines]
helpers: smtbmc yices
given: abc pdr

[script]
# The select runs with free requests. Its pipeline, the follow-up steps and
# the gap entries keep to the rules that bfh_select_props checks on seq_arb in
# the seq_arb unit test. The invariants (inv_*) are proved by induction and
# then taken as given by the other two tasks.
read_slang -DSYNTHESIS -DFORMAL bfh_pkg.sv bfh_seq_pkg.sv bfh_seq_select.sv bfh_select_fv.sv --top bfh_select_fv
prep -flatten -top bfh_select_fv
helpers: chformal -assert -remove t:$check c:*inv_* %d
wait: chformal -assert -remove t:$check c:*low_wait_bound c:*inv_* %u %d
given: chformal -assert -assert2assume c:*inv_*
passes: chformal -assert -remove t:$check c:*turn_passes c:*inv_* %u %d
# A task that lost its properties to a renamed check must not pass.
helpers: select -assert-count 11 t:$check r:FLAVOR=assert %i
wait: select -assert-count 1 t:$check r:FLAVOR=assert %i
passes: select -assert-count 3 t:$check r:FLAVOR=assert %i
opt_clean

[files]
../rtl/bfh_pkg.sv
../rtl/units/bfh_seq_pkg.sv
../rtl/units/bfh_seq_select.sv
bfh_select_fv.sv

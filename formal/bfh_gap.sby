[tasks]
table
timers
deadlines
past
bound
lemma
cover
report

[options]
table: mode prove
table: depth 2
timers: mode prove
timers: depth 2
deadlines: mode prove
deadlines: depth 2
past: mode prove
past: depth 2
bound: mode prove
bound: depth 2
lemma: mode prove
lemma: depth 1
cover: mode cover
cover: depth 20
report: mode prove
report: depth 2
multiclock off

[engines]
table: smtbmc yices
timers: smtbmc bitwuzla
deadlines: smtbmc bitwuzla
past: smtbmc bitwuzla
bound: smtbmc bitwuzla
lemma: smtbmc bitwuzla
cover: smtbmc yices
report: smtbmc yices

[script]
# The proof tasks are unbounded: k-induction at depth 2 proves their
# invariants from any state that meets them in the cycle before. The gap
# table invariants (table_*) are proved first, and each later task takes the
# invariants of the tasks before it as given: the timer invariants of the
# watched gap (timer_*), its deadline and the time past it (deadline_*), the
# step from the bound to the deadline (past_bound), and then the loss bound
# with its count of cycles (late_count, loss_bound). lemma_shift is a fact of
# arithmetic that the timer tasks assume, checked at depth 1 in the lemma
# task, which covers every state. The cover task shows gaps that retry and
# are declared lost, a gap that reaches the loss bound exactly, and a
# declaration made after a hold.
# Timer range: the registers are free and may change in any cycle, the time
# runs forward by less than 2^24 units a cycle and wraps, and while the
# watched gap is open it keeps PEER_WAIT and RETRY_INTERVAL * 2^RETRY_LIMIT
# below 2^29 units. With yices the timer tasks ran past ten minutes, and with
# every timer invariant in one task bitwuzla also did, so the invariants are
# proved in four tasks.
# Hold: the channel hold input is free. A cycle in which the watched gap's
# declaration is due and held does not count as late, and such cycles are
# assumed to number at most 16 for the gap (HoldMax in bfh_gap_fv.sv). The
# deadline and elapsed-time invariants allow one time step more for each, so
# the time past a deadline still stays below 2^31 units.
# The report task proves by k-induction that a declared loss is taken within
# (E + 2)(W + 1) + 1 cycles with marker room, W being the core's event wait
# of A + 6E + 30 cycles. report_cost gives each waiting entry the cycles
# that the events still ahead of it can take, report_held places its own
# event, report_start ties the round-robin pointer to the held event, and
# report_evict keeps the eviction timer running while an eviction is held.
# report_evict_wait bounds the wait of an eviction the table asks for, with
# report_evict_cost and report_evict_timer as its strengthening.
read_slang -DSYNTHESIS -DFORMAL bfh_pkg.sv bfh_small_pkg.sv bfh_seq_argmax.sv bfh_gap_rr.sv bfh_gap_lookup.sv bfh_gap_req.sv bfh_gap_evt.sv bfh_gap_free.sv bfh_gap_mgr.sv bfh_gap_fv.sv --top bfh_gap_fv
prep -flatten -top bfh_gap_fv
timers: chformal -assert -assert2assume c:*table_*
deadlines: chformal -assert -assert2assume c:*table_* c:*timer_* %u
past: chformal -assert -assert2assume c:*table_* c:*timer_* %u c:*deadline_* %u
bound: chformal -assert -assert2assume c:*table_* c:*timer_* %u c:*deadline_* %u c:*past_bound %u
table: chformal -assert -remove t:$check c:*table_* %d
timers: chformal -assert -remove t:$check c:*timer_* %d
deadlines: chformal -assert -remove t:$check c:*deadline_* %d
past: chformal -assert -remove t:$check c:*past_bound %d
bound: chformal -assert -remove t:$check c:*late_count c:*loss_bound %u %d
lemma: chformal -assume -assume2assert c:*lemma_shift
lemma: chformal -remove t:$check c:*lemma_shift %d
cover: chformal -assert -remove
report: chformal -assert -remove t:$check c:*report_* %d
# A task that lost its properties to a renamed check must not pass.
table: select -assert-count 41 t:$check r:FLAVOR=assert %i
timers: select -assert-count 10 t:$check r:FLAVOR=assert %i
deadlines: select -assert-count 5 t:$check r:FLAVOR=assert %i
past: select -assert-count 1 t:$check r:FLAVOR=assert %i
bound: select -assert-count 2 t:$check r:FLAVOR=assert %i
lemma: select -assert-count 1 t:$check r:FLAVOR=assert %i
cover: select -assert-count 5 t:$check r:FLAVOR=cover %i
report: select -assert-count 17 t:$check r:FLAVOR=assert %i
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
bfh_gap_fv.sv

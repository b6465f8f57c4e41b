[tasks]
generation
bounded
cover
pipeline
core

[options]
generation: mode prove
bounded: mode bmc
bounded: depth 10
cover: mode cover
cover: depth 14
pipeline: mode prove
pipeline: depth 4
core: mode prove
core: depth 4
core: timeout 900
multiclock off

[engines]
generation: abc pdr
bounded: abc bmc3
cover: smtbmc yices
pipeline: smtbmc yices
core: smtbmc yices

[script]
# The hold-off compare, the line-stale sweep and the gap due flags are cut to
# free values, so these runs cover any time input. The drain queue's room
# flag is free. The bounded run reaches depth 10 within the time budget.
# Depth 11 ran past seven minutes. abc pdr on the bounded task's properties
# had reached frame 8 after 11 minutes of solver time without a result, and
# again gave no result in 20 minutes with the room flag free. The wait bound
# of the source select is proved on the select alone (bfh_select.sby), at one
# gap entry, because abc pdr on the whole core was at frame 37 after an hour.
# Strengthening invariants (inv_*) are written in bfh_seq_fv.sv. k-induction
# on the properties alone fails its step from unreachable states, the first
# of them a gap table whose counts disagree with the channels' gap counts.
# The pipeline task proves the invariants of the decision stage, the
# follow-up and short registers, the release queue and the drain counts by
# k-induction (depth 4, about 16 s). At depth 3 its step fails on the
# release queue's count from a state that depth 4 excludes. It needs a flush
# request to hold its channel until it is taken (env_flush_hold), which
# every task assumes. The core task takes the pipeline invariants as given
# and tries the rest: the gap table against the channel state, the park's
# lists, the gap lookups and the steps of both registers. It alone also
# assumes that a port does not offer a packet slot again before its
# disposition (env_slot_*). Its base case passes at depth 4. Its induction
# step gave no result in 15 minutes with yices on the core without the
# short register, so it is listed in FORMAL_KNOWN. The bounded, generation and cover tasks do not check inv_*
# or tie_*.
read_slang -DSYNTHESIS -DFORMAL bfh_pkg.sv bfh_small_pkg.sv bfh_seq_pkg.sv bfh_fifo.sv bfh_ram_1r1w.sv bfh_seq_argmax.sv bfh_seq_stale.sv bfh_seq_select.sv bfh_seq_classify.sv bfh_seq_read.sv bfh_seq_decide.sv bfh_seq_park.sv bfh_seq_release.sv bfh_seq_wait.sv bfh_seq_state.sv bfh_seq_exhaust.sv bfh_seq_arb.sv bfh_gap_rr.sv bfh_gap_lookup.sv bfh_gap_req.sv bfh_gap_evt.sv bfh_gap_free.sv bfh_gap_mgr.sv bfh_seq_core_fv.sv bfh_seq_props.sv bfh_seq_fv.sv --top bfh_seq_fv
prep -flatten -top bfh_seq_fv
cutpoint w:u_core.u_seq.u_read.hold_live w:u_core.u_seq.hold_clear w:u_core.u_seq.u_stale.expire
cutpoint w:u_core.u_gap.due_q
generation: chformal -assert -remove t:$check c:u_props.generation_* %d
bounded: chformal -assert -remove c:u_props.generation_* c:u_props.g_progress* c:*low_wait_bound c:*inv_* c:*tie_* %u %u %u %u
cover: chformal -assert -remove c:*low_wait_bound c:*inv_* c:*tie_* %u %u
~core: chformal -assume -remove c:*env_slot_*
pipeline: chformal -assert -remove t:$check c:*inv_s1_* c:*inv_pipe_* c:*inv_hit_request c:*inv_hit_index c:*inv_queue_* c:*inv_drain* %u %u %u %u %u %d
core: chformal -assert -assert2assume c:*inv_s1_* c:*inv_pipe_* c:*inv_hit_request c:*inv_hit_index c:*inv_queue_* c:*inv_drain* %u %u %u %u %u
core: chformal -assert -remove t:$check c:*inv_* %d
# A task that lost its properties to a renamed check must not pass.
generation: select -assert-min 1 t:$check r:FLAVOR=assert %i
bounded: select -assert-min 1 t:$check r:FLAVOR=assert %i
cover: select -assert-min 1 t:$check r:FLAVOR=cover %i
pipeline: select -assert-count 20 t:$check r:FLAVOR=assert %i
core: select -assert-min 1 t:$check r:FLAVOR=assert %i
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

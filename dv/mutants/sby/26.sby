# Row 26 changes a reset value, so the two designs are compared from reset.
# The miter's invariants make the property inductive at depth 1.
[options]
mode prove
depth 1
multiclock off

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DFORMAL -v gold=gold_stale.sv -v gate=gate_stale.sv bfh_pkg.sv bfh_stale_miter.sv --top bfh_stale_miter_cfg
prep -top bfh_stale_miter

[files]
bfh_pkg.sv gold/rtl/bfh_pkg.sv
gold_stale.sv gold/rtl/units/bfh_seq_stale.sv
gate_stale.sv gate/rtl/units/bfh_seq_stale.sv
bfh_stale_miter.sv gold/dv/mutants/sby/bfh_stale_miter.sv

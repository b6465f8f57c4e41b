rtl/bfh_pkg.sv
rtl/common/bfh_fifo.sv
rtl/common/bfh_ram_1r1w.sv
rtl/units/bfh_gap_rr.sv
rtl/units/bfh_seq_pkg.sv
rtl/units/bfh_seq_argmax.sv
rtl/units/bfh_seq_stale.sv
rtl/units/bfh_gap_lookup.sv
rtl/units/bfh_gap_req.sv
rtl/units/bfh_gap_evt.sv
rtl/units/bfh_gap_free.sv
rtl/units/bfh_gap_mgr.sv
rtl/units/bfh_seq_select.sv
rtl/units/bfh_seq_classify.sv
rtl/units/bfh_seq_read.sv
rtl/units/bfh_seq_decide.sv
rtl/units/bfh_seq_park.sv
rtl/units/bfh_seq_release.sv
rtl/units/bfh_seq_wait.sv
rtl/units/bfh_seq_state.sv
rtl/units/bfh_seq_exhaust.sv
rtl/units/bfh_seq_arb.sv
dv/unit/seq_arb/tb_seq_arb.sv
formal/bfh_seq_props.sv
formal/bfh_select_props.sv
formal/bfh_seq_props_bind.sv
formal/bfh_select_props_bind.sv

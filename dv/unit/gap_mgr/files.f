rtl/bfh_pkg.sv
rtl/units/bfh_seq_argmax.sv
rtl/units/bfh_gap_rr.sv
rtl/units/bfh_gap_lookup.sv
rtl/units/bfh_gap_req.sv
rtl/units/bfh_gap_evt.sv
rtl/units/bfh_gap_free.sv
rtl/units/bfh_gap_mgr.sv
dv/unit/gap_mgr/tb_gap_mgr.sv

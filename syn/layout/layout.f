-f rtl/bfh_core.f
syn/layout/bfh_layout_pkg.sv
syn/layout/bfh_seq_arb_layout.sv
syn/layout/bfh_gap_mgr_layout.sv
syn/layout/bfh_reorder_layout.sv
syn/layout/bfh_csr_layout.sv
syn/layout/bfh_aes_stage_layout.sv

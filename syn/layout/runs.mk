# LAYOUT RUNS
# A unit under 40,000 cells is laid out whole. A larger one is laid out at a
# reduced size (bfh_layout_pkg) or as its repeated stage, through a layout top.
PNR_RUNS ?= bfh_rx_parse bfh_key_store bfh_verdict_buf bfh_retx_if bfh_deliver \
	bfh_ghash bfh_aes_stage bfh_seq_arb bfh_gap_mgr bfh_reorder bfh_csr
PNR_LIST = syn/layout/layout.f

PNR_TOP_bfh_aes_stage = bfh_aes_stage_layout
PNR_HOW_bfh_aes_stage = stage of bfh_aes_ctr (Round 10)
PNR_TOP_bfh_seq_arb = bfh_seq_arb_layout
PNR_HOW_bfh_seq_arb = reduced (Channels 8)
PNR_TOP_bfh_gap_mgr = bfh_gap_mgr_layout
PNR_HOW_bfh_gap_mgr = reduced (Channels 8, GapEntries 16)
PNR_TOP_bfh_reorder = bfh_reorder_layout
PNR_HOW_bfh_reorder = reduced (Channels 4, Cells 512, Markers 32)
PNR_TOP_bfh_csr = bfh_csr_layout
PNR_HOW_bfh_csr = reduced (Channels 8, FlowEntries 16)

pnr_top = $(or $(PNR_TOP_$(1)),$(1))
pnr_how = $(or $(PNR_HOW_$(1)),whole)

rtl/bfh_pkg.sv
rtl/units/bfh_seq_pkg.sv
rtl/units/bfh_csr_pkg.sv
rtl/common/bfh_ram_sp.sv
rtl/common/bfh_ram_1r1w.sv
rtl/common/bfh_fifo.sv
rtl/common/bfh_skid.sv
rtl/units/bfh_rx_merge.sv
rtl/units/bfh_rx_flow.sv
rtl/units/bfh_rx_header.sv
rtl/units/bfh_rx_parse.sv
rtl/units/bfh_aes_sbox.sv
rtl/units/bfh_aes_mix.sv
rtl/units/bfh_aes_key_step.sv
rtl/units/bfh_aes_stage.sv
rtl/units/bfh_aes_ctr.sv
rtl/units/bfh_gf_mult.sv
rtl/units/bfh_gf_serial.sv
rtl/units/bfh_ghash.sv
rtl/units/bfh_key_aes.sv
rtl/units/bfh_key_store.sv
rtl/units/bfh_verdict_report.sv
rtl/units/bfh_verdict_engine.sv
rtl/units/bfh_verdict_front.sv
rtl/units/bfh_verdict_buf.sv
rtl/units/bfh_seq_argmax.sv
rtl/units/bfh_seq_stale.sv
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
rtl/units/bfh_gap_rr.sv
rtl/units/bfh_gap_lookup.sv
rtl/units/bfh_gap_req.sv
rtl/units/bfh_gap_evt.sv
rtl/units/bfh_gap_free.sv
rtl/units/bfh_gap_mgr.sv
rtl/units/bfh_reorder_alloc.sv
rtl/units/bfh_reorder_queue.sv
rtl/units/bfh_reorder_list.sv
rtl/units/bfh_reorder_writer.sv
rtl/units/bfh_reorder_items.sv
rtl/units/bfh_reorder_lane.sv
rtl/units/bfh_reorder_lead.sv
rtl/units/bfh_reorder_drain.sv
rtl/units/bfh_reorder.sv
rtl/units/bfh_deliver_split.sv
rtl/units/bfh_deliver_age.sv
rtl/units/bfh_deliver.sv
rtl/units/bfh_retx_frame.sv
rtl/units/bfh_retx_if.sv
rtl/units/bfh_csr_chan_cnt.sv
rtl/units/bfh_csr_err_cnt.sv
rtl/units/bfh_csr_config.sv
rtl/units/bfh_csr_keys.sv
rtl/units/bfh_csr.sv
rtl/bfh_core.sv

// Verdict checks of the failed-packet proof, bound into every verdict buffer that is simulated.
bind bfh_verdict_buf bfh_vbuf_props #(
    .Cfg(Cfg)
) u_vbuf_props (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .start_i           (start_in),
    .verdict_i         (verdict_in),
    .pass_i            (pass_in),
    .report_valid_i    (arb_valid_o),
    .report_ready_i    (arb_ready_i),
    .report_early_i    (arb_early_o),
    .report_id_i       (arb_o.pkt_id[$clog2(Cfg.HoldPackets)-1:0]),
    .report_pass_i     (arb_o.pass),
    .report_late_pass_i(arb_late_pass_o),
    .disp_valid_i      (disp_valid_i),
    .disp_id_i         (disp_id),
    .disp_action_i     (disp_i.action),
    .out_valid_i       ({front_valid_o, eng_valid}),
    .out_id_i          ({u_front.slot_loaded_id, eng_loaded_id})
);

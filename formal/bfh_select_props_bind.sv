// Pipeline rules of the select proof, bound into every seq_arb that is simulated.
bind bfh_seq_arb bfh_select_props #(
    .Cfg    (Cfg),
    .state_t(chan_state_t)
) u_select_props (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .granted_i       (granted),
    .grant_i         (grant),
    .grant_channel_i (req[grant].channel),
    .s1_valid_i      (s1_q.valid),
    .s1_changes_i    (s1_changes),
    .s1_kind_i       (park_step_q ? bfh_seq_pkg::EV_VERDICT : s1_q.kind),
    .s1_channel_i    (s1_q.channel),
    .state_we_i      (state_we),
    .state_i         (state_d),
    .s2_gap_i        (s2_gap_q),
    .s2_channel_i    (s2_channel_q),
    .follow_next_i   (follow_d.valid && !follow_d.beside && s1_q.valid),
    .follow_valid_i  (u_wait.u_release.follow_q.valid),
    .follow_channel_i(u_wait.u_release.follow_q.channel),
    .chan_i          (chan_q),
    .low_req_i       (u_select.low_req),
    .low_age_i       (u_select.low_age_q),
    .low_wait_i      (u_select.wait_q),
    .low_ahead_i     (u_select.low_ahead_q)
);

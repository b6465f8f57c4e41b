// Verdicts and releases that wait in the sequencing pipeline: the park of each line and the release slot.
module bfh_seq_wait #(
    parameter bfh_pkg::bfh_cfg_t Cfg       = bfh_pkg::BfhCfgEnc,
    parameter type               verdict_t = bfh_pkg::arb_verdict_t,
    // Stage records of bfh_seq_arb
    parameter type               stage_t   = logic,
    parameter type               follow_t  = logic
) (
    input logic clk_i,
    input logic rst_ni,
    // ports, with the read stage's class of each port's verdict
    input logic [1:0] port_valid_i,
    input verdict_t port_i[2],
    input logic [1:0] port_early_i,
    input logic [1:0] verified_i,
    input bfh_seq_pkg::class_e port_cls_i[2],
    output logic [1:0] port_ready_o,
    output logic [1:0] port_req_o,
    output logic [1:0] port_free_o,
    output bfh_seq_pkg::class_e port_cls_q_o[2],
    output logic [bfh_seq_pkg::park_entry_bits(Cfg.HoldPackets)-1:0] port_entry_o[2],
    output logic cand_req_o,
    output logic cand_free_o,
    output verdict_t cand_o,
    output logic [bfh_seq_pkg::park_entry_bits(Cfg.HoldPackets)-1:0] cand_entry_o,
    // select and read stage
    input bfh_seq_pkg::src_e grant_i,
    input logic granted_i,
    output logic follow_valid_o,
    output logic [$clog2(Cfg.Channels)-1:0] follow_channel_o,
    output logic short_park_o,
    output logic [$clog2(Cfg.Channels)-1:0] short_channel_o,
    output logic short_first_o,
    output logic start_valid_o,
    output logic [$clog2(Cfg.Channels)-1:0] start_channel_o,
    output follow_t read_step_o,
    output bfh_seq_pkg::src_e read_grant_o,
    // decision stage and the stage after it
    /* verilator lint_off UNUSEDSIGNAL */
    input stage_t stage_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic s2_gap_i,
    input logic [$clog2(Cfg.Channels)-1:0] s2_channel_i,
    input logic keep_i,
    input logic keep_gap_i,
    input logic keep_short_i,
    input logic defer_i,
    input follow_t step_i,
    input logic gap_free_i,
    input logic [1:0] write_i,
    input logic [$clog2(Cfg.Channels)-1:0] write_channel_i[2],
    output logic slot_busy_o,
    output logic short_free_o,  // for the decision's verdict
    output logic s1_changes_o,
    output logic s1_may_follow_o,
    // reports
    output logic [2*Cfg.HoldPackets-1:0] parked_o,
    output logic [Cfg.Channels-1:0] listed_o,
    output logic evict_req_o
);

  import bfh_seq_pkg::*;

  localparam int unsigned Channels = Cfg.Channels;

  logic [Channels-1:0] releasing;
  logic [Channels-1:0] channel_busy;
  logic [Channels-1:0] slot_waiting;  // parked head waits for the slot
  logic                slot_claim;
  logic                claim_valid;  // the slot is kept for a parked head
  logic                cand_claim;
  logic                short_free;
  logic                short_wait;  // a parked head waits for the short register
  logic                s1_verdict;

  // A verdict at a port takes no short register that a parked head waits for.
  assign s1_verdict   = stage_i.valid && stage_i.kind == EV_VERDICT;
  assign slot_claim   = s1_verdict && (stage_i.head || stage_i.port) && keep_i && !keep_gap_i;
  assign short_free_o = short_free && !(stage_i.port && short_wait);

  // RELEASE SLOT
  bfh_seq_release #(
      .Cfg     (Cfg),
      .follow_t(follow_t)
  ) u_release (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .s1_valid_i      (stage_i.valid),
      .s1_kind_i       (stage_i.kind),
      .s1_channel_i    (stage_i.channel),
      .s1_cls_i        (stage_i.cls),
      .s1_follow_i     (stage_i.follow.kind),
      .s1_discard_i    (stage_i.discard),
      .s2_gap_i        (s2_gap_i),
      .s2_channel_i    (s2_channel_i),
      .defer_i         (defer_i),
      .claim_i         (slot_claim),
      .waiting_i       (slot_waiting),
      .step_i          (step_i),
      .step_beside_i   (step_i.valid && step_i.beside),
      .cand_req_i      (cand_req_o),
      .cand_claim_i    (cand_claim),
      .grant_i         (grant_i),
      .granted_i       (granted_i),
      .releasing_o     (releasing),
      .slot_busy_o     (slot_busy_o),
      .channel_busy_o  (channel_busy),
      .s1_changes_o    (s1_changes_o),
      .s1_may_follow_o (s1_may_follow_o),
      .claim_valid_o   (claim_valid),
      .start_valid_o   (start_valid_o),
      .start_channel_o (start_channel_o),
      .follow_valid_o  (follow_valid_o),
      .follow_channel_o(follow_channel_o),
      .short_park_o    (short_park_o),
      .short_channel_o (short_channel_o),
      .short_first_o   (short_first_o),
      .short_free_o    (short_free),
      .read_step_o     (read_step_o),
      .read_grant_o    (read_grant_o)
  );

  // PARK
  bfh_seq_park #(
      .Cfg      (Cfg),
      .verdict_t(verdict_t)
  ) u_park (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .port_valid_i   (port_valid_i),
      .port_i         (port_i),
      .port_early_i   (port_early_i),
      .verified_i     (verified_i),
      .port_cls_i     (port_cls_i),
      .port_ready_o   (port_ready_o),
      .port_req_o     (port_req_o),
      .port_free_o    (port_free_o),
      .port_cls_q_o   (port_cls_q_o),
      .port_entry_o   (port_entry_o),
      .cand_req_o     (cand_req_o),
      .cand_free_o    (cand_free_o),
      .cand_claim_o   (cand_claim),
      .cand_o         (cand_o),
      .cand_entry_o   (cand_entry_o),
      .grant_i        (grant_i),
      .granted_i      (granted_i),
      .releasing_i    (releasing),
      .channel_busy_i (channel_busy),
      .claim_valid_i  (claim_valid),
      .claim_channel_i(start_channel_o),
      .short_free_i   (short_free),
      .gap_free_i     (gap_free_i),
      .s1_verdict_i   (s1_verdict),
      .s1_channel_i   (stage_i.channel),
      .s1_entry_i     (stage_i.entry),
      .s1_head_i      (stage_i.head),
      .s1_port_i      (stage_i.port),
      .keep_i         (keep_i),
      .keep_gap_i     (keep_gap_i),
      .keep_short_i   (keep_short_i),
      .flush_i        (stage_i.valid && stage_i.kind == EV_FLUSH),
      .flush_channel_i(stage_i.channel),
      .write_i        (write_i),
      .write_channel_i(write_channel_i),
      .parked_o       (parked_o),
      .waiting_o      (slot_waiting),
      .short_wait_o   (short_wait),
      .listed_o       (listed_o),
      .evict_req_o    (evict_req_o)
  );

endmodule

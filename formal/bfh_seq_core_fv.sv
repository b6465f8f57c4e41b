// Sequencing core of the formal build: seq_arb and gap_mgr on the small records.
module bfh_seq_core_fv
  import bfh_small_pkg::*;
#(
    parameter bit EarlyReport = 1'b1
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic         [bfh_pkg::TimeW-1:0] time_i,
    input  bfh_regs_t                         regs_i,
    input  logic                              verdict_a_valid_i,
    output logic                              verdict_a_ready_o,
    input  arb_verdict_t                      verdict_a_i,
    input  logic                              verdict_a_early_i,
    input  logic                              verdict_a_late_pass_i,
    input  logic                              verdict_b_valid_i,
    output logic                              verdict_b_ready_o,
    input  arb_verdict_t                      verdict_b_i,
    input  logic                              verdict_b_early_i,
    input  logic                              verdict_b_late_pass_i,
    input  logic         [               1:0] verified_i,
    input  logic                              exhaust_valid_i,
    input  logic                              drain_room_i,
    output logic                              exhaust_ready_o,
    input  logic                              flush_valid_i,
    output logic                              flush_ready_o,
    input  logic         [         ChanW-1:0] flush_channel_i,
    input  logic                              drain_done_valid_i,
    input  logic         [         ChanW-1:0] drain_done_channel_i,
    input  logic                              alloc_valid_i,
    input  logic         [         CellW-1:0] alloc_handle_i,
    output logic                              alloc_pop_o,
    input  logic         [               1:0] cells_freed_i,
    input  logic                              req_ready_i,
    output logic                              req_valid_o,
    output retx_req_t                         req_o,
    output logic                              cancel_valid_o,
    output retx_cancel_t                      cancel_o,
    output logic                              disp_a_valid_o,
    output disp_t                             disp_a_o,
    output logic                              disp_b_valid_o,
    output disp_t                             disp_b_o,
    output logic                              list_op_valid_o,
    output list_op_t                          list_op_o
);

  logic                                                             evt_valid;
  logic                                                             evt_ready;
  gap_evt_t                                                         evt;
  logic                                                             free_valid;
  logic           [GapIdxW-1:0]                                     free_index;
  logic                                                             evict_req;
  gap_lookup_t                                                      lookup;
  logic                                                             by_index;
  logic           [GapIdxW-1:0]                                     lookup_index;
  gap_hit_t                                                         hit;
  gap_hit_t                                                         read_hit;
  logic           [   GenW-1:0]                                     hit_gen;
  logic           [  ChanW-1:0]                                     hit_channel;
  logic                                                             hit_next_valid;
  logic           [GapIdxW-1:0]                                     hit_next;
  logic           [GapIdxW-1:0]                                     read_index;
  logic                                                             gop_valid;
  gap_op_t                                                          gop;
  logic           [GapIdxW-1:0]                                     gop_link;
  logic           [        1:0][bfh_pkg::BfhCfgFormal.Channels-1:0] line_stale;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                                             cnt_valid;
  chan_cnt_evt_t                                                    cnt;
  logic                                                             lerr_valid;
  line_err_evt_t                                                    lerr;
  logic                                                             full_pulse;
  logic                                                             lost_valid;
  logic           [  ChanW-1:0]                                     lost_channel;
  logic                                                             stale_valid;
  bfh_pkg::line_e                                                   stale_line;
  logic           [  ChanW-1:0]                                     stale_channel;
  logic                                                             gap_full;
  logic           [        1:0][bfh_pkg::BfhCfgFormal.HoldPackets-1:0] parked;
  logic           [bfh_pkg::BfhCfgFormal.Channels-1:0]              gap_hold;
  /* verilator lint_on UNUSEDSIGNAL */

  bfh_seq_arb #(
      .Cfg       (bfh_pkg::BfhCfgFormal),
      .verdict_t (arb_verdict_t),
      .disp_t    (disp_t),
      .list_op_t (list_op_t),
      .lookup_t  (gap_lookup_t),
      .hit_t     (gap_hit_t),
      .gap_op_t  (gap_op_t),
      .gap_evt_t (gap_evt_t),
      .cnt_evt_t (chan_cnt_evt_t),
      .lerr_evt_t(line_err_evt_t),
      .regs_t     (bfh_regs_t),
      .EarlyReport(EarlyReport)
  ) u_seq (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .time_i               (time_i),
      .regs_i               (regs_i),
      .verdict_a_valid_i    (verdict_a_valid_i),
      .verdict_a_ready_o    (verdict_a_ready_o),
      .verdict_a_i          (verdict_a_i),
      .verdict_a_early_i    (verdict_a_early_i),
      .verdict_a_late_pass_i(verdict_a_late_pass_i),
      .verdict_b_valid_i    (verdict_b_valid_i),
      .verdict_b_ready_o    (verdict_b_ready_o),
      .verdict_b_i          (verdict_b_i),
      .verdict_b_early_i    (verdict_b_early_i),
      .verdict_b_late_pass_i(verdict_b_late_pass_i),
      .verified_i           (verified_i),
      .gap_evt_valid_i      (evt_valid),
      .gap_evt_ready_o      (evt_ready),
      .gap_evt_i            (evt),
      .exhaust_valid_i      (exhaust_valid_i),
      .drain_room_i         (drain_room_i),
      .exhaust_ready_o      (exhaust_ready_o),
      .flush_valid_i        (flush_valid_i),
      .flush_ready_o        (flush_ready_o),
      .flush_channel_i      (flush_channel_i),
      .drain_done_valid_i   (drain_done_valid_i),
      .drain_done_channel_i (drain_done_channel_i),
      .alloc_valid_i        (alloc_valid_i),
      .alloc_handle_i       (alloc_handle_i),
      .alloc_pop_o          (alloc_pop_o),
      .cells_freed_i        (cells_freed_i),
      .gap_free_valid_i     (free_valid),
      .gap_free_index_i     (free_index),
      .gap_evict_req_o      (evict_req),
      .gap_lookup_o         (lookup),
      .gap_lookup_by_index_o(by_index),
      .gap_lookup_index_o   (lookup_index),
      .gap_hit_i            (hit),
      .gap_hit_gen_i        (hit_gen),
      .gap_hit_channel_i    (hit_channel),
      .gap_hit_next_valid_i (hit_next_valid),
      .gap_hit_next_index_i (hit_next),
      .gap_read_index_o     (read_index),
      .gap_read_i           (read_hit),
      .gap_op_valid_o       (gop_valid),
      .gap_op_o             (gop),
      .gap_op_link_o        (gop_link),
      .disp_a_valid_o       (disp_a_valid_o),
      .disp_a_o             (disp_a_o),
      .disp_b_valid_o       (disp_b_valid_o),
      .disp_b_o             (disp_b_o),
      .list_op_valid_o      (list_op_valid_o),
      .list_op_o            (list_op_o),
      .cnt_valid_o          (cnt_valid),
      .cnt_o                (cnt),
      .lerr_valid_o         (lerr_valid),
      .lerr_o               (lerr),
      .reorder_full_o       (full_pulse),
      .gap_lost_valid_o     (lost_valid),
      .gap_lost_channel_o   (lost_channel),
      .stale_set_valid_o    (stale_valid),
      .stale_set_line_o     (stale_line),
      .stale_set_channel_o  (stale_channel),
      .line_stale_o         (line_stale),
      .parked_o             (parked),
      .gap_hold_o           (gap_hold)
  );

  bfh_gap_mgr #(
      .Cfg     (bfh_pkg::BfhCfgFormal),
      .regs_t  (bfh_regs_t),
      .lookup_t(gap_lookup_t),
      .hit_t   (gap_hit_t),
      .op_t    (gap_op_t),
      .evt_t   (gap_evt_t),
      .req_t   (retx_req_t),
      .cancel_t(retx_cancel_t),
      .read_t  (retx_read_t),
      .range_t (retx_range_t)
  ) u_gap (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .time_i           (time_i),
      .regs_i           (regs_i),
      .line_stale_i     (line_stale),
      .lookup_i         (lookup),
      .lookup_by_index_i(by_index),
      .lookup_index_i   (lookup_index),
      .hit_o            (hit),
      .hit_gen_o        (hit_gen),
      .hit_channel_o    (hit_channel),
      .hit_next_valid_o (hit_next_valid),
      .hit_next_index_o (hit_next),
      .read_index_i     (read_index),
      .read_o           (read_hit),
      .op_valid_i       (gop_valid),
      .op_i             (gop),
      .op_link_i        (gop_link),
      .free_valid_o     (free_valid),
      .free_index_o     (free_index),
      .evict_req_i      (evict_req),
      .gap_hold_i       (gap_hold),
      .evt_valid_o      (evt_valid),
      .evt_ready_i      (evt_ready),
      .evt_o            (evt),
      .gap_full_o       (gap_full),
      .req_valid_o      (req_valid_o),
      .req_ready_i      (req_ready_i),
      .req_o            (req_o),
      .cancel_valid_o   (cancel_valid_o),
      .cancel_o         (cancel_o),
      .range_valid_i    (1'b0),
      .range_req_i      ('0),
      .range_o          ()
  );

endmodule

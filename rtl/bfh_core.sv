// Feed handler core shared by the encrypted and clear builds.
module bfh_core #(
    parameter bfh_pkg::bfh_cfg_t Cfg = bfh_pkg::BfhCfgEnc
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic               [bfh_pkg::TimeW-1:0] time_i,
    // line A receive
    input  logic                                    rx_a_tvalid_i,
    output logic                                    rx_a_tready_o,
    input  logic               [bfh_pkg::BeatW-1:0] rx_a_tdata_i,
    input  logic               [bfh_pkg::KeepW-1:0] rx_a_tkeep_i,
    input  logic                                    rx_a_tlast_i,
    input  logic                                    rx_a_tuser_i,
    // line B receive
    input  logic                                    rx_b_tvalid_i,
    output logic                                    rx_b_tready_o,
    input  logic               [bfh_pkg::BeatW-1:0] rx_b_tdata_i,
    input  logic               [bfh_pkg::KeepW-1:0] rx_b_tkeep_i,
    input  logic                                    rx_b_tlast_i,
    input  logic                                    rx_b_tuser_i,
    // reply receive
    input  logic                                    rx_r_tvalid_i,
    output logic                                    rx_r_tready_o,
    input  logic               [bfh_pkg::BeatW-1:0] rx_r_tdata_i,
    input  logic               [bfh_pkg::KeepW-1:0] rx_r_tkeep_i,
    input  logic                                    rx_r_tlast_i,
    input  logic                                    rx_r_tuser_i,
    // request transmit
    output logic                                    tx_r_tvalid_o,
    input  logic                                    tx_r_tready_i,
    output logic               [bfh_pkg::BeatW-1:0] tx_r_tdata_o,
    output logic               [bfh_pkg::KeepW-1:0] tx_r_tkeep_o,
    output logic                                    tx_r_tlast_o,
    // message output
    output logic                                    msg_tvalid_o,
    input  logic                                    msg_tready_i,
    output logic               [bfh_pkg::BeatW-1:0] msg_tdata_o,
    output logic               [bfh_pkg::KeepW-1:0] msg_tkeep_o,
    output logic                                    msg_tlast_o,
    output bfh_pkg::msg_user_t                      msg_tuser_o,
    // register access
    input  logic               [              15:0] s_axil_awaddr_i,
    input  logic                                    s_axil_awvalid_i,
    output logic                                    s_axil_awready_o,
    input  logic               [              31:0] s_axil_wdata_i,
    input  logic               [               3:0] s_axil_wstrb_i,
    input  logic                                    s_axil_wvalid_i,
    output logic                                    s_axil_wready_o,
    output logic               [               1:0] s_axil_bresp_o,
    output logic                                    s_axil_bvalid_o,
    input  logic                                    s_axil_bready_i,
    input  logic               [              15:0] s_axil_araddr_i,
    input  logic                                    s_axil_arvalid_i,
    output logic                                    s_axil_arready_o,
    output logic               [              31:0] s_axil_rdata_o,
    output logic               [               1:0] s_axil_rresp_o,
    output logic                                    s_axil_rvalid_o,
    input  logic                                    s_axil_rready_i,
    output logic                                    irq_o
);

  import bfh_pkg::*;

  localparam int unsigned Lines = 2;
  localparam int unsigned CreditW = $clog2(Cfg.HoldBeats + 1);
  localparam int unsigned ChanBits = $clog2(Cfg.Channels);
  localparam int unsigned LineErrPorts = 4;
  localparam int unsigned DrainLanes = 6;  // short, long and four lead lanes

  // REGISTERS
  bfh_regs_t                                               regs;
  flow_entry_t                                             flows               [Cfg.FlowEntries];
  logic                                                    flush_valid;
  logic                                                    flush_ready;
  logic          [         ChanBits-1:0]                   flush_channel;
  // Key signals have no reader in the clear build.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                                    key_cmd_valid;
  key_cmd_t                                                key_cmd;
  /* verilator lint_on UNUSEDSIGNAL */
  key_status_t                                             key_status;
  key_slot_t     [     Cfg.Channels-1:0][             1:0] key_slots;
  key_expiry_t   [     Cfg.Channels-1:0]                   key_expiry;

  // LINE PATHS
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [            Lines-1:0]                   key_req_valid;
  key_req_t      [            Lines-1:0]                   key_req;
  logic          [            Lines-1:0]                   key_rsp_valid;
  key_rsp_t      [            Lines-1:0]                   key_rsp;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [            Lines-1:0]                   blk_valid;
  line_blk_t     [            Lines-1:0]                   blk;
  pkt_desc_t     [            Lines-1:0]                   desc;
  logic          [            Lines-1:0][     CreditW-1:0] credit_beats;
  logic          [            Lines-1:0]                   credit_pkt;
  logic          [            Lines-1:0]                   plain_valid;
  logic          [            Lines-1:0][       BeatW-1:0] plain;
  logic          [            Lines-1:0]                   verdict_soon;
  logic          [            Lines-1:0]                   verdict_valid;
  logic          [            Lines-1:0]                   verdict_pass;
  logic          [            Lines-1:0]                   key_hit;
  logic          [            Lines-1:0]                   arb_valid;
  logic          [            Lines-1:0]                   arb_ready;
  arb_verdict_t  [            Lines-1:0]                   arb;
  logic          [            Lines-1:0]                   arb_early;
  logic          [            Lines-1:0]                   arb_late_pass;
  logic          [            Lines-1:0]                   disp_valid;
  disp_t         [            Lines-1:0]                   disp;
  logic          [Lines*LineStreams-1:0]                   src_valid;
  logic          [Lines*LineStreams-1:0]                   src_ready;
  src_beat_t     [Lines*LineStreams-1:0]                   src;
  logic          [Lines*LineStreams-1:0]                   src_idle;
  logic          [ Lines*LineFronts-1:0]                   front_valid;
  logic          [ Lines*LineFronts-1:0]                   front_ready;
  src_beat_t     [ Lines*LineFronts-1:0]                   front;
  logic          [ Lines*LineFronts-1:0]                   front_go;
  logic          [ Lines*LineFronts-1:0]                   front_done;
  logic          [            Lines-1:0]                   store_valid;
  logic          [            Lines-1:0]                   store_ready;
  store_beat_t   [            Lines-1:0]                   store;

  // SEQUENCING CORE
  logic                                                    gap_evt_valid;
  logic                                                    gap_evt_ready;
  gap_evt_t                                                gap_evt;
  logic                                                    exhaust_valid;
  logic                                                    exhaust_ready;
  logic                                                    drain_room;
  logic                                                    drain_done_valid;
  logic          [         ChanBits-1:0]                   drain_done_channel;
  logic                                                    alloc_valid;
  logic          [            CellW-1:0]                   alloc_handle;
  logic                                                    alloc_pop;
  logic          [                  1:0]                   cells_freed;
  logic                                                    gap_free_valid;
  logic          [          GapIdxW-1:0]                   gap_free_index;
  logic                                                    gap_evict_req;
  gap_lookup_t                                             gap_lookup;
  logic                                                    gap_lookup_by_index;
  logic          [          GapIdxW-1:0]                   gap_lookup_index;
  gap_hit_t                                                gap_hit;
  logic          [             GenW-1:0]                   gap_hit_gen;
  logic          [         ChanBits-1:0]                   gap_hit_channel;
  logic                                                    gap_hit_next_valid;
  logic          [          GapIdxW-1:0]                   gap_hit_next_index;
  logic          [          GapIdxW-1:0]                   gap_read_index;
  gap_hit_t                                                gap_read;
  logic                                                    gap_op_valid;
  gap_op_t                                                 gap_op;
  logic          [          GapIdxW-1:0]                   gap_op_link;
  logic                                                    list_valid;
  list_op_t                                                list_op;
  logic                                                    reorder_full;
  logic                                                    gap_full;
  logic                                                    gap_lost_valid;
  logic          [         ChanBits-1:0]                   gap_lost_channel;
  logic                                                    stale_set_valid;
  line_e                                                   stale_set_line;
  logic          [         ChanBits-1:0]                   stale_set_channel;
  logic          [                  1:0][Cfg.Channels-1:0] line_stale;
  logic          [       DrainLanes-1:0]                   lane_valid;
  logic          [       DrainLanes-1:0]                   lane_ready;
  src_beat_t     [       DrainLanes-1:0]                   lane_beat;
  logic                                                    drain_part_valid;
  logic          [         ChanBits-1:0]                   drain_part_channel;

  // RETRANSMISSION
  logic                                                    retx_req_valid;
  logic                                                    retx_req_ready;
  retx_req_t                                               retx_req;
  logic                                                    retx_cancel_valid;
  retx_cancel_t                                            retx_cancel;
  logic                                                    retx_range_valid;
  retx_read_t                                              retx_range_req;
  retx_range_t                                             retx_range;
  logic                                                    reply_seen_valid;
  reply_seen_t                                             reply_seen;
  logic          [     GlobCounters-1:0]                   retx_glob_inc;
  logic          [     GlobCounters-1:0]                   core_glob_inc;

  // COUNTER EVENTS
  logic                                                    cnt_valid;
  chan_cnt_evt_t                                           cnt;
  logic          [     LineErrPorts-1:0]                   lerr_valid;
  line_err_evt_t [     LineErrPorts-1:0]                   lerr;

  // PARSERS
  // Line A has no reply input, and the key store answers at a fixed latency,
  // so these outputs are left unread.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                                    parse_a_reply_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  bfh_rx_parse #(
      .Cfg       (Cfg),
      .Line      (LINE_A),
      .ReplyMerge(1'b0)
  ) u_parse_a (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .time_i         (time_i),
      .line_tdata_i   (rx_a_tdata_i),
      .line_tkeep_i   (rx_a_tkeep_i),
      .line_tlast_i   (rx_a_tlast_i),
      .line_tuser_i   (rx_a_tuser_i),
      .line_tvalid_i  (rx_a_tvalid_i),
      .line_tready_o  (rx_a_tready_o),
      .reply_tdata_i  ('0),
      .reply_tkeep_i  ('0),
      .reply_tlast_i  (1'b0),
      .reply_tuser_i  (1'b0),
      .reply_tvalid_i (1'b0),
      .reply_tready_o (parse_a_reply_ready),
      .flows_i        (flows),
      .chan_enable_i  (regs.chan_enable),
      .local_ep_i     (regs.local_ep),
      .key_req_valid_o(key_req_valid[0]),
      .key_req_o      (key_req[0]),
      .blk_valid_o    (blk_valid[0]),
      .blk_o          (blk[0]),
      .desc_o         (desc[0]),
      .credit_beats_i (credit_beats[0]),
      .credit_pkt_i   (credit_pkt[0]),
      .err_valid_o    (lerr_valid[0]),
      .err_o          (lerr[0])
  );

  bfh_rx_parse #(
      .Cfg       (Cfg),
      .Line      (LINE_B),
      .ReplyMerge(1'b1)
  ) u_parse_b (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .time_i         (time_i),
      .line_tdata_i   (rx_b_tdata_i),
      .line_tkeep_i   (rx_b_tkeep_i),
      .line_tlast_i   (rx_b_tlast_i),
      .line_tuser_i   (rx_b_tuser_i),
      .line_tvalid_i  (rx_b_tvalid_i),
      .line_tready_o  (rx_b_tready_o),
      .reply_tdata_i  (rx_r_tdata_i),
      .reply_tkeep_i  (rx_r_tkeep_i),
      .reply_tlast_i  (rx_r_tlast_i),
      .reply_tuser_i  (rx_r_tuser_i),
      .reply_tvalid_i (rx_r_tvalid_i),
      .reply_tready_o (rx_r_tready_o),
      .flows_i        (flows),
      .chan_enable_i  (regs.chan_enable),
      .local_ep_i     (regs.local_ep),
      .key_req_valid_o(key_req_valid[1]),
      .key_req_o      (key_req[1]),
      .blk_valid_o    (blk_valid[1]),
      .blk_o          (blk[1]),
      .desc_o         (desc[1]),
      .credit_beats_i (credit_beats[1]),
      .credit_pkt_i   (credit_pkt[1]),
      .err_valid_o    (lerr_valid[1]),
      .err_o          (lerr[1])
  );

  // DECRYPT AND AUTHENTICATE
  if (Cfg.Encrypted != 0) begin : g_crypto
    logic [Lines-1:0]            ekj0_valid;
    logic [Lines-1:0][BeatW-1:0] ekj0;
    // The verdict buffer keeps the key hit of each packet itself.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [Lines-1:0]            verdict_miss;
    /* verilator lint_on UNUSEDSIGNAL */

    bfh_key_store #(
        .Cfg  (Cfg),
        .Lines(Lines)
    ) u_keys (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .time_i         (time_i[DeadlineW-1:0]),
        .grace_i        (regs.grace),
        .req_valid_i    (key_req_valid),
        .req_i          (key_req),
        .rsp_valid_o    (key_rsp_valid),
        .rsp_o          (key_rsp),
        .verdict_valid_i(verdict_valid),
        .verdict_pass_i (verdict_pass),
        .cmd_valid_i    (key_cmd_valid),
        .cmd_i          (key_cmd),
        .status_o       (key_status),
        .slots_o        (key_slots),
        .expiry_o       (key_expiry)
    );

    for (genvar line = 0; line < Lines; line++) begin : g_line
      bfh_aes_ctr #(
          .Cfg(Cfg)
      ) u_aes (
          .clk_i        (clk_i),
          .rst_ni       (rst_ni),
          .blk_valid_i  (blk_valid[line]),
          .blk_i        (blk[line]),
          .desc_i       (desc[line]),
          .key_i        (key_rsp[line]),
          .plain_valid_o(plain_valid[line]),
          .plain_o      (plain[line]),
          .ekj0_valid_o (ekj0_valid[line]),
          .ekj0_o       (ekj0[line])
      );

      bfh_ghash #(
          .Cfg(Cfg)
      ) u_ghash (
          .clk_i          (clk_i),
          .rst_ni         (rst_ni),
          .blk_valid_i    (blk_valid[line]),
          .blk_i          (blk[line]),
          .desc_i         (desc[line]),
          .key_i          (key_rsp[line]),
          .ekj0_valid_i   (ekj0_valid[line]),
          .ekj0_i         (ekj0[line]),
          .verdict_soon_o (verdict_soon[line]),
          .verdict_valid_o(verdict_valid[line]),
          .verdict_pass_o (verdict_pass[line]),
          .verdict_miss_o (verdict_miss[line])
      );

      assign key_hit[line] = key_rsp[line].hit;
    end
  end else begin : g_clear
    // The clear build passes text straight through and a packet passes when complete.
    assign key_rsp_valid = '0;
    assign key_rsp       = '0;
    assign key_status    = '0;
    assign key_slots     = '0;
    assign key_expiry    = '0;
    assign verdict_soon  = '0;

    for (genvar line = 0; line < Lines; line++) begin : g_line
      assign plain_valid[line]   = blk_valid[line] && (blk[line].kind == BLK_TEXT);
      assign plain[line]         = blk[line].data;
      assign verdict_valid[line] = blk_valid[line] && (blk[line].kind == BLK_TAG);
      assign verdict_pass[line]  = !blk[line].bad;
      assign key_hit[line]       = 1'b1;
    end
  end

  // VERDICT BUFFERS
  logic [1:0][Cfg.HoldPackets-1:0] seq_parked;  // packets parked in seq_arb

  for (genvar line = 0; line < Lines; line++) begin : g_vbuf
    bfh_verdict_buf #(
        .Cfg        (Cfg),
        .EarlyReport(Cfg.Encrypted != 0)
    ) u_vbuf (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .blk_valid_i    (blk_valid[line]),
        .blk_i          (blk[line]),
        .desc_i         (desc[line]),
        .key_hit_i      (key_hit[line]),
        .pt_valid_i     (plain_valid[line]),
        .pt_data_i      (plain[line]),
        .verdict_soon_i (verdict_soon[line]),
        .verdict_valid_i(verdict_valid[line]),
        .verdict_pass_i (verdict_pass[line]),
        .credit_beats_o (credit_beats[line]),
        .credit_pkt_o   (credit_pkt[line]),
        .arb_valid_o    (arb_valid[line]),
        .arb_ready_i    (arb_ready[line]),
        .arb_o          (arb[line]),
        .arb_early_o    (arb_early[line]),
        .arb_late_pass_o(arb_late_pass[line]),
        .disp_valid_i   (disp_valid[line]),
        .disp_i         (disp[line]),
        .parked_i       (seq_parked[line]),
        .src_valid_o    (src_valid[line*LineStreams+:LineStreams]),
        .src_ready_i    (src_ready[line*LineStreams+:LineStreams]),
        .src_o          (src[line*LineStreams+:LineStreams]),
        .src_idle_i     (src_idle[line*LineStreams+:LineStreams]),
        .store_valid_o  (store_valid[line]),
        .store_ready_i  (store_ready[line]),
        .store_o        (store[line]),
        .front_valid_o  (front_valid[line*LineFronts+:LineFronts]),
        .front_ready_i  (front_ready[line*LineFronts+:LineFronts]),
        .front_o        (front[line*LineFronts+:LineFronts]),
        .front_go_i     (front_go[line*LineFronts+:LineFronts]),
        .front_done_i   (front_done[line*LineFronts+:LineFronts])
    );
  end

  // SEQUENCING
  logic [Cfg.Channels-1:0] seq_gap_hold;

  bfh_seq_arb #(
      .Cfg        (Cfg),
      .EarlyReport(Cfg.Encrypted != 0)
  ) u_seq (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .time_i               (time_i),
      .regs_i               (regs),
      .verdict_a_valid_i    (arb_valid[0]),
      .verdict_a_ready_o    (arb_ready[0]),
      .verdict_a_i          (arb[0]),
      .verdict_a_early_i    (arb_early[0]),
      .verdict_a_late_pass_i(arb_late_pass[0]),
      .verdict_b_valid_i    (arb_valid[1]),
      .verdict_b_ready_o    (arb_ready[1]),
      .verdict_b_i          (arb[1]),
      .verdict_b_early_i    (arb_early[1]),
      .verdict_b_late_pass_i(arb_late_pass[1]),
      .verified_i           (verdict_valid),
      .gap_evt_valid_i      (gap_evt_valid),
      .gap_evt_ready_o      (gap_evt_ready),
      .gap_evt_i            (gap_evt),
      .exhaust_valid_i      (exhaust_valid),
      .drain_room_i         (drain_room),
      .exhaust_ready_o      (exhaust_ready),
      .flush_valid_i        (flush_valid),
      .flush_ready_o        (flush_ready),
      .flush_channel_i      (flush_channel),
      .drain_done_valid_i   (drain_done_valid),
      .drain_done_channel_i (drain_done_channel),
      .alloc_valid_i        (alloc_valid),
      .alloc_handle_i       (alloc_handle),
      .alloc_pop_o          (alloc_pop),
      .cells_freed_i        (cells_freed),
      .gap_free_valid_i     (gap_free_valid),
      .gap_free_index_i     (gap_free_index),
      .gap_evict_req_o      (gap_evict_req),
      .gap_lookup_o         (gap_lookup),
      .gap_lookup_by_index_o(gap_lookup_by_index),
      .gap_lookup_index_o   (gap_lookup_index),
      .gap_hit_i            (gap_hit),
      .gap_hit_gen_i        (gap_hit_gen),
      .gap_hit_channel_i    (gap_hit_channel),
      .gap_hit_next_valid_i (gap_hit_next_valid),
      .gap_hit_next_index_i (gap_hit_next_index),
      .gap_read_index_o     (gap_read_index),
      .gap_read_i           (gap_read),
      .gap_op_valid_o       (gap_op_valid),
      .gap_op_o             (gap_op),
      .gap_op_link_o        (gap_op_link),
      .disp_a_valid_o       (disp_valid[0]),
      .disp_a_o             (disp[0]),
      .disp_b_valid_o       (disp_valid[1]),
      .disp_b_o             (disp[1]),
      .list_op_valid_o      (list_valid),
      .list_op_o            (list_op),
      .cnt_valid_o          (cnt_valid),
      .cnt_o                (cnt),
      .lerr_valid_o         (lerr_valid[2]),
      .lerr_o               (lerr[2]),
      .reorder_full_o       (reorder_full),
      .gap_lost_valid_o     (gap_lost_valid),
      .gap_lost_channel_o   (gap_lost_channel),
      .stale_set_valid_o    (stale_set_valid),
      .stale_set_line_o     (stale_set_line),
      .stale_set_channel_o  (stale_set_channel),
      .line_stale_o         (line_stale),
      .parked_o             (seq_parked),
      .gap_hold_o           (seq_gap_hold)
  );

  bfh_gap_mgr #(
      .Cfg(Cfg)
  ) u_gaps (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .time_i           (time_i),
      .regs_i           (regs),
      .line_stale_i     (line_stale),
      .lookup_i         (gap_lookup),
      .lookup_by_index_i(gap_lookup_by_index),
      .lookup_index_i   (gap_lookup_index),
      .hit_o            (gap_hit),
      .hit_gen_o        (gap_hit_gen),
      .hit_channel_o    (gap_hit_channel),
      .hit_next_valid_o (gap_hit_next_valid),
      .hit_next_index_o (gap_hit_next_index),
      .read_index_i     (gap_read_index),
      .read_o           (gap_read),
      .op_valid_i       (gap_op_valid),
      .op_i             (gap_op),
      .op_link_i        (gap_op_link),
      .free_valid_o     (gap_free_valid),
      .free_index_o     (gap_free_index),
      .evict_req_i      (gap_evict_req),
      .gap_hold_i       (seq_gap_hold),
      .evt_valid_o      (gap_evt_valid),
      .evt_ready_i      (gap_evt_ready),
      .evt_o            (gap_evt),
      .gap_full_o       (gap_full),
      .req_valid_o      (retx_req_valid),
      .req_ready_i      (retx_req_ready),
      .req_o            (retx_req),
      .cancel_valid_o   (retx_cancel_valid),
      .cancel_o         (retx_cancel),
      .range_valid_i    (retx_range_valid),
      .range_req_i      (retx_range_req),
      .range_o          (retx_range)
  );

  // REORDER BUFFER
  bfh_reorder #(
      .Cfg(Cfg),
      .DrainLanes(DrainLanes)
  ) u_reorder (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .low_water_i         (regs.low_water),
      .alloc_valid_o       (alloc_valid),
      .alloc_handle_o      (alloc_handle),
      .alloc_pop_i         (alloc_pop),
      .cells_freed_o       (cells_freed),
      .store_a_valid_i     (store_valid[0]),
      .store_a_ready_o     (store_ready[0]),
      .store_a_i           (store[0]),
      .store_b_valid_i     (store_valid[1]),
      .store_b_ready_o     (store_ready[1]),
      .store_b_i           (store[1]),
      .list_valid_i        (list_valid),
      .list_op_i           (list_op),
      .lane_valid_o        (lane_valid),
      .lane_ready_i        (lane_ready),
      .lane_beat_o         (lane_beat),
      .drain_done_valid_i  (drain_done_valid),
      .drain_done_channel_i(drain_done_channel),
      .drain_part_valid_i  (drain_part_valid),
      .drain_part_channel_i(drain_part_channel),
      .exhaust_valid_o     (exhaust_valid),
      .exhaust_ready_i     (exhaust_ready),
      .drain_room_o        (drain_room)
  );

  // DELIVERY
  bfh_deliver #(
      .Cfg       (Cfg),
      .DrainLanes(DrainLanes)
  ) u_deliver (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .line_valid_i        (src_valid),
      .line_ready_o        (src_ready),
      .line_beat_i         (src),
      .line_idle_o         (src_idle),
      .front_valid_i       (front_valid),
      .front_ready_o       (front_ready),
      .front_beat_i        (front),
      .front_go_o          (front_go),
      .front_done_o        (front_done),
      .lane_valid_i        (lane_valid),
      .lane_ready_o        (lane_ready),
      .lane_beat_i         (lane_beat),
      .m_axis_tvalid_o     (msg_tvalid_o),
      .m_axis_tready_i     (msg_tready_i),
      .m_axis_tdata_o      (msg_tdata_o),
      .m_axis_tkeep_o      (msg_tkeep_o),
      .m_axis_tlast_o      (msg_tlast_o),
      .m_axis_tuser_o      (msg_tuser_o),
      .drain_done_valid_o  (drain_done_valid),
      .drain_done_channel_o(drain_done_channel),
      .drain_part_valid_o  (drain_part_valid),
      .drain_part_channel_o(drain_part_channel),
      .line_err_valid_o    (lerr_valid[3]),
      .line_err_o          (lerr[3])
  );

  // RETRANSMISSION
  // Every verified reply is offered to the request slots one cycle after it
  // is taken for classification, when the pass bit of an early report is in.
  logic        reply_taken_q;
  logic        reply_early_q;
  logic        reply_pass_q;
  reply_seen_t reply_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reply_taken_q <= 1'b0;
    end else begin
      reply_taken_q <= arb_valid[1] && arb_ready[1] && (arb[1].line == LINE_R);
    end
  end

  always_ff @(posedge clk_i) begin
    reply_early_q   <= arb_early[1];
    reply_pass_q    <= arb[1].pass;
    reply_q.channel <= arb[1].channel;
    reply_q.seq     <= arb[1].seq;
  end

  assign reply_seen_valid = reply_taken_q && (reply_early_q ? arb_late_pass[1] : reply_pass_q);
  assign reply_seen       = reply_q;

  always_comb begin
    core_glob_inc                    = '0;
    core_glob_inc[GERR_GAP_FULL]     = gap_full;
    core_glob_inc[GERR_REORDER_FULL] = reorder_full;
  end

  bfh_retx_if #(
      .Cfg(Cfg)
  ) u_retx (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .time_i        (time_i),
      .regs_i        (regs),
      .req_valid_i   (retx_req_valid),
      .req_ready_o   (retx_req_ready),
      .req_i         (retx_req),
      .cancel_valid_i(retx_cancel_valid),
      .cancel_i      (retx_cancel),
      .range_valid_o (retx_range_valid),
      .range_req_o   (retx_range_req),
      .range_i       (retx_range),
      .reply_valid_i (reply_seen_valid),
      .reply_i       (reply_seen),
      .tx_tvalid_o   (tx_r_tvalid_o),
      .tx_tready_i   (tx_r_tready_i),
      .tx_tdata_o    (tx_r_tdata_o),
      .tx_tkeep_o    (tx_r_tkeep_o),
      .tx_tlast_o    (tx_r_tlast_o),
      .glob_o        (retx_glob_inc)
  );

  // CONFIGURATION AND STATUS REGISTERS
  flow_entry_t [Cfg.FlowEntries-1:0] flow_table;

  bfh_csr #(
      .Cfg      (Cfg),
      .LerrPorts(LineErrPorts)
  ) u_csr (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .s_axil_awaddr_i    (s_axil_awaddr_i),
      .s_axil_awvalid_i   (s_axil_awvalid_i),
      .s_axil_awready_o   (s_axil_awready_o),
      .s_axil_wdata_i     (s_axil_wdata_i),
      .s_axil_wstrb_i     (s_axil_wstrb_i),
      .s_axil_wvalid_i    (s_axil_wvalid_i),
      .s_axil_wready_o    (s_axil_wready_o),
      .s_axil_bresp_o     (s_axil_bresp_o),
      .s_axil_bvalid_o    (s_axil_bvalid_o),
      .s_axil_bready_i    (s_axil_bready_i),
      .s_axil_araddr_i    (s_axil_araddr_i),
      .s_axil_arvalid_i   (s_axil_arvalid_i),
      .s_axil_arready_o   (s_axil_arready_o),
      .s_axil_rdata_o     (s_axil_rdata_o),
      .s_axil_rresp_o     (s_axil_rresp_o),
      .s_axil_rvalid_o    (s_axil_rvalid_o),
      .s_axil_rready_i    (s_axil_rready_i),
      .regs_o             (regs),
      .flow_o             (flow_table),
      .flush_valid_o      (flush_valid),
      .flush_ready_i      (flush_ready),
      .flush_channel_o    (flush_channel),
      .key_cmd_valid_o    (key_cmd_valid),
      .key_cmd_o          (key_cmd),
      .key_status_i       (key_status),
      .key_slots_i        (key_slots),
      .key_expiry_i       (key_expiry),
      .chan_cnt_valid_i   (cnt_valid),
      .chan_cnt_i         (cnt),
      .lerr_valid_i       (lerr_valid),
      .lerr_i             (lerr),
      .glob_retx_i        (retx_glob_inc),
      .glob_core_i        (core_glob_inc),
      .gap_lost_valid_i   (gap_lost_valid),
      .gap_lost_channel_i (gap_lost_channel),
      .stale_set_valid_i  (stale_set_valid),
      .stale_set_line_i   (stale_set_line),
      .stale_set_channel_i(stale_set_channel),
      .irq_o              (irq_o)
  );

  for (genvar entry = 0; entry < Cfg.FlowEntries; entry++) begin : g_flow
    assign flows[entry] = flow_table[entry];
  end

endmodule

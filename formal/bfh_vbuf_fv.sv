// Verdict buffer of one encrypted line at the formal size, with free neighbours held to their interface rules.
module bfh_vbuf_fv
  import bfh_pkg::*;
#(
    // packet slots and plaintext beats, smaller than the formal build for the unbounded runs
    parameter int unsigned Packets = BfhCfgFormal.HoldPackets,
    parameter int unsigned Beats = BfhCfgFormal.HoldBeats,
    localparam bfh_cfg_t Cfg = '{
        Channels: BfhCfgFormal.Channels,
        SeqWidth: BfhCfgFormal.SeqWidth,
        GapEntries: BfhCfgFormal.GapEntries,
        ReqSlots: BfhCfgFormal.ReqSlots,
        FlowEntries: BfhCfgFormal.FlowEntries,
        Cells: BfhCfgFormal.Cells,
        WindowMax: BfhCfgFormal.WindowMax,
        HoldBeats: Beats,
        HoldPackets: Packets,
        Encrypted: 1
    },
    localparam int unsigned Streams = LineStreams,
    localparam int unsigned Fronts = LineFronts,
    localparam int unsigned Slots = Cfg.HoldPackets,
    localparam int unsigned PktAddrW = $clog2(Cfg.HoldPackets),
    localparam int unsigned PktPtrW = PktAddrW + 1,
    localparam int unsigned CreditW = $clog2(Cfg.HoldBeats + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                    blk_valid_i,
    input line_blk_t               blk_i,
    input pkt_desc_t               desc_i,
    input logic                    key_hit_i,
    input logic                    pt_valid_i,
    input logic      [  BeatW-1:0] pt_data_i,
    input logic                    verdict_soon_i,
    input logic                    verdict_valid_i,
    input logic                    verdict_pass_i,
    input logic                    arb_ready_i,
    input logic                    disp_valid_i,
    input disp_t                   disp_i,
    input logic      [Streams-1:0] src_ready_i,
    input logic      [Streams-1:0] src_idle_i,
    input logic                    store_ready_i,
    input logic      [ Fronts-1:0] front_ready_i,
    input logic      [ Fronts-1:0] front_go_i,
    input logic      [ Fronts-1:0] front_done_i
);

  // DUT
  logic         [CreditW-1:0] credit_beats;
  logic                       credit_pkt;
  logic                       arb_valid;
  arb_verdict_t               arb;
  logic                       arb_early;
  logic                       arb_late_pass;
  logic         [Streams-1:0] src_valid;
  src_beat_t    [Streams-1:0] src;
  logic                       store_valid;
  store_beat_t                store;
  logic         [ Fronts-1:0] front_valid;
  src_beat_t    [ Fronts-1:0] front;

  bfh_verdict_buf #(
      .Cfg        (Cfg),
      .EarlyReport(1'b1)
  ) u_vbuf (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .blk_valid_i    (blk_valid_i),
      .blk_i          (blk_i),
      .desc_i         (desc_i),
      .key_hit_i      (key_hit_i),
      .pt_valid_i     (pt_valid_i),
      .pt_data_i      (pt_data_i),
      .verdict_soon_i (verdict_soon_i),
      .verdict_valid_i(verdict_valid_i),
      .verdict_pass_i (verdict_pass_i),
      .credit_beats_o (credit_beats),
      .credit_pkt_o   (credit_pkt),
      .arb_valid_o    (arb_valid),
      .arb_ready_i    (arb_ready_i),
      .arb_o          (arb),
      .arb_early_o    (arb_early),
      .arb_late_pass_o(arb_late_pass),
      .disp_valid_i   (disp_valid_i),
      .disp_i         (disp_i),
      .parked_i       ('0),
      .src_valid_o    (src_valid),
      .src_ready_i    (src_ready_i),
      .src_o          (src),
      .src_idle_i     (src_idle_i),
      .store_valid_o  (store_valid),
      .store_ready_i  (store_ready_i),
      .store_o        (store),
      .front_valid_o  (front_valid),
      .front_ready_i  (front_ready_i),
      .front_o        (front),
      .front_go_i     (front_go_i),
      .front_done_i   (front_done_i)
  );

  // PROPERTIES
  logic                start;
  logic [PktAddrW-1:0] disp_id;

  assign start   = blk_valid_i && (blk_i.kind == BLK_START);
  assign disp_id = disp_i.pkt_id[PktAddrW-1:0];

  bfh_vbuf_props #(
      .Cfg(Cfg)
  ) u_props (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .start_i           (start),
      .verdict_i         (verdict_valid_i),
      .pass_i            (verdict_pass_i),
      .report_valid_i    (arb_valid),
      .report_ready_i    (arb_ready_i),
      .report_early_i    (arb_early),
      .report_id_i       (arb.pkt_id[PktAddrW-1:0]),
      .report_pass_i     (arb.pass),
      .report_late_pass_i(arb_late_pass),
      .disp_valid_i      (disp_valid_i),
      .disp_id_i         (disp_id),
      .disp_action_i     (disp_i.action),
      .out_valid_i       ({front_valid, store_valid, src_valid}),
      .out_id_i          ({u_vbuf.u_front.slot_loaded_id, u_vbuf.eng_loaded_id})
  );

  // ENVIRONMENT STATE
  // Credits as the parser counts them, the beats and verdicts still owed to
  // started packets, and what seq_arb has been told of each slot.
  localparam int unsigned CountW = 8;

  logic                started_q = 1'b0;
  logic [ CreditW-1:0] pkt_credit_q;
  logic [ CreditW-1:0] beat_credit_q;
  logic [  CountW-1:0] beats_owed_q;
  logic [ PktPtrW-1:0] verdicts_owed_q;
  logic                soon_q;
  logic [   Slots-1:0] told_q;  // the slot's verdict has been reported
  logic [   Slots-1:0] told_pass_q;
  logic [   Slots-1:0] decided_q;
  logic                early_q;
  logic [PktAddrW-1:0] early_id_q;
  logic [  Fronts-1:0] first_out_q;  // a slot's first message has left, its report not yet
  logic [ PktPtrW-1:0] start_ptr_q;
  logic [ BlkCntW-1:0] start_blocks;

  assign start_blocks = BlkCntW'((32'(desc_i.text_bytes) + 15) >> 4);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pkt_credit_q    <= CreditW'(Cfg.HoldPackets);
      beat_credit_q   <= CreditW'(Cfg.HoldBeats);
      beats_owed_q    <= '0;
      verdicts_owed_q <= '0;
      soon_q          <= 1'b0;
      told_q          <= '0;
      told_pass_q     <= '0;
      decided_q       <= '0;
      early_q         <= 1'b0;
      early_id_q      <= '0;
      first_out_q     <= '0;
      start_ptr_q     <= '0;
    end else begin
      pkt_credit_q    <= pkt_credit_q - CreditW'(start) + CreditW'(credit_pkt);
      beat_credit_q   <= beat_credit_q - CreditW'(pt_valid_i) + credit_beats;
      beats_owed_q    <= beats_owed_q + (start ? CountW'(start_blocks) : '0) - CountW'(pt_valid_i);
      verdicts_owed_q <= verdicts_owed_q + PktPtrW'(start) - PktPtrW'(verdict_valid_i);
      soon_q          <= verdict_soon_i;
      early_q         <= arb_valid && arb_ready_i && arb_early;
      early_id_q      <= arb.pkt_id[PktAddrW-1:0];
      if (arb_valid && arb_ready_i && !arb_early) begin
        told_q[arb.pkt_id[PktAddrW-1:0]]      <= 1'b1;
        told_pass_q[arb.pkt_id[PktAddrW-1:0]] <= arb.pass;
      end
      if (early_q) begin
        told_q[early_id_q]      <= 1'b1;
        told_pass_q[early_id_q] <= arb_late_pass;
      end
      if (disp_valid_i) decided_q[disp_id] <= 1'b1;
      if (start) begin
        start_ptr_q                          <= start_ptr_q + 1'b1;
        told_q[start_ptr_q[PktAddrW-1:0]]    <= 1'b0;
        decided_q[start_ptr_q[PktAddrW-1:0]] <= 1'b0;
      end
      for (int k = 0; k < Fronts; k++) begin
        if (front_valid[k] && front_ready_i[k] && front[k].last) first_out_q[k] <= 1'b1;
        if (front_done_i[k]) first_out_q[k] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // ASSUMPTIONS
  always @(posedge clk_i) begin
    // One reset at the start, so every state is reached from reset.
    if (started_q) begin
      assume (rst_ni);
    end else begin
      assume (!rst_ni);
    end

    if (rst_ni) begin
      // The parser sends a START only with a packet credit, for a channel
      // that exists and a text that fits the buffer, scaled here to the
      // formal size (microarchitecture, Line path).
      if (start) begin
        assume (pkt_credit_q != '0);
        assume (32'(desc_i.channel) < Cfg.Channels);
        assume (32'(start_blocks) <= Cfg.HoldBeats);
      end

      // AES writes a plaintext beat only for a block that its packet's
      // descriptor promised, and only with a beat credit (microarchitecture,
      // Line path).
      if (pt_valid_i) begin
        assume (beat_credit_q != '0);
        assume (beats_owed_q != '0);
      end

      // GHASH gives one verdict per started packet in packet order, and
      // announces each one a cycle ahead (microarchitecture, Line path).
      if (verdict_valid_i) assume (verdicts_owed_q != '0);
      assume (verdict_valid_i == soon_q);

      // seq_arb gives one disposition per reported verdict, at least a cycle
      // after the report, and drops every verdict reported as failed
      // (microarchitecture, Records, and Decisions that change only counters).
      if (disp_valid_i) begin
        assume (32'(disp_i.pkt_id) < Cfg.HoldPackets);
        assume (disp_i.action inside {DISP_DROP, DISP_DELIVER, DISP_STORE});
        assume (told_q[disp_id] && !decided_q[disp_id]);
        if (disp_i.action != DISP_DROP) assume (told_pass_q[disp_id]);
      end

      // deliver reports a slot's first message once, a cycle or more after
      // its last beat has left (microarchitecture, Verdict buffer), and one
      // slot a cycle, which the buffer asserts.
      assume ((front_done_i & (front_done_i - 1'b1)) == '0);
      for (int k = 0; k < Fronts; k++) begin
        if (front_done_i[k]) assume (first_out_q[k]);
      end
    end
  end

  // COVER
  // A failed packet is dropped while passed packets leave on a stream, the
  // store engine and a front slot, so the properties are not met vacuously.
  // The last cover sends a passed packet from a slot whose previous packet
  // failed, which is the reach a bounded run must have.
  logic             dropped_failed_q;
  logic [Slots-1:0] after_failed_q;  // the slot's previous packet failed
  logic             reuse_out;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dropped_failed_q <= 1'b0;
      after_failed_q   <= '0;
    end else begin
      if (disp_valid_i && disp_i.action == DISP_DROP && told_q[disp_id] &&
          !told_pass_q[disp_id]) begin
        dropped_failed_q <= 1'b1;
      end
      if (start) begin
        after_failed_q[start_ptr_q[PktAddrW-1:0]] <= u_props.failed_q[start_ptr_q[PktAddrW-1:0]];
      end
    end
  end

  always_comb begin
    reuse_out = 1'b0;
    for (int k = 0; k < Streams; k++) begin
      if (src_valid[k] && after_failed_q[u_vbuf.eng_loaded_id[k]]) reuse_out = 1'b1;
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      cover_stream : cover (dropped_failed_q && src_valid[0] && src_ready_i[0]);
      cover_store : cover (dropped_failed_q && store_valid && store_ready_i);
      cover_front : cover (dropped_failed_q && front_valid[0] && front_ready_i[0]);
      cover_reuse : cover (reuse_out);
    end
  end

endmodule

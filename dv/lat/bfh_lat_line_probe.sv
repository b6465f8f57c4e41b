// Latency probe of one line, from the parser to the verdict buffer's outputs.
module bfh_lat_line_probe #(
    parameter int unsigned Line = 0
) (
    input logic                                     clk_i,
    input logic                                     rst_ni,
    input logic                [bfh_pkg::TimeW-1:0] time_i,
    // parser
    input logic                                     start_i,
    input logic                [bfh_pkg::ChanW-1:0] start_channel_i,
    input logic                [ bfh_pkg::SeqW-1:0] start_seq_i,
    input logic                                     take_i,
    input logic                                     beat_last_i,
    input logic                [bfh_pkg::TimeW-1:0] beat_time_i,
    input logic                                     blk_valid_i,
    input bfh_pkg::line_blk_t                       blk_i,
    input bfh_pkg::pkt_desc_t                       desc_i,
    // AES and GHASH
    input logic                                     ekj0_valid_i,
    input logic                                     verdict_valid_i,
    input logic                                     verdict_pass_i,
    // verdict buffer
    input logic                                     arb_valid_i,
    input logic                                     arb_ready_i,
    input bfh_pkg::arb_verdict_t                    arb_i,
    input logic                                     disp_valid_i,
    input bfh_pkg::disp_t                           disp_i,
    input logic               [bfh_pkg::LineStreams-1:0] src_valid_i,
    input logic               [bfh_pkg::LineStreams-1:0] src_ready_i,
    input bfh_pkg::src_beat_t [bfh_pkg::LineStreams-1:0] src_i,
    input logic                                     store_valid_i,
    input logic                                     store_ready_i,
    input bfh_pkg::store_beat_t                     store_i
);

  import bfh_pkg::*;

  typedef struct packed {
    logic [ChanW-1:0] channel;
    logic [SeqW-1:0]  seq;
  } key_t;

  task automatic event_at(input string tag, input longint unsigned stamp, input key_t key,
                          input int detail);
    $display("EV %0d %s %0d %0d %0d %0d", stamp, tag, Line, key.channel, key.seq, detail);
  endtask

  key_t tag_queue[$];
  key_t mask_queue[$];
  key_t verdict_queue[$];
  key_t disp_queue[$];
  key_t frame;
  bit open;
  bit report_seen;
  bit src_seen[bfh_pkg::LineStreams];

  always @(posedge clk_i) begin
    key_t key;
    if (rst_ni) begin
      if (start_i) begin
        key = '{channel: start_channel_i, seq: start_seq_i};
        if (beat_last_i) begin
          event_at("L", beat_time_i, key, 0);
        end else begin
          frame = key;
          open  = 1;
        end
      end else if (open && take_i && beat_last_i) begin
        event_at("L", beat_time_i, frame, 0);
        open = 0;
      end
      if (blk_valid_i && blk_i.kind == BLK_START) begin
        key = '{channel: desc_i.channel, seq: desc_i.seq};
        event_at("S", time_i, key, 0);
        tag_queue.push_back(key);
        mask_queue.push_back(key);
        verdict_queue.push_back(key);
      end
      if (blk_valid_i && blk_i.kind == BLK_TAG && tag_queue.size() != 0) begin
        event_at("T", time_i, tag_queue.pop_front(), 0);
      end
      if (ekj0_valid_i && mask_queue.size() != 0) begin
        event_at("E", time_i, mask_queue.pop_front(), 0);
      end
      if (verdict_valid_i && verdict_queue.size() != 0) begin
        event_at("V", time_i, verdict_queue.pop_front(), int'(verdict_pass_i));
      end
      if (arb_valid_i) begin
        key = '{channel: arb_i.channel, seq: arb_i.seq};
        if (!report_seen) event_at("RV", time_i, key, int'(arb_i.line));
        report_seen = 1;
        if (arb_ready_i) begin
          event_at("RH", time_i, key, int'(arb_i.line));
          disp_queue.push_back(key);
          report_seen = 0;
        end
      end
      if (disp_valid_i && disp_queue.size() != 0) begin
        event_at("D", time_i, disp_queue.pop_front(), int'(disp_i.action));
      end
      for (int k = 0; k < bfh_pkg::LineStreams; k++) begin
        if (src_valid_i[k] && src_i[k].first) begin
          key = '{channel: src_i[k].hdr.channel, seq: src_i[k].hdr.seq};
          if (!src_seen[k]) event_at("FV", time_i, key, 0);
          src_seen[k] = 1;
          if (src_ready_i[k]) begin
            event_at("FH", time_i, key, 0);
            src_seen[k] = 0;
          end
        end
      end
      if (store_valid_i && store_ready_i && store_i.first) begin
        key = '{channel: store_i.hdr.channel, seq: store_i.hdr.seq};
        event_at("ST", time_i, key, 0);
      end
    end
  end

endmodule

bind bfh_core bfh_lat_line_probe #(
    .Line(0)
) u_lat_line_a (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .time_i         (time_i),
    .start_i        (u_parse_a.start_go),
    .start_channel_i(u_parse_a.hdr_channel),
    .start_seq_i    (u_parse_a.seq3),
    .take_i         (u_parse_a.take),
    .beat_last_i    (u_parse_a.in_beat.last),
    .beat_time_i    (u_parse_a.in_beat.time_stamp),
    .blk_valid_i    (u_parse_a.blk_valid_o),
    .blk_i          (u_parse_a.blk_o),
    .desc_i         (u_parse_a.desc_o),
    .ekj0_valid_i   (g_crypto.g_line[0].u_aes.ekj0_valid_o),
    .verdict_valid_i(g_crypto.g_line[0].u_ghash.verdict_valid_o),
    .verdict_pass_i (g_crypto.g_line[0].u_ghash.verdict_pass_o),
    .arb_valid_i    (g_vbuf[0].u_vbuf.arb_valid_o),
    .arb_ready_i    (g_vbuf[0].u_vbuf.arb_ready_i),
    .arb_i          (g_vbuf[0].u_vbuf.arb_o),
    .disp_valid_i   (g_vbuf[0].u_vbuf.disp_valid_i),
    .disp_i         (g_vbuf[0].u_vbuf.disp_i),
    .src_valid_i    (g_vbuf[0].u_vbuf.src_valid_o),
    .src_ready_i    (g_vbuf[0].u_vbuf.src_ready_i),
    .src_i          (g_vbuf[0].u_vbuf.src_o),
    .store_valid_i  (g_vbuf[0].u_vbuf.store_valid_o),
    .store_ready_i  (g_vbuf[0].u_vbuf.store_ready_i),
    .store_i        (g_vbuf[0].u_vbuf.store_o)
);

bind bfh_core bfh_lat_line_probe #(
    .Line(1)
) u_lat_line_b (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .time_i         (time_i),
    .start_i        (u_parse_b.start_go),
    .start_channel_i(u_parse_b.hdr_channel),
    .start_seq_i    (u_parse_b.seq3),
    .take_i         (u_parse_b.take),
    .beat_last_i    (u_parse_b.in_beat.last),
    .beat_time_i    (u_parse_b.in_beat.time_stamp),
    .blk_valid_i    (u_parse_b.blk_valid_o),
    .blk_i          (u_parse_b.blk_o),
    .desc_i         (u_parse_b.desc_o),
    .ekj0_valid_i   (g_crypto.g_line[1].u_aes.ekj0_valid_o),
    .verdict_valid_i(g_crypto.g_line[1].u_ghash.verdict_valid_o),
    .verdict_pass_i (g_crypto.g_line[1].u_ghash.verdict_pass_o),
    .arb_valid_i    (g_vbuf[1].u_vbuf.arb_valid_o),
    .arb_ready_i    (g_vbuf[1].u_vbuf.arb_ready_i),
    .arb_i          (g_vbuf[1].u_vbuf.arb_o),
    .disp_valid_i   (g_vbuf[1].u_vbuf.disp_valid_i),
    .disp_i         (g_vbuf[1].u_vbuf.disp_i),
    .src_valid_i    (g_vbuf[1].u_vbuf.src_valid_o),
    .src_ready_i    (g_vbuf[1].u_vbuf.src_ready_i),
    .src_i          (g_vbuf[1].u_vbuf.src_o),
    .store_valid_i  (g_vbuf[1].u_vbuf.store_valid_o),
    .store_ready_i  (g_vbuf[1].u_vbuf.store_ready_i),
    .store_i        (g_vbuf[1].u_vbuf.store_o)
);

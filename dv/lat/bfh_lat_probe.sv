// Latency probe that prints one line per pipeline event of every packet.
module bfh_lat_probe (
    input logic                                    clk_i,
    input logic                                    rst_ni,
    input logic               [bfh_pkg::TimeW-1:0] time_i,
    input logic                                    drain_valid_i,
    input logic                                    drain_ready_i,
    input bfh_pkg::src_beat_t                      drain_beat_i,
    input logic                                    msg_tvalid_i,
    input logic                                    msg_tready_i,
    input bfh_pkg::msg_user_t                      msg_tuser_i
);

  import bfh_pkg::*;
  import bfh_seq_pkg::*;

  typedef struct packed {
    logic [ChanW-1:0] channel;
    logic [SeqW-1:0]  seq;
  } key_t;

  task automatic event_at(input string tag, input longint unsigned stamp, input int line,
                          input key_t key, input int detail);
    $display("EV %0d %s %0d %0d %0d %0d", stamp, tag, line, key.channel, key.seq, detail);
  endtask

  // LINE A
  key_t tag_a[$];
  key_t mask_a[$];
  key_t verdict_a[$];
  key_t disp_a[$];
  key_t frame_a;
  bit open_a;
  bit report_seen_a;
  bit src_seen_a;

  always @(posedge clk_i) begin
    key_t key;
    if (rst_ni) begin
      if (u_parse_a.start_go) begin
        key = '{channel: u_parse_a.channel_q[ChanW-1:0], seq: u_parse_a.seq3};
        if (u_parse_a.in_beat.last) begin
          event_at("L", u_parse_a.in_beat.time_stamp, 0, key, 0);
        end else begin
          frame_a = key;
          open_a  = 1;
        end
      end else if (open_a && u_parse_a.take && u_parse_a.in_beat.last) begin
        event_at("L", u_parse_a.in_beat.time_stamp, 0, frame_a, 0);
        open_a = 0;
      end
      if (u_parse_a.blk_valid_o && u_parse_a.blk_o.kind == BLK_START) begin
        key = '{channel: u_parse_a.desc_o.channel, seq: u_parse_a.desc_o.seq};
        event_at("S", time_i, 0, key, 0);
        tag_a.push_back(key);
        mask_a.push_back(key);
        verdict_a.push_back(key);
      end
      if (u_parse_a.blk_valid_o && u_parse_a.blk_o.kind == BLK_TAG && tag_a.size() != 0) begin
        event_at("T", time_i, 0, tag_a.pop_front(), 0);
      end
      if (g_crypto.g_line[0].u_aes.ekj0_valid_o && mask_a.size() != 0) begin
        event_at("E", time_i, 0, mask_a.pop_front(), 0);
      end
      if (g_crypto.g_line[0].u_ghash.verdict_valid_o && verdict_a.size() != 0) begin
        event_at("V", time_i, 0, verdict_a.pop_front(),
                 int'(g_crypto.g_line[0].u_ghash.verdict_pass_o));
      end
      if (g_vbuf[0].u_vbuf.arb_valid_o) begin
        key = '{channel: g_vbuf[0].u_vbuf.arb_o.channel, seq: g_vbuf[0].u_vbuf.arb_o.seq};
        if (!report_seen_a) event_at("RV", time_i, 0, key, int'(g_vbuf[0].u_vbuf.arb_o.line));
        report_seen_a = 1;
        if (g_vbuf[0].u_vbuf.arb_ready_i) begin
          event_at("RH", time_i, 0, key, int'(g_vbuf[0].u_vbuf.arb_o.line));
          disp_a.push_back(key);
          report_seen_a = 0;
        end
      end
      if (g_vbuf[0].u_vbuf.disp_valid_i && disp_a.size() != 0) begin
        event_at("D", time_i, 0, disp_a.pop_front(), int'(g_vbuf[0].u_vbuf.disp_i.action));
      end
      if (g_vbuf[0].u_vbuf.src_valid_o && g_vbuf[0].u_vbuf.src_o.first) begin
        key = '{channel: g_vbuf[0].u_vbuf.src_o.hdr.channel, seq: g_vbuf[0].u_vbuf.src_o.hdr.seq};
        if (!src_seen_a) event_at("FV", time_i, 0, key, 0);
        src_seen_a = 1;
        if (g_vbuf[0].u_vbuf.src_ready_i) begin
          event_at("FH", time_i, 0, key, 0);
          src_seen_a = 0;
        end
      end
      if (g_vbuf[0].u_vbuf.store_valid_o && g_vbuf[0].u_vbuf.store_ready_i &&
          g_vbuf[0].u_vbuf.store_o.first) begin
        key = '{
            channel: g_vbuf[0].u_vbuf.store_o.hdr.channel,
            seq: g_vbuf[0].u_vbuf.store_o.hdr.seq
        };
        event_at("ST", time_i, 0, key, 0);
      end
    end
  end

  // LINE B
  key_t tag_b[$];
  key_t mask_b[$];
  key_t verdict_b[$];
  key_t disp_b[$];
  key_t frame_b;
  bit open_b;
  bit report_seen_b;
  bit src_seen_b;

  always @(posedge clk_i) begin
    key_t key;
    if (rst_ni) begin
      if (u_parse_b.start_go) begin
        key = '{channel: u_parse_b.channel_q[ChanW-1:0], seq: u_parse_b.seq3};
        if (u_parse_b.in_beat.last) begin
          event_at("L", u_parse_b.in_beat.time_stamp, 1, key, 0);
        end else begin
          frame_b = key;
          open_b  = 1;
        end
      end else if (open_b && u_parse_b.take && u_parse_b.in_beat.last) begin
        event_at("L", u_parse_b.in_beat.time_stamp, 1, frame_b, 0);
        open_b = 0;
      end
      if (u_parse_b.blk_valid_o && u_parse_b.blk_o.kind == BLK_START) begin
        key = '{channel: u_parse_b.desc_o.channel, seq: u_parse_b.desc_o.seq};
        event_at("S", time_i, 1, key, 0);
        tag_b.push_back(key);
        mask_b.push_back(key);
        verdict_b.push_back(key);
      end
      if (u_parse_b.blk_valid_o && u_parse_b.blk_o.kind == BLK_TAG && tag_b.size() != 0) begin
        event_at("T", time_i, 1, tag_b.pop_front(), 0);
      end
      if (g_crypto.g_line[1].u_aes.ekj0_valid_o && mask_b.size() != 0) begin
        event_at("E", time_i, 1, mask_b.pop_front(), 0);
      end
      if (g_crypto.g_line[1].u_ghash.verdict_valid_o && verdict_b.size() != 0) begin
        event_at("V", time_i, 1, verdict_b.pop_front(),
                 int'(g_crypto.g_line[1].u_ghash.verdict_pass_o));
      end
      if (g_vbuf[1].u_vbuf.arb_valid_o) begin
        key = '{channel: g_vbuf[1].u_vbuf.arb_o.channel, seq: g_vbuf[1].u_vbuf.arb_o.seq};
        if (!report_seen_b) event_at("RV", time_i, 1, key, int'(g_vbuf[1].u_vbuf.arb_o.line));
        report_seen_b = 1;
        if (g_vbuf[1].u_vbuf.arb_ready_i) begin
          event_at("RH", time_i, 1, key, int'(g_vbuf[1].u_vbuf.arb_o.line));
          disp_b.push_back(key);
          report_seen_b = 0;
        end
      end
      if (g_vbuf[1].u_vbuf.disp_valid_i && disp_b.size() != 0) begin
        event_at("D", time_i, 1, disp_b.pop_front(), int'(g_vbuf[1].u_vbuf.disp_i.action));
      end
      if (g_vbuf[1].u_vbuf.src_valid_o && g_vbuf[1].u_vbuf.src_o.first) begin
        key = '{channel: g_vbuf[1].u_vbuf.src_o.hdr.channel, seq: g_vbuf[1].u_vbuf.src_o.hdr.seq};
        if (!src_seen_b) event_at("FV", time_i, 1, key, 0);
        src_seen_b = 1;
        if (g_vbuf[1].u_vbuf.src_ready_i) begin
          event_at("FH", time_i, 1, key, 0);
          src_seen_b = 0;
        end
      end
      if (g_vbuf[1].u_vbuf.store_valid_o && g_vbuf[1].u_vbuf.store_ready_i &&
          g_vbuf[1].u_vbuf.store_o.first) begin
        key = '{
            channel: g_vbuf[1].u_vbuf.store_o.hdr.channel,
            seq: g_vbuf[1].u_vbuf.store_o.hdr.seq
        };
        event_at("ST", time_i, 1, key, 0);
      end
    end
  end

  // SEQUENCING, DRAIN AND OUTPUT
  bit                   drain_seen;
  bit                   out_open   [32];
  logic      [SeqW-1:0] out_seq    [32];
  rec_kind_e            out_kind   [32];

  always @(posedge clk_i) begin
    key_t key;
    if (rst_ni) begin
      if (u_seq.s1_q.valid) begin
        key = '{channel: u_seq.s1_q.channel, seq: u_seq.s1_q.seq};
        // decision cycle: verdicts carry their class, follow-ups their step
        if (u_seq.s1_q.kind == EV_VERDICT) begin
          event_at("C", time_i, int'(u_seq.s1_q.line_b), key, int'(u_seq.s1_q.cls));
        end else begin
          event_at("CX", time_i, int'(u_seq.s1_q.kind), key, int'(u_seq.s1_q.follow.kind));
        end
      end
      if (u_seq.list_op_valid_o) begin
        key = '{channel: u_seq.list_op_o.channel, seq: u_seq.list_op_o.seq};
        event_at("LO", time_i, 0, key, int'(u_seq.list_op_o.op));
      end
      if (drain_valid_i && drain_beat_i.first) begin
        key = '{channel: drain_beat_i.hdr.channel, seq: drain_beat_i.hdr.seq};
        if (!drain_seen) event_at("DV", time_i, int'(drain_beat_i.hdr.kind), key, 0);
        drain_seen = 1;
        if (drain_ready_i) begin
          event_at("DH", time_i, int'(drain_beat_i.hdr.kind), key, 0);
          drain_seen = 0;
        end
      end
      if (msg_tvalid_i && msg_tready_i) begin
        key = '{channel: msg_tuser_i.channel, seq: msg_tuser_i.seq};
        if (!out_open[key.channel] || out_seq[key.channel] != key.seq ||
            out_kind[key.channel] != msg_tuser_i.kind) begin
          event_at("O", time_i, int'(msg_tuser_i.line), key, int'(msg_tuser_i.kind));
        end
        out_open[key.channel] = 1;
        out_seq[key.channel]  = key.seq;
        out_kind[key.channel] = msg_tuser_i.kind;
      end
    end
  end

endmodule

bind bfh_core bfh_lat_probe u_lat_probe (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .time_i(time_i),
    .drain_valid_i(drain_valid),
    .drain_ready_i(drain_ready),
    .drain_beat_i(drain_beat),
    .msg_tvalid_i(msg_tvalid_o),
    .msg_tready_i(msg_tready_i),
    .msg_tuser_i(msg_tuser_o)
);

module bfh_lat_deliver_probe (
    input logic clk_i,
    input logic rst_ni,
    input logic [bfh_pkg::TimeW-1:0] time_i
);
  always @(posedge clk_i) begin
    if (rst_ni && $test$plusargs("lat_deliver")) begin
      $display(
          "DL %0d valid %b grant %b locked %b out_push %b ready %b beat %b last %b ch %0d %0d %0d",
          time_i, u_deliver.item_valid, u_deliver.grant, u_deliver.locked, u_deliver.out_push,
          u_deliver.out_ready, u_deliver.item_beat, u_deliver.item_last,
          u_deliver.item_user[0].channel, u_deliver.item_user[1].channel,
          u_deliver.item_user[2].channel);
    end
  end
endmodule

bind bfh_core bfh_lat_deliver_probe u_lat_deliver_probe (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .time_i(time_i)
);

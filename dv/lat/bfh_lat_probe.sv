// Latency probe of the sequencing, drain and output events of every packet.
module bfh_lat_probe (
    input logic                                    clk_i,
    input logic                                    rst_ni,
    input logic               [bfh_pkg::TimeW-1:0] time_i,
    // the drain's two lanes
    input logic               [               1:0] drain_valid_i,
    input logic               [               1:0] drain_ready_i,
    input bfh_pkg::src_beat_t                      drain_beat_i [2],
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

  // SEQUENCING, DRAIN AND OUTPUT
  bit                   drain_seen [2];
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
      for (int lane = 0; lane < 2; lane++) begin
        if (drain_valid_i[lane] && drain_beat_i[lane].first) begin
          key = '{channel: drain_beat_i[lane].hdr.channel, seq: drain_beat_i[lane].hdr.seq};
          if (!drain_seen[lane]) event_at("DV", time_i, int'(drain_beat_i[lane].hdr.kind), key, 0);
          drain_seen[lane] = 1;
          if (drain_ready_i[lane]) begin
            event_at("DH", time_i, int'(drain_beat_i[lane].hdr.kind), key, 0);
            drain_seen[lane] = 0;
          end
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
    .drain_valid_i({long_valid, short_valid}),
    .drain_ready_i({long_ready, short_ready}),
    .drain_beat_i('{short_beat, long_beat}),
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

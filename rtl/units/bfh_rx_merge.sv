// Input registers of a line parser and the frame-level merge of the reply MAC.
module bfh_rx_merge #(
    parameter type beat_t     = logic,
    parameter bit  ReplyMerge = 1'b0
) (
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic [bfh_pkg::TimeW-1:0] time_i,

    // Line MAC
    input  logic [bfh_pkg::BeatW-1:0] line_tdata_i,
    input  logic [bfh_pkg::KeepW-1:0] line_tkeep_i,
    input  logic                      line_tlast_i,
    input  logic                      line_tuser_i,
    input  logic                      line_tvalid_i,
    output logic                      line_tready_o,

    // Reply MAC
    input  logic [bfh_pkg::BeatW-1:0] reply_tdata_i,
    input  logic [bfh_pkg::KeepW-1:0] reply_tkeep_i,
    input  logic                      reply_tlast_i,
    input  logic                      reply_tuser_i,
    input  logic                      reply_tvalid_i,
    output logic                      reply_tready_o,

    // Merged beats
    output logic  out_valid_o,
    input  logic  out_ready_i,
    output beat_t out_beat_o
);

  import bfh_pkg::*;

  // Reorders the AXI4-Stream lanes so that wire byte 0 sits in bits 127:120
  function automatic logic [BeatW-1:0] wire_order(input logic [BeatW-1:0] tdata);
    for (int unsigned i = 0; i < KeepW; i++) begin
      wire_order[BeatW-1-8*i-:8] = tdata[8*i+:8];
    end
  endfunction

  beat_t line_in;
  beat_t line_beat;
  logic  line_in_ready;
  logic  line_valid;
  logic  line_pop;

  beat_t reply_beat;
  logic  reply_valid;
  logic  reply_pop;

  logic  busy_q;
  logic  from_reply_q;
  logic  pick_reply;

  // LINE INPUT REGISTER
  always_comb begin
    line_in = '0;
    line_in.data = wire_order(line_tdata_i);
    line_in.keep = line_tkeep_i;
    line_in.last = line_tlast_i;
    line_in.user = line_tuser_i;
    line_in.time_stamp = time_i;
  end

  // Ready is forced low while reset is asserted, because the skid buffer
  // reports space during reset.
  assign line_tready_o = line_in_ready && rst_ni;

  bfh_skid #(
      .T(beat_t)
  ) u_line_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (line_tvalid_i),
      .in_ready_o (line_in_ready),
      .in_data_i  (line_in),
      .out_valid_o(line_valid),
      .out_ready_i(line_pop),
      .out_data_o (line_beat)
  );

  // REPLY INPUT REGISTER
  if (ReplyMerge) begin : g_reply
    beat_t reply_in;
    logic  reply_in_ready;

    always_comb begin
      reply_in = '0;
      reply_in.data = wire_order(reply_tdata_i);
      reply_in.keep = reply_tkeep_i;
      reply_in.last = reply_tlast_i;
      reply_in.user = reply_tuser_i;
      reply_in.from_reply = 1'b1;
      reply_in.time_stamp = time_i;
    end

    assign reply_tready_o = reply_in_ready && rst_ni;

    bfh_skid #(
        .T(beat_t)
    ) u_reply_skid (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (reply_tvalid_i),
        .in_ready_o (reply_in_ready),
        .in_data_i  (reply_in),
        .out_valid_o(reply_valid),
        .out_ready_i(reply_pop),
        .out_data_o (reply_beat)
    );
  end else begin : g_no_reply
    logic unused_reply;

    assign unused_reply = ^{reply_tdata_i, reply_tkeep_i, reply_tlast_i, reply_tuser_i,
                            reply_tvalid_i};
    assign reply_tready_o = 1'b0;
    assign reply_valid = 1'b0;
    assign reply_beat = '0;
  end

  // FRAME ARBITER
  // Line frames win at a frame boundary, and a frame runs to its last beat.
  assign pick_reply = busy_q ? from_reply_q : (!line_valid && reply_valid);
  assign out_valid_o = pick_reply ? reply_valid : line_valid;
  assign out_beat_o = pick_reply ? reply_beat : line_beat;
  assign line_pop = out_ready_i && !pick_reply;
  assign reply_pop = out_ready_i && pick_reply;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q       <= 1'b0;
      from_reply_q <= 1'b0;
    end else if (out_valid_o && out_ready_i) begin
      busy_q       <= !out_beat_o.last;
      from_reply_q <= pick_reply;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy_q && !from_reply_q |-> !reply_pop)
  else $error("bfh_rx_merge: reply taken inside a line frame");
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy_q && from_reply_q |-> !line_pop)
  else $error("bfh_rx_merge: line taken inside a reply frame");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !busy_q && line_valid |-> !pick_reply)
  else $error("bfh_rx_merge: reply chosen while a line frame waits");
`endif

endmodule

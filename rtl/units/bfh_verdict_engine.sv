// Fetch engine of a verdict buffer, which loads one packet at a time and sends its plaintext.
module bfh_verdict_engine #(
    parameter  bfh_pkg::bfh_cfg_t Cfg        = bfh_pkg::BfhCfgEnc,
    // Descriptor record of bfh_verdict_buf
    parameter  type               held_t     = logic,
    parameter  type               disp_t     = bfh_pkg::disp_t,
    parameter  type               src_beat_t = bfh_pkg::src_beat_t,
    localparam int unsigned       PktAddrW   = $clog2(Cfg.HoldPackets),
    localparam int unsigned       BeatAddrW  = $clog2(Cfg.HoldBeats),
    localparam int unsigned       BeatPtrW   = BeatAddrW + 2
) (
    input logic clk_i,
    input logic rst_ni,

    // Disposition in hand, and the packet to load: the registered one in
    // hand, or one expected to be decided next
    input logic                 hand_valid_i,
    input disp_t                hand_i,
    input logic                 load_valid_i,
    input logic  [PktAddrW-1:0] load_id_i,

    // Descriptor read, data one cycle after the grant
    output logic                 desc_want_o,
    output logic  [PktAddrW-1:0] desc_addr_o,
    input  logic                 desc_grant_i,
    input  held_t                desc_i,

    // Plaintext read from the bank of the beat's parity, data one cycle after the grant
    output logic                                     fetch_want_o,
    output logic [BeatAddrW-1:0]                     fetch_addr_o,
    input  logic                                     fetch_grant_i,
    input  logic [          1:0][bfh_pkg::BeatW-1:0] bank_data_i,

    // Plaintext as it is written
    input logic                      beat_in_i,
    input logic [bfh_pkg::BeatW-1:0] beat_data_i,
    input logic [      BeatPtrW-1:0] write_ptr_i,

    // Packet out
    output logic                           out_valid_o,
    input  logic                           out_ready_i,
    output src_beat_t                      out_o,
    output logic                           out_empty_o,   // packet without text
    output logic                           take_o,        // a beat or an empty packet leaves
    output logic                           done_o,        // the packet's last beat leaves
    // The same for a disposition held in a register, without the arriving one
    input  logic                           held_valid_i,
    input  logic      [      PktAddrW-1:0] held_id_i,
    output logic                           done_held_o,
    output logic                           loaded_o,
    output logic      [      PktAddrW-1:0] loaded_id_o,
    output logic      [bfh_pkg::ChanW-1:0] channel_o
);

  import bfh_pkg::*;

  localparam int unsigned FetchDepth = 4;  // plaintext beats fetched ahead
  localparam int unsigned FetchCntW = $clog2(FetchDepth + 1);
  localparam int unsigned SelectCopies = 4;
  localparam int unsigned SelectBits = BeatW / SelectCopies;

  function automatic logic [BlkCntW-1:0] text_blocks(input logic [LenW-1:0] text_bytes);
    return BlkCntW'((32'(text_bytes) + 15) >> 4);
  endfunction

  // LOADED PACKET
  // The engine loads the packet that it is given, which is the packet in hand
  // from the cycle after its disposition. A disposition that finds its packet
  // loaded sends the first beat at once. A packet that has begun to leave
  // stays until its last beat.
  logic                 pkt_valid_q;  // pkt_q names the packet being read or loaded
  logic  [PktAddrW-1:0] pkt_q;
  logic                 reading_q;  // descriptor read of pkt_q in flight
  logic                 loaded_q;  // head_q holds the descriptor of pkt_q
  held_t                head_q;
  logic  [ BlkCntW-1:0] head_blocks_q;
  logic  [ BlkCntW-1:0] out_cnt_q;
  logic                 target_valid;
  logic  [PktAddrW-1:0] target;
  logic                 reload;
  logic                 done;

  assign target_valid = load_valid_i;
  assign target       = load_id_i;
  assign desc_want_o  = target_valid && (out_cnt_q == '0) && !(pkt_valid_q && pkt_q == target);
  assign desc_addr_o  = target;
  assign reload       = desc_want_o && desc_grant_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pkt_valid_q <= 1'b0;
      pkt_q       <= '0;
      reading_q   <= 1'b0;
      loaded_q    <= 1'b0;
    end else if (reload) begin
      pkt_valid_q <= 1'b1;
      pkt_q       <= target;
      reading_q   <= 1'b1;
      loaded_q    <= 1'b0;
    end else if (done || !target_valid) begin
      // A load without a target is dropped, because its slot can be freed
      // and taken by a new packet.
      pkt_valid_q <= 1'b0;
      reading_q   <= 1'b0;
      loaded_q    <= 1'b0;
    end else if (reading_q) begin
      reading_q <= 1'b0;
      loaded_q  <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (reading_q) begin
      head_q        <= desc_i;
      head_blocks_q <= text_blocks(desc_i.text_bytes);
    end
  end

  // PLAINTEXT FETCH
  // Beats are fetched as soon as they are written, also before the
  // disposition, into a small queue in front of the output. A beat written
  // while every earlier one is already queued bypasses the RAM, because the
  // plaintext of a short packet arrives after its verdict. With the queue
  // empty it goes straight out, and it is queued unless it leaves at once.
  logic [  BlkCntW-1:0] fetch_cnt_q;
  logic                 fetch_pending_q;
  logic                 fetch_bank_q;
  logic [ BeatPtrW-1:0] ahead;  // written beats past the next one to fetch
  logic                 fetch_issue;
  logic                 fetch_through;
  logic                 through_direct;
  logic                 through_push;
  logic                 beat_valid;
  logic [    BeatW-1:0] beat_out;
  logic [FetchCntW-1:0] beat_count;
  logic                 beat_space;
  logic                 beat_pop;
  logic                 flush;

  assign ahead = write_ptr_i - head_q.base - BeatPtrW'(fetch_cnt_q);
  assign fetch_want_o = loaded_q && (fetch_cnt_q != head_blocks_q) &&
      (ahead != '0) && !ahead[BeatPtrW-1] &&
      (32'(beat_count) + 32'(fetch_pending_q) < FetchDepth);
  assign fetch_addr_o = head_q.base[BeatAddrW-1:0] + BeatAddrW'(fetch_cnt_q);
  assign fetch_issue = fetch_want_o && fetch_grant_i;
  assign fetch_through = beat_in_i && loaded_q && !fetch_pending_q &&
      (fetch_cnt_q != head_blocks_q) && (ahead == '0) && (32'(beat_count) < FetchDepth);
  // A beat read from the RAM or written through while the queue is empty
  // can leave at once, and it is queued unless it does.
  assign through_direct = (fetch_pending_q || fetch_through) && !beat_valid;
  assign through_push = (fetch_pending_q || fetch_through) && !(through_direct && beat_pop);
  assign flush = done || reload || !target_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_cnt_q     <= '0;
      fetch_pending_q <= 1'b0;
      fetch_bank_q    <= 1'b0;
    end else begin
      // A read issued as the packet changes is dropped, because the queue
      // is flushed in that cycle and its data would belong to the old one.
      fetch_pending_q <= fetch_issue && !flush;
      fetch_bank_q    <= fetch_addr_o[0];
      if (flush) fetch_cnt_q <= '0;
      else if (fetch_issue || fetch_through) fetch_cnt_q <= fetch_cnt_q + 1'b1;
    end
  end

  // Copies of fetch_pending_q for the queue input select
  (* keep *)
  logic [SelectCopies-1:0] fetch_select_q;
  logic [       BeatW-1:0] fetch_data;
  logic [       BeatW-1:0] fetch_in;

  // The fetch flag also decides whether a written beat goes straight out.
  // Copies that synthesis keeps apart drive the wide data select, so the
  // flag itself stays lightly loaded.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_select_q <= '0;
    end else begin
      fetch_select_q <= {SelectCopies{fetch_issue && !flush}};
    end
  end

  assign fetch_data = bank_data_i[fetch_bank_q];

  for (genvar b = 0; b < BeatW; b++) begin : gen_fetch_bit
    assign fetch_in[b] = fetch_select_q[b/SelectBits] ? fetch_data[b] : beat_data_i[b];
  end

  // A fetch in flight when the packet changes is dropped by the flush
  bfh_fifo #(
      .T    (logic [BeatW-1:0]),
      .Depth(FetchDepth)
  ) u_beat_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush),
      .in_valid_i (through_push),
      .in_ready_o (beat_space),
      .in_data_i  (fetch_in),
      .out_valid_o(beat_valid),
      .out_ready_i(beat_pop),
      .out_data_o (beat_out),
      .count_o    (beat_count)
  );

  // PACKET OUT
  logic      head_ready;
  logic      empty_pkt;
  logic      out_last;
  logic      out_take;
  item_hdr_t hdr;

  // A loaded packet that is being replaced by a new load is not sent, which
  // keeps the reload off the disposition path.
  assign head_ready = loaded_q && hand_valid_i && (hand_i.pkt_id == pkt_q) && !desc_want_o;
  assign empty_pkt  = (head_blocks_q == '0);
  assign out_last   = empty_pkt || (out_cnt_q == head_blocks_q - 1'b1);

  always_comb begin
    hdr            = '0;
    hdr.kind       = KIND_DATA;
    hdr.line       = head_q.line;
    hdr.channel    = head_q.channel;
    hdr.seq        = head_q.seq;
    hdr.msg_count  = head_q.msg_count;
    hdr.text_bytes = head_q.text_bytes;
    hdr.time_stamp = head_q.time_stamp;
    hdr.ticket     = hand_i.ticket;
  end

  always_comb begin
    out_o          = '0;
    out_o.hdr      = hdr;
    out_o.data     = empty_pkt ? '0 : (beat_valid ? beat_out : fetch_in);
    out_o.first    = (out_cnt_q == '0);
    out_o.last     = out_last;
    out_o.rec_last = out_last;
  end

  assign out_valid_o = head_ready && (empty_pkt || beat_valid || through_direct);
  assign out_take    = out_valid_o && out_ready_i;
  assign beat_pop    = out_take && !empty_pkt;
  assign done        = out_take && out_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_cnt_q <= '0;
    end else if (done) begin
      out_cnt_q <= '0;
    end else if (out_take) begin
      out_cnt_q <= out_cnt_q + 1'b1;
    end
  end

  assign out_empty_o = empty_pkt;
  assign take_o = out_take;
  assign done_o = done;

  // The packet end of a held disposition does not depend on the arriving
  // one, which keeps the engine lists of bfh_verdict_buf off that path.
  assign done_held_o = loaded_q && held_valid_i && (held_id_i == pkt_q) && !desc_want_o &&
      (empty_pkt || beat_valid || through_direct) && out_ready_i && out_last;
  assign loaded_o = pkt_valid_q;
  assign loaded_id_o = pkt_q;
  assign channel_o = head_q.channel;

  // The fetch count keeps the queue from overflowing, checked below. The
  // action and the handle are the owner's.
  logic unused_fields;
  assign unused_fields = ^{beat_space, hand_i.action, hand_i.handle};

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_o
  ))
  else $error("bfh_verdict_engine: beat changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_cnt_q != '0 |-> head_ready)
  else $error("bfh_verdict_engine: packet left its engine before its last beat");
  assert property (@(posedge clk_i) disable iff (!rst_ni) through_push && !flush |-> beat_space)
  else $error("bfh_verdict_engine: fetch queue overrun");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   fetch_select_q == {SelectCopies{fetch_pending_q}})
  else $error("bfh_verdict_engine: fetch select copies differ");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(fetch_through && fetch_issue))
  else $error("bfh_verdict_engine: beat written through and fetched in one cycle");
  assert property (@(posedge clk_i) disable iff (!rst_ni) through_direct |-> beat_count == '0)
  else $error("bfh_verdict_engine: beat passed ahead of queued beats");
  assert property (@(posedge clk_i) disable iff (!rst_ni) loaded_q |-> pkt_valid_q && !reading_q)
  else $error("bfh_verdict_engine: descriptor flags out of step");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   loaded_q |-> BeatPtrW'(fetch_cnt_q) <= BeatPtrW'(head_blocks_q))
  else $error("bfh_verdict_engine: fetched past the packet");
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_held_o |-> done)
  else $error("bfh_verdict_engine: packet end of a held disposition without the packet end");
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> !desc_want_o)
  else $error("bfh_verdict_engine: beat offered while the packet is reloaded");
`endif

endmodule

// Fetch engine of a verdict buffer, which loads one packet at a time and sends its plaintext.
module bfh_verdict_engine #(
    parameter  bfh_pkg::bfh_cfg_t Cfg        = bfh_pkg::BfhCfgEnc,
    // Descriptor record of bfh_verdict_buf
    parameter  type               held_t     = logic,
    parameter  type               disp_t     = bfh_pkg::disp_t,
    parameter  type               src_beat_t = bfh_pkg::src_beat_t,
    // send only the first message of each packet, as the line's front stream
    parameter  bit                FrontOnly  = 1'b0,
    localparam int unsigned       PktAddrW   = $clog2(Cfg.HoldPackets),
    localparam int unsigned       BeatAddrW  = $clog2(Cfg.HoldBeats),
    localparam int unsigned       BeatPtrW   = BeatAddrW + 2
) (
    input logic clk_i,
    input logic rst_ni,

    // Disposition in hand, and the packet to load: the registered one in
    // hand, or one expected to be decided next
    input logic                      hand_valid_i,
    input disp_t                     hand_i,
    input logic                      load_valid_i,
    input logic  [     PktAddrW-1:0] load_id_i,
    // Text byte at which the packet's second message starts, when the front
    // stream has sent the first, otherwise zero
    input logic  [bfh_pkg::LenW-1:0] load_skip_i,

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
    output logic      [bfh_pkg::ChanW-1:0] channel_o,

    // Front stream only: the ticket check of the offered first beat, the
    // packet given up without a beat or sent whole, and the end of its first
    // message in the text
    input  logic                     go_i,
    output logic                     decline_o,
    output logic                     whole_o,
    output logic [bfh_pkg::LenW-1:0] first_end_o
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
  logic  [    LenW-1:0] skip_q;  // second message's start of the loaded packet, or zero
  logic                 lead_in_q;  // a lead-in beat stands for the first message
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
  assign target = load_id_i;
  assign desc_want_o  = target_valid && (out_cnt_q == '0) &&
      !(pkt_valid_q && pkt_q == target && skip_q == load_skip_i);
  assign desc_addr_o = target;
  assign reload = desc_want_o && desc_grant_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pkt_valid_q <= 1'b0;
      pkt_q       <= '0;
      skip_q      <= '0;
      reading_q   <= 1'b0;
      loaded_q    <= 1'b0;
    end else if (reload) begin
      pkt_valid_q <= 1'b1;
      pkt_q       <= target;
      skip_q      <= load_skip_i;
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

  // SECOND MESSAGE START
  // The rest of a packet whose first message the front stream sent starts at
  // the beat that holds the second message. A lead-in beat goes ahead of it
  // with a length prefix that spans the rest of that beat and the bytes of
  // the second message's beat before it, so the splitter parses the first
  // message as one of that length and sends none of it. Nothing is read twice.
  localparam int unsigned LeadInFill = KeepW - 2;  // lead-in bytes after its prefix

  logic [BlkCntW-1:0] skip_beats;

  assign skip_beats = BlkCntW'(skip_q >> 4);

  always_ff @(posedge clk_i) begin
    if (reading_q) begin
      head_q <= desc_i;
      head_q.base <= desc_i.base + BeatPtrW'(skip_beats);
      head_q.text_bytes  <= desc_i.text_bytes - LenW'({skip_beats, 4'h0}) +
          ((skip_q != '0) ? LenW'(KeepW) : '0);
      head_blocks_q <= text_blocks(desc_i.text_bytes) - skip_beats;
      lead_in_q <= (skip_q != '0);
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
  logic                  head_ready;
  logic                  beat_ready;
  logic                  lead_in;  // the lead-in beat is next
  logic                  empty_pkt;
  logic                  out_last;
  logic                  out_take;
  logic                  decline;
  logic      [BeatW-1:0] out_data;
  item_hdr_t             hdr;

  // A loaded packet that is being replaced by a new load is not sent, which
  // keeps the reload off the disposition path.
  assign head_ready = loaded_q && hand_valid_i && (hand_i.pkt_id == pkt_q) && !desc_want_o;
  assign lead_in    = lead_in_q && (out_cnt_q == '0);
  assign beat_ready = lead_in || empty_pkt || beat_valid || through_direct;
  assign empty_pkt  = (head_blocks_q == '0);

  always_comb begin
    out_data = empty_pkt ? '0 : (beat_valid ? beat_out : fetch_in);
    if (lead_in) begin
      out_data              = '0;
      out_data[BeatW-1-:16] = 16'(LeadInFill) + 16'(skip_q[3:0]);
    end
  end

  // FIRST MESSAGE
  // The front stream sends the beats of the first message as a packet of
  // their own, with the message's length as its text and a count of one.
  // The length is read from the first beat as it leaves and kept for the
  // rest. A packet without text, or whose first message is malformed, goes
  // whole as its first beat alone, with at most that beat's bytes as its
  // text, so that deliver sends its record end and counts the framing error.
  logic [   LenW-1:0] send_text;
  logic [MsgCntW-1:0] send_count;
  logic               send_whole;  // the packet's record ends with this message
  logic [   LenW-1:0] first_end;
  logic               first_fits;  // the first message is well formed
  logic [BlkCntW-1:0] first_last;  // index of the first message's last beat

  if (FrontOnly) begin : g_front
    logic [15:0] first_length;
    logic [15:0] first_length_q;
    logic [16:0] first_reach;  // text bytes up to the end of the first message
    logic        first_fills;  // the first message ends the text

    assign first_length = (out_cnt_q == '0) ? out_data[BeatW-1-:16] : first_length_q;
    assign first_reach = 17'(first_length) + 17'd2;
    assign first_fits = !empty_pkt && (head_q.msg_count != '0) && (first_length != '0) &&
        (first_reach <= 17'(head_q.text_bytes));
    assign first_fills = (first_reach == 17'(head_q.text_bytes));
    assign first_last = BlkCntW'((17'(first_length) + 17'd1) >> 4);

    always_ff @(posedge clk_i) begin
      if (out_take && out_cnt_q == '0) first_length_q <= first_length;
    end

    always_comb begin
      send_text  = head_q.text_bytes;
      send_count = head_q.msg_count;
      send_whole = 1'b1;
      out_last   = 1'b1;
      if (first_fits) begin
        send_text  = LenW'(first_reach);
        send_count = first_fills ? head_q.msg_count : MsgCntW'(1);
        send_whole = first_fills;
        out_last   = (out_cnt_q == first_last);
      end else if (head_q.text_bytes > LenW'(KeepW)) begin
        send_text = LenW'(KeepW);
      end
    end

    assign first_end = LenW'(first_reach);
    // Only a ticket that is not due gives a packet up, before its first beat,
    // so a stream sends all of it.
    assign decline   = head_ready && beat_ready && (out_cnt_q == '0) && !go_i;
  end else begin : g_whole
    logic unused_go;

    assign send_whole = 1'b1;
    assign send_text  = head_q.text_bytes;
    assign send_count = head_q.msg_count;
    assign out_last   = empty_pkt || (out_cnt_q == head_blocks_q - BlkCntW'(!lead_in_q));
    assign decline    = 1'b0;
    assign first_end  = '0;
    assign first_fits = 1'b0;
    assign first_last = '0;
    assign unused_go  = ^{go_i, first_fits, first_last};
  end

  always_comb begin
    hdr            = '0;
    hdr.kind       = KIND_DATA;
    hdr.line       = head_q.line;
    hdr.channel    = head_q.channel;
    hdr.seq        = head_q.seq;
    hdr.msg_count  = send_count;
    hdr.text_bytes = send_text;
    hdr.time_stamp = head_q.time_stamp;
    hdr.ticket     = hand_i.ticket;
  end

  always_comb begin
    out_o            = '0;
    out_o.hdr        = hdr;
    out_o.data       = out_data;
    out_o.first      = (out_cnt_q == '0);
    out_o.last       = out_last;
    out_o.rec_last   = out_last && send_whole;
    out_o.skip_first = lead_in_q;
  end

  assign out_valid_o = head_ready && beat_ready && !decline;
  assign out_take    = out_valid_o && out_ready_i;
  assign beat_pop    = out_take && !empty_pkt && !lead_in;
  assign done        = (out_take && out_last) || decline;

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
  assign take_o = out_take && !lead_in;
  assign done_o = done;

  // The packet end of a held disposition does not depend on the arriving
  // one, which keeps the engine lists of bfh_verdict_buf off that path.
  assign done_held_o = !FrontOnly && loaded_q && held_valid_i && (held_id_i == pkt_q) &&
      !desc_want_o && beat_ready && out_ready_i && out_last;
  assign loaded_o = pkt_valid_q;
  assign loaded_id_o = pkt_q;
  assign channel_o = head_q.channel;
  assign decline_o = decline;
  assign whole_o = FrontOnly && send_whole;
  assign first_end_o = first_end;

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
  if (FrontOnly) begin : g_front_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     out_take && first_fits |-> out_cnt_q <= first_last)
    else $error("bfh_verdict_engine: front stream past its first message");
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     out_take && out_cnt_q != '0 |-> first_fits)
    else $error("bfh_verdict_engine: front stream sent more than one beat of a whole packet");
  end else begin : g_skip_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     reading_q && skip_q != '0 |-> skip_q < desc_i.text_bytes)
    else $error("bfh_verdict_engine: second message starts past the text");
  end
`endif

endmodule

// Message splitter of one deliver source, realigning message bodies to beats.
module bfh_deliver_split #(
    parameter bfh_pkg::bfh_cfg_t Cfg        = bfh_pkg::BfhCfgEnc,
    parameter type               src_beat_t = bfh_pkg::src_beat_t,
    parameter type               hdr_t      = bfh_pkg::item_hdr_t,
    parameter type               user_t     = bfh_pkg::msg_user_t,
    // every packet end leaves as an item, also one without messages
    parameter bit                PartEnds   = 1'b0
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             in_valid_i,
    output logic                             in_ready_o,
    input  src_beat_t                        in_beat_i,
    output logic                             out_valid_o,
    input  logic                             out_ready_i,
    output logic                             out_beat_o,     // item carries an output beat
    output logic      [  bfh_pkg::BeatW-1:0] out_data_o,
    output logic      [  bfh_pkg::KeepW-1:0] out_keep_o,
    output logic                             out_last_o,
    output user_t                            out_user_o,
    output logic      [bfh_pkg::TicketW-1:0] out_ticket_o,
    output logic                             out_rec_end_o,
    output logic                             out_pkt_end_o,  // item ends a packet or marker
    output logic                             out_error_o,
    output logic                             out_lead_o,     // item of a marked drain packet
    output logic                             idle_o          // nothing held
);

  import bfh_pkg::*;

  localparam int unsigned PosW = $clog2(2 * KeepW + 1);
  // Two beats and zero padding out to every value of a cursor index, so that
  // no read of the window can pass its end.
  localparam int unsigned WindowBytes = 2 ** PosW;

  typedef enum logic [2:0] {
    ACT_NONE,
    ACT_MARKER,
    ACT_END,
    ACT_FAULT,
    ACT_DROP,
    ACT_LENGTH,
    ACT_EMIT
  } action_e;

  // WINDOW
  logic      [        1:0]            win_valid;
  logic      [        1:0][BeatW-1:0] win_data;
  hdr_t                               win_hdr                                     [          2];
  logic      [        1:0]            win_last;
  logic      [        1:0]            win_rec_last;
  logic      [        1:0]            win_skip;
  logic      [        1:0]            win_lead;
  logic      [        7:0]            win_bytes                                   [WindowBytes];

  // PACKET STATE
  logic                               started;
  logic      [   LenW-1:0]            remain;  // text bytes from the cursor on
  logic      [MsgCntW-1:0]            msg_index;
  logic      [   PosW-1:0]            cursor;
  // Copy of the cursor for the byte select of the output beat, which keeps
  // that wide select off the cursor that the action select reads.
  (* keep *)
  logic      [   PosW-1:0]            data_cursor;
  logic      [   PosW-1:0]            data_start;
  logic                               in_body;
  logic      [   LenW-1:0]            body_left;
  logic                               discard;

  // INPUT REGISTER
  logic                               hold_valid;
  src_beat_t                          hold_beat;
  logic                               feed_valid;  // next beat after the window
  src_beat_t                          feed_beat;
  logic                               win_room;

  // OUTPUT REGISTER
  logic                               out_valid;
  logic                               advance;

  // ACTION
  action_e                            action;
  hdr_t                               hdr;
  logic      [   LenW-1:0]            now_remain;
  logic      [MsgCntW-1:0]            now_index;
  logic      [   PosW-1:0]            now_cursor;
  logic      [       15:0]            length;
  logic      [   PosW-1:0]            start;
  logic      [   PosW-1:0]            take;  // body bytes in this beat
  logic      [   PosW-1:0]            used;  // window bytes consumed
  logic      [     PosW:0]            reach;
  logic      [   LenW-1:0]            body_total;
  logic      [     LenW:0]            msg_end;  // window byte after the message
  logic                               msg_held;  // message ends inside the window
  logic      [   LenW-1:0]            next_body;
  logic      [   LenW-1:0]            next_remain;
  logic      [MsgCntW-1:0]            next_index;
  logic      [     PosW:0]            next_cursor;
  logic                               packet_end;
  logic      [        1:0]            drop;
  logic                               emit;
  logic                               emit_rec_end;
  logic                               emit_error;
  logic                               accept;
  logic                               item_room;
  logic                               skip_now;  // first message sent elsewhere

  // The cursor and the message index return to zero with the packet state,
  // so they need no select on started, which would sit ahead of the window
  // byte select.
  assign hdr = win_hdr[0];
  assign now_remain = started ? remain : hdr.text_bytes;
  assign now_index = msg_index;
  assign now_cursor = cursor;
  assign skip_now = win_skip[0] && (now_index == '0);
  assign data_start = in_body ? data_cursor : data_cursor + PosW'(2);
  assign advance = item_room;

  // WINDOW BYTES
  always_comb begin
    for (int i = 0; i < KeepW; i++) begin
      win_bytes[i]       = win_data[0][BeatW-1-8*i-:8];
      win_bytes[KeepW+i] = win_valid[1] ? win_data[1][BeatW-1-8*i-:8] : 8'h00;
    end
    for (int i = 2 * KeepW; i < WindowBytes; i++) begin
      win_bytes[i] = 8'h00;
    end
  end

  assign length   = {win_bytes[now_cursor], win_bytes[now_cursor+1'b1]};

  // ACTION SELECT
  // A message's length and its first body bytes go out in one cycle. Only a
  // length that ends in the next beat with a long body takes a cycle alone,
  // because its first beat would need three input beats.
  // A message that runs past the window starts only once the source offers
  // its next beat. The output stays locked to a message until its end, and
  // plaintext can still be arriving after the verdict, so a message started
  // early would hold the output idle for every other source.
  assign msg_end  = (LenW + 1)'(now_cursor) + (LenW + 1)'(2) + (LenW + 1)'(length);
  assign msg_held = msg_end <= (win_valid[1] ? (LenW + 1)'(2 * KeepW) : (LenW + 1)'(KeepW));

  always_comb begin
    action     = ACT_NONE;
    start      = now_cursor + PosW'(2);
    body_total = LenW'(length);
    take       = '0;
    used       = '0;
    if (in_body) begin
      start      = now_cursor;
      body_total = body_left;
    end
    take  = (body_total > LenW'(KeepW)) ? PosW'(KeepW) : PosW'(body_total);
    reach = (PosW + 1)'(start) + (PosW + 1)'(take);
    used  = in_body ? take : take + PosW'(2);
    if (win_valid[0] && advance) begin
      if (discard) begin
        action = ACT_DROP;
      end else if (hdr.kind != KIND_DATA) begin
        action = ACT_MARKER;
      end else if (in_body) begin
        if (reach <= (PosW + 1)'(KeepW) || win_valid[1]) begin
          action = ACT_EMIT;
        end
      end else if (now_remain == '0) begin
        action = ACT_END;
      end else if (now_remain == LenW'(1)) begin
        action = ACT_FAULT;
      end else if (now_cursor == PosW'(KeepW - 1) && !win_valid[1]) begin
        action = ACT_NONE;
      end else if (length == '0 || length > 16'(now_remain - LenW'(2)) ||
                   now_index >= hdr.msg_count) begin
        action = ACT_FAULT;
      end else if (reach > (PosW + 1)'(2 * KeepW)) begin
        action = ACT_LENGTH;
      end else if ((reach <= (PosW + 1)'(KeepW) || win_valid[1]) && (msg_held || feed_valid)) begin
        action = ACT_EMIT;
      end
    end
  end

  // STATE AFTER THE ACTION
  assign next_body   = body_total - LenW'(take);
  assign next_remain = now_remain - LenW'(used);
  assign next_index  = now_index + MsgCntW'(next_body == '0);
  assign next_cursor = (PosW + 1)'(now_cursor) + (PosW + 1)'(used);
  assign packet_end  = (next_body == '0) && (next_remain == '0);

  always_comb begin
    drop         = 2'd0;
    emit         = 1'b0;
    emit_rec_end = 1'b0;
    emit_error   = 1'b0;
    unique case (action)
      ACT_DROP: begin
        drop         = 2'd1;
        emit         = win_last[0];
        emit_rec_end = win_rec_last[0];
        emit_error   = 1'b1;
      end
      ACT_MARKER: begin
        drop         = 2'd1;
        emit         = 1'b1;
        emit_rec_end = win_rec_last[0];
      end
      ACT_END: begin
        drop         = 2'd1;
        emit_error   = (now_index != hdr.msg_count);
        emit_rec_end = win_rec_last[0];
        emit         = emit_rec_end || emit_error || PartEnds;
      end
      ACT_LENGTH: begin
        drop = 2'd1;
      end
      ACT_EMIT: begin
        emit = 1'b1;
        if (packet_end) begin
          // The beat that holds the end of the text is the packet's last.
          drop         = (next_cursor > (PosW + 1)'(KeepW)) ? 2'd2 : 2'd1;
          emit_rec_end = (next_cursor > (PosW + 1)'(KeepW)) ? win_rec_last[1] : win_rec_last[0];
          emit_error   = (next_index != hdr.msg_count);
        end else if (next_cursor >= (PosW + 1)'(2 * KeepW)) begin
          drop = 2'd2;
        end else if (next_cursor >= (PosW + 1)'(KeepW)) begin
          drop = 2'd1;
        end
      end
      default: begin
      end
    endcase
    // The first message of a packet whose front stream sent it stands for
    // the bytes ahead of the second message, and it is parsed without an item.
    if (action == ACT_EMIT && skip_now) emit = 1'b0;
  end

  // PACKET STATE UPDATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started   <= 1'b0;
      remain    <= '0;
      msg_index <= '0;
      cursor    <= '0;
      data_cursor <= '0;
      in_body   <= 1'b0;
      body_left <= '0;
      discard   <= 1'b0;
    end else begin
      unique case (action)
        ACT_DROP: begin
          if (win_last[0]) begin
            discard   <= 1'b0;
            started   <= 1'b0;
            msg_index <= '0;
            cursor    <= '0;
            data_cursor <= '0;
          end
        end
        ACT_MARKER, ACT_END: begin
          started   <= 1'b0;
          msg_index <= '0;
          cursor    <= '0;
          data_cursor <= '0;
        end
        ACT_FAULT: begin
          discard <= 1'b1;
          in_body <= 1'b0;
        end
        ACT_LENGTH: begin
          started   <= 1'b1;
          in_body   <= 1'b1;
          body_left <= body_total;
          remain    <= now_remain - LenW'(2);
          msg_index <= now_index;
          cursor    <= now_cursor + PosW'(2) - PosW'(KeepW);
          data_cursor <= now_cursor + PosW'(2) - PosW'(KeepW);
        end
        ACT_EMIT: begin
          started   <= !packet_end;
          in_body   <= (next_body != '0);
          body_left <= next_body;
          remain    <= next_remain;
          msg_index <= next_index;
          cursor    <= PosW'(next_cursor[$clog2(KeepW)-1:0]);
          data_cursor <= PosW'(next_cursor[$clog2(KeepW)-1:0]);
          if (packet_end) begin
            msg_index <= '0;
            cursor    <= '0;
            data_cursor <= '0;
          end
        end
        default: begin
        end
      endcase
    end
  end

  // INPUT REGISTER
  // A beat that finds the window full waits here, so the source's ready is a
  // register and not the end of the action select. The window takes this
  // beat first, and it is the beat after the window that a long message
  // waits for.
  assign in_ready_o = !hold_valid;
  assign feed_valid = hold_valid || in_valid_i;
  assign feed_beat  = hold_valid ? hold_beat : in_beat_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid <= 1'b0;
    end else begin
      hold_valid <= feed_valid && !win_room;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!hold_valid) begin
      hold_beat <= in_beat_i;
    end
  end

  // WINDOW UPDATE
  assign win_room = !win_valid[1] || (drop != 2'd0);
  assign accept   = feed_valid && win_room;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_valid <= '0;
    end else begin
      unique case (drop)
        2'd1: win_valid <= {1'b0, win_valid[1]};
        2'd2: win_valid <= 2'b00;
        default: win_valid <= win_valid;
      endcase
      if (accept) begin
        if (drop == 2'd2 || (drop == 2'd1 && !win_valid[1]) || (drop == 2'd0 && !win_valid[0])) begin
          win_valid[0] <= 1'b1;
        end else begin
          win_valid[1] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (drop == 2'd1) begin
      win_data[0]     <= win_data[1];
      win_hdr[0]      <= win_hdr[1];
      win_last[0]     <= win_last[1];
      win_rec_last[0] <= win_rec_last[1];
      win_skip[0]     <= win_skip[1];
      win_lead[0]     <= win_lead[1];
    end
    if (accept) begin
      if (drop == 2'd2 || (drop == 2'd1 && !win_valid[1]) || (drop == 2'd0 && !win_valid[0])) begin
        win_data[0]     <= feed_beat.data;
        win_hdr[0]      <= feed_beat.hdr;
        win_last[0]     <= feed_beat.last;
        win_rec_last[0] <= feed_beat.rec_last;
        win_skip[0]     <= feed_beat.skip_first;
        win_lead[0]     <= feed_beat.lead;
      end else begin
        win_data[1]     <= feed_beat.data;
        win_hdr[1]      <= feed_beat.hdr;
        win_last[1]     <= feed_beat.last;
        win_rec_last[1] <= feed_beat.rec_last;
        win_skip[1]     <= feed_beat.skip_first;
        win_lead[1]     <= feed_beat.lead;
      end
    end
  end

  // OUTPUT REGISTER
  // Items leave through a skid buffer, so the action select sees a
  // registered ready and not the grant of deliver's arbiter. A beat's payload
  // is chosen by the kind in the window and not by the action, so the action
  // select drives a few bits instead of the whole beat.
  typedef struct packed {
    logic               beat;
    logic [BeatW-1:0]   data;
    logic [KeepW-1:0]   keep;
    logic               last;
    user_t              user;
    logic [TicketW-1:0] ticket;
    logic               rec_end;
    logic               pkt_end;
    logic               error;
    logic               lead;
  } item_t;

  item_t item_d;
  item_t item_q;

  always_comb begin
    item_d.beat = (action == ACT_MARKER) || ((action == ACT_EMIT) && !skip_now);
    item_d.last = (action == ACT_MARKER) || (next_body == '0);
    item_d.ticket = hdr.ticket;
    item_d.rec_end = emit_rec_end;
    item_d.pkt_end         = (action == ACT_MARKER) || (action == ACT_END) ||
        ((action == ACT_DROP) && win_last[0]) || ((action == ACT_EMIT) && packet_end);
    item_d.error = emit_error;
    item_d.lead = win_lead[0];
    item_d.user.kind = hdr.kind;
    item_d.user.line = hdr.line;
    item_d.user.channel = hdr.channel;
    item_d.user.seq = hdr.seq;
    item_d.user.msg_index = (hdr.kind != KIND_DATA) ? '0 : now_index;
    item_d.user.time_stamp = hdr.time_stamp;
    if (hdr.kind != KIND_DATA) begin
      item_d.keep = '1;
      item_d.data = {hdr.seq_aux, hdr.seq};
    end else begin
      // Wire byte j goes to tdata[8j+7:8j].
      item_d.keep = ~(KeepW'('1) << take);
      for (int j = 0; j < KeepW; j++) begin
        item_d.data[8*j+:8] = (PosW'(j) < take) ? win_bytes[PosW'(32'(data_start)+j)] : 8'h00;
      end
    end
  end

  bfh_skid #(
      .T(item_t)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (emit),
      .in_ready_o (item_room),
      .in_data_i  (item_d),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready_i),
      .out_data_o (item_q)
  );

  assign out_beat_o = item_q.beat;
  assign out_data_o = item_q.data;
  assign out_keep_o = item_q.keep;
  assign out_last_o = item_q.last;
  assign out_user_o = item_q.user;
  assign out_ticket_o = item_q.ticket;
  assign out_rec_end_o = item_q.rec_end;
  assign out_pkt_end_o = item_q.pkt_end;
  assign out_error_o = item_q.error;
  assign out_lead_o = item_q.lead;
  assign out_valid_o = out_valid;
  assign idle_o = !out_valid && !hold_valid && (win_valid == 2'b00) && !started && !discard &&
      !in_valid_i;

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({in_valid_i, out_ready_i}))
  else $error("bfh_deliver_split: unknown handshake");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   in_valid_i && !in_ready_o |=> in_valid_i && $stable(
      in_beat_i
  ))
  else $error("bfh_deliver_split: source beat changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   accept && !started && !discard && !win_valid[0] |-> feed_beat.first)
  else $error("bfh_deliver_split: packet does not start with a first beat");
  assert property (@(posedge clk_i) disable iff (!rst_ni) win_valid[1] |-> win_valid[0])
  else $error("bfh_deliver_split: window hole");
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_valid |-> win_valid == 2'b11)
  else $error("bfh_deliver_split: input register held while the window has room");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   action == ACT_EMIT |-> take != '0 && reach <= (PosW + 1)'(2 * KeepW))
  else $error("bfh_deliver_split: beat outside the window");
  assert property (@(posedge clk_i) disable iff (!rst_ni) started |-> cursor < PosW'(KeepW))
  else $error("bfh_deliver_split: cursor past the window's first beat");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !started |-> cursor == '0 && msg_index == '0)
  else $error("bfh_deliver_split: packet state left over between packets");
  assert property (@(posedge clk_i) disable iff (!rst_ni) data_cursor == cursor)
  else $error("bfh_deliver_split: cursor copy differs");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   skip_now && win_valid[0] |-> hdr.kind == KIND_DATA &&
                   !(action == ACT_EMIT && packet_end) && action != ACT_FAULT)
  else $error("bfh_deliver_split: skipped first message ends or breaks its packet");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   win_valid[0] |-> 32'(hdr.channel) < Cfg.Channels)
  else $error("bfh_deliver_split: channel out of range");
`endif

endmodule

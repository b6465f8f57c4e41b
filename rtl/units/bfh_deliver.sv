// Output stage that splits packets into messages and keeps per-channel order.
module bfh_deliver #(
    parameter  bfh_pkg::bfh_cfg_t Cfg         = bfh_pkg::BfhCfgEnc,
    parameter  type               src_beat_t  = bfh_pkg::src_beat_t,
    parameter  type               hdr_t       = bfh_pkg::item_hdr_t,
    parameter  type               user_t      = bfh_pkg::msg_user_t,
    parameter  type               err_evt_t   = bfh_pkg::line_err_evt_t,
    // drain lanes: short, long and the lead lanes
    parameter  int unsigned       DrainLanes  = 6,
    localparam int unsigned       LineSources = 2 * bfh_pkg::LineStreams,
    localparam int unsigned       Fronts      = 2 * bfh_pkg::LineFronts
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic      [   LineSources-1:0] line_valid_i,
    output logic      [   LineSources-1:0] line_ready_o,
    input  src_beat_t [   LineSources-1:0] line_beat_i,
    output logic      [   LineSources-1:0] line_idle_o,
    input  logic      [        Fronts-1:0] front_valid_i,
    output logic      [        Fronts-1:0] front_ready_o,
    input  src_beat_t [        Fronts-1:0] front_beat_i,
    output logic      [        Fronts-1:0] front_go_o,
    output logic      [        Fronts-1:0] front_done_o,
    input  logic      [    DrainLanes-1:0] lane_valid_i,
    output logic      [    DrainLanes-1:0] lane_ready_o,
    input  src_beat_t [    DrainLanes-1:0] lane_beat_i,
    output logic                           m_axis_tvalid_o,
    input  logic                           m_axis_tready_i,
    output logic      [bfh_pkg::BeatW-1:0] m_axis_tdata_o,
    output logic      [bfh_pkg::KeepW-1:0] m_axis_tkeep_o,
    output logic                           m_axis_tlast_o,
    output user_t                          m_axis_tuser_o,
    output logic                           drain_done_valid_o,
    output logic      [bfh_pkg::ChanW-1:0] drain_done_channel_o,
    output logic                           drain_part_valid_o,
    output logic      [bfh_pkg::ChanW-1:0] drain_part_channel_o,
    output logic                           line_err_valid_o,
    output err_evt_t                       line_err_o
);

  import bfh_pkg::*;

  // Line sources: the release streams of both lines, then their front streams
  localparam int unsigned LineSrc = LineSources + Fronts;
  localparam int unsigned Sources = LineSrc + DrainLanes;
  localparam int unsigned SourceW = $clog2(Sources);
  localparam int unsigned LineW = $clog2(LineSrc);
  localparam int unsigned SourceShort = LineSrc;
  localparam int unsigned SourceLong = LineSrc + 1;
  localparam int unsigned SourceLead = LineSrc + 2;  // first lead lane
  localparam int unsigned Leads = DrainLanes - 2;
  // First-message requests: the line sources, the lead lanes, the marked
  // packets of the short and long lanes and the two due turns
  localparam int unsigned Requests = LineSrc + Leads + 4;
  localparam int unsigned RequestLead = LineSrc;
  localparam int unsigned RequestShort = LineSrc + Leads;
  localparam int unsigned RequestLong = RequestShort + 1;
  localparam int unsigned RequestTurn = Requests - 2;
  localparam int unsigned RequestLater = Requests - 1;
  localparam int unsigned LaterWaitMax = 2;  // first messages a waiting later message lets pass
  localparam int unsigned LaterWaitW = $clog2(LaterWaitMax + 1);
  localparam int unsigned DrainWaitMax = 2;  // line messages a waiting drain lets pass
  localparam int unsigned LongWaitMax = 2;  // short-lane messages a waiting long lane lets pass
  localparam int unsigned DrainWaitW = $clog2(DrainWaitMax + 1);
  localparam int unsigned LongWaitW = $clog2(LongWaitMax + 1);
  localparam int unsigned Channels = Cfg.Channels;

  typedef struct packed {
    logic [BeatW-1:0] data;
    logic [KeepW-1:0] keep;
    logic             last;
    user_t            user;
  } axis_t;

  // SOURCES
  logic [Sources-1:0] src_valid;
  logic [Sources-1:0] src_ready;
  src_beat_t [Sources-1:0] src_beat;

  // SPLITTER ITEMS
  logic [Sources-1:0] item_valid;
  logic [Sources-1:0] item_ready;
  logic [Sources-1:0] item_beat;
  logic [Sources-1:0][BeatW-1:0] item_data;
  logic [Sources-1:0][KeepW-1:0] item_keep;
  logic [Sources-1:0] item_last;
  user_t item_user[Sources];
  logic [Sources-1:0][TicketW-1:0] item_ticket;
  logic [Sources-1:0] item_rec_end;
  logic [Sources-1:0] item_pkt_end;
  logic [Sources-1:0] item_error;
  logic [Sources-1:0] item_lead;
  logic [Sources-1:0] split_idle;

  // ARBITER
  logic [Channels-1:0][TicketW-1:0] next_ticket;
  logic [Sources-1:0][Channels-1:0] item_channel;  // channel of each head item
  logic [Channels-1:0] ticket_step;  // a record of the channel ends
  logic [Sources-1:0] eligible;
  logic [Sources-1:0] can_go;
  logic [Sources-1:0] first_go;  // a first message that can go, per source
  logic [Sources-1:0] grant;
  logic [Sources-1:0] grant_q;
  logic [SourceW-1:0] grant_index;
  logic granted;
  logic locked;  // inside a message
  logic [SourceW-1:0] owner;
  logic [LineW-1:0] line_turn_q;  // line source granted last in turn
  logic later_granted_q;  // a later line message went last cycle
  logic [DrainWaitW-1:0] drain_wait;
  logic turn_due;
  logic [LongWaitW-1:0] long_wait;
  logic long_first;
  logic drain_can_go;
  logic drain_pick;  // the long lane takes the drain's turn
  logic drain_granted;
  logic line_granted;
  logic out_ready;
  logic out_push;
  axis_t out_in;
  axis_t out_data;

  // EVENTS
  logic done_valid;
  logic [ChanW-1:0] done_channel;
  logic part_valid;
  logic [ChanW-1:0] part_channel;
  logic err_valid;
  err_evt_t err_event;
  logic [Fronts-1:0] front_done;

  assign src_valid     = {lane_valid_i, front_valid_i, line_valid_i};
  assign src_beat      = {lane_beat_i, front_beat_i, line_beat_i};
  assign line_ready_o  = src_ready[LineSources-1:0];
  assign front_ready_o = src_ready[LineSrc-1:LineSources];
  assign lane_ready_o  = src_ready[Sources-1:LineSrc];

  // SPLITTERS
  for (genvar s = 0; s < Sources; s++) begin : gen_split
    bfh_deliver_split #(
        .Cfg(Cfg),
        .src_beat_t(src_beat_t),
        .hdr_t(hdr_t),
        .user_t(user_t),
        .PartEnds(s >= SourceLead)
    ) split (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .in_valid_i(src_valid[s]),
        .in_ready_o(src_ready[s]),
        .in_beat_i(src_beat[s]),
        .out_valid_o(item_valid[s]),
        .out_ready_i(item_ready[s]),
        .out_beat_o(item_beat[s]),
        .out_data_o(item_data[s]),
        .out_keep_o(item_keep[s]),
        .out_last_o(item_last[s]),
        .out_user_o(item_user[s]),
        .out_ticket_o(item_ticket[s]),
        .out_rec_end_o(item_rec_end[s]),
        .out_pkt_end_o(item_pkt_end[s]),
        .out_error_o(item_error[s]),
        .out_lead_o(item_lead[s]),
        .idle_o(split_idle[s])
    );
  end

  // The verdict buffer counts a stream free only once its splitter is empty
  logic unused_idle;
  assign unused_idle = ^split_idle[Sources-1:LineSources];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_idle_o <= '1;
    end else begin
      line_idle_o <= split_idle[LineSources-1:0];
    end
  end

  // ELIGIBILITY
  // A source's head item may go only when its ticket is its channel's next,
  // and the ticket moves on with the item that ends the record.
  for (genvar s = 0; s < Sources; s++) begin : gen_eligible
    assign eligible[s] = item_valid[s] && (next_ticket[item_user[s].channel] == item_ticket[s]);
    assign can_go[s]   = eligible[s] && (!item_beat[s] || out_ready);
  end

  // FRONT STREAM CHECK
  // The front stream gives up a packet whose ticket is not yet due, before
  // its first beat enters the splitter, so it never holds the first messages
  // that queue behind it on the front stream.
  for (genvar l = 0; l < Fronts; l++) begin : gen_front_go
    assign front_go_o[l] = (next_ticket[front_beat_i[l].hdr.channel] == front_beat_i[l].hdr.ticket);
  end

  // FIRST MESSAGES
  // The first message of a line packet, the lead lanes' heads, the first
  // message of a marked packet of the short or long lane and the due turn of
  // those lanes are granted in the order in which they became ready, ahead of
  // the later messages of line packets. Later messages that have let two first
  // messages pass get a due turn among them too, so a backlog of short packets
  // cannot hold a long packet back for ever.
  logic [   LineSrc-1:0] later_go;  // a later message that can go
  logic                  later_can_go;
  logic [LaterWaitW-1:0] later_wait;
  logic                  later_due;
  logic [  Requests-1:0] first_req;
  logic [  Requests-1:0] first_renew;
  logic [  Requests-1:0] first_req_go;
  logic [  Requests-1:0] first_pick;

  assign drain_can_go = can_go[SourceShort] || can_go[SourceLong];
  assign turn_due     = (drain_wait == DrainWaitW'(DrainWaitMax));
  assign long_first   = (long_wait == LongWaitW'(LongWaitMax));
  assign drain_pick   = can_go[SourceLong] && (long_first || !can_go[SourceShort]);
  assign later_due    = (later_wait == LaterWaitW'(LaterWaitMax));

  always_comb begin
    first_req   = '0;
    first_renew = '0;
    for (int s = 0; s < LineSrc; s++) begin
      first_req[s]   = item_valid[s] && (item_user[s].msg_index == '0);
      first_renew[s] = grant_q[s];
    end
    for (int l = 0; l < Leads; l++) begin
      first_req[RequestLead+l]   = item_valid[SourceLead+l];
      first_renew[RequestLead+l] = grant_q[SourceLead+l];
    end
    // Only the first message of a marked packet ranks with the first
    // messages, and the packet's later messages wait for the lanes' turn.
    first_req[RequestShort] = item_valid[SourceShort] && item_lead[SourceShort] &&
        (item_user[SourceShort].msg_index == '0);
    first_renew[RequestShort] = grant_q[SourceShort];
    first_req[RequestLong] = item_valid[SourceLong] && item_lead[SourceLong] &&
        (item_user[SourceLong].msg_index == '0);
    first_renew[RequestLong] = grant_q[SourceLong];
    first_req[RequestTurn] = turn_due && (item_valid[SourceShort] || item_valid[SourceLong]);
    first_renew[RequestTurn] = grant_q[SourceShort] || grant_q[SourceLong];
    first_req[RequestLater] = later_due;
    first_renew[RequestLater] = later_granted_q;
    first_req_go = first_req;
    for (int s = 0; s < LineSrc; s++) first_req_go[s] = first_req[s] && can_go[s];
    for (int l = 0; l < Leads; l++) begin
      first_req_go[RequestLead+l] = first_req[RequestLead+l] && can_go[SourceLead+l];
    end
    first_req_go[RequestShort] = first_req[RequestShort] && can_go[SourceShort];
    first_req_go[RequestLong]  = first_req[RequestLong] && can_go[SourceLong];
    first_req_go[RequestTurn]  = first_req[RequestTurn] && drain_can_go;
    first_req_go[RequestLater] = later_due && later_can_go;
  end

  bfh_deliver_age #(
      .Requests(Requests)
  ) u_first_age (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (first_req),
      .renew_i(first_renew),
      .go_i   (first_req_go),
      .pick_o (first_pick)
  );

  always_comb begin
    first_go = '0;
    for (int s = 0; s < LineSrc; s++) first_go[s] = first_req_go[s];
    for (int l = 0; l < Leads; l++) first_go[SourceLead+l] = first_req_go[RequestLead+l];
    first_go[SourceShort] = (first_req_go[RequestTurn] && can_go[SourceShort]) ||
        first_req_go[RequestShort];
    first_go[SourceLong] = (first_req_go[RequestTurn] && can_go[SourceLong]) ||
        first_req_go[RequestLong];
    for (int s = 0; s < LineSrc; s++) begin
      first_go[s] = first_go[s] || (first_req_go[RequestLater] && later_go[s]);
    end
  end

  // SOURCE SELECT
  // A message in progress keeps the output. Otherwise the oldest first
  // message goes, then the later messages of line packets round robin, and
  // the short and long lanes when no line message can go. The end of a
  // record without beats takes a turn too, so record ends come one per cycle.
  logic [LineSrc-1:0] line_next;
  logic               line_can_go;

  always_comb begin
    for (int s = 0; s < LineSrc; s++) begin
      later_go[s] = can_go[s] && !first_req[s];
    end
  end

  assign later_can_go = (later_go != '0);

  always_comb begin
    line_next = '0;
    for (int step = LineSrc; step >= 1; step--) begin
      logic [LineW-1:0] s;
      s = LineW'(ring_index(int'(line_turn_q) + step, LineSrc));
      if (later_go[s]) begin
        line_next    = '0;
        line_next[s] = 1'b1;
      end
    end
  end

  assign line_can_go = (can_go[LineSrc-1:0] != '0);

  always_comb begin
    grant = '0;
    if (locked) begin
      grant[owner] = can_go[owner];
    end else if (first_req_go != '0) begin
      for (int s = 0; s < LineSrc; s++) grant[s] = first_pick[s];
      for (int l = 0; l < Leads; l++) grant[SourceLead+l] = first_pick[RequestLead+l];
      if (first_pick[RequestShort]) grant[SourceShort] = 1'b1;
      if (first_pick[RequestLong]) grant[SourceLong] = 1'b1;
      if (first_pick[RequestTurn]) grant[drain_pick?SourceLong : SourceShort] = 1'b1;
      if (first_pick[RequestLater]) grant[LineSrc-1:0] = line_next;
    end else if (line_can_go) begin
      grant[LineSrc-1:0] = line_next;
    end else if (drain_can_go) begin
      grant[drain_pick?SourceLong : SourceShort] = 1'b1;
    end
  end

  assign drain_granted = (grant[Sources-1:LineSrc] != '0);
  assign line_granted  = (grant[LineSrc-1:0] != '0);

  always_comb begin
    grant_index = '0;
    for (int s = 0; s < Sources; s++) begin
      if (grant[s]) begin
        grant_index = SourceW'(s);
      end
    end
  end

  assign granted = (grant != '0);
  assign item_ready = grant;
  assign out_push = granted && item_beat[grant_index];

  always_comb begin
    out_in.data = item_data[grant_index];
    out_in.keep = item_keep[grant_index];
    out_in.last = item_last[grant_index];
    out_in.user = item_user[grant_index];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      locked          <= 1'b0;
      owner           <= '0;
      line_turn_q     <= '0;
      drain_wait      <= '0;
      long_wait       <= '0;
      next_ticket     <= '0;
      grant_q         <= '0;
      later_wait      <= '0;
      later_granted_q <= 1'b0;
    end else begin
      grant_q <= grant;
      later_granted_q <= !locked && line_granted && (first_req_go == '0 || first_pick[RequestLater]);
      if (granted) begin
        owner <= grant_index;
        if (grant[SourceShort] || grant[SourceLong]) begin
          drain_wait <= '0;
          if (grant[SourceLong]) begin
            long_wait <= '0;
          end else if (!locked && can_go[SourceLong] && !long_first) begin
            long_wait <= long_wait + 1'b1;
          end
        end else if (line_granted && !locked && drain_can_go && !turn_due) begin
          drain_wait <= drain_wait + 1'b1;
        end
        if (line_granted && !locked && (first_req_go == '0 || first_pick[RequestLater])) begin
          line_turn_q <= LineW'(grant_index);
        end
        if (!locked && line_granted && (first_req_go == '0 || first_pick[RequestLater])) begin
          later_wait <= '0;
        end else if (!locked && later_can_go && !later_due) begin
          later_wait <= later_wait + 1'b1;
        end
        if (item_beat[grant_index]) begin
          locked <= !item_last[grant_index];
        end
        for (int c = 0; c < Channels; c++) begin
          if (ticket_step[c]) begin
            next_ticket[c] <= next_ticket[c] + 1'b1;
          end
        end
      end
    end
  end

  // The ticket step is decoded per source and then gated by the grant, which
  // keeps the grant index and its channel select off the ticket counters.
  always_comb begin
    for (int s = 0; s < Sources; s++) begin
      item_channel[s] = Channels'(1) << item_user[s].channel;
    end
    ticket_step = '0;
    for (int s = 0; s < Sources; s++) begin
      if (grant[s] && item_rec_end[s]) begin
        ticket_step = ticket_step | item_channel[s];
      end
    end
  end

  // OUTPUT REGISTER
  bfh_skid #(
      .T(axis_t)
  ) out_skid (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(out_push),
      .in_ready_o(out_ready),
      .in_data_i(out_in),
      .out_valid_o(m_axis_tvalid_o),
      .out_ready_i(m_axis_tready_i),
      .out_data_o(out_data)
  );

  assign m_axis_tdata_o = out_data.data;
  assign m_axis_tkeep_o = out_data.keep;
  assign m_axis_tlast_o = out_data.last;
  assign m_axis_tuser_o = out_data.user;

  // EVENTS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid   <= 1'b0;
      done_channel <= '0;
      part_valid   <= 1'b0;
      part_channel <= '0;
      err_valid    <= 1'b0;
      err_event    <= '0;
      front_done   <= '0;
    end else begin
      done_valid     <= drain_granted && item_rec_end[grant_index];
      done_channel   <= item_user[grant_index].channel;
      part_valid     <= (grant[Sources-1:SourceLead] & item_pkt_end[Sources-1:SourceLead]) != '0;
      part_channel   <= item_user[grant_index].channel;
      err_valid      <= granted && item_error[grant_index];
      err_event.line <= item_user[grant_index].line;
      err_event.inc  <= LineErrors'(1) << LERR_FRAMING;
      for (int l = 0; l < Fronts; l++) begin
        front_done[l] <= grant[LineSources+l] && item_pkt_end[LineSources+l];
      end
    end
  end

  assign drain_done_valid_o   = done_valid;
  assign drain_done_channel_o = done_channel;
  assign drain_part_valid_o   = part_valid;
  assign drain_part_channel_o = part_channel;
  assign line_err_valid_o     = err_valid;
  assign line_err_o           = err_event;
  assign front_done_o         = front_done;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic               shadow_open;  // an output message has started
  logic [  ChanW-1:0] shadow_channel;
  logic [   SeqW-1:0] shadow_seq;
  logic [MsgCntW-1:0] shadow_index;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_open    <= 1'b0;
      shadow_channel <= '0;
      shadow_seq     <= '0;
      shadow_index   <= '0;
    end else if (out_push) begin
      shadow_open    <= !out_in.last;
      shadow_channel <= out_in.user.channel;
      shadow_seq     <= out_in.user.seq;
      shadow_index   <= out_in.user.msg_index;
    end
  end

  initial begin
    assert (DrainLanes > 2)
    else $error("bfh_deliver: built for a short, a long and at least one lead lane");
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant))
  else $error("bfh_deliver: two sources granted");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   granted |-> next_ticket[item_user[grant_index].channel] == item_ticket[grant_index])
  else $error("bfh_deliver: item passed out of ticket order");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   out_push && shadow_open |-> out_in.user.channel == shadow_channel &&
                   out_in.user.seq == shadow_seq && out_in.user.msg_index == shadow_index)
  else $error("bfh_deliver: message interleaved with another");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !locked && first_go != '0 |-> (first_go & grant) != '0)
  else $error("bfh_deliver: a first message that could go was passed");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !locked && granted |-> can_go[grant_index])
  else $error("bfh_deliver: source granted that cannot go");
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_push |-> out_ready)
  else $error("bfh_deliver: beat pushed into a full output register");
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_push |-> out_in.keep != '0)
  else $error("bfh_deliver: empty output beat");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   m_axis_tvalid_o && !m_axis_tready_i |=> m_axis_tvalid_o && $stable(
      out_data
  ))
  else $error("bfh_deliver: output changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({src_valid, m_axis_tready_i}))
  else $error("bfh_deliver: unknown handshake");
  for (genvar l = 0; l < Fronts; l++) begin : gen_front_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     front_valid_i[l] && front_beat_i[l].first |-> front_go_o[l])
    else $error("bfh_deliver: front stream offered a first beat whose ticket is not due");
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     item_valid[LineSources+l] |-> item_user[LineSources+l].msg_index == '0)
    else $error("bfh_deliver: front stream carries a later message");
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     grant[LineSources+l] && item_beat[LineSources+l] |->
                     item_pkt_end[LineSources+l] == item_last[LineSources+l])
    else $error("bfh_deliver: front stream message does not end its packet");
  end
`endif

endmodule

// Reorder drain with per-channel item lists and a short, a long and four lead lanes.
module bfh_reorder_drain #(
    parameter bfh_pkg::bfh_cfg_t Cfg           = bfh_pkg::BfhCfgEnc,
    parameter type               src_beat_t    = bfh_pkg::src_beat_t,
    parameter type               hdr_t         = bfh_pkg::item_hdr_t,
    parameter int unsigned       DrainLanes    = 6,
    parameter int unsigned       Markers       = 256,
    parameter int unsigned       MarkerReserve = 104,
    parameter int unsigned       ShortCells    = 4
) (
    input  logic                                                              clk_i,
    input  logic                                                              rst_ni,
    input  logic                                                              release_valid_i,
    input  bfh_pkg::list_op_e                                                 release_op_i,
    input  logic               [      bfh_pkg::ChanW-1:0]                     release_channel_i,
    input  logic               [    bfh_pkg::TicketW-1:0]                     release_ticket_i,
    input  logic               [      bfh_pkg::CellW-1:0]                     release_first_i,
    input  logic                                                              release_written_i,
    input  logic               [      bfh_pkg::CellW-1:0]                     release_last_i,
    input  logic               [   bfh_pkg::CellCntW-1:0]                     release_cells_i,
    input  bfh_pkg::rec_kind_e                                                release_marker_i,
    input  logic               [       bfh_pkg::SeqW-1:0]                     release_seq_i,
    input  logic               [       bfh_pkg::SeqW-1:0]                     release_seq_aux_i,
    input  logic                                                              done_valid_i,
    input  logic               [      bfh_pkg::ChanW-1:0]                     done_channel_i,
    input  logic                                                              part_valid_i,
    input  logic               [      bfh_pkg::ChanW-1:0]                     part_channel_i,
    output logic                                                              read_valid_o,
    output logic                                                              read_steal_o,
    input  logic                                                              read_grant_i,
    output logic               [      bfh_pkg::CellW-1:0]                     read_cell_o,
    output logic                                                              read_first_o,
    output logic               [          DrainLanes-1:0][bfh_pkg::CellW-1:0] flag_cell_o,
    input  logic               [          DrainLanes-1:0]                     flag_written_i,
    input  logic               [bfh_pkg::CellBytes*8-1:0]                     cell_data_i,
    input  logic               [      bfh_pkg::CellW-1:0]                     cell_link_i,
    input  hdr_t                                                              cell_hdr_i,
    output logic                                                              link_read_o,
    output logic               [      bfh_pkg::CellW-1:0]                     link_handle_o,
    output logic               [          DrainLanes-1:0][bfh_pkg::CellW-1:0] link_lane_handle_o,
    output logic               [          DrainLanes-1:0]                     link_pick_o,
    input  logic               [      bfh_pkg::CellW-1:0]                     link_next_i,
    output logic                                                              free_valid_o,
    output logic               [      bfh_pkg::CellW-1:0]                     free_cell_o,
    output logic               [          DrainLanes-1:0]                     lane_valid_o,
    input  logic               [          DrainLanes-1:0]                     lane_ready_i,
    output src_beat_t          [          DrainLanes-1:0]                     lane_beat_o,
    output logic                                                              room_o
);

  import bfh_pkg::*;

  localparam int unsigned Channels = Cfg.Channels;
  localparam int unsigned OwnW = 4;  // undelivered records of a channel
  localparam int unsigned LaneShort = 0;
  localparam int unsigned LaneLong = 1;
  localparam int unsigned LaneLead = 2;  // first lead lane
  localparam int unsigned LeadLanes = DrainLanes - LaneLead;

  typedef enum logic [1:0] {
    OWN_SHORT,
    OWN_LONG,
    OWN_LEAD
  } own_lane_e;

  typedef struct packed {
    list_op_e           op;       // DETACH, FLUSH or MARKER
    logic [ChanW-1:0]   channel;
    logic [TicketW-1:0] ticket;
    logic [CellW-1:0]   first;
    logic [CellW-1:0]   last;
    rec_kind_e          marker;
    logic [SeqW-1:0]    seq;
    logic [SeqW-1:0]    seq_aux;
  } item_t;

  typedef logic [CellW:0] ref_t;  // list head, marker flag on top

  // RELEASE
  item_t                                   release_item;
  logic                                    release_short;
  logic                                    release_free;  // channel has nothing in the drain
  logic                                    release_out;  // release with output, not a discard run
  logic                                    fast_short;
  logic                                    fast_turn;
  logic                                    lead_take;
  logic                                    lead_free;
  logic                                    own_fast;  // record started from a release
  own_lane_e                               own_fast_lane;
  logic                                    fast_long;  // discard run takes its slot
  logic                                    push;
  logic                                    push_q;  // registered push into the lists
  item_t                                   push_item_q;
  logic                                    push_short_q;
  logic      [  Channels-1:0]              waiting;  // queued, or on its way to the lists
  logic      [  Channels-1:0]              pushing;  // pushed onto the lists this cycle

  // OWNERSHIP
  logic      [  Channels-1:0][   OwnW-1:0] owned;
  own_lane_e [  Channels-1:0]              owned_lane;
  logic      [  Channels-1:0]              own_short_ok;
  logic      [  Channels-1:0]              own_long_ok;
  logic                                    own_pop;  // record started from the lists

  // ITEM LISTS
  logic                                    pop;
  logic      [     ChanW-1:0]              pop_channel;
  ref_t                                    pop_ref;
  logic                                    pop_valid;
  item_t                                   pop_item;
  logic      [  Channels-1:0]              head_valid;
  logic      [  Channels-1:0]              head_short;
  ref_t      [  Channels-1:0]              head_ref;
  logic      [  Channels-1:0]              queued;
  logic                                    pop_short_q;  // the pop in flight feeds the short lane
  logic      [     ChanW-1:0]              pop_channel_q;
  logic      [  Channels-1:0]              pop_busy;  // channel with a pop in flight

  // SHORT LANE
  logic      [  Channels-1:0]              short_wait;  // ready but for a push in this cycle
  logic      [  Channels-1:0]              short_request;
  logic                                    short_any;
  logic      [     ChanW-1:0]              short_pick;
  logic                                    short_load;  // candidate taken from the pick
  logic                                    short_held_q;  // candidate picked last cycle or before
  logic      [     ChanW-1:0]              short_cand_q;
  ref_t                                    short_ref_q;
  logic                                    short_go;  // the short candidate has the pop
  logic                                    short_pop;
  logic                                    short_free;
  logic                                    short_empty;
  logic                                    short_start;
  item_t                                   short_item;

  // LONG LANE SLOTS
  logic      [  Channels-1:0]              slot_active;
  logic      [  Channels-1:0]              slot_fresh;  // first packet not read yet
  logic      [  Channels-1:0]              slot_discard;
  logic      [  Channels-1:0][TicketW-1:0] slot_ticket;
  logic      [  Channels-1:0][  CellW-1:0] slot_last;
  logic      [  Channels-1:0][  CellW-1:0] slot_next;
  logic      [  Channels-1:0]              activate_wait;
  logic      [  Channels-1:0]              activate_request;
  logic                                    activate_any;
  logic      [     ChanW-1:0]              activate_pick;
  logic                                    long_load;
  logic                                    long_held_q;
  logic      [     ChanW-1:0]              long_cand_q;
  ref_t                                    long_ref_q;
  logic                                    long_pop;

  // LONG LANE TURNS
  logic      [  Channels-1:0]              fresh_request;
  logic      [  Channels-1:0]              old_request;
  logic                                    fresh_any;
  logic                                    old_any;
  logic      [     ChanW-1:0]              fresh_pick;
  logic      [     ChanW-1:0]              old_pick;
  logic                                    turn_free;
  logic                                    long_empty;
  logic                                    long_start;
  logic                                    turn_select;
  logic                                    turn_fresh;  // the fresh group goes
  logic                                    prefer_old;
  logic                                    turn_q;  // turn selected last cycle
  logic      [     ChanW-1:0]              turn_channel_q;
  item_t                                   long_item;

  // LEAD LANE
  logic                                    handoff;
  logic      [     ChanW-1:0]              handoff_channel;
  logic      [     CellW-1:0]              handoff_next;
  logic      [     CellW-1:0]              handoff_last;
  logic      [   TicketW-1:0]              handoff_ticket;
  logic      [  Channels-1:0]              lead_open;  // lead packet not yet reported by deliver
  logic      [  Channels-1:0]              lead_unsent;  // lead packet not yet taken by deliver

  // LANE PORTS
  logic      [    LaneLong:0]              lane_idle;  // short and long lanes
  logic      [    LaneLong:0]              lane_empty;
  logic      [    LaneLong:0]              lane_end;
  logic      [    LaneLong:0]              lane_end_item;
  logic      [    LaneLong:0][  ChanW-1:0] lane_end_channel;
  logic      [    LaneLong:0][  CellW-1:0] lane_end_next;
  logic      [DrainLanes-1:0]              lane_read;
  logic      [DrainLanes-1:0]              lane_steal;
  logic      [DrainLanes-1:0]              lane_grant;
  logic      [DrainLanes-1:0][  CellW-1:0] lane_cell;
  logic      [DrainLanes-1:0]              lane_first;
  logic      [DrainLanes-1:0]              lane_link_read;
  logic      [DrainLanes-1:0][  CellW-1:0] lane_link_handle;
  logic      [DrainLanes-1:0]              lane_pending;
  logic      [DrainLanes-1:0][  CellW-1:0] lane_pending_cell;
  logic      [DrainLanes-1:0]              read_pick;  // lane whose read goes

  // RELEASE
  always_comb begin
    release_item.op      = release_op_i;
    release_item.channel = release_channel_i;
    release_item.ticket  = release_ticket_i;
    release_item.first   = release_first_i;
    release_item.last    = release_last_i;
    release_item.marker  = release_marker_i;
    release_item.seq     = release_seq_i;
    release_item.seq_aux = release_seq_aux_i;
  end

  assign release_short = (release_op_i == LIST_MARKER) || (32'(release_cells_i) <= ShortCells);

  // A release of a channel that has nothing in the drain starts at once: in
  // the lead lane when that lane is free, otherwise in the short lane when
  // the item is short and that lane holds nothing, otherwise in the long lane
  // when that lane holds nothing, and otherwise it waits in the lead lane's
  // queue. The lead lane reads the first packet of each item in release
  // order. A discard run outputs nothing and takes its long-lane slot
  // instead. Every other release joins its channel's list.
  assign release_free = !waiting[release_channel_i] && (owned[release_channel_i] == '0) &&
      !slot_active[release_channel_i] && !pop_busy[release_channel_i];
  assign release_out = release_valid_i && release_free && (release_op_i != LIST_FLUSH);
  assign short_empty = lane_empty[LaneShort] && !(pop_valid && pop_short_q) && !short_pop;
  assign long_empty = lane_empty[LaneLong] && !turn_q;
  assign fast_short = release_out && !lead_free && release_short && short_empty;
  assign fast_turn = release_out && !lead_free && !fast_short && long_empty;
  assign lead_take = release_out && !fast_short && !fast_turn;
  assign fast_long = release_valid_i && release_free && (release_op_i == LIST_FLUSH);
  assign push = release_valid_i && !release_free;

  // ITEM LISTS
  // A push goes to the lists a cycle after its release, which keeps the
  // release decode off the list RAM writes. The channel counts as waiting
  // meanwhile, so a later release cannot overtake it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_q <= 1'b0;
    end else begin
      push_q <= push;
    end
  end

  // The pushed item is taken in every cycle and read only with push_q.
  always_ff @(posedge clk_i) begin
    push_item_q  <= release_item;
    push_short_q <= release_short;
  end

  always_comb begin
    pushing = '0;
    if (push_q) begin
      pushing[push_item_q.channel] = 1'b1;
    end
  end

  assign waiting = queued | pushing;

  bfh_reorder_items #(
      .Cfg(Cfg),
      .item_t(item_t),
      .Markers(Markers),
      .MarkerReserve(MarkerReserve)
  ) items (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_i(push_q),
      .push_item_i(push_item_q),
      .push_short_i(push_short_q),
      .pop_i(pop),
      .pop_channel_i(pop_channel),
      .pop_ref_i(pop_ref),
      .pop_valid_o(pop_valid),
      .pop_item_o(pop_item),
      .head_valid_o(head_valid),
      .head_short_o(head_short),
      .head_ref_o(head_ref),
      .queued_o(queued),
      .room_o(room_o)
  );

  always_comb begin
    pop_busy = '0;
    if (pop_valid) begin
      pop_busy[pop_channel_q] = 1'b1;
    end
  end

  // OWNERSHIP
  // A channel's records sit in one lane at a time. Each record counts from
  // its start until deliver reports its end, and discard runs do not count.
  // A run that the lead lane starts moves to the long lane at its hand-off.
  // A lead-lane record of one packet lets the channel's next item start in
  // another lane as soon as deliver has its last beat, because the short and
  // long lanes hold a channel's cells until deliver reports that packet's end.
  always_comb begin
    for (int c = 0; c < Channels; c++) begin
      own_short_ok[c] = (owned[c] == '0) || (owned_lane[c] == OWN_SHORT) ||
          (owned_lane[c] == OWN_LEAD && !lead_unsent[c]);
      own_long_ok[c] = (owned[c] == '0) || (owned_lane[c] == OWN_LONG) ||
          (owned_lane[c] == OWN_LEAD && !lead_unsent[c]);
    end
  end

  // A start from a release and one from the lists can fall in one cycle,
  // always for two channels.
  assign own_fast = fast_short || fast_turn || lead_take;
  assign own_fast_lane = fast_short ? OWN_SHORT : fast_turn ? OWN_LONG : OWN_LEAD;
  assign own_pop = pop_valid && (pop_item.op != LIST_FLUSH);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owned      <= '0;
      owned_lane <= {Channels{OWN_SHORT}};
    end else begin
      for (int c = 0; c < Channels; c++) begin
        owned[c] <= owned[c] + OwnW'(own_fast && release_channel_i == ChanW'(c)) +
            OwnW'(own_pop && pop_channel_q == ChanW'(c)) -
            OwnW'(done_valid_i && done_channel_i == ChanW'(c));
        if (own_fast && release_channel_i == ChanW'(c)) begin
          owned_lane[c] <= own_fast_lane;
        end
        if (own_pop && pop_channel_q == ChanW'(c)) begin
          owned_lane[c] <= pop_short_q ? OWN_SHORT : OWN_LONG;
        end
        if (handoff && handoff_channel == ChanW'(c)) begin
          owned_lane[c] <= OWN_LONG;
        end
      end
    end
  end

  // SHORT LANE START
  // A short head goes round robin when its channel has nothing in another
  // lane. The popped item starts a cycle later, when the pool returns it, so
  // a channel with a pop in flight waits: its popped item may be a long one
  // that is not yet in its slot.
  always_comb begin
    for (int c = 0; c < Channels; c++) begin
      short_wait[c] = head_valid[c] && head_short[c] && own_short_ok[c] && !slot_active[c] &&
          !pop_busy[c];
      short_request[c] = short_wait[c] && !pushing[c];
    end
  end

  bfh_gap_rr #(
      .Requests(Channels)
  ) short_rr (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (short_wait),
      .take_i (short_load),
      .valid_o(short_any),
      .index_o(short_pick)
  );

  // The pick becomes a candidate a cycle ahead of its pop, together with its
  // channel's head reference, so the list RAMs are read at an address from
  // registers. The pick ignores pushes, and a candidate is held through a
  // push onto its channel, because a release chain pushes every second cycle
  // and would otherwise drop it each time. The pop itself is checked against
  // the full request. A head changes only after a pop of its channel, and
  // the candidate falls then, so a held reference stays the head.
  assign short_free = lane_idle[LaneShort] && !(pop_valid && pop_short_q);
  assign short_go   = short_held_q && short_free;
  assign short_pop  = short_go && short_request[short_cand_q];
  assign short_load = !short_held_q || short_pop || !short_wait[short_cand_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      short_held_q <= 1'b0;
      short_cand_q <= '0;
      short_ref_q  <= '0;
    end else if (short_load) begin
      short_held_q <= short_any;
      short_cand_q <= short_pick;
      short_ref_q  <= head_ref[short_pick];
    end
  end

  // A popped item and a release never start in one cycle, so the item is
  // chosen by the pop in flight and not by the late release decision.
  assign short_start = fast_short || (pop_valid && pop_short_q);
  assign short_item  = (pop_valid && pop_short_q) ? pop_item : release_item;

  // LONG LANE ACTIVATION
  // A long head takes its channel's slot when the slot is empty and the
  // channel has nothing in another lane. It waits while a short pop goes.
  always_comb begin
    for (int c = 0; c < Channels; c++) begin
      activate_wait[c] = head_valid[c] && !head_short[c] && !slot_active[c] && own_long_ok[c] &&
          !pop_busy[c];
      activate_request[c] = activate_wait[c] && !pushing[c];
    end
  end

  bfh_gap_rr #(
      .Requests(Channels)
  ) activate_rr (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (activate_wait),
      .take_i (long_load),
      .valid_o(activate_any),
      .index_o(activate_pick)
  );

  assign long_pop  = !short_go && long_held_q && activate_request[long_cand_q];
  assign long_load = !long_held_q || long_pop || !activate_wait[long_cand_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      long_held_q <= 1'b0;
      long_cand_q <= '0;
      long_ref_q  <= '0;
    end else if (long_load) begin
      long_held_q <= activate_any;
      long_cand_q <= activate_pick;
      long_ref_q  <= head_ref[activate_pick];
    end
  end

  assign pop         = short_pop || long_pop;
  assign pop_channel = short_go ? short_cand_q : long_cand_q;
  assign pop_ref     = short_go ? short_ref_q : long_ref_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pop_short_q   <= 1'b0;
      pop_channel_q <= '0;
    end else begin
      pop_short_q   <= short_pop;
      pop_channel_q <= pop_channel;
    end
  end

  // LONG LANE TURNS
  // One packet per turn. When fresh channels and others both wait, the turns
  // alternate between the two groups, round robin within each. The turn is
  // picked a cycle ahead of its start to keep the pick off the flag lookup.
  // The rest of a run that the lead lane started gets turns once the lead
  // lane has handed the first packet's last beat to deliver.
  always_comb begin
    for (int c = 0; c < Channels; c++) begin
      fresh_request[c] = slot_active[c] && slot_fresh[c];
      old_request[c]   = slot_active[c] && !slot_fresh[c] && !lead_unsent[c];
    end
  end

  bfh_gap_rr #(
      .Requests(Channels)
  ) fresh_rr (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (fresh_request),
      .take_i (turn_select && turn_fresh),
      .valid_o(fresh_any),
      .index_o(fresh_pick)
  );

  bfh_gap_rr #(
      .Requests(Channels)
  ) old_rr (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (old_request),
      .take_i (turn_select && !turn_fresh),
      .valid_o(old_any),
      .index_o(old_pick)
  );

  assign turn_free   = lane_idle[LaneLong] && !turn_q;
  assign turn_fresh  = fresh_any && !(old_any && prefer_old);
  assign turn_select = turn_free && !fast_turn && (fresh_any || old_any);
  assign long_start  = fast_turn || turn_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_q         <= 1'b0;
      turn_channel_q <= '0;
      prefer_old     <= 1'b0;
    end else begin
      turn_q <= turn_select;
      if (turn_select) begin
        turn_channel_q <= turn_fresh ? fresh_pick : old_pick;
        prefer_old     <= turn_fresh;
      end
    end
  end

  always_comb begin
    long_item = release_item;
    if (turn_q) begin
      long_item         = '0;
      long_item.op      = slot_discard[turn_channel_q] ? LIST_FLUSH : LIST_DETACH;
      long_item.channel = turn_channel_q;
      long_item.ticket  = slot_ticket[turn_channel_q];
      long_item.first   = slot_next[turn_channel_q];
      long_item.last    = slot_last[turn_channel_q];
    end
  end

  // SLOTS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_active  <= '0;
      slot_fresh   <= '0;
      slot_discard <= '0;
      slot_ticket  <= '0;
      slot_last    <= '0;
      slot_next    <= '0;
    end else begin
      if (fast_long || fast_turn) begin
        slot_active[release_channel_i]  <= 1'b1;
        slot_fresh[release_channel_i]   <= fast_long;
        slot_discard[release_channel_i] <= fast_long;
        slot_ticket[release_channel_i]  <= release_ticket_i;
        slot_last[release_channel_i]    <= release_last_i;
        slot_next[release_channel_i]    <= release_first_i;
      end
      if (pop_valid && !pop_short_q) begin
        slot_active[pop_channel_q]  <= 1'b1;
        slot_fresh[pop_channel_q]   <= 1'b1;
        slot_discard[pop_channel_q] <= (pop_item.op == LIST_FLUSH);
        slot_ticket[pop_channel_q]  <= pop_item.ticket;
        slot_last[pop_channel_q]    <= pop_item.last;
        slot_next[pop_channel_q]    <= pop_item.first;
      end
      if (handoff) begin
        slot_active[handoff_channel]  <= 1'b1;
        slot_fresh[handoff_channel]   <= 1'b0;
        slot_discard[handoff_channel] <= 1'b0;
        slot_ticket[handoff_channel]  <= handoff_ticket;
        slot_last[handoff_channel]    <= handoff_last;
        slot_next[handoff_channel]    <= handoff_next;
      end
      if (turn_select) begin
        slot_fresh[turn_fresh?fresh_pick : old_pick] <= 1'b0;
      end
      if (lane_end[LaneLong]) begin
        if (lane_end_item[LaneLong]) begin
          slot_active[lane_end_channel[LaneLong]] <= 1'b0;
        end else begin
          slot_next[lane_end_channel[LaneLong]] <= lane_end_next[LaneLong];
        end
      end
    end
  end

  // LANES
  bfh_reorder_lane #(
      .Cfg(Cfg),
      .item_t(item_t),
      .src_beat_t(src_beat_t),
      .hdr_t(hdr_t),
      .PacketTurns(1'b0)
  ) short_lane (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .start_i(short_start),
      .start_item_i(short_item),
      .start_known_i(fast_short),
      .start_written_i(release_written_i),
      .start_steal_i(fast_short),
      .lookup_i(pop_valid && pop_short_q),
      .lookup_cell_i(pop_item.first),
      .idle_o(lane_idle[LaneShort]),
      .empty_o(lane_empty[LaneShort]),
      .end_valid_o(lane_end[LaneShort]),
      .end_item_o(lane_end_item[LaneShort]),
      .end_channel_o(lane_end_channel[LaneShort]),
      .end_next_o(lane_end_next[LaneShort]),
      .read_valid_o(lane_read[LaneShort]),
      .read_steal_o(lane_steal[LaneShort]),
      .read_grant_i(lane_grant[LaneShort]),
      .read_cell_o(lane_cell[LaneShort]),
      .read_first_o(lane_first[LaneShort]),
      .flag_cell_o(flag_cell_o[LaneShort]),
      .flag_written_i(flag_written_i[LaneShort]),
      .cell_data_i(cell_data_i),
      .cell_link_i(cell_link_i),
      .cell_hdr_i(cell_hdr_i),
      .link_read_o(lane_link_read[LaneShort]),
      .link_handle_o(lane_link_handle[LaneShort]),
      .link_next_i(link_next_i),
      .pending_o(lane_pending[LaneShort]),
      .pending_cell_o(lane_pending_cell[LaneShort]),
      .hold_i(lead_open),
      .out_valid_o(lane_valid_o[LaneShort]),
      .out_ready_i(lane_ready_i[LaneShort]),
      .out_beat_o(lane_beat_o[LaneShort])
  );

  // The short and long lanes show a channel's cells only once deliver has
  // reported the end of the channel's packet in the lead lane.
  bfh_reorder_lane #(
      .Cfg(Cfg),
      .item_t(item_t),
      .src_beat_t(src_beat_t),
      .hdr_t(hdr_t),
      .PacketTurns(1'b1)
  ) long_lane (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .start_i(long_start),
      .start_item_i(long_item),
      .start_known_i(fast_turn),
      .start_written_i(release_written_i),
      .start_steal_i(fast_turn),
      .lookup_i(turn_q),
      .lookup_cell_i(slot_next[turn_channel_q]),
      .idle_o(lane_idle[LaneLong]),
      .empty_o(lane_empty[LaneLong]),
      .end_valid_o(lane_end[LaneLong]),
      .end_item_o(lane_end_item[LaneLong]),
      .end_channel_o(lane_end_channel[LaneLong]),
      .end_next_o(lane_end_next[LaneLong]),
      .read_valid_o(lane_read[LaneLong]),
      .read_steal_o(lane_steal[LaneLong]),
      .read_grant_i(lane_grant[LaneLong]),
      .read_cell_o(lane_cell[LaneLong]),
      .read_first_o(lane_first[LaneLong]),
      .flag_cell_o(flag_cell_o[LaneLong]),
      .flag_written_i(flag_written_i[LaneLong]),
      .cell_data_i(cell_data_i),
      .cell_link_i(cell_link_i),
      .cell_hdr_i(cell_hdr_i),
      .link_read_o(lane_link_read[LaneLong]),
      .link_handle_o(lane_link_handle[LaneLong]),
      .link_next_i(link_next_i),
      .pending_o(lane_pending[LaneLong]),
      .pending_cell_o(lane_pending_cell[LaneLong]),
      .hold_i(lead_open),
      .out_valid_o(lane_valid_o[LaneLong]),
      .out_ready_i(lane_ready_i[LaneLong]),
      .out_beat_o(lane_beat_o[LaneLong])
  );

  bfh_reorder_lead #(
      .Cfg(Cfg),
      .item_t(item_t),
      .src_beat_t(src_beat_t),
      .hdr_t(hdr_t),
      .LeadLanes(LeadLanes)
  ) lead_lanes (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .take_i(lead_take),
      .take_item_i(release_item),
      .take_written_i(release_written_i),
      .free_o(lead_free),
      .handoff_valid_o(handoff),
      .handoff_channel_o(handoff_channel),
      .handoff_next_o(handoff_next),
      .handoff_last_o(handoff_last),
      .handoff_ticket_o(handoff_ticket),
      .open_o(lead_open),
      .unsent_o(lead_unsent),
      .part_valid_i(part_valid_i),
      .part_channel_i(part_channel_i),
      .read_valid_o(lane_read[DrainLanes-1:LaneLead]),
      .read_steal_o(lane_steal[DrainLanes-1:LaneLead]),
      .read_grant_i(lane_grant[DrainLanes-1:LaneLead]),
      .read_cell_o(lane_cell[DrainLanes-1:LaneLead]),
      .read_first_o(lane_first[DrainLanes-1:LaneLead]),
      .flag_cell_o(flag_cell_o[DrainLanes-1:LaneLead]),
      .flag_written_i(flag_written_i[DrainLanes-1:LaneLead]),
      .cell_data_i(cell_data_i),
      .cell_link_i(cell_link_i),
      .cell_hdr_i(cell_hdr_i),
      .link_read_o(lane_link_read[DrainLanes-1:LaneLead]),
      .link_handle_o(lane_link_handle[DrainLanes-1:LaneLead]),
      .link_next_i(link_next_i),
      .pending_o(lane_pending[DrainLanes-1:LaneLead]),
      .pending_cell_o(lane_pending_cell[DrainLanes-1:LaneLead]),
      .out_valid_o(lane_valid_o[DrainLanes-1:LaneLead]),
      .out_ready_i(lane_ready_i[DrainLanes-1:LaneLead]),
      .out_beat_o(lane_beat_o[DrainLanes-1:LaneLead])
  );

  // CELL READS
  // The first read of an item that starts at once goes first and may take a
  // writer's slot. Then the lead lanes read, the lowest first, then the short
  // lane, then the long lane. Results return to the lane that read.
  always_comb begin
    read_pick = '0;
    if (|(lane_read & lane_steal)) begin
      read_pick = lane_read & lane_steal;
    end else if (lane_read[DrainLanes-1:LaneLead] != '0) begin
      for (int l = DrainLanes - 1; l >= int'(LaneLead); l--) begin
        if (lane_read[l]) begin
          read_pick    = '0;
          read_pick[l] = 1'b1;
        end
      end
    end else if (lane_read[LaneShort]) begin
      read_pick[LaneShort] = 1'b1;
    end else begin
      read_pick[LaneLong] = 1'b1;
    end
  end

  always_comb begin
    read_steal_o  = 1'b0;
    read_cell_o   = '0;
    read_first_o  = 1'b0;
    link_handle_o = '0;
    for (int l = 0; l < DrainLanes; l++) begin
      lane_grant[l] = read_grant_i && read_pick[l];
      if (read_pick[l]) begin
        read_steal_o  = read_steal_o | lane_steal[l];
        read_cell_o   = read_cell_o | lane_cell[l];
        read_first_o  = read_first_o | lane_first[l];
        link_handle_o = link_handle_o | lane_link_handle[l];
      end
    end
  end

  assign read_valid_o       = |lane_read;
  assign link_read_o        = |lane_link_read;
  assign link_lane_handle_o = lane_link_handle;
  assign link_pick_o        = read_pick;

  // Cells go back to the allocator as they are read, one lane a cycle
  always_comb begin
    free_cell_o = lane_pending_cell[LaneShort];
    for (int l = 0; l < DrainLanes; l++) begin
      if (lane_pending[l]) begin
        free_cell_o = lane_pending_cell[l];
      end
    end
  end

  assign free_valid_o = |lane_pending;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (DrainLanes > LaneLead)
    else $error("bfh_reorder_drain: built for a short, a long and at least one lead lane");
  end
  for (genvar c = 0; c < Channels; c++) begin : gen_owned
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !(owned[c] == '1 && (own_fast && release_channel_i == ChanW'(c) ||
                                          own_pop && pop_channel_q == ChanW'(c))))
    else $error("bfh_reorder_drain: undelivered record count of channel %0d overflows", c);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     done_valid_i && done_channel_i == ChanW'(c) |-> owned[c] != '0)
    else $error("bfh_reorder_drain: record end of channel %0d without a record", c);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     owned[c] == '0 |-> !lead_open[c] && !lead_unsent[c])
    else $error("bfh_reorder_drain: lead packet of channel %0d outlives its record", c);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     lane_valid_o[LaneShort] && lane_beat_o[LaneShort].hdr.channel == ChanW'(c) |->
                     !lead_open[c])
    else $error("bfh_reorder_drain: short lane shows channel %0d before its lead packet ended", c);
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(lane_pending))
  else $error("bfh_reorder_drain: two lanes read in one cycle");
  assert property (@(posedge clk_i) disable iff (!rst_ni) short_start |-> lane_idle[LaneShort])
  else $error("bfh_reorder_drain: short lane started while busy");
  assert property (@(posedge clk_i) disable iff (!rst_ni) long_start |-> lane_idle[LaneLong])
  else $error("bfh_reorder_drain: long lane started while busy");
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(lane_read & lane_steal))
  else $error("bfh_reorder_drain: two lanes may take a writer's slot at once");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (own_fast || fast_long) && pop_valid |-> pop_channel_q != release_channel_i)
  else $error("bfh_reorder_drain: two starts of one channel in one cycle");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   short_start && short_item.op != LIST_FLUSH |-> own_short_ok[short_item.channel])
  else $error("bfh_reorder_drain: short record started while its channel is in another lane");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   handoff |-> !slot_active[handoff_channel] && owned[handoff_channel] != '0 &&
                   owned_lane[handoff_channel] == OWN_LEAD)
  else $error("bfh_reorder_drain: rest of a lead run handed to a slot that is taken");
  assert property (@(posedge clk_i) disable iff (!rst_ni) turn_select |-> !(turn_fresh ?
      lead_unsent[fresh_pick] : lead_unsent[old_pick]))
  else $error("bfh_reorder_drain: long turn before the lead packet left the lead lane");
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop |-> pop_ref == head_ref[pop_channel])
  else $error("bfh_reorder_drain: candidate reference is not the head of its channel");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {release_valid_i, done_valid_i, part_valid_i}
  ))
  else $error("bfh_reorder_drain: unknown handshake");
`endif

endmodule

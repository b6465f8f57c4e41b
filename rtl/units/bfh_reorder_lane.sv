// Reorder drain lane that walks one item or one packet turn at a time.
module bfh_reorder_lane #(
    parameter bfh_pkg::bfh_cfg_t Cfg         = bfh_pkg::BfhCfgEnc,
    parameter type               item_t      = logic,
    parameter type               src_beat_t  = bfh_pkg::src_beat_t,
    parameter type               hdr_t       = bfh_pkg::item_hdr_t,
    parameter bit                PacketTurns = 1'b0
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 start_i,
    input  item_t                                start_item_i,
    input  logic                                 start_known_i,    // flag given
    input  logic                                 start_written_i,
    input  logic                                 start_steal_i,
    input  logic                                 lookup_i,         // start needs a flag lookup
    input  logic      [      bfh_pkg::CellW-1:0] lookup_cell_i,
    output logic                                 idle_o,
    output logic                                 empty_o,          // idle, no cell queued
    output logic                                 end_valid_o,
    output logic                                 end_item_o,       // item ended
    output logic      [      bfh_pkg::ChanW-1:0] end_channel_o,
    output logic      [      bfh_pkg::CellW-1:0] end_next_o,       // next packet
    output logic                                 read_valid_o,
    output logic                                 read_steal_o,
    input  logic                                 read_grant_i,
    output logic      [      bfh_pkg::CellW-1:0] read_cell_o,
    output logic                                 read_first_o,
    output logic      [      bfh_pkg::CellW-1:0] flag_cell_o,
    input  logic                                 flag_written_i,
    input  logic      [bfh_pkg::CellBytes*8-1:0] cell_data_i,
    input  logic      [      bfh_pkg::CellW-1:0] cell_link_i,
    input  hdr_t                                 cell_hdr_i,
    output logic                                 link_read_o,
    output logic      [      bfh_pkg::CellW-1:0] link_handle_o,
    input  logic      [      bfh_pkg::CellW-1:0] link_next_i,
    output logic                                 pending_o,
    output logic      [      bfh_pkg::CellW-1:0] pending_cell_o,
    input  logic      [        Cfg.Channels-1:0] hold_i,           // channels not to show
    output logic                                 out_valid_o,
    input  logic                                 out_ready_i,
    output src_beat_t                            out_beat_o
);

  import bfh_pkg::*;

  localparam int unsigned LaneW = $clog2(BeatsPerCell);
  localparam int unsigned CellQueueDepth = 2;
  localparam int unsigned BeatCntW = BlkCntW;
  localparam int unsigned ChanBits = $clog2(Cfg.Channels);

  typedef struct packed {
    hdr_t                               hdr;
    logic [BeatsPerCell-1:0][BeatW-1:0] data;
    logic [LaneW-1:0]                   final_lane;  // last beat of the cell
    logic                               first;       // cell starts the packet
    logic                               last;        // cell ends the packet
    logic                               rec_last;    // cell ends the record
    logic                               blank;       // marker or zero-length packet
    logic                               lead;        // first packet of an item started at once
  } cell_rec_t;


  // WALK STATE
  logic                                     busy;
  item_t                                    item;
  logic                                     item_marker;
  logic                                     item_discard;
  logic      [                   CellW-1:0] walk_cell;  // next cell to read
  logic      [                   CellW-1:0] walk_handle;  // packet being read
  logic                                     walk_first;  // next read is a packet's first cell
  logic                                     walk_written;  // next cell's write has landed
  logic                                     walk_steal;  // run started straight from the list
  logic                                     item_lead;  // started at once, first packet unread
  logic      [                   CellW-1:0] next_cell;
  logic      [                   CellW-1:0] link_cell;
  logic      [                BeatCntW-1:0] beats_left;  // beats of the packet after the read
  hdr_t                                     packet_hdr;
  logic                                     pending;  // read issued last cycle
  logic      [                   CellW-1:0] pending_cell;
  logic                                     pending_first;

  logic                                     start;
  item_t                                    start_item;
  logic                                     start_marker;
  // A marker uses every field of an item except its handles.
  /* verilator lint_off UNUSEDSIGNAL */
  item_t                                    marker_item;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                     credit;
  logic                                     read;
  logic                                     marker_go;
  logic                                     result_stop;
  logic      [                   CellW-1:0] packet_next;  // next packet of the item
  logic      [                   CellW-1:0] packet_next_q;

  // RESULT
  hdr_t                                     result_hdr;
  logic      [                BeatCntW-1:0] result_beats;
  logic      [                BeatCntW-1:0] result_left;
  logic      [                     LaneW:0] result_take;
  logic                                     result_packet_end;
  logic                                     result_run_end;

  // CELL QUEUE
  logic                                     cell_push;
  cell_rec_t                                cell_push_rec;
  logic                                     cell_direct;  // pushed cell shown at once
  logic                                     cell_enqueue;
  cell_rec_t                                out_cell;
  logic                                     cell_valid;
  logic                                     cell_pop;
  cell_rec_t                                cell_head;
  logic      [$clog2(CellQueueDepth+1)-1:0] cell_count;
  logic                                     cell_room;
  logic      [                   LaneW-1:0] lane;
  logic                                     out_take;

  // START
  assign start = start_i;
  assign start_item = start_item_i;
  assign idle_o = !busy;
  assign empty_o = !busy && !cell_valid;

  // READ ISSUE
  // A run loads the walk registers when it starts and reads from the next
  // cycle on. Every read request comes from registers, so the slot grant and
  // the RAM address are a few gates from a register.
  assign start_marker = (start_item.op == LIST_MARKER);
  assign item_marker = (item.op == LIST_MARKER);
  assign item_discard = (item.op == LIST_FLUSH);
  assign credit = (32'(cell_count) + 32'(pending)) < CellQueueDepth;

  assign read_valid_o = busy && !item_marker && !pending && walk_written &&
      (item_discard || credit);
  assign read_steal_o = walk_steal;
  assign read_cell_o = walk_cell;
  assign read_first_o = walk_first;
  assign read = read_valid_o && read_grant_i;
  assign link_read_o = read && walk_first;
  assign link_handle_o = walk_handle;

  // A marker leaves from the walk registers, a cycle after its start, which
  // keeps the release decision off the output.
  assign marker_go = credit && busy && item_marker;
  assign marker_item = item;

  // READ RESULT
  // The descriptor arrives with a packet's first cell. Every cell holds four
  // beats except the packet's last, and a zero-length packet still takes one.
  assign result_hdr = pending_first ? cell_hdr_i : packet_hdr;
  always_comb begin
    if (pending_first) begin
      result_beats = BeatCntW'((32'(cell_hdr_i.text_bytes) + KeepW - 1) >> $clog2(KeepW));
      if (result_beats == '0) begin
        result_beats = BeatCntW'(1);
      end
    end else begin
      result_beats = beats_left;
    end
    result_take = (result_beats > BeatCntW'(BeatsPerCell)) ?
        (LaneW + 1)'(BeatsPerCell) : result_beats[LaneW:0];
    result_left = result_beats - BeatCntW'(result_take);
  end
  assign result_packet_end = (result_left == '0);
  assign result_run_end = result_packet_end && (walk_handle == item.last);

  // A packet turn stops at every packet end, a whole item at its last packet.
  assign result_stop = PacketTurns ? result_packet_end : result_run_end;

  // WALK UPDATE
  // The written flag follows the next cell, so a read never waits on a
  // lookup of the flags in its own cycle. A run straight from the list
  // brings the flag of its first cell along, and the lookup is steered by
  // registers alone.
  // The packet link comes with the packet's first cell and is kept, because
  // the other lane can read another packet link before this packet ends.
  assign packet_next = pending_first ? link_next_i : packet_next_q;
  assign link_cell = result_packet_end ? packet_next : cell_link_i;

  always_comb begin
    next_cell = walk_cell;
    if (start) begin
      next_cell = start_item.first;
    end else if (pending) begin
      next_cell = link_cell;
    end
  end

  // A start that brings no flag is known a cycle ahead, so the lookup does
  // not wait for the start decision.
  always_comb begin
    flag_cell_o = walk_cell;
    if (lookup_i) begin
      flag_cell_o = lookup_cell_i;
    end else if (pending) begin
      flag_cell_o = link_cell;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy         <= 1'b0;
      walk_first   <= 1'b0;
      walk_written <= 1'b0;
      walk_steal   <= 1'b0;
      item_lead    <= 1'b0;
      pending      <= 1'b0;
    end else begin
      pending      <= read;
      walk_written <= (start && start_known_i) ? start_written_i : flag_written_i;
      walk_steal   <= start && start_steal_i && !start_marker;
      if (start) begin
        busy       <= 1'b1;
        walk_first <= 1'b1;
        item_lead  <= start_known_i;
      end
      if (read) begin
        walk_first <= 1'b0;
      end
      if (busy && marker_go) begin
        busy <= 1'b0;
      end
      if (pending) begin
        if (result_stop) begin
          busy <= 1'b0;
        end else if (result_packet_end) begin
          walk_first <= 1'b1;
        end
        if (result_packet_end) begin
          item_lead <= 1'b0;
        end
      end
    end
  end

  // An idle lane loads the offered item in every cycle, so the start
  // decision does not enable the item registers. A start comes only while
  // the lane is idle, and nothing reads the item before it.
  always_ff @(posedge clk_i) begin
    walk_cell <= next_cell;
    if (!busy) begin
      item        <= start_item;
      walk_handle <= start_item.first;
    end
    if (read) begin
      pending_cell  <= walk_cell;
      pending_first <= walk_first;
    end
    if (pending) begin
      packet_hdr <= result_hdr;
      beats_left <= result_left;
      if (pending_first) begin
        packet_next_q <= link_next_i;
      end
      if (result_packet_end) begin
        walk_handle <= packet_next;
      end
    end
  end

  // Cells go back to the allocator as they are read. A cell is read only once
  // its write has landed, which also holds for discarded runs.
  assign pending_o      = pending;
  assign pending_cell_o = pending_cell;

  // ITEM AND TURN END
  assign end_valid_o    = marker_go || (pending && result_stop);
  assign end_item_o     = marker_go || result_run_end;
  assign end_channel_o  = marker_item.channel;
  assign end_next_o     = packet_next;

  // CELL QUEUE
  always_comb begin
    cell_push_rec.hdr            = '0;
    cell_push_rec.data           = cell_data_i;
    cell_push_rec.final_lane     = LaneW'(result_take - 1'b1);
    cell_push_rec.first          = pending_first;
    cell_push_rec.last           = result_packet_end;
    cell_push_rec.rec_last       = result_run_end;
    cell_push_rec.blank          = (result_hdr.text_bytes == '0);
    cell_push_rec.lead           = item_lead;
    cell_push_rec.hdr.kind       = KIND_DATA;
    cell_push_rec.hdr.line       = result_hdr.line;
    cell_push_rec.hdr.channel    = item.channel;
    cell_push_rec.hdr.seq        = result_hdr.seq;
    cell_push_rec.hdr.msg_count  = result_hdr.msg_count;
    cell_push_rec.hdr.text_bytes = result_hdr.text_bytes;
    cell_push_rec.hdr.time_stamp = result_hdr.time_stamp;
    cell_push_rec.hdr.ticket     = item.ticket;
    if (marker_go) begin
      cell_push_rec.data        = '0;
      cell_push_rec.final_lane  = '0;
      cell_push_rec.first       = 1'b1;
      cell_push_rec.last        = 1'b1;
      cell_push_rec.rec_last    = 1'b1;
      cell_push_rec.blank       = 1'b1;
      cell_push_rec.hdr         = '0;
      cell_push_rec.hdr.kind    = marker_item.marker;
      cell_push_rec.hdr.channel = marker_item.channel;
      cell_push_rec.hdr.seq     = marker_item.seq;
      cell_push_rec.hdr.seq_aux = marker_item.seq_aux;
      cell_push_rec.hdr.ticket  = marker_item.ticket;
    end
  end

  assign cell_push = marker_go || (pending && item.op == LIST_DETACH);

  // A cell that finds the queue empty is shown in the cycle it is read, which
  // takes a cycle off the first beat of a released run. It is queued as well
  // unless its only beat leaves at once.
  assign cell_direct = cell_push && !cell_valid;
  assign cell_enqueue = cell_push && !(cell_direct && out_take && (cell_push_rec.final_lane == '0));

  bfh_fifo #(
      .T(cell_rec_t),
      .Depth(CellQueueDepth)
  ) cell_queue (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(1'b0),
      .in_valid_i(cell_enqueue),
      .in_ready_o(cell_room),
      .in_data_i(cell_push_rec),
      .out_valid_o(cell_valid),
      .out_ready_i(cell_pop),
      .out_data_o(cell_head),
      .count_o(cell_count)
  );

  // BEAT OUTPUT
  // A cell of a held channel waits at the head of the queue, and the cells
  // behind it wait with it.
  assign out_cell = cell_valid ? cell_head : cell_push_rec;
  assign out_take = out_valid_o && out_ready_i;
  assign cell_pop = out_take && (lane == out_cell.final_lane);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane <= '0;
    end else if (out_take) begin
      lane <= cell_pop ? '0 : lane + 1'b1;
    end
  end

  always_comb begin
    out_beat_o          = '0;
    out_beat_o.hdr      = out_cell.hdr;
    out_beat_o.data     = out_cell.blank ? '0 : out_cell.data[lane];
    out_beat_o.first    = out_cell.first && (lane == '0);
    out_beat_o.last     = out_cell.last && (lane == out_cell.final_lane);
    out_beat_o.rec_last = out_cell.rec_last && (lane == out_cell.final_lane);
    out_beat_o.lead     = out_cell.lead;
  end

  assign out_valid_o = (cell_valid || cell_direct) && !hold_i[out_cell.hdr.channel[ChanBits-1:0]];

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({out_ready_i, read_grant_i}))
  else $error("bfh_reorder_lane: unknown handshake");
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_grant_i |-> read_valid_o)
  else $error("bfh_reorder_lane: read granted without a request");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   cell_valid && hold_i[out_cell.hdr.channel[ChanBits-1:0]] |-> lane == '0)
  else $error("bfh_reorder_lane: channel held in the middle of a cell");
  assert property (@(posedge clk_i) disable iff (!rst_ni) cell_direct |-> lane == '0)
  else $error("bfh_reorder_lane: cell shown at once in the middle of another");
  assert property (@(posedge clk_i) disable iff (!rst_ni) cell_push |-> cell_room)
  else $error("bfh_reorder_lane: cell queue overrun");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(marker_go && pending))
  else $error("bfh_reorder_lane: marker while a read is in flight");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_beat_o
  ))
  else $error("bfh_reorder_lane: output changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_valid_o |-> 32'(read_cell_o) < Cfg.Cells)
  else $error("bfh_reorder_lane: cell index past the buffer");
  assert property (@(posedge clk_i) disable iff (!rst_ni) pending |-> busy)
  else $error("bfh_reorder_lane: read result without a run");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   lookup_i |-> start && !start_known_i && lookup_cell_i == start_item.first)
  else $error("bfh_reorder_lane: flag lookup that does not match the start");
  assert property (@(posedge clk_i) disable iff (!rst_ni) start && !start_known_i |-> lookup_i)
  else $error("bfh_reorder_lane: start without its flag lookup");
  assert property (@(posedge clk_i) disable iff (!rst_ni) start |-> !busy)
  else $error("bfh_reorder_lane: run started during another");
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_steal_o |-> busy && walk_first)
  else $error("bfh_reorder_lane: slot taken for a read other than a run's first");
`endif

endmodule

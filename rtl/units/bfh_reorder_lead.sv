// Lead lane of the drain that reads the first packet of each newly released item.
module bfh_reorder_lead #(
    parameter bfh_pkg::bfh_cfg_t Cfg        = bfh_pkg::BfhCfgEnc,
    parameter type               item_t     = logic,
    parameter type               src_beat_t = bfh_pkg::src_beat_t,
    parameter type               hdr_t      = bfh_pkg::item_hdr_t
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 take_i,
    input  item_t                                take_item_i,
    input  logic                                 take_written_i,
    output logic                                 free_o,             // an item starts at once
    output logic                                 handoff_valid_o,    // the run goes on
    output logic      [      bfh_pkg::ChanW-1:0] handoff_channel_o,
    output logic      [      bfh_pkg::CellW-1:0] handoff_next_o,
    output logic      [      bfh_pkg::CellW-1:0] handoff_last_o,
    output logic      [    bfh_pkg::TicketW-1:0] handoff_ticket_o,
    output logic      [        Cfg.Channels-1:0] open_o,             // end not yet reported
    output logic      [        Cfg.Channels-1:0] unsent_o,           // last beat not yet taken
    input  logic                                 part_valid_i,
    input  logic      [      bfh_pkg::ChanW-1:0] part_channel_i,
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
    output logic                                 out_valid_o,
    input  logic                                 out_ready_i,
    output src_beat_t                            out_beat_o
);

  import bfh_pkg::*;

  localparam int unsigned Channels = Cfg.Channels;
  localparam int unsigned CountW = $clog2(Channels + 1);
  localparam int unsigned ChanBits = $clog2(Channels);

  // QUEUE
  logic                 direct;  // starts in the cycle of its release
  logic                 queue_push;
  logic                 queue_valid;
  logic                 queue_start;
  item_t                queue_item;
  logic  [  CountW-1:0] queue_count;

  // LANE
  logic                 start;
  item_t                start_item;
  logic                 idle;
  logic                 end_valid;
  logic                 end_item;
  logic  [   ChanW-1:0] end_channel;
  logic  [   CellW-1:0] end_next;
  logic  [ TicketW-1:0] item_ticket;
  logic  [   CellW-1:0] item_last;

  // CHANNEL FLAGS
  logic  [Channels-1:0] open;
  logic  [Channels-1:0] unsent;
  logic                 sent;  // a packet's last beat is taken
  logic  [   ChanW-1:0] sent_channel;

  // START
  // An item starts at once only when nothing waits ahead of it, so the lane
  // reads the items in release order. A queued item looks up its first
  // cell's written flag as it starts.
  assign free_o      = idle && (queue_count == '0);
  assign direct      = take_i && free_o;
  assign queue_push  = take_i && !direct;
  assign queue_start = idle && queue_valid;
  assign start       = direct || queue_start;
  assign start_item  = direct ? take_item_i : queue_item;

  bfh_reorder_queue #(
      .T    (item_t),
      .Depth(Channels)
  ) queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (queue_push),
      .push_data_i(take_item_i),
      .pop_valid_o(queue_valid),
      .pop_ready_i(queue_start),
      .pop_data_o (queue_item),
      .count_o    (queue_count)
  );

  // LANE
  bfh_reorder_lane #(
      .Cfg        (Cfg),
      .item_t     (item_t),
      .src_beat_t (src_beat_t),
      .hdr_t      (hdr_t),
      .PacketTurns(1'b1)
  ) packet_lane (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (start),
      .start_item_i   (start_item),
      .start_known_i  (direct),
      .start_written_i(take_written_i),
      .start_steal_i  (direct),
      .lookup_i       (queue_start),
      .lookup_cell_i  (queue_item.first),
      .idle_o         (idle),
      /* verilator lint_off PINCONNECTEMPTY */
      .empty_o        (),
      /* verilator lint_on PINCONNECTEMPTY */
      .end_valid_o    (end_valid),
      .end_item_o     (end_item),
      .end_channel_o  (end_channel),
      .end_next_o     (end_next),
      .read_valid_o   (read_valid_o),
      .read_steal_o   (read_steal_o),
      .read_grant_i   (read_grant_i),
      .read_cell_o    (read_cell_o),
      .read_first_o   (read_first_o),
      .flag_cell_o    (flag_cell_o),
      .flag_written_i (flag_written_i),
      .cell_data_i    (cell_data_i),
      .cell_link_i    (cell_link_i),
      .cell_hdr_i     (cell_hdr_i),
      .link_read_o    (link_read_o),
      .link_handle_o  (link_handle_o),
      .link_next_i    (link_next_i),
      .pending_o      (pending_o),
      .pending_cell_o (pending_cell_o),
      .hold_i         ('0),
      .out_valid_o    (out_valid_o),
      .out_ready_i    (out_ready_i),
      .out_beat_o     (out_beat_o)
  );

  // The ticket and last handle of the item being read go with the rest of
  // the run. The lane is idle when it starts, so nothing reads them before.
  always_ff @(posedge clk_i) begin
    if (start) begin
      item_ticket <= start_item.ticket;
      item_last   <= start_item.last;
    end
  end

  // HAND-OFF
  assign handoff_valid_o   = end_valid && !end_item;
  assign handoff_channel_o = end_channel;
  assign handoff_next_o    = end_next;
  assign handoff_last_o    = item_last;
  assign handoff_ticket_o  = item_ticket;

  // CHANNEL FLAGS
  // Each item here is one packet or marker, whose last beat ends it at the
  // lane and whose end deliver reports once it has left the output.
  assign sent              = out_valid_o && out_ready_i && out_beat_o.last;
  assign sent_channel      = out_beat_o.hdr.channel;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open   <= '0;
      unsent <= '0;
    end else begin
      for (int c = 0; c < Channels; c++) begin
        if (take_i && take_item_i.channel == ChanW'(c)) begin
          open[c]   <= 1'b1;
          unsent[c] <= 1'b1;
        end
        if (part_valid_i && part_channel_i == ChanW'(c)) begin
          open[c] <= 1'b0;
        end
        if (sent && sent_channel == ChanW'(c)) begin
          unsent[c] <= 1'b0;
        end
      end
    end
  end

  assign open_o   = open;
  assign unsent_o = unsent;

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({take_i, part_valid_i}))
  else $error("bfh_reorder_lead: unknown handshake");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   take_i |-> take_item_i.op inside {LIST_DETACH, LIST_MARKER})
  else $error("bfh_reorder_lead: item without output taken");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   take_i |-> !open[take_item_i.channel[ChanBits-1:0]] && !unsent[take_item_i.channel[ChanBits-1:0]])
  else $error("bfh_reorder_lead: second item of a channel taken");
  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_push |-> 32'(queue_count) < Channels)
  else $error("bfh_reorder_lead: queue holds more items than channels");
  assert property (@(posedge clk_i) disable iff (!rst_ni) part_valid_i |-> open[part_channel_i[ChanBits-1:0]])
  else $error("bfh_reorder_lead: end reported for a channel with no lead packet");
  assert property (@(posedge clk_i) disable iff (!rst_ni) part_valid_i |-> !unsent[part_channel_i[ChanBits-1:0]])
  else $error("bfh_reorder_lead: end reported before the packet's last beat left the lane");
  assert property (@(posedge clk_i) disable iff (!rst_ni) sent |-> unsent[sent_channel[ChanBits-1:0]])
  else $error("bfh_reorder_lead: last beat of a channel with no lead packet");
`endif

endmodule

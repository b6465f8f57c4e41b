// Lead lanes of the drain that read the first packet of each newly released item.
module bfh_reorder_lead #(
    parameter bfh_pkg::bfh_cfg_t Cfg        = bfh_pkg::BfhCfgEnc,
    parameter type               item_t     = logic,
    parameter type               src_beat_t = bfh_pkg::src_beat_t,
    parameter type               hdr_t      = bfh_pkg::item_hdr_t,
    parameter int unsigned       LeadLanes  = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input logic take_i,
    input item_t take_item_i,
    input logic take_written_i,
    output logic free_o,  // an item starts at once
    output logic handoff_valid_o,  // the run goes on
    output logic [bfh_pkg::ChanW-1:0] handoff_channel_o,
    output logic [bfh_pkg::CellW-1:0] handoff_next_o,
    output logic [bfh_pkg::CellW-1:0] handoff_last_o,
    output logic [bfh_pkg::TicketW-1:0] handoff_ticket_o,
    output logic [Cfg.Channels-1:0] open_o,  // end not yet reported
    output logic [Cfg.Channels-1:0] unsent_o,  // last beat not yet taken
    input logic part_valid_i,
    input logic [bfh_pkg::ChanW-1:0] part_channel_i,
    output logic [LeadLanes-1:0] read_valid_o,
    output logic [LeadLanes-1:0] read_steal_o,
    input logic [LeadLanes-1:0] read_grant_i,
    output logic [LeadLanes-1:0][bfh_pkg::CellW-1:0] read_cell_o,
    output logic [LeadLanes-1:0] read_first_o,
    output logic [LeadLanes-1:0][bfh_pkg::CellW-1:0] flag_cell_o,
    input logic [LeadLanes-1:0] flag_written_i,
    input logic [bfh_pkg::CellBytes*8-1:0] cell_data_i,
    input logic [bfh_pkg::CellW-1:0] cell_link_i,
    input hdr_t cell_hdr_i,
    output logic [LeadLanes-1:0] link_read_o,
    output logic [LeadLanes-1:0][bfh_pkg::CellW-1:0] link_handle_o,
    input logic [bfh_pkg::CellW-1:0] link_next_i,
    output logic [LeadLanes-1:0] pending_o,
    output logic [LeadLanes-1:0][bfh_pkg::CellW-1:0] pending_cell_o,
    output logic [LeadLanes-1:0] out_valid_o,
    input logic [LeadLanes-1:0] out_ready_i,
    output src_beat_t [LeadLanes-1:0] out_beat_o
);

  import bfh_pkg::*;

  localparam int unsigned Channels = Cfg.Channels;
  localparam int unsigned CountW = $clog2(Channels + 1);
  localparam int unsigned ChanBits = $clog2(Channels);

  // QUEUE
  logic                               direct;  // starts in the cycle of its release
  logic                               queue_push;
  logic                               queue_valid;
  logic                               queue_start;
  item_t                              queue_item;
  logic  [   CountW-1:0]              queue_count;

  // LANES
  logic  [LeadLanes-1:0]              empty;  // idle, no cell queued
  logic  [LeadLanes-1:0]              pick;  // lowest empty lane
  logic                               any_empty;
  logic  [LeadLanes-1:0]              start;
  item_t                              start_item;
  logic  [LeadLanes-1:0]              end_valid;
  logic  [LeadLanes-1:0]              end_item;
  logic  [LeadLanes-1:0][  ChanW-1:0] end_channel;
  logic  [LeadLanes-1:0][  CellW-1:0] end_next;
  logic  [LeadLanes-1:0][TicketW-1:0] item_ticket;
  logic  [LeadLanes-1:0][  CellW-1:0] item_last;

  // CHANNEL FLAGS
  logic  [ Channels-1:0]              open;
  logic  [ Channels-1:0]              unsent;
  logic  [LeadLanes-1:0]              sent;  // a packet's last beat is taken

  // START
  // An item takes the lowest lane that is idle and holds no cell, so its
  // beats never queue behind another item's. An item starts at once only
  // when nothing waits ahead of it, so the queue keeps release order. A
  // queued item looks up its first cell's written flag as it starts.
  always_comb begin
    pick = '0;
    for (int l = LeadLanes - 1; l >= 0; l--) begin
      if (empty[l]) begin
        pick    = '0;
        pick[l] = 1'b1;
      end
    end
  end

  assign any_empty   = (empty != '0);
  assign free_o      = any_empty && (queue_count == '0);
  assign direct      = take_i && free_o;
  assign queue_push  = take_i && !direct;
  assign queue_start = any_empty && queue_valid;
  assign start       = (direct || queue_start) ? pick : '0;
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

  // LANES
  for (genvar l = 0; l < LeadLanes; l++) begin : gen_lane
    bfh_reorder_lane #(
        .Cfg        (Cfg),
        .item_t     (item_t),
        .src_beat_t (src_beat_t),
        .hdr_t      (hdr_t),
        .PacketTurns(1'b1)
    ) packet_lane (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .start_i        (start[l]),
        .start_item_i   (start_item),
        .start_known_i  (direct),
        .start_written_i(take_written_i),
        .start_steal_i  (direct),
        .lookup_i       (queue_start && pick[l]),
        .lookup_cell_i  (queue_item.first),
        /* verilator lint_off PINCONNECTEMPTY */
        .idle_o         (),
        /* verilator lint_on PINCONNECTEMPTY */
        .empty_o        (empty[l]),
        .end_valid_o    (end_valid[l]),
        .end_item_o     (end_item[l]),
        .end_channel_o  (end_channel[l]),
        .end_next_o     (end_next[l]),
        .read_valid_o   (read_valid_o[l]),
        .read_steal_o   (read_steal_o[l]),
        .read_grant_i   (read_grant_i[l]),
        .read_cell_o    (read_cell_o[l]),
        .read_first_o   (read_first_o[l]),
        .flag_cell_o    (flag_cell_o[l]),
        .flag_written_i (flag_written_i[l]),
        .cell_data_i    (cell_data_i),
        .cell_link_i    (cell_link_i),
        .cell_hdr_i     (cell_hdr_i),
        .link_read_o    (link_read_o[l]),
        .link_handle_o  (link_handle_o[l]),
        .link_next_i    (link_next_i),
        .pending_o      (pending_o[l]),
        .pending_cell_o (pending_cell_o[l]),
        .hold_i         ('0),
        .out_valid_o    (out_valid_o[l]),
        .out_ready_i    (out_ready_i[l]),
        .out_beat_o     (out_beat_o[l])
    );

    // The ticket and last handle of the item being read go with the rest of
    // the run. The lane is idle when it starts, so nothing reads them before.
    always_ff @(posedge clk_i) begin
      if (start[l]) begin
        item_ticket[l] <= start_item.ticket;
        item_last[l]   <= start_item.last;
      end
    end

    assign sent[l] = out_valid_o[l] && out_ready_i[l] && out_beat_o[l].last;
  end

  // HAND-OFF
  // Only one lane has a read result in a cycle, so at most one run goes on.
  always_comb begin
    handoff_valid_o   = 1'b0;
    handoff_channel_o = '0;
    handoff_next_o    = '0;
    handoff_last_o    = '0;
    handoff_ticket_o  = '0;
    for (int l = 0; l < LeadLanes; l++) begin
      if (end_valid[l] && !end_item[l]) begin
        handoff_valid_o   = 1'b1;
        handoff_channel_o = end_channel[l];
        handoff_next_o    = end_next[l];
        handoff_last_o    = item_last[l];
        handoff_ticket_o  = item_ticket[l];
      end
    end
  end

  // CHANNEL FLAGS
  // Each item here is one packet or marker, whose last beat ends it at the
  // lane and whose end deliver reports once it has left the output. Lanes
  // hand beats of different channels to deliver in the same cycle.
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
        for (int l = 0; l < LeadLanes; l++) begin
          if (sent[l] && out_beat_o[l].hdr.channel == ChanW'(c)) begin
            unsent[c] <= 1'b0;
          end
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
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(end_valid & ~end_item))
  else $error("bfh_reorder_lead: two runs handed on in one cycle");
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(start))
  else $error("bfh_reorder_lead: two lanes started in one cycle");
  assert property (@(posedge clk_i) disable iff (!rst_ni) (start & ~empty) == '0)
  else $error("bfh_reorder_lead: item started in a lane that holds cells");
  for (genvar l = 0; l < LeadLanes; l++) begin : gen_sent_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     sent[l] |-> unsent[out_beat_o[l].hdr.channel[ChanBits-1:0]])
    else $error("bfh_reorder_lead: last beat of a channel with no lead packet");
  end
`endif

endmodule

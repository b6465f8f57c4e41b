// Reorder buffer that holds out-of-order packets in cells until release.
module bfh_reorder #(
    parameter bfh_pkg::bfh_cfg_t Cfg             = bfh_pkg::BfhCfgEnc,
    parameter type               store_t         = bfh_pkg::store_beat_t,
    parameter type               list_op_t       = bfh_pkg::list_op_t,
    parameter type               src_beat_t      = bfh_pkg::src_beat_t,
    parameter type               hdr_t           = bfh_pkg::item_hdr_t,
    parameter int unsigned       DrainLanes      = 6,
    parameter int unsigned       Markers         = 256,
    parameter int unsigned       MarkerReserve   = 104,
    parameter int unsigned       ExhaustInterval = 1024
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic      [bfh_pkg::CellCntW-1:0] low_water_i,
    output logic                              alloc_valid_o,
    output logic      [   bfh_pkg::CellW-1:0] alloc_handle_o,
    input  logic                              alloc_pop_i,
    output logic      [                  1:0] cells_freed_o,
    input  logic                              store_a_valid_i,
    output logic                              store_a_ready_o,
    input  store_t                            store_a_i,
    input  logic                              store_b_valid_i,
    output logic                              store_b_ready_o,
    input  store_t                            store_b_i,
    input  logic                              list_valid_i,
    input  list_op_t                          list_op_i,
    output logic      [       DrainLanes-1:0] lane_valid_o,          // short, long and lead lanes
    input  logic      [       DrainLanes-1:0] lane_ready_i,
    output src_beat_t [       DrainLanes-1:0] lane_beat_o,
    input  logic                              drain_done_valid_i,
    input  logic      [   bfh_pkg::ChanW-1:0] drain_done_channel_i,
    input  logic                              drain_part_valid_i,
    input  logic      [   bfh_pkg::ChanW-1:0] drain_part_channel_i,
    output logic                              exhaust_valid_o,
    input  logic                              exhaust_ready_i,
    output logic                              drain_room_o
);

  import bfh_pkg::*;

  localparam int unsigned Cells = Cfg.Cells;
  localparam int unsigned Writers = 2;
  localparam int unsigned ClientHandle = 2;  // allocator client of the handle
  localparam int unsigned CellDataW = CellBytes * 8;
  localparam int unsigned WaitW = $clog2(ExhaustInterval + 1);

  // Descriptor kept per packet handle
  typedef struct packed {
    line_e              line;
    logic [SeqW-1:0]    seq;
    logic [MsgCntW-1:0] msg_count;
    logic [LenW-1:0]    text_bytes;
    logic [TimeW-1:0]   time_stamp;
  } desc_t;

  typedef enum logic [1:0] {
    SLOT_WRITER_A = 2'd0,
    SLOT_WRITER_B = 2'd1,
    SLOT_DRAIN    = 2'd2,
    SLOT_SPARE    = 2'd3
  } slot_e;

  // ALLOCATOR
  logic [ClientHandle:0] client_valid;
  logic [ClientHandle:0][CellW-1:0] client_cell;
  logic [ClientHandle:0] client_take;
  logic [Writers-1:0] client_want;
  logic [1:0] clear_valid;
  logic [1:0][CellW-1:0] clear_cell;
  logic [CellCntW-1:0] free_count;
  logic free_valid;
  logic [CellW-1:0] free_cell;
  logic freed;  // a cell freed in the cycle before, now in reach of the handle
  logic [CellCntW-1:0] writer_promise;

  // WRITERS
  logic [Writers-1:0] store_valid;
  logic [Writers-1:0] store_ready;
  store_t store_beat[Writers];
  logic [Writers-1:0] land_valid;
  logic [Writers-1:0] land_grant;
  logic [Writers-1:0][CellW-1:0] land_cell;
  logic [Writers-1:0] land_data_en;
  logic [Writers-1:0][CellDataW-1:0] land_data;
  logic [Writers-1:0] land_link_en;
  logic [Writers-1:0][CellW-1:0] land_link;
  logic [Writers-1:0] land_desc_en;
  hdr_t land_hdr[Writers];

  // LIST PIPELINE
  logic release_valid;
  logic [CellCntW-1:0] release_cells;
  list_op_e release_op;
  logic [ChanW-1:0] release_channel;
  logic [TicketW-1:0] release_ticket;
  logic [CellW-1:0] release_first;
  logic [CellW-1:0] release_last;
  rec_kind_e release_marker;
  logic [SeqW-1:0] release_seq;
  logic [SeqW-1:0] release_seq_aux;
  logic link_read;
  logic [CellW-1:0] link_handle;
  logic [DrainLanes-1:0][CellW-1:0] link_lane_handle;
  logic [DrainLanes-1:0] link_pick;
  logic [CellW-1:0] link_next;

  // DRAIN
  logic read_valid;
  logic read_steal;
  logic read_grant;
  logic [CellW-1:0] read_cell;
  logic read_first;
  logic release_written;
  logic [CellW-1:0] head_cell;
  logic head_written;
  logic [DrainLanes-1:0][CellW-1:0] flag_cell;
  logic [DrainLanes-1:0] flag_written;

  // CELL STORAGE
  slot_e slot;
  logic [Writers-1:0] owed;  // slot lost to a drain start
  logic [Cells-1:0] written;
  logic land_any;
  logic land_sel;  // writer B lands
  logic [CellW-1:0] land_addr;
  desc_t land_desc;
  logic [CellDataW-1:0] data_rdata;
  logic [CellW-1:0] link_rdata;
  desc_t desc_rdata;
  hdr_t cell_hdr;

  // EXHAUSTION
  logic store_op;
  logic [CellCntW-1:0] unreserved;  // cells not yet promised to a store
  logic exhaust_valid;
  logic [WaitW-1:0] exhaust_wait;

  // ALLOCATOR
  bfh_reorder_alloc #(
      .Cfg(Cfg),
      .Clients(ClientHandle + 1)
  ) alloc (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .free_valid_i(free_valid),
      .free_cell_i(free_cell),
      .cell_valid_o(client_valid),
      .cell_o(client_cell),
      .cell_take_i(client_take),
      .cell_want_i(client_want),
      .promise_i(writer_promise),
      .clear_valid_o(clear_valid),
      .clear_cell_o(clear_cell),
      .free_count_o(free_count)
  );

  assign alloc_valid_o = client_valid[ClientHandle];
  assign alloc_handle_o = client_cell[ClientHandle];
  assign client_take[ClientHandle] = alloc_pop_i;
  assign writer_promise = store_op ? list_op_i.cells - 1'b1 : '0;

  // A freed cell is reported a cycle late, when the free list can first
  // hand it out. The count then never holds a cell that the handle register
  // cannot reach.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      freed <= 1'b0;
    end else begin
      freed <= free_valid;
    end
  end

  assign cells_freed_o = {1'b0, freed};

  // LINE WRITERS
  assign store_valid = {store_b_valid_i, store_a_valid_i};
  assign store_beat[0] = store_a_i;
  assign store_beat[1] = store_b_i;
  assign store_a_ready_o = store_ready[0];
  assign store_b_ready_o = store_ready[1];

  for (genvar w = 0; w < Writers; w++) begin : gen_writer
    bfh_reorder_writer #(
        .Cfg(Cfg),
        .store_t(store_t),
        .hdr_t(hdr_t)
    ) writer (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .store_valid_i(store_valid[w]),
        .store_ready_o(store_ready[w]),
        .store_i(store_beat[w]),
        .cell_valid_i(client_valid[w]),
        .cell_i(client_cell[w]),
        .cell_take_o(client_take[w]),
        .cell_want_o(client_want[w]),
        .land_valid_o(land_valid[w]),
        .land_grant_i(land_grant[w]),
        .land_cell_o(land_cell[w]),
        .land_data_en_o(land_data_en[w]),
        .land_data_o(land_data[w]),
        .land_link_en_o(land_link_en[w]),
        .land_link_o(land_link[w]),
        .land_desc_en_o(land_desc_en[w]),
        .land_hdr_o(land_hdr[w])
    );
  end

  // LIST PIPELINE
  bfh_reorder_list #(
      .Cfg(Cfg),
      .list_op_t(list_op_t),
      .DrainLanes(DrainLanes)
  ) list (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .op_valid_i(list_valid_i),
      .op_i(list_op_i),
      .release_valid_o(release_valid),
      .release_cells_o(release_cells),
      .release_op_o(release_op),
      .release_channel_o(release_channel),
      .release_ticket_o(release_ticket),
      .release_first_o(release_first),
      .release_written_o(release_written),
      .release_last_o(release_last),
      .release_marker_o(release_marker),
      .release_seq_o(release_seq),
      .release_seq_aux_o(release_seq_aux),
      .link_read_i(link_read),
      .link_handle_i(link_handle),
      .link_lane_handle_i(link_lane_handle),
      .link_pick_i(link_pick),
      .link_next_o(link_next),
      .land_valid_i(land_any),
      .land_cell_i(land_addr),
      .head_cell_o(head_cell),
      .head_written_i(head_written)
  );

  // DRAIN
  bfh_reorder_drain #(
      .Cfg(Cfg),
      .src_beat_t(src_beat_t),
      .hdr_t(hdr_t),
      .DrainLanes(DrainLanes),
      .Markers(Markers),
      .MarkerReserve(MarkerReserve)
  ) drain (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .release_valid_i(release_valid),
      .release_op_i(release_op),
      .release_channel_i(release_channel),
      .release_ticket_i(release_ticket),
      .release_first_i(release_first),
      .release_written_i(release_written),
      .release_last_i(release_last),
      .release_cells_i(release_cells),
      .release_marker_i(release_marker),
      .release_seq_i(release_seq),
      .release_seq_aux_i(release_seq_aux),
      .done_valid_i(drain_done_valid_i),
      .done_channel_i(drain_done_channel_i),
      .part_valid_i(drain_part_valid_i),
      .part_channel_i(drain_part_channel_i),
      .read_valid_o(read_valid),
      .read_steal_o(read_steal),
      .read_grant_i(read_grant),
      .read_cell_o(read_cell),
      .read_first_o(read_first),
      .flag_cell_o(flag_cell),
      .flag_written_i(flag_written),
      .cell_data_i(data_rdata),
      .cell_link_i(link_rdata),
      .cell_hdr_i(cell_hdr),
      .link_read_o(link_read),
      .link_handle_o(link_handle),
      .link_lane_handle_o(link_lane_handle),
      .link_pick_o(link_pick),
      .link_next_i(link_next),
      .free_valid_o(free_valid),
      .free_cell_o(free_cell),
      .lane_valid_o(lane_valid_o),
      .lane_ready_i(lane_ready_i),
      .lane_beat_o(lane_beat_o),
      .room_o(drain_room_o)
  );

  // SLOTS
  // Writer A, writer B and the drain each own one slot in four, and the
  // fourth slot is the drain's as well. A slot its owner leaves unused goes
  // to whoever wants it. The first read of a run that starts straight from
  // the list pipeline takes any slot, and a writer that lost its slot that
  // way is served first in the next drain slot.
  always_comb begin
    land_grant = '0;
    read_grant = 1'b0;
    if (read_valid && read_steal) begin
      read_grant = 1'b1;
    end else begin
      unique case (slot)
        SLOT_WRITER_A: begin
          land_grant[0] = land_valid[0];
          read_grant    = !land_valid[0] && read_valid;
        end
        SLOT_WRITER_B: begin
          land_grant[1] = land_valid[1];
          read_grant    = !land_valid[1] && read_valid;
        end
        default: begin
          if (owed[0] && land_valid[0]) begin
            land_grant[0] = 1'b1;
          end else if (owed[1] && land_valid[1]) begin
            land_grant[1] = 1'b1;
          end else if (read_valid) begin
            read_grant = 1'b1;
          end else if (land_valid[0]) begin
            land_grant[0] = 1'b1;
          end else begin
            land_grant[1] = land_valid[1];
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot <= SLOT_WRITER_A;
      owed <= '0;
    end else begin
      slot <= slot_e'(slot + 2'd1);
      for (int w = 0; w < Writers; w++) begin
        if (land_grant[w] || !land_valid[w]) begin
          owed[w] <= 1'b0;
        end else if (read_grant && read_steal && 32'(slot) == w) begin
          owed[w] <= 1'b1;
        end
      end
    end
  end

  // CELL RAMS
  assign land_any  = land_grant != '0;
  assign land_sel  = land_grant[1];
  assign land_addr = land_cell[land_sel];

  always_comb begin
    land_desc.line       = land_hdr[land_sel].line;
    land_desc.seq        = land_hdr[land_sel].seq;
    land_desc.msg_count  = land_hdr[land_sel].msg_count;
    land_desc.text_bytes = land_hdr[land_sel].text_bytes;
    land_desc.time_stamp = land_hdr[land_sel].time_stamp;
  end

  bfh_ram_sp #(
      .Words(Cells),
      .Width(CellDataW)
  ) data_ram (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(read_grant || (land_any && land_data_en[land_sel])),
      .we_i(!read_grant),
      .addr_i(read_grant ? read_cell : land_addr),
      .wdata_i(land_data[land_sel]),
      .rdata_o(data_rdata)
  );

  bfh_ram_sp #(
      .Words(Cells),
      .Width(CellW)
  ) link_ram (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(read_grant || (land_any && land_link_en[land_sel])),
      .we_i(!read_grant),
      .addr_i(read_grant ? read_cell : land_addr),
      .wdata_i(land_link[land_sel]),
      .rdata_o(link_rdata)
  );

  bfh_ram_sp #(
      .Words(Cells),
      .Width($bits(desc_t))
  ) desc_ram (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i((read_grant && read_first) || (land_any && land_desc_en[land_sel])),
      .we_i(!read_grant),
      .addr_i(read_grant ? read_cell : land_addr),
      .wdata_i(land_desc),
      .rdata_o(desc_rdata)
  );

  always_comb begin
    cell_hdr            = '0;
    cell_hdr.kind       = KIND_DATA;
    cell_hdr.line       = desc_rdata.line;
    cell_hdr.seq        = desc_rdata.seq;
    cell_hdr.msg_count  = desc_rdata.msg_count;
    cell_hdr.text_bytes = desc_rdata.text_bytes;
    cell_hdr.time_stamp = desc_rdata.time_stamp;
  end

  // WRITTEN FLAGS
  // Cleared when a cell leaves the allocator and set when its write lands,
  // together with its link and, for a packet's first cell, its descriptor.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written <= '0;
    end else begin
      for (int k = 0; k < 2; k++) begin
        if (clear_valid[k]) begin
          written[clear_cell[k]] <= 1'b0;
        end
      end
      if (land_any) begin
        written[land_addr] <= 1'b1;
      end
    end
  end

  // Written flags for the drain as they stand after this cycle, and for the
  // last new chain head as it stands now
  for (genvar l = 0; l < DrainLanes; l++) begin : gen_flag
    assign flag_written[l] = (written[flag_cell[l]] &&
        !(clear_valid[0] && clear_cell[0] == flag_cell[l]) &&
        !(clear_valid[1] && clear_cell[1] == flag_cell[l])) ||
        (land_any && land_addr == flag_cell[l]);
  end
  assign head_written = written[head_cell];

  // EXHAUSTION
  // The low-water check counts the cells not yet promised. Every store's list
  // op carries the cells that the sequencer reserved for it, so the count is
  // the free cells less those of decided stores not yet written. It is the
  // sequencer's count plus the cells of the store decided a cycle before.
  assign store_op = list_valid_i && (list_op_i.op inside {LIST_APPEND, LIST_INSERT});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unreserved <= CellCntW'(Cells);
    end else begin
      unreserved <= unreserved - (store_op ? list_op_i.cells : '0) + CellCntW'(freed);
    end
  end

  // A request is repeated at most once per interval while the count stays
  // under the low-water mark, so the sequencer has time to release data.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      exhaust_valid <= 1'b0;
      exhaust_wait  <= '0;
    end else begin
      if (exhaust_valid && exhaust_ready_i) begin
        exhaust_valid <= 1'b0;
        exhaust_wait  <= WaitW'(ExhaustInterval);
      end else begin
        if (!exhaust_valid && exhaust_wait == '0 && unreserved < low_water_i) begin
          exhaust_valid <= 1'b1;
        end
        if (exhaust_wait != '0) begin
          exhaust_wait <= exhaust_wait - 1'b1;
        end
      end
    end
  end

  assign exhaust_valid_o = exhaust_valid;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [       Cells-1:0]              shadow_used;
  logic [Cfg.Channels-1:0]              shadow_seen;
  logic [Cfg.Channels-1:0][TicketW-1:0] shadow_ticket;
  logic [  DrainLanes-1:0]              shadow_in_packet;
  logic [  DrainLanes-1:0]              shadow_start;  // a lane's beat starts a record
  logic [  DrainLanes-1:0]              shadow_take;
  logic [  DrainLanes-1:0][TicketW-1:0] shadow_step;

  // Cells held by a client, kept for the checks only
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_used <= '0;
    end else begin
      for (int c = 0; c <= ClientHandle; c++) begin
        if (client_take[c]) begin
          shadow_used[client_cell[c]] <= 1'b1;
        end
      end
      if (free_valid) begin
        shadow_used[free_cell] <= 1'b0;
      end
    end
  end

  // Last ticket per channel seen at either lane's output. A record starts at
  // the first beat of its first packet, and the long and lead lanes interleave
  // channels between packets, so a record start is a first beat whose
  // ticket moved on.
  assign shadow_take = lane_valid_o & lane_ready_i;
  for (genvar l = 0; l < DrainLanes; l++) begin : gen_shadow
    assign shadow_step[l] = lane_beat_o[l].hdr.ticket - shadow_ticket[lane_beat_o[l].hdr.channel];
    assign shadow_start[l] = shadow_take[l] && !shadow_in_packet[l] &&
        (!shadow_seen[lane_beat_o[l].hdr.channel] || shadow_step[l] != '0);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_seen      <= '0;
      shadow_ticket    <= '0;
      shadow_in_packet <= '0;
    end else begin
      for (int l = 0; l < DrainLanes; l++) begin
        if (shadow_take[l]) begin
          shadow_in_packet[l] <= !lane_beat_o[l].last;
        end
        if (shadow_start[l]) begin
          shadow_seen[lane_beat_o[l].hdr.channel]   <= 1'b1;
          shadow_ticket[lane_beat_o[l].hdr.channel] <= lane_beat_o[l].hdr.ticket;
        end
      end
    end
  end

  for (genvar c = 0; c <= ClientHandle; c++) begin : gen_take
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     client_take[c] |-> !shadow_used[client_cell[c]])
    else $error("bfh_reorder: cell handed out twice");
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_valid |-> written[free_cell])
  else $error("bfh_reorder: cell freed before its write landed");
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_valid |-> shadow_used[free_cell])
  else $error("bfh_reorder: free cell freed again");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   list_valid_i && list_op_i.op inside {LIST_APPEND, LIST_INSERT} |->
                   shadow_used[list_op_i.handle] ||
                   (alloc_pop_i && alloc_handle_o == list_op_i.handle))
  else $error("bfh_reorder: list op on a free cell");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   list_valid_i && list_op_i.op == LIST_INSERT && !list_op_i.at_head |->
                   shadow_used[list_op_i.after])
  else $error("bfh_reorder: insert after a free cell");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   list_valid_i && list_op_i.op == LIST_DETACH |-> shadow_used[list_op_i.last])
  else $error("bfh_reorder: detach up to a free cell");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   read_grant |-> written[read_cell] && shadow_used[read_cell])
  else $error("bfh_reorder: drain read of an unwritten cell");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   land_any |-> shadow_used[land_addr] && !written[land_addr])
  else $error("bfh_reorder: write into a cell not held or already written");
  for (genvar c = 0; c < Cfg.Channels; c++) begin : gen_head
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     list.chain_busy[c] |-> list.head_written[c] == written[list.chain_head[c]])
    else $error("bfh_reorder: head written flag of channel %0d disagrees with its cell", c);
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones({read_grant, land_grant}) <= 1)
  else $error("bfh_reorder: two clients in one slot");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   store_op |-> list_op_i.cells != '0 && list_op_i.cells <= unreserved)
  else $error("bfh_reorder: store op without its cells or beyond the unreserved cells");
  // The prefetch registers hold up to three allocated cells that no store has
  // reserved, and a store's handle leaves them a cycle before its op arrives.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   32'(unreserved) <= 32'(free_count) + ClientHandle + 2)
  else $error("bfh_reorder: more cells unreserved than free");
  // The sequencer's count is this count less the store op arriving now. The
  // handle register is filled in the first cycle after reset.
  logic shadow_started;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_started <= 1'b0;
    end else begin
      shadow_started <= 1'b1;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   shadow_started && unreserved > (store_op ? list_op_i.cells : '0) |->
                   alloc_valid_o)
  else $error("bfh_reorder: cells unreserved and no packet handle offered");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   exhaust_valid_o && !exhaust_ready_i |=> exhaust_valid_o)
  else $error("bfh_reorder: exhaustion request dropped before it was taken");

  // The request cannot be withdrawn, so it must be taken while the count that
  // raised it still holds. The bound is that of every low-priority source of
  // the sequencer (age 16 plus 6 E + 30), in cycles with the room flag set.
  localparam int unsigned ExhaustWaitBound = 16 + 6 * Cfg.GapEntries + 30;
  int unsigned shadow_exhaust_wait;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_exhaust_wait <= 0;
    end else if (!exhaust_valid_o || exhaust_ready_i) begin
      shadow_exhaust_wait <= 0;
    end else if (drain_room_o) begin
      shadow_exhaust_wait <= shadow_exhaust_wait + 1;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   exhaust_valid_o |-> shadow_exhaust_wait <= ExhaustWaitBound)
  else $error("bfh_reorder: exhaustion request waited past %0d cycles with room", ExhaustWaitBound);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {
        list_valid_i,
        alloc_pop_i,
        exhaust_ready_i,
        lane_ready_i,
        drain_done_valid_i,
        drain_part_valid_i
      }
  ))
  else $error("bfh_reorder: unknown handshake");
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_pop_i |-> alloc_valid_o)
  else $error("bfh_reorder: handle popped while none is offered");
  for (genvar l = 0; l < DrainLanes; l++) begin : gen_order
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     shadow_start[l] && shadow_seen[lane_beat_o[l].hdr.channel] |->
                     !shadow_step[l][TicketW-1])
    else $error("bfh_reorder: drain records of a channel out of ticket order");
    for (genvar k = l + 1; k < DrainLanes; k++) begin : gen_pair
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       !(shadow_start[l] && shadow_start[k] &&
                         lane_beat_o[l].hdr.channel == lane_beat_o[k].hdr.channel))
      else $error("bfh_reorder: one channel's records start in two lanes at once");
    end
  end
`endif

endmodule

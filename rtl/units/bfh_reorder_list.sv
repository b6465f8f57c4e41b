// Ordered list pipeline that keeps the per-channel packet chains.
module bfh_reorder_list #(
    parameter bfh_pkg::bfh_cfg_t Cfg        = bfh_pkg::BfhCfgEnc,
    parameter type               list_op_t  = bfh_pkg::list_op_t,
    parameter int unsigned       DrainLanes = 3
) (
    input logic clk_i,
    input logic rst_ni,
    input logic op_valid_i,
    input list_op_t op_i,
    output logic release_valid_o,
    output logic [bfh_pkg::CellCntW-1:0] release_cells_o,
    output bfh_pkg::list_op_e release_op_o,
    output logic [bfh_pkg::ChanW-1:0] release_channel_o,
    output logic [bfh_pkg::TicketW-1:0] release_ticket_o,
    output logic [bfh_pkg::CellW-1:0] release_first_o,
    output logic release_written_o,
    output logic [bfh_pkg::CellW-1:0] release_last_o,
    output bfh_pkg::rec_kind_e release_marker_o,
    output logic [bfh_pkg::SeqW-1:0] release_seq_o,
    output logic [bfh_pkg::SeqW-1:0] release_seq_aux_o,
    input logic link_read_i,
    input logic [bfh_pkg::CellW-1:0] link_handle_i,
    input logic [DrainLanes-1:0][bfh_pkg::CellW-1:0] link_lane_handle_i,  // each lane's packet
    input logic [DrainLanes-1:0] link_pick_i,  // lane whose read goes
    output logic [bfh_pkg::CellW-1:0] link_next_o,
    input logic land_valid_i,
    input logic [bfh_pkg::CellW-1:0] land_cell_i,
    output logic [bfh_pkg::CellW-1:0] head_cell_o,
    input logic head_written_i
);

  import bfh_pkg::*;

  localparam int unsigned Cells = Cfg.Cells;
  localparam int unsigned Channels = Cfg.Channels;

  // Fields of an op that stage 2 uses
  typedef struct packed {
    list_op_e         op;
    logic [ChanW-1:0] channel;
    logic [CellW-1:0] handle;
    logic [CellW-1:0] after;
    logic             at_head;
    logic [CellW-1:0] last;
  } stage_op_t;

  // CHANNEL CHAINS
  logic      [  Channels-1:0]            chain_busy;
  logic      [  Channels-1:0][CellW-1:0] chain_head;
  logic      [  Channels-1:0][CellW-1:0] chain_tail;

  // PACKET LINKS
  // The links sit in two banks so that an insert can write both of its
  // links in one cycle. The bank select per packet says which bank holds the
  // newer link. Each bank has a second copy that only the drain reads.
  logic      [     Cells-1:0]            bank_select;
  logic                                  write0;  // predecessor link, bank 0
  logic      [     CellW-1:0]            write0_addr;
  logic      [     CellW-1:0]            write0_data;
  logic                                  write1;  // new packet's link, bank 1
  logic      [     CellW-1:0]            write1_addr;
  logic      [     CellW-1:0]            write1_data;
  logic      [     CellW-1:0]            read_addr;
  logic      [     CellW-1:0]            bank0_rdata;
  logic      [     CellW-1:0]            bank1_rdata;
  logic      [     CellW-1:0]            drain0_rdata;
  logic      [     CellW-1:0]            drain1_rdata;
  logic                                  drain_select;
  logic      [DrainLanes-1:0]            lane_select;

  // STAGE 2
  logic                                  stage_valid;
  stage_op_t                             stage_op;
  logic      [     CellW-1:0]            stage_addr;
  logic                                  stage_select;  // bank of the read link
  logic                                  last0;  // last cycle's writes, for forwarding
  logic      [     CellW-1:0]            last0_addr;
  logic      [     CellW-1:0]            last0_data;
  logic                                  last1;
  logic      [     CellW-1:0]            last1_addr;
  logic      [     CellW-1:0]            last1_data;
  logic      [     CellW-1:0]            next_link;
  logic                                  busy;
  logic      [     CellW-1:0]            head;
  logic      [     CellW-1:0]            tail;
  logic                                  set_busy;
  logic                                  clear_busy;
  logic                                  set_head;
  logic      [     CellW-1:0]            new_head;
  logic                                  set_tail;
  logic      [     CellW-1:0]            new_tail;

  // STAGE 1
  assign read_addr = (op_i.op == LIST_INSERT) ? op_i.after : op_i.last;

  // RELEASE
  // Runs, flushes and markers leave for the drain from stage 1, so the first
  // read of a run can go out a cycle after its decision. The chain as stage 2
  // leaves it is forwarded when both stages work on one channel.
  logic             fwd_same;
  logic             fwd_busy;
  logic [CellW-1:0] fwd_head;
  logic [CellW-1:0] fwd_tail;

  assign fwd_same = stage_valid && (stage_op.channel == op_i.channel);

  always_comb begin
    fwd_busy = chain_busy[op_i.channel];
    fwd_head = chain_head[op_i.channel];
    fwd_tail = chain_tail[op_i.channel];
    if (fwd_same) begin
      if (set_busy) fwd_busy = 1'b1;
      if (clear_busy) fwd_busy = 1'b0;
      if (set_head) fwd_head = new_head;
      if (set_tail) fwd_tail = new_tail;
    end
  end

  always_comb begin
    release_valid_o = 1'b0;
    release_first_o = fwd_head;
    release_last_o  = op_i.last;
    if (op_valid_i) begin
      unique case (op_i.op)
        LIST_DETACH: release_valid_o = 1'b1;
        LIST_FLUSH: begin
          release_valid_o = fwd_busy;
          release_last_o  = fwd_tail;
        end
        LIST_MARKER: release_valid_o = 1'b1;
        default: begin
        end
      endcase
    end
  end

  // HEAD WRITTEN FLAGS
  // Each chain keeps the written flag of its head cell, so a run that starts
  // straight from stage 1 needs no lookup of the cell flags. A landing write
  // sets the flag of the head it hits. A head that stage 2 sets in this cycle
  // is passed on as not written: a new packet's cell cannot have landed yet,
  // and after a partial detach the drain is busy with that run, so no run
  // starts on the new head straight from stage 1.
  // The flag of a new head is looked up outside a cycle later, at the
  // registered cell, to keep the head choice out of the cell flag lookup.
  // Until then the chain reads the looked-up flag in place of its own.
  logic [Channels-1:0] head_flag;  // stored flag, stale while its head is pending
  logic [Channels-1:0] head_written;
  logic [Channels-1:0] head_seen;  // with this cycle's landing
  logic                head_pending;
  logic [   ChanW-1:0] head_pending_channel;
  logic [   CellW-1:0] head_pending_cell;
  logic                pending_seen;
  logic                pending_same;

  assign head_cell_o = head_pending_cell;

  always_comb begin
    for (int c = 0; c < Channels; c++) begin
      head_written[c] = head_flag[c];
      if (head_pending && head_pending_channel == ChanW'(c)) begin
        head_written[c] = head_written_i;
      end
      head_seen[c] = head_written[c] || (land_valid_i && land_cell_i == chain_head[c]);
    end
  end

  // The looked-up flag joins late, so it goes to the release past the channel select.
  assign pending_seen = head_written_i || (land_valid_i && land_cell_i == head_pending_cell);
  assign pending_same = head_pending && (head_pending_channel == op_i.channel);

  always_comb begin
    release_written_o = pending_same ? pending_seen : (head_flag[op_i.channel] ||
        (land_valid_i && land_cell_i == chain_head[op_i.channel]));
    if (fwd_same && set_head) begin
      release_written_o = 1'b0;
    end
  end

  assign release_op_o      = op_i.op;
  assign release_cells_o   = op_i.cells;
  assign release_channel_o = op_i.channel;
  assign release_ticket_o  = op_i.ticket;
  assign release_marker_o  = op_i.marker;
  assign release_seq_o     = op_i.seq;
  assign release_seq_aux_o = op_i.seq_aux;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid <= 1'b0;
    end else begin
      stage_valid <= op_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (op_valid_i) begin
      stage_op <= '{
          op: op_i.op,
          channel: op_i.channel,
          handle: op_i.handle,
          after: op_i.after,
          at_head: op_i.at_head,
          last: op_i.last
      };
      stage_addr <= read_addr;
      stage_select <= bank_select[read_addr];
    end
  end

  // LINK BANKS
  bfh_ram_1r1w #(
      .Words(Cells),
      .Width(CellW)
  ) bank0 (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .we_i(write0),
      .waddr_i(write0_addr),
      .wdata_i(write0_data),
      .re_i(op_valid_i),
      .raddr_i(read_addr),
      .rdata_o(bank0_rdata)
  );

  bfh_ram_1r1w #(
      .Words(Cells),
      .Width(CellW)
  ) bank1 (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .we_i(write1),
      .waddr_i(write1_addr),
      .wdata_i(write1_data),
      .re_i(op_valid_i),
      .raddr_i(read_addr),
      .rdata_o(bank1_rdata)
  );

  bfh_ram_1r1w #(
      .Words(Cells),
      .Width(CellW)
  ) drain_bank0 (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .we_i(write0),
      .waddr_i(write0_addr),
      .wdata_i(write0_data),
      .re_i(link_read_i),
      .raddr_i(link_handle_i),
      .rdata_o(drain0_rdata)
  );

  bfh_ram_1r1w #(
      .Words(Cells),
      .Width(CellW)
  ) drain_bank1 (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .we_i(write1),
      .waddr_i(write1_addr),
      .wdata_i(write1_data),
      .re_i(link_read_i),
      .raddr_i(link_handle_i),
      .rdata_o(drain1_rdata)
  );

  // The select bits are storage like the banks and are never read before
  // their packet's link is written, so they have no reset. Each lane's bit is
  // looked up at its own packet, so the lane pick only chooses among three
  // bits and stays off the 2048-way select.
  always_comb begin
    for (int l = 0; l < DrainLanes; l++) begin
      lane_select[l] = bank_select[link_lane_handle_i[l]];
    end
  end

  always_ff @(posedge clk_i) begin
    if (write0) begin
      bank_select[write0_addr] <= 1'b0;
    end
    if (write1) begin
      bank_select[write1_addr] <= 1'b1;
    end
    if (link_read_i) begin
      drain_select <= |(lane_select & link_pick_i);
    end
  end

  assign link_next_o = drain_select ? drain1_rdata : drain0_rdata;

  // STAGE 2 LINK
  // A read in stage 1 misses the write of the op ahead of it, which lands in
  // the same cycle, so that write is forwarded. The bank select is read in
  // stage 1 with the banks, which keeps its 2048-way select off the link
  // writes of stage 2, and the same forward covers it.
  always_comb begin
    if (last0 && last0_addr == stage_addr) begin
      next_link = last0_data;
    end else if (last1 && last1_addr == stage_addr) begin
      next_link = last1_data;
    end else begin
      next_link = stage_select ? bank1_rdata : bank0_rdata;
    end
  end

  assign busy = chain_busy[stage_op.channel];
  assign head = chain_head[stage_op.channel];
  assign tail = chain_tail[stage_op.channel];

  // STAGE 2 UPDATE
  always_comb begin
    write0      = 1'b0;
    write0_addr = tail;
    write0_data = stage_op.handle;
    write1      = 1'b0;
    write1_addr = stage_op.handle;
    write1_data = next_link;
    set_busy    = 1'b0;
    clear_busy  = 1'b0;
    set_head    = 1'b0;
    new_head    = stage_op.handle;
    set_tail    = 1'b0;
    new_tail    = stage_op.handle;
    if (stage_valid) begin
      unique case (stage_op.op)
        LIST_APPEND: begin
          write0   = busy;
          set_busy = 1'b1;
          set_head = !busy;
          set_tail = 1'b1;
        end
        LIST_INSERT: begin
          set_busy = 1'b1;
          if (stage_op.at_head || !busy) begin
            write1      = busy;
            write1_data = head;
            set_head    = 1'b1;
            set_tail    = !busy;
          end else begin
            write0      = 1'b1;
            write0_addr = stage_op.after;
            write1      = (stage_op.after != tail);
            set_tail    = (stage_op.after == tail);
          end
        end
        LIST_DETACH: begin
          clear_busy = (stage_op.last == tail);
          set_head   = (stage_op.last != tail);
          new_head   = next_link;
        end
        LIST_FLUSH: begin
          clear_busy = 1'b1;
        end
        default: begin
        end
      endcase
    end
  end


  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chain_busy           <= '0;
      chain_head           <= '0;
      chain_tail           <= '0;
      head_flag            <= '0;
      head_pending         <= 1'b0;
      head_pending_channel <= '0;
      head_pending_cell    <= '0;
      last0                <= 1'b0;
      last1                <= 1'b0;
      last0_addr           <= '0;
      last0_data           <= '0;
      last1_addr           <= '0;
      last1_data           <= '0;
    end else begin
      if (set_busy) begin
        chain_busy[stage_op.channel] <= 1'b1;
      end
      if (clear_busy) begin
        chain_busy[stage_op.channel] <= 1'b0;
      end
      if (set_head) begin
        chain_head[stage_op.channel] <= new_head;
      end
      if (set_tail) begin
        chain_tail[stage_op.channel] <= new_tail;
      end
      head_flag            <= head_seen;
      head_pending         <= set_head;
      head_pending_channel <= stage_op.channel;
      head_pending_cell    <= new_head;
      last0                <= write0;
      last0_addr           <= write0_addr;
      last0_data           <= write0_data;
      last1                <= write1;
      last1_addr           <= write1_addr;
      last1_data           <= write1_data;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(op_valid_i))
  else $error("bfh_reorder_list: unknown op valid");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   stage_valid && stage_op.op == LIST_DETACH |-> busy)
  else $error("bfh_reorder_list: detach from an empty chain");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   op_valid_i && op_i.op == LIST_DETACH |-> fwd_busy)
  else $error("bfh_reorder_list: run released from an empty chain");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   stage_valid && stage_op.op == LIST_INSERT && !stage_op.at_head |-> busy)
  else $error("bfh_reorder_list: insert after a packet of an empty chain");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   stage_valid |-> stage_op.op inside {LIST_APPEND, LIST_INSERT, LIST_DETACH,
                                                       LIST_FLUSH, LIST_MARKER})
  else $error("bfh_reorder_list: unknown list op");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(write0 && write1 && write0_addr == write1_addr))
  else $error("bfh_reorder_list: both banks written at one packet");
  assert property (@(posedge clk_i) disable iff (!rst_ni) link_read_i |-> $onehot(
      link_pick_i
  ) && link_handle_i == link_lane_handle_i[$clog2(
      link_pick_i
  )])
  else $error("bfh_reorder_list: packet link read for a lane that was not picked");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   head_pending |-> chain_head[head_pending_channel] == head_pending_cell)
  else $error("bfh_reorder_list: pending head flag looked up at a cell that is not the head");
`endif

endmodule

// Per-channel lists of drain items, runs at their handles and markers in a pool.
module bfh_reorder_items #(
    parameter bfh_pkg::bfh_cfg_t Cfg           = bfh_pkg::BfhCfgEnc,
    parameter type               item_t        = logic,
    parameter int unsigned       Markers       = 256,
    parameter int unsigned       MarkerReserve = 104
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic                                         push_i,
    input  item_t                                        push_item_i,
    input  logic                                         push_short_i,
    input  logic                                         pop_i,
    input  logic  [bfh_pkg::ChanW-1:0]                   pop_channel_i,
    input  logic  [  bfh_pkg::CellW:0]                   pop_ref_i,      // head of that channel
    output logic                                         pop_valid_o,    // item of last cycle's pop
    output item_t                                        pop_item_o,
    output logic  [  Cfg.Channels-1:0]                   head_valid_o,
    output logic  [  Cfg.Channels-1:0]                   head_short_o,
    output logic  [  Cfg.Channels-1:0][bfh_pkg::CellW:0] head_ref_o,
    output logic  [  Cfg.Channels-1:0]                   queued_o,
    output logic                                         room_o
);

  import bfh_pkg::*;

  localparam int unsigned Channels = Cfg.Channels;
  localparam int unsigned Cells = Cfg.Cells;
  localparam int unsigned MarkerW = $clog2(Markers);
  localparam int unsigned CountW = $clog2(Cells + Markers + 1);
  localparam int unsigned UsedW = $clog2(Markers + 1);

  // Item reference: a run's first handle, or a marker entry
  typedef struct packed {
    logic             marker;
    logic [CellW-1:0] index;
  } ref_t;

  typedef struct packed {
    ref_t next;
    logic short_item;  // class of the next item
  } link_t;

  typedef struct packed {
    logic               discard;
    logic [TicketW-1:0] ticket;
    logic [CellW-1:0]   last;
  } run_t;

  typedef struct packed {
    rec_kind_e          kind;
    logic [TicketW-1:0] ticket;
    logic [SeqW-1:0]    seq;
    logic [SeqW-1:0]    seq_aux;
  } mark_t;

  // CHANNEL LISTS
  ref_t  [Channels-1:0]             head;
  ref_t  [Channels-1:0]             tail;
  logic  [Channels-1:0]             head_short;
  logic  [Channels-1:0][CountW-1:0] count;
  logic  [Channels-1:0]             reload;  // head link read in flight

  // PUSH
  logic                             push_marker;
  ref_t                             push_ref;
  logic  [   ChanW-1:0]             push_channel;
  logic                             push_link;  // list not empty, link the tail
  link_t                            push_link_data;
  logic                             link_we_q;  // tail link written a cycle after its push
  logic                             link_marker_q;
  logic  [   CellW-1:0]             link_addr_q;
  link_t                            link_data_q;
  logic                             pop_bypass_q;  // popped link written in the pop cycle
  link_t                            pop_bypass_data_q;

  // POP
  ref_t                             pop_ref;
  logic                             pop_last;  // the list empties
  logic                             pop_q;
  logic  [   ChanW-1:0]             pop_channel_q;
  ref_t                             pop_ref_q;
  logic                             pop_reload_q;
  link_t                            run_link_rdata;
  link_t                            mark_link_rdata;
  link_t                            pop_link;
  run_t                             run_wdata;
  run_t                             run_rdata;
  mark_t                            mark_wdata;
  mark_t                            mark_rdata;

  // MARKER ENTRIES
  logic  [   UsedW-1:0]             bump;
  logic                             free_valid;
  logic  [ MarkerW-1:0]             free_index;
  logic                             fifo_valid;
  logic  [ MarkerW-1:0]             fifo_index;
  logic                             fifo_take;
  logic  [   UsedW-1:0]             used;
  logic                             room;

  // PUSH
  assign push_marker = (push_item_i.op == LIST_MARKER);
  assign push_channel = push_item_i.channel;
  assign push_ref.marker = push_marker;
  assign push_ref.index = push_marker ? CellW'(free_index) : push_item_i.first;
  assign push_link = push_i && (count[push_channel] != '0);
  assign push_link_data.next = push_ref;
  assign push_link_data.short_item = push_short_i;

  // MARKER ENTRIES
  // Entries come from a bump pointer until it reaches the end, then from the
  // free FIFO, so there is no sweep after reset. A popped entry goes back a
  // cycle after its pop, from the registered reference, which keeps the pop
  // decision off the FIFO's counters.
  assign free_valid = (32'(bump) < Markers) || fifo_valid;
  assign free_index = (32'(bump) < Markers) ? MarkerW'(bump) : fifo_index;
  assign fifo_take = push_i && push_marker && !(32'(bump) < Markers);

  bfh_reorder_queue #(
      .T(logic [MarkerW-1:0]),
      .Depth(Markers)
  ) free_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_i(pop_q && pop_ref_q.marker),
      .push_data_i(pop_ref_q.index[MarkerW-1:0]),
      .pop_valid_o(fifo_valid),
      .pop_ready_i(fifo_take),
      .pop_data_o(fifo_index),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bump <= '0;
      used <= '0;
      room <= 1'b1;
    end else begin
      if (push_i && push_marker && (32'(bump) < Markers)) begin
        bump <= bump + 1'b1;
      end
      used <= used + UsedW'(push_i && push_marker) - UsedW'(pop_i && pop_ref.marker);
      room <= (32'(used) + MarkerReserve) <= Markers;
    end
  end

  assign room_o = room;

  // ITEM STORAGE
  always_comb begin
    run_wdata.discard  = (push_item_i.op == LIST_FLUSH);
    run_wdata.ticket   = push_item_i.ticket;
    run_wdata.last     = push_item_i.last;
    mark_wdata.kind    = push_item_i.marker;
    mark_wdata.ticket  = push_item_i.ticket;
    mark_wdata.seq     = push_item_i.seq;
    mark_wdata.seq_aux = push_item_i.seq_aux;
  end

  bfh_ram_1r1w #(
      .Words(Cells),
      .Width($bits(run_t))
  ) run_ram (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .we_i(push_i && !push_marker),
      .waddr_i(push_item_i.first),
      .wdata_i(run_wdata),
      .re_i(pop_i && !pop_ref.marker),
      .raddr_i(pop_ref.index),
      .rdata_o(run_rdata)
  );

  bfh_ram_1r1w #(
      .Words(Markers),
      .Width($bits(mark_t))
  ) mark_ram (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .we_i(push_i && push_marker),
      .waddr_i(free_index),
      .wdata_i(mark_wdata),
      .re_i(pop_i && pop_ref.marker),
      .raddr_i(pop_ref.index[MarkerW-1:0]),
      .rdata_o(mark_rdata)
  );

  // ITEM LINKS
  // The link of the channel's tail is written a cycle after the next item
  // arrives, which keeps the list decode off the RAM's write decode. A head
  // that leaves in the cycle of that write takes the written link.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_we_q <= 1'b0;
    end else begin
      link_we_q <= push_link;
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_link) begin
      link_marker_q <= tail[push_channel].marker;
      link_addr_q   <= tail[push_channel].index;
      link_data_q   <= push_link_data;
    end
    pop_bypass_q      <= link_we_q && (link_marker_q == pop_ref.marker) &&
        (link_addr_q == pop_ref.index);
    pop_bypass_data_q <= link_data_q;
  end

  bfh_ram_1r1w #(
      .Words(Cells),
      .Width($bits(link_t))
  ) run_link_ram (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .we_i(link_we_q && !link_marker_q),
      .waddr_i(link_addr_q),
      .wdata_i(link_data_q),
      .re_i(pop_i && !pop_ref.marker),
      .raddr_i(pop_ref.index),
      .rdata_o(run_link_rdata)
  );

  bfh_ram_1r1w #(
      .Words(Markers),
      .Width($bits(link_t))
  ) mark_link_ram (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .we_i(link_we_q && link_marker_q),
      .waddr_i(link_addr_q[MarkerW-1:0]),
      .wdata_i(link_data_q),
      .re_i(pop_i && pop_ref.marker),
      .raddr_i(pop_ref.index[MarkerW-1:0]),
      .rdata_o(mark_link_rdata)
  );

  // POP
  // The drain gives the popped head from the registers of its pick, so the
  // RAM read address does not pass the channel select.
  assign pop_ref = ref_t'(pop_ref_i);
  assign pop_last = (count[pop_channel_i] == CountW'(1));
  assign pop_link = pop_bypass_q ? pop_bypass_data_q :
      pop_ref_q.marker ? mark_link_rdata : run_link_rdata;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pop_q         <= 1'b0;
      pop_channel_q <= '0;
      pop_ref_q     <= '0;
      pop_reload_q  <= 1'b0;
    end else begin
      pop_q         <= pop_i;
      pop_channel_q <= pop_channel_i;
      pop_ref_q     <= pop_ref;
      pop_reload_q  <= pop_i && !pop_last;
    end
  end

  always_comb begin
    pop_item_o         = '0;
    pop_item_o.channel = pop_channel_q;
    if (pop_ref_q.marker) begin
      pop_item_o.op      = LIST_MARKER;
      pop_item_o.marker  = mark_rdata.kind;
      pop_item_o.ticket  = mark_rdata.ticket;
      pop_item_o.seq     = mark_rdata.seq;
      pop_item_o.seq_aux = mark_rdata.seq_aux;
    end else begin
      pop_item_o.op     = run_rdata.discard ? LIST_FLUSH : LIST_DETACH;
      pop_item_o.ticket = run_rdata.ticket;
      pop_item_o.first  = pop_ref_q.index;
      pop_item_o.last   = run_rdata.last;
    end
  end

  assign pop_valid_o = pop_q;

  // LIST STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head       <= '0;
      tail       <= '0;
      head_short <= '0;
      count      <= '0;
      reload     <= '0;
    end else begin
      reload <= '0;
      if (pop_i) begin
        reload[pop_channel_i] <= !pop_last;
        count[pop_channel_i]  <= count[pop_channel_i] - 1'b1;
      end
      if (pop_reload_q) begin
        head[pop_channel_q]       <= pop_link.next;
        head_short[pop_channel_q] <= pop_link.short_item;
      end
      if (push_i) begin
        tail[push_channel] <= push_ref;
        if (!push_link) begin
          head[push_channel]       <= push_ref;
          head_short[push_channel] <= push_short_i;
        end
        count[push_channel] <= count[push_channel] + 1'b1;
      end
    end
  end

  always_comb begin
    for (int c = 0; c < Channels; c++) begin
      queued_o[c]     = (count[c] != '0);
      head_valid_o[c] = (count[c] != '0) && !reload[c];
    end
  end

  assign head_short_o = head_short;
  assign head_ref_o   = head;

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> head_valid_o[pop_channel_i])
  else $error("bfh_reorder_items: pop of an empty or reloading list");
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> pop_ref == head[pop_channel_i])
  else $error("bfh_reorder_items: popped reference is not the head of its channel");
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i && push_marker |-> free_valid)
  else $error("bfh_reorder_items: marker pool overflow");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   push_i |-> push_item_i.op inside {LIST_DETACH, LIST_FLUSH, LIST_MARKER})
  else $error("bfh_reorder_items: push of an op that is not an item");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({push_i, pop_i}))
  else $error("bfh_reorder_items: unknown handshake");
  // The drain never pops a channel in the cycle it pushes onto it, which
  // keeps the pop decision off the list updates.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   push_i && pop_i |-> pop_channel_i != push_channel)
  else $error("bfh_reorder_items: push and pop of one channel in one cycle");
`endif

endmodule

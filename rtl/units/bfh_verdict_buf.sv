// Plaintext hold of one line until the verdict and the disposition of each packet.
module bfh_verdict_buf #(
    parameter  bfh_pkg::bfh_cfg_t Cfg          = bfh_pkg::BfhCfgEnc,
    parameter  type               blk_t        = bfh_pkg::line_blk_t,
    parameter  type               desc_t       = bfh_pkg::pkt_desc_t,
    parameter  type               verdict_t    = bfh_pkg::arb_verdict_t,
    parameter  type               disp_t       = bfh_pkg::disp_t,
    parameter  type               src_beat_t   = bfh_pkg::src_beat_t,
    parameter  type               store_beat_t = bfh_pkg::store_beat_t,
    // a verdict announced a cycle ahead is reported at once
    parameter  bit                EarlyReport  = 1'b0,
    localparam int unsigned       Streams      = bfh_pkg::LineStreams,
    localparam int unsigned       Fronts       = bfh_pkg::LineFronts,
    localparam int unsigned       CreditW      = $clog2(Cfg.HoldBeats + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Line stream of the parser
    input logic  blk_valid_i,
    input blk_t  blk_i,
    input desc_t desc_i,

    // Key response hit, valid with START
    input logic key_hit_i,

    // Plaintext from AES, in order at a fixed latency
    input logic                      pt_valid_i,
    input logic [bfh_pkg::BeatW-1:0] pt_data_i,

    // Verdicts from GHASH, in packet order
    input logic verdict_soon_i,   // a verdict follows next cycle
    input logic verdict_valid_i,
    input logic verdict_pass_i,

    // Credits to the parser
    output logic [CreditW-1:0] credit_beats_o,
    output logic               credit_pkt_o,

    // Verdict report to seq_arb
    output logic     arb_valid_o,
    input  logic     arb_ready_i,
    output verdict_t arb_o,
    output logic     arb_early_o,     // report ahead of its verdict, pass follows
    output logic     arb_late_pass_o, // pass of the verdict arriving this cycle

    // Disposition from seq_arb, in any order
    input logic  disp_valid_i,
    input disp_t disp_i,

    // Packets whose verdicts seq_arb holds in its park, by slot
    input logic [Cfg.HoldPackets-1:0] parked_i,

    // Deliver streams
    output logic      [Streams-1:0] src_valid_o,
    input  logic      [Streams-1:0] src_ready_i,
    output src_beat_t [Streams-1:0] src_o,
    input  logic      [Streams-1:0] src_idle_i,   // the stream's splitter holds nothing

    // Reorder writer stream
    output logic        store_valid_o,
    input  logic        store_ready_i,
    output store_beat_t store_o,

    // Front stream slots, first messages of pooled deliveries
    output logic      [Fronts-1:0] front_valid_o,
    input  logic      [Fronts-1:0] front_ready_i,
    output src_beat_t [Fronts-1:0] front_o,
    input  logic      [Fronts-1:0] front_go_i,     // the offered first beat's ticket is due
    input  logic      [Fronts-1:0] front_done_i    // the slot's first message has left
);

  import bfh_pkg::*;

  localparam int unsigned Engines = Streams + 1;  // delivery streams, then the store engine
  localparam int unsigned StoreEngine = Streams;
  localparam int unsigned Readers = Engines + Fronts;  // the engines, then the front slots
  localparam int unsigned FrontEngine = Engines;  // reader index of the first slot
  localparam int unsigned ReaderW = $clog2(Readers);
  localparam int unsigned CopyReaders = Streams + Fronts;  // readers of descriptor copy 1
  localparam int unsigned CopyW = $clog2(CopyReaders);
  localparam int unsigned StreamW = (Streams > 1) ? $clog2(Streams) : 1;
  localparam int unsigned LateW = $clog2(Engines + 1);
  localparam int unsigned BeatAddrW = $clog2(Cfg.HoldBeats);
  localparam int unsigned RowW = BeatAddrW - 1;
  // Beat pointers count modulo four buffers, because a loaded packet's first
  // beat may lie ahead of the write pointer.
  localparam int unsigned BeatPtrW = BeatAddrW + 2;
  localparam int unsigned PktAddrW = $clog2(Cfg.HoldPackets);
  localparam int unsigned PktPtrW = PktAddrW + 1;
  localparam int unsigned Channels = Cfg.Channels;

  // Descriptor fields kept per packet
  typedef struct packed {
    line_e               line;
    logic [ChanW-1:0]    channel;
    logic [SeqW-1:0]     seq;
    logic [MsgCntW-1:0]  msg_count;
    logic [LenW-1:0]     text_bytes;
    logic [TimeW-1:0]    time_stamp;
    logic [BeatPtrW-1:0] base;        // first plaintext beat
  } held_t;

  // Disposition fields of a packet queued on an engine
  typedef struct packed {
    disp_e              action;
    logic [TicketW-1:0] ticket;
    logic [CellW-1:0]   handle;
  } order_t;

  function automatic logic [BlkCntW-1:0] blocks_of(input logic [LenW-1:0] text_bytes);
    return BlkCntW'((32'(text_bytes) + 15) >> 4);
  endfunction

  // INPUT SELECT
  // The clear build takes plaintext from the TEXT records and the verdict
  // from the TAG record.
  logic             start_in;
  logic             beat_in;
  logic [BeatW-1:0] beat_data;
  logic             verdict_in;
  logic             pass_in;
  logic             hit_in;

  assign start_in = blk_valid_i && (blk_i.kind == BLK_START);
  if (Cfg.Encrypted != 0) begin : g_enc
    logic unused_blk;

    assign beat_in    = pt_valid_i;
    assign beat_data  = pt_data_i;
    assign verdict_in = verdict_valid_i;
    assign pass_in    = verdict_pass_i;
    assign hit_in     = key_hit_i;
    assign unused_blk = ^{blk_i.data, blk_i.bad};
  end else begin : g_clear
    logic unused_enc;

    assign beat_in    = blk_valid_i && (blk_i.kind == BLK_TEXT);
    assign beat_data  = blk_i.data;
    assign verdict_in = blk_valid_i && (blk_i.kind == BLK_TAG);
    assign pass_in    = !blk_i.bad;
    assign hit_in     = 1'b1;
    assign unused_enc = ^{pt_valid_i, pt_data_i, verdict_valid_i, verdict_pass_i, key_hit_i};
  end

  // POINTERS
  // Packets take descriptor slots and plaintext beats in line order, and the
  // free pointers release them in the same order.
  logic [ PktPtrW-1:0] start_ptr_q;
  logic [BeatPtrW-1:0] write_ptr_q;
  logic [BeatPtrW-1:0] alloc_beat_q;  // first beat of the next packet
  logic [ BlkCntW-1:0] start_blocks;

  assign start_blocks = blocks_of(desc_i.text_bytes);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_ptr_q  <= '0;
      write_ptr_q  <= '0;
      alloc_beat_q <= '0;
    end else begin
      if (start_in) begin
        start_ptr_q  <= start_ptr_q + 1'b1;
        alloc_beat_q <= alloc_beat_q + BeatPtrW'(start_blocks);
      end
      if (beat_in) write_ptr_q <= write_ptr_q + 1'b1;
    end
  end

  // Front stream state of a packet
  typedef enum logic [1:0] {
    FRONT_NONE,  // not led, or given up by the front stream
    FRONT_WAIT,  // taken by the front stream, its first message not yet out
    FRONT_REST,  // first message out, the rest to come on a stream
    FRONT_WHOLE  // sent whole by the front stream
  } front_e;

  // PER-PACKET STATE
  logic   [          ChanW-1:0] chan_q     [Cfg.HoldPackets];
  logic   [        BlkCntW-1:0] blocks_q   [Cfg.HoldPackets];
  logic   [       PktAddrW-1:0] link_q     [Cfg.HoldPackets];  // next packet on the same engine
  order_t                       order_q    [Cfg.HoldPackets];
  logic   [Cfg.HoldPackets-1:0] decided_q;
  logic   [Cfg.HoldPackets-1:0] finished_q;

  always_ff @(posedge clk_i) begin
    if (start_in) begin
      chan_q[start_ptr_q[PktAddrW-1:0]]   <= desc_i.channel;
      blocks_q[start_ptr_q[PktAddrW-1:0]] <= start_blocks;
    end
  end

  // FRONT STREAM STATE
  front_e front_state_q[Cfg.HoldPackets];
  logic [LenW-1:0] rest_start_q[Cfg.HoldPackets];  // second message's start
  logic [PktPtrW-1:0] front_count_q;  // pool entries the front stream has not seen

  // PLAINTEXT BANKS
  // Even and odd beats sit in two banks with a read port each, which the
  // engines share one beat a cycle per bank.
  logic [Readers-1:0] fetch_want;
  logic [Readers-1:0][BeatAddrW-1:0] fetch_addr;
  logic [Readers-1:0] fetch_grant;
  logic [1:0] bank_re;
  logic [1:0][RowW-1:0] bank_raddr;
  logic [1:0][BeatW-1:0] bank_data;
  logic [1:0][ReaderW-1:0] bank_turn_q;  // reader served last

  for (genvar b = 0; b < 2; b++) begin : g_bank
    logic [Readers-1:0] asks;
    logic [Readers-1:0] pick;
    logic [ReaderW-1:0] pick_index;

    for (genvar e = 0; e < Readers; e++) begin : g_ask
      assign asks[e] = fetch_want[e] && (fetch_addr[e][0] == 1'(b));
    end

    // Round robin from the reader after the one served last
    always_comb begin
      pick       = '0;
      pick_index = '0;
      for (int step = Readers; step >= 1; step--) begin
        logic [ReaderW-1:0] e;
        e = ReaderW'(ring_index(int'(bank_turn_q[b]) + step, Readers));
        if (asks[e]) begin
          pick       = '0;
          pick[e]    = 1'b1;
          pick_index = e;
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        bank_turn_q[b] <= '0;
      end else if (asks != '0) begin
        bank_turn_q[b] <= pick_index;
      end
    end

    assign bank_re[b]    = (asks != '0);
    assign bank_raddr[b] = fetch_addr[pick_index][BeatAddrW-1:1];

    bfh_ram_1r1w #(
        .Words(Cfg.HoldBeats / 2),
        .Width(BeatW)
    ) u_text_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (beat_in && (write_ptr_q[0] == 1'(b))),
        .waddr_i(write_ptr_q[BeatAddrW-1:1]),
        .wdata_i(beat_data),
        .re_i   (bank_re[b]),
        .raddr_i(bank_raddr[b]),
        .rdata_o(bank_data[b])
    );
  end

  always_comb begin
    fetch_grant = '0;
    for (int e = 0; e < Readers; e++) begin
      fetch_grant[e] = g_bank[0].pick[e] || g_bank[1].pick[e];
    end
  end

  // DESCRIPTOR RAMS
  // Copy 0 serves the verdict report and the store engine, the report first,
  // since it sits on the verdict-to-decision path. Copy 1 serves the streams
  // and the front stream.
  held_t                                 held_in;
  held_t                                 held_report;
  held_t                                 held_stream;
  logic  [    Readers-1:0]               desc_want;
  logic  [    Readers-1:0][PktAddrW-1:0] desc_addr;
  logic  [    Readers-1:0]               desc_grant;
  logic                                  report_issue;
  logic  [   PktAddrW-1:0]               report_read_addr;
  logic                                  desc_shared;
  logic  [      CopyW-1:0]               desc_turn_q;  // reader of copy 1 served last
  logic  [CopyReaders-1:0]               copy_want;
  logic  [CopyReaders-1:0]               copy_pick;
  logic  [      CopyW-1:0]               copy_pick_index;
  logic  [   PktAddrW-1:0]               copy_addr;

  always_comb begin
    held_in.line       = desc_i.line;
    held_in.channel    = desc_i.channel;
    held_in.seq        = desc_i.seq;
    held_in.msg_count  = desc_i.msg_count;
    held_in.text_bytes = desc_i.text_bytes;
    held_in.time_stamp = desc_i.time_stamp;
    held_in.base       = alloc_beat_q;
  end

  bfh_ram_1r1w #(
      .Words(Cfg.HoldPackets),
      .Width($bits(held_t))
  ) u_desc_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (start_in),
      .waddr_i(start_ptr_q[PktAddrW-1:0]),
      .wdata_i(held_in),
      .re_i   (report_issue || desc_grant[StoreEngine]),
      .raddr_i(report_issue ? report_read_addr : desc_addr[StoreEngine]),
      .rdata_o(held_report)
  );

  assign copy_want = {desc_want[Readers-1:FrontEngine], desc_want[Streams-1:0]};

  always_comb begin
    copy_pick       = '0;
    copy_pick_index = '0;
    for (int step = CopyReaders; step >= 1; step--) begin
      logic [CopyW-1:0] k;
      k = CopyW'(ring_index(int'(desc_turn_q) + step, CopyReaders));
      if (copy_want[k]) begin
        copy_pick       = '0;
        copy_pick[k]    = 1'b1;
        copy_pick_index = k;
      end
    end
  end

  assign copy_addr = (copy_pick_index < CopyW'(Streams)) ? desc_addr[copy_pick_index] :
      desc_addr[32'(copy_pick_index)-Streams+FrontEngine];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_turn_q <= '0;
    end else if (copy_want != '0) begin
      desc_turn_q <= copy_pick_index;
    end
  end

  bfh_ram_1r1w #(
      .Words(Cfg.HoldPackets),
      .Width($bits(held_t))
  ) u_desc_stream_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (start_in),
      .waddr_i(start_ptr_q[PktAddrW-1:0]),
      .wdata_i(held_in),
      .re_i   (copy_want != '0),
      .raddr_i(copy_addr),
      .rdata_o(held_stream)
  );

  assign desc_grant[Streams-1:0] = copy_pick[Streams-1:0];
  assign desc_grant[StoreEngine] = desc_want[StoreEngine] && (!report_issue || desc_shared);
  assign desc_grant[Readers-1:FrontEngine] = copy_pick[CopyReaders-1:Streams];

  // VERDICT REPORT
  logic [PktPtrW-1:0] report_ptr;

  bfh_verdict_report #(
      .Cfg        (Cfg),
      .held_t     (held_t),
      .verdict_t  (verdict_t),
      .EarlyReport(EarlyReport)
  ) u_report (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .start_i           (start_in),
      .hit_i             (hit_in),
      .start_line_i      (desc_i.line),
      .start_channel_i   (desc_i.channel),
      .start_ptr_i       (start_ptr_q),
      .verdict_i         (verdict_in),
      .pass_i            (pass_in),
      .verdict_soon_i    (verdict_soon_i),
      .report_ptr_o      (report_ptr),
      .head_want_i       (desc_want[StoreEngine]),
      .head_read_addr_i  (desc_addr[StoreEngine]),
      .report_issue_o    (report_issue),
      .report_read_addr_o(report_read_addr),
      .desc_shared_o     (desc_shared),
      .held_i            (held_report),
      .arb_valid_o       (arb_valid_o),
      .arb_ready_i       (arb_ready_i),
      .arb_o             (arb_o),
      .arb_early_o       (arb_early_o),
      .arb_late_pass_o   (arb_late_pass_o)
  );

  // STREAM ASSIGNMENT
  // A store goes to the store engine. A delivery follows an unfinished
  // delivery of its channel on its stream. Otherwise it takes a free stream,
  // the one that has loaded it first, or waits in the line's pool in decision
  // order until a stream frees. A delivery whose channel already waits in the
  // pool goes behind it there.
  localparam int unsigned Pool = Engines;  // the pool's index in the late slot

  logic  [ Engines-1:0]               late_here;
  logic                               late_pool;  // a delivery on its way into the pool
  logic                               late_valid_q;  // disposition on its way to an engine
  logic  [   LateW-1:0]               late_engine_q;
  disp_t                              late_q;
  logic  [PktAddrW-1:0]               disp_id;
  logic  [   ChanW-1:0]               disp_chan;
  logic                               disp_drop;
  logic                               disp_store;
  logic                               disp_deliver;
  logic  [Channels-1:0][ PktPtrW-1:0] own_count_q;  // unfinished deliveries of the channel
  logic  [Channels-1:0]               own_any_q;
  logic  [Channels-1:0][ StreamW-1:0] own_stream_q;
  logic  [Channels-1:0][ PktPtrW-1:0] pool_chan_q;  // deliveries of the channel in the pool
  logic                               book_deliver_q;  // a delivery entered a stream last cycle
  logic  [   ChanW-1:0]               book_chan_q;
  logic  [ StreamW-1:0]               book_stream_q;
  logic                               book_pool_q;  // a delivery entered the pool last cycle
  logic                               book_from_pool_q;  // the stream entry came from the pool
  logic                               book_whole_q;  // a pooled delivery left whole on the front
  logic  [   ChanW-1:0]               book_whole_chan_q;
  logic  [   ChanW-1:0]               book_pool_chan_q;
  logic  [ Streams-1:0]               book_done_q;
  logic  [ Streams-1:0][   ChanW-1:0] book_done_chan_q;
  logic  [ Engines-1:0]               cur_valid_q;
  logic  [ Streams-1:0]               free;
  logic  [ Streams-1:0]               open;  // no delivery held, the splitter maybe not empty
  logic                               any_open;
  logic  [ StreamW-1:0]               open_first;
  logic  [ Streams-1:0]               has_disp;  // loaded with the disposition's packet
  logic                               any_free;
  logic  [ StreamW-1:0]               free_first;
  logic  [ StreamW-1:0]               free_loaded;
  logic                               free_has;
  logic                               disp_owned;
  logic  [ StreamW-1:0]               disp_owner;
  logic                               disp_pooled;  // to the pool
  logic                               disp_chan_pooled;  // the channel waits in the pool
  logic                               disp_led;  // pooled with nothing of its channel ahead
  logic  [ StreamW-1:0]               sel_stream;
  logic  [ Engines-1:0]               assign_to;
  logic  [ Engines-1:0]               eng_loaded;
  logic  [ Engines-1:0][PktAddrW-1:0] eng_loaded_id;
  logic  [PktAddrW-1:0]               pool_head_q;
  logic  [PktAddrW-1:0]               pool_tail_q;
  logic  [ PktPtrW-1:0]               pool_count_q;
  logic                               pool_busy;
  logic  [   ChanW-1:0]               pool_chan;  // channel of the pool's oldest delivery
  logic                               pool_owned;
  logic  [ StreamW-1:0]               pool_owner;
  logic                               pool_move;  // the oldest delivery leaves the pool
  logic                               pool_drop;  // the oldest delivery left whole on the front
  logic                               pool_ready;  // the oldest delivery may leave
  logic  [ StreamW-1:0]               pool_target;
  logic                               arrive_late;  // this cycle's disposition takes the late slot
  logic                               late_led_q;  // the late slot's pooled delivery may be led

  assign disp_id = disp_i.pkt_id[PktAddrW-1:0];
  assign disp_chan = chan_q[disp_id];
  assign disp_drop = disp_valid_i && (disp_i.action == DISP_DROP);
  assign disp_store = disp_valid_i && (disp_i.action == DISP_STORE);
  assign disp_deliver = disp_valid_i && (disp_i.action == DISP_DELIVER);

  // Loads registered for the disposition compare
  logic [Engines-1:0]               load_valid_q;
  logic [Engines-1:0][PktAddrW-1:0] load_id_q;

  // An entry of the cycle before is compared directly, because the counts
  // take it a cycle late.
  assign pool_busy = (pool_count_q != '0) || book_pool_q;
  assign disp_owned = (book_deliver_q && book_chan_q == disp_chan) || own_any_q[disp_chan];
  assign disp_owner = (book_deliver_q && book_chan_q == disp_chan) ? book_stream_q :
      own_stream_q[disp_chan];
  assign pool_chan = chan_q[pool_head_q];
  assign pool_owned = (book_deliver_q && book_chan_q == pool_chan) || own_any_q[pool_chan];
  assign pool_owner = (book_deliver_q && book_chan_q == pool_chan) ? book_stream_q :
      own_stream_q[pool_chan];

  always_comb begin
    any_free    = 1'b0;
    free_first  = '0;
    free_loaded = '0;
    free_has    = 1'b0;
    any_open   = 1'b0;
    open_first = '0;
    for (int k = Streams - 1; k >= 0; k--) begin
      open[k] = !cur_valid_q[k] && !late_here[k];
      free[k] = open[k] && src_idle_i[k];
      if (open[k]) begin
        any_open   = 1'b1;
        open_first = StreamW'(k);
      end
      has_disp[k] = eng_loaded[k] && (eng_loaded_id[k] == disp_id) && load_valid_q[k] &&
          (load_id_q[k] == disp_id);
      if (free[k]) begin
        any_free   = 1'b1;
        free_first = StreamW'(k);
      end
      if (free[k] && has_disp[k]) begin
        free_has    = 1'b1;
        free_loaded = StreamW'(k);
      end
    end
    disp_pooled = 1'b0;
    sel_stream = free_first;
    disp_chan_pooled = (pool_chan_q[disp_chan] != '0) ||
        (book_pool_q && book_pool_chan_q == disp_chan);
    if (disp_chan_pooled) begin
      disp_pooled = 1'b1;
    end else if (disp_owned) begin
      sel_stream = disp_owner;
    end else if (pool_busy || !any_free) begin
      disp_pooled = 1'b1;
    end else if (free_has) begin
      sel_stream = free_loaded;
    end
  end

  assign disp_led = disp_deliver && disp_pooled && !disp_chan_pooled && !disp_owned;

  always_comb begin
    assign_to = '0;
    assign_to[StoreEngine] = disp_store;
    for (int k = 0; k < Streams; k++) begin
      assign_to[k] = disp_deliver && !disp_pooled && (sel_stream == StreamW'(k));
    end
  end

  // The oldest pooled delivery goes to the stream of its channel, or to the
  // lowest stream that holds no delivery, through the late slot in a cycle
  // without a disposition, which keeps one entry a cycle in the counts. It
  // does not wait for that stream's splitter to empty, because it has waited
  // already and the splitter takes its beats behind the last packet's. A led
  // delivery waits until its first message has left the front stream, and one
  // that left whole there is dropped from the pool.
  front_e pool_front;

  assign pool_front = front_state_q[pool_head_q];
  assign pool_ready  = (pool_count_q != '0) && (pool_count_q != front_count_q) &&
      (pool_front != FRONT_WAIT);
  assign pool_target = pool_owned ? pool_owner : open_first;
  assign pool_move   = pool_ready && (pool_front != FRONT_WHOLE) && !disp_valid_i &&
      (pool_owned || any_open);
  assign pool_drop = pool_ready && (pool_front == FRONT_WHOLE);

  // ENGINE QUEUES
  // Each engine holds its current disposition in a register and queues the
  // later ones in a list through the per-packet links. A disposition that
  // finds its engine idle is in hand in its arrival cycle. Any other one
  // reaches its engine a cycle later, which keeps the list updates off the
  // disposition path.
  disp_t  [ Engines-1:0]               cur_q;
  logic   [ Engines-1:0][PktAddrW-1:0] wait_head_q;
  logic   [ Engines-1:0][PktAddrW-1:0] wait_tail_q;
  logic   [ Engines-1:0][ PktPtrW-1:0] wait_count_q;
  logic   [ Engines-1:0]               hand_valid;
  disp_t  [ Engines-1:0]               hand;
  logic   [ Engines-1:0]               eng_done;
  logic   [ Engines-1:0]               eng_held_done;  // packet end of a held disposition
  logic   [ Engines-1:0]               eng_take;
  logic   [ Engines-1:0]               eng_empty;
  logic   [ Engines-1:0][   ChanW-1:0] eng_chan;
  logic   [ Engines-1:0]               push;
  logic   [ Engines-1:0]               pop;
  logic   [ Engines-1:0]               idle;  // no disposition held or on its way
  logic   [ Engines-1:0]               bypass;  // arriving disposition in hand at once
  logic   [ Engines-1:0]               arrive;
  logic   [PktAddrW-1:0]               late_id;
  order_t                              late_order;

  assign late_id    = late_q.pkt_id[PktAddrW-1:0];
  assign late_order = '{action: late_q.action, ticket: late_q.ticket, handle: late_q.handle};

  for (genvar e = 0; e < Engines; e++) begin : g_queue
    disp_t waiting;  // head of the waiting list

    assign late_here[e] = late_valid_q && (late_engine_q == LateW'(e));
    assign idle[e] = !cur_valid_q[e] && !late_here[e];
    assign bypass[e] = assign_to[e] && idle[e];
    assign arrive[e] = late_here[e] || bypass[e];
    assign hand_valid[e] = cur_valid_q[e] || arrive[e];
    assign hand[e] = cur_valid_q[e] ? cur_q[e] : late_here[e] ? late_q : disp_i;
    assign pop[e] = cur_valid_q[e] && eng_held_done[e] && (wait_count_q[e] != '0);
    assign push[e] = late_here[e] && cur_valid_q[e] &&
        !(eng_held_done[e] && (wait_count_q[e] == '0));

    always_comb begin
      waiting        = '0;
      waiting.pkt_id = PktIdW'(wait_head_q[e]);
      waiting.action = order_q[wait_head_q[e]].action;
      waiting.ticket = order_q[wait_head_q[e]].ticket;
      waiting.handle = order_q[wait_head_q[e]].handle;
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cur_valid_q[e]  <= 1'b0;
        wait_head_q[e]  <= '0;
        wait_tail_q[e]  <= '0;
        wait_count_q[e] <= '0;
      end else begin
        if (!cur_valid_q[e]) begin
          cur_valid_q[e] <= arrive[e] && !eng_done[e];
        end else if (eng_held_done[e]) begin
          cur_valid_q[e] <= (wait_count_q[e] != '0) || late_here[e];
        end
        if (pop[e]) begin
          wait_head_q[e] <= (wait_count_q[e] == PktPtrW'(1)) ? late_id : link_q[wait_head_q[e]];
        end else if (push[e] && wait_count_q[e] == '0) begin
          wait_head_q[e] <= late_id;
        end
        if (push[e]) wait_tail_q[e] <= late_id;
        wait_count_q[e] <= wait_count_q[e] + PktPtrW'(push[e]) - PktPtrW'(pop[e]);
      end
    end

    always_ff @(posedge clk_i) begin
      if (pop[e]) cur_q[e] <= waiting;
      else if (!(cur_valid_q[e] && !eng_held_done[e])) cur_q[e] <= late_here[e] ? late_q : disp_i;
    end
  end

  // LATE SLOT
  // A disposition that does not find its engine idle, and every pooled one,
  // takes the late slot. In other cycles the pool's oldest delivery may use
  // it to reach a stream.
  disp_t pool_entry;

  always_comb begin
    arrive_late = disp_deliver && disp_pooled;
    for (int e = 0; e < Engines; e++) begin
      if (assign_to[e] && !idle[e]) arrive_late = 1'b1;
    end
    pool_entry        = '0;
    pool_entry.pkt_id = PktIdW'(pool_head_q);
    pool_entry.action = order_q[pool_head_q].action;
    pool_entry.ticket = order_q[pool_head_q].ticket;
    pool_entry.handle = order_q[pool_head_q].handle;
  end

  assign late_pool = late_valid_q && (late_engine_q == LateW'(Pool));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_valid_q  <= 1'b0;
      late_engine_q <= '0;
      late_led_q    <= 1'b0;
    end else begin
      late_valid_q <= arrive_late || pool_move;
      late_led_q   <= disp_led;
      if (disp_deliver && disp_pooled) begin
        late_engine_q <= LateW'(Pool);
      end else if (pool_move && !arrive_late) begin
        late_engine_q <= LateW'(pool_target);
      end
      for (int e = 0; e < Engines; e++) begin
        if (assign_to[e] && !idle[e]) late_engine_q <= LateW'(e);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    late_q <= arrive_late ? disp_i : pool_entry;
    if (late_valid_q) order_q[late_id] <= late_order;
  end

  always_ff @(posedge clk_i) begin
    for (int e = 0; e < Engines; e++) begin
      // The tail of an empty list may name a slot that another engine's
      // list now links through, so it is not written. The writes do not wait
      // for the engine's packet end, which sits on the disposition path.
      if (late_here[e] && cur_valid_q[e] && wait_count_q[e] != '0) begin
        link_q[wait_tail_q[e]] <= late_id;
      end
    end
    if (late_pool && pool_count_q != '0) link_q[pool_tail_q] <= late_id;
  end

  // POOL
  // Deliveries that found no stream wait here in decision order.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pool_head_q  <= '0;
      pool_tail_q  <= '0;
      pool_count_q <= '0;
    end else begin
      if (pool_move || pool_drop) begin
        pool_head_q <= (pool_count_q == PktPtrW'(1)) ? late_id : link_q[pool_head_q];
      end else if (late_pool && pool_count_q == '0) begin
        pool_head_q <= late_id;
      end
      if (late_pool) pool_tail_q <= late_id;
      pool_count_q <= pool_count_q + PktPtrW'(late_pool) - PktPtrW'(pool_move || pool_drop);
    end
  end

  // LOAD AHEAD
  // The packets expected to be decided next are the oldest ones without a
  // disposition. The pointer passes decided packets one a cycle, and the
  // first undecided packets among the next six, one per stream, are offered
  // for loading, the first to the store engine and all to the free streams,
  // so that deliveries in a row find their packets loaded. A packet whose
  // verdict is parked is not offered, since its disposition can be hundreds of
  // cycles away, and an engine that loaded it moves to the next offer.
  localparam int unsigned AheadScan = 6;

  logic [  PktPtrW-1:0]               ahead_ptr_q;
  logic [  PktPtrW-1:0]               ahead_ptr_next;
  logic [  PktPtrW-1:0]               started;
  logic [AheadScan-1:0]               window_q;  // decided or parked, from the pointer on
  logic [AheadScan-1:0]               window_next;
  logic [  Streams-1:0]               ahead_valid;
  logic [  Streams-1:0][PktAddrW-1:0] ahead_id;

  // The decided flags of the packets from the pointer on are read a cycle
  // ahead, with this cycle's disposition, and the offer is registered on its
  // way to the engines.
  assign started = start_ptr_q - ahead_ptr_q;
  assign ahead_ptr_next = ahead_ptr_q +
      PktPtrW'((ahead_ptr_q != start_ptr_q) && decided_q[ahead_ptr_q[PktAddrW-1:0]]);

  always_comb begin
    for (int i = 0; i < AheadScan; i++) begin
      logic [PktAddrW-1:0] id;
      id = ahead_ptr_next[PktAddrW-1:0] + PktAddrW'(i);
      window_next[i] = decided_q[id] || (disp_valid_i && disp_id == id) || parked_i[id];
    end
  end

  always_comb begin
    int found;
    found       = 0;
    ahead_valid = '0;
    ahead_id    = '0;
    for (int i = 0; i < AheadScan; i++) begin
      if (PktPtrW'(i) < started && !window_q[i] && found < Streams) begin
        ahead_valid[found] = 1'b1;
        ahead_id[found]    = ahead_ptr_q[PktAddrW-1:0] + PktAddrW'(i);
        found              = found + 1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ahead_ptr_q <= '0;
      window_q    <= '0;
    end else begin
      ahead_ptr_q <= ahead_ptr_next;
      window_q    <= window_next;
    end
  end

  // ENGINES
  src_beat_t [Engines-1:0]           eng_out;
  logic      [Engines-1:0]           eng_decline;
  logic      [Engines-1:0]           eng_whole;
  logic      [Engines-1:0][LenW-1:0] eng_first_end;
  logic      [Engines-1:0]           eng_valid;
  logic      [Engines-1:0]           eng_ready;

  assign eng_ready = {store_ready_i, src_ready_i};

  // A free stream keeps the packet that it was given while that packet is
  // still offered. The other free streams take the packets that none keeps,
  // in order from the lowest, so a packet is not loaded twice.
  logic [Engines-1:0]               load_valid;
  logic [Engines-1:0][PktAddrW-1:0] load_id;
  logic [Streams-1:0]               keep;
  logic [Streams-1:0]               kept;  // offered packet that a stream keeps

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_valid_q <= '0;
      load_id_q    <= '0;
    end else begin
      load_valid_q <= load_valid;
      load_id_q    <= load_id;
    end
  end

  always_comb begin
    keep = '0;
    kept = '0;
    for (int k = 0; k < Streams; k++) begin
      for (int c = 0; c < Streams; c++) begin
        if (free[k] && load_valid_q[k] && ahead_valid[c] && load_id_q[k] == ahead_id[c]) begin
          keep[k] = 1'b1;
          kept[c] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    int rank;
    int pick;
    rank                    = 0;
    pick                    = 0;
    load_valid              = '0;
    load_id                 = '0;
    load_valid[StoreEngine] = ahead_valid[0];
    load_id[StoreEngine]    = ahead_id[0];
    for (int k = 0; k < Streams; k++) begin
      if (keep[k]) begin
        load_valid[k] = 1'b1;
        load_id[k]    = load_id_q[k];
      end else if (free[k]) begin
        // The rank-th offered packet that no stream keeps
        pick = 0;
        for (int c = 0; c < Streams; c++) begin
          if (ahead_valid[c] && !kept[c]) begin
            if (pick == rank) begin
              load_valid[k] = 1'b1;
              load_id[k]    = ahead_id[c];
            end
            pick = pick + 1;
          end
        end
        rank = rank + 1;
      end
    end
  end

  for (genvar e = 0; e < Engines; e++) begin : g_engine
    logic [PktAddrW-1:0] engine_load_id;
    logic [    LenW-1:0] engine_load_skip;

    // A stream reads the rest of a led packet from its second message
    assign engine_load_id = cur_valid_q[e] ? cur_q[e].pkt_id[PktAddrW-1:0] : load_id_q[e];
    assign engine_load_skip = (e != StoreEngine && front_state_q[engine_load_id] == FRONT_REST) ?
        rest_start_q[engine_load_id] : '0;

    bfh_verdict_engine #(
        .Cfg       (Cfg),
        .held_t    (held_t),
        .disp_t    (disp_t),
        .src_beat_t(src_beat_t)
    ) u_engine (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .hand_valid_i (hand_valid[e]),
        .hand_i       (hand[e]),
        .load_valid_i (cur_valid_q[e] || load_valid_q[e]),
        .load_id_i    (engine_load_id),
        .load_skip_i  (engine_load_skip),
        .desc_want_o  (desc_want[e]),
        .desc_addr_o  (desc_addr[e]),
        .desc_grant_i (desc_grant[e]),
        .desc_i       ((e == StoreEngine) ? held_report : held_stream),
        .fetch_want_o (fetch_want[e]),
        .fetch_addr_o (fetch_addr[e]),
        .fetch_grant_i(fetch_grant[e]),
        .bank_data_i  (bank_data),
        .beat_in_i    (beat_in),
        .beat_data_i  (beat_data),
        .write_ptr_i  (write_ptr_q),
        .out_valid_o  (eng_valid[e]),
        .out_ready_i  (eng_ready[e]),
        .out_o        (eng_out[e]),
        .out_empty_o  (eng_empty[e]),
        .take_o       (eng_take[e]),
        .done_o       (eng_done[e]),
        .held_valid_i (cur_valid_q[e] || late_here[e]),
        .held_id_i    (cur_valid_q[e] ? cur_q[e].pkt_id[PktAddrW-1:0] : late_id),
        .done_held_o  (eng_held_done[e]),
        .loaded_o     (eng_loaded[e]),
        .loaded_id_o  (eng_loaded_id[e]),
        .channel_o    (eng_chan[e]),
        .go_i         (1'b1),
        .decline_o    (eng_decline[e]),
        .whole_o      (eng_whole[e]),
        .first_end_o  (eng_first_end[e])
    );
  end

  // FRONT STREAM
  disp_t                              front_entry;  // pool entry at the front stream's pointer
  logic  [PktAddrW-1:0]               front_ptr;
  logic                               front_take;
  logic  [PktAddrW-1:0]               front_take_id;
  logic  [  Fronts-1:0]               front_decline;
  logic  [  Fronts-1:0]               front_sent;
  logic  [  Fronts-1:0][PktAddrW-1:0] front_slot_id;
  logic  [  Fronts-1:0][    LenW-1:0] front_first_end;
  logic  [  Fronts-1:0][PktAddrW-1:0] front_report_id;
  logic  [  Fronts-1:0]               front_report_whole;

  always_comb begin
    front_entry        = '0;
    front_entry.pkt_id = PktIdW'(front_ptr);
    front_entry.action = order_q[front_ptr].action;
    front_entry.ticket = order_q[front_ptr].ticket;
    front_entry.handle = order_q[front_ptr].handle;
  end

  bfh_verdict_front #(
      .Cfg       (Cfg),
      .held_t    (held_t),
      .disp_t    (disp_t),
      .src_beat_t(src_beat_t)
  ) u_front (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .late_pool_i    (late_pool),
      .late_led_i     (late_led_q),
      .late_id_i      (late_id),
      .late_i         (late_q),
      .ptr_o          (front_ptr),
      .unseen_o       (front_count_q),
      .ptr_entry_i    (front_entry),
      .ptr_link_i     (link_q[front_ptr]),
      .streams_taken_i(!any_free),
      .offer_valid_i  (ahead_valid[1:0]),
      .offer_id_i     (ahead_id[1:0]),
      .desc_want_o    (desc_want[Readers-1:FrontEngine]),
      .desc_addr_o    (desc_addr[Readers-1:FrontEngine]),
      .desc_grant_i   (desc_grant[Readers-1:FrontEngine]),
      .desc_i         (held_stream),
      .fetch_want_o   (fetch_want[Readers-1:FrontEngine]),
      .fetch_addr_o   (fetch_addr[Readers-1:FrontEngine]),
      .fetch_grant_i  (fetch_grant[Readers-1:FrontEngine]),
      .bank_data_i    (bank_data),
      .beat_in_i      (beat_in),
      .beat_data_i    (beat_data),
      .write_ptr_i    (write_ptr_q),
      .front_valid_o  (front_valid_o),
      .front_ready_i  (front_ready_i),
      .front_o        (front_o),
      .front_go_i     (front_go_i),
      .front_done_i   (front_done_i),
      .take_o         (front_take),
      .take_id_o      (front_take_id),
      .decline_o      (front_decline),
      .sent_o         (front_sent),
      .slot_id_o      (front_slot_id),
      .first_end_o    (front_first_end),
      .report_id_o    (front_report_id),
      .report_whole_o (front_report_whole)
  );

  logic unused_engine;
  assign unused_engine = ^{eng_decline, eng_whole, eng_first_end};

  // OWNERS AND POOL COUNTS
  // The counts take each cycle's entries and packet ends a cycle late, to
  // keep them off the disposition path. The entry of the cycle before is
  // compared directly, so a delivery never misses its channel's stream or
  // its place in the pool. A count that is a cycle late after a packet end can
  // only send a delivery to the stream that has just finished its channel.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      book_deliver_q    <= 1'b0;
      book_chan_q       <= '0;
      book_stream_q     <= '0;
      book_pool_q       <= 1'b0;
      book_pool_chan_q  <= '0;
      book_from_pool_q  <= 1'b0;
      book_done_q       <= '0;
      book_done_chan_q  <= '0;
      book_whole_q      <= 1'b0;
      book_whole_chan_q <= '0;
    end else begin
      // A delivery sent whole by the front stream leaves its channel's pool
      // count at its report, so the channel's next packet can be led while
      // the entry still waits for the pool head.
      book_whole_q <= 1'b0;
      for (int k = 0; k < Fronts; k++) begin
        if (front_done_i[k] && front_report_whole[k]) begin
          book_whole_q      <= 1'b1;
          book_whole_chan_q <= chan_q[front_report_id[k]];
        end
      end
      book_deliver_q   <= (disp_deliver && !disp_pooled) || pool_move;
      book_chan_q      <= (disp_deliver && !disp_pooled) ? disp_chan : pool_chan;
      book_stream_q    <= (disp_deliver && !disp_pooled) ? sel_stream : pool_target;
      book_pool_q      <= disp_deliver && disp_pooled;
      book_from_pool_q <= pool_move;
      book_pool_chan_q <= disp_chan;
      for (int k = 0; k < Streams; k++) begin
        book_done_q[k]      <= eng_done[k];
        book_done_chan_q[k] <= eng_chan[k];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      own_count_q  <= '0;
      own_any_q    <= '0;
      own_stream_q <= '0;
      pool_chan_q  <= '0;
    end else begin
      for (int c = 0; c < Channels; c++) begin
        logic [PktPtrW-1:0] count;
        count = own_count_q[c];
        if (book_deliver_q && book_chan_q == ChanW'(c)) begin
          count = count + 1'b1;
          own_stream_q[c] <= book_stream_q;
        end
        for (int k = 0; k < Streams; k++) begin
          if (book_done_q[k] && book_done_chan_q[k] == ChanW'(c)) count = count - 1'b1;
        end
        own_count_q[c] <= count;
        own_any_q[c] <= (count != '0);
        pool_chan_q[c] <= pool_chan_q[c] +
            PktPtrW'(book_pool_q && book_pool_chan_q == ChanW'(c)) -
            PktPtrW'(book_deliver_q && book_from_pool_q && book_chan_q == ChanW'(c)) -
            PktPtrW'(book_whole_q && book_whole_chan_q == ChanW'(c));
      end
    end
  end

  // DECIDED AND FINISHED FLAGS, FREEING
  // A packet is freed with the slots and beats of the packets before it, once
  // it is finished and all of its plaintext is written. The oldest packet's
  // beats are freed as they leave, as with one stream, so a long packet does
  // not hold its whole space to its end.
  logic [ PktPtrW-1:0] retire_ptr_q;
  logic [BeatPtrW-1:0] retire_base_q;  // first beat of the oldest packet
  logic [ BlkCntW-1:0] retire_sent_q;  // its beats freed as they left
  logic [PktAddrW-1:0] retire_id;
  logic [ BlkCntW-1:0] retire_blocks;
  logic                retire;
  logic [BeatPtrW-1:0] retire_written;
  logic [ Engines-1:0] oldest_here;  // engine sending the oldest packet
  logic                oldest_beat;

  assign retire_id = retire_ptr_q[PktAddrW-1:0];
  assign retire_blocks = blocks_q[retire_id];
  assign retire_written = write_ptr_q - retire_base_q;
  // The load-ahead pointer passes a packet before it is freed, so it never
  // points at a free slot.
  assign retire = (retire_ptr_q != ahead_ptr_q) && finished_q[retire_id] &&
      (retire_written >= BeatPtrW'(retire_blocks));

  always_comb begin
    oldest_beat = 1'b0;
    for (int e = 0; e < Engines; e++) begin
      oldest_here[e] = eng_loaded[e] && (eng_loaded_id[e] == retire_id) &&
          (retire_ptr_q != start_ptr_q);
      if (oldest_here[e] && eng_take[e] && !eng_empty[e]) oldest_beat = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decided_q     <= '0;
      finished_q    <= '0;
      retire_ptr_q  <= '0;
      retire_base_q <= '0;
      retire_sent_q <= '0;
    end else begin
      if (retire) begin
        decided_q[retire_id]  <= 1'b0;
        finished_q[retire_id] <= 1'b0;
        retire_ptr_q          <= retire_ptr_q + 1'b1;
        retire_base_q         <= retire_base_q + BeatPtrW'(retire_blocks);
        retire_sent_q         <= '0;
      end else if (oldest_beat) begin
        retire_sent_q <= retire_sent_q + 1'b1;
      end
      if (disp_valid_i) decided_q[disp_id] <= 1'b1;
      if (disp_drop) finished_q[disp_id] <= 1'b1;
      for (int e = 0; e < Engines; e++) begin
        if (eng_done[e]) finished_q[hand[e].pkt_id[PktAddrW-1:0]] <= 1'b1;
      end
      if (pool_drop) finished_q[pool_head_q] <= 1'b1;
    end
  end

  // A decline comes after the take of the same packet, so it wins.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < Cfg.HoldPackets; i++) front_state_q[i] <= FRONT_NONE;
    end else begin
      if (retire) front_state_q[retire_id] <= FRONT_NONE;
      if (front_take) front_state_q[front_take_id] <= FRONT_WAIT;
      for (int k = 0; k < Fronts; k++) begin
        if (front_decline[k]) front_state_q[front_slot_id[k]] <= FRONT_NONE;
        if (front_done_i[k]) begin
          front_state_q[front_report_id[k]] <= front_report_whole[k] ? FRONT_WHOLE : FRONT_REST;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < Fronts; k++) begin
      if (front_sent[k]) rest_start_q[front_slot_id[k]] <= front_first_end[k];
    end
  end

  // CREDITS
  logic [CreditW-1:0] credit_beats_q;
  logic               credit_pkt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_beats_q <= '0;
      credit_pkt_q   <= 1'b0;
    end else begin
      credit_beats_q <= retire ? CreditW'(retire_blocks - retire_sent_q) : CreditW'(oldest_beat);
      credit_pkt_q   <= retire;
    end
  end

  assign credit_beats_o = credit_beats_q;
  assign credit_pkt_o   = credit_pkt_q;

  // OUTPUTS
  assign src_valid_o    = eng_valid[Streams-1:0];
  assign src_o          = eng_out[Streams-1:0];

  always_comb begin
    store_o         = '0;
    store_o.handle  = hand[StoreEngine].handle;
    store_o.channel = eng_out[StoreEngine].hdr.channel;
    store_o.hdr     = eng_out[StoreEngine].hdr;
    store_o.data    = eng_out[StoreEngine].data;
    store_o.first   = eng_out[StoreEngine].first;
    store_o.last    = eng_out[StoreEngine].last;
    store_o.empty   = eng_empty[StoreEngine];
  end

  assign store_valid_o = eng_valid[StoreEngine];

  // The key epoch is only needed by the key store
  logic unused_fields;
  assign unused_fields = ^{desc_i.epoch, eng_out[StoreEngine].rec_last};

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [BeatPtrW-1:0] held_beats;
  logic [ PktPtrW-1:0] held_pkts;
  logic [ PktPtrW-1:0] reported;
  logic [ PktPtrW-1:0] disp_age;

  assign held_beats = write_ptr_q - retire_base_q - BeatPtrW'(retire_sent_q);
  assign held_pkts  = start_ptr_q - retire_ptr_q;
  assign reported   = report_ptr - retire_ptr_q;
  assign disp_age   = {1'b0, PktAddrW'(disp_id - retire_id)};

  assert property (@(posedge clk_i) disable iff (!rst_ni) held_beats <= BeatPtrW'(Cfg.HoldBeats))
  else $error("bfh_verdict_buf: plaintext beats over capacity");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   beat_in |-> held_beats < BeatPtrW'(Cfg.HoldBeats))
  else $error("bfh_verdict_buf: plaintext beat without a credit");
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_pkts <= PktPtrW'(Cfg.HoldPackets))
  else $error("bfh_verdict_buf: descriptors over capacity");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   start_in |-> held_pkts < PktPtrW'(Cfg.HoldPackets))
  else $error("bfh_verdict_buf: START without a packet credit");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   disp_valid_i |-> disp_age < reported && !decided_q[disp_id])
  else
    $error(
        "bfh_verdict_buf: disposition for packet %0d not reported or already decided (reported %0d from %0d)",
        disp_id,
        reported,
        retire_id
    );
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   disp_valid_i |-> disp_i.action inside {DISP_DROP, DISP_DELIVER, DISP_STORE})
  else $error("bfh_verdict_buf: unknown disposition");
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(assign_to))
  else $error("bfh_verdict_buf: disposition given to two engines");
  assert property (@(posedge clk_i) disable iff (!rst_ni) retire |-> decided_q[retire_id])
  else $error("bfh_verdict_buf: packet freed before its disposition");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   PktPtrW'(ahead_ptr_q - retire_ptr_q) <= held_pkts)
  else $error("bfh_verdict_buf: load-ahead pointer outside the held packets");
  for (genvar e = 0; e < Engines; e++) begin : g_engine_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     wait_count_q[e] != '0 |-> cur_valid_q[e])
    else $error("bfh_verdict_buf: engine queue without a current packet");
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     hand_valid[e] |-> !finished_q[hand[e].pkt_id[PktAddrW-1:0]])
    else $error("bfh_verdict_buf: finished packet in hand");
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     hand_valid[e] |-> hand[e].action ==
                     ((e == StoreEngine) ? DISP_STORE : DISP_DELIVER))
    else $error("bfh_verdict_buf: disposition on the wrong engine");
  end
  for (genvar k = 0; k < Streams; k++) begin : g_stream_checks
    for (genvar j = k + 1; j < Streams; j++) begin : g_pair
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       cur_valid_q[k] && cur_valid_q[j] |->
                       chan_q[cur_q[k].pkt_id[PktAddrW-1:0]] !=
                       chan_q[cur_q[j].pkt_id[PktAddrW-1:0]])
      else $error("bfh_verdict_buf: two streams hold deliveries of one channel");
    end
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     src_valid_o[k] && !src_ready_i[k] |=> src_valid_o[k] && $stable(
        src_o[k]
    ))
    else $error("bfh_verdict_buf: deliver beat changed while stalled");
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   store_valid_o && !store_ready_i |=> store_valid_o && $stable(
      store_o
  ))
  else $error("bfh_verdict_buf: store beat changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni) (g_bank[0].pick & g_bank[1].pick) == '0)
  else $error("bfh_verdict_buf: engine served by both banks");
  logic [Cfg.HoldPackets-1:0] parked_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) parked_q <= '0;
    else parked_q <= parked_i;
  end

  for (genvar c = 0; c < Streams; c++) begin : g_parked_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     ahead_valid[c] |-> !parked_q[ahead_id[c]])
    else $error("bfh_verdict_buf: packet of a parked verdict offered for loading");
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni) disp_valid_i |-> !parked_q[disp_id])
  else $error("bfh_verdict_buf: disposition for a packet still parked a cycle before");
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(front_done_i))
  else $error("bfh_verdict_buf: two front reports in one cycle");
  assert property (@(posedge clk_i) disable iff (!rst_ni) front_count_q <= pool_count_q)
  else $error("bfh_verdict_buf: front stream behind more entries than the pool holds");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pool_move |-> pool_front inside {FRONT_NONE, FRONT_REST})
  else $error("bfh_verdict_buf: pooled delivery left before its first message");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   front_take |-> front_state_q[front_take_id] == FRONT_NONE)
  else $error("bfh_verdict_buf: front stream took a packet twice");
  for (genvar k = 0; k < Streams; k++) begin : g_front_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     hand_valid[k] |->
                     front_state_q[hand[k].pkt_id[PktAddrW-1:0]] inside {FRONT_NONE, FRONT_REST})
    else
      $error("bfh_verdict_buf: stream given a packet whose first message is on the front stream");
  end
`endif

endmodule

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

    // Disposition from seq_arb
    input logic  disp_valid_i,
    input disp_t disp_i,

    // Deliver stream
    output logic      src_valid_o,
    input  logic      src_ready_i,
    output src_beat_t src_o,

    // Reorder writer stream
    output logic        store_valid_o,
    input  logic        store_ready_i,
    output store_beat_t store_o
);

  import bfh_pkg::*;

  localparam int unsigned BeatAddrW = $clog2(Cfg.HoldBeats);
  // Beat pointers count modulo four buffers, because the head packet's first
  // beat may trail the release pointer by a packet.
  localparam int unsigned BeatPtrW = BeatAddrW + 2;
  localparam int unsigned PktAddrW = $clog2(Cfg.HoldPackets);
  localparam int unsigned PktPtrW = PktAddrW + 1;
  localparam int unsigned FetchDepth = 4;  // plaintext beats fetched ahead
  localparam int unsigned FetchCntW = $clog2(FetchDepth + 1);
  localparam int unsigned SelectCopies = 4;
  localparam int unsigned SelectBits = BeatW / SelectCopies;

  // Descriptor fields kept per packet
  typedef struct packed {
    line_e              line;
    logic [ChanW-1:0]   channel;
    logic [SeqW-1:0]    seq;
    logic [MsgCntW-1:0] msg_count;
    logic [LenW-1:0]    text_bytes;
    logic [TimeW-1:0]   time_stamp;
  } held_t;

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
  // Packet pointers carry a wrap bit: started, verdicts in, verdicts read
  // for the report, and the head packet. A beat's slot is released, and its
  // credit returned, once it has left, before the rest of its packet.
  logic [ PktPtrW-1:0] start_ptr_q;
  logic [ PktPtrW-1:0] head_ptr_q;
  logic [BeatPtrW-1:0] write_ptr_q;
  logic [BeatPtrW-1:0] head_beat_q;  // first beat of the head packet
  logic [BeatPtrW-1:0] release_ptr_q;
  logic [BeatPtrW-1:0] written;  // beats written from the head packet on

  logic                head_done;  // head packet leaves this cycle
  logic                drop_go;
  logic                beat_pop;
  logic [ BlkCntW-1:0] head_blocks_q;

  assign written = write_ptr_q - head_beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_ptr_q   <= '0;
      write_ptr_q   <= '0;
      head_ptr_q    <= '0;
      head_beat_q   <= '0;
      release_ptr_q <= '0;
    end else begin
      if (drop_go) release_ptr_q <= release_ptr_q + BeatPtrW'(head_blocks_q);
      else if (beat_pop) release_ptr_q <= release_ptr_q + 1'b1;
      if (start_in) start_ptr_q <= start_ptr_q + 1'b1;
      if (beat_in) write_ptr_q <= write_ptr_q + 1'b1;
      if (head_done) begin
        head_ptr_q  <= head_ptr_q + 1'b1;
        head_beat_q <= head_beat_q + BeatPtrW'(head_blocks_q);
      end
    end
  end

  // PLAINTEXT RAM
  logic                 fetch_issue;
  logic [BeatAddrW-1:0] fetch_addr;
  logic [    BeatW-1:0] fetch_data;

  bfh_ram_1r1w #(
      .Words(Cfg.HoldBeats),
      .Width(BeatW)
  ) u_text_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (beat_in),
      .waddr_i(write_ptr_q[BeatAddrW-1:0]),
      .wdata_i(beat_data),
      .re_i   (fetch_issue),
      .raddr_i(fetch_addr),
      .rdata_o(fetch_data)
  );

  // DESCRIPTOR RAM
  // One read port serves the verdict report and the head packet. The report
  // goes first, since it sits on the verdict-to-decision path.
  held_t                held_in;
  held_t                held_out;
  logic                 report_issue;
  logic                 head_issue;
  logic                 head_want;
  logic  [PktAddrW-1:0] desc_raddr;
  logic  [ PktPtrW-1:0] head_read_ptr;
  logic  [PktAddrW-1:0] report_read_addr;

  always_comb begin
    held_in.line       = desc_i.line;
    held_in.channel    = desc_i.channel;
    held_in.seq        = desc_i.seq;
    held_in.msg_count  = desc_i.msg_count;
    held_in.text_bytes = desc_i.text_bytes;
    held_in.time_stamp = desc_i.time_stamp;
  end

  assign desc_raddr = report_issue ? report_read_addr : head_read_ptr[PktAddrW-1:0];

  bfh_ram_1r1w #(
      .Words(Cfg.HoldPackets),
      .Width($bits(held_t))
  ) u_desc_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (start_in),
      .waddr_i(start_ptr_q[PktAddrW-1:0]),
      .wdata_i(held_in),
      .re_i   (report_issue || head_issue),
      .raddr_i(desc_raddr),
      .rdata_o(held_out)
  );

  // VERDICT REPORT
  logic [PktPtrW-1:0] report_ptr;
  logic               desc_shared;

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
      .head_want_i       (head_want),
      .head_read_ptr_i   (head_read_ptr),
      .report_issue_o    (report_issue),
      .report_read_addr_o(report_read_addr),
      .desc_shared_o     (desc_shared),
      .held_i            (held_out),
      .arb_valid_o       (arb_valid_o),
      .arb_ready_i       (arb_ready_i),
      .arb_o             (arb_o),
      .arb_early_o       (arb_early_o),
      .arb_late_pass_o   (arb_late_pass_o)
  );

  // DISPOSITIONS
  // A disposition that finds the queue empty acts in its arrival cycle.
  // Every disposition is queued, so the queue's write never waits for the
  // late ready of the outputs. One whose packet leaves in its arrival cycle
  // is then stale at the queue head, and it is popped in the next cycle.
  logic disp_valid;
  disp_t disp;
  logic disp_queued;
  logic disp_stale_q;  // queue head was used up in its arrival cycle
  logic disp_waiting;  // a queued disposition waits for its packet
  disp_t disp_head;
  logic disp_push;
  logic disp_in_ready;
  logic disp_pop;
  logic [PktPtrW-1:0] undecided_q;  // reported packets without a disposition
  logic [PktPtrW-1:0] disp_count;

  assign disp_waiting = disp_queued && !disp_stale_q;
  assign disp_valid = disp_waiting || disp_valid_i;
  assign disp = disp_waiting ? disp_head : disp_i;
  assign disp_push = disp_valid_i;
  assign disp_pop = disp_stale_q || (head_done && disp_waiting);

  bfh_fifo #(
      .T    (disp_t),
      .Depth(Cfg.HoldPackets)
  ) u_disp_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (disp_push),
      .in_ready_o (disp_in_ready),
      .in_data_i  (disp_i),
      .out_valid_o(disp_queued),
      .out_ready_i(disp_pop),
      .out_data_o (disp_head),
      .count_o    (disp_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      undecided_q  <= '0;
      disp_stale_q <= 1'b0;
    end else begin
      disp_stale_q <= head_done && !disp_waiting;
      undecided_q  <= undecided_q + PktPtrW'(arb_valid_o && arb_ready_i) - PktPtrW'(disp_valid_i);
    end
  end

  // HEAD AND NEXT DESCRIPTORS
  // The descriptor after the head is read ahead, so a new head is in place
  // in the cycle the old one leaves.
  logic                head_loaded_q;
  logic                next_loaded_q;
  held_t               head_q;
  held_t               next_q;
  logic  [BlkCntW-1:0] next_blocks_q;
  logic                reading_q;
  logic  [PktPtrW-1:0] read_ptr_q;
  logic  [PktPtrW-1:0] next_ptr;
  logic  [PktPtrW-1:0] head_ptr_after;
  logic                read_to_head;
  logic                read_is_head;
  logic                read_is_next;

  assign next_ptr = head_ptr_q + 1'b1;
  assign head_ptr_after = head_ptr_q + PktPtrW'(head_done);

  // The head leaves on the late ready of deliver or the reorder writer, so
  // both outcomes are compared ahead and the leave only selects.
  assign read_is_head = (read_ptr_q == head_ptr_q);
  assign read_is_next = (read_ptr_q == next_ptr);
  assign read_to_head = head_done ? read_is_next : read_is_head;
  assign head_read_ptr = head_loaded_q ? next_ptr : head_ptr_q;
  assign head_want = !reading_q &&
      (head_loaded_q ? (!next_loaded_q && (next_ptr != start_ptr_q)) :
                       (head_ptr_q != start_ptr_q));
  assign head_issue = head_want && (!report_issue || desc_shared);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_loaded_q <= 1'b0;
      next_loaded_q <= 1'b0;
      reading_q     <= 1'b0;
      read_ptr_q    <= '0;
    end else begin
      reading_q <= head_issue;
      if (head_issue) read_ptr_q <= head_read_ptr;
      if (head_done) begin
        head_loaded_q <= next_loaded_q;
        next_loaded_q <= 1'b0;
      end
      if (reading_q && read_to_head) head_loaded_q <= 1'b1;
      if (reading_q && !read_to_head) next_loaded_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (head_done) begin
      head_q        <= next_q;
      head_blocks_q <= next_blocks_q;
    end
    if (reading_q && read_to_head) begin
      head_q        <= held_out;
      head_blocks_q <= blocks_of(held_out.text_bytes);
    end
    if (reading_q && !read_to_head) begin
      next_q        <= held_out;
      next_blocks_q <= blocks_of(held_out.text_bytes);
    end
  end

  // PLAINTEXT FETCH
  // Beats of the head packet are fetched as soon as they are written, also
  // before the disposition, into a small queue in front of the outputs. The
  // next packet's first beat is fetched in the cycle the head leaves.
  // A head beat that arrives when every earlier one is already queued
  // bypasses the RAM, because the plaintext of a short packet arrives after
  // its verdict. With the queue empty it goes straight to the outputs, and it
  // is queued unless it leaves at once.
  logic [  BlkCntW-1:0] fetch_cnt_q;
  logic                 fetch_pending_q;
  logic                 fetch_head;
  logic                 fetch_through;
  logic                 through_direct;  // written beat is the head's next to leave
  logic                 through_push;
  logic                 fetch_next;
  logic                 head_fetch_ok;  // a head beat can be fetched if the head stays
  logic                 next_fetch_ok;  // the next packet's first beat can be fetched
  logic [ BeatPtrW-1:0] next_beat;
  logic [ BeatPtrW-1:0] next_written;
  logic                 beat_valid;
  logic [    BeatW-1:0] beat_out;
  logic [FetchCntW-1:0] beat_count;
  logic                 beat_space;

  assign next_beat = head_beat_q + BeatPtrW'(head_blocks_q);
  assign head_fetch_ok = head_loaded_q && (fetch_cnt_q != head_blocks_q) &&
      (BeatPtrW'(fetch_cnt_q) < written) &&
      (32'(beat_count) + 32'(fetch_pending_q) < FetchDepth);
  assign fetch_head = head_fetch_ok && !head_done;
  // The head can leave in the cycle its last beat is written, so the next
  // packet's first beat counts as written only when the write pointer is past it.
  assign next_written = write_ptr_q - next_beat;
  assign next_fetch_ok = next_loaded_q && (next_blocks_q != '0) &&
      (next_written != '0) && !next_written[BeatPtrW-1];
  assign fetch_next = head_done && next_fetch_ok;
  assign fetch_through = beat_in && head_loaded_q && !fetch_pending_q &&
      (fetch_cnt_q != head_blocks_q) && (BeatPtrW'(fetch_cnt_q) == written) &&
      (32'(beat_count) < FetchDepth);
  assign through_direct = fetch_through && !beat_valid;
  assign through_push = fetch_through && !(through_direct && beat_pop);
  assign fetch_issue = head_done ? next_fetch_ok : head_fetch_ok;
  assign fetch_addr = head_done ? next_beat[BeatAddrW-1:0] :
      head_beat_q[BeatAddrW-1:0] + BeatAddrW'(fetch_cnt_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_cnt_q     <= '0;
      fetch_pending_q <= 1'b0;
    end else begin
      fetch_pending_q <= fetch_issue;
      if (head_done) fetch_cnt_q <= BlkCntW'(fetch_next);
      else if (fetch_head || fetch_through) fetch_cnt_q <= fetch_cnt_q + 1'b1;
    end
  end

  // Copies of fetch_pending_q for the queue input select
  (* keep *)
  logic [SelectCopies-1:0] fetch_select_q;
  logic [       BeatW-1:0] fetch_in;

  // The fetch flag also decides whether a written beat goes straight out.
  // Copies that synthesis keeps apart drive the wide data select, so the
  // flag itself stays lightly loaded.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_select_q <= '0;
    end else begin
      fetch_select_q <= {SelectCopies{fetch_issue}};
    end
  end

  for (genvar b = 0; b < BeatW; b++) begin : gen_fetch_bit
    assign fetch_in[b] = fetch_select_q[b/SelectBits] ? fetch_data[b] : beat_data[b];
  end

  bfh_fifo #(
      .T    (logic [BeatW-1:0]),
      .Depth(FetchDepth)
  ) u_beat_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (head_done),
      .in_valid_i (fetch_pending_q || through_push),
      .in_ready_o (beat_space),
      .in_data_i  (fetch_in),
      .out_valid_o(beat_valid),
      .out_ready_i(beat_pop),
      .out_data_o (beat_out),
      .count_o    (beat_count)
  );

  // HEAD PACKET OUT
  logic                    head_ready;
  logic                    empty_pkt;
  logic                    out_avail;
  logic      [  BeatW-1:0] out_beat;
  logic                    out_last;
  logic                    out_take;
  logic                    leave_src;  // head leaves if deliver takes this beat
  logic                    leave_store;  // head leaves if the reorder writer takes it
  logic      [BlkCntW-1:0] out_cnt_q;
  item_hdr_t               hdr;

  assign head_ready = head_loaded_q && disp_valid;
  assign empty_pkt = (head_blocks_q == '0);
  // A drop waits for the packet's last beat to be written, so the credits
  // it returns are never ahead of the writes.
  assign drop_go    = head_ready && (disp.action == DISP_DROP) &&
      (written >= BeatPtrW'(head_blocks_q));
  assign out_avail = head_ready && (empty_pkt || beat_valid || through_direct);
  assign out_beat = beat_valid ? beat_out : beat_data;
  assign out_last = empty_pkt || (out_cnt_q == head_blocks_q - 1'b1);

  always_comb begin
    hdr            = '0;
    hdr.kind       = KIND_DATA;
    hdr.line       = head_q.line;
    hdr.channel    = head_q.channel;
    hdr.seq        = head_q.seq;
    hdr.msg_count  = head_q.msg_count;
    hdr.text_bytes = head_q.text_bytes;
    hdr.time_stamp = head_q.time_stamp;
    hdr.ticket     = disp.ticket;
  end

  always_comb begin
    src_o          = '0;
    src_o.hdr      = hdr;
    src_o.data     = empty_pkt ? '0 : out_beat;
    src_o.first    = (out_cnt_q == '0);
    src_o.last     = out_last;
    src_o.rec_last = out_last;
  end

  always_comb begin
    store_o         = '0;
    store_o.handle  = disp.handle;
    store_o.channel = head_q.channel;
    store_o.hdr     = hdr;
    store_o.data    = empty_pkt ? '0 : out_beat;
    store_o.first   = (out_cnt_q == '0);
    store_o.last    = out_last;
    store_o.empty   = empty_pkt;
  end

  assign src_valid_o   = out_avail && (disp.action == DISP_DELIVER);
  assign store_valid_o = out_avail && (disp.action == DISP_STORE);
  assign out_take      = (src_valid_o && src_ready_i) || (store_valid_o && store_ready_i);
  assign beat_pop      = out_take && !empty_pkt;
  assign leave_src     = src_valid_o && out_last;
  assign leave_store   = store_valid_o && out_last;
  assign head_done     = drop_go || (leave_src && src_ready_i) || (leave_store && store_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_cnt_q <= '0;
    end else if (head_done) begin
      out_cnt_q <= '0;
    end else if (out_take) begin
      out_cnt_q <= out_cnt_q + 1'b1;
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
      credit_beats_q <= drop_go ? CreditW'(head_blocks_q) : CreditW'(beat_pop);
      credit_pkt_q   <= head_done;
    end
  end

  // The key epoch is only needed by the key store
  logic unused_fields;
  assign unused_fields  = ^{desc_i.epoch, disp_count, beat_space};

  assign credit_beats_o = credit_beats_q;
  assign credit_pkt_o   = credit_pkt_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [BeatPtrW-1:0] held_beats;
  logic [ PktPtrW-1:0] held_pkts;

  assign held_beats = write_ptr_q - release_ptr_q;
  assign held_pkts  = start_ptr_q - head_ptr_q;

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
  assert property (@(posedge clk_i) disable iff (!rst_ni) disp_valid_i |-> undecided_q != '0)
  else $error("bfh_verdict_buf: disposition without a reported verdict");
  assert property (@(posedge clk_i) disable iff (!rst_ni) disp_push |-> disp_in_ready)
  else $error("bfh_verdict_buf: disposition queue full");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   disp_stale_q |-> disp_count == PktPtrW'(1))
  else $error("bfh_verdict_buf: stale disposition behind others");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   head_ready |-> disp.pkt_id == head_ptr_q[PktAddrW-1:0])
  else $error("bfh_verdict_buf: disposition names another packet");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   src_valid_o && !src_ready_i |=> src_valid_o && $stable(
      src_o
  ))
  else $error("bfh_verdict_buf: deliver beat changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   store_valid_o && !store_ready_i |=> store_valid_o && $stable(
      store_o
  ))
  else $error("bfh_verdict_buf: store beat changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   head_ready && !drop_go && disp.action == DISP_DROP |->
                   written < BeatPtrW'(head_blocks_q))
  else $error("bfh_verdict_buf: drop held without reason");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   fetch_pending_q |-> beat_count < FetchCntW'(FetchDepth))
  else $error("bfh_verdict_buf: fetch queue overrun");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   fetch_select_q == {SelectCopies{fetch_pending_q}})
  else $error("bfh_verdict_buf: fetch select copies differ");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(fetch_through && fetch_head))
  else $error("bfh_verdict_buf: beat written through and fetched in one cycle");
  assert property (@(posedge clk_i) disable iff (!rst_ni) through_direct |-> beat_count == '0)
  else $error("bfh_verdict_buf: beat passed ahead of queued beats");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   reading_q |-> read_to_head || (read_ptr_q == head_ptr_after + 1'b1))
  else $error("bfh_verdict_buf: descriptor read outside the head window");
  assert property (@(posedge clk_i) disable iff (!rst_ni) next_loaded_q |-> head_loaded_q)
  else $error("bfh_verdict_buf: next descriptor without a head");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(drop_go && out_take))
  else $error("bfh_verdict_buf: drop and send in one cycle");
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_done |-> report_ptr != head_ptr_q)
  else $error("bfh_verdict_buf: packet left before its verdict was read");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   disp_valid_i |-> disp_i.action inside {DISP_DROP, DISP_DELIVER, DISP_STORE})
  else $error("bfh_verdict_buf: unknown disposition");
`endif

endmodule

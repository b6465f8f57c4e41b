// Plaintext hold of one line until the verdict and the disposition of each packet.
module bfh_verdict_buf #(
    parameter  bfh_pkg::bfh_cfg_t Cfg          = bfh_pkg::BfhCfgEnc,
    parameter  type               blk_t        = bfh_pkg::line_blk_t,
    parameter  type               desc_t       = bfh_pkg::pkt_desc_t,
    parameter  type               verdict_t    = bfh_pkg::arb_verdict_t,
    parameter  type               disp_t       = bfh_pkg::disp_t,
    parameter  type               src_beat_t   = bfh_pkg::src_beat_t,
    parameter  type               store_beat_t = bfh_pkg::store_beat_t,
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
    input logic verdict_valid_i,
    input logic verdict_pass_i,

    // Credits to the parser
    output logic [CreditW-1:0] credit_beats_o,
    output logic               credit_pkt_o,

    // Verdict report to seq_arb
    output logic     arb_valid_o,
    input  logic     arb_ready_i,
    output verdict_t arb_o,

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
  logic [ PktPtrW-1:0] verdict_ptr_q;
  logic [ PktPtrW-1:0] report_ptr_q;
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
      verdict_ptr_q <= '0;
      write_ptr_q   <= '0;
      head_ptr_q    <= '0;
      head_beat_q   <= '0;
      release_ptr_q <= '0;
    end else begin
      if (drop_go) release_ptr_q <= release_ptr_q + BeatPtrW'(head_blocks_q);
      else if (beat_pop) release_ptr_q <= release_ptr_q + 1'b1;
      if (start_in) start_ptr_q <= start_ptr_q + 1'b1;
      if (verdict_in) verdict_ptr_q <= verdict_ptr_q + 1'b1;
      if (beat_in) write_ptr_q <= write_ptr_q + 1'b1;
      if (head_done) begin
        head_ptr_q  <= head_ptr_q + 1'b1;
        head_beat_q <= head_beat_q + BeatPtrW'(head_blocks_q);
      end
    end
  end

  // PER-PACKET FLAGS
  logic pass_q[Cfg.HoldPackets];
  logic hit_q [Cfg.HoldPackets];

  always_ff @(posedge clk_i) begin
    if (start_in) hit_q[start_ptr_q[PktAddrW-1:0]] <= hit_in;
    if (verdict_in) pass_q[verdict_ptr_q[PktAddrW-1:0]] <= pass_in;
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
  logic  [PktAddrW-1:0] desc_raddr;
  logic  [ PktPtrW-1:0] head_read_ptr;

  always_comb begin
    held_in.line       = desc_i.line;
    held_in.channel    = desc_i.channel;
    held_in.seq        = desc_i.seq;
    held_in.msg_count  = desc_i.msg_count;
    held_in.text_bytes = desc_i.text_bytes;
    held_in.time_stamp = desc_i.time_stamp;
  end

  assign desc_raddr = report_issue ? report_ptr_q[PktAddrW-1:0] : head_read_ptr[PktAddrW-1:0];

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
  // A report is shown straight from the RAM output in its first cycle and
  // from a holding register after that, so the port is free again at once.
  logic     report_fresh_q;
  logic     report_held_q;
  logic     report_pass_q;
  logic     report_miss_q;
  verdict_t report_q;
  verdict_t report_now;
  logic     report_waiting;
  logic     report_free;

  always_comb begin
    report_now            = '0;
    report_now.line       = held_out.line;
    report_now.pass       = report_pass_q;
    report_now.key_miss   = report_miss_q;
    report_now.channel    = held_out.channel;
    report_now.seq        = held_out.seq;
    report_now.msg_count  = held_out.msg_count;
    report_now.text_bytes = held_out.text_bytes;
  end

  assign arb_valid_o    = report_fresh_q || report_held_q;
  assign arb_o          = report_held_q ? report_q : report_now;
  assign report_free    = !arb_valid_o || arb_ready_i;
  assign report_waiting = (report_ptr_q != verdict_ptr_q) || verdict_in;
  assign report_issue   = report_waiting && report_free;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_ptr_q   <= '0;
      report_fresh_q <= 1'b0;
      report_held_q  <= 1'b0;
    end else begin
      report_fresh_q <= report_issue;
      report_held_q  <= arb_valid_o && !arb_ready_i;
      if (report_issue) report_ptr_q <= report_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (report_issue) begin
      // A verdict that arrives this cycle bypasses its flag
      report_pass_q <= (report_ptr_q == verdict_ptr_q) ? pass_in :
          pass_q[report_ptr_q[PktAddrW-1:0]];
      report_miss_q <= !hit_q[report_ptr_q[PktAddrW-1:0]];
    end
    if (report_fresh_q && !arb_ready_i) report_q <= report_now;
  end

  // DISPOSITIONS
  logic disp_valid;
  disp_t disp;
  logic disp_in_ready;
  logic disp_pop;
  logic [PktPtrW-1:0] undecided_q;  // reported packets without a disposition
  logic [PktPtrW-1:0] disp_count;

  bfh_fifo #(
      .T    (disp_t),
      .Depth(Cfg.HoldPackets)
  ) u_disp_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (disp_valid_i),
      .in_ready_o (disp_in_ready),
      .in_data_i  (disp_i),
      .out_valid_o(disp_valid),
      .out_ready_i(disp_pop),
      .out_data_o (disp),
      .count_o    (disp_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      undecided_q <= '0;
    end else begin
      undecided_q <= undecided_q + PktPtrW'(arb_valid_o && arb_ready_i) - PktPtrW'(disp_valid_i);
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

  assign next_ptr = head_ptr_q + 1'b1;
  assign head_ptr_after = head_ptr_q + PktPtrW'(head_done);
  assign read_to_head = (read_ptr_q == head_ptr_after);
  assign head_read_ptr = head_loaded_q ? next_ptr : head_ptr_q;
  assign head_issue     = !reading_q && !report_issue &&
      (head_loaded_q ? (!next_loaded_q && (next_ptr != start_ptr_q)) :
                       (head_ptr_q != start_ptr_q));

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
  logic [  BlkCntW-1:0] fetch_cnt_q;
  logic                 fetch_pending_q;
  logic                 fetch_head;
  logic                 fetch_next;
  logic [ BeatPtrW-1:0] next_beat;
  logic                 beat_valid;
  logic [    BeatW-1:0] beat_out;
  logic [FetchCntW-1:0] beat_count;
  logic                 beat_space;

  assign next_beat = head_beat_q + BeatPtrW'(head_blocks_q);
  assign fetch_head  = head_loaded_q && !head_done && (fetch_cnt_q != head_blocks_q) &&
      (BeatPtrW'(fetch_cnt_q) < written) &&
      (32'(beat_count) + 32'(fetch_pending_q) < FetchDepth);
  assign fetch_next  = head_done && next_loaded_q && (next_blocks_q != '0) &&
      (write_ptr_q != next_beat);
  assign fetch_issue = fetch_head || fetch_next;
  assign fetch_addr  = fetch_next ? next_beat[BeatAddrW-1:0] :
      head_beat_q[BeatAddrW-1:0] + BeatAddrW'(fetch_cnt_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_cnt_q     <= '0;
      fetch_pending_q <= 1'b0;
    end else begin
      fetch_pending_q <= fetch_issue;
      if (head_done) fetch_cnt_q <= BlkCntW'(fetch_next);
      else if (fetch_head) fetch_cnt_q <= fetch_cnt_q + 1'b1;
    end
  end

  bfh_fifo #(
      .T    (logic [BeatW-1:0]),
      .Depth(FetchDepth)
  ) u_beat_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (head_done),
      .in_valid_i (fetch_pending_q),
      .in_ready_o (beat_space),
      .in_data_i  (fetch_data),
      .out_valid_o(beat_valid),
      .out_ready_i(beat_pop),
      .out_data_o (beat_out),
      .count_o    (beat_count)
  );

  // HEAD PACKET OUT
  logic                    head_ready;
  logic                    empty_pkt;
  logic                    out_avail;
  logic                    out_last;
  logic                    out_take;
  logic      [BlkCntW-1:0] out_cnt_q;
  item_hdr_t               hdr;

  assign head_ready = head_loaded_q && disp_valid;
  assign empty_pkt = (head_blocks_q == '0);
  // A drop waits for the packet's last beat to be written, so the credits
  // it returns are never ahead of the writes.
  assign drop_go    = head_ready && (disp.action == DISP_DROP) &&
      (written >= BeatPtrW'(head_blocks_q));
  assign out_avail = head_ready && (empty_pkt || beat_valid);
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
    src_o.data     = empty_pkt ? '0 : beat_out;
    src_o.first    = (out_cnt_q == '0);
    src_o.last     = out_last;
    src_o.rec_last = out_last;
  end

  always_comb begin
    store_o         = '0;
    store_o.handle  = disp.handle;
    store_o.channel = head_q.channel;
    store_o.hdr     = hdr;
    store_o.data    = empty_pkt ? '0 : beat_out;
    store_o.first   = (out_cnt_q == '0);
    store_o.last    = out_last;
    store_o.empty   = empty_pkt;
  end

  assign src_valid_o   = out_avail && (disp.action == DISP_DELIVER);
  assign store_valid_o = out_avail && (disp.action == DISP_STORE);
  assign out_take      = (src_valid_o && src_ready_i) || (store_valid_o && store_ready_i);
  assign beat_pop      = out_take && !empty_pkt;
  assign head_done     = drop_go || (out_take && out_last);
  assign disp_pop      = head_done;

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
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   verdict_in |-> verdict_ptr_q != start_ptr_q)
  else $error("bfh_verdict_buf: verdict without a packet");
  assert property (@(posedge clk_i) disable iff (!rst_ni) disp_valid_i |-> undecided_q != '0)
  else $error("bfh_verdict_buf: disposition without a reported verdict");
  assert property (@(posedge clk_i) disable iff (!rst_ni) disp_valid_i |-> disp_in_ready)
  else $error("bfh_verdict_buf: disposition queue full");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   arb_valid_o && !arb_ready_i |=> arb_valid_o && $stable(
      arb_o
  ))
  else $error("bfh_verdict_buf: verdict report changed while stalled");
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
                   reading_q |-> read_to_head || (read_ptr_q == head_ptr_after + 1'b1))
  else $error("bfh_verdict_buf: descriptor read outside the head window");
  assert property (@(posedge clk_i) disable iff (!rst_ni) next_loaded_q |-> head_loaded_q)
  else $error("bfh_verdict_buf: next descriptor without a head");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(drop_go && out_take))
  else $error("bfh_verdict_buf: drop and send in one cycle");
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_done |-> report_ptr_q != head_ptr_q)
  else $error("bfh_verdict_buf: packet left before its verdict was read");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   disp_valid_i |-> disp_i.action inside {DISP_DROP, DISP_DELIVER, DISP_STORE})
  else $error("bfh_verdict_buf: unknown disposition");
`endif

endmodule

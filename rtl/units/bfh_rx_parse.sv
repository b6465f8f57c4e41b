// Line parser: frame checks, flow lookup, descriptor and realigned text blocks.
module bfh_rx_parse #(
    parameter  bfh_pkg::bfh_cfg_t Cfg        = bfh_pkg::BfhCfgEnc,
    parameter  bfh_pkg::line_e    Line       = bfh_pkg::LINE_A,
    parameter  bit                ReplyMerge = 1'b0,
    parameter  type               flow_t     = bfh_pkg::flow_entry_t,
    parameter  type               endpoint_t = bfh_pkg::endpoint_t,
    parameter  type               key_req_t  = bfh_pkg::key_req_t,
    parameter  type               blk_t      = bfh_pkg::line_blk_t,
    parameter  type               desc_t     = bfh_pkg::pkt_desc_t,
    parameter  type               err_evt_t  = bfh_pkg::line_err_evt_t,
    localparam int unsigned       CreditW    = $clog2(Cfg.HoldBeats + 1)
) (
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic [bfh_pkg::TimeW-1:0] time_i,

    // Line MAC
    input  logic [bfh_pkg::BeatW-1:0] line_tdata_i,
    input  logic [bfh_pkg::KeepW-1:0] line_tkeep_i,
    input  logic                      line_tlast_i,
    input  logic                      line_tuser_i,
    input  logic                      line_tvalid_i,
    output logic                      line_tready_o,

    // Reply MAC, used when ReplyMerge is set
    input  logic [bfh_pkg::BeatW-1:0] reply_tdata_i,
    input  logic [bfh_pkg::KeepW-1:0] reply_tkeep_i,
    input  logic                      reply_tlast_i,
    input  logic                      reply_tuser_i,
    input  logic                      reply_tvalid_i,
    output logic                      reply_tready_o,

    // Configuration
    input flow_t                        flows_i      [Cfg.FlowEntries],
    input logic      [Cfg.Channels-1:0] chan_enable_i,
    input endpoint_t                    local_ep_i,

    // Key request
    output logic     key_req_valid_o,
    output key_req_t key_req_o,

    // Line stream
    output logic  blk_valid_o,
    output blk_t  blk_o,
    output desc_t desc_o,

    // Credits from the verdict buffer
    input logic [CreditW-1:0] credit_beats_i,
    input logic               credit_pkt_i,

    // Error counter events
    output logic     err_valid_o,
    output err_evt_t err_o
);

  import bfh_pkg::*;

  localparam int unsigned PktCreditW = $clog2(Cfg.HoldPackets + 1);
  localparam int unsigned BeatIdxW = 7;
  localparam int unsigned ByteCntW = 5;
  localparam logic [BeatIdxW-1:0] HdrBeat = BeatIdxW'(3);  // beat that ends the clear header
  localparam int unsigned TextOffset = 10;  // text start within a beat, untagged frames
  localparam int unsigned TextOffsetVlan = 14;

  typedef struct packed {
    logic [BeatW-1:0] data;
    logic [KeepW-1:0] keep;
    logic             last;
    logic             user;
    logic             from_reply;  // beat of the reply MAC
    logic [TimeW-1:0] time_stamp;
  } beat_t;

  typedef enum logic [1:0] {
    PH_HEAD = 2'd0,  // beats 0 to 3
    PH_BODY = 2'd1,  // text and tag beats of an accepted frame
    PH_TAIL = 2'd2,  // padding after the packet end
    PH_DROP = 2'd3   // rest of a refused frame
  } phase_e;

  function automatic logic [ByteCntW-1:0] keep_bytes(input logic [KeepW-1:0] keep);
    keep_bytes = '0;
    for (int unsigned i = 0; i < KeepW; i++) begin
      if (keep[i]) keep_bytes = ByteCntW'(i + 1);
    end
  endfunction

  function automatic logic [BeatW-1:0] window_at(input logic [2*BeatW-1:0] window,
                                                 input logic [ByteCntW-1:0] offset);
    window_at = '0;
    for (int unsigned i = 0; i <= KeepW; i++) begin
      if (offset == ByteCntW'(i)) window_at = window[2*BeatW-1-8*i-:BeatW];
    end
  endfunction

  function automatic logic [BeatW-1:0] keep_first(input logic [BeatW-1:0] block,
                                                  input logic [ByteCntW-1:0] count);
    for (int unsigned i = 0; i < KeepW; i++) begin
      keep_first[BeatW-1-8*i-:8] = (ByteCntW'(i) < count) ? block[BeatW-1-8*i-:8] : 8'h00;
    end
  endfunction

  function automatic logic [LineErrors-1:0] err_bit(input line_err_e cause);
    return LineErrors'(1) << cause;
  endfunction

  // INPUT AND MERGE
  logic                 in_valid;
  logic                 in_ready;
  beat_t                in_beat;
  logic                 take;
  logic  [   BeatW-1:0] din;
  logic  [ByteCntW-1:0] in_bytes;

  bfh_rx_merge #(
      .beat_t    (beat_t),
      .ReplyMerge(ReplyMerge)
  ) u_merge (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .time_i        (time_i),
      .line_tdata_i  (line_tdata_i),
      .line_tkeep_i  (line_tkeep_i),
      .line_tlast_i  (line_tlast_i),
      .line_tuser_i  (line_tuser_i),
      .line_tvalid_i (line_tvalid_i),
      .line_tready_o (line_tready_o),
      .reply_tdata_i (reply_tdata_i),
      .reply_tkeep_i (reply_tkeep_i),
      .reply_tlast_i (reply_tlast_i),
      .reply_tuser_i (reply_tuser_i),
      .reply_tvalid_i(reply_tvalid_i),
      .reply_tready_o(reply_tready_o),
      .out_valid_o   (in_valid),
      .out_ready_i   (in_ready),
      .out_beat_o    (in_beat)
  );

  assign take     = in_valid && in_ready;
  assign din      = in_beat.data;
  assign in_bytes = keep_bytes(in_beat.keep);

  // STATE
  phase_e                  phase_q;
  logic   [  BeatIdxW-1:0] beat_idx_q;
  logic   [   BlkCntW-1:0] text_left_q;
  logic   [   CreditW-1:0] beat_credit_q;
  logic   [PktCreditW-1:0] pkt_credit_q;
  logic   [   BlkCntW-1:0] fin_text_q;  // blocks still owed after the packet end
  logic                    fin_zero_q;  // owed blocks are filler
  logic                    fin_tag_q;
  logic                    fin_armed_q;  // frame end seen, tag may go
  logic                    fin_bad_q;
  logic   [     BeatW-1:0] tag_q;
  logic   [     BeatW-1:0] hist_q;  // previous beat of the frame

  logic                    head_beat;
  logic                    head_last_beat;
  logic                    body_beat;
  logic                    tail_beat;
  logic                    drop_beat;
  assign head_beat      = take && (phase_q == PH_HEAD) && (beat_idx_q != HdrBeat);
  assign head_last_beat = take && (phase_q == PH_HEAD) && (beat_idx_q == HdrBeat);
  assign body_beat      = take && (phase_q == PH_BODY);
  assign tail_beat      = take && (phase_q == PH_TAIL);
  assign drop_beat      = take && (phase_q == PH_DROP);

  // HEADER
  logic                     hdr_vlan;
  line_e                    hdr_line;
  logic      [   ChanW-1:0] hdr_channel;
  logic      [    LenW-1:0] hdr_text_bytes;
  logic      [ BlkCntW-1:0] hdr_text_blocks;
  logic      [ByteCntW-1:0] hdr_last_keep;
  logic      [BeatIdxW-1:0] hdr_end_beat;
  logic      [ByteCntW-1:0] hdr_end_bytes;
  logic      [   TimeW-1:0] hdr_time;
  logic      [  EpochW-1:0] epoch3;
  logic      [ MsgCntW-1:0] msg_count3;
  logic      [    SeqW-1:0] seq3;
  logic                     head_err;
  line_err_e                head_cause;

  logic                     start_go;
  logic                     start_short;  // accepted frame already ended short
  logic                     start_complete;  // accepted frame ended at its packet end

  bfh_rx_header #(
      .Cfg       (Cfg),
      .Line      (Line),
      .ReplyMerge(ReplyMerge),
      .beat_t    (beat_t),
      .flow_t    (flow_t),
      .endpoint_t(endpoint_t)
  ) u_header (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .head_beat_i  (head_beat),
      .beat_idx_i   (beat_idx_q),
      .beat_i       (in_beat),
      .bytes_i      (in_bytes),
      .flows_i      (flows_i),
      .chan_enable_i(chan_enable_i),
      .local_ep_i   (local_ep_i),
      .vlan_o       (hdr_vlan),
      .line_o       (hdr_line),
      .channel_o    (hdr_channel),
      .text_bytes_o (hdr_text_bytes),
      .text_blocks_o(hdr_text_blocks),
      .last_keep_o  (hdr_last_keep),
      .end_beat_o   (hdr_end_beat),
      .end_bytes_o  (hdr_end_bytes),
      .time_o       (hdr_time),
      .epoch_o      (epoch3),
      .msg_count_o  (msg_count3),
      .seq_o        (seq3),
      .head_err_o   (head_err),
      .head_cause_o (head_cause)
  );

  assign start_go = head_last_beat && !head_err;
  assign start_complete = in_beat.last && (hdr_end_beat == HdrBeat) && (in_bytes >= hdr_end_bytes);
  assign start_short = in_beat.last && !start_complete;

  // BODY BEATS
  logic body_at_end;
  logic body_short;
  logic body_text;

  assign body_at_end = (beat_idx_q == hdr_end_beat);
  assign body_short  = in_beat.last && (!body_at_end || (in_bytes < hdr_end_bytes));
  assign body_text   = body_beat && !body_short && (text_left_q != '0);

  // OWED BLOCKS AND TAG
  logic fin_text_go;
  logic fin_tag_go;

  assign fin_text_go = (fin_text_q != '0) && (beat_credit_q != '0);
  assign fin_tag_go  = fin_tag_q && fin_armed_q && (fin_text_q == '0);

  // CREDITS HELD AHEAD
  // The port skid buffer takes two beats ahead of the parser, so the parser
  // waits for credits two beats before a frame could end: the packet credit
  // and EndCredits beat credits at beat 1, and the last EndCredits blocks'
  // credits before the first beat among them. A frame's last beat waits for
  // all it owes. The port then never accepts a frame end whose records wait.
  localparam int unsigned EndCredits = 4;
  localparam logic [BeatIdxW-1:0] CreditBeat = BeatIdxW'(1);
  localparam int unsigned NeedW = (CreditW > BlkCntW) ? CreditW : BlkCntW;

  logic [BlkCntW-1:0] head_need;
  logic [BlkCntW-1:0] body_need;

  assign head_need = (in_beat.last || (hdr_text_blocks < BlkCntW'(EndCredits))) ?
      hdr_text_blocks : BlkCntW'(EndCredits);
  assign body_need = (in_beat.last || (text_left_q < BlkCntW'(EndCredits))) ?
      text_left_q : BlkCntW'(EndCredits);

  // START SPACING
  // A frame that ends in its header beat lets the next START follow four
  // cycles after its own, but the key store serves each line once in
  // KeyReadGap cycles, so the next header beat waits out the rest of the gap.
  // The clear build reads no keys and keeps the four cycles of the format.
  localparam int unsigned StartGap = (Cfg.Encrypted != 0) ? KeyReadGap : 32'(HdrBeat) + 1;
  localparam int unsigned StartWaitW = $clog2(StartGap);

  logic [StartWaitW-1:0] start_wait_q;  // cycles until a START may go
  logic                  start_free;

  assign start_free = (start_wait_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_wait_q <= '0;
    end else if (start_go) begin
      start_wait_q <= StartWaitW'(StartGap - 1);
    end else if (!start_free) begin
      start_wait_q <= start_wait_q - 1'b1;
    end
  end

  // READY
  always_comb begin
    unique case (phase_q)
      PH_HEAD: begin
        if (beat_idx_q == CreditBeat) begin
          in_ready = (pkt_credit_q != '0) && (NeedW'(beat_credit_q) >= NeedW'(EndCredits));
        end else if (beat_idx_q != HdrBeat) begin
          // The owed real block reads the history register, so the next
          // frame may only start in the cycle that sends it.
          in_ready = (fin_text_q == '0) || ((fin_text_q == BlkCntW'(1)) && fin_text_go);
        end else begin
          in_ready = (fin_text_q == '0) && !fin_tag_q && start_free &&
              (head_err || ((pkt_credit_q != '0) && (NeedW'(beat_credit_q) >= NeedW'(head_need))));
        end
      end
      PH_BODY: in_ready = (NeedW'(beat_credit_q) >= NeedW'(body_need));
      default: in_ready = 1'b1;
    endcase
  end

  // PHASE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q     <= PH_HEAD;
      beat_idx_q  <= '0;
      text_left_q <= '0;
    end else begin
      if (head_beat) begin
        beat_idx_q <= in_beat.last ? '0 : beat_idx_q + 1'b1;
      end
      if (head_last_beat) begin
        beat_idx_q <= beat_idx_q + 1'b1;
        if (head_err) begin
          phase_q <= in_beat.last ? PH_HEAD : PH_DROP;
          beat_idx_q <= '0;
        end else if (in_beat.last) begin
          beat_idx_q <= '0;
        end else if (hdr_end_beat == HdrBeat) begin
          phase_q <= PH_TAIL;
        end else begin
          phase_q <= PH_BODY;
          text_left_q <= hdr_text_blocks;
        end
      end
      if (body_beat) begin
        beat_idx_q <= beat_idx_q + 1'b1;
        if (body_text) text_left_q <= text_left_q - 1'b1;
        if (body_short || (body_at_end && in_beat.last)) begin
          phase_q <= PH_HEAD;
          beat_idx_q <= '0;
        end else if (body_at_end) begin
          phase_q <= PH_TAIL;
        end
      end
      if ((tail_beat || drop_beat) && in_beat.last) begin
        phase_q <= PH_HEAD;
        beat_idx_q <= '0;
      end
    end
  end

  // FRAME END
  logic [BlkCntW-1:0] body_left_next;
  assign body_left_next = text_left_q - BlkCntW'(body_text);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fin_text_q  <= '0;
      fin_zero_q  <= 1'b0;
      fin_tag_q   <= 1'b0;
      fin_armed_q <= 1'b0;
      fin_bad_q   <= 1'b0;
    end else begin
      if (fin_text_go) fin_text_q <= fin_text_q - 1'b1;
      if (fin_tag_go) begin
        fin_tag_q   <= 1'b0;
        fin_armed_q <= 1'b0;
      end
      if (start_go && in_beat.last) begin
        fin_text_q  <= hdr_text_blocks;
        fin_zero_q  <= start_short;
        fin_tag_q   <= 1'b1;
        fin_armed_q <= 1'b1;
        fin_bad_q   <= start_short || in_beat.user;
      end else if (start_go && (hdr_end_beat == HdrBeat)) begin
        fin_text_q  <= hdr_text_blocks;
        fin_zero_q  <= 1'b0;
        fin_tag_q   <= 1'b1;
        fin_armed_q <= 1'b0;
        fin_bad_q   <= 1'b0;
      end
      if (body_beat && body_short) begin
        fin_text_q  <= text_left_q;
        fin_zero_q  <= 1'b1;
        fin_tag_q   <= 1'b1;
        fin_armed_q <= 1'b1;
        fin_bad_q   <= 1'b1;
      end else if (body_beat && body_at_end) begin
        fin_text_q  <= body_left_next;
        fin_zero_q  <= 1'b0;
        fin_tag_q   <= 1'b1;
        fin_armed_q <= in_beat.last;
        fin_bad_q   <= in_beat.last && in_beat.user;
      end
      if (tail_beat && in_beat.last) begin
        fin_armed_q <= 1'b1;
        fin_bad_q   <= in_beat.user;
      end
    end
  end

  // BEAT HISTORY AND TAG
  always_ff @(posedge clk_i) begin
    if (head_beat || head_last_beat || body_beat) begin
      hist_q <= din;
    end
    if (body_beat && body_at_end) begin
      tag_q <= (Cfg.Encrypted != 0) ? window_at({hist_q, din}, hdr_end_bytes) : '0;
    end
  end

  // CREDITS
  logic text_go;
  assign text_go = body_text || fin_text_go;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_credit_q <= CreditW'(Cfg.HoldBeats);
      pkt_credit_q  <= PktCreditW'(Cfg.HoldPackets);
    end else begin
      beat_credit_q <= beat_credit_q + credit_beats_i - CreditW'(text_go);
      pkt_credit_q  <= pkt_credit_q + PktCreditW'(credit_pkt_i) - PktCreditW'(start_go);
    end
  end

  // RECORDS
  // Every record is decided in the cycle of its beat and leaves two cycles
  // later, which puts START exactly KeyLatency cycles after its key request.
  logic              rec_valid;
  blk_t              rec;
  logic  [BeatW-1:0] rec_block;
  logic              stage_valid_q;
  blk_t              stage_q;
  logic              blk_valid_q;
  blk_t              blk_q;
  desc_t             desc_q;

  assign rec_valid = start_go || body_text || fin_text_go || fin_tag_go;

  always_comb begin
    rec_block = window_at(
      {
        hist_q, (fin_text_go ? {BeatW{1'b0}} : din)
      },
      hdr_vlan ? ByteCntW'(TextOffsetVlan) : ByteCntW'(TextOffset)
    );
    rec = '0;
    if (start_go) begin
      rec.kind = BLK_START;
      rec.data = rec_block;
    end else if (fin_tag_go) begin
      rec.kind = BLK_TAG;
      rec.data = (fin_zero_q || (Cfg.Encrypted == 0)) ? '0 : tag_q;
      rec.bad  = fin_bad_q;
    end else if (fin_text_go) begin
      rec.kind = BLK_TEXT;
      rec.data = fin_zero_q ? '0 : keep_first(rec_block, hdr_last_keep);
    end else begin
      rec.kind = BLK_TEXT;
      rec.data =
          keep_first(rec_block, (text_left_q == BlkCntW'(1)) ? hdr_last_keep : ByteCntW'(KeepW));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
      blk_valid_q   <= 1'b0;
    end else begin
      stage_valid_q <= rec_valid;
      blk_valid_q   <= stage_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rec_valid) stage_q <= rec;
    if (stage_valid_q) blk_q <= stage_q;
  end

  // DESCRIPTOR AND KEY REQUEST
  always_ff @(posedge clk_i) begin
    if (start_go) begin
      desc_q.line       <= hdr_line;
      desc_q.channel    <= hdr_channel;
      desc_q.epoch      <= epoch3;
      desc_q.seq        <= seq3;
      desc_q.msg_count  <= msg_count3;
      desc_q.text_bytes <= hdr_text_bytes;
      desc_q.time_stamp <= hdr_time;
    end
  end

  always_comb begin
    key_req_o = '0;
    key_req_o.channel = hdr_channel;
    key_req_o.epoch = epoch3;
  end

  assign key_req_valid_o = start_go && (Cfg.Encrypted != 0);
  assign blk_valid_o = blk_valid_q;
  assign blk_o = blk_q;
  assign desc_o = desc_q;

  // ERROR EVENTS
  logic      err_valid_q;
  err_evt_t  err_q;
  logic      err_now;
  line_err_e err_cause;
  line_e     err_line;

  always_comb begin
    err_now   = 1'b0;
    err_cause = LERR_RUNT;
    err_line  = hdr_line;
    if (head_beat && in_beat.last) begin
      err_now   = 1'b1;
      err_cause = in_beat.user ? LERR_MAC_ERROR : LERR_RUNT;
      err_line  = in_beat.from_reply ? LINE_R : Line;
    end else if (head_last_beat && head_err) begin
      err_now   = 1'b1;
      err_cause = head_cause;
    end else if (head_last_beat && in_beat.last && (start_short || in_beat.user)) begin
      err_now   = 1'b1;
      err_cause = in_beat.user ? LERR_MAC_ERROR : LERR_TRUNCATED;
    end else if (body_beat && body_short) begin
      err_now   = 1'b1;
      err_cause = in_beat.user ? LERR_MAC_ERROR : LERR_TRUNCATED;
    end else if (((body_beat && body_at_end) || tail_beat) && in_beat.last && in_beat.user) begin
      err_now   = 1'b1;
      err_cause = LERR_MAC_ERROR;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
    end else begin
      err_valid_q <= err_now;
    end
  end

  always_ff @(posedge clk_i) begin
    if (err_now) begin
      err_q.line <= err_line;
      err_q.inc  <= err_bit(err_cause);
    end
  end

  assign err_valid_o = err_valid_q;
  assign err_o = err_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [BlkCntW:0] assert_text_q;  // TEXT records since the last START

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      assert_text_q <= '0;
    end else if (blk_valid_o && blk_o.kind == BLK_START) begin
      assert_text_q <= '0;
    end else if (blk_valid_o && blk_o.kind == BLK_TEXT) begin
      assert_text_q <= assert_text_q + 1'b1;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {start_go, body_text, fin_text_go, fin_tag_go}
  ))
  else $error("bfh_rx_parse: two records in one cycle");
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_credit_q <= CreditW'(Cfg.HoldBeats))
  else $error("bfh_rx_parse: beat credits over capacity");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pkt_credit_q <= PktCreditW'(Cfg.HoldPackets))
  else $error("bfh_rx_parse: packet credits over capacity");
  assert property (@(posedge clk_i) disable iff (!rst_ni) text_go |-> beat_credit_q != '0)
  else $error("bfh_rx_parse: TEXT without a beat credit");
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_go |-> pkt_credit_q != '0)
  else $error("bfh_rx_parse: START without a packet credit");
  assert property (@(posedge clk_i) disable iff (!rst_ni) fin_text_q != '0 |-> beat_credit_q != '0)
  else $error("bfh_rx_parse: owed block waits for a credit");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   start_go |-> ##2 blk_valid_o && blk_o.kind == BLK_START)
  else $error("bfh_rx_parse: START not two cycles after the key request");
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_go |=> !start_go [* 3])
  else $error("bfh_rx_parse: descriptor register overwritten before use");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   key_req_valid_o |=> !key_req_valid_o [* (KeyReadGap - 1)])
  else $error("bfh_rx_parse: key requests closer than %0d cycles", KeyReadGap);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   start_go |-> (fin_text_q == '0) && !fin_tag_q)
  else $error("bfh_rx_parse: START before the previous packet ended");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   blk_valid_o && blk_o.kind == BLK_TAG |->
                   assert_text_q == (BlkCntW + 1)'((32'(desc_o.text_bytes) + 15) >> 4))
  else $error("bfh_rx_parse: TEXT count differs from the descriptor");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   err_now && err_cause == LERR_NOT_REPLY |-> err_line == LINE_R)
  else $error("bfh_rx_parse: NOT_REPLY counted outside line R");
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_go && in_beat.from_reply |->
                   hdr_line == LINE_R)
  else $error("bfh_rx_parse: a frame of the reply MAC announced outside line R");
  assert property (@(posedge clk_i) disable iff (!rst_ni) body_beat |-> beat_idx_q <= hdr_end_beat)
  else $error("bfh_rx_parse: body beat past the packet end");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   body_beat && body_at_end && !body_short |-> body_left_next <= BlkCntW'(1))
  else $error("bfh_rx_parse: more than one block owed at the packet end");
`endif

endmodule

// Header fields of a line parser, from the first four beats of a frame, and the frame's header decision.
module bfh_rx_header #(
    parameter  bfh_pkg::bfh_cfg_t Cfg        = bfh_pkg::BfhCfgEnc,
    parameter  bfh_pkg::line_e    Line       = bfh_pkg::LINE_A,
    parameter  bit                ReplyMerge = 1'b0,
    // Beat record of bfh_rx_parse
    parameter  type               beat_t     = logic,
    parameter  type               flow_t     = bfh_pkg::flow_entry_t,
    parameter  type               endpoint_t = bfh_pkg::endpoint_t,
    localparam int unsigned       BeatIdxW   = 7,
    localparam int unsigned       ByteCntW   = 5
) (
    input logic clk_i,
    input logic rst_ni,

    // Beat taken by the parser
    input logic                 head_beat_i,  // one of the first three beats
    input logic  [BeatIdxW-1:0] beat_idx_i,
    input beat_t                beat_i,
    input logic  [ByteCntW-1:0] bytes_i,

    // Configuration
    input flow_t                        flows_i      [Cfg.FlowEntries],
    input logic      [Cfg.Channels-1:0] chan_enable_i,
    input endpoint_t                    local_ep_i,

    // Fields for the rest of the frame
    output logic                                  vlan_o,
    output bfh_pkg::line_e                        line_o,
    output logic           [  bfh_pkg::ChanW-1:0] channel_o,
    output logic           [   bfh_pkg::LenW-1:0] text_bytes_o,
    output logic           [bfh_pkg::BlkCntW-1:0] text_blocks_o,
    output logic           [        ByteCntW-1:0] last_keep_o,
    output logic           [        BeatIdxW-1:0] end_beat_o,
    output logic           [        ByteCntW-1:0] end_bytes_o,
    output logic           [  bfh_pkg::TimeW-1:0] time_o,

    // Fields of the last header beat and the decision on it
    output logic               [ bfh_pkg::EpochW-1:0] epoch_o,
    output logic               [bfh_pkg::MsgCntW-1:0] msg_count_o,
    output logic               [   bfh_pkg::SeqW-1:0] seq_o,
    output logic                                      head_err_o,
    output bfh_pkg::line_err_e                        head_cause_o
);

  import bfh_pkg::*;

  localparam int unsigned CsumW = 20;
  localparam int unsigned OverheadBytes = 8 + ClearHdrBytes + (Cfg.Encrypted != 0 ? TagBytes : 0);
  localparam logic [7:0] HdrVersion = (Cfg.Encrypted != 0) ? HdrVersionEnc : HdrVersionClear;
  localparam logic [7:0] IpVersionIhl = 8'h45;
  localparam logic [15:0] FragMask = 16'h3fff;  // MF and fragment offset
  localparam logic [15:0] IpHdrBytes = 16'd20;
  localparam logic [15:0] PktEndBase = 16'd33;  // last byte of a packet is base + UDP length
  localparam int unsigned TextOffset = 10;  // text start within a beat, untagged frames
  localparam int unsigned TextOffsetVlan = 14;

  function automatic logic [7:0] byte_at(input logic [BeatW-1:0] beat, input int unsigned index);
    return beat[BeatW-1-8*index-:8];
  endfunction

  function automatic logic [15:0] word_at(input logic [BeatW-1:0] beat, input int unsigned index);
    return {byte_at(beat, index), byte_at(beat, index + 1)};
  endfunction

  // BEAT
  // The keep bits arrive counted in bytes_i.
  /* verilator lint_off UNUSEDSIGNAL */
  beat_t                in_beat;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  [   BeatW-1:0] din;
  logic  [ByteCntW-1:0] in_bytes;
  logic                 head_beat;
  logic  [BeatIdxW-1:0] beat_idx_q;

  assign in_beat    = beat_i;
  assign din        = in_beat.data;
  assign in_bytes   = bytes_i;
  assign head_beat  = head_beat_i;
  assign beat_idx_q = beat_idx_i;

  // Header fields, written by the beat that carries them
  logic                 vlan_q;
  logic                 format_err_q;
  logic  [   CsumW-1:0] csum_acc_q;
  logic  [   CsumW-1:0] csum_total_q;
  logic  [        15:0] total_len_q;
  logic  [        15:0] group_hi_q;
  logic                 reply_q;
  logic                 not_reply_q;  // reply MAC frame that is not a reply
  line_e                line_q;
  logic  [         7:0] channel_q;
  logic                 channel_range_q;
  logic                 channel_enabled_q;
  logic                 version_ok_q;
  logic                 length_short_q;
  logic                 length_long_q;
  logic                 length_mismatch_q;
  logic  [  EpochW-1:0] epoch_q;
  logic  [ MsgCntW-1:0] msg_count_q;
  logic  [    LenW-1:0] text_bytes_q;
  logic  [ BlkCntW-1:0] text_blocks_q;
  logic  [ByteCntW-1:0] last_keep_q;
  logic  [BeatIdxW-1:0] end_beat_q;
  logic  [ByteCntW-1:0] end_bytes_q;
  logic  [   TimeW-1:0] time_q;

  // BEAT 0 FIELDS
  logic                 vlan_now;
  logic                 format_err0;
  logic  [        15:0] csum_word0;

  assign vlan_now = (word_at(din, 12) == EtherTypeVlan);
  assign format_err0 = !vlan_now && ((word_at(
      din, 12
  ) != EtherTypeIpv4) || (byte_at(
      din, 14
  ) != IpVersionIhl));
  assign csum_word0 = vlan_now ? 16'h0000 : word_at(din, 14);

  // BEAT 1 FIELDS
  logic [     15:0] total_len1;
  logic [     15:0] frag1;
  logic [      7:0] proto1;
  logic             format_err1;
  logic [CsumW-1:0] csum_sum1;

  assign total_len1 = vlan_q ? word_at(din, 4) : word_at(din, 0);
  assign frag1 = vlan_q ? word_at(din, 8) : word_at(din, 4);
  assign proto1 = vlan_q ? byte_at(din, 11) : byte_at(din, 7);
  assign format_err1 = (vlan_q && ((word_at(
      din, 0
  ) != EtherTypeIpv4) || (byte_at(
      din, 2
  ) != IpVersionIhl))) || ((frag1 & FragMask) != 16'h0000) || (proto1 != IpProtoUdp);

  always_comb begin
    csum_sum1 = csum_acc_q;
    for (int unsigned w = 0; w < KeepW / 2; w++) begin
      if (w != 0 || !vlan_q) csum_sum1 = csum_sum1 + CsumW'(word_at(din, 2 * w));
    end
  end

  // BEAT 2 FIELDS
  logic [     31:0] group2;
  logic [     15:0] port2;
  logic [     15:0] udp_len2;
  logic [      7:0] version2;
  logic [      7:0] channel2;
  logic             reply2;
  logic             channel_range2;
  logic             channel_enabled2;
  logic             from_reply2;
  logic             length_short2;
  logic             length_long2;
  logic             length_mismatch2;
  logic [     15:0] text_bytes2;
  logic [     15:0] last_byte2;
  logic [      3:0] last_rem2;  // bytes in the last text block, less one
  logic [CsumW-1:0] csum_sum2;

  assign group2 = vlan_q ? {word_at(din, 2), word_at(din, 4)} : {group_hi_q, word_at(din, 0)};
  assign port2 = vlan_q ? word_at(din, 8) : word_at(din, 4);
  assign udp_len2 = vlan_q ? word_at(din, 10) : word_at(din, 6);
  assign version2 = vlan_q ? byte_at(din, 14) : byte_at(din, 10);
  assign channel2 = vlan_q ? byte_at(din, 15) : byte_at(din, 11);
  assign reply2 = ReplyMerge && (group2 == local_ep_i.ip) && (port2 == local_ep_i.port);
  assign from_reply2 = ReplyMerge && in_beat.from_reply;
  assign channel_range2 = (channel2 < 8'(Cfg.Channels));

  always_comb begin
    channel_enabled2 = 1'b0;
    for (int unsigned c = 0; c < Cfg.Channels; c++) begin
      if (channel2 == 8'(c)) channel_enabled2 = chan_enable_i[c];
    end
  end

  assign length_mismatch2 = (udp_len2 != total_len_q - IpHdrBytes);
  assign length_short2 = (udp_len2 < 16'(OverheadBytes));
  assign length_long2 = (udp_len2 > 16'(OverheadBytes + MaxTextBytes));
  assign text_bytes2 = udp_len2 - 16'(OverheadBytes);
  assign last_rem2 = text_bytes2[3:0] - 4'd1;
  assign last_byte2 = udp_len2 + PktEndBase + (vlan_q ? 16'd4 : 16'd0);
  assign csum_sum2 = csum_acc_q + CsumW'(word_at(
      din, 0
  )) + (vlan_q ? CsumW'(word_at(
      din, 2
  )) + CsumW'(word_at(
      din, 4
  )) : CsumW'(0));

  logic flow_hit;
  logic flow_channel_ok;

  bfh_rx_flow #(
      .Cfg   (Cfg),
      .flow_t(flow_t)
  ) u_flow (
      .clk_i       (clk_i),
      .capture_i   (head_beat && (beat_idx_q == BeatIdxW'(2))),
      .group_i     (group2),
      .port_i      (port2),
      .channel_i   (channel2),
      .flows_i     (flows_i),
      .hit_o       (flow_hit),
      .channel_ok_o(flow_channel_ok)
  );

  // HEADER REGISTERS
  always_ff @(posedge clk_i) begin
    if (head_beat) begin
      unique case (beat_idx_q[1:0])
        2'd0: begin
          vlan_q       <= vlan_now;
          format_err_q <= format_err0;
          csum_acc_q   <= CsumW'(csum_word0);
          time_q       <= in_beat.time_stamp;
        end
        2'd1: begin
          format_err_q <= format_err_q || format_err1;
          csum_acc_q   <= csum_sum1;
          total_len_q  <= total_len1;
          group_hi_q   <= word_at(din, 14);
        end
        default: begin
          csum_total_q      <= csum_sum2;
          reply_q           <= reply2;
          not_reply_q       <= from_reply2 && !reply2;
          line_q            <= (reply2 || from_reply2) ? LINE_R : Line;
          channel_q         <= channel2;
          channel_range_q   <= channel_range2;
          channel_enabled_q <= channel_range2 && channel_enabled2;
          version_ok_q      <= (version2 == HdrVersion);
          length_short_q    <= length_short2;
          length_long_q     <= length_long2;
          length_mismatch_q <= length_mismatch2;
          epoch_q           <= byte_at(din, 12);
          msg_count_q       <= word_at(din, 14);
          text_bytes_q      <= LenW'(text_bytes2);
          text_blocks_q     <= BlkCntW'((text_bytes2 + 16'd15) >> 4);
          last_keep_q       <= ByteCntW'(last_rem2) + ByteCntW'(1);
          end_beat_q        <= BeatIdxW'(last_byte2 >> 4);
          end_bytes_q       <= ByteCntW'(last_byte2[3:0]) + ByteCntW'(1);
        end
      endcase
    end
  end

  // HEADER DECISION
  logic                    head_err;
  line_err_e               head_cause;
  logic      [ EpochW-1:0] epoch3;
  logic      [MsgCntW-1:0] msg_count3;
  logic      [   SeqW-1:0] seq3;

  // The folded sum low + high is 0xffff exactly when low is the complement
  // of high, so the fold needs no adder.
  logic                    csum_ok;
  assign csum_ok = csum_total_q[15:0] == ~16'(csum_total_q[CsumW-1:16]);

  always_comb begin
    head_err   = 1'b1;
    head_cause = LERR_RUNT;
    // A MAC error drops the frame here only when the frame ends inside the
    // clear header. A frame that completes its header is announced, and its
    // MAC error fails the packet like one on any later beat.
    if (in_beat.last && (in_bytes < (vlan_q ? ByteCntW'(TextOffsetVlan) :
                                              ByteCntW'(TextOffset)))) begin
      head_cause = in_beat.user ? LERR_MAC_ERROR : LERR_RUNT;
    end else if (format_err_q || length_mismatch_q) begin
      head_cause = LERR_IP_FORMAT;
    end else if (!csum_ok) begin
      head_cause = LERR_CHECKSUM;
    end else if ((Cfg.Encrypted == 0) && length_short_q) begin
      // The clear build's lower bound is the end of the clear header, so a
      // shorter UDP length leaves part of the header outside the packet.
      head_cause = LERR_RUNT;
    end else if (not_reply_q) begin
      head_cause = LERR_NOT_REPLY;
    end else if (!channel_range_q || (!reply_q && !(flow_hit && flow_channel_ok))) begin
      head_cause = LERR_NO_FLOW;
    end else if (!channel_enabled_q) begin
      head_cause = LERR_DISABLED;
    end else if (!version_ok_q) begin
      head_cause = LERR_VERSION;
    end else if (length_short_q || length_long_q) begin
      head_cause = LERR_TOO_LONG;
    end else begin
      head_err = 1'b0;
    end
  end

  assign epoch3        = vlan_q ? byte_at(din, 0) : epoch_q;
  assign msg_count3    = vlan_q ? word_at(din, 2) : msg_count_q;
  assign seq3          = vlan_q ? din[BeatW-1-8*6-:SeqW] : din[BeatW-1-8*2-:SeqW];

  // OUTPUTS
  assign vlan_o        = vlan_q;
  assign line_o        = line_q;
  assign channel_o     = channel_q[ChanW-1:0];
  assign text_bytes_o  = text_bytes_q;
  assign text_blocks_o = text_blocks_q;
  assign last_keep_o   = last_keep_q;
  assign end_beat_o    = end_beat_q;
  assign end_bytes_o   = end_bytes_q;
  assign time_o        = time_q;
  assign epoch_o       = epoch3;
  assign msg_count_o   = msg_count3;
  assign seq_o         = seq3;
  assign head_err_o    = head_err;
  assign head_cause_o  = head_cause;

  // Only the address and port of the local endpoint are compared
  logic unused_config;
  assign unused_config = ^{local_ep_i, channel_q};

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_beat |-> beat_idx_q < BeatIdxW'(3))
  else $error("bfh_rx_header: header beat past the clear header");
`endif

endmodule

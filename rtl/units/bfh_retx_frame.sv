// Request frame builder and transmitter on the request AXI4-Stream port.
module bfh_retx_frame #(
    parameter bfh_pkg::bfh_cfg_t Cfg    = bfh_pkg::BfhCfgEnc,
    parameter type               regs_t = bfh_pkg::bfh_regs_t
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    // Only the two endpoints of the registers are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  regs_t                            regs_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                             start_i,
    input  logic  [$clog2(Cfg.Channels)-1:0] channel_i,
    input  logic  [        Cfg.SeqWidth-1:0] lo_i,
    input  logic  [                    15:0] count_i,
    output logic                             busy_o,
    output logic                             sent_o,
    output logic                             tx_tvalid_o,
    input  logic                             tx_tready_i,
    output logic  [      bfh_pkg::BeatW-1:0] tx_tdata_o,
    output logic  [      bfh_pkg::KeepW-1:0] tx_tkeep_o,
    output logic                             tx_tlast_o
);

  import bfh_pkg::*;

  localparam int unsigned ChanBits = $clog2(Cfg.Channels);
  localparam int unsigned SeqBits = Cfg.SeqWidth;
  localparam int unsigned Beats = 4;
  localparam int unsigned FrameBytes = Beats * KeepW;
  localparam int unsigned VlanBytes = 4;
  localparam int unsigned BaseBytes = 58;  // frame without a VLAN tag
  localparam logic [15:0] IpTotalLength = 16'd44;
  localparam logic [15:0] IpFlagsDf = 16'h4000;
  localparam logic [7:0] IpTtl = 8'd64;
  localparam logic [15:0] UdpLength = 16'd24;
  localparam logic [KeepW-1:0] LastKeep = KeepW'((1 << (BaseBytes - 3 * KeepW)) - 1);
  localparam logic [KeepW-1:0] LastKeepVlan = KeepW'((1 << (BaseBytes + VlanBytes - 3 * KeepW)) - 1);

  typedef logic [7:0] byte_t;

  // HEADER CHECKSUM
  // The checksum covers only template fields, so it is kept up to date from
  // the registers in two stages and is ready long before any frame starts.
  logic [18:0] sum_q;
  logic [15:0] checksum_q;
  logic [16:0] fold_once;
  logic [15:0] fold_twice;

  assign fold_once  = 17'(sum_q[15:0]) + 17'(sum_q[18:16]);
  assign fold_twice = fold_once[15:0] + 16'(fold_once[16]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_q      <= '0;
      checksum_q <= '0;
    end else begin
      sum_q <= 19'({8'h45, 8'h00}) + 19'(IpTotalLength) + 19'(IpFlagsDf) + 19'({IpTtl, IpProtoUdp}) +
          19'(regs_i.local_ep.ip[31:16]) + 19'(regs_i.local_ep.ip[15:0]) +
          19'(regs_i.server_ep.ip[31:16]) + 19'(regs_i.server_ep.ip[15:0]);
      checksum_q <= ~fold_twice;
    end
  end

  // FRAME BYTES
  logic  [ChanBits-1:0] channel_q;
  logic  [ SeqBits-1:0] lo_q;
  logic  [        15:0] count_q;
  byte_t                frame     [FrameBytes];
  byte_t                body      [FrameBytes];
  logic                 vlan;

  assign vlan = regs_i.server_ep.vlan_en;

  always_comb begin
    for (int i = 0; i < FrameBytes; i++) begin
      body[i] = 8'h00;
    end

    // ethertype onwards, as without a tag
    body[0]  = EtherTypeIpv4[15:8];
    body[1]  = EtherTypeIpv4[7:0];
    body[2]  = 8'h45;
    body[3]  = 8'h00;
    body[4]  = IpTotalLength[15:8];
    body[5]  = IpTotalLength[7:0];
    body[8]  = IpFlagsDf[15:8];
    body[9]  = IpFlagsDf[7:0];
    body[10] = IpTtl;
    body[11] = IpProtoUdp;
    body[12] = checksum_q[15:8];
    body[13] = checksum_q[7:0];
    for (int i = 0; i < 4; i++) begin
      body[14+i] = regs_i.local_ep.ip[31-8*i-:8];
      body[18+i] = regs_i.server_ep.ip[31-8*i-:8];
    end
    body[22] = regs_i.local_ep.port[15:8];
    body[23] = regs_i.local_ep.port[7:0];
    body[24] = regs_i.server_ep.port[15:8];
    body[25] = regs_i.server_ep.port[7:0];
    body[26] = UdpLength[15:8];
    body[27] = UdpLength[7:0];

    // request payload
    body[30] = ReqVersion;
    body[31] = 8'(channel_q);
    body[32] = count_q[15:8];
    body[33] = count_q[7:0];
    for (int i = 0; i < 8; i++) begin
      body[38+i] = 8'(lo_q >> (8 * (7 - i)));
    end

    // addresses, then the tag when enabled
    for (int i = 0; i < 6; i++) begin
      frame[i]   = regs_i.server_ep.mac[47-8*i-:8];
      frame[6+i] = regs_i.local_ep.mac[47-8*i-:8];
    end
    if (vlan) begin
      frame[12] = EtherTypeVlan[15:8];
      frame[13] = EtherTypeVlan[7:0];
      frame[14] = regs_i.server_ep.vlan_tci[15:8];
      frame[15] = regs_i.server_ep.vlan_tci[7:0];
      for (int i = 16; i < FrameBytes; i++) begin
        frame[i] = body[i-16];
      end
    end else begin
      for (int i = 12; i < FrameBytes; i++) begin
        frame[i] = body[i-12];
      end
    end
  end

  // TRANSMIT
  // Beat 0 holds only template bytes, so it is loaded in the start cycle
  // while the request fields are still being latched.
  logic             active_q;
  logic [      1:0] beat_q;  // next beat to load
  logic             loading_q;  // beats left to load
  logic             tvalid_q;
  logic [BeatW-1:0] tdata_q;
  logic [KeepW-1:0] tkeep_q;
  logic             tlast_q;
  logic             out_free;
  logic [BeatW-1:0] beat_data;
  logic [      1:0] beat_sel;

  assign out_free = !tvalid_q || tx_tready_i;
  assign beat_sel = start_i ? 2'd0 : beat_q;

  always_comb begin
    for (int i = 0; i < KeepW; i++) begin
      beat_data[8*i+:8] = frame[KeepW*int'(beat_sel)+i];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q  <= 1'b0;
      loading_q <= 1'b0;
      beat_q    <= '0;
      channel_q <= '0;
      lo_q      <= '0;
      count_q   <= '0;
      tvalid_q  <= 1'b0;
      tdata_q   <= '0;
      tkeep_q   <= '0;
      tlast_q   <= 1'b0;
    end else begin
      if (start_i) begin
        active_q  <= 1'b1;
        loading_q <= 1'b1;
        beat_q    <= 2'd1;
        channel_q <= channel_i;
        lo_q      <= lo_i;
        count_q   <= count_i;
        tvalid_q  <= 1'b1;
        tdata_q   <= beat_data;
        tkeep_q   <= '1;
        tlast_q   <= 1'b0;
      end else if (loading_q && out_free) begin
        tvalid_q <= 1'b1;
        tdata_q  <= beat_data;
        beat_q   <= beat_q + 2'd1;
        if (beat_q == 2'(Beats - 1)) begin
          loading_q <= 1'b0;
          tkeep_q   <= vlan ? LastKeepVlan : LastKeep;
          tlast_q   <= 1'b1;
        end else begin
          tkeep_q <= '1;
          tlast_q <= 1'b0;
        end
      end else if (tx_tready_i) begin
        tvalid_q <= 1'b0;
      end
      if (tvalid_q && tx_tready_i && tlast_q) begin
        active_q <= 1'b0;
      end
    end
  end

  assign busy_o      = active_q;
  assign sent_o      = tvalid_q && tx_tready_i && tlast_q;
  assign tx_tvalid_o = tvalid_q;
  assign tx_tdata_o  = tdata_q;
  assign tx_tkeep_o  = tkeep_q;
  assign tx_tlast_o  = tlast_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   tx_tvalid_o && !tx_tready_i |=> tx_tvalid_o &&
                   $stable(
      {tx_tdata_o, tx_tkeep_o, tx_tlast_o}
  ))
  else $error("bfh_retx_frame: beat changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({start_i, tx_tready_i}))
  else $error("bfh_retx_frame: unknown control");
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !active_q)
  else $error("bfh_retx_frame: start while a frame is in flight");
  assert property (@(posedge clk_i) disable iff (!rst_ni) loading_q |-> active_q)
  else $error("bfh_retx_frame: loading outside a frame");
  assert property (@(posedge clk_i) disable iff (!rst_ni) tx_tvalid_o |-> !$isunknown(tx_tdata_o))
  else $error("bfh_retx_frame: unknown beat");
`endif

endmodule

// Source select of the sequencing pipeline: one event per cycle from follow-ups, verdicts and low-priority sources.
module bfh_seq_select #(
    parameter bfh_pkg::bfh_cfg_t Cfg       = bfh_pkg::BfhCfgEnc,
    // Request of one source: valid and channel
    parameter type               request_t = logic
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    // requests, indexed by source
    input  request_t                                     req_i       [bfh_seq_pkg::Sources],
    input  logic              [bfh_seq_pkg::Sources-1:0] room_i,
    // channels in the pipeline
    input  logic                                         s1_valid_i,
    input  logic              [$clog2(Cfg.Channels)-1:0] s1_channel_i,
    input  logic                                         s1_line_b_i,
    input  logic                                         s2_gap_i,
    input  logic              [$clog2(Cfg.Channels)-1:0] s2_channel_i,
    // verdict parked by the decision of this cycle
    input  logic                                         park_now_i,
    output bfh_seq_pkg::src_e                            grant_o,
    output logic                                         granted_o
);

  import bfh_seq_pkg::*;

  localparam int unsigned ChanBits = $clog2(Cfg.Channels);

  // Gap events, flushes and exhaustion requests rank below the verdicts. Each
  // has its own age, and once one has waited LowAgeLimit cycles every verdict
  // is held back until it is taken, so its channel leaves the pipeline and a
  // loss declaration cannot be held off by back-to-back verdicts.
  localparam int unsigned LowAgeLimit = 16;
  localparam int unsigned LowAgeBits = $clog2(LowAgeLimit + 1);
  localparam int unsigned LowSources = 3;

  // Follow-ups go first and never wait, and every other source waits while
  // its channel is in the decision stage or its gap operation is in flight.
  // Channel state is written at the end of the decision cycle, so only a
  // gap operation, which lands a cycle later, holds the channel past it.
  logic [   Sources-1:0] req;
  logic                  low_urgent;
  logic [LowSources-1:0] low_wait;
  logic [LowSources-1:0] low_taken;
  logic [LowSources-1:0] low_ripe;
  logic [LowAgeBits-1:0] low_age_q  [LowSources];

  function automatic logic busy(input logic s1_valid, input logic [ChanBits-1:0] s1_channel,
                                input logic s2_valid, input logic [ChanBits-1:0] s2_channel,
                                input logic [ChanBits-1:0] channel);
    return (s1_valid && s1_channel == channel) || (s2_valid && s2_channel == channel);
  endfunction

  function automatic src_e pick(input logic [Sources-1:0] request);
    src_e winner;
    winner = SRC_FOLLOW;
    for (int i = Sources - 1; i >= 0; i--) begin
      if (request[i]) winner = src_e'(i);
    end
    return winner;
  endfunction

  // A verdict parked in this cycle holds its line's next verdict back. The
  // park decision comes late, so both grants are formed and it only picks one.
  logic [Sources-1:0] req_park;
  src_e               grant_keep;
  src_e               grant_park;

  always_comb begin
    req = '0;
    req[SRC_FOLLOW] = req_i[SRC_FOLLOW].valid;
    for (int s = int'(SRC_PARK_A); s < Sources; s++) begin
      req[s] = req_i[s].valid && room_i[s] &&
          !busy(s1_valid_i, s1_channel_i, s2_gap_i, s2_channel_i, req_i[s].channel);
    end

    if (low_urgent) req[SRC_B:SRC_PARK_A] = '0;

    req_park = req;
    if (s1_line_b_i) req_park[SRC_B] = 1'b0;
    else req_park[SRC_A] = 1'b0;

    grant_keep = pick(req);
    grant_park = pick(req_park);
  end

  assign grant_o = park_now_i ? grant_park : grant_keep;
  assign granted_o = park_now_i ? |req_park : |req;

  // LOW-PRIORITY AGES
  assign low_wait = {req_i[SRC_EXHAUST].valid, req_i[SRC_FLUSH].valid, req_i[SRC_GAP].valid};
  assign low_taken = {
    granted_o && (grant_o == SRC_EXHAUST),
    granted_o && (grant_o == SRC_FLUSH),
    granted_o && (grant_o == SRC_GAP)
  };

  always_comb begin
    for (int i = 0; i < LowSources; i++) begin
      low_ripe[i] = low_wait[i] && (low_age_q[i] == LowAgeBits'(LowAgeLimit));
    end
  end

  assign low_urgent = |low_ripe;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < LowSources; i++) low_age_q[i] <= '0;
    end else begin
      for (int i = 0; i < LowSources; i++) begin
        if (!low_wait[i] || low_taken[i]) begin
          low_age_q[i] <= '0;
        end else if (low_age_q[i] != LowAgeBits'(LowAgeLimit)) begin
          low_age_q[i] <= low_age_q[i] + 1'b1;
        end
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i[SRC_FOLLOW].valid |-> granted_o &&
                   grant_o == SRC_FOLLOW)
  else $error("bfh_seq_select: follow-up not taken");
  assert property (@(posedge clk_i) disable iff (!rst_ni) granted_o |-> req_i[grant_o].valid)
  else $error("bfh_seq_select: grant without a request");
`endif

endmodule

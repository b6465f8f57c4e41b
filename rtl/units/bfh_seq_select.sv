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

  // Gap events, flushes and exhaustion requests rank below the verdicts. A
  // source that has requested with room for LowAgeLimit cycles is ripe, and
  // while a ripe source can be granted only follow-ups and ripe sources are.
  localparam int unsigned LowAgeLimit = 16;
  localparam int unsigned LowAgeBits = $clog2(LowAgeLimit + 1);
  localparam int unsigned LowSources = 3;
  localparam src_e LowFirst = SRC_GAP;
  // Every low-priority source holds its channel until taken, so a ripe one is
  // checked against its channel of the cycle before, which keeps the input
  // off the hold path.
  localparam logic [LowSources-1:0] LowHeld = 3'b111;

  // Cycles a low-priority request may wait with room: the age, releases of
  // its own channel, two interleaved releases of others and three grants.
  localparam int unsigned WaitBound = LowAgeLimit + 6 * Cfg.GapEntries + 30;

  // Follow-ups go first and never wait, and every other source waits while
  // its channel is in the decision stage or its gap operation is in flight.
  // Channel state is written at the end of the decision cycle, so only a
  // gap operation, which lands a cycle later, holds the channel past it.
  logic [   Sources-1:0] open;  // requests with room and a free channel
  logic [   Sources-1:0] req;
  logic [LowSources-1:0] low_req;
  logic [LowSources-1:0] low_room;
  logic [LowSources-1:0] low_taken;
  logic [LowSources-1:0] low_ripe;
  logic [LowSources-1:0] low_ready;  // ripe and its channel free
  logic [  ChanBits-1:0] low_chan_q[LowSources];
  logic [  ChanBits-1:0] low_chan   [LowSources];
  logic [LowSources-1:0] low_turn;
  logic [LowAgeBits-1:0] low_age_q [LowSources];
  logic [LowSources-1:0] low_last_q;  // ripe source granted last, one-hot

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

  // Round robin over the ripe sources, starting after the one granted last
  function automatic logic [LowSources-1:0] turn(input logic [LowSources-1:0] ready,
                                                 input logic [LowSources-1:0] last);
    int unsigned                          start;
    logic        [$clog2(LowSources)-1:0] index;
    logic                                 found;
    logic        [        LowSources-1:0] winner;
    start  = 0;
    found  = 1'b0;
    winner = '0;
    for (int i = 0; i < LowSources; i++) begin
      if (last[i]) start = i;
    end
    for (int k = 1; k <= LowSources; k++) begin
      index = $clog2(LowSources)'((start + k) % LowSources);
      if (!found && ready[index]) begin
        winner[index] = 1'b1;
        found = 1'b1;
      end
    end
    return winner;
  endfunction

  // REQUESTS
  always_comb begin
    open = '0;
    open[SRC_FOLLOW] = req_i[SRC_FOLLOW].valid;
    for (int s = int'(SRC_PARK_A); s < Sources; s++) begin
      open[s] = req_i[s].valid && room_i[s] &&
          !busy(s1_valid_i, s1_channel_i, s2_gap_i, s2_channel_i, req_i[s].channel);
    end
  end

  // A ripe source that can be granted holds every other source but the
  // follow-ups back. One that cannot, because its channel is busy, holds
  // nothing, so verdicts keep the cycles it cannot use.
  always_comb begin
    for (int i = 0; i < LowSources; i++) begin
      low_req[i] = req_i[int'(LowFirst)+i].valid;
      low_room[i] = room_i[int'(LowFirst)+i];
      low_chan[i] = LowHeld[i] ? low_chan_q[i] : req_i[int'(LowFirst)+i].channel;
      low_ripe[i] = low_req[i] && (low_age_q[i] == LowAgeBits'(LowAgeLimit));
      low_ready[i] = low_ripe[i] && low_room[i] &&
          !busy(s1_valid_i, s1_channel_i, s2_gap_i, s2_channel_i, low_chan[i]);
    end
    low_turn = turn(low_ready, low_last_q);

    req = open;
    if (|low_ready) begin
      req[SRC_EXHAUST:SRC_PARK_A] = '0;
      for (int i = 0; i < LowSources; i++) begin
        req[int'(LowFirst)+i] = low_turn[i] && open[int'(LowFirst)+i];
      end
    end
  end

  // A verdict parked in this cycle holds its line's next verdict back. The
  // park decision comes late, so both grants are formed and it only picks one.
  logic [Sources-1:0] req_park;
  src_e               grant_keep;
  src_e               grant_park;

  always_comb begin
    req_park = req;
    if (s1_line_b_i) req_park[SRC_B] = 1'b0;
    else req_park[SRC_A] = 1'b0;

    grant_keep = pick(req);
    grant_park = pick(req_park);
  end

  assign grant_o   = park_now_i ? grant_park : grant_keep;
  assign granted_o = park_now_i ? |req_park : |req;

  // LOW-PRIORITY AGES
  // An age counts the cycles its source requests with room, whether or not
  // its channel is busy, and clears at the grant.
  always_comb begin
    for (int i = 0; i < LowSources; i++) begin
      low_taken[i] = granted_o && (grant_o == src_e'(int'(LowFirst) + i));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < LowSources; i++) begin
        low_age_q[i]  <= '0;
        low_chan_q[i] <= '0;
      end
      low_last_q <= LowSources'(1) << (LowSources - 1);
    end else begin
      for (int i = 0; i < LowSources; i++) begin
        low_chan_q[i] <= req_i[int'(LowFirst)+i].channel;
      end
      for (int i = 0; i < LowSources; i++) begin
        if (!low_req[i] || low_taken[i]) begin
          low_age_q[i] <= '0;
        end else if (low_room[i] && low_age_q[i] != LowAgeBits'(LowAgeLimit)) begin
          low_age_q[i] <= low_age_q[i] + 1'b1;
        end
      end
      if (|(low_taken & low_ripe)) begin
        low_last_q <= low_taken;
      end
    end
  end

  // ASSERTIONS
  // The wait bound is checked in simulation as a property and in the proof
  // as one immediate expression over the same counters.
`ifdef FORMAL
  `define BFH_SEQ_SELECT_WAIT
`elsif SYNTHESIS
`else
  `define BFH_SEQ_SELECT_WAIT
`endif

`ifdef BFH_SEQ_SELECT_WAIT
  localparam int unsigned WaitBits = $clog2(WaitBound + 2);

  // Cycles each low-priority request has waited with room, cumulatively
  logic [WaitBits-1:0] wait_q[LowSources];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < LowSources; i++) wait_q[i] <= '0;
    end else begin
      for (int i = 0; i < LowSources; i++) begin
        if (!low_req[i] || low_taken[i]) begin
          wait_q[i] <= '0;
        end else if (low_room[i] && wait_q[i] != '1) begin
          wait_q[i] <= wait_q[i] + 1'b1;
        end
      end
    end
  end
`endif

`ifdef FORMAL
  always @(posedge clk_i) begin
    if (rst_ni) begin
      low_wait_bound :
      assert (wait_q[0] <= WaitBits'(WaitBound) && wait_q[1] <= WaitBits'(WaitBound) &&
              wait_q[2] <= WaitBits'(WaitBound));
    end
  end
`endif

`ifndef SYNTHESIS
  for (genvar i = 0; i < LowSources; i++) begin : g_wait
    low_wait :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                               low_req[i] |-> wait_q[i] <= WaitBits'(WaitBound))
    else $error("bfh_seq_select: low-priority source %0d waited past %0d cycles", i, WaitBound);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i[SRC_FOLLOW].valid |-> granted_o &&
                   grant_o == SRC_FOLLOW)
  else $error("bfh_seq_select: follow-up not taken");
  assert property (@(posedge clk_i) disable iff (!rst_ni) granted_o |-> req_i[grant_o].valid)
  else $error("bfh_seq_select: grant without a request");
  for (genvar i = 0; i < LowSources; i++) begin : g_held
    if (LowHeld[i]) begin : g_check
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       low_req[i] && !low_taken[i] |=> low_req[i] &&
                       req_i[int'(LowFirst)+i].channel == low_chan_q[i])
      else $error("bfh_seq_select: held request %0d changed its channel", i);
    end
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   |low_ready && granted_o |-> grant_o == SRC_FOLLOW || low_taken == low_turn)
  else $error("bfh_seq_select: a ready ripe source passed over");
  cover property (@(posedge clk_i) disable iff (!rst_ni) |low_ready && granted_o &&
                  grant_o != SRC_FOLLOW);
`endif

  `undef BFH_SEQ_SELECT_WAIT

endmodule

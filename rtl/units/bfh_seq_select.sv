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
  logic [LowSources-1:0] low_req;
  logic [LowSources-1:0] low_room;
  logic [LowSources-1:0] low_taken;
  logic [LowSources-1:0] low_free;  // ripe and its channel free
  logic [LowSources-1:0] low_ready;  // and room
  logic [  ChanBits-1:0] low_chan_q[LowSources];
  logic [  ChanBits-1:0] low_chan   [LowSources];
  logic [LowSources-1:0] low_turn;
  src_e                  low_pick;
  logic [LowAgeBits-1:0] low_age_q [LowSources];
  logic [LowSources-1:0] low_ripe_q;  // age at the limit
  logic [LowSources-1:0] low_ripe_d;
  logic [LowSources-1:0] low_ripening;  // ripe from the next cycle on
  logic [LowSources-1:0] low_ahead_q[LowSources];  // row source goes before column source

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
      low_free[i] = low_req[i] && low_ripe_q[i] &&
          !busy(s1_valid_i, s1_channel_i, s2_gap_i, s2_channel_i, low_chan[i]);
      low_ready[i] = low_free[i] && low_room[i];
    end

    // Oldest ripe source first. The order is taken over the sources whose
    // channel is free, and the room flag, which all three share, gates the
    // result to keep it at the end of the grant path.
    for (int i = 0; i < LowSources; i++) begin
      low_turn[i] = low_free[i] && low_room[i];
      for (int j = 0; j < LowSources; j++) begin
        if (j != i && low_free[j] && low_ahead_q[j][i]) low_turn[i] = 1'b0;
      end
    end

    low_pick = LowFirst;
    for (int i = 0; i < LowSources; i++) begin
      if (low_turn[i]) low_pick = src_e'(int'(LowFirst) + i);
    end
  end

  // A verdict parked in this cycle holds its line's next verdict back. The
  // park decision comes late, so both grants are formed and it only picks one.
  logic [Sources-1:0] open_park;
  logic               low_first;  // a ripe source goes ahead of all but follow-ups
  src_e               grant_keep;
  src_e               grant_park;

  always_comb begin
    open_park = open;
    if (s1_line_b_i) open_park[SRC_B] = 1'b0;
    else open_park[SRC_A] = 1'b0;

    low_first  = |low_ready && !open[SRC_FOLLOW];
    grant_keep = low_first ? low_pick : pick(open);
    grant_park = low_first ? low_pick : pick(open_park);
  end

  assign grant_o   = park_now_i ? grant_park : grant_keep;
  assign granted_o = low_first ? |(low_turn & open[SRC_EXHAUST:SRC_GAP]) :
      park_now_i ? |open_park : |open;

  // LOW-PRIORITY AGES
  // An age counts the cycles its source requests with room, whether or not
  // its channel is busy, and clears at the grant.
  always_comb begin
    for (int i = 0; i < LowSources; i++) begin
      low_taken[i] = granted_o && (grant_o == src_e'(int'(LowFirst) + i));
      low_ripening[i] = low_req[i] && low_room[i] &&
          low_age_q[i] == LowAgeBits'(LowAgeLimit - 1);
      low_ripe_d[i] = low_req[i] && !low_taken[i] && (low_ripe_q[i] || low_ripening[i]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < LowSources; i++) begin
        low_age_q[i]  <= '0;
        low_chan_q[i] <= '0;
      end
      for (int i = 0; i < LowSources; i++) begin
        for (int j = 0; j < LowSources; j++) low_ahead_q[i][j] <= i < j;
      end
      low_ripe_q <= '0;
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
      low_ripe_q <= low_ripe_d;

      // RIPENING ORDER
      // A source that ripens goes behind those already ripe, and of two that
      // ripen together the lower goes first. The order is set a cycle before
      // the source is ripe and does not wait for the grant, which keeps it
      // off the grant path. A ripening source that is taken instead is
      // ordered again when it next ripens.
      for (int i = 0; i < LowSources; i++) begin
        for (int j = 0; j < LowSources; j++) begin
          if (low_ripening[i] && low_ripening[j]) begin
            low_ahead_q[i][j] <= i < j;
          end else if (low_ripening[i]) begin
            low_ahead_q[i][j] <= !low_ripe_q[j];
          end else if (low_ripening[j]) begin
            low_ahead_q[i][j] <= low_ripe_q[i];
          end
        end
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
  assert property (@(posedge clk_i) disable iff (!rst_ni) &low_room == |low_room)
  else $error("bfh_seq_select: low-priority sources see different room flags");
  for (genvar i = 0; i < LowSources; i++) begin : g_order
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     low_ripe_q[i] == (low_age_q[i] == LowAgeBits'(LowAgeLimit)))
    else $error("bfh_seq_select: ripe flag of source %0d differs from its age", i);
    for (genvar j = 0; j < LowSources; j++) begin : g_pair
      if (i != j) begin : g_check
        assert property (@(posedge clk_i) disable iff (!rst_ni)
                         low_ahead_q[i][j] != low_ahead_q[j][i])
        else $error("bfh_seq_select: ripening order of sources %0d and %0d not one way", i, j);
      end
    end
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   $onehot0(low_turn) && (|low_turn == |low_ready))
  else $error("bfh_seq_select: the ripening order picks no source or two");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   |low_ready && granted_o |-> grant_o == SRC_FOLLOW || low_taken == low_turn)
  else $error("bfh_seq_select: a ready ripe source passed over");
  cover property (@(posedge clk_i) disable iff (!rst_ni) |low_ready && granted_o &&
                  grant_o != SRC_FOLLOW);
`endif

  `undef BFH_SEQ_SELECT_WAIT

endmodule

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
    input  logic              [bfh_seq_pkg::Sources-1:0] free_i,       // needs no free channel
    input  logic              [bfh_seq_pkg::Sources-1:0] room_i,
    // channels whose state may change in the pipeline
    input  logic                                         s1_valid_i,
    input  logic              [$clog2(Cfg.Channels)-1:0] s1_channel_i,
    input  logic                                         s2_gap_i,
    input  logic              [$clog2(Cfg.Channels)-1:0] s2_channel_i,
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

  // Cycles a low-priority request may wait with room. The derived wait is
  // A + 4E + 18 with one release at a time. The check keeps A + 6E + 30,
  // which the specification's loss report bound rests on.
  localparam int unsigned WaitBound = LowAgeLimit + 6 * Cfg.GapEntries + 30;

  // Follow-ups go first and never wait. Every other source waits while its
  // channel's state may change in the decision stage or its gap operation is
  // in flight, unless it asks for no free channel. Channel state is written
  // at the end of the decision cycle, so only a gap operation, which lands a
  // cycle later, holds the channel past it.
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
    for (int s = int'(SRC_DEFER); s < Sources; s++) begin
      open[s] = req_i[s].valid && room_i[s] &&
          (free_i[s] || !busy(s1_valid_i, s1_channel_i, s2_gap_i, s2_channel_i, req_i[s].channel));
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

  // VERDICT TURNS
  // A deferred-loss start goes first, like a release step, which it begins.
  // The two ports go next, in turn, so that a verdict of a free channel waits
  // for little more than the release step due and the other port. The park's
  // candidate takes the slots that no port wants, and goes ahead of the ports
  // once they have been granted PortPasses times while it waited. All of it
  // is kept in registers, so the grant only selects.
  localparam int unsigned PortPasses = 4;
  localparam int unsigned PassBits = $clog2(PortPasses + 1);

  logic                b_first_q;  // line B's port goes before line A's
  logic [PassBits-1:0] passes_q;  // port grants while the park waited
  logic                overdue;
  logic                port_any;
  src_e                port_pick;
  logic                low_first;  // a ripe source goes ahead of all but follow-ups

  assign overdue  = passes_q == PassBits'(PortPasses);
  assign port_any = open[SRC_A] || open[SRC_B];
  assign port_pick = (open[SRC_B] && (b_first_q || !open[SRC_A])) ? SRC_B : SRC_A;

  // GRANT
  always_comb begin
    low_first = |low_ready && !open[SRC_FOLLOW];
    if (open[SRC_FOLLOW]) begin
      grant_o = SRC_FOLLOW;
    end else if (low_first) begin
      grant_o = low_pick;
    end else if (open[SRC_DEFER]) begin
      grant_o = SRC_DEFER;
    end else if (overdue && open[SRC_PARK]) begin
      grant_o = SRC_PARK;
    end else if (port_any) begin
      grant_o = port_pick;
    end else if (open[SRC_PARK]) begin
      grant_o = SRC_PARK;
    end else begin
      grant_o = pick(open);
    end
  end

  assign granted_o = low_first ? |(low_turn & open[SRC_EXHAUST:SRC_GAP]) : |open;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_first_q <= 1'b0;
      passes_q  <= '0;
    end else if (granted_o) begin
      if (grant_o == SRC_A) b_first_q <= 1'b1;
      if (grant_o == SRC_B) b_first_q <= 1'b0;
      if (grant_o == SRC_PARK) begin
        passes_q <= '0;
      end else if ((grant_o == SRC_A || grant_o == SRC_B) && open[SRC_PARK] && !overdue) begin
        passes_q <= passes_q + 1'b1;
      end
    end
  end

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

`ifndef SYNTHESIS
  // Consecutive cycles in which each verdict source could be granted and was not
  localparam int unsigned VerdictSources = 3;
  localparam src_e VerdictFirst = SRC_PARK;
  localparam int unsigned VerdictWaitBits = $clog2(VerdictWait + 2);

  logic [VerdictSources-1:0] verdict_open;
  logic [VerdictWaitBits-1:0] verdict_wait_q[VerdictSources];

  always_comb begin
    for (int v = 0; v < VerdictSources; v++) begin
      verdict_open[v] = open[int'(VerdictFirst)+v];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int v = 0; v < VerdictSources; v++) verdict_wait_q[v] <= '0;
    end else begin
      for (int v = 0; v < VerdictSources; v++) begin
        if (!verdict_open[v] || (granted_o && grant_o == src_e'(int'(VerdictFirst) + v))) begin
          verdict_wait_q[v] <= '0;
        end else if (verdict_wait_q[v] != '1) begin
          verdict_wait_q[v] <= verdict_wait_q[v] + 1'b1;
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

  for (genvar v = 0; v < VerdictSources; v++) begin : g_verdict_wait
    verdict_wait :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     verdict_wait_q[v] <= VerdictWaitBits'(VerdictWait))
    else
      $error("bfh_seq_select: verdict source %0d could be granted for over %0d cycles", v,
             VerdictWait);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i[SRC_FOLLOW].valid |-> granted_o &&
                   grant_o == SRC_FOLLOW)
  else $error("bfh_seq_select: follow-up not taken");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   open[SRC_DEFER] && !open[SRC_FOLLOW] && !(|low_ready) |-> grant_o == SRC_DEFER)
  else $error("bfh_seq_select: deferred loss start passed over");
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

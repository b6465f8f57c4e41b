// Pipeline rules that the source select proof takes as given, checked on seq_arb in simulation.
module bfh_select_props #(
    parameter bfh_pkg::bfh_cfg_t Cfg     = bfh_pkg::BfhCfgEnc,
    // Channel state of seq_arb, with a gaps field
    parameter type               state_t = logic
) (
    input logic clk_i,
    input logic rst_ni,
    // select
    input logic granted_i,
    input bfh_seq_pkg::src_e grant_i,
    input logic [$clog2(Cfg.Channels)-1:0] grant_channel_i,
    // decision stage
    input logic s1_valid_i,
    input logic s1_changes_i,  // the decision may change its channel's state
    input bfh_seq_pkg::event_e s1_kind_i,
    input logic [$clog2(Cfg.Channels)-1:0] s1_channel_i,
    input logic state_we_i,
    input state_t state_i,  // after the decision
    input logic s2_gap_i,
    input logic [$clog2(Cfg.Channels)-1:0] s2_channel_i,
    input logic follow_next_i,  // the decision leaves a step
    input logic follow_valid_i,
    input logic [$clog2(Cfg.Channels)-1:0] follow_channel_i,
    input state_t chan_i[Cfg.Channels],
    // low-priority ages, waits and ripening order of the select
    input logic [2:0] low_req_i,
    input logic [4:0] low_age_i[3],
    input logic [$clog2(16+6*Cfg.GapEntries+32)-1:0] low_wait_i[3],
    input logic [2:0] low_ahead_i[3]  // row source goes before column source
);

  import bfh_seq_pkg::*;

  localparam int unsigned Channels = Cfg.Channels;
  localparam int unsigned ChanBits = $clog2(Channels);
  localparam int unsigned GapBits = $clog2(Cfg.GapEntries) + 1;
  // Steps of a release that free no entry, beyond one per entry freed
  localparam int unsigned ChainExtra = 2;
  localparam int unsigned CreditBits = $clog2(ChainExtra + Cfg.GapEntries + 1);
  localparam int unsigned LowSources = 3;
  localparam logic [4:0] AgeLimit = 5'd16;

`ifndef SYNTHESIS
  logic [Channels-1:0][GapBits-1:0] chan_gaps;
  logic [ GapBits-1:0]              state_gaps;

  always_comb begin
    for (int c = 0; c < Channels; c++) begin
      chan_gaps[c] = chan_i[c].gaps;
    end
  end

  assign state_gaps = state_i.gaps;

  logic                      decide_follow;
  logic                      decide_verdict;
  logic [       GapBits-1:0] gaps_now;
  logic                      loss_step;
  logic [GapBits+ChanBits:0] gaps_sum;

  assign decide_follow = s1_valid_i && s1_kind_i == EV_FOLLOW;
  assign decide_verdict = s1_valid_i && s1_kind_i == EV_VERDICT;
  assign gaps_now = chan_gaps[s1_channel_i];
  assign loss_step = decide_follow && state_we_i && state_gaps != gaps_now;

  always_comb begin
    gaps_sum = '0;
    for (int c = 0; c < Channels; c++) begin
      gaps_sum = gaps_sum + (GapBits + ChanBits + 1)'(chan_gaps[c]);
    end
  end

  // RELEASE CREDIT
  // A follow-up step that frees no entry spends a unit of its channel's
  // credit, one that frees an entry adds one, and every other decision of
  // the channel that may change its state starts a new release with
  // ChainExtra after a verdict and one otherwise.
  logic [CreditBits-1:0] credit_q[Channels];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < Channels; c++) credit_q[c] <= CreditBits'(ChainExtra);
    end else if (s1_changes_i) begin
      if (!decide_follow) begin
        credit_q[s1_channel_i] <= decide_verdict ? CreditBits'(ChainExtra) : CreditBits'(1);
      end else if (loss_step) begin
        credit_q[s1_channel_i] <= credit_q[s1_channel_i] + 1'b1;
      end else begin
        credit_q[s1_channel_i] <= credit_q[s1_channel_i] - 1'b1;
      end
    end
  end

  // PIPELINE
  select_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ##1 s1_valid_i == $past(
      granted_i
  ) && (!s1_valid_i || (s1_channel_i == $past(
      grant_channel_i
  ) && (s1_kind_i == EV_FOLLOW) == ($past(
      grant_i
  ) == SRC_FOLLOW) && (s1_kind_i == EV_DEFER) == ($past(
      grant_i
  ) == SRC_DEFER) && (s1_kind_i == EV_VERDICT) == ($past(
      grant_i
  ) inside {SRC_PARK, SRC_A, SRC_B}))))
  else $error("bfh_select_props: decision stage is not the grant of the cycle before");
  select_gap_stage :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s2_gap_i |-> $past(
      s1_valid_i
  ) && s2_channel_i == $past(
      s1_channel_i
  ))
  else $error("bfh_select_props: gap operation without its decision");
  select_follow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) follow_valid_i |-> $past(
      s1_valid_i
  ) && follow_channel_i == $past(
      s1_channel_i
  ))
  else $error("bfh_select_props: follow-up step without its decision");

  // GAP ENTRIES
  for (genvar c = 0; c < Channels; c++) begin : g_chan
    select_state_write :
    assert property (@(posedge clk_i) disable iff (!rst_ni) ##1 chan_gaps[c] != $past(
        chan_gaps[c]
    ) |-> $past(
        state_we_i && s1_channel_i == ChanBits'(c)
    ))
    else $error("bfh_select_props: gaps of channel %0d changed outside a decision", c);
  end

  select_follow_gaps :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   decide_follow && state_we_i |-> state_gaps == gaps_now ||
                   state_gaps == gaps_now - 1'b1)
  else $error("bfh_select_props: follow-up step freed more than one entry");
  select_follow_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   decide_follow && !loss_step |-> credit_q[s1_channel_i] != '0)
  else $error("bfh_select_props: release longer than its entries allow");
  select_other_gaps :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   s1_valid_i && !decide_follow && state_we_i |->
                   state_gaps <= gaps_now + GapBits'(decide_verdict && !follow_next_i))
  else $error("bfh_select_props: decision added more than a verdict's entry");
  select_defer_frees :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   s1_valid_i && s1_kind_i == EV_DEFER && state_we_i |->
                   gaps_now != '0 && state_gaps == gaps_now - 1'b1)
  else $error("bfh_select_props: deferred loss start freed no entry");
  select_defer_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   granted_i && grant_i == SRC_DEFER |-> !follow_valid_i &&
                   !(s1_valid_i && s1_kind_i inside {EV_DEFER, EV_GAP, EV_EXHAUST}) &&
                   !(decide_follow && follow_next_i))
  else $error("bfh_select_props: deferred loss start offered beside a release step");
  select_flush_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   s1_valid_i && s1_kind_i == EV_FLUSH |-> !follow_next_i)
  else $error("bfh_select_props: flush left a follow-up step");

  // SELECT
  // The wait equals the age until the source is ripe, and of two sources
  // exactly one goes first.
  for (genvar i = 0; i < LowSources; i++) begin : g_low
    select_wait_age :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     low_req_i[i] && low_age_i[i] != AgeLimit |-> low_wait_i[i] == low_age_i[i])
    else $error("bfh_select_props: wait of source %0d differs from its age before it is ripe", i);
    select_age :
    assert property (@(posedge clk_i) disable iff (!rst_ni) low_age_i[i] <= AgeLimit)
    else $error("bfh_select_props: age of source %0d past the limit", i);
  end

  select_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   low_ahead_i[0][1] != low_ahead_i[1][0] && low_ahead_i[0][2] != low_ahead_i[2][0] &&
                   low_ahead_i[1][2] != low_ahead_i[2][1])
  else $error("bfh_select_props: ripening order not one way for a pair");

  // CREDIT AND STAGES
  for (genvar c = 0; c < Channels; c++) begin : g_credit
    select_credit :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     int'(credit_q[c]) + int'(chan_gaps[c]) <= ChainExtra + Cfg.GapEntries)
    else $error("bfh_select_props: credit and entries of channel %0d past their sum", c);
  end

  select_follow_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   follow_valid_i |-> !(s1_changes_i && s1_channel_i == follow_channel_i))
  else $error("bfh_select_props: follow-up step while its channel is decided");

  select_totals :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   gaps_sum <= (GapBits + ChanBits + 1)'(Cfg.GapEntries))
  else $error("bfh_select_props: more entries held than exist");
`endif

endmodule

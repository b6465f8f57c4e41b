// Proof top of the seq_arb source select, with a small model of the pipeline behind it.
module bfh_select_fv
  import bfh_seq_pkg::*;
#(
    // Gap entries of the table behind the select
    parameter int unsigned GapEntries = bfh_pkg::BfhCfgFormal.GapEntries
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [Sources-1:0] valid_i,
    input logic [Sources-1:0][$clog2(bfh_pkg::BfhCfgFormal.Channels)-1:0] channel_i,
    input logic [Sources-1:0] free_i,  // request of a counter class
    input logic room_i,
    input logic gap_op_i,  // decision changes the gap table
    input logic follow_i,  // decision continues as a follow-up
    input logic loss_i,  // follow-up step frees an entry
    input logic [$clog2(GapEntries):0] gaps_i  // entries after another decision
);

  function automatic bfh_pkg::bfh_cfg_t with_entries(input bfh_pkg::bfh_cfg_t cfg,
                                                     input int unsigned entries);
    cfg.GapEntries = entries;
    return cfg;
  endfunction

  localparam bfh_pkg::bfh_cfg_t Cfg = with_entries(bfh_pkg::BfhCfgFormal, GapEntries);
  localparam int unsigned Channels = Cfg.Channels;
  localparam int unsigned Entries = Cfg.GapEntries;
  localparam int unsigned ChanBits = $clog2(Channels);
  localparam int unsigned GapBits = $clog2(Entries) + 1;
  // Steps of a release that free no entry, beyond one per entry freed
  localparam int unsigned ChainExtra = 2;
  localparam int unsigned CreditBits = $clog2(ChainExtra + Entries + 1);
  // Ages and waits of the select's low-priority sources
  localparam int unsigned LowSources = 3;
  localparam int unsigned AgeLimit = 16;
  localparam int unsigned AgeBits = $clog2(AgeLimit + 1);
  localparam int unsigned WaitBound = AgeLimit + 6 * Entries + 30;
  localparam int unsigned WaitBits = $clog2(WaitBound + 2);

  typedef struct packed {
    logic                valid;
    logic [ChanBits-1:0] channel;
  } request_t;

  // DESIGN
  request_t                req              [Sources];
  logic     [ Sources-1:0] room;
  src_e                    grant;
  logic                    granted;
  logic                    s1_valid_q;
  logic                    s1_free_q;  // decision of a counter class
  logic     [ChanBits-1:0] s1_channel_q;
  src_e                    s1_source_q;
  logic                    s2_gap_q;
  logic     [ChanBits-1:0] s2_channel_q;
  logic                    follow_valid_q;
  logic     [ChanBits-1:0] follow_channel_q;

  always_comb begin
    req[SRC_FOLLOW] = '{valid: follow_valid_q, channel: follow_channel_q};
    for (int s = 1; s < Sources; s++) begin
      req[s] = '{valid: valid_i[s], channel: channel_i[s]};
    end
  end

  // Follow-ups and deferred loss starts need no room, and only verdicts can
  // be of a counter class.
  logic [Sources-1:0] free;

  assign room = {{(Sources - 2) {room_i}}, 2'b11};
  assign free = free_i & ((1 << SRC_PARK) | (1 << SRC_A) | (1 << SRC_B));

  bfh_seq_select #(
      .Cfg      (Cfg),
      .request_t(request_t)
  ) u_select (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .req_i       (req),
      .free_i      (free),
      .room_i      (room),
      .s1_valid_i  (s1_valid_q && !s1_free_q),
      .s1_channel_i(s1_channel_q),
      .s2_gap_i    (s2_gap_q),
      .s2_channel_i(s2_channel_q),
      .grant_o     (grant),
      .granted_o   (granted)
  );

  // PIPELINE
  // The grant is read in its cycle and decided in the next. A decision may
  // change the gap table, which holds its channel a cycle longer, and may
  // leave a follow-up step of its channel for the cycle after. A decision of
  // a counter class does neither and holds no channel.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q       <= 1'b0;
      s1_free_q        <= 1'b0;
      s1_channel_q     <= '0;
      s1_source_q      <= SRC_FOLLOW;
      s2_gap_q         <= 1'b0;
      s2_channel_q     <= '0;
      follow_valid_q   <= 1'b0;
      follow_channel_q <= '0;
    end else begin
      s1_valid_q       <= granted;
      s1_free_q        <= free[grant];
      s1_channel_q     <= req[grant].channel;
      s1_source_q      <= grant;
      s2_gap_q         <= s1_valid_q && gap_op_i;
      s2_channel_q     <= s1_channel_q;
      follow_valid_q   <= s1_valid_q && follow_i;
      follow_channel_q <= s1_channel_q;
    end
  end

  // GAP ENTRIES AND RELEASE LENGTH
  // Each channel holds some of the table's entries. Only a verdict adds one,
  // and a follow-up step frees at most one. A release is a chain of
  // follow-up steps, and the steps that free no entry number at most
  // ChainExtra more than those that do after a verdict, and one more after
  // any other event (credit counts the difference down).
  logic [         GapBits-1:0] gaps_q         [Channels];
  logic [      CreditBits-1:0] credit_q       [Channels];
  logic                        decide_follow;
  logic                        decide_verdict;
  logic [GapBits+ChanBits-1:0] gaps_sum;

  assign decide_follow = s1_valid_q && s1_source_q == SRC_FOLLOW;
  assign decide_verdict = s1_valid_q && (s1_source_q == SRC_PARK || s1_source_q == SRC_A ||
      s1_source_q == SRC_B);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < Channels; c++) begin
        gaps_q[c]   <= '0;
        credit_q[c] <= CreditBits'(ChainExtra);
      end
    end else if (s1_valid_q && !s1_free_q) begin
      if (decide_follow) begin
        if (loss_i) begin
          gaps_q[s1_channel_q]   <= gaps_q[s1_channel_q] - 1'b1;
          credit_q[s1_channel_q] <= credit_q[s1_channel_q] + 1'b1;
        end else begin
          credit_q[s1_channel_q] <= credit_q[s1_channel_q] - 1'b1;
        end
      end else begin
        gaps_q[s1_channel_q]   <= gaps_i;
        credit_q[s1_channel_q] <= decide_verdict ? CreditBits'(ChainExtra) : CreditBits'(1);
      end
    end
  end

  always_comb begin
    gaps_sum = '0;
    for (int c = 0; c < Channels; c++) begin
      gaps_sum = gaps_sum + (GapBits + ChanBits)'(gaps_q[c]);
    end
  end

  // ENVIRONMENT
  logic                                started_q = 1'b0;
  logic [LowSources-1:0]               low_wait_q;
  logic [LowSources-1:0][ChanBits-1:0] low_channel_q;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    for (int i = 0; i < LowSources; i++) begin
      low_wait_q[i] <= rst_ni && valid_i[int'(SRC_GAP)+i] &&
          !(granted && grant == src_e'(int'(SRC_GAP) + i));
      low_channel_q[i] <= channel_i[int'(SRC_GAP)+i];
    end
  end

  always @(posedge clk_i) begin
    // One reset at the start, so every state is reached from reset.
    if (started_q) begin
      assume (rst_ni);
    end else begin
      assume (!rst_ni);
    end

    // Gap events, flushes and exhaustion requests are held with their
    // channel until taken.
    for (int i = 0; i < LowSources; i++) begin
      if (low_wait_q[i]) begin
        assume (valid_i[int'(SRC_GAP)+i] && channel_i[int'(SRC_GAP)+i] == low_channel_q[i]);
      end
    end

    // A follow-up step that frees an entry needs one, and one that frees
    // none needs credit. A verdict that leaves no follow-up step adds at most
    // one entry, other decisions none, and the table holds Entries.
    if (decide_follow && loss_i) begin
      assume (gaps_q[s1_channel_q] != '0);
    end
    if (decide_follow && !loss_i) begin
      assume (credit_q[s1_channel_q] != '0);
    end
    if (s1_valid_q && !decide_follow) begin
      assume (gaps_i <= gaps_q[s1_channel_q] + GapBits'(decide_verdict && !follow_i));
    end

    // A flush releases nothing, and a decision of a counter class changes
    // nothing.
    if (s1_valid_q && s1_source_q == SRC_FLUSH) begin
      assume (!follow_i);
    end
    if (s1_valid_q && s1_free_q) begin
      assume (!follow_i && !gap_op_i && gaps_i == gaps_q[s1_channel_q]);
    end

    // A deferred loss start releases its channel's lowest entry, which the
    // gap event or the peer fill before it left declared, and it is offered
    // only while no release step waits and the decision stage holds neither a
    // step that leaves another nor an event that may start a release.
    if (s1_valid_q && s1_source_q == SRC_DEFER) begin
      assume (gaps_q[s1_channel_q] != '0 && gaps_i == gaps_q[s1_channel_q] - 1'b1);
    end
    if (valid_i[SRC_DEFER]) begin
      assume (!follow_valid_q && !(s1_valid_q && s1_source_q inside {SRC_DEFER, SRC_GAP,
          SRC_EXHAUST}) && !(decide_follow && follow_i));
    end
    assume (gaps_sum <= (GapBits + ChanBits)'(Entries));
  end

  // PROPERTIES
  // Invariants of the ages, the release credit and the ripening order, proved first
  // and then taken as given by the wait proofs.
  for (genvar i = 0; i < LowSources; i++) begin : g_low
    always @(posedge clk_i) begin
      if (rst_ni) begin
        if (u_select.low_req[i] && u_select.low_age_q[i] != AgeBits'(AgeLimit)) begin
          inv_wait_age : assert (u_select.wait_q[i] == WaitBits'(u_select.low_age_q[i]));
        end
        inv_age : assert (u_select.low_age_q[i] <= AgeBits'(AgeLimit));
      end
    end
  end

  for (genvar c = 0; c < Channels; c++) begin : g_chan
    always @(posedge clk_i) begin
      if (rst_ni) begin
        inv_credit : assert (int'(credit_q[c]) + int'(gaps_q[c]) <= ChainExtra + Entries);
        if (follow_valid_q && follow_channel_q == ChanBits'(c)) begin
          inv_follow : assert (!(s1_valid_q && !s1_free_q && s1_channel_q == ChanBits'(c)));
        end
      end
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      inv_order :
      assert (u_select.low_ahead_q[0][1] != u_select.low_ahead_q[1][0] &&
              u_select.low_ahead_q[0][2] != u_select.low_ahead_q[2][0] &&
              u_select.low_ahead_q[1][2] != u_select.low_ahead_q[2][1] &&
              u_select.low_ripe_q[0] == (u_select.low_age_q[0] == AgeBits'(AgeLimit)) &&
              u_select.low_ripe_q[1] == (u_select.low_age_q[1] == AgeBits'(AgeLimit)) &&
              u_select.low_ripe_q[2] == (u_select.low_age_q[2] == AgeBits'(AgeLimit)));
    end
  end

  // Wait bound of each source on its own, the flush's and the exhaustion
  // request's split by the channel they hold. Each is proved alone and then
  // taken as given for low_wait_bound.
  always @(posedge clk_i) begin
    if (rst_ni) begin
      wait_gap : assert (u_select.wait_q[0] <= WaitBits'(WaitBound));
      wait_flush_0 :
      assert (u_select.low_chan_q[1] != ChanBits'(0) || u_select.wait_q[1] <= WaitBits'(WaitBound));
      wait_flush_1 :
      assert (u_select.low_chan_q[1] != ChanBits'(1) || u_select.wait_q[1] <= WaitBits'(WaitBound));
      wait_exhaust_0 :
      assert (u_select.low_chan_q[2] != ChanBits'(0) || u_select.wait_q[2] <= WaitBits'(WaitBound));
      wait_exhaust_1 :
      assert (u_select.low_chan_q[2] != ChanBits'(1) || u_select.wait_q[2] <= WaitBits'(WaitBound));
    end
  end

  // Cycles in which a ripe source could have been taken and was not. Such a
  // cycle is counted whether or not another source is granted, so a select
  // that grants nothing fails here too.
  logic [1:0] passes_q[LowSources];

  for (genvar i = 0; i < LowSources; i++) begin : g_pass
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        passes_q[i] <= '0;
      end else if (!u_select.low_req[i] || u_select.low_taken[i]) begin
        passes_q[i] <= '0;
      end else if (u_select.low_ready[i] && !req[SRC_FOLLOW].valid &&
                   passes_q[i] != '1) begin
        passes_q[i] <= passes_q[i] + 1'b1;
      end
    end

    always @(posedge clk_i) begin
      if (rst_ni) begin
        turn_passes : assert (passes_q[i] <= 2'd2);
      end
    end
  end

endmodule

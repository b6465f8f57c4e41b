// Line-stale tracking for each line and channel pair, checked by a sweep.
module bfh_seq_stale #(
    parameter int unsigned Channels = 32
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic [  bfh_pkg::DeadlineW:0]               now_i,
    input  logic [bfh_pkg::DeadlineW-1:0]               timeout_i,
    input  logic [          Channels-1:0]               active_i,
    input  logic                                        seen_valid_i,
    input  logic                                        seen_line_i,
    input  logic [  $clog2(Channels)-1:0]               seen_channel_i,
    output logic [                   1:0][Channels-1:0] stale_o,
    output logic                                        set_valid_o,
    output logic                                        set_line_o,
    output logic [  $clog2(Channels)-1:0]               set_channel_o
);

  localparam int unsigned ChanBits = $clog2(Channels);
  localparam int unsigned Pairs = 2 * Channels;
  localparam int unsigned PairBits = ChanBits + 1;
  // One bit above the timeout, so a silent pair is flagged for every timeout
  // value before its difference can wrap.
  localparam int unsigned TimeBits = bfh_pkg::DeadlineW + 1;

  logic [TimeBits-1:0] seen_q        [Pairs];
  logic [   Pairs-1:0] stale_q;
  logic [PairBits-1:0] sweep_q;
  logic                read_valid_q;
  logic [PairBits-1:0] read_pair_q;
  logic [TimeBits-1:0] read_time_q;
  logic                wrote_valid_q;
  logic [PairBits-1:0] wrote_pair_q;
  logic [Channels-1:0] active_q;
  logic [Channels-1:0] started_q;
  logic [PairBits-1:0] seen_pair;
  logic [ChanBits-1:0] read_channel;
  logic [Channels-1:0] start;
  logic [TimeBits-1:0] idle;
  logic                expire;

  assign seen_pair = {seen_line_i, seen_channel_i};
  assign read_channel = read_pair_q[ChanBits-1:0];
  assign idle = now_i - read_time_q;

  // A channel that becomes active restarts both lines' times, so a line that
  // has carried nothing since counts from here.
  assign start = active_i & ~active_q;

  // A pair written while its old time was in flight is skipped this round.
  // The restart is such a write for both pairs, in the first active cycle,
  // so the compares of that cycle and the next are skipped.
  assign expire = read_valid_q && active_i[read_channel] && active_q[read_channel] &&
      !started_q[read_channel] && !stale_q[read_pair_q] &&
      (idle >= TimeBits'(timeout_i)) &&
      !(seen_valid_i && seen_pair == read_pair_q) &&
      !(wrote_valid_q && wrote_pair_q == read_pair_q);

  // SWEEP
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q       <= '0;
      read_valid_q  <= 1'b0;
      read_pair_q   <= '0;
      read_time_q   <= '0;
      wrote_valid_q <= 1'b0;
      wrote_pair_q  <= '0;
      set_valid_o   <= 1'b0;
      set_line_o    <= 1'b0;
      set_channel_o <= '0;
    end else begin
      sweep_q       <= sweep_q + 1'b1;
      read_valid_q  <= 1'b1;
      read_pair_q   <= sweep_q;
      read_time_q   <= seen_q[sweep_q];
      wrote_valid_q <= seen_valid_i;
      wrote_pair_q  <= seen_pair;
      set_valid_o   <= expire;
      set_line_o    <= read_pair_q[PairBits-1];
      set_channel_o <= read_pair_q[ChanBits-1:0];
    end
  end

  // ACTIVE PERIODS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q  <= '0;
      started_q <= '0;
    end else begin
      active_q  <= active_i;
      started_q <= start;
    end
  end

  // PAIR STATE
  // A restart and a packet write the same time, so a pair's register only
  // gains a term on its enable. A flag outlives a disable, as the line stays
  // stale for the gaps that packets already past the header check can open.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_q <= '0;
      for (int p = 0; p < Pairs; p++) begin
        seen_q[p] <= '0;
      end
    end else begin
      stale_q <= stale_q & ~{start, start};
      if (expire) begin
        stale_q[read_pair_q] <= 1'b1;
      end
      if (seen_valid_i) begin
        stale_q[seen_pair] <= 1'b0;
      end
      for (int p = 0; p < Pairs; p++) begin
        if (start[p%Channels] || (seen_valid_i && seen_pair == PairBits'(p))) begin
          seen_q[p] <= now_i;
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < Channels; c++) begin
      stale_o[0][c] = stale_q[c];
      stale_o[1][c] = stale_q[Channels+c];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial
    assert (Channels == (1 << ChanBits))
    else $error("bfh_seq_stale: channel count must be a power of two");
  assert property (@(posedge clk_i) disable iff (!rst_ni) set_valid_o |-> stale_q[{
    set_line_o, set_channel_o
  }])
  else $error("bfh_seq_stale: stale event without stale state");
  assert property (@(posedge clk_i) disable iff (!rst_ni) seen_valid_i |=> !stale_q[$past(
      seen_pair
  )])
  else $error("bfh_seq_stale: pair stale right after a packet");

  // Time of each channel's period start, kept apart from the pair times
  logic [TimeBits-1:0] since_q[Channels];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < Channels; c++) begin
        since_q[c] <= '0;
      end
    end else begin
      for (int c = 0; c < Channels; c++) begin
        if (start[c]) begin
          since_q[c] <= now_i;
        end
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) expire |->
      active_q[read_channel] && (now_i - since_q[read_channel] >= TimeBits'(timeout_i)))
  else $error("bfh_seq_stale: stale before the timeout has passed since the period start");

  for (genvar c = 0; c < Channels; c++) begin : g_period
    assert property (@(posedge clk_i) disable iff (!rst_ni) started_q[c] |->
        seen_q[c] == since_q[c] && seen_q[Channels+c] == since_q[c])
    else $error("bfh_seq_stale: period start left a line's time behind");
    assert property (@(posedge clk_i) disable iff (!rst_ni) started_q[c] |->
        !stale_q[c] && !stale_q[Channels+c])
    else $error("bfh_seq_stale: stale flag before the first compare of a period");
  end
`endif

endmodule

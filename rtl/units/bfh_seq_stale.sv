// Line-stale tracking for each line and channel pair, checked by a sweep.
module bfh_seq_stale #(
    parameter int unsigned Channels = 32
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic [bfh_pkg::DeadlineW-1:0]               now_i,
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
  localparam int unsigned TimeBits = bfh_pkg::DeadlineW;

  logic [TimeBits-1:0] seen_q        [Pairs];
  logic [   Pairs-1:0] stale_q;
  logic [PairBits-1:0] sweep_q;
  logic                read_valid_q;
  logic [PairBits-1:0] read_pair_q;
  logic [TimeBits-1:0] read_time_q;
  logic                wrote_valid_q;
  logic [PairBits-1:0] wrote_pair_q;
  logic [PairBits-1:0] seen_pair;
  logic [TimeBits-1:0] idle;
  logic                expire;

  assign seen_pair = {seen_line_i, seen_channel_i};
  assign idle = now_i - read_time_q;

  // A pair written while its old time was in flight is skipped this round.
  // Only enabled, synchronised channels go stale.
  assign expire = read_valid_q && active_i[read_pair_q[ChanBits-1:0]] && !stale_q[read_pair_q] &&
      (idle >= timeout_i) &&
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

  // PAIR STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_q <= '0;
      for (int p = 0; p < Pairs; p++) begin
        seen_q[p] <= '0;
      end
    end else begin
      if (expire) begin
        stale_q[read_pair_q] <= 1'b1;
      end
      if (seen_valid_i) begin
        stale_q[seen_pair] <= 1'b0;
        seen_q[seen_pair]  <= now_i;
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
`endif

endmodule

// Taps of the seq_arb unit testbench for the sequencing properties, bound into it for simulation.
module bfh_seq_props_tap #(
    parameter bfh_pkg::bfh_cfg_t Cfg          = bfh_pkg::BfhCfgEnc,
    parameter int unsigned       WatchChannel = 0,
    parameter logic [63:0]       WatchSeq     = '0
) (
    input logic clk_i,
    input logic rst_ni
);

  import bfh_pkg::*;
  import bfh_seq_pkg::EV_VERDICT;
  import bfh_seq_pkg::CLS_RESET;

  localparam int unsigned Channels = Cfg.Channels;
  localparam int unsigned Entries = Cfg.GapEntries;
  localparam int unsigned SeqBits = Cfg.SeqWidth;

  // STATE TAPS
  logic                                  decide_reset;
  logic       [Channels-1:0]             chan_synced;
  logic       [Channels-1:0][SeqBits-1:0] chan_next;
  logic       [Channels-1:0][SeqBits-1:0] chan_highest;
  gap_state_e [ Entries-1:0]             entry_state;
  logic       [ Entries-1:0][  ChanW-1:0] entry_channel;
  logic       [ Entries-1:0][SeqBits-1:0] entry_lo;
  logic       [ Entries-1:0][SeqBits-1:0] entry_hi;
  logic       [ Entries-1:0][   GenW-1:0] entry_gen;
  logic       [ Entries-1:0]             entry_expired;

  // An early verdict whose late pass bit fails writes no state, so the
  // write enable tells a real session reset from a cancelled one.
  assign decide_reset = tb_seq_arb.dut.s1_q.valid && tb_seq_arb.dut.s1_q.kind == EV_VERDICT &&
      tb_seq_arb.dut.s1_q.cls == CLS_RESET && tb_seq_arb.dut.state_we;

  for (genvar c = 0; c < Channels; c++) begin : g_chan
    assign chan_synced[c]  = tb_seq_arb.dut.chan_q[c].synced;
    assign chan_next[c]    = tb_seq_arb.dut.chan_q[c].next;
    assign chan_highest[c] = tb_seq_arb.dut.chan_q[c].highest;
  end

  for (genvar i = 0; i < Entries; i++) begin : g_entry
    assign entry_state[i]   = tb_seq_arb.gaps.entry_q[i].state;
    assign entry_channel[i] = tb_seq_arb.gaps.entry_q[i].channel;
    assign entry_lo[i]      = tb_seq_arb.gaps.entry_q[i].lo;
    assign entry_hi[i]      = tb_seq_arb.gaps.entry_q[i].hi;
    assign entry_gen[i]     = tb_seq_arb.gaps.entry_q[i].gen;
    // A declaration that is due while its channel's hold is up counts as made.
    assign entry_expired[i] = tb_seq_arb.gaps.entry_q[i].expired || tb_seq_arb.gaps.declare_vec[i];
  end

  // Loss bound of an open gap in cycles, one time unit a cycle, as in the
  // proof: P + I * (2^L - 1) and the slack of L + 1 timer steps
  localparam int unsigned AgeBits = 12;
  localparam int unsigned StepSlack = 2 + (Entries - 1);

  logic [AgeBits-1:0] age_limit;

  assign age_limit = AgeBits'(tb_seq_arb.regs.peer_wait) +
      AgeBits'(tb_seq_arb.regs.retry_interval) *
      ((AgeBits'(1) << tb_seq_arb.regs.retry_limit) - 1'b1) +
      AgeBits'(StepSlack) * (AgeBits'(tb_seq_arb.regs.retry_limit) + 1'b1);

  // PROPERTIES
  bfh_seq_props #(
      .Cfg     (Cfg),
      .Progress(1'b1),
      .AgeBits (AgeBits)
  ) u_props (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .watch_channel_i (ChanW'(WatchChannel)),
      .watch_seq_i     (SeqBits'(WatchSeq)),
      .disp_a_valid_i  (tb_seq_arb.da_valid),
      .disp_a_i        (tb_seq_arb.da),
      .disp_b_valid_i  (tb_seq_arb.db_valid),
      .disp_b_i        (tb_seq_arb.db),
      .list_op_valid_i (tb_seq_arb.lop_valid),
      .list_op_i       (tb_seq_arb.lop),
      .gap_op_valid_i  (tb_seq_arb.gop_valid),
      .gap_op_i        (tb_seq_arb.gop),
      .gap_op_link_i   (tb_seq_arb.gop_link),
      .gap_evt_valid_i (tb_seq_arb.gevt_valid),
      .gap_evt_ready_i (tb_seq_arb.gevt_ready),
      .gap_evt_i       (tb_seq_arb.gevt),
      .decide_verdict_i(tb_seq_arb.dut.s1_q.verdict),
      .decide_reset_i  (decide_reset),
      .chan_synced_i   (chan_synced),
      .chan_next_i     (chan_next),
      .chan_highest_i  (chan_highest),
      .entry_state_i   (entry_state),
      .entry_channel_i (entry_channel),
      .entry_lo_i      (entry_lo),
      .entry_hi_i      (entry_hi),
      .entry_gen_i     (entry_gen),
      .entry_expired_i (entry_expired),
      .age_limit_i     (age_limit)
  );

endmodule

// WATCHED SEQUENCES
// Channels 3 and 5 wrap their sequence space in the test, and channel 2
// restarts its session.
bind tb_seq_arb bfh_seq_props_tap #(
    .WatchChannel(1),
    .WatchSeq    (64'd1020)
) u_props_c1 (
    .clk_i (clk),
    .rst_ni(rst_n)
);

bind tb_seq_arb bfh_seq_props_tap #(
    .WatchChannel(2),
    .WatchSeq    (64'd2040)
) u_props_c2 (
    .clk_i (clk),
    .rst_ni(rst_n)
);

bind tb_seq_arb bfh_seq_props_tap #(
    .WatchChannel(3),
    .WatchSeq    (64'hffff_ffff_ffff_fffe)
) u_props_c3 (
    .clk_i (clk),
    .rst_ni(rst_n)
);

bind tb_seq_arb bfh_seq_props_tap #(
    .WatchChannel(5),
    .WatchSeq    (64'd3)
) u_props_c5 (
    .clk_i (clk),
    .rst_ni(rst_n)
);

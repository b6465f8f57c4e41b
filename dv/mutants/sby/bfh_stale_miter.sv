// Unchanged and mutated line-stale sweeps side by side, both leaving the same reset.
module bfh_stale_miter (
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic [bfh_pkg::DeadlineW:0]     now_i,
    input logic [bfh_pkg::DeadlineW-1:0]   timeout_i,
    input logic [bfh_pkg::BfhCfgEnc.Channels-1:0] active_i,
    input logic                            seen_valid_i,
    input logic                            seen_line_i,
    input logic [bfh_pkg::ChanW-1:0]       seen_channel_i
);

  localparam int unsigned Channels = bfh_pkg::BfhCfgEnc.Channels;

  logic [1:0][Channels-1:0] gold_stale;
  logic                     gold_set_valid;
  logic                     gold_set_line;
  logic [bfh_pkg::ChanW-1:0] gold_set_channel;
  logic [1:0][Channels-1:0] gate_stale;
  logic                     gate_set_valid;
  logic                     gate_set_line;
  logic [bfh_pkg::ChanW-1:0] gate_set_channel;
  logic                     started_q = 1'b0;

  bfh_seq_stale #(
      .Channels(Channels)
  ) u_gold (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .now_i         (now_i),
      .timeout_i     (timeout_i),
      .active_i      (active_i),
      .seen_valid_i  (seen_valid_i),
      .seen_line_i   (seen_line_i),
      .seen_channel_i(seen_channel_i),
      .stale_o       (gold_stale),
      .set_valid_o   (gold_set_valid),
      .set_line_o    (gold_set_line),
      .set_channel_o (gold_set_channel)
  );

  bfh_seq_stale #(
      .Channels(Channels)
  ) u_gate (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .now_i         (now_i),
      .timeout_i     (timeout_i),
      .active_i      (active_i),
      .seen_valid_i  (seen_valid_i),
      .seen_line_i   (seen_line_i),
      .seen_channel_i(seen_channel_i),
      .stale_o       (gate_stale),
      .set_valid_o   (gate_set_valid),
      .set_line_o    (gate_set_line),
      .set_channel_o (gate_set_channel)
  );

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // Both copies start in reset. Later resets are free.
  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // OUTPUTS AND STRENGTHENING INVARIANTS
  // The state matches, except the time of a read not yet valid. One assertion
  // holds them all, so the prover sees a single inductive property.
  logic outputs_match;
  logic state_match;

  assign outputs_match = gold_stale == gate_stale && gold_set_valid == gate_set_valid &&
      gold_set_line == gate_set_line && gold_set_channel == gate_set_channel;
  assign state_match = u_gold.seen_q == u_gate.seen_q && u_gold.stale_q == u_gate.stale_q &&
      u_gold.sweep_q == u_gate.sweep_q && u_gold.read_valid_q == u_gate.read_valid_q &&
      u_gold.read_pair_q == u_gate.read_pair_q &&
      (!u_gold.read_valid_q || u_gold.read_time_q == u_gate.read_time_q) &&
      u_gold.wrote_valid_q == u_gate.wrote_valid_q && u_gold.wrote_pair_q == u_gate.wrote_pair_q &&
      u_gold.active_q == u_gate.active_q && u_gold.started_q == u_gate.started_q;

  always_comb begin
    assert (outputs_match && state_match);
  end

endmodule

// The two copies come from two libraries, the gold tree and the mutated one.
config bfh_stale_miter_cfg;
  design work.bfh_stale_miter;
  instance bfh_stale_miter.u_gold use gold.bfh_seq_stale;
  instance bfh_stale_miter.u_gate use gate.bfh_seq_stale;
endconfig

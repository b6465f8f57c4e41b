// Flow table compare of a line parser, two stages from the address beat.
module bfh_rx_flow #(
    parameter bfh_pkg::bfh_cfg_t Cfg    = bfh_pkg::BfhCfgEnc,
    parameter type               flow_t = bfh_pkg::flow_entry_t
) (
    input  logic         clk_i,
    input  logic         capture_i,                      // address beat taken
    input  logic  [31:0] group_i,
    input  logic  [15:0] port_i,
    input  logic  [ 7:0] channel_i,                      // clear header channel byte
    input  flow_t        flows_i     [Cfg.FlowEntries],
    output logic         hit_o,
    output logic         channel_ok_o
);

  import bfh_pkg::*;

  localparam int unsigned Entries = Cfg.FlowEntries;

  logic [Entries-1:0] match_q;
  logic [Entries-1:0] channel_eq_q;
  logic [Entries-1:0] lowest_match;

  // COMPARE
  always_ff @(posedge clk_i) begin
    if (capture_i) begin
      for (int unsigned i = 0; i < Entries; i++) begin
        match_q[i] <= flows_i[i].valid && (flows_i[i].group == group_i) &&
            (flows_i[i].port == port_i);
        channel_eq_q[i] <= ({{(8 - ChanW) {1'b0}}, flows_i[i].channel} == channel_i);
      end
    end
  end

  // FIRST MATCH
  assign lowest_match = match_q & (~match_q + 1'b1);
  assign hit_o        = |match_q;
  assign channel_ok_o = |(lowest_match & channel_eq_q);

endmodule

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
  localparam int unsigned GroupSize = 8;
  localparam int unsigned Groups = (Entries + GroupSize - 1) / GroupSize;

  // COMPARE
  // The lowest match wins. Each group of eight entries finds its own lowest
  // match in the address cycle, so the cycle after only chooses among the
  // groups, which keeps the header decision short.
  logic [Groups-1:0] group_hit_q;
  logic [Groups-1:0] group_ok_q;  // channel of the group's lowest match agrees

  always_ff @(posedge clk_i) begin
    if (capture_i) begin
      for (int unsigned g = 0; g < Groups; g++) begin
        logic hit;
        logic ok;
        hit = 1'b0;
        ok  = 1'b0;
        for (int k = GroupSize - 1; k >= 0; k--) begin
          int unsigned i;
          i = g * GroupSize + k;
          if (i < Entries) begin
            if (flows_i[i].valid && (flows_i[i].group == group_i) && (flows_i[i].port == port_i))
            begin
              hit = 1'b1;
              ok  = ({{(8 - ChanW) {1'b0}}, flows_i[i].channel} == channel_i);
            end
          end
        end
        group_hit_q[g] <= hit;
        group_ok_q[g]  <= ok;
      end
    end
  end

  // FIRST MATCH
  always_comb begin
    channel_ok_o = 1'b0;
    for (int g = Groups - 1; g >= 0; g--) begin
      if (group_hit_q[g]) channel_ok_o = group_ok_q[g];
    end
  end

  assign hit_o = |group_hit_q;

endmodule

// Index of the largest of a set of counts, over two registered stages.
module bfh_seq_argmax #(
    parameter int unsigned Values = 32,
    parameter int unsigned Width  = 12
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic [        Values-1:0][Width-1:0] value_i,
    output logic [$clog2(Values)-1:0]            index_o,
    output logic [         Width-1:0]            max_o
);

  localparam int unsigned IdxBits = $clog2(Values);
  // The first stage reduces groups of GroupSize, the second the group winners.
  localparam int unsigned GroupSize = (Values < 8) ? Values : 8;
  localparam int unsigned Groups = (Values + GroupSize - 1) / GroupSize;

  logic [  Width-1:0] group_max_q  [Groups];
  logic [IdxBits-1:0] group_index_q[Groups];

  // GROUP STAGE
  // Ties go to the lower index, so the result is stable for equal counts.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int g = 0; g < Groups; g++) begin
        group_max_q[g]   <= '0;
        group_index_q[g] <= '0;
      end
    end else begin
      for (int g = 0; g < Groups; g++) begin
        logic [  Width-1:0] best [GroupSize];
        logic [IdxBits-1:0] where[GroupSize];
        for (int i = 0; i < GroupSize; i++) begin
          if (g * GroupSize + i < Values) begin
            best[i]  = value_i[g*GroupSize+i];
            where[i] = IdxBits'(g * GroupSize + i);
          end else begin
            best[i]  = '0;
            where[i] = '0;
          end
        end
        for (int span = 1; span < GroupSize; span = span * 2) begin
          for (int i = 0; i + span < GroupSize; i = i + 2 * span) begin
            if (best[i+span] > best[i]) begin
              best[i]  = best[i+span];
              where[i] = where[i+span];
            end
          end
        end
        group_max_q[g]   <= best[0];
        group_index_q[g] <= where[0];
      end
    end
  end

  // FINAL STAGE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      max_o   <= '0;
      index_o <= '0;
    end else begin
      logic [  Width-1:0] best [Groups];
      logic [IdxBits-1:0] where[Groups];
      for (int g = 0; g < Groups; g++) begin
        best[g]  = group_max_q[g];
        where[g] = group_index_q[g];
      end
      for (int span = 1; span < Groups; span = span * 2) begin
        for (int g = 0; g + span < Groups; g = g + 2 * span) begin
          if (best[g+span] > best[g]) begin
            best[g]  = best[g+span];
            where[g] = where[g+span];
          end
        end
      end
      max_o   <= best[0];
      index_o <= where[0];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(index_o) < Values)
  else $error("bfh_seq_argmax: index out of range");
`endif

endmodule

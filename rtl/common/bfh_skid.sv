// Two-entry skid buffer that registers both valid and ready.
module bfh_skid #(
    parameter type T = logic [7:0]
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic in_valid_i,
    output logic in_ready_o,
    input  T     in_data_i,
    output logic out_valid_o,
    input  logic out_ready_i,
    output T     out_data_o
);

  logic main_valid;
  logic skid_valid;
  T     main_data;
  T     skid_data;

  assign in_ready_o  = !skid_valid;
  assign out_valid_o = main_valid;
  assign out_data_o  = main_data;

  // CONTROL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      main_valid <= 1'b0;
      skid_valid <= 1'b0;
    end else begin
      if (!main_valid || out_ready_i) begin
        main_valid <= skid_valid || in_valid_i;
        skid_valid <= 1'b0;
      end else if (in_valid_i && in_ready_o) begin
        skid_valid <= 1'b1;
      end
    end
  end

  // DATA
  always_ff @(posedge clk_i) begin
    if (!main_valid || out_ready_i) begin
      main_data <= skid_valid ? skid_data : in_data_i;
    end else if (in_valid_i && in_ready_o) begin
      skid_data <= in_data_i;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({in_valid_i, out_ready_i}))
  else $error("bfh_skid: unknown handshake");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_data_o))
  else $error("bfh_skid: output changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni) skid_valid |-> main_valid)
  else $error("bfh_skid: skid entry without main entry");
`endif

endmodule

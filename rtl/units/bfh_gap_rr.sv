// Round-robin pick of one request per cycle.
module bfh_gap_rr #(
    parameter int unsigned Requests = 64
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic [        Requests-1:0] req_i,
    input  logic                        take_i,
    output logic                        valid_o,
    output logic [$clog2(Requests)-1:0] index_o
);

  localparam int unsigned IdxBits = $clog2(Requests);

  logic [ IdxBits-1:0] start_q;
  logic [Requests-1:0] upper;
  logic [ IdxBits-1:0] upper_index;
  logic [ IdxBits-1:0] any_index;

  // SEARCH FROM THE POINTER, THEN FROM ZERO
  always_comb begin
    for (int i = 0; i < Requests; i++) begin
      upper[i] = req_i[i] && (IdxBits'(i) >= start_q);
    end
    upper_index = '0;
    any_index   = '0;
    for (int i = Requests - 1; i >= 0; i--) begin
      if (upper[i]) upper_index = IdxBits'(i);
      if (req_i[i]) any_index = IdxBits'(i);
    end
  end

  assign valid_o = |req_i;
  assign index_o = (|upper) ? upper_index : any_index;

  // POINTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q <= '0;
    end else if (take_i && valid_o) begin
      start_q <= index_o + 1'b1;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> req_i[index_o])
  else $error("bfh_gap_rr: grant without request");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(take_i))
  else $error("bfh_gap_rr: unknown take");
`endif

endmodule

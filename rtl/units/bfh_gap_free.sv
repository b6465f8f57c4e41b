// Free entry picks of the gap table, offered one cycle ahead of their use.
module bfh_gap_free #(
    parameter int unsigned Entries = 64
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic [        Entries-1:0] free_i,        // entries free from registers alone
    input  logic                       op_alloc_i,
    input  logic [$clog2(Entries)-1:0] op_index_i,
    output logic                       free_valid_o,
    output logic [$clog2(Entries)-1:0] free_index_o
);

  localparam int unsigned IdxBits = $clog2(Entries);

  function automatic logic [IdxBits-1:0] lowest(input logic [Entries-1:0] vec);
    logic [IdxBits-1:0] index;
    index = '0;
    for (int i = Entries - 1; i >= 0; i--) begin
      if (vec[i]) index = IdxBits'(i);
    end
    return index;
  endfunction

  function automatic logic [IdxBits-1:0] highest(input logic [Entries-1:0] vec);
    logic [IdxBits-1:0] index;
    index = '0;
    for (int i = 0; i < Entries; i++) begin
      if (vec[i]) index = IdxBits'(i);
    end
    return index;
  endfunction

  // PICKS
  // Two free entries are picked a cycle ahead, the lowest and the highest.
  // seq_arb allocates the entry it was offered in the cycle before, so when
  // the operation in flight takes the low pick the high one is offered. For
  // the same reason an allocation can only take the entry offered then, and
  // the picks are worked out from registers both with and without it. The
  // operation only selects between the two, which keeps it off the encoders.
  logic [IdxBits-1:0] offered_q;  // entry offered in the cycle before
  logic [Entries-1:0] free_rest;  // free entries but the offered one
  logic               free_low_valid_q;
  logic [IdxBits-1:0] free_low_q;
  logic               free_high_valid_q;  // a second free entry
  logic [IdxBits-1:0] free_high_q;
  logic               free_low_taken;

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      free_rest[i] = free_i[i] && (offered_q != IdxBits'(i));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offered_q         <= '0;
      free_low_valid_q  <= 1'b0;
      free_low_q        <= '0;
      free_high_valid_q <= 1'b0;
      free_high_q       <= '0;
    end else begin
      offered_q <= free_index_o;
      if (op_alloc_i) begin
        free_low_valid_q  <= |free_rest;
        free_low_q        <= lowest(free_rest);
        free_high_valid_q <= lowest(free_rest) != highest(free_rest);
        free_high_q       <= highest(free_rest);
      end else begin
        free_low_valid_q  <= |free_i;
        free_low_q        <= lowest(free_i);
        free_high_valid_q <= lowest(free_i) != highest(free_i);
        free_high_q       <= highest(free_i);
      end
    end
  end

  assign free_low_taken = op_alloc_i && op_index_i == free_low_q;
  assign free_valid_o   = free_low_taken ? free_high_valid_q : free_low_valid_q;
  assign free_index_o   = free_low_taken ? free_high_q : free_low_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   op_alloc_i && free_valid_o |-> free_index_o != op_index_i)
  else $error("bfh_gap_free: entry in flight offered again");
  assert property (@(posedge clk_i) disable iff (!rst_ni) op_alloc_i |-> op_index_i == offered_q)
  else $error("bfh_gap_free: allocation of an entry not offered in the cycle before");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(op_alloc_i))
  else $error("bfh_gap_free: unknown allocation");
`endif

endmodule

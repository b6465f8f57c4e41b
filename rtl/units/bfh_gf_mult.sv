// GF(2^128) multiplier in GCM bit order, three pipeline stages.
module bfh_gf_mult (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         valid_i,
    input  logic [127:0] a_i,
    input  logic [127:0] b_i,
    output logic         valid_o,
    output logic [127:0] product_o
);

  localparam int unsigned Width = 128;
  localparam int unsigned DigitW = 32;
  localparam int unsigned Digits = Width / DigitW;
  localparam int unsigned PartW = Width + DigitW - 1;
  localparam int unsigned ProductW = 2 * Width - 1;
  localparam int unsigned FoldW = Width + 6;  // after the first fold, x^0 .. x^133

  // Bit i of a polynomial below is the coefficient of x^i. GCM puts x^0 in
  // the first bit of the block, which is bit 127 of the port.
  logic [   Width-1:0] poly_a_q;
  logic [   Width-1:0] poly_b_q;
  logic [   PartW-1:0] part      [Digits];
  logic [ProductW-1:0] product;
  logic [   FoldW-1:0] fold;
  logic [   FoldW-1:0] fold_q;
  logic [   Width-1:0] reduced;
  logic [   Width-1:0] reduced_q;
  logic [         2:0] valid_q;

  function automatic logic [Width-1:0] reflect(input logic [Width-1:0] value);
    logic [Width-1:0] result;
    for (int i = 0; i < Width; i++) begin
      result[i] = value[Width-1-i];
    end
    return result;
  endfunction

  // STAGE 2: DIGIT PRODUCTS, FULL PRODUCT AND FIRST FOLD
  // Stage 1 only registers the operands. The caller selects them late, so
  // they never reach the product array in the cycle they arrive.
  always_comb begin
    for (int d = 0; d < Digits; d++) begin
      part[d] = '0;
      for (int j = 0; j < DigitW; j++) begin
        part[d] = part[d] ^ ({PartW{poly_a_q[d*DigitW+j]}} & (PartW'(poly_b_q) << j));
      end
    end
  end

  // x^128 = x^7 + x^2 + x + 1, so the upper half folds in at shifts 0, 1, 2
  // and 7. Its top six bits land above x^127 again and fold once more.
  always_comb begin
    product = '0;
    for (int d = 0; d < Digits; d++) begin
      product = product ^ (ProductW'(part[d]) << (d * DigitW));
    end
  end

  always_comb begin
    logic [FoldW-1:0] high;
    high = FoldW'(product[ProductW-1:Width]);
    fold = FoldW'(product[Width-1:0]) ^ high ^ (high << 1) ^ (high << 2) ^ (high << 7);
  end

  // STAGE 3: SECOND FOLD
  always_comb begin
    logic [Width-1:0] high;
    high = Width'(fold_q[FoldW-1:Width]);
    reduced = fold_q[Width-1:0] ^ high ^ (high << 1) ^ (high << 2) ^ (high << 7);
  end

  // PIPELINE REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[1:0], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      poly_a_q <= reflect(a_i);
      poly_b_q <= reflect(b_i);
    end
    if (valid_q[0]) begin
      fold_q <= fold;
    end
    if (valid_q[1]) begin
      reduced_q <= reduced;
    end
  end

  assign valid_o   = valid_q[2];
  assign product_o = reflect(reduced_q);

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(valid_i))
  else $error("bfh_gf_mult: unknown valid");
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |=> ##2 valid_o)
  else $error("bfh_gf_mult: latency");
`endif

endmodule

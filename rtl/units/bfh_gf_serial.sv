// Digit-serial GF(2^128) multiplier in GCM bit order for the key loader.
module bfh_gf_serial #(
    parameter int unsigned DigitW = 4
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         start_i,
    input  logic         stop_i,    // abandons the product in progress
    input  logic [127:0] a_i,
    input  logic [127:0] b_i,
    output logic         busy_o,
    output logic         done_o,    // pulse, product_o holds the result from then on
    output logic [127:0] product_o
);

  localparam int unsigned Width = 128;
  localparam int unsigned Steps = Width / DigitW;
  localparam int unsigned StepW = $clog2(Steps + 1);
  localparam logic [Width-1:0] Reduction = {8'he1, 120'h0};

  logic             busy;
  logic [StepW-1:0] steps_left;
  logic [Width-1:0] a_shift;
  logic [Width-1:0] b;
  logic [Width-1:0] z;
  logic [Width-1:0] z_next;

  // HORNER STEPS
  // Bit 0 of a block is the coefficient of x^127, so a is taken from bit 0
  // upwards, and a multiply by x is a right shift with the reduction folded
  // in at the top.
  always_comb begin
    z_next = z;
    for (int j = 0; j < DigitW; j++) begin
      z_next = (z_next >> 1) ^ (z_next[0] ? Reduction : '0) ^ (a_shift[j] ? b : '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy       <= 1'b0;
      steps_left <= '0;
      done_o     <= 1'b0;
    end else begin
      done_o <= busy && (steps_left == StepW'(1)) && !stop_i;
      if (stop_i) begin
        busy <= 1'b0;
      end else if (start_i) begin
        busy       <= 1'b1;
        steps_left <= StepW'(Steps);
      end else if (busy) begin
        busy       <= (steps_left != StepW'(1));
        steps_left <= steps_left - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      a_shift <= a_i;
      b       <= b_i;
      z       <= '0;
    end else if (busy) begin
      a_shift <= a_shift >> DigitW;
      z       <= z_next;
    end
  end

  assign busy_o    = busy;
  assign product_o = z;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (Width % DigitW == 0)
    else $error("bfh_gf_serial: digit width must divide 128");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(start_i))
  else $error("bfh_gf_serial: unknown start");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(stop_i))
  else $error("bfh_gf_serial: unknown stop");
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !busy && !stop_i)
  else $error("bfh_gf_serial: start while busy");
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i ##1 !stop_i [* Steps] |=> done_o)
  else $error("bfh_gf_serial: latency");
`endif

endmodule

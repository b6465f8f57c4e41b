// Two-port RAM wrapper, one read and one write port, one cycle read latency.
module bfh_ram_1r1w #(
    parameter int unsigned Words = 64,
    parameter int unsigned Width = 32
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     we_i,
    input  logic [$clog2(Words)-1:0] waddr_i,
    input  logic [        Width-1:0] wdata_i,
    input  logic                     re_i,
    input  logic [$clog2(Words)-1:0] raddr_i,
    output logic [        Width-1:0] rdata_o
);

  // BEHAVIOURAL MODEL
  // A read of the word being written in the same cycle returns the old word,
  // as the register-file macros do.
  logic [Width-1:0] mem[Words];

  always_ff @(posedge clk_i) begin
    if (we_i) begin
      mem[waddr_i] <= wdata_i;
    end
    if (re_i) begin
      rdata_o <= mem[raddr_i];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({we_i, re_i}))
  else $error("bfh_ram_1r1w: unknown enable");
  assert property (@(posedge clk_i) disable iff (!rst_ni) we_i |-> !$isunknown(waddr_i))
  else $error("bfh_ram_1r1w: unknown write address");
  assert property (@(posedge clk_i) disable iff (!rst_ni) re_i |-> !$isunknown(raddr_i))
  else $error("bfh_ram_1r1w: unknown read address");
`endif

endmodule

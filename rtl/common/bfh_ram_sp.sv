// Single-port RAM wrapper with one cycle read latency.
module bfh_ram_sp #(
    parameter int unsigned Words = 64,
    parameter int unsigned Width = 32
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     en_i,
    input  logic                     we_i,
    input  logic [$clog2(Words)-1:0] addr_i,
    input  logic [        Width-1:0] wdata_i,
    output logic [        Width-1:0] rdata_o
);

  // BEHAVIOURAL MODEL
  // Words start unknown, so a read of an unwritten word returns X.
  logic [Width-1:0] mem[Words];

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      if (we_i) begin
        mem[addr_i] <= wdata_i;
      end else begin
        rdata_o <= mem[addr_i];
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) en_i |-> !$isunknown({we_i, addr_i}))
  else $error("bfh_ram_sp: unknown control");
  assert property (@(posedge clk_i) disable iff (!rst_ni) en_i |-> 32'(addr_i) < Words)
  else $error("bfh_ram_sp: address out of range");
`endif

endmodule

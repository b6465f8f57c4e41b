// Simulation model of the platform's single-port RAM macro fakeram7_64x28.
module fakeram7_64x28 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 5:0] addr_in,
    input  logic [27:0] wd_in,
    output logic [27:0] rd_out
);

  localparam int unsigned Words = 64;
  localparam int unsigned Width = 28;

  // The Liberty view gives the pins and timing but no function. The output
  // holds from one read to the next and a write leaves it alone, which the
  // RAM wrappers rely on.
  logic [Width-1:0] mem[Words];

  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end
  end

  // ASSERTIONS
  assert property (@(posedge clk) ce_in |-> !$isunknown({we_in, addr_in}))
  else $error("fakeram7_64x28: unknown control");

endmodule

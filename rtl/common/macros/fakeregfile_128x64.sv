// Simulation model of the platform's two-port register-file macro fakeregfile_128x64.
module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        wclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  localparam int unsigned Words = 128;
  localparam int unsigned Width = 64;

  // The Liberty view gives the pins and timing but no function. The output
  // holds from one read to the next, and a read of the row being written
  // returns the old row. The RAM wrappers rely on both.
  logic [Width-1:0] mem[Words];

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

  // ASSERTIONS
  assert property (@(posedge wclk) wen_in |-> !$isunknown({waddr_in, wmask_in}))
  else $error("fakeregfile_128x64: unknown write address or mask");
  assert property (@(posedge rclk) ren_in |-> !$isunknown(raddr_in))
  else $error("fakeregfile_128x64: unknown read address");

endmodule

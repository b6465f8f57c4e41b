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

  localparam int unsigned AddrW = $clog2(Words);

`ifdef BFH_RAM_MACROS
  localparam int unsigned FlopBitsMax = 4096;
  localparam bit UseMacros = (Words * Width > FlopBitsMax);
`else
  localparam bit UseMacros = 1'b0;
`endif

  // MACRO TILING
  // The register-file macros are 64 bits wide with a bit write mask. Narrow
  // words are packed up to four to a row and written under the mask, which
  // cuts the number of banks by the same factor.
  localparam int unsigned MacroW = 64;
  localparam int unsigned Lanes = (4 * Width <= MacroW) ? 4 : (2 * Width <= MacroW) ? 2 : 1;
  localparam int unsigned LaneW = $clog2(Lanes);
  localparam int unsigned LaneSelW = (Lanes > 1) ? LaneW : 1;
  localparam int unsigned Rows = (Words + Lanes - 1) / Lanes;
  localparam int unsigned MacroDepth = (Rows <= 64) ? 64 : 128;
  localparam int unsigned MacroAddrW = $clog2(MacroDepth);
  localparam int unsigned Columns = (Lanes * Width + MacroW - 1) / MacroW;
  localparam int unsigned RowW = Columns * MacroW;
  localparam int unsigned Banks = (Rows + MacroDepth - 1) / MacroDepth;
  localparam int unsigned BankW = (Banks > 1) ? $clog2(Banks) : 1;
  localparam int unsigned BankSlots = 2 ** BankW;

  if (UseMacros) begin : g_macros

    // ROW, LANE AND BANK
    logic [     AddrW-1:0]           write_row;
    logic [     AddrW-1:0]           read_row;
    logic [  LaneSelW-1:0]           write_lane;
    logic [     BankW-1:0]           write_bank;
    logic [     BankW-1:0]           read_bank;
    logic [     BankW-1:0]           read_bank_q;
    logic [MacroAddrW-1:0]           write_addr;
    logic [MacroAddrW-1:0]           read_addr;
    logic [      RowW-1:0]           row_wdata;
    logic [      RowW-1:0]           row_wmask;
    // Bits past the last word of a row are padding.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [      RowW-1:0]           row_rdata;
    /* verilator lint_on UNUSEDSIGNAL */
    wire  [ BankSlots-1:0][RowW-1:0] bank_rdata;

    assign write_row  = waddr_i >> LaneW;
    assign read_row   = raddr_i >> LaneW;
    assign write_lane = (Lanes > 1) ? LaneSelW'(waddr_i) : '0;
    assign write_addr = MacroAddrW'(write_row);
    assign read_addr  = MacroAddrW'(read_row);
    assign write_bank = (Banks > 1) ? BankW'(write_row >> MacroAddrW) : '0;
    assign read_bank  = (Banks > 1) ? BankW'(read_row >> MacroAddrW) : '0;

    // WRITE LANE
    assign row_wdata  = RowW'({Lanes{wdata_i}});

    always_comb begin
      row_wmask = '0;
      for (int lane = 0; lane < Lanes; lane++) begin
        if (write_lane == LaneSelW'(lane)) begin
          row_wmask[lane*Width+:Width] = '1;
        end
      end
    end

    // READ SELECT
    // Bank and lane of the last read hold the output through idle cycles, as
    // in the flop model.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_bank_q <= '0;
      end else if (re_i) begin
        read_bank_q <= read_bank;
      end
    end

    assign row_rdata = bank_rdata[read_bank_q];

    if (Lanes > 1) begin : g_lane_select
      logic [LaneSelW-1:0] read_lane_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          read_lane_q <= '0;
        end else if (re_i) begin
          read_lane_q <= LaneSelW'(raddr_i);
        end
      end

      assign rdata_o = row_rdata[read_lane_q*Width+:Width];
    end else begin : g_whole_row
      assign rdata_o = row_rdata[Width-1:0];
    end

    // Slots past the last bank read zero, so the select never leaves the array.
    for (genvar b = Banks; b < BankSlots; b++) begin : g_no_bank
      assign bank_rdata[b] = '0;
    end

    // MACROS
    for (genvar b = 0; b < Banks; b++) begin : g_bank
      logic bank_write;
      logic bank_read;

      assign bank_write = we_i && (write_bank == BankW'(b));
      assign bank_read  = re_i && (read_bank == BankW'(b));

      for (genvar c = 0; c < Columns; c++) begin : g_column
        localparam int unsigned Low = c * MacroW;

        if (MacroDepth == 64) begin : g_64x64
          fakeregfile_64x64 macro (
              .rclk     (clk_i),
              .wclk     (clk_i),
              .ren_in   (bank_read),
              .raddr_in (read_addr),
              .rdata_out(bank_rdata[b][Low+:MacroW]),
              .wen_in   (bank_write),
              .waddr_in (write_addr),
              .wdata_in (row_wdata[Low+:MacroW]),
              .wmask_in (row_wmask[Low+:MacroW])
          );
        end else begin : g_128x64
          fakeregfile_128x64 macro (
              .rclk     (clk_i),
              .wclk     (clk_i),
              .ren_in   (bank_read),
              .raddr_in (read_addr),
              .rdata_out(bank_rdata[b][Low+:MacroW]),
              .wen_in   (bank_write),
              .waddr_in (write_addr),
              .wdata_in (row_wdata[Low+:MacroW]),
              .wmask_in (row_wmask[Low+:MacroW])
          );
        end
      end
    end

  end else begin : g_flops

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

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

  localparam int unsigned AddrW = $clog2(Words);

`ifdef BFH_RAM_MACROS
  localparam int unsigned FlopBitsMax = 4096;
  localparam bit UseMacros = (Words * Width > FlopBitsMax);
`else
  localparam bit UseMacros = 1'b0;
`endif

  // MACRO TILING
  // Each depth class has a wide main macro and a narrow tail macro for the
  // bits left over. A tail that would be as wide as a main macro becomes one.
  localparam int unsigned MacroDepth = (Words <= 64) ? 64 : (Words <= 128) ? 128 :
                                       (Words <= 256) ? 256 : 2048;
  localparam int unsigned MainW = (MacroDepth == 64) ? 256 : (MacroDepth == 128) ? 64 :
                                  (MacroDepth == 256) ? 256 : 39;
  localparam int unsigned TailW = (MacroDepth == 64) ? 28 : (MacroDepth == 128) ? 64 :
                                  (MacroDepth == 256) ? 34 : 39;
  localparam int unsigned MacroAddrW = $clog2(MacroDepth);
  localparam int unsigned FullMains = Width / MainW;
  localparam int unsigned RestW = Width - FullMains * MainW;
  localparam int unsigned RestTails = (RestW + TailW - 1) / TailW;
  localparam bit RestAsMain = (RestTails * TailW >= MainW);
  localparam int unsigned Mains = FullMains + ((RestW != 0 && RestAsMain) ? 1 : 0);
  localparam int unsigned Tails = RestAsMain ? 0 : RestTails;
  localparam int unsigned Columns = Mains + Tails;
  localparam int unsigned RowW = Mains * MainW + Tails * TailW;
  localparam int unsigned Banks = (Words + MacroDepth - 1) / MacroDepth;
  localparam int unsigned BankW = (Banks > 1) ? $clog2(Banks) : 1;
  localparam int unsigned BankSlots = 2 ** BankW;

  if (UseMacros) begin : g_macros

    // BANK SELECT
    logic [MacroAddrW-1:0]           macro_addr;
    logic [     BankW-1:0]           bank;
    logic [     BankW-1:0]           read_bank_q;
    logic [      RowW-1:0]           row_wdata;
    wire  [ BankSlots-1:0][RowW-1:0] bank_rdata;

    if (Banks > 1) begin : g_banked
      assign macro_addr = addr_i[MacroAddrW-1:0];
      assign bank       = BankW'(addr_i[AddrW-1:MacroAddrW]);
    end else begin : g_single
      assign macro_addr = MacroAddrW'(addr_i);
      assign bank       = '0;
    end

    assign row_wdata = RowW'(wdata_i);

    // The read data stays on the bank of the last read, through writes and
    // idle cycles, as in the flop model.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_bank_q <= '0;
      end else if (en_i && !we_i) begin
        read_bank_q <= bank;
      end
    end

    assign rdata_o = bank_rdata[read_bank_q][Width-1:0];

    // Slots past the last bank read zero, so the select never leaves the array.
    for (genvar b = Banks; b < BankSlots; b++) begin : g_no_bank
      assign bank_rdata[b] = '0;
    end

    // MACROS
    for (genvar b = 0; b < Banks; b++) begin : g_bank
      logic bank_en;

      assign bank_en = en_i && (bank == BankW'(b));

      for (genvar c = 0; c < Columns; c++) begin : g_column
        localparam bit IsMain = (c < Mains);
        localparam int unsigned Low = IsMain ? c * MainW : Mains * MainW + (c - Mains) * TailW;

        if (MacroDepth == 64 && IsMain) begin : g_64x256
          fakeram7_64x256 macro (
              .clk    (clk_i),
              .ce_in  (bank_en),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (row_wdata[Low+:256]),
              .rd_out (bank_rdata[b][Low+:256])
          );
        end else if (MacroDepth == 64) begin : g_64x28
          fakeram7_64x28 macro (
              .clk    (clk_i),
              .ce_in  (bank_en),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (row_wdata[Low+:28]),
              .rd_out (bank_rdata[b][Low+:28])
          );
        end else if (MacroDepth == 128) begin : g_128x64
          fakeram7_128x64 macro (
              .clk    (clk_i),
              .ce_in  (bank_en),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (row_wdata[Low+:64]),
              .rd_out (bank_rdata[b][Low+:64])
          );
        end else if (MacroDepth == 256 && IsMain) begin : g_256x256
          fakeram7_256x256 macro (
              .clk    (clk_i),
              .ce_in  (bank_en),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (row_wdata[Low+:256]),
              .rd_out (bank_rdata[b][Low+:256])
          );
        end else if (MacroDepth == 256) begin : g_256x34
          fakeram7_256x34 macro (
              .clk    (clk_i),
              .ce_in  (bank_en),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (row_wdata[Low+:34]),
              .rd_out (bank_rdata[b][Low+:34])
          );
        end else begin : g_2048x39
          fakeram7_2048x39 macro (
              .clk    (clk_i),
              .ce_in  (bank_en),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (row_wdata[Low+:39]),
              .rd_out (bank_rdata[b][Low+:39])
          );
        end
      end
    end

  end else begin : g_flops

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

  end

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) en_i |-> !$isunknown({we_i, addr_i}))
  else $error("bfh_ram_sp: unknown control");
  assert property (@(posedge clk_i) disable iff (!rst_ni) en_i |-> 32'(addr_i) < Words)
  else $error("bfh_ram_sp: address out of range");
`endif

endmodule

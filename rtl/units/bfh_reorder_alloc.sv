// Cell allocator of the reorder buffer, a bump pointer and then a free list.
module bfh_reorder_alloc #(
    parameter bfh_pkg::bfh_cfg_t Cfg     = bfh_pkg::BfhCfgEnc,
    parameter int unsigned       Clients = 3
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic                                             free_valid_i,
    input  logic [   bfh_pkg::CellW-1:0]                     free_cell_i,
    output logic [          Clients-1:0]                     cell_valid_o,
    output logic [          Clients-1:0][bfh_pkg::CellW-1:0] cell_o,
    input  logic [          Clients-1:0]                     cell_take_i,
    output logic                                             clear_valid_o,
    output logic [   bfh_pkg::CellW-1:0]                     clear_cell_o,
    output logic [bfh_pkg::CellCntW-1:0]                     free_count_o
);

  import bfh_pkg::*;

  localparam int unsigned Cells = Cfg.Cells;
  localparam int unsigned ListCntW = $clog2(Cells + 1);

  logic [CellCntW-1:0]            bump;
  logic                           bump_left;
  logic                           list_valid;
  logic [   CellW-1:0]            list_cell;
  logic                           list_pop;
  logic [ListCntW-1:0]            list_count;
  logic [ Clients-1:0]            open;  // register empty or emptied this cycle
  logic [ Clients-1:0]            fill;
  logic                           fill_any;
  logic [   CellW-1:0]            fill_cell;
  logic [ Clients-1:0]            held_valid;
  logic [ Clients-1:0][CellW-1:0] held_cell;

  // FREE LIST
  bfh_reorder_queue #(
      .T(logic [CellW-1:0]),
      .Depth(Cells)
  ) free_list (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_i(free_valid_i),
      .push_data_i(free_cell_i),
      .pop_valid_o(list_valid),
      .pop_ready_i(list_pop),
      .pop_data_o(list_cell),
      .count_o(list_count)
  );

  // SOURCE SELECT
  // Cells above the bump pointer have never been used, so the free list only
  // takes over once the pointer reaches the end.
  assign bump_left = (bump < CellCntW'(Cells));
  assign fill_cell = bump_left ? bump[CellW-1:0] : list_cell;
  assign open = ~held_valid | cell_take_i;

  // Fixed priority, lowest client first. Writers take a cell in four cycles
  // at most, so the handle register is never kept waiting for long.
  always_comb begin
    fill = '0;
    for (int i = 0; i < Clients; i++) begin
      if (open[i] && fill == '0) begin
        fill[i] = 1'b1;
      end
    end
    if (!bump_left && !list_valid) begin
      fill = '0;
    end
  end

  assign fill_any = (fill != '0);
  assign list_pop = fill_any && !bump_left;

  // PREFETCH REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bump       <= '0;
      held_valid <= '0;
    end else begin
      if (fill_any && bump_left) begin
        bump <= bump + 1'b1;
      end
      held_valid <= (held_valid & ~cell_take_i) | fill;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < Clients; i++) begin
      if (fill[i]) begin
        held_cell[i] <= fill_cell;
      end
    end
  end

  assign cell_valid_o = held_valid;
  assign cell_o = held_cell;
  assign clear_valid_o = fill_any;
  assign clear_cell_o = fill_cell;
  assign free_count_o = (CellCntW'(Cells) - bump) + CellCntW'(list_count);

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) (cell_take_i & ~held_valid) == '0)
  else $error("bfh_reorder_alloc: cell taken from an empty register");
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_count_o <= CellCntW'(Cells))
  else $error("bfh_reorder_alloc: more free cells than cells");
  for (genvar i = 0; i < Clients; i++) begin : gen_stable
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     held_valid[i] && !cell_take_i[i] |=> held_valid[i] && $stable(
        held_cell[i]
    ))
    else $error("bfh_reorder_alloc: offered cell changed before it was taken");
  end
`endif

endmodule

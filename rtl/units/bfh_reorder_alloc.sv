// Cell allocator of the reorder buffer, a bump pointer and then a free list.
module bfh_reorder_alloc #(
    parameter bfh_pkg::bfh_cfg_t Cfg     = bfh_pkg::BfhCfgEnc,
    parameter int unsigned       Clients = 3,
    parameter int unsigned       Writers = 2   // the first clients, which may wait for a cell
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic                                             free_valid_i,
    input  logic [   bfh_pkg::CellW-1:0]                     free_cell_i,
    output logic [          Clients-1:0]                     cell_valid_o,
    output logic [          Clients-1:0][bfh_pkg::CellW-1:0] cell_o,
    input  logic [          Clients-1:0]                     cell_take_i,
    input  logic [          Writers-1:0]                     cell_want_i,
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
  logic                           source_empty;
  logic [ Clients-1:0]            donate_to;
  logic [ Clients-1:0]            donate_from;
  logic                           donate;
  logic [   CellW-1:0]            donate_cell;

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

  // DONATION
  // With no free cell left, a writer that waits for a cell takes the one
  // held for another client, the other writer's first and then the handle
  // register's. Each cell that a store was promised then stays in reach,
  // however the prefetch registers stand when the promises run out.
  assign source_empty = !bump_left && !list_valid;

  always_comb begin
    donate_to   = '0;
    donate_from = '0;
    if (source_empty) begin
      for (int w = 0; w < Writers; w++) begin
        if (cell_want_i[w] && !held_valid[w] && donate_to == '0) begin
          for (int d = 0; d < Clients; d++) begin
            if (d != w && held_valid[d] && !cell_take_i[d] && (d >= Writers || !cell_want_i[d]) &&
                donate_from == '0) begin
              donate_to[w]   = 1'b1;
              donate_from[d] = 1'b1;
            end
          end
        end
      end
    end
  end

  assign donate = (donate_to != '0);

  always_comb begin
    donate_cell = held_cell[0];
    for (int i = 0; i < Clients; i++) begin
      if (donate_from[i]) begin
        donate_cell = held_cell[i];
      end
    end
  end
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
      held_valid <= (held_valid & ~cell_take_i & ~donate_from) | fill | donate_to;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < Clients; i++) begin
      if (fill[i]) begin
        held_cell[i] <= fill_cell;
      end
      if (donate_to[i]) begin
        held_cell[i] <= donate_cell;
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
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(donate && fill_any))
  else $error("bfh_reorder_alloc: cell donated while a free cell is left");
  for (genvar i = 0; i < Clients; i++) begin : gen_stable
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     held_valid[i] && !cell_take_i[i] && !donate_from[i] |=> held_valid[i] &&
                     $stable(
        held_cell[i]
    ))
    else $error("bfh_reorder_alloc: offered cell changed before it was taken");
  end
`endif

endmodule

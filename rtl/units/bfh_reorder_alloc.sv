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
    input  logic [bfh_pkg::CellCntW-1:0]                     promise_i,     // cells a store adds for its writer
    output logic [                  1:0]                     clear_valid_o,
    output logic [                  1:0][bfh_pkg::CellW-1:0] clear_cell_o,
    output logic [bfh_pkg::CellCntW-1:0]                     free_count_o
);

  import bfh_pkg::*;

  localparam int unsigned Cells = Cfg.Cells;
  localparam int unsigned Banks = 2;
  localparam int unsigned BankDepth = (Cells + 1) / 2;
  localparam int unsigned BankCntW = $clog2(BankDepth + 1);
  localparam int unsigned Handle = Clients - 1;  // the last client holds the packet handle
  localparam int unsigned HeldW = $clog2(Writers + 1);

  // BUMP POINTER
  logic [CellCntW-1:0] bump;
  logic                bump_left;
  logic                bump_two;  // two cells left above the pointer

  // FREE LIST BANKS
  logic [   Banks-1:0]                 bank_push;
  logic [   Banks-1:0]                 bank_valid;
  logic [   Banks-1:0]                 bank_pop;
  logic [   Banks-1:0][   CellW-1:0]   bank_cell;
  logic [   Banks-1:0][BankCntW-1:0]   bank_count;
  logic [   Banks-1:0]                 bank_more;  // bank holds one cell more than the other
  logic [   Banks-1:0]                 bank_more_next;
  logic                                single_bank;  // bank of a single pop

  // FILL
  logic [         1:0]                 reach;  // free cells that can be handed out now
  logic [ Clients-1:0]                 open;  // register empty or emptied this cycle
  logic [ Clients-1:0]                 fill_first;
  logic [ Clients-1:0]                 fill_second;
  logic [ Clients-1:0]                 fill;
  logic                                first_any;
  logic                                second_any;
  logic [   CellW-1:0]                 first_cell;
  logic [   CellW-1:0]                 second_cell;
  logic [ Clients-1:0]                 held_valid;
  logic [ Clients-1:0][   CellW-1:0]   held_cell;
  logic                                source_empty;

  // DONATION AND RECLAIM
  logic [ Clients-1:0]                 donate_to;
  logic [ Clients-1:0]                 donate_from;
  logic                                donate;
  logic [   CellW-1:0]                 donate_cell;
  logic [CellCntW-1:0]                 promised;  // cells the writers have still to take
  logic [  CellCntW:0]                 promise_total;
  logic [   HeldW-1:0]                 writer_held;
  logic [   HeldW-1:0]                 writer_takes;
  logic                                spare;  // a writer holds a cell that no store needs
  logic [ Clients-1:0]                 reclaim_from;
  logic                                reclaim;
  logic [   CellW-1:0]                 reclaim_cell;

  // FREE LIST
  // Two banks, each with its own RAM read, so two registers can be filled in
  // one cycle. A freed cell goes to the bank with fewer cells and a single
  // pop takes from the bank with more, which keeps the banks within one cell
  // of each other and makes one bank empty only when the other holds at most
  // one cell.
  assign bank_push[0] = free_valid_i && !bank_more[0];
  assign bank_push[1] = free_valid_i && bank_more[0];

  for (genvar b = 0; b < Banks; b++) begin : gen_bank
    bfh_reorder_queue #(
        .T(logic [CellW-1:0]),
        .Depth(BankDepth),
        .Bypass(1'b1)
    ) free_list (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .push_i(bank_push[b]),
        .push_data_i(free_cell_i),
        .pop_valid_o(bank_valid[b]),
        .pop_ready_i(bank_pop[b]),
        .pop_data_o(bank_cell[b]),
        .count_o(bank_count[b])
    );
  end

  // SOURCE SELECT
  // Cells above the bump pointer have never been used, so the free list only
  // takes over once the pointer reaches the end.
  assign bump_left = (bump < CellCntW'(Cells));
  assign bump_two = (bump < CellCntW'(Cells - 1));
  assign single_bank = bank_valid[1] && (!bank_valid[0] || bank_more[1]);

  always_comb begin
    if (bump_left) begin
      reach = bump_two ? 2'd2 : 2'd1;
    end else begin
      reach = 2'(bank_valid[0]) + 2'(bank_valid[1]);
    end
  end

  assign source_empty = (reach == '0);
  assign open = ~held_valid | cell_take_i;

  // The handle register goes first, so a store in the next cycle finds a
  // handle, and the second cell of the cycle goes to the first open writer.
  always_comb begin
    fill_first  = '0;
    fill_second = '0;
    if (open[Handle]) begin
      fill_first[Handle] = 1'b1;
    end
    for (int i = 0; i < Handle; i++) begin
      if (open[i]) begin
        if (fill_first == '0) begin
          fill_first[i] = 1'b1;
        end else if (fill_second == '0) begin
          fill_second[i] = 1'b1;
        end
      end
    end
    if (reach == '0) begin
      fill_first = '0;
    end
    if (reach != 2'd2) begin
      fill_second = '0;
    end
  end

  assign first_any = (fill_first != '0);
  assign second_any = (fill_second != '0);
  assign fill = fill_first | fill_second;

  // Two cells of one cycle come from both banks, or from the pointer and the
  // cell above it.
  always_comb begin
    if (bump_left) begin
      first_cell  = bump[CellW-1:0];
      second_cell = bump[CellW-1:0] + 1'b1;
    end else if (second_any) begin
      first_cell  = bank_cell[0];
      second_cell = bank_cell[1];
    end else begin
      first_cell  = bank_cell[single_bank];
      second_cell = bank_cell[1];
    end
  end

  always_comb begin
    bank_pop = '0;
    if (!bump_left) begin
      if (second_any) begin
        bank_pop = '1;
      end else if (first_any) begin
        bank_pop[single_bank] = 1'b1;
      end
    end
  end

  // Balance after this cycle's push and pops, a difference of -1, 0 or 1
  always_comb begin
    int lean;
    lean = int'(bank_more[0]) - int'(bank_more[1]) + int'(bank_push[0]) - int'(bank_push[1]) -
        int'(bank_pop[0]) + int'(bank_pop[1]);
    bank_more_next[0] = (lean > 0);
    bank_more_next[1] = (lean < 0);
  end

  // DONATION
  // With no free cell in reach, a writer that waits for a cell takes the one
  // held for another client, the other writer's first and then the handle
  // register's. Each cell that a store was promised then stays in reach,
  // however the prefetch registers stand when the promises run out.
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

  // RECLAIM
  // With no free cell in reach, an empty handle register takes a writer's
  // cell when the writers hold more cells than decided stores still need.
  // The count includes the store op of this cycle but not a store decided in
  // this cycle, whose writer then gets a cell back by donation.
  always_comb begin
    writer_held  = '0;
    writer_takes = '0;
    for (int w = 0; w < Writers; w++) begin
      writer_held  = writer_held + HeldW'(held_valid[w]);
      writer_takes = writer_takes + HeldW'(cell_take_i[w]);
    end
  end

  assign promise_total = {1'b0, promised} + {1'b0, promise_i};
  assign spare = promise_total < (CellCntW + 1)'(writer_held);

  always_comb begin
    reclaim_from = '0;
    if (open[Handle] && source_empty && !donate_from[Handle] && spare) begin
      for (int w = 0; w < Writers; w++) begin
        if (held_valid[w] && !cell_take_i[w] && !donate_from[w] && reclaim_from == '0) begin
          reclaim_from[w] = 1'b1;
        end
      end
    end
  end

  assign reclaim = (reclaim_from != '0);

  always_comb begin
    reclaim_cell = held_cell[0];
    for (int w = 0; w < Writers; w++) begin
      if (reclaim_from[w]) begin
        reclaim_cell = held_cell[w];
      end
    end
  end

  // PREFETCH REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bump       <= '0;
      bank_more  <= '0;
      held_valid <= '0;
      promised   <= '0;
    end else begin
      if (bump_left) begin
        bump <= bump + CellCntW'(first_any) + CellCntW'(second_any);
      end
      bank_more  <= bank_more_next;
      held_valid <= (held_valid & ~cell_take_i & ~donate_from & ~reclaim_from) | fill | donate_to;
      if (reclaim) begin
        held_valid[Handle] <= 1'b1;
      end
      promised <= promised + promise_i - CellCntW'(writer_takes);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < Clients; i++) begin
      if (fill_first[i]) begin
        held_cell[i] <= first_cell;
      end
      if (fill_second[i]) begin
        held_cell[i] <= second_cell;
      end
      if (donate_to[i]) begin
        held_cell[i] <= donate_cell;
      end
    end
    if (reclaim) begin
      held_cell[Handle] <= reclaim_cell;
    end
  end

  assign cell_valid_o = held_valid;
  assign cell_o = held_cell;
  assign clear_valid_o = {second_any, first_any};
  assign clear_cell_o = {second_cell, first_cell};
  assign free_count_o = (CellCntW'(Cells) - bump) + CellCntW'(bank_count[0]) +
      CellCntW'(bank_count[1]);

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) (cell_take_i & ~held_valid) == '0)
  else $error("bfh_reorder_alloc: cell taken from an empty register");
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_count_o <= CellCntW'(Cells))
  else $error("bfh_reorder_alloc: more free cells than cells");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(donate && first_any))
  else $error("bfh_reorder_alloc: cell donated while a free cell is left");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(reclaim && !source_empty))
  else $error("bfh_reorder_alloc: writer cell reclaimed while a free cell is in reach");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(reclaim && donate))
  else $error("bfh_reorder_alloc: cell reclaimed and donated in one cycle");
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(writer_takes) <= 32'(promised))
  else $error("bfh_reorder_alloc: writer took a cell that no store was promised");
  assert property (@(posedge clk_i) disable iff (!rst_ni) (bank_pop & ~bank_valid) == '0)
  else $error("bfh_reorder_alloc: pop from an empty free list bank");
  assert property (@(posedge clk_i) disable iff (!rst_ni) bank_more != '1)
  else $error("bfh_reorder_alloc: both banks marked as the fuller");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   32'(bank_count[0]) == 32'(bank_count[1]) + 32'(bank_more[0]) -
                   32'(bank_more[1]))
  else $error("bfh_reorder_alloc: free list banks out of balance");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   open[Handle] && !source_empty |-> fill_first[Handle])
  else $error("bfh_reorder_alloc: handle register passed over with a cell in reach");
  for (genvar i = 0; i < Clients; i++) begin : gen_stable
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     held_valid[i] && !cell_take_i[i] && !donate_from[i] && !reclaim_from[i] |=>
                     held_valid[i] && $stable(
        held_cell[i]
    ))
    else $error("bfh_reorder_alloc: offered cell changed before it was taken");
  end
`endif

endmodule

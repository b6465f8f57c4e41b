// Reorder line writer that gathers store beats into cells and lands them.
module bfh_reorder_writer #(
    parameter bfh_pkg::bfh_cfg_t Cfg     = bfh_pkg::BfhCfgEnc,
    parameter type               store_t = bfh_pkg::store_beat_t,
    parameter type               hdr_t   = bfh_pkg::item_hdr_t
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              store_valid_i,
    output logic                              store_ready_o,
    input  store_t                            store_i,
    input  logic                              cell_valid_i,
    input  logic   [      bfh_pkg::CellW-1:0] cell_i,
    output logic                              cell_take_o,
    output logic                              cell_want_o,
    output logic                              land_valid_o,
    input  logic                              land_grant_i,
    output logic   [      bfh_pkg::CellW-1:0] land_cell_o,
    output logic                              land_data_en_o,
    output logic   [bfh_pkg::CellBytes*8-1:0] land_data_o,
    output logic                              land_link_en_o,
    output logic   [      bfh_pkg::CellW-1:0] land_link_o,
    output logic                              land_desc_en_o,
    output hdr_t                              land_hdr_o
);

  import bfh_pkg::*;

  localparam int unsigned LaneW = $clog2(BeatsPerCell);

  // GATHER STAGE
  logic [BeatsPerCell-1:0][BeatW-1:0] gather_data;
  logic [         LaneW:0]            gather_count;
  logic [       CellW-1:0]            gather_cell;
  logic                               gather_first;  // packet's first cell
  logic                               gather_done;  // cell complete
  logic                               gather_end;  // cell ends the packet
  logic                               gather_empty;  // zero-length packet
  hdr_t                               gather_hdr;

  // LANDING STAGE
  logic                               land_valid;
  logic [       CellW-1:0]            land_cell;
  logic                               land_data_en;
  logic [BeatsPerCell-1:0][BeatW-1:0] land_data;
  logic                               land_link_en;
  logic [       CellW-1:0]            land_link;
  logic                               land_desc_en;
  hdr_t                               land_hdr;

  logic                               move;
  logic                               accept;
  logic [       LaneW-1:0]            lane;

  // HANDOVER
  // A completed cell moves to the landing stage once that is free and, for a
  // cell that does not end its packet, once the next cell is in hand.
  assign move = gather_done && (!land_valid || land_grant_i) && (gather_end || cell_valid_i);
  assign accept = store_valid_i && store_ready_o;
  assign store_ready_o = !gather_done || move;
  assign cell_take_o = move && !gather_end;
  assign cell_want_o = gather_done && !gather_end && !cell_valid_i;
  assign lane = (gather_done || move) ? '0 : gather_count[LaneW-1:0];

  // GATHER CONTROL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gather_count <= '0;
      gather_done  <= 1'b0;
      gather_end   <= 1'b0;
      gather_empty <= 1'b0;
      gather_first <= 1'b0;
    end else begin
      if (move) begin
        gather_count <= '0;
        gather_done  <= 1'b0;
        gather_first <= 1'b0;
      end
      if (accept) begin
        gather_count <= (move ? '0 : gather_count) + 1'b1;
        gather_done  <= store_i.last || store_i.empty || (lane == LaneW'(BeatsPerCell - 1));
        gather_end   <= store_i.last || store_i.empty;
        gather_empty <= store_i.empty;
        if (store_i.first) begin
          gather_first <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (move && !gather_end) begin
      gather_cell <= cell_i;
    end
    if (accept) begin
      gather_data[lane] <= store_i.data;
      if (store_i.first) begin
        gather_cell <= store_i.handle;
        gather_hdr  <= store_i.hdr;
      end
    end
  end

  // LANDING CONTROL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      land_valid <= 1'b0;
    end else if (move) begin
      land_valid <= 1'b1;
    end else if (land_grant_i) begin
      land_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (move) begin
      land_cell    <= gather_cell;
      land_data_en <= !gather_empty;
      land_data    <= gather_data;
      land_link_en <= !gather_end;
      land_link    <= cell_i;
      land_desc_en <= gather_first;
      land_hdr     <= gather_hdr;
    end
  end

  assign land_valid_o   = land_valid;
  assign land_cell_o    = land_cell;
  assign land_data_en_o = land_data_en;
  assign land_data_o    = land_data;
  assign land_link_en_o = land_link_en;
  assign land_link_o    = land_link;
  assign land_desc_en_o = land_desc_en;
  assign land_hdr_o     = land_hdr;

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {store_valid_i, land_grant_i}
  ))
  else $error("bfh_reorder_writer: unknown handshake");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   store_valid_i && !store_ready_o |=> store_valid_i && $stable(
      store_i
  ))
  else $error("bfh_reorder_writer: store beat changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni) land_valid |-> 32'(land_cell) < Cfg.Cells)
  else $error("bfh_reorder_writer: cell index past the buffer");
  assert property (@(posedge clk_i) disable iff (!rst_ni) land_grant_i |-> land_valid)
  else $error("bfh_reorder_writer: slot granted without a cell to land");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   accept && store_i.first |-> (gather_done ? move : gather_count == '0))
  else $error("bfh_reorder_writer: packet started inside a cell");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   accept && !store_i.first |-> !(gather_done && gather_end))
  else $error("bfh_reorder_writer: beat after the end of its packet");
`endif

endmodule

// Reorder store with fewer cells, channels and markers, as laid out.
module bfh_reorder_layout #(
    parameter bfh_pkg::bfh_cfg_t Cfg             = bfh_layout_pkg::ReorderCfg,
    parameter type               store_t         = bfh_pkg::store_beat_t,
    parameter type               list_op_t       = bfh_pkg::list_op_t,
    parameter type               src_beat_t      = bfh_pkg::src_beat_t,
    parameter type               hdr_t           = bfh_pkg::item_hdr_t,
    parameter int unsigned       DrainLanes      = 6,
    parameter int unsigned       Markers         = 32,
    parameter int unsigned       MarkerReserve   = 10,
    parameter int unsigned       ExhaustInterval = 1024
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic      [bfh_pkg::CellCntW-1:0] low_water_i,
    output logic                              alloc_valid_o,
    output logic      [   bfh_pkg::CellW-1:0] alloc_handle_o,
    input  logic                              alloc_pop_i,
    output logic      [                  1:0] cells_freed_o,
    input  logic                              store_a_valid_i,
    output logic                              store_a_ready_o,
    input  store_t                            store_a_i,
    input  logic                              store_b_valid_i,
    output logic                              store_b_ready_o,
    input  store_t                            store_b_i,
    input  logic                              list_valid_i,
    input  list_op_t                          list_op_i,
    output logic      [       DrainLanes-1:0] lane_valid_o,
    input  logic      [       DrainLanes-1:0] lane_ready_i,
    output src_beat_t [       DrainLanes-1:0] lane_beat_o,
    input  logic                              drain_done_valid_i,
    input  logic      [   bfh_pkg::ChanW-1:0] drain_done_channel_i,
    input  logic                              drain_part_valid_i,
    input  logic      [   bfh_pkg::ChanW-1:0] drain_part_channel_i,
    output logic                              exhaust_valid_o,
    input  logic                              exhaust_ready_i,
    output logic                              drain_room_o
);

  // IN-RANGE INDEXES
  // The records keep the widths of the full build. Their bits above the reduced
  // sizes are cleared here, so no index from the ports reaches past the end of
  // the smaller arrays, where the RTL reads x and the netlist any value.
  localparam int unsigned ChanBits = $clog2(Cfg.Channels);
  localparam int unsigned CellBits = $clog2(Cfg.Cells);

  store_t                        store_a;
  store_t                        store_b;
  list_op_t                      list_op;
  logic     [bfh_pkg::ChanW-1:0] drain_done_channel;
  logic     [bfh_pkg::ChanW-1:0] drain_part_channel;

  always_comb begin
    store_a                                       = store_a_i;
    store_b                                       = store_b_i;
    list_op                                       = list_op_i;
    drain_done_channel                            = drain_done_channel_i;
    drain_part_channel                            = drain_part_channel_i;
    store_a.channel[bfh_pkg::ChanW-1:ChanBits]    = '0;
    store_a.handle[bfh_pkg::CellW-1:CellBits]     = '0;
    store_b.channel[bfh_pkg::ChanW-1:ChanBits]    = '0;
    store_b.handle[bfh_pkg::CellW-1:CellBits]     = '0;
    list_op.channel[bfh_pkg::ChanW-1:ChanBits]    = '0;
    list_op.handle[bfh_pkg::CellW-1:CellBits]     = '0;
    list_op.after[bfh_pkg::CellW-1:CellBits]      = '0;
    list_op.last[bfh_pkg::CellW-1:CellBits]       = '0;
    drain_done_channel[bfh_pkg::ChanW-1:ChanBits] = '0;
    drain_part_channel[bfh_pkg::ChanW-1:ChanBits] = '0;
  end

  bfh_reorder #(
      .Cfg            (Cfg),
      .store_t        (store_t),
      .list_op_t      (list_op_t),
      .src_beat_t     (src_beat_t),
      .hdr_t          (hdr_t),
      .DrainLanes     (DrainLanes),
      .Markers        (Markers),
      .MarkerReserve  (MarkerReserve),
      .ExhaustInterval(ExhaustInterval)
  ) u_reorder (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .low_water_i         (low_water_i),
      .alloc_valid_o       (alloc_valid_o),
      .alloc_handle_o      (alloc_handle_o),
      .alloc_pop_i         (alloc_pop_i),
      .cells_freed_o       (cells_freed_o),
      .store_a_valid_i     (store_a_valid_i),
      .store_a_ready_o     (store_a_ready_o),
      .store_a_i           (store_a),
      .store_b_valid_i     (store_b_valid_i),
      .store_b_ready_o     (store_b_ready_o),
      .store_b_i           (store_b),
      .list_valid_i        (list_valid_i),
      .list_op_i           (list_op),
      .lane_valid_o        (lane_valid_o),
      .lane_ready_i        (lane_ready_i),
      .lane_beat_o         (lane_beat_o),
      .drain_done_valid_i  (drain_done_valid_i),
      .drain_done_channel_i(drain_done_channel),
      .drain_part_valid_i  (drain_part_valid_i),
      .drain_part_channel_i(drain_part_channel),
      .exhaust_valid_o     (exhaust_valid_o),
      .exhaust_ready_i     (exhaust_ready_i),
      .drain_room_o        (drain_room_o)
  );

endmodule


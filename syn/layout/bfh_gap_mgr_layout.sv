// Gap manager with fewer entries and channels, as laid out.
module bfh_gap_mgr_layout #(
    parameter bfh_pkg::bfh_cfg_t Cfg      = bfh_layout_pkg::GapMgrCfg,
    parameter type               regs_t   = bfh_pkg::bfh_regs_t,
    parameter type               lookup_t = bfh_pkg::gap_lookup_t,
    parameter type               hit_t    = bfh_pkg::gap_hit_t,
    parameter type               op_t     = bfh_pkg::gap_op_t,
    parameter type               evt_t    = bfh_pkg::gap_evt_t,
    parameter type               req_t    = bfh_pkg::retx_req_t,
    parameter type               cancel_t = bfh_pkg::retx_cancel_t,
    parameter type               read_t   = bfh_pkg::retx_read_t,
    parameter type               range_t  = bfh_pkg::retx_range_t
) (
    input  logic                                                   clk_i,
    input  logic                                                   rst_ni,
    // Only the low 32 bits of time and the timer registers are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic    [        bfh_pkg::TimeW-1:0]                   time_i,
    input  regs_t                                                  regs_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic    [                       1:0][Cfg.Channels-1:0] line_stale_i,
    // lookup, answered in the same cycle
    input  lookup_t                                                lookup_i,
    input  logic                                                   lookup_by_index_i,
    input  logic    [$clog2(Cfg.GapEntries)-1:0]                   lookup_index_i,
    output hit_t                                                   hit_o,
    output logic    [         bfh_pkg::GenW-1:0]                   hit_gen_o,
    output logic    [  $clog2(Cfg.Channels)-1:0]                   hit_channel_o,
    output logic                                                   hit_next_valid_o,
    output logic    [$clog2(Cfg.GapEntries)-1:0]                   hit_next_index_o,
    input  logic    [$clog2(Cfg.GapEntries)-1:0]                   read_index_i,
    output hit_t                                                   read_o,
    // updates
    input  logic                                                   op_valid_i,
    input  op_t                                                    op_i,
    input  logic    [$clog2(Cfg.GapEntries)-1:0]                   op_link_i,
    output logic                                                   free_valid_o,
    output logic    [$clog2(Cfg.GapEntries)-1:0]                   free_index_o,
    input  logic                                                   evict_req_i,
    input  logic    [          Cfg.Channels-1:0]                   gap_hold_i,
    // events
    output logic                                                   evt_valid_o,
    input  logic                                                   evt_ready_i,
    output evt_t                                                   evt_o,
    output logic                                                   gap_full_o,
    // retransmission
    output logic                                                   req_valid_o,
    input  logic                                                   req_ready_i,
    output req_t                                                   req_o,
    output logic                                                   cancel_valid_o,
    output cancel_t                                                cancel_o,
    input  logic                                                   range_valid_i,
    input  read_t                                                  range_req_i,
    output range_t                                                 range_o
);

  // IN-RANGE INDEXES
  // The records keep the widths of the full build. Their bits above the reduced
  // sizes are cleared here, so no index from the ports reaches past the end of
  // the smaller arrays, where the RTL reads x and the netlist any value.
  localparam int unsigned ChanBits = $clog2(Cfg.Channels);
  localparam int unsigned IndexBits = $clog2(Cfg.GapEntries);

  lookup_t lookup;
  op_t     op;
  read_t   ask;

  always_comb begin
    lookup = lookup_i;
    op     = op_i;
    ask    = range_req_i;
    ask.index[bfh_pkg::GapIdxW-1:IndexBits]   = '0;
    lookup.channel[bfh_pkg::ChanW-1:ChanBits] = '0;
    op.channel[bfh_pkg::ChanW-1:ChanBits]     = '0;
    op.index[bfh_pkg::GapIdxW-1:IndexBits]    = '0;
  end

  bfh_gap_mgr #(
      .Cfg     (Cfg),
      .regs_t  (regs_t),
      .lookup_t(lookup_t),
      .hit_t   (hit_t),
      .op_t    (op_t),
      .evt_t   (evt_t),
      .req_t   (req_t),
      .cancel_t(cancel_t),
      .read_t  (read_t),
      .range_t (range_t)
  ) u_gap_mgr (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .time_i           (time_i),
      .regs_i           (regs_i),
      .line_stale_i     (line_stale_i),
      .lookup_i         (lookup),
      .lookup_by_index_i(lookup_by_index_i),
      .lookup_index_i   (lookup_index_i),
      .hit_o            (hit_o),
      .hit_gen_o        (hit_gen_o),
      .hit_channel_o    (hit_channel_o),
      .hit_next_valid_o (hit_next_valid_o),
      .hit_next_index_o (hit_next_index_o),
      .read_index_i     (read_index_i),
      .read_o           (read_o),
      .op_valid_i       (op_valid_i),
      .op_i             (op),
      .op_link_i        (op_link_i),
      .free_valid_o     (free_valid_o),
      .free_index_o     (free_index_o),
      .evict_req_i      (evict_req_i),
      .gap_hold_i       (gap_hold_i),
      .evt_valid_o      (evt_valid_o),
      .evt_ready_i      (evt_ready_i),
      .evt_o            (evt_o),
      .gap_full_o       (gap_full_o),
      .req_valid_o      (req_valid_o),
      .req_ready_i      (req_ready_i),
      .req_o            (req_o),
      .cancel_valid_o   (cancel_valid_o),
      .cancel_o         (cancel_o),
      .range_valid_i    (range_valid_i),
      .range_req_i      (ask),
      .range_o          (range_o)
  );

endmodule


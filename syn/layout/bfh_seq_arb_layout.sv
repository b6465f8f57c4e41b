// Sequence arbiter at a reduced channel count, as laid out.
module bfh_seq_arb_layout #(
    parameter bfh_pkg::bfh_cfg_t Cfg         = bfh_layout_pkg::SeqArbCfg,
    parameter type               verdict_t   = bfh_pkg::arb_verdict_t,
    parameter type               disp_t      = bfh_pkg::disp_t,
    parameter type               list_op_t   = bfh_pkg::list_op_t,
    parameter type               lookup_t    = bfh_pkg::gap_lookup_t,
    parameter type               hit_t       = bfh_pkg::gap_hit_t,
    parameter type               gap_op_t    = bfh_pkg::gap_op_t,
    parameter type               gap_evt_t   = bfh_pkg::gap_evt_t,
    parameter type               cnt_evt_t   = bfh_pkg::chan_cnt_evt_t,
    parameter type               lerr_evt_t  = bfh_pkg::line_err_evt_t,
    parameter type               regs_t      = bfh_pkg::bfh_regs_t,
    // verdict reports may come a cycle ahead of their pass bit
    parameter bit                EarlyReport = 1'b0
) (
    input  logic                                                          clk_i,
    input  logic                                                          rst_ni,
    // Only the low 32 bits of time and some of the registers are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic           [        bfh_pkg::TimeW-1:0]                   time_i,
    input  regs_t                                                         regs_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // verdicts, line A first in a tie
    input  logic                                                          verdict_a_valid_i,
    output logic                                                          verdict_a_ready_o,
    input  verdict_t                                                      verdict_a_i,
    input  logic                                                          verdict_a_early_i,
    input  logic                                                          verdict_a_late_pass_i,
    input  logic                                                          verdict_b_valid_i,
    output logic                                                          verdict_b_ready_o,
    input  verdict_t                                                      verdict_b_i,
    input  logic                                                          verdict_b_early_i,
    input  logic                                                          verdict_b_late_pass_i,
    // other events
    input  logic                                                          gap_evt_valid_i,
    output logic                                                          gap_evt_ready_o,
    input  gap_evt_t                                                      gap_evt_i,
    input  logic                                                          exhaust_valid_i,
    input  logic                                                          drain_room_i,
    output logic                                                          exhaust_ready_o,
    input  logic                                                          flush_valid_i,
    output logic                                                          flush_ready_o,
    input  logic           [  $clog2(Cfg.Channels)-1:0]                   flush_channel_i,
    input  logic                                                          drain_done_valid_i,
    input  logic           [  $clog2(Cfg.Channels)-1:0]                   drain_done_channel_i,
    // reorder allocator
    input  logic                                                          alloc_valid_i,
    input  logic           [     $clog2(Cfg.Cells)-1:0]                   alloc_handle_i,
    output logic                                                          alloc_pop_o,
    input  logic           [                       1:0]                   cells_freed_i,
    // gap table
    input  logic                                                          gap_free_valid_i,
    input  logic           [$clog2(Cfg.GapEntries)-1:0]                   gap_free_index_i,
    output logic                                                          gap_evict_req_o,
    output lookup_t                                                       gap_lookup_o,
    output logic                                                          gap_lookup_by_index_o,
    output logic           [$clog2(Cfg.GapEntries)-1:0]                   gap_lookup_index_o,
    input  hit_t                                                          gap_hit_i,
    input  logic           [         bfh_pkg::GenW-1:0]                   gap_hit_gen_i,
    input  logic           [  $clog2(Cfg.Channels)-1:0]                   gap_hit_channel_i,
    input  logic                                                          gap_hit_next_valid_i,
    input  logic           [$clog2(Cfg.GapEntries)-1:0]                   gap_hit_next_index_i,
    output logic           [$clog2(Cfg.GapEntries)-1:0]                   gap_read_index_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input  hit_t                                                          gap_read_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                                          gap_op_valid_o,
    output gap_op_t                                                       gap_op_o,
    output logic           [$clog2(Cfg.GapEntries)-1:0]                   gap_op_link_o,
    // decisions
    output logic                                                          disp_a_valid_o,
    output disp_t                                                         disp_a_o,
    output logic                                                          disp_b_valid_o,
    output disp_t                                                         disp_b_o,
    output logic                                                          list_op_valid_o,
    output list_op_t                                                      list_op_o,
    // counters, interrupts and line state
    output logic                                                          cnt_valid_o,
    output cnt_evt_t                                                      cnt_o,
    output logic                                                          lerr_valid_o,
    output lerr_evt_t                                                     lerr_o,
    output logic                                                          reorder_full_o,
    output logic                                                          gap_lost_valid_o,
    output logic           [  $clog2(Cfg.Channels)-1:0]                   gap_lost_channel_o,
    output logic                                                          stale_set_valid_o,
    output bfh_pkg::line_e                                                stale_set_line_o,
    output logic           [  $clog2(Cfg.Channels)-1:0]                   stale_set_channel_o,
    output logic           [                       1:0][Cfg.Channels-1:0] line_stale_o
);

  // IN-RANGE INDEXES
  // The records keep the widths of the full build. Their bits above the reduced
  // sizes are cleared here, so no index from the ports reaches past the end of
  // the smaller arrays, where the RTL reads x and the netlist any value.
  localparam int unsigned ChanBits = $clog2(Cfg.Channels);

  verdict_t verdict_a;
  verdict_t verdict_b;
  gap_evt_t gap_evt;

  always_comb begin
    verdict_a = verdict_a_i;
    verdict_b = verdict_b_i;
    gap_evt   = gap_evt_i;
    verdict_a.channel[bfh_pkg::ChanW-1:ChanBits] = '0;
    verdict_b.channel[bfh_pkg::ChanW-1:ChanBits] = '0;
    gap_evt.channel[bfh_pkg::ChanW-1:ChanBits]   = '0;
  end

  bfh_seq_arb #(
      .Cfg        (Cfg),
      .verdict_t  (verdict_t),
      .disp_t     (disp_t),
      .list_op_t  (list_op_t),
      .lookup_t   (lookup_t),
      .hit_t      (hit_t),
      .gap_op_t   (gap_op_t),
      .gap_evt_t  (gap_evt_t),
      .cnt_evt_t  (cnt_evt_t),
      .lerr_evt_t (lerr_evt_t),
      .regs_t     (regs_t),
      .EarlyReport(EarlyReport)
  ) u_seq_arb (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .time_i               (time_i),
      .regs_i               (regs_i),
      .verdict_a_valid_i    (verdict_a_valid_i),
      .verdict_a_ready_o    (verdict_a_ready_o),
      .verdict_a_i          (verdict_a),
      .verdict_a_early_i    (verdict_a_early_i),
      .verdict_a_late_pass_i(verdict_a_late_pass_i),
      .verdict_b_valid_i    (verdict_b_valid_i),
      .verdict_b_ready_o    (verdict_b_ready_o),
      .verdict_b_i          (verdict_b),
      .verdict_b_early_i    (verdict_b_early_i),
      .verdict_b_late_pass_i(verdict_b_late_pass_i),
      .gap_evt_valid_i      (gap_evt_valid_i),
      .gap_evt_ready_o      (gap_evt_ready_o),
      .gap_evt_i            (gap_evt),
      .exhaust_valid_i      (exhaust_valid_i),
      .drain_room_i         (drain_room_i),
      .exhaust_ready_o      (exhaust_ready_o),
      .flush_valid_i        (flush_valid_i),
      .flush_ready_o        (flush_ready_o),
      .flush_channel_i      (flush_channel_i),
      .drain_done_valid_i   (drain_done_valid_i),
      .drain_done_channel_i (drain_done_channel_i),
      .alloc_valid_i        (alloc_valid_i),
      .alloc_handle_i       (alloc_handle_i),
      .alloc_pop_o          (alloc_pop_o),
      .cells_freed_i        (cells_freed_i),
      .gap_free_valid_i     (gap_free_valid_i),
      .gap_free_index_i     (gap_free_index_i),
      .gap_evict_req_o      (gap_evict_req_o),
      .gap_lookup_o         (gap_lookup_o),
      .gap_lookup_by_index_o(gap_lookup_by_index_o),
      .gap_lookup_index_o   (gap_lookup_index_o),
      .gap_hit_i            (gap_hit_i),
      .gap_hit_gen_i        (gap_hit_gen_i),
      .gap_hit_channel_i    (gap_hit_channel_i),
      .gap_hit_next_valid_i (gap_hit_next_valid_i),
      .gap_hit_next_index_i (gap_hit_next_index_i),
      .gap_read_index_o     (gap_read_index_o),
      .gap_read_i           (gap_read_i),
      .gap_op_valid_o       (gap_op_valid_o),
      .gap_op_o             (gap_op_o),
      .gap_op_link_o        (gap_op_link_o),
      .disp_a_valid_o       (disp_a_valid_o),
      .disp_a_o             (disp_a_o),
      .disp_b_valid_o       (disp_b_valid_o),
      .disp_b_o             (disp_b_o),
      .list_op_valid_o      (list_op_valid_o),
      .list_op_o            (list_op_o),
      .cnt_valid_o          (cnt_valid_o),
      .cnt_o                (cnt_o),
      .lerr_valid_o         (lerr_valid_o),
      .lerr_o               (lerr_o),
      .reorder_full_o       (reorder_full_o),
      .gap_lost_valid_o     (gap_lost_valid_o),
      .gap_lost_channel_o   (gap_lost_channel_o),
      .stale_set_valid_o    (stale_set_valid_o),
      .stale_set_line_o     (stale_set_line_o),
      .stale_set_channel_o  (stale_set_channel_o),
      .line_stale_o         (line_stale_o)
  );

endmodule


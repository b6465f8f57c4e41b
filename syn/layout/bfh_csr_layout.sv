// Register block at a reduced channel and flow count, as laid out.
module bfh_csr_layout #(
    parameter bfh_pkg::bfh_cfg_t Cfg          = bfh_layout_pkg::CsrCfg,
    parameter type               regs_t       = bfh_pkg::bfh_regs_t,
    parameter type               flow_entry_t = bfh_pkg::flow_entry_t,
    parameter type               key_cmd_t    = bfh_pkg::key_cmd_t,
    parameter type               key_status_t = bfh_pkg::key_status_t,
    parameter type               key_slot_t   = bfh_pkg::key_slot_t,
    parameter type               key_expiry_t = bfh_pkg::key_expiry_t,
    parameter type               write_t      = bfh_csr_pkg::write_t,
    parameter type               target_t     = bfh_csr_pkg::target_t,
    parameter type               cnt_evt_t    = bfh_pkg::chan_cnt_evt_t,
    parameter type               lerr_evt_t   = bfh_pkg::line_err_evt_t,
    parameter int unsigned       LerrPorts    = 4
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    // AXI4-Lite slave
    input  logic           [                     15:0]      s_axil_awaddr_i,
    input  logic                                            s_axil_awvalid_i,
    output logic                                            s_axil_awready_o,
    input  logic           [                     31:0]      s_axil_wdata_i,
    input  logic           [                      3:0]      s_axil_wstrb_i,
    input  logic                                            s_axil_wvalid_i,
    output logic                                            s_axil_wready_o,
    output logic           [                      1:0]      s_axil_bresp_o,
    output logic                                            s_axil_bvalid_o,
    input  logic                                            s_axil_bready_i,
    input  logic           [                     15:0]      s_axil_araddr_i,
    input  logic                                            s_axil_arvalid_i,
    output logic                                            s_axil_arready_o,
    output logic           [                     31:0]      s_axil_rdata_o,
    output logic           [                      1:0]      s_axil_rresp_o,
    output logic                                            s_axil_rvalid_o,
    input  logic                                            s_axil_rready_i,
    // configuration
    output regs_t                                           regs_o,
    output flow_entry_t    [      Cfg.FlowEntries-1:0]      flow_o,
    output logic                                            flush_valid_o,
    input  logic                                            flush_ready_i,
    output logic           [ $clog2(Cfg.Channels)-1:0]      flush_channel_o,
    // key store
    output logic                                            key_cmd_valid_o,
    output key_cmd_t                                        key_cmd_o,
    input  key_status_t                                     key_status_i,
    input  key_slot_t      [         Cfg.Channels-1:0][1:0] key_slots_i,
    input  key_expiry_t    [         Cfg.Channels-1:0]      key_expiry_i,
    // counter events
    input  logic                                            chan_cnt_valid_i,
    input  cnt_evt_t                                        chan_cnt_i,
    input  logic           [            LerrPorts-1:0]      lerr_valid_i,
    input  lerr_evt_t      [            LerrPorts-1:0]      lerr_i,
    input  logic           [bfh_pkg::GlobCounters-1:0]      glob_retx_i,
    input  logic           [bfh_pkg::GlobCounters-1:0]      glob_core_i,
    // status events
    input  logic                                            gap_lost_valid_i,
    input  logic           [ $clog2(Cfg.Channels)-1:0]      gap_lost_channel_i,
    input  logic                                            stale_set_valid_i,
    input  bfh_pkg::line_e                                  stale_set_line_i,
    input  logic           [ $clog2(Cfg.Channels)-1:0]      stale_set_channel_i,
    output logic                                            irq_o
);

  // IN-RANGE INDEXES
  // The records keep the widths of the full build. Their bits above the reduced
  // sizes are cleared here, so no index from the ports reaches past the end of
  // the smaller arrays, where the RTL reads x and the netlist any value.
  localparam int unsigned ChanBits = $clog2(Cfg.Channels);

  cnt_evt_t chan_cnt;

  always_comb begin
    chan_cnt = chan_cnt_i;
    chan_cnt.channel[bfh_pkg::ChanW-1:ChanBits] = '0;
  end

  bfh_csr #(
      .Cfg         (Cfg),
      .regs_t      (regs_t),
      .flow_entry_t(flow_entry_t),
      .key_cmd_t   (key_cmd_t),
      .key_status_t(key_status_t),
      .key_slot_t  (key_slot_t),
      .key_expiry_t(key_expiry_t),
      .write_t     (write_t),
      .target_t    (target_t),
      .cnt_evt_t   (cnt_evt_t),
      .lerr_evt_t  (lerr_evt_t),
      .LerrPorts   (LerrPorts)
  ) u_csr (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .s_axil_awaddr_i    (s_axil_awaddr_i),
      .s_axil_awvalid_i   (s_axil_awvalid_i),
      .s_axil_awready_o   (s_axil_awready_o),
      .s_axil_wdata_i     (s_axil_wdata_i),
      .s_axil_wstrb_i     (s_axil_wstrb_i),
      .s_axil_wvalid_i    (s_axil_wvalid_i),
      .s_axil_wready_o    (s_axil_wready_o),
      .s_axil_bresp_o     (s_axil_bresp_o),
      .s_axil_bvalid_o    (s_axil_bvalid_o),
      .s_axil_bready_i    (s_axil_bready_i),
      .s_axil_araddr_i    (s_axil_araddr_i),
      .s_axil_arvalid_i   (s_axil_arvalid_i),
      .s_axil_arready_o   (s_axil_arready_o),
      .s_axil_rdata_o     (s_axil_rdata_o),
      .s_axil_rresp_o     (s_axil_rresp_o),
      .s_axil_rvalid_o    (s_axil_rvalid_o),
      .s_axil_rready_i    (s_axil_rready_i),
      .regs_o             (regs_o),
      .flow_o             (flow_o),
      .flush_valid_o      (flush_valid_o),
      .flush_ready_i      (flush_ready_i),
      .flush_channel_o    (flush_channel_o),
      .key_cmd_valid_o    (key_cmd_valid_o),
      .key_cmd_o          (key_cmd_o),
      .key_status_i       (key_status_i),
      .key_slots_i        (key_slots_i),
      .key_expiry_i       (key_expiry_i),
      .chan_cnt_valid_i   (chan_cnt_valid_i),
      .chan_cnt_i         (chan_cnt),
      .lerr_valid_i       (lerr_valid_i),
      .lerr_i             (lerr_i),
      .glob_retx_i        (glob_retx_i),
      .glob_core_i        (glob_core_i),
      .gap_lost_valid_i   (gap_lost_valid_i),
      .gap_lost_channel_i (gap_lost_channel_i),
      .stale_set_valid_i  (stale_set_valid_i),
      .stale_set_line_i   (stale_set_line_i),
      .stale_set_channel_i(stale_set_channel_i),
      .irq_o              (irq_o)
  );

endmodule


// AXI4-Lite register file with the flow table, key staging, status and counters.
module bfh_csr #(
    parameter bfh_pkg::bfh_cfg_t Cfg          = bfh_pkg::BfhCfgEnc,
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

  import bfh_pkg::*;
  import bfh_csr_pkg::*;

  localparam int unsigned Channels = Cfg.Channels;
  localparam int unsigned ChanBits = $clog2(Channels);
  localparam int unsigned FlowEntries = Cfg.FlowEntries;
  localparam int unsigned Lines = 3;
  localparam int unsigned CountW = 48;
  localparam int unsigned LineCountW = 32;
  localparam logic [31:0] BlockId = 32'h4246_4801;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;

  // ADDRESS DECODE
  function automatic target_t decode(input logic [15:0] addr);
    target_t    target;
    logic [6:0] entry;
    target = '0;
    target.name = REG_NONE;
    entry = addr[10:4] - 7'h20;
    unique case (addr[15:2])
      14'h000: target.name = REG_ID;
      14'h003: target.name = REG_IRQ_STATUS;
      14'h004: target.name = REG_IRQ_ENABLE;
      14'h005: target.name = REG_CHAN_ENABLE;
      14'h006: target.name = REG_CHAN_FLUSH;
      14'h007: target.name = REG_LOST_STATUS;
      14'h008: target.name = REG_STALE_A;
      14'h009: target.name = REG_STALE_B;
      14'h010: target.name = REG_WINDOW;
      14'h011: target.name = REG_STALE_DIST;
      14'h012: target.name = REG_PEER_WAIT;
      14'h013: target.name = REG_RETRY_INTERVAL;
      14'h014: target.name = REG_RETRY_LIMIT;
      14'h015: target.name = REG_REQ_PACING;
      14'h016: target.name = REG_REPLY_TIMEOUT;
      14'h017: target.name = REG_STALE_TIMEOUT;
      14'h018: target.name = REG_GRACE;
      14'h019: target.name = REG_HOLDOFF;
      14'h01A: target.name = REG_LOW_WATER;
      14'h020: target.name = REG_LOCAL_MAC_HI;
      14'h021: target.name = REG_LOCAL_MAC_LO;
      14'h022: target.name = REG_LOCAL_IP;
      14'h023: target.name = REG_LOCAL_PORT;
      14'h024: target.name = REG_SERVER_MAC_HI;
      14'h025: target.name = REG_SERVER_MAC_LO;
      14'h026: target.name = REG_SERVER_IP;
      14'h027: target.name = REG_SERVER_PORT;
      14'h028: target.name = REG_REQ_VLAN;
      14'h048: target.name = REG_KEY_SALT;
      14'h049: target.name = REG_KEY_CTRL;
      14'h04A: target.name = REG_KEY_CMD;
      14'h04B: target.name = REG_KEY_STATUS;
      default: begin
        if (addr[15:5] == 11'h008) begin
          target.name  = REG_KEY_WORD;
          target.index = 6'(addr[4:2]);
        end else if ((addr[15:7] == 9'h002) || (addr[15:7] == 9'h003)) begin
          if (32'(addr[8:2]) - 32'h50 < Channels) begin
            target.name  = REG_KEY_SLOT;
            target.index = 6'(addr[8:2] - 7'h50);
          end
        end else if (addr[15:7] == 9'h00C) begin
          if (32'(addr[6:2]) < Channels) begin
            target.name  = REG_KEY_GRACE;
            target.index = 6'(addr[6:2]);
          end
        end else if ((addr[15:11] == 5'h00) && (addr[10:9] != 2'b00)) begin
          if (32'(entry) < FlowEntries) begin
            target.index = 6'(entry);
            unique case (addr[3:2])
              2'd0: target.name = REG_FLOW_GROUP;
              2'd1: target.name = REG_FLOW_PORT;
              2'd2: target.name = REG_FLOW_CHAN;
              default: target.name = REG_NONE;
            endcase
          end
        end else if (addr[15:9] == 7'h04) begin
          if ((addr[8:7] < 2'(Lines)) && (32'(addr[6:2]) < LineErrors)) begin
            target.name    = REG_LINE_ERR;
            target.line    = addr[8:7];
            target.counter = 4'(addr[6:2]);
          end
        end else if (addr[15:8] == 8'h0A) begin
          if (32'(addr[7:3]) < GlobCounters) begin
            target.name    = REG_GLOBAL;
            target.counter = 4'(addr[7:3]);
            target.high    = addr[2];
          end
        end else if (addr[15:12] == 4'h1) begin
          if ((32'(addr[11:7]) < Channels) && (32'(addr[6:3]) < ChanCounters)) begin
            target.name    = REG_CHAN_COUNT;
            target.index   = 6'(addr[11:7]);
            target.counter = addr[6:3];
            target.high    = addr[2];
          end
        end
      end
    endcase
    if (addr[1:0] != 2'b00) begin
      target.name = REG_NONE;
    end
    if ((Cfg.Encrypted == 0) && (target.name inside {REG_KEY_WORD, REG_KEY_SALT, REG_KEY_CTRL,
                                                REG_KEY_CMD, REG_KEY_STATUS, REG_KEY_SLOT,
                                                REG_KEY_GRACE})) begin
      target.name = REG_NONE;
    end
    return target;
  endfunction

  function automatic logic read_only(input reg_e name);
    return name inside {REG_NONE, REG_ID, REG_IRQ_STATUS, REG_KEY_STATUS, REG_KEY_SLOT,
                        REG_KEY_GRACE, REG_LINE_ERR, REG_GLOBAL, REG_CHAN_COUNT};
  endfunction

  function automatic logic [31:0] byte_mask(input logic [3:0] strobe);
    logic [31:0] mask;
    for (int b = 0; b < 4; b++) begin
      mask[8*b+:8] = {8{strobe[b]}};
    end
    return mask;
  endfunction

  // WRITE CHANNELS
  // AW and W are held until both are present. The write then takes effect in
  // the next cycle, which is also the cycle in which a read accepted together
  // with it samples the registers, so that read returns the old value.
  logic           aw_held_q;
  // writes use only the name and index
  /* verilator lint_off UNUSEDSIGNAL */
  target_t        aw_target;
  /* verilator lint_on UNUSEDSIGNAL */
  reg_e           aw_name_q;
  logic    [ 5:0] aw_index_q;
  logic           w_held_q;
  logic    [31:0] w_data_q;
  logic    [ 3:0] w_strb_q;
  logic           bvalid_q;
  logic    [ 1:0] bresp_q;
  logic           flush_valid_q;
  logic           write_exec;
  logic           write_error;

  assign aw_target = decode(s_axil_awaddr_i);

  assign s_axil_awready_o = rst_ni && !aw_held_q && !bvalid_q;
  assign s_axil_wready_o = rst_ni && !w_held_q && !bvalid_q;
  assign s_axil_bvalid_o = bvalid_q;
  assign s_axil_bresp_o = bresp_q;

  // A flush waits for the previous one to be taken.
  assign write_exec = aw_held_q && w_held_q && !((aw_name_q == REG_CHAN_FLUSH) && flush_valid_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_held_q  <= 1'b0;
      aw_name_q  <= REG_NONE;
      aw_index_q <= '0;
      w_held_q   <= 1'b0;
      w_data_q   <= '0;
      w_strb_q   <= '0;
      bvalid_q   <= 1'b0;
      bresp_q    <= RespOkay;
    end else begin
      if (s_axil_awvalid_i && s_axil_awready_o) begin
        aw_held_q  <= 1'b1;
        aw_name_q  <= aw_target.name;
        aw_index_q <= aw_target.index;
      end else if (write_exec) begin
        aw_held_q <= 1'b0;
      end
      if (s_axil_wvalid_i && s_axil_wready_o) begin
        w_held_q <= 1'b1;
        w_data_q <= s_axil_wdata_i;
        w_strb_q <= s_axil_wstrb_i;
      end else if (write_exec) begin
        w_held_q <= 1'b0;
      end
      if (write_exec) begin
        bvalid_q <= 1'b1;
        bresp_q  <= write_error ? RespSlvErr : RespOkay;
      end else if (s_axil_bready_i) begin
        bvalid_q <= 1'b0;
      end
    end
  end

  // register written in this cycle, or none
  write_t write;
  reg_e   write_name;
  logic   key_refuse;

  assign write_name = write_exec ? aw_name_q : REG_NONE;
  assign write      = '{name: write_name, index: aw_index_q, data: w_data_q, strobe: w_strb_q};

  // CONFIGURATION AND KEYS
  logic    [31:0] config_word;
  logic    [31:0] key_word;
  logic    [ 1:0] irq_enable;
  target_t        rd_target_q;

  bfh_csr_config #(
      .Cfg         (Cfg),
      .regs_t      (regs_t),
      .flow_entry_t(flow_entry_t),
      .write_t     (write_t),
      .target_t    (target_t)
  ) u_config (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .write_i        (write),
      .read_i         (rd_target_q),
      .read_word_o    (config_word),
      .regs_o         (regs_o),
      .flow_o         (flow_o),
      .irq_enable_o   (irq_enable),
      .flush_valid_o  (flush_valid_o),
      .flush_ready_i  (flush_ready_i),
      .flush_channel_o(flush_channel_o)
  );

  bfh_csr_keys #(
      .Cfg         (Cfg),
      .key_cmd_t   (key_cmd_t),
      .key_status_t(key_status_t),
      .key_slot_t  (key_slot_t),
      .key_expiry_t(key_expiry_t),
      .write_t     (write_t),
      .target_t    (target_t)
  ) u_keys (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .write_i        (write),
      .refuse_o       (key_refuse),
      .read_i         (rd_target_q),
      .read_word_o    (key_word),
      .key_cmd_valid_o(key_cmd_valid_o),
      .key_cmd_o      (key_cmd_o),
      .key_status_i   (key_status_i),
      .key_slots_i    (key_slots_i),
      .key_expiry_i   (key_expiry_i)
  );

  assign flush_valid_q = flush_valid_o;

  // WRITE ERRORS
  assign write_error   = read_only(aw_name_q) || key_refuse;

  // STATUS AND INTERRUPT
  // An event setting a bit wins over a host clear of it in the same cycle.
  logic [Channels-1:0] lost_q;
  logic [Channels-1:0] stale_a_q;
  logic [Channels-1:0] stale_b_q;
  logic [Channels-1:0] lost_set;
  logic [Channels-1:0] stale_a_set;
  logic [Channels-1:0] stale_b_set;
  logic [Channels-1:0] clear_mask;
  logic [         1:0] irq_status;

  assign clear_mask = Channels'(w_data_q & byte_mask(w_strb_q));
  assign lost_set = gap_lost_valid_i ? (Channels'(1) << gap_lost_channel_i) : '0;
  assign stale_a_set = (stale_set_valid_i && (stale_set_line_i == LINE_A)) ?
      (Channels'(1) << stale_set_channel_i) : '0;
  assign stale_b_set = (stale_set_valid_i && (stale_set_line_i == LINE_B)) ?
      (Channels'(1) << stale_set_channel_i) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_q    <= '0;
      stale_a_q <= '0;
      stale_b_q <= '0;
    end else begin
      lost_q <= ((write_name == REG_LOST_STATUS) ? lost_q & ~clear_mask : lost_q) | lost_set;
      stale_a_q <= ((write_name == REG_STALE_A) ? stale_a_q & ~clear_mask : stale_a_q) | stale_a_set;
      stale_b_q <= ((write_name == REG_STALE_B) ? stale_b_q & ~clear_mask : stale_b_q) | stale_b_set;
    end
  end

  assign irq_status = {(stale_a_q != '0) || (stale_b_q != '0), lost_q != '0};
  assign irq_o      = (irq_status & irq_enable) != '0;


  // COUNTER BANKS
  logic [    CountW-1:0] chan_value;
  logic [LineCountW-1:0] line_value;
  logic [    CountW-1:0] glob_value;

  bfh_csr_chan_cnt #(
      .Cfg      (Cfg),
      .cnt_evt_t(cnt_evt_t),
      .CountW   (CountW)
  ) u_chan_cnt (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .evt_valid_i   (chan_cnt_valid_i),
      .evt_i         (chan_cnt_i),
      .read_channel_i(rd_target_q.index[ChanBits-1:0]),
      .read_counter_i((rd_target_q.name == REG_CHAN_COUNT) ? rd_target_q.counter : '0),
      .read_value_o  (chan_value)
  );

  bfh_csr_err_cnt #(
      .lerr_evt_t(lerr_evt_t),
      .LerrPorts (LerrPorts),
      .LineCountW(LineCountW),
      .GlobCountW(CountW)
  ) u_err_cnt (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .lerr_valid_i       (lerr_valid_i),
      .lerr_i             (lerr_i),
      .glob_retx_i        (glob_retx_i),
      .glob_core_i        (glob_core_i),
      .read_line_i        (rd_target_q.line),
      .read_line_counter_i(rd_target_q.counter),
      .read_line_value_o  (line_value),
      .read_glob_counter_i(3'(rd_target_q.counter)),
      .read_glob_value_o  (glob_value)
  );

  // READ PIPELINE
  // Accept, then one cycle to select within each group of registers, then one
  // to pick the word and update the latched upper counter word.
  logic                 rd_accept;
  logic                 rd_addr_q;  // address decoded, group select next
  logic                 rd_group_q;  // group value held, word select next
  logic                 rvalid_q;
  logic    [      31:0] rdata_q;
  logic    [       1:0] rresp_q;
  target_t              rd_group_target_q;
  logic    [      31:0] rd_word_q;
  logic    [CountW-1:0] rd_count_q;
  logic    [      31:0] plain_word;
  logic    [      15:0] latch_q;
  logic                 latch_valid_q;
  target_t              latch_target_q;
  logic                 counter_read;

  assign rd_accept        = s_axil_arvalid_i && s_axil_arready_o;
  assign s_axil_arready_o = rst_ni && !rd_addr_q && !rd_group_q && !rvalid_q;
  assign s_axil_rvalid_o  = rvalid_q;
  assign s_axil_rdata_o   = rdata_q;
  assign s_axil_rresp_o   = rresp_q;

  always_comb begin
    plain_word = config_word | key_word;
    unique case (rd_target_q.name)
      REG_ID:          plain_word = BlockId;
      REG_IRQ_STATUS:  plain_word = 32'(irq_status);
      REG_LOST_STATUS: plain_word = 32'(lost_q);
      REG_STALE_A:     plain_word = 32'(stale_a_q);
      REG_STALE_B:     plain_word = 32'(stale_b_q);
      REG_LINE_ERR:    plain_word = line_value;
      default:         plain_word = config_word | key_word;
    endcase
  end

  assign counter_read = rd_group_target_q.name inside {REG_GLOBAL, REG_CHAN_COUNT};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_addr_q         <= 1'b0;
      rd_target_q       <= '0;
      rd_group_q        <= 1'b0;
      rd_group_target_q <= '0;
      rd_word_q         <= '0;
      rd_count_q        <= '0;
      rvalid_q          <= 1'b0;
      rdata_q           <= '0;
      rresp_q           <= RespOkay;
      latch_q           <= '0;
      latch_valid_q     <= 1'b0;
      latch_target_q    <= '0;
    end else begin
      // accept
      rd_addr_q <= rd_accept;
      if (rd_accept) begin
        rd_target_q <= decode(s_axil_araddr_i);
      end

      // group select
      rd_group_q <= rd_addr_q;
      if (rd_addr_q) begin
        rd_group_target_q <= rd_target_q;
        rd_word_q         <= plain_word;
        rd_count_q        <= (rd_target_q.name == REG_GLOBAL) ? glob_value : chan_value;
      end

      // word select
      if (rd_group_q) begin
        rvalid_q <= 1'b1;
        rresp_q  <= (rd_group_target_q.name == REG_NONE) ? RespSlvErr : RespOkay;
        if (!counter_read) begin
          rdata_q <= rd_word_q;
        end else if (!rd_group_target_q.high) begin
          rdata_q             <= rd_count_q[31:0];
          latch_q             <= rd_count_q[CountW-1:32];
          latch_valid_q       <= 1'b1;
          latch_target_q      <= rd_group_target_q;
          latch_target_q.high <= 1'b1;
        end else if (latch_valid_q && (latch_target_q == rd_group_target_q)) begin
          rdata_q       <= 32'(latch_q);
          latch_valid_q <= 1'b0;
        end else begin
          rdata_q <= 32'(rd_count_q[CountW-1:32]);
        end
      end else if (s_axil_rready_i) begin
        rvalid_q <= 1'b0;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // bus side
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   s_axil_awvalid_i && !s_axil_awready_o |=> s_axil_awvalid_i &&
                   $stable(
      s_axil_awaddr_i
  ))
  else $error("bfh_csr: AW changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   s_axil_wvalid_i && !s_axil_wready_o |=> s_axil_wvalid_i &&
                   $stable(
      {s_axil_wdata_i, s_axil_wstrb_i}
  ))
  else $error("bfh_csr: W changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   s_axil_arvalid_i && !s_axil_arready_o |=> s_axil_arvalid_i &&
                   $stable(
      s_axil_araddr_i
  ))
  else $error("bfh_csr: AR changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {s_axil_awvalid_i, s_axil_wvalid_i, s_axil_arvalid_i, s_axil_bready_i, s_axil_rready_i}
  ))
  else $error("bfh_csr: unknown handshake");

  // block side
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   s_axil_bvalid_o && !s_axil_bready_i |=> s_axil_bvalid_o &&
                   $stable(
      s_axil_bresp_o
  ))
  else $error("bfh_csr: B changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   s_axil_rvalid_o && !s_axil_rready_i |=> s_axil_rvalid_o &&
                   $stable(
      {s_axil_rdata_o, s_axil_rresp_o}
  ))
  else $error("bfh_csr: R changed while stalled");
  assert property (@(posedge clk_i)
                   !rst_ni |-> !s_axil_awready_o && !s_axil_wready_o && !s_axil_arready_o)
  else $error("bfh_csr: ready during reset");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(aw_held_q && w_held_q && bvalid_q))
  else $error("bfh_csr: write held behind an open response");
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {rd_addr_q, rd_group_q, rvalid_q}
  ))
  else $error("bfh_csr: two reads in flight");
`endif

endmodule

// Configuration registers, endpoints, flow table and channel flush.
module bfh_csr_config #(
    parameter bfh_pkg::bfh_cfg_t Cfg          = bfh_pkg::BfhCfgEnc,
    parameter type               regs_t       = bfh_pkg::bfh_regs_t,
    parameter type               flow_entry_t = bfh_pkg::flow_entry_t,
    parameter type               write_t      = bfh_csr_pkg::write_t,
    parameter type               target_t     = bfh_csr_pkg::target_t
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  write_t                                 write_i,
    input  target_t                                read_i,
    output logic        [                    31:0] read_word_o,
    output regs_t                                  regs_o,
    output flow_entry_t [     Cfg.FlowEntries-1:0] flow_o,
    output logic        [                     1:0] irq_enable_o,
    output logic                                   flush_valid_o,
    input  logic                                   flush_ready_i,
    output logic        [$clog2(Cfg.Channels)-1:0] flush_channel_o
);

  import bfh_pkg::*;
  import bfh_csr_pkg::*;

  localparam int unsigned Channels = Cfg.Channels;
  localparam int unsigned ChanBits = $clog2(Channels);
  localparam int unsigned FlowEntries = Cfg.FlowEntries;

  // CONFIGURATION REGISTERS
  logic        [            1:0] irq_enable_q;
  logic        [   Channels-1:0] chan_enable_q;
  logic        [           15:0] window_q;
  logic        [           15:0] stale_dist_q;
  logic        [  DeadlineW-1:0] peer_wait_q;
  logic        [  DeadlineW-1:0] retry_interval_q;
  logic        [            3:0] retry_limit_q;
  logic        [  DeadlineW-1:0] req_pacing_q;
  logic        [  DeadlineW-1:0] reply_timeout_q;
  logic        [  DeadlineW-1:0] stale_timeout_q;
  logic        [  DeadlineW-1:0] grace_q;
  logic        [  DeadlineW-1:0] holdoff_q;
  logic        [   CellCntW-1:0] low_water_q;
  logic        [           47:0] local_mac_q;
  logic        [           31:0] local_ip_q;
  logic        [           15:0] local_port_q;
  logic        [           47:0] server_mac_q;
  logic        [           31:0] server_ip_q;
  logic        [           15:0] server_port_q;
  logic                          vlan_en_q;
  logic        [           15:0] vlan_tci_q;
  flow_entry_t [FlowEntries-1:0] flow_q;
  logic                          flush_valid_q;
  logic        [   ChanBits-1:0] flush_channel_q;

  logic        [           31:0] wdata;
  logic        [            3:0] wstrb;

  assign wdata = write_i.data;
  assign wstrb = write_i.strobe;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_enable_q     <= '0;
      chan_enable_q    <= '0;
      window_q         <= 16'd4096;
      stale_dist_q     <= 16'd4096;
      peer_wait_q      <= 32'd1000;
      retry_interval_q <= 32'd4000;
      retry_limit_q    <= 4'd3;
      req_pacing_q     <= 32'd100;
      reply_timeout_q  <= 32'd20000;
      stale_timeout_q  <= 32'd1000000;
      grace_q          <= 32'd100000;
      holdoff_q        <= 32'd1000;
      low_water_q      <= CellCntW'(64);
      local_mac_q      <= '0;
      local_ip_q       <= '0;
      local_port_q     <= '0;
      server_mac_q     <= '0;
      server_ip_q      <= '0;
      server_port_q    <= '0;
      vlan_en_q        <= 1'b0;
      vlan_tci_q       <= '0;
      flow_q           <= '0;
    end else begin
      if ((write_i.name == REG_IRQ_ENABLE))
        irq_enable_q <= 2'(merge(32'(irq_enable_q), wdata, wstrb));
      if ((write_i.name == REG_CHAN_ENABLE)) begin
        chan_enable_q <= Channels'(merge(32'(chan_enable_q), wdata, wstrb));
      end
      if ((write_i.name == REG_WINDOW)) window_q <= 16'(merge(32'(window_q), wdata, wstrb));
      if ((write_i.name == REG_STALE_DIST))
        stale_dist_q <= 16'(merge(32'(stale_dist_q), wdata, wstrb));
      if ((write_i.name == REG_PEER_WAIT)) peer_wait_q <= merge(peer_wait_q, wdata, wstrb);
      if ((write_i.name == REG_RETRY_INTERVAL))
        retry_interval_q <= merge(retry_interval_q, wdata, wstrb);
      if ((write_i.name == REG_RETRY_LIMIT))
        retry_limit_q <= 4'(merge(32'(retry_limit_q), wdata, wstrb));
      if ((write_i.name == REG_REQ_PACING)) req_pacing_q <= merge(req_pacing_q, wdata, wstrb);
      if ((write_i.name == REG_REPLY_TIMEOUT))
        reply_timeout_q <= merge(reply_timeout_q, wdata, wstrb);
      if ((write_i.name == REG_STALE_TIMEOUT))
        stale_timeout_q <= merge(stale_timeout_q, wdata, wstrb);
      if ((write_i.name == REG_GRACE)) grace_q <= merge(grace_q, wdata, wstrb);
      if ((write_i.name == REG_HOLDOFF)) holdoff_q <= merge(holdoff_q, wdata, wstrb);
      if ((write_i.name == REG_LOW_WATER)) begin
        low_water_q <= CellCntW'(merge(32'(low_water_q), wdata, wstrb));
      end

      // endpoints
      if ((write_i.name == REG_LOCAL_MAC_HI)) begin
        local_mac_q[47:32] <= 16'(merge(32'(local_mac_q[47:32]), wdata, wstrb));
      end
      if ((write_i.name == REG_LOCAL_MAC_LO))
        local_mac_q[31:0] <= merge(local_mac_q[31:0], wdata, wstrb);
      if ((write_i.name == REG_LOCAL_IP)) local_ip_q <= merge(local_ip_q, wdata, wstrb);
      if ((write_i.name == REG_LOCAL_PORT))
        local_port_q <= 16'(merge(32'(local_port_q), wdata, wstrb));
      if ((write_i.name == REG_SERVER_MAC_HI)) begin
        server_mac_q[47:32] <= 16'(merge(32'(server_mac_q[47:32]), wdata, wstrb));
      end
      if ((write_i.name == REG_SERVER_MAC_LO)) begin
        server_mac_q[31:0] <= merge(server_mac_q[31:0], wdata, wstrb);
      end
      if ((write_i.name == REG_SERVER_IP)) server_ip_q <= merge(server_ip_q, wdata, wstrb);
      if ((write_i.name == REG_SERVER_PORT))
        server_port_q <= 16'(merge(32'(server_port_q), wdata, wstrb));
      if ((write_i.name == REG_REQ_VLAN)) begin
        {vlan_en_q, vlan_tci_q} <= 17'(merge({15'b0, vlan_en_q, vlan_tci_q}, wdata, wstrb));
      end

      // flow table
      if ((write_i.name == REG_FLOW_GROUP)) begin
        flow_q[write_i.index].group <= merge(flow_q[write_i.index].group, wdata, wstrb);
      end
      if ((write_i.name == REG_FLOW_PORT)) begin
        flow_q[write_i.index].port <= 16'(merge(32'(flow_q[write_i.index].port), wdata, wstrb));
      end
      if ((write_i.name == REG_FLOW_CHAN)) begin
        flow_q[write_i.index].channel <= ChanBits'(merge(
            32'(flow_q[write_i.index].channel), wdata, wstrb
        ));
        flow_q[write_i.index].valid <= wstrb[3] ? wdata[31] : flow_q[write_i.index].valid;
      end
    end
  end

  // CHANNEL FLUSH
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_valid_q   <= 1'b0;
      flush_channel_q <= '0;
    end else begin
      if ((write_i.name == REG_CHAN_FLUSH) && wstrb[0]) begin
        flush_valid_q   <= 1'b1;
        flush_channel_q <= wdata[ChanBits-1:0];
      end else if (flush_ready_i) begin
        flush_valid_q <= 1'b0;
      end
    end
  end

  assign flush_valid_o   = flush_valid_q;
  assign flush_channel_o = flush_channel_q;

  // OUTPUTS
  always_comb begin
    regs_o                    = '0;
    regs_o.chan_enable        = chan_enable_q;
    regs_o.local_ep.mac       = local_mac_q;
    regs_o.local_ep.vlan_en   = vlan_en_q;
    regs_o.local_ep.vlan_tci  = vlan_tci_q;
    regs_o.local_ep.ip        = local_ip_q;
    regs_o.local_ep.port      = local_port_q;
    regs_o.server_ep.mac      = server_mac_q;
    regs_o.server_ep.vlan_en  = vlan_en_q;
    regs_o.server_ep.vlan_tci = vlan_tci_q;
    regs_o.server_ep.ip       = server_ip_q;
    regs_o.server_ep.port     = server_port_q;
    regs_o.window             = window_q;
    regs_o.stale_dist         = stale_dist_q;
    regs_o.peer_wait          = peer_wait_q;
    regs_o.retry_interval     = retry_interval_q;
    regs_o.retry_limit        = retry_limit_q;
    regs_o.req_pacing         = req_pacing_q;
    regs_o.reply_timeout      = reply_timeout_q;
    regs_o.stale_timeout      = stale_timeout_q;
    regs_o.grace              = grace_q;
    regs_o.holdoff            = holdoff_q;
    regs_o.low_water          = low_water_q;
  end

  assign flow_o = flow_q;


  // READS
  // Only the name and index of a read select a word here
  logic unused_read;
  assign unused_read = ^{read_i.counter, read_i.line, read_i.high};

  always_comb begin
    read_word_o = '0;
    unique case (read_i.name)
      REG_IRQ_ENABLE:     read_word_o = 32'(irq_enable_q);
      REG_CHAN_ENABLE:    read_word_o = 32'(chan_enable_q);
      REG_WINDOW:         read_word_o = 32'(window_q);
      REG_STALE_DIST:     read_word_o = 32'(stale_dist_q);
      REG_PEER_WAIT:      read_word_o = peer_wait_q;
      REG_RETRY_INTERVAL: read_word_o = retry_interval_q;
      REG_RETRY_LIMIT:    read_word_o = 32'(retry_limit_q);
      REG_REQ_PACING:     read_word_o = req_pacing_q;
      REG_REPLY_TIMEOUT:  read_word_o = reply_timeout_q;
      REG_STALE_TIMEOUT:  read_word_o = stale_timeout_q;
      REG_GRACE:          read_word_o = grace_q;
      REG_HOLDOFF:        read_word_o = holdoff_q;
      REG_LOW_WATER:      read_word_o = 32'(low_water_q);
      REG_LOCAL_MAC_HI:   read_word_o = 32'(local_mac_q[47:32]);
      REG_LOCAL_MAC_LO:   read_word_o = local_mac_q[31:0];
      REG_LOCAL_IP:       read_word_o = local_ip_q;
      REG_LOCAL_PORT:     read_word_o = 32'(local_port_q);
      REG_SERVER_MAC_HI:  read_word_o = 32'(server_mac_q[47:32]);
      REG_SERVER_MAC_LO:  read_word_o = server_mac_q[31:0];
      REG_SERVER_IP:      read_word_o = server_ip_q;
      REG_SERVER_PORT:    read_word_o = 32'(server_port_q);
      REG_REQ_VLAN:       read_word_o = {15'b0, vlan_en_q, vlan_tci_q};
      REG_FLOW_GROUP:     read_word_o = flow_q[read_i.index].group;
      REG_FLOW_PORT:      read_word_o = 32'(flow_q[read_i.index].port);
      REG_FLOW_CHAN: begin
        read_word_o[ChanBits-1:0] = flow_q[read_i.index].channel;
        read_word_o[31]           = flow_q[read_i.index].valid;
      end
      default:            read_word_o = '0;
    endcase
  end

  assign irq_enable_o = irq_enable_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   flush_valid_o && !flush_ready_i |=> flush_valid_o &&
                   $stable(
      flush_channel_o
  ))
  else $error("bfh_csr: flush changed while stalled");
`endif

endmodule

// Cover points of the test plan, seen at the ports of the block and in the model.
module tb_cover #(
    parameter bit Clear = 1'b0
) (
    input logic         clk_i,
    input logic         rst_ni,
    input logic         rx_a_tvalid_i,
    input logic         rx_a_tready_i,
    input logic [127:0] rx_a_tdata_i,
    input logic         rx_a_tlast_i,
    input logic         rx_a_tuser_i,
    input logic         rx_b_tvalid_i,
    input logic         rx_b_tready_i,
    input logic [127:0] rx_b_tdata_i,
    input logic         rx_b_tlast_i,
    input logic         rx_r_tvalid_i,
    input logic         rx_r_tready_i,
    input logic [127:0] rx_r_tdata_i,
    input logic         rx_r_tlast_i,
    input logic         tx_r_tvalid_i,
    input logic         tx_r_tready_i,
    input logic [127:0] tx_r_tdata_i,
    input logic         tx_r_tlast_i,
    input logic         msg_tvalid_i,
    input logic         msg_tready_i,
    input logic [127:0] msg_tdata_i,
    input logic [15:0]  msg_tkeep_i,
    input logic         msg_tlast_i,
    input logic [152:0] msg_tuser_i,
    input logic [15:0]  awaddr_i,
    input logic         awvalid_i,
    input logic         awready_i,
    input logic [31:0]  wdata_i,
    input logic [3:0]   wstrb_i,
    input logic         wvalid_i,
    input logic         wready_i,
    input logic [1:0]   bresp_i,
    input logic         bvalid_i,
    input logic         bready_i,
    input logic [15:0]  araddr_i,
    input logic         arvalid_i,
    input logic         arready_i,
    input logic [31:0]  rdata_i,
    input logic [1:0]   rresp_i,
    input logic         rvalid_i,
    input logic         rready_i,
    input logic         irq_i
);
  import tb_top_pkg::*;

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;
  localparam logic [15:0] KeyCtrl = 16'h0124;
  localparam logic [15:0] KeyCmd = 16'h0128;
  localparam logic [15:0] KeyStatus = 16'h012C;
  localparam logic [15:0] IrqStatus = 16'h000C;
  localparam logic [15:0] ChanFlush = 16'h0018;
  localparam logic [15:0] Grace = 16'h0060;
  localparam logic [15:0] KeySlot = 16'h0140;
  localparam logic [15:0] KeyGrace = 16'h0600;

  // RECEIVE FRAMES
  logic a_vlan, a_heartbeat, a_max_text, a_idle_in_frame;
  logic b_vlan, b_heartbeat, b_max_text, b_idle_in_frame;
  logic r_vlan, r_heartbeat, r_max_text, r_idle_in_frame;

  tb_cover_rx #(.Clear(Clear)) rx_a (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .tvalid_i(rx_a_tvalid_i),
      .tready_i(rx_a_tready_i),
      .tdata_i(rx_a_tdata_i),
      .tlast_i(rx_a_tlast_i),
      .vlan_o(a_vlan),
      .heartbeat_o(a_heartbeat),
      .max_text_o(a_max_text),
      .idle_in_frame_o(a_idle_in_frame)
  );

  tb_cover_rx #(.Clear(Clear)) rx_b (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .tvalid_i(rx_b_tvalid_i),
      .tready_i(rx_b_tready_i),
      .tdata_i(rx_b_tdata_i),
      .tlast_i(rx_b_tlast_i),
      .vlan_o(b_vlan),
      .heartbeat_o(b_heartbeat),
      .max_text_o(b_max_text),
      .idle_in_frame_o(b_idle_in_frame)
  );

  tb_cover_rx #(.Clear(Clear)) rx_r (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .tvalid_i(rx_r_tvalid_i),
      .tready_i(rx_r_tready_i),
      .tdata_i(rx_r_tdata_i),
      .tlast_i(rx_r_tlast_i),
      .vlan_o(r_vlan),
      .heartbeat_o(r_heartbeat),
      .max_text_o(r_max_text),
      .idle_in_frame_o(r_idle_in_frame)
  );

  // MESSAGE OUTPUT
  logic        msg_accept;
  logic        msg_first;
  logic [7:0]  msg_beats;
  logic [1:0]  msg_kind;
  logic [1:0]  msg_line;
  logic [15:0] msg_index;
  logic [15:0] msg_stall_run;   // cycles the output has waited on msg_tready

  assign msg_accept = msg_tvalid_i && msg_tready_i;
  assign msg_kind = msg_tuser_i[152:151];
  assign msg_line = msg_tuser_i[150:149];
  assign msg_index = msg_tuser_i[79:64];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      msg_first <= 1'b1;
      msg_beats <= '0;
      msg_stall_run <= '0;
    end else begin
      if (msg_accept) begin
        msg_first <= msg_tlast_i;
        msg_beats <= msg_tlast_i ? '0 : (msg_beats == 8'hFF ? msg_beats : msg_beats + 8'd1);
      end
      if (msg_tvalid_i && !msg_tready_i)
        msg_stall_run <= msg_stall_run == 16'hFFFF ? msg_stall_run : msg_stall_run + 16'd1;
      else msg_stall_run <= '0;
    end
  end

  // REQUEST FRAMES
  // The first beat tells a tagged frame, whose count field then sits in the
  // fourth beat instead of the third.
  logic       tx_accept;
  logic [7:0] tx_beat;
  logic       tx_tagged;
  logic [15:0] tx_count;

  assign tx_accept = tx_r_tvalid_i && tx_r_tready_i;
  assign tx_count = tx_tagged ? {tx_r_tdata_i[7:0], tx_r_tdata_i[15:8]}
                              : {tx_r_tdata_i[103:96], tx_r_tdata_i[111:104]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tx_beat <= '0;
      tx_tagged <= 1'b0;
    end else if (tx_accept) begin
      tx_beat <= tx_r_tlast_i ? '0 : tx_beat + 8'd1;
      if (tx_beat == 0) tx_tagged <= tx_r_tdata_i[103:96] == 8'h81 && tx_r_tdata_i[111:104] == 8'h00;
    end
  end

  // REGISTER ACCESSES
  logic [15:0] write_addr;
  logic [31:0] write_data;
  logic [15:0] read_addr;
  logic        write_done;
  logic        read_done;
  logic        read_nonzero;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_addr <= '0;
      write_data <= '0;
      read_addr <= '0;
    end else begin
      if (awvalid_i && awready_i) write_addr <= awaddr_i;
      if (wvalid_i && wready_i) write_data <= wdata_i;
      if (arvalid_i && arready_i) read_addr <= araddr_i;
    end
  end

  assign write_done = bvalid_i && bready_i;
  assign read_done = rvalid_i && rready_i;
  assign read_nonzero = read_done && rresp_i == RespOkay && rdata_i != '0;

  // Low word of line l's error counter k, of any line
  function automatic logic line_error(logic [15:0] addr, int k);
    return addr[15:9] == 7'h04 && addr[8:7] != 2'd3 && addr[6:0] == 7'(4 * k);
  endfunction

  // Low word of channel counter k, of any channel
  function automatic logic channel_counter(logic [15:0] addr, int k);
    return addr[15:12] == 4'h1 && addr[6:0] == 7'(8 * k);
  endfunction

  function automatic logic global_counter(logic [15:0] addr, int k);
    return addr == 16'h0A00 + 16'(8 * k);
  endfunction

  // WIRE FORMAT AND RECEIVE PORTS
  c_rx_a_vlan: cover property (@(posedge clk_i) disable iff (!rst_ni) a_vlan);
  c_rx_b_vlan: cover property (@(posedge clk_i) disable iff (!rst_ni) b_vlan);
  c_rx_a_heartbeat: cover property (@(posedge clk_i) disable iff (!rst_ni) a_heartbeat);
  c_rx_r_heartbeat: cover property (@(posedge clk_i) disable iff (!rst_ni) r_heartbeat);
  c_rx_max_text: cover property (@(posedge clk_i) disable iff (!rst_ni) a_max_text || b_max_text);
  c_rx_a_idle_in_frame: cover property (@(posedge clk_i) disable iff (!rst_ni) a_idle_in_frame);
  c_rx_a_mac_error: cover property (@(posedge clk_i) disable iff (!rst_ni)
      rx_a_tvalid_i && rx_a_tready_i && rx_a_tlast_i && rx_a_tuser_i);
  c_rx_a_backpressure: cover property (@(posedge clk_i) disable iff (!rst_ni)
      rx_a_tvalid_i && !rx_a_tready_i);
  c_rx_b_backpressure: cover property (@(posedge clk_i) disable iff (!rst_ni)
      rx_b_tvalid_i && !rx_b_tready_i);
  c_rx_r_backpressure: cover property (@(posedge clk_i) disable iff (!rst_ni)
      rx_r_tvalid_i && !rx_r_tready_i);
  c_rx_r_waits_for_b: cover property (@(posedge clk_i) disable iff (!rst_ni)
      rx_r_tvalid_i && !rx_r_tready_i && rx_b_tvalid_i && rx_b_tready_i);

  // RECEIVE CHECKS AND PER-LINE COUNTERS
  c_cnt_runt: cover property (@(posedge clk_i) disable iff (!rst_ni)
      read_nonzero && line_error(read_addr, 0));
  c_cnt_checksum: cover property (@(posedge clk_i) disable iff (!rst_ni)
      read_nonzero && line_error(read_addr, 1));
  c_cnt_ip_format: cover property (@(posedge clk_i) disable iff (!rst_ni)
      read_nonzero && line_error(read_addr, 2));
  c_cnt_no_flow: cover property (@(posedge clk_i) disable iff (!rst_ni)
      read_nonzero && line_error(read_addr, 3));
  c_cnt_disabled: cover property (@(posedge clk_i) disable iff (!rst_ni)
      read_nonzero && line_error(read_addr, 4));
  c_cnt_version: cover property (@(posedge clk_i) disable iff (!rst_ni)
      read_nonzero && line_error(read_addr, 5));
  c_cnt_too_long: cover property (@(posedge clk_i) disable iff (!rst_ni)
      read_nonzero && line_error(read_addr, 6));
  c_cnt_truncated: cover property (@(posedge clk_i) disable iff (!rst_ni)
      read_nonzero && line_error(read_addr, 7));
  c_cnt_mac_error: cover property (@(posedge clk_i) disable iff (!rst_ni)
      read_nonzero && line_error(read_addr, 8));
  c_cnt_key_miss: cover property (@(posedge clk_i) disable iff (!rst_ni)
      read_nonzero && line_error(read_addr, 9));
  c_cnt_framing: cover property (@(posedge clk_i) disable iff (!rst_ni)
      read_nonzero && line_error(read_addr, 10));
  c_cnt_stale: cover property (@(posedge clk_i) disable iff (!rst_ni)
      read_nonzero && line_error(read_addr, 11));
  c_cnt_late_reply: cover property (@(posedge clk_i) disable iff (!rst_ni)
      read_nonzero && line_error(read_addr, 12));
  c_cnt_reset: cover property (@(posedge clk_i) disable iff (!rst_ni)
      read_nonzero && line_error(read_addr, 13));

  // PER-CHANNEL AND GLOBAL COUNTERS
  c_cnt_win_a: cover property (@(posedge clk_i) disable iff (!rst_ni)
      read_nonzero && channel_counter(read_addr, 0));
  c_cnt_win_b: cover property (@(posedge clk_i) disable iff (!rst_ni)
      read_nonzero && channel_counter(read_addr, 1));
  c_cnt_win_r: cover property (@(posedge clk_i) disable iff (!rst_ni)
      read_nonzero && channel_counter(read_addr, 2));
  c_cnt_auth_fail: cover property (@(posedge clk_i) disable iff (!rst_ni)
      read_nonzero && channel_counter(read_addr, 3));
  c_cnt_duplicate: cover property (@(posedge clk_i) disable iff (!rst_ni)
      read_nonzero && channel_counter(read_addr, 4));
  c_cnt_gap_open: cover property (@(posedge clk_i) disable iff (!rst_ni)
      read_nonzero && channel_counter(read_addr, 5));
  c_cnt_fill_peer: cover property (@(posedge clk_i) disable iff (!rst_ni)
      read_nonzero && channel_counter(read_addr, 6));
  c_cnt_fill_retx: cover property (@(posedge clk_i) disable iff (!rst_ni)
      read_nonzero && channel_counter(read_addr, 7));
  c_cnt_lost: cover property (@(posedge clk_i) disable iff (!rst_ni)
      read_nonzero && channel_counter(read_addr, 8));
  c_cnt_req_sent: cover property (@(posedge clk_i) disable iff (!rst_ni)
      read_nonzero && global_counter(read_addr, 0));
  c_cnt_reply_matched: cover property (@(posedge clk_i) disable iff (!rst_ni)
      read_nonzero && global_counter(read_addr, 1));
  c_cnt_reply_partial: cover property (@(posedge clk_i) disable iff (!rst_ni)
      read_nonzero && global_counter(read_addr, 2));
  c_cnt_reply_unmatched: cover property (@(posedge clk_i) disable iff (!rst_ni)
      read_nonzero && global_counter(read_addr, 3));
  c_cnt_gap_full: cover property (@(posedge clk_i) disable iff (!rst_ni)
      read_nonzero && global_counter(read_addr, 4));
  c_cnt_slots_full: cover property (@(posedge clk_i) disable iff (!rst_ni)
      read_nonzero && global_counter(read_addr, 5));

  c_cnt_reorder_full: cover property (@(posedge clk_i) disable iff (!rst_ni)
      read_nonzero && global_counter(read_addr, 6));

  // MESSAGE OUTPUT
  c_msg_line_a: cover property (@(posedge clk_i) disable iff (!rst_ni)
      msg_accept && msg_first && msg_kind == 2'd0 && msg_line == 2'd0);
  c_msg_line_b: cover property (@(posedge clk_i) disable iff (!rst_ni)
      msg_accept && msg_first && msg_kind == 2'd0 && msg_line == 2'd1);
  c_msg_line_r: cover property (@(posedge clk_i) disable iff (!rst_ni)
      msg_accept && msg_first && msg_kind == 2'd0 && msg_line == 2'd2);
  c_msg_loss_marker: cover property (@(posedge clk_i) disable iff (!rst_ni)
      msg_accept && msg_kind == 2'd1);
  c_msg_reset_marker: cover property (@(posedge clk_i) disable iff (!rst_ni)
      msg_accept && msg_kind == 2'd2);
  c_msg_one_byte: cover property (@(posedge clk_i) disable iff (!rst_ni)
      msg_accept && msg_first && msg_tlast_i && msg_kind == 2'd0 && msg_tkeep_i == 16'h0001);
  c_msg_max_length: cover property (@(posedge clk_i) disable iff (!rst_ni)
      msg_accept && msg_tlast_i && msg_kind == 2'd0 && msg_beats == 8'd89 &&
      msg_tkeep_i == 16'h3FFF);
  c_msg_keep_partial: cover property (@(posedge clk_i) disable iff (!rst_ni)
      msg_accept && msg_tlast_i && msg_kind == 2'd0 && msg_tkeep_i != 16'hFFFF);
  c_msg_later_message: cover property (@(posedge clk_i) disable iff (!rst_ni)
      msg_accept && msg_first && msg_kind == 2'd0 && msg_index != 16'd0);
  c_msg_sequence_wrap: cover property (@(posedge clk_i) disable iff (!rst_ni)
      msg_accept && msg_kind == 2'd0 && msg_tuser_i[143:80] == '1);
  c_msg_stall: cover property (@(posedge clk_i) disable iff (!rst_ni)
      msg_tvalid_i && !msg_tready_i);
  c_msg_long_stall: cover property (@(posedge clk_i) disable iff (!rst_ni)
      msg_stall_run == 16'd1000);

  // REQUESTS
  c_tx_request: cover property (@(posedge clk_i) disable iff (!rst_ni)
      tx_accept && tx_r_tlast_i);
  c_tx_request_vlan: cover property (@(posedge clk_i) disable iff (!rst_ni)
      tx_accept && tx_beat == 0 && tx_r_tdata_i[103:96] == 8'h81);
  c_tx_request_range: cover property (@(posedge clk_i) disable iff (!rst_ni)
      tx_accept && tx_beat == (tx_tagged ? 8'd3 : 8'd2) && tx_count > 16'd1);
  c_tx_backpressure: cover property (@(posedge clk_i) disable iff (!rst_ni)
      tx_r_tvalid_i && !tx_r_tready_i);

  // REGISTERS AND KEYS
  c_axi_write_slverr: cover property (@(posedge clk_i) disable iff (!rst_ni)
      write_done && bresp_i == RespSlverr);
  c_axi_read_slverr: cover property (@(posedge clk_i) disable iff (!rst_ni)
      read_done && rresp_i == RespSlverr);
  c_axi_write_strobe: cover property (@(posedge clk_i) disable iff (!rst_ni)
      wvalid_i && wready_i && wstrb_i != 4'hF);
  c_axi_same_register: cover property (@(posedge clk_i) disable iff (!rst_ni)
      awvalid_i && awready_i && wvalid_i && wready_i && arvalid_i && arready_i &&
      awaddr_i == araddr_i);
  c_flush: cover property (@(posedge clk_i) disable iff (!rst_ni)
      write_done && bresp_i == RespOkay && write_addr == ChanFlush);
  c_irq: cover property (@(posedge clk_i) disable iff (!rst_ni) irq_i);
  c_irq_status_lost: cover property (@(posedge clk_i) disable iff (!rst_ni)
      read_done && read_addr == IrqStatus && rdata_i[0]);
  c_irq_status_stale: cover property (@(posedge clk_i) disable iff (!rst_ni)
      read_done && read_addr == IrqStatus && rdata_i[1]);

  if (!Clear) begin : g_keys
    c_key_commit: cover property (@(posedge clk_i) disable iff (!rst_ni)
        write_done && bresp_i == RespOkay && write_addr == KeyCmd && write_data == 32'd1);
    c_key_commit_refused: cover property (@(posedge clk_i) disable iff (!rst_ni)
        write_done && bresp_i == RespSlverr && write_addr == KeyCmd && write_data == 32'd1);
    c_key_retire: cover property (@(posedge clk_i) disable iff (!rst_ni)
        write_done && bresp_i == RespOkay && write_addr == KeyCmd && write_data == 32'd2);
    c_key_aes256: cover property (@(posedge clk_i) disable iff (!rst_ni)
        write_done && bresp_i == RespOkay && write_addr == KeyCtrl && write_data[24]);
    c_key_busy: cover property (@(posedge clk_i) disable iff (!rst_ni)
        read_done && read_addr == KeyStatus && rdata_i[0]);
    c_key_grace_bit: cover property (@(posedge clk_i) disable iff (!rst_ni)
        read_done && read_addr >= KeySlot && read_addr < KeySlot + 16'h80 &&
        (rdata_i[1] || rdata_i[17]));
    c_key_grace_expiry: cover property (@(posedge clk_i) disable iff (!rst_ni)
        read_nonzero && read_addr >= KeyGrace && read_addr < KeyGrace + 16'h80);
    c_key_grace_zero: cover property (@(posedge clk_i) disable iff (!rst_ni)
        write_done && bresp_i == RespOkay && write_addr == Grace && write_data == '0);
  end

  // RESET
  // Written without disable iff, as both sample the reset itself.
  c_reset_in_traffic: cover property (@(posedge clk_i)
      !rst_ni && $past(rst_ni) && $past(msg_tvalid_i || rx_a_tvalid_i || rx_b_tvalid_i));
  c_reset_first_access: cover property (@(posedge clk_i)
      rst_ni && !$past(rst_ni) && awvalid_i && awready_i && arvalid_i && arready_i);

  // MODEL EVENTS
  int unsigned      events_seen[ModelEvents];
  logic [ModelEvents-1:0] event_step;

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < ModelEvents; i++) begin
      event_step[i] <= model_events[i] != events_seen[i];
      events_seen[i] <= model_events[i];
    end
  end

  c_model_heartbeat: cover property (@(posedge clk_i) disable iff (!rst_ni)
      event_step[EvHeartbeat]);
  c_model_fill_release: cover property (@(posedge clk_i) disable iff (!rst_ni)
      event_step[EvFillRelease]);
  c_model_held_after_loss: cover property (@(posedge clk_i) disable iff (!rst_ni)
      event_step[EvHeldAfterLoss]);
  c_model_flush_resync: cover property (@(posedge clk_i) disable iff (!rst_ni)
      event_step[EvFlushResync]);

  // KEY MODEL EVENTS
  int unsigned          key_seen[KeyEvents];
  logic [KeyEvents-1:0] key_step;

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < KeyEvents; i++) begin
      key_step[i] <= key_events[i] != key_seen[i];
      key_seen[i] <= key_events[i];
    end
  end

  c_model_key_old_in_grace: cover property (@(posedge clk_i) disable iff (!rst_ni)
      key_step[KevOldInGrace]);
  c_model_key_miss_after_grace: cover property (@(posedge clk_i) disable iff (!rst_ni)
      key_step[KevMissAfterGrace]);
  c_model_key_window_start: cover property (@(posedge clk_i) disable iff (!rst_ni)
      key_step[KevWindowStart]);
  c_model_key_old_no_timer: cover property (@(posedge clk_i) disable iff (!rst_ni)
      key_step[KevOldNoTimer]);
  c_model_key_miss_retired: cover property (@(posedge clk_i) disable iff (!rst_ni)
      key_step[KevMissRetired]);
  c_model_key_zero_grace: cover property (@(posedge clk_i) disable iff (!rst_ni)
      key_step[KevZeroGrace]);
  c_model_key_miss_reset: cover property (@(posedge clk_i) disable iff (!rst_ni)
      key_step[KevMissReset]);

endmodule

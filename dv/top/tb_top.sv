// Top-level testbench of the encrypted build, driven by a generated scenario.
module tb_top;
  import tb_top_pkg::*;
  timeunit 1ns;
  timeprecision 1ps;

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;
  localparam int KeyLoadCycles = 200;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic [63:0] time_now;
  always #1 clk = ~clk;

  // DUT PORTS
  logic         rx_a_tvalid, rx_a_tready, rx_a_tlast, rx_a_tuser;
  logic [127:0] rx_a_tdata;
  logic [15:0]  rx_a_tkeep;
  logic         rx_b_tvalid, rx_b_tready, rx_b_tlast, rx_b_tuser;
  logic [127:0] rx_b_tdata;
  logic [15:0]  rx_b_tkeep;
  logic         rx_r_tvalid, rx_r_tready, rx_r_tlast, rx_r_tuser;
  logic [127:0] rx_r_tdata;
  logic [15:0]  rx_r_tkeep;
  logic         tx_r_tvalid, tx_r_tready, tx_r_tlast;
  logic [127:0] tx_r_tdata;
  logic [15:0]  tx_r_tkeep;
  logic         msg_tvalid, msg_tready, msg_tlast;
  logic [127:0] msg_tdata;
  logic [15:0]  msg_tkeep;
  logic [152:0] msg_tuser;
  logic [15:0]  awaddr, araddr;
  logic         awvalid, awready, wvalid, wready, bvalid, bready;
  logic         arvalid, arready, rvalid, rready;
  logic [31:0]  wdata, rdata;
  logic [3:0]   wstrb;
  logic [1:0]   bresp, rresp;
  logic         irq;

`ifdef BFH_CLEAR
  localparam bit Clear = 1'b1;
  bfh_top_clear dut (
`else
  localparam bit Clear = 1'b0;
  bfh_top_enc dut (
`endif
      .clk_i(clk),
      .rst_ni(rst_n),
      .time_i(time_now),
      .rx_a_tvalid_i(rx_a_tvalid),
      .rx_a_tready_o(rx_a_tready),
      .rx_a_tdata_i(rx_a_tdata),
      .rx_a_tkeep_i(rx_a_tkeep),
      .rx_a_tlast_i(rx_a_tlast),
      .rx_a_tuser_i(rx_a_tuser),
      .rx_b_tvalid_i(rx_b_tvalid),
      .rx_b_tready_o(rx_b_tready),
      .rx_b_tdata_i(rx_b_tdata),
      .rx_b_tkeep_i(rx_b_tkeep),
      .rx_b_tlast_i(rx_b_tlast),
      .rx_b_tuser_i(rx_b_tuser),
      .rx_r_tvalid_i(rx_r_tvalid),
      .rx_r_tready_o(rx_r_tready),
      .rx_r_tdata_i(rx_r_tdata),
      .rx_r_tkeep_i(rx_r_tkeep),
      .rx_r_tlast_i(rx_r_tlast),
      .rx_r_tuser_i(rx_r_tuser),
      .tx_r_tvalid_o(tx_r_tvalid),
      .tx_r_tready_i(tx_r_tready),
      .tx_r_tdata_o(tx_r_tdata),
      .tx_r_tkeep_o(tx_r_tkeep),
      .tx_r_tlast_o(tx_r_tlast),
      .msg_tvalid_o(msg_tvalid),
      .msg_tready_i(msg_tready),
      .msg_tdata_o(msg_tdata),
      .msg_tkeep_o(msg_tkeep),
      .msg_tlast_o(msg_tlast),
      .msg_tuser_o(msg_tuser),
      .s_axil_awaddr_i(awaddr),
      .s_axil_awvalid_i(awvalid),
      .s_axil_awready_o(awready),
      .s_axil_wdata_i(wdata),
      .s_axil_wstrb_i(wstrb),
      .s_axil_wvalid_i(wvalid),
      .s_axil_wready_o(wready),
      .s_axil_bresp_o(bresp),
      .s_axil_bvalid_o(bvalid),
      .s_axil_bready_i(bready),
      .s_axil_araddr_i(araddr),
      .s_axil_arvalid_i(arvalid),
      .s_axil_arready_o(arready),
      .s_axil_rdata_o(rdata),
      .s_axil_rresp_o(rresp),
      .s_axil_rvalid_o(rvalid),
      .s_axil_rready_i(rready),
      .irq_o(irq)
  );

  tb_cover #(.Clear(Clear)) cover_points (
      .clk_i(clk),
      .rst_ni(rst_n),
      .rx_a_tvalid_i(rx_a_tvalid),
      .rx_a_tready_i(rx_a_tready),
      .rx_a_tdata_i(rx_a_tdata),
      .rx_a_tlast_i(rx_a_tlast),
      .rx_a_tuser_i(rx_a_tuser),
      .rx_b_tvalid_i(rx_b_tvalid),
      .rx_b_tready_i(rx_b_tready),
      .rx_b_tdata_i(rx_b_tdata),
      .rx_b_tlast_i(rx_b_tlast),
      .rx_r_tvalid_i(rx_r_tvalid),
      .rx_r_tready_i(rx_r_tready),
      .rx_r_tdata_i(rx_r_tdata),
      .rx_r_tlast_i(rx_r_tlast),
      .tx_r_tvalid_i(tx_r_tvalid),
      .tx_r_tready_i(tx_r_tready),
      .tx_r_tdata_i(tx_r_tdata),
      .tx_r_tlast_i(tx_r_tlast),
      .msg_tvalid_i(msg_tvalid),
      .msg_tready_i(msg_tready),
      .msg_tdata_i(msg_tdata),
      .msg_tkeep_i(msg_tkeep),
      .msg_tlast_i(msg_tlast),
      .msg_tuser_i(msg_tuser),
      .awaddr_i(awaddr),
      .awvalid_i(awvalid),
      .awready_i(awready),
      .wdata_i(wdata),
      .wstrb_i(wstrb),
      .wvalid_i(wvalid),
      .wready_i(wready),
      .bresp_i(bresp),
      .bvalid_i(bvalid),
      .bready_i(bready),
      .araddr_i(araddr),
      .arvalid_i(arvalid),
      .arready_i(arready),
      .rdata_i(rdata),
      .rresp_i(rresp),
      .rvalid_i(rvalid),
      .rready_i(rready),
      .irq_i(irq)
  );

  // OUTSIDE DEVICES
  tb_mac #(.Line(LineA)) mac_a (
      .clk_i(clk),
      .rst_ni(rst_n),
      .time_i(time_now),
      .tvalid_o(rx_a_tvalid),
      .tready_i(rx_a_tready),
      .tdata_o(rx_a_tdata),
      .tkeep_o(rx_a_tkeep),
      .tlast_o(rx_a_tlast),
      .tuser_o(rx_a_tuser)
  );

  tb_mac #(.Line(LineB)) mac_b (
      .clk_i(clk),
      .rst_ni(rst_n),
      .time_i(time_now),
      .tvalid_o(rx_b_tvalid),
      .tready_i(rx_b_tready),
      .tdata_o(rx_b_tdata),
      .tkeep_o(rx_b_tkeep),
      .tlast_o(rx_b_tlast),
      .tuser_o(rx_b_tuser)
  );

  tb_mac #(.Line(LineR)) mac_r (
      .clk_i(clk),
      .rst_ni(rst_n),
      .time_i(time_now),
      .tvalid_o(rx_r_tvalid),
      .tready_i(rx_r_tready),
      .tdata_o(rx_r_tdata),
      .tkeep_o(rx_r_tkeep),
      .tlast_o(rx_r_tlast),
      .tuser_o(rx_r_tuser)
  );

  tb_server server (
      .clk_i(clk),
      .rst_ni(rst_n),
      .time_i(time_now),
      .tvalid_i(tx_r_tvalid),
      .tready_o(tx_r_tready),
      .tdata_i(tx_r_tdata),
      .tkeep_i(tx_r_tkeep),
      .tlast_i(tx_r_tlast)
  );

  // CLOCK COUNT, TIME INPUT AND HOST SINK
  string test_name;
  string outdir;
  longint unsigned time_start;
  longint unsigned stall_until;
  longint unsigned last_output;
  int sink_ready_pct;
  bit started;
  bit trace;

  initial begin
    trace = $test$plusargs("trace");
    cycle = 0;
    go = 0;
    go_cycle = 0;
    time_start = 0;
    stall_until = 0;
    last_output = 0;
    started = 0;
    sink_ready_pct = 100;
    time_now = '0;
    msg_tready = 1'b0;
  end

  always @(posedge clk) begin
    if (started) begin
      model.now = time_now;
      model.out_cycle(time_now, rst_n && msg_tready && !msg_tvalid);
      if (rst_n && msg_tvalid && msg_tready) begin
        if (trace)
          $display("TRACE %0d out kind %0d line %0d ch %0d seq %0d msg %0d last %b keep %h",
                   time_now, msg_tuser[152:151], msg_tuser[150:149], msg_tuser[148:144],
                   msg_tuser[143:80], msg_tuser[79:64], msg_tlast, msg_tkeep);
        model.on_beat(msg_tdata, msg_tkeep, msg_tlast, msg_tuser, time_now);
        last_output = cycle;
      end
    end
    cycle <= cycle + 1;
    time_now <= time_start + cycle + 1;
    msg_tready <= cycle >= stall_until && $urandom_range(99) < sink_ready_pct;
  end

  // PORT RULES
  logic         prev_msg_stall, prev_tx_stall;
  logic [297:0] prev_msg;
  logic [144:0] prev_tx;
  int           reset_cycles;
  initial begin
    prev_msg_stall = 1'b0;
    prev_tx_stall = 1'b0;
    reset_cycles = 0;
  end

  always @(posedge clk) begin
    if (started && rst_n) begin
      if (prev_msg_stall && (!msg_tvalid ||
          {msg_tdata, msg_tkeep, msg_tlast, msg_tuser} !== prev_msg))
        model.error("message port changed while stalled");
      if (prev_tx_stall && (!tx_r_tvalid || {tx_r_tdata, tx_r_tkeep, tx_r_tlast} !== prev_tx))
        model.error("request port changed while stalled");
      if (msg_tvalid && $isunknown({msg_tdata & {{8{msg_tkeep[15]}}, {8{msg_tkeep[14]}},
                                    {8{msg_tkeep[13]}}, {8{msg_tkeep[12]}}, {8{msg_tkeep[11]}},
                                    {8{msg_tkeep[10]}}, {8{msg_tkeep[9]}}, {8{msg_tkeep[8]}},
                                    {8{msg_tkeep[7]}}, {8{msg_tkeep[6]}}, {8{msg_tkeep[5]}},
                                    {8{msg_tkeep[4]}}, {8{msg_tkeep[3]}}, {8{msg_tkeep[2]}},
                                    {8{msg_tkeep[1]}}, {8{msg_tkeep[0]}}},
                                    msg_tkeep, msg_tlast, msg_tuser}))
        model.error("message port carries unknown bits");
    end
    prev_msg_stall <= rst_n && msg_tvalid && !msg_tready;
    prev_msg <= {msg_tdata, msg_tkeep, msg_tlast, msg_tuser};
    prev_tx_stall <= rst_n && tx_r_tvalid && !tx_r_tready;
    prev_tx <= {tx_r_tdata, tx_r_tkeep, tx_r_tlast};

    // Nothing is accepted or offered while the block is in reset.
    if (!rst_n) reset_cycles <= reset_cycles + 1;
    else reset_cycles <= 0;
    if (started && !rst_n && reset_cycles > 0) begin
      if (rx_a_tready !== 1'b0 || rx_b_tready !== 1'b0 || rx_r_tready !== 1'b0 ||
          awready !== 1'b0 || wready !== 1'b0 || arready !== 1'b0)
        model.error("a ready is high during reset");
      if (msg_tvalid !== 1'b0 || tx_r_tvalid !== 1'b0 || bvalid !== 1'b0 || rvalid !== 1'b0)
        model.error("an output is valid during reset");
    end
  end

  // RECEIVE HOLD IN A WINDOW
  // Cycles from rx_hold_from to rx_hold_to after GO in which a line offers a
  // beat that is not taken, with the longest run of them on line A.
  int rx_hold[2];
  int rx_hold_fifo[2];
  int rx_hold_run, rx_hold_run_max;
  initial begin
    rx_hold = '{0, 0};
    rx_hold_fifo = '{0, 0};
    rx_hold_run = 0;
    rx_hold_run_max = 0;
  end

  always @(posedge clk) begin
    if (started && rst_n && go && model.k("rx_hold_to") != 0 &&
        cycle - go_cycle >= model.k("rx_hold_from") && cycle - go_cycle < model.k("rx_hold_to")) begin
      if (rx_a_tvalid && !rx_a_tready) begin
        rx_hold[0]++;
        rx_hold_run++;
        if (rx_hold_run > rx_hold_run_max) rx_hold_run_max = rx_hold_run;
      end else begin
        rx_hold_run = 0;
      end
      if (rx_b_tvalid && !rx_b_tready) rx_hold[1]++;
      if (mac_a.fifo_bytes > rx_hold_fifo[0]) rx_hold_fifo[0] = mac_a.fifo_bytes;
      if (mac_b.fifo_bytes > rx_hold_fifo[1]) rx_hold_fifo[1] = mac_b.fifo_bytes;
    end
  end

  // REQUEST SPACING, from the first beat offered and from the first beat taken
  longint unsigned req_offer_last, req_take_last, req_offer_min, req_take_min;
  int req_frames;
  bit req_in_frame, req_offered;
  initial begin
    req_frames = 0;
    req_in_frame = 0;
    req_offered = 0;
    req_offer_min = '1;
    req_take_min = '1;
  end

  always @(posedge clk) begin
    if (started && rst_n && tx_r_tvalid) begin
      if (!req_in_frame && !req_offered) begin
        if (req_frames > 0 && time_now - req_offer_last < req_offer_min)
          req_offer_min = time_now - req_offer_last;
        req_offer_last = time_now;
        req_offered = 1;
      end
      if (tx_r_tready) begin
        if (!req_in_frame) begin
          if (req_frames > 0 && time_now - req_take_last < req_take_min)
            req_take_min = time_now - req_take_last;
          req_take_last = time_now;
          req_frames++;
        end
        req_in_frame = !tx_r_tlast;
        if (tx_r_tlast) req_offered = 0;
      end
    end
  end

  // AXI4-LITE HOST
  initial begin
    awvalid = 1'b0;
    wvalid = 1'b0;
    bready = 1'b0;
    arvalid = 1'b0;
    rready = 1'b0;
    awaddr = '0;
    araddr = '0;
    wdata = '0;
    wstrb = '0;
  end

  // The host drives the bus at the falling edge and samples it half a cycle
  // later, ahead of the rising edge, so every simulator sees the same values.
  // With short_first the bus was driven a quarter cycle ago, at reset release.
  task automatic finish_write(output logic [1:0] resp, input bit short_first = 0);
    bit aw_now, w_now, b_now;
    int waited = 0;
    while ((awvalid || wvalid) && waited < 1000) begin
      if (short_first) #0.25;
      else #0.5;
      short_first = 0;
      aw_now = awvalid && awready;
      w_now = wvalid && wready;
      @(negedge clk);
      waited++;
      if (aw_now) awvalid = 1'b0;
      if (w_now) wvalid = 1'b0;
    end
    do begin
      #0.5;
      b_now = bvalid;
      resp = bresp;
      @(negedge clk);
      waited++;
    end while (!b_now && waited < 1000);
    bready = 1'b0;
    if (waited >= 1000) begin
      model.error($sformatf("AXI4-Lite write of %h timed out", awaddr));
      resp = 2'b11;
    end
  endtask

  task automatic finish_read(output logic [31:0] data, output logic [1:0] resp,
                             input bit short_first = 0);
    bit ar_now, r_now;
    int waited = 0;
    while (arvalid && waited < 1000) begin
      if (short_first) #0.25;
      else #0.5;
      short_first = 0;
      ar_now = arready;
      @(negedge clk);
      waited++;
      if (ar_now) arvalid = 1'b0;
    end
    do begin
      #0.5;
      r_now = rvalid;
      data = rdata;
      resp = rresp;
      @(negedge clk);
      waited++;
    end while (!r_now && waited < 1000);
    rready = 1'b0;
    if (trace)
      $display("TRACE %0d read %h = %h resp %0d after %0d cycles", cycle, araddr, data, resp,
               waited);
    if (waited >= 1000) begin
      model.error($sformatf("AXI4-Lite read of %h timed out", araddr));
      resp = 2'b11;
    end
  endtask

  task automatic axi_write(input logic [15:0] addr, input logic [31:0] data,
                           input logic [3:0] strb, output logic [1:0] resp);
    @(negedge clk);
    awaddr = addr;
    awvalid = 1'b1;
    wdata = data;
    wstrb = strb;
    wvalid = 1'b1;
    bready = 1'b1;
    finish_write(resp);
  endtask

  task automatic axi_read(input logic [15:0] addr, output logic [31:0] data,
                          output logic [1:0] resp);
    @(negedge clk);
    araddr = addr;
    arvalid = 1'b1;
    rready = 1'b1;
    finish_read(data, resp);
  endtask

  task automatic write_reg(logic [15:0] addr, logic [31:0] data, logic [1:0] want = RespOkay);
    logic [1:0] resp;
    axi_write(addr, data, 4'hF, resp);
    if (resp !== want)
      model.error($sformatf("write %h = %h answered %0d, expected %0d", addr, data, resp, want));
  endtask

  task automatic read_reg(logic [15:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    axi_read(addr, data, resp);
    if (resp !== RespOkay) model.error($sformatf("read %h answered %0d", addr, resp));
  endtask

  task automatic read_counter(logic [15:0] addr, int width, output longint unsigned value);
    logic [31:0] low, high;
    read_reg(addr, low);
    value = low;
    if (width > 32) begin
      read_reg(addr + 16'd4, high);
      if (high[31:16] !== '0) model.error($sformatf("counter %h high word %h", addr, high));
      value = {high[15:0], low};
    end
  endtask

  // A write and a read of one register offered together. When both are taken
  // in the same cycle the read must return the value from before the write.
  task automatic write_read_same(logic [15:0] addr, logic [31:0] data,
                                 logic [31:0] old_value);
    logic [1:0] wresp, rresp_seen;
    logic [31:0] got;
    bit together;
    @(negedge clk);
    awaddr = addr;
    awvalid = 1'b1;
    wdata = data;
    wstrb = 4'hF;
    wvalid = 1'b1;
    bready = 1'b1;
    araddr = addr;
    arvalid = 1'b1;
    rready = 1'b1;
    #0.5;
    together = awready && wready && arready;
    fork
      finish_write(wresp, 1);
      finish_read(got, rresp_seen, 1);
    join
    if (wresp !== RespOkay || rresp_seen !== RespOkay)
      model.error($sformatf("write and read of %h answered %0d and %0d", addr, wresp,
                            rresp_seen));
    if (together && got !== old_value)
      model.error($sformatf("read of %h in the cycle of its write returned %h, expected %h",
                            addr, got, old_value));
    if (!together) $display("NOTE write and read of %h were not taken in one cycle", addr);
  endtask

  // KEYS
  int          key_ch[$];
  int          key_slot[$];
  int          key_epoch[$];
  int          key_aes256[$];
  logic [31:0] key_salt[$];
  logic [255:0] key_value[$];
  int          ctrl_ch;
  int          ctrl_slot;

  task automatic load_keys(string path);
    int fd;
    string tag;
    int ch, slot, epoch, aes256;
    logic [31:0] salt;
    logic [255:0] value;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      model.error($sformatf("cannot open %s", path));
      return;
    end
    while ($fscanf(fd, "%s", tag) == 1 && tag == "K") begin
      if ($fscanf(fd, "%d %d %d %d %h %h", ch, slot, epoch, aes256, salt, value) != 6) begin
        model.error("keys: bad line");
        break;
      end
      key_ch.push_back(ch);
      key_slot.push_back(slot);
      key_epoch.push_back(epoch);
      key_aes256.push_back(aes256);
      key_salt.push_back(salt);
      key_value.push_back(value);
    end
    $fclose(fd);
  endtask

  task automatic key_write(int idx);
    ctrl_ch = key_ch[idx];
    ctrl_slot = key_slot[idx];
    for (int w = 0; w < 8; w++) write_reg(16'h0100 + 16'(4 * w), key_value[idx][255-32*w-:32]);
    write_reg(16'h0120, key_salt[idx]);
    write_reg(16'h0124, 32'(key_ch[idx]) | (32'(key_slot[idx]) << 8) |
                        (32'(key_epoch[idx]) << 16) | (32'(key_aes256[idx]) << 24));
  endtask

  // The refused bit is checked only when the last command was the commit.
  task automatic key_wait(bit after_commit = 1);
    logic [31:0] status;
    longint unsigned start = cycle;
    do begin
      read_reg(16'h012C, status);
    end while (status[0] && cycle - start < 4 * KeyLoadCycles);
    if (cycle - start > KeyLoadCycles + 8)
      model.error($sformatf("key load busy for %0d cycles", cycle - start));
    if (status[0] !== 1'b0 || (after_commit && status[1] !== 1'b0))
      model.error($sformatf("KEY_STATUS %h after a commit", status));
  endtask

  task automatic key_check(int idx);
    logic [31:0] slots;
    logic [15:0] half;
    read_reg(16'h0140 + 16'(4 * key_ch[idx]), slots);
    half = key_slot[idx] ? slots[31:16] : slots[15:0];
    if (half[0] !== 1'b1 || half[15:8] !== 8'(key_epoch[idx]))
      model.error($sformatf("KEY_SLOT%0d = %h after loading slot %0d epoch %0d", key_ch[idx],
                            slots, key_slot[idx], key_epoch[idx]));
  endtask

  // BLOCK RESET, with a transfer on every port in the first cycle after it
  task automatic block_reset(int hold);
    logic [1:0] resp;
    logic [31:0] data;
    @(posedge clk);
    #0.25 rst_n = 1'b0;
    model.dut_reset();
    server.inject_any();
    repeat (hold < 32 ? 32 : hold) @(posedge clk);
    @(negedge clk);
    if (!rx_a_tvalid || !rx_b_tvalid || !rx_r_tvalid)
      $display("NOTE reset: a receive port has no frame waiting (%b%b%b)", rx_a_tvalid,
               rx_b_tvalid, rx_r_tvalid);
    rst_n = 1'b1;
    awaddr = 16'h0010;
    awvalid = 1'b1;
    wdata = 32'h3;
    wstrb = 4'hF;
    wvalid = 1'b1;
    bready = 1'b1;
    araddr = 16'h0000;
    arvalid = 1'b1;
    rready = 1'b1;
    #0.25;
    if (awready !== 1'b1 || wready !== 1'b1 || arready !== 1'b1)
      model.error("AXI4-Lite not ready in the first cycle after reset");
    if (rx_a_tready !== 1'b1 || rx_b_tready !== 1'b1 || rx_r_tready !== 1'b1)
      model.error("a receive port not ready in the first cycle after reset");
    fork
      begin
        finish_write(resp, 1);
        if (resp !== RespOkay) model.error("first write after reset refused");
      end
      begin
        finish_read(data, resp, 1);
        if (data !== 32'h42464801 || resp !== RespOkay)
          model.error($sformatf("first read after reset returned %h resp %0d", data, resp));
      end
    join
  endtask

  // SCENARIO
  string host_cmds[$];
  longint unsigned host_at[$];
  logic [15:0] cnt_addr[$];
  string cnt_op[$];
  longint unsigned cnt_value[$];
  int cnt_width[$];

  function automatic bit load_scenario(string path);
    int fd;
    string line;
    string word;
    string name;
    longint value;
    int ch, mode, param;
    int at;
    string rest;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      model.error($sformatf("cannot open %s", path));
      return 0;
    end
    while ($fgets(line, fd)) begin
      if ($sscanf(line, "%s", word) != 1) continue;
      if (word == "test") begin
        void'($sscanf(line, "%s %s", word, test_name));
      end else if (word == "set") begin
        if ($sscanf(line, "%s %s %d", word, name, value) != 3) model.error({"bad line: ", line});
        model.knob[name] = value;
      end else if (word == "server") begin
        if ($sscanf(line, "%s %d %d %d", word, ch, mode, param) != 4)
          model.error({"bad line: ", line});
        server_mode[ch] = mode;
        server_param[ch] = param;
      end else if (word == "cnt") begin
        logic [15:0] a;
        string op;
        longint unsigned v;
        int w;
        if ($sscanf(line, "%s %h %s %d %d", word, a, op, v, w) != 5)
          model.error({"bad line: ", line});
        cnt_addr.push_back(a);
        cnt_op.push_back(op);
        cnt_value.push_back(v);
        cnt_width.push_back(w);
      end else if (word == "at") begin
        if ($sscanf(line, "%s %d", word, at) != 2) model.error({"bad line: ", line});
        rest = line.substr(3, line.len() - 1);
        while (rest.len() > 0 && rest[0] != " ") rest = rest.substr(1, rest.len() - 1);
        host_at.push_back(at);
        host_cmds.push_back(rest);
      end else begin
        model.error({"unknown scenario line: ", line});
      end
    end
    $fclose(fd);
    return 1;
  endfunction

  task automatic run_command(string text, output bit finished);
    string cmd;
    logic [31:0] a, d, m, got;
    logic [3:0] strb;
    logic [1:0] resp;
    int idx, ch, slot, n;
    longint unsigned seq;
    longint unsigned t_cmd;
    finished = 0;
    void'($sscanf(text, "%s", cmd));
    case (cmd)
      "W": begin
        void'($sscanf(text, "%s %h %h", cmd, a, d));
        write_reg(a[15:0], d);
        if (a[15:0] == 16'h0060) model.keys.set_grace(d);
        if (a[15:0] == 16'h0068) model.knob["low_water"] = d[11:0];
      end
      "WS": begin
        void'($sscanf(text, "%s %h %h %h", cmd, a, d, strb));
        axi_write(a[15:0], d, strb, resp);
        if (resp !== RespOkay) model.error($sformatf("strobed write %h answered %0d", a, resp));
      end
      "WE": begin
        void'($sscanf(text, "%s %h %h", cmd, a, d));
        write_reg(a[15:0], d, RespSlverr);
      end
      "R": begin
        void'($sscanf(text, "%s %h %h %h", cmd, a, d, m));
        read_reg(a[15:0], got);
        if ((got & m) !== (d & m))
          model.error($sformatf("read %h = %h, expected %h under mask %h", a, got, d, m));
      end
      "WRSAME": begin
        void'($sscanf(text, "%s %h %h %h", cmd, a, d, m));
        write_read_same(a[15:0], d, m);
      end
      "RE": begin
        void'($sscanf(text, "%s %h", cmd, a));
        axi_read(a[15:0], got, resp);
        if (resp !== RespSlverr) model.error($sformatf("read %h answered %0d, expected SLVERR",
                                                       a, resp));
      end
      "KEY", "KEYNOWAIT": begin
        void'($sscanf(text, "%s %d", cmd, idx));
        key_write(idx);
        t_cmd = time_now;
        write_reg(16'h0128, 32'h1);
        if (cmd == "KEY") begin
          key_wait();
          key_check(idx);
          model.keys.commit(key_ch[idx], key_slot[idx], key_epoch[idx], t_cmd, time_now);
        end else begin
          model.keys.commit(key_ch[idx], key_slot[idx], key_epoch[idx], t_cmd,
                            time_now + KeyLoadCycles + 8);
        end
      end
      "KEYWAIT": key_wait(0);
      "KEYREF": begin
        void'($sscanf(text, "%s %d", cmd, idx));
        key_write(idx);
        write_reg(16'h0128, 32'h1, RespSlverr);
        read_reg(16'h012C, got);
        if (got[1] !== 1'b1) model.error("KEY_STATUS does not show the refused commit");
      end
      "CMDREF": write_reg(16'h0128, 32'h1, RespSlverr);
      "KEYCTRL": begin
        void'($sscanf(text, "%s %d %d", cmd, ch, slot));
        write_reg(16'h0124, 32'(ch) | (32'(slot) << 8));
        ctrl_ch = ch;
        ctrl_slot = slot;
      end
      "RETIRE": begin
        t_cmd = time_now;
        write_reg(16'h0128, 32'h2);
        model.keys.retire(ctrl_ch, ctrl_slot, t_cmd, time_now);
      end
      "KEYSTATE": begin
        string why;
        void'($sscanf(text, "%s %d", cmd, ch));
        t_cmd = time_now;
        read_reg(16'h0140 + 16'(4 * ch), got);
        read_reg(16'h0600 + 16'(4 * ch), d);
        why = model.keys.check_status(ch, t_cmd, time_now, got, d);
        if (why != "")
          model.error($sformatf("ch %0d: KEY_SLOT %h KEY_GRACE %0d at %0d:%s", ch, got, d,
                                t_cmd, why));
      end
      "FLUSH": begin
        void'($sscanf(text, "%s %d", cmd, ch));
        write_reg(16'h0018, 32'(ch));
        model.now = time_now;
        model.flush(ch);
      end
      "STALL": begin
        void'($sscanf(text, "%s %d", cmd, n));
        stall_until = cycle + n;
      end
      "SINK": begin
        void'($sscanf(text, "%s %d", cmd, n));
        sink_ready_pct = n;
      end
      "POLL": begin
        longint unsigned evictions, drops, t_poll;
        t_poll = time_now;
        read_counter(16'h0A20, 48, evictions);
        read_counter(16'h0A30, 48, drops);
        model.now = time_now;
        model.note_polls(evictions, drops, t_poll, time_now);
      end
      "NODELIVER": begin
        n = 0;
        void'($sscanf(text, "%s %d %d %d", cmd, ch, seq, n));
        begin
          tb_info inf = model.get(ch, seq);
          inf.nodeliver = 1;
          inf.copies_due = n;
        end
      end
      "LIVE": model.live = 1;
      "GO": begin
        go_cycle = cycle;
        go = 1;
        model.live = 1;
      end
      "CHECKIRQ": begin
        void'($sscanf(text, "%s %d", cmd, n));
        @(negedge clk);
        #0.5;
        if (irq !== 1'(n)) model.error($sformatf("irq_o is %b, expected %0d", irq, n));
      end
      "RESET": begin
        void'($sscanf(text, "%s %d", cmd, n));
        block_reset(n);
      end
      "INJECT": begin
        void'($sscanf(text, "%s %d %d", cmd, ch, seq));
        server.inject(ch, seq);
      end
      "REQSEEN": begin
        bit seen = 0;
        void'($sscanf(text, "%s %d %d %d", cmd, ch, seq, n));
        foreach (model.reqs[i])
          if (model.reqs[i].ch == ch && model.reqs[i].first == seq && model.reqs[i].count == n)
            seen = 1;
        if (!seen) model.error($sformatf("no request for ch %0d [%0d,+%0d]", ch, seq, n));
      end
      "RESETSEEN": begin
        longint unsigned old_next;
        bit seen = 0;
        void'($sscanf(text, "%s %d %d %d", cmd, ch, seq, old_next));
        foreach (model.resets[i])
          if (model.resets[i].ch == ch && model.resets[i].new_seq == seq &&
              model.resets[i].old_next == old_next)
            seen = 1;
        if (!seen)
          model.error($sformatf("ch %0d: no reset marker to %0d from old next %0d by now", ch, seq,
                                old_next));
      end
      "RMONO": begin
        longint unsigned value, previous = 0;
        void'($sscanf(text, "%s %h %d", cmd, a, n));
        for (int i = 0; i < n; i++) begin
          read_counter(a[15:0], 48, value);
          if (value < previous)
            model.error($sformatf("counter %h read %0d after %0d", a[15:0], value, previous));
          previous = value;
        end
      end
      "LOSSPOLL": begin
        // LOST of channel ch polled from before the bound, times measured from
        // the last input beat (cycle opened_at) of the copy that opened the gap
        longint unsigned initial_value, value, opened_at;
        int bound;
        void'($sscanf(text, "%s %d %d %d", cmd, ch, opened_at, bound));
        a = 32'h1000 + 32'(ch) * 32'h80 + 32'd64;
        read_counter(a[15:0], 48, initial_value);
        value = initial_value;
        while (value == initial_value && cycle - go_cycle < opened_at + bound + 64 + VerdictMargin)
          read_counter(a[15:0], 48, value);
        if (value == initial_value)
          model.error($sformatf("ch %0d: gap not declared lost %0d cycles after it opened, bound %0d",
                                ch, cycle - go_cycle - opened_at, bound));
        else
          $display("MEASURE %s loss_bound ch %0d declared lost at most %0d cycles after the last input beat above the gap, bound %0d plus 64 cycles",
                   test_name, ch, cycle - go_cycle - opened_at, bound);
      end
      "DELIVERED": begin
        void'($sscanf(text, "%s %d %d %d", cmd, ch, seq, n));
        for (int i = 0; i < n; i++) begin
          tb_info inf = model.find(ch, seq + i);
          if (inf == null || !inf.delivered)
            model.error($sformatf("ch %0d seq %0d: not delivered by now", ch, seq + i));
        end
      end
      "TXSTALL": begin
        void'($sscanf(text, "%s %d", cmd, n));
        server.stall_until = cycle + n;
      end
      "END": finished = 1;
      default: model.error({"unknown host command: ", text});
    endcase
  endtask

  // FINAL COUNTERS
  task automatic check_counter(logic [15:0] addr, int width, longint unsigned low,
                               longint unsigned high, string what);
    longint unsigned v;
    read_counter(addr, width, v);
    if (v < low || v > high)
      model.error($sformatf("%s = %0d, expected %0d to %0d", what, v, low, high));
  endtask

  task automatic final_counters();
    longint unsigned win[3];
    longint unsigned v;
    longint unsigned dup;
    logic [31:0] lost_status, irq_status;
    int lost_mask = 0;
    bit exact = model.k("exact_counters", 1) != 0 && !model.unlive_seen;
    if (!exact) $display("NOTE counters not checked exactly (%s)", model.unlive_seen ?
                         "a frame came while the model was not live" : "set by the test");
    for (int c = 0; c < 32; c++) begin
      logic [15:0] base = 16'h1000 + 16'(c * 16'h80);
      for (int l = 0; l < 3; l++) read_counter(base + 16'(8 * l), 48, win[l]);
      read_counter(base + 16'(8 * 4), 48, dup);
      if (model.loss_markers[c] != 0) lost_mask |= 1 << c;
      if (!exact) continue;
      for (int l = 0; l < 3; l++)
        if (win[l] < model.visible_line[c][l])
          model.error($sformatf("ch %0d: WIN line %0d = %0d below %0d deliveries", c, l, win[l],
                                model.visible_line[c][l]));
      if (!model.flushed_ever[c]) begin
        if (win[0] + win[1] + win[2] != model.delivered_total[c])
          model.error($sformatf("ch %0d: WIN_A+WIN_B+WIN_R = %0d, delivered %0d", c,
                                win[0] + win[1] + win[2], model.delivered_total[c]));
        check_counter(base + 16'(8 * 8), 48, model.loss_markers[c], model.loss_markers[c],
                      $sformatf("ch %0d LOST", c));
      end
      if (win[0] + win[1] + win[2] + dup < model.n_good[c] ||
          win[0] + win[1] + win[2] + dup > model.n_good[c] + model.n_maybe[c])
        model.error($sformatf("ch %0d: wins %0d + DUPLICATE %0d, verified copies %0d (+%0d)", c,
                              win[0] + win[1] + win[2], dup, model.n_good[c], model.n_maybe[c]));
      check_counter(base + 16'(8 * 3), 48, model.n_authfail[c], model.n_authfail[c] +
                    model.n_maybe[c], $sformatf("ch %0d AUTH_FAIL", c));
      check_counter(base + 16'(8 * 7), 48, win[2], win[2], $sformatf("ch %0d FILL_RETX", c));
    end
    if (exact) begin
      for (int l = 0; l < 3; l++) begin
        for (int k = 0; k <= LerrFraming; k++)
          check_counter(16'h0800 + 16'(l * 16'h80) + 16'(4 * k), 32, model.lerr_count[l][k],
                        model.lerr_count[l][k] + model.lerr_maybe[l][k],
                        $sformatf("line %0d error counter %0d", l, k));
        check_counter(16'h0800 + 16'(l * 16'h80) + 16'(4 * LerrReset), 32,
                      model.reset_markers_by_line[l], model.reset_markers_by_line[l],
                      $sformatf("line %0d RESET", l));
        check_counter(16'h0800 + 16'(l * 16'h80) + 16'(4 * LerrNotReply), 32,
                      model.lerr_count[l][LerrNotReply],
                      model.lerr_count[l][LerrNotReply] + model.lerr_maybe[l][LerrNotReply],
                      $sformatf("line %0d NOT_REPLY", l));
      end
      check_counter(16'h0A00, 48, model.requests, model.requests, "REQ_SENT");
      read_counter(16'h0A08, 48, v);
      read_counter(16'h0A18, 48, dup);
      if (v + dup < model.good_replies || v + dup > model.good_replies + model.maybe_replies)
        model.error($sformatf("REPLY_MATCHED %0d + REPLY_UNMATCHED %0d, verified replies %0d",
                              v, dup, model.good_replies));
      // A flush may drop a lost gap's marker after its status bit was set.
      read_reg(16'h001C, lost_status);
      for (int c = 0; c < 32; c++)
        if (model.flushed_ever[c]) lost_mask = lost_status[c] ? lost_mask | (1 << c) : lost_mask;
      if (lost_status !== 32'(lost_mask))
        model.error($sformatf("LOST_STATUS %h, channels with loss markers %h", lost_status,
                              lost_mask));
      read_reg(16'h000C, irq_status);
      if (irq_status[0] !== (lost_status != 0))
        model.error($sformatf("IRQ_STATUS %h with LOST_STATUS %h", irq_status, lost_status));
    end
    begin
      logic [31:0] status, enable;
      read_reg(16'h0010, enable);
      read_reg(16'h000C, status);
      #0.5;
      if (irq !== ((status & enable & 32'h3) != 0))
        model.error($sformatf("irq_o %b with IRQ_STATUS %h and IRQ_ENABLE %h", irq, status,
                              enable));
    end
    foreach (cnt_addr[i]) begin
      read_counter(cnt_addr[i], cnt_width[i], v);
      if ((cnt_op[i] == "eq" && v != cnt_value[i]) || (cnt_op[i] == "ge" && v < cnt_value[i]) ||
          (cnt_op[i] == "le" && v > cnt_value[i]))
        model.error($sformatf("counter %h = %0d, expected %s %0d", cnt_addr[i], v, cnt_op[i],
                              cnt_value[i]));
    end
  endtask

  // FIGURES
  task automatic report();
    longint unsigned busy = model.k("end_cycle");
    $display("MEASURE %s mac_fifo_high_water A %0d B %0d R %0d bytes of %0d", test_name,
             mac_a.high_water, mac_b.high_water, mac_r.high_water, FifoBytes);
    $display("MEASURE %s mac_fifo_overflow A %0d B %0d R %0d frames", test_name, mac_a.overflows,
             mac_b.overflows, mac_r.overflows);
    if (model.k("expect_no_overflow", 1) != 0 &&
        mac_a.overflows + mac_b.overflows + mac_r.overflows != 0)
      model.error("a MAC FIFO overflowed");
    if (model.k("expect_rx_stall_a") != 0) begin
      $display("MEASURE %s rx_stall A %0d B %0d R %0d cycles with tvalid and tready low",
               test_name, mac_a.stall_cycles, mac_b.stall_cycles, mac_r.stall_cycles);
      if (mac_a.stall_cycles == 0) model.error("line A never saw tready low under backpressure");
    end
    if (model.k("slot_reuse") != 0 && model.reqs.size() > model.k("slot_reuse"))
      $display("MEASURE %s slot_reuse request %0d left %0d cycles after request 1, REPLY_TIMEOUT %0d",
               test_name, model.k("slot_reuse") + 1,
               model.reqs[model.k("slot_reuse")].t - model.reqs[0].t, model.k("reply_timeout"));
    if (model.k("measure_pacing") != 0)
      $display("MEASURE %s req_pacing min %0d cycles between first beats taken, %0d between first beats offered, over %0d requests, REQ_PACING %0d",
               test_name, req_take_min, req_offer_min, req_frames, model.k("req_pacing"));
    if (model.k("expect_no_rx_stall") != 0) begin
      $display("MEASURE %s rx_stall A %0d B %0d R %0d cycles with tvalid and tready low",
               test_name, mac_a.stall_cycles, mac_b.stall_cycles, mac_r.stall_cycles);
      if (mac_a.stall_cycles + mac_b.stall_cycles != 0)
        model.error("a line's tready went low while the output was ready");
    end
    if (model.k("rx_hold_to") != 0) begin
      $display("MEASURE %s rx_hold A %0d cycles, longest run %0d, B %0d cycles with tvalid high and tready low, MAC FIFO high-water A %0d B %0d bytes, cycles %0d to %0d",
               test_name, rx_hold[0], rx_hold_run_max, rx_hold[1], rx_hold_fifo[0],
               rx_hold_fifo[1], model.k("rx_hold_from"), model.k("rx_hold_to"));
      if (rx_hold_run_max < model.k("rx_hold_run_a"))
        model.error($sformatf("line A held for at most %0d cycles in a row, expected %0d",
                              rx_hold_run_max, model.k("rx_hold_run_a")));
      if (rx_hold[1] > model.k("rx_hold_max_b"))
        model.error($sformatf("line B held for %0d cycles, expected at most %0d", rx_hold[1],
                              model.k("rx_hold_max_b")));
    end
    if (model.k("backlog_ch", -1) >= 0)
      $display("MEASURE %s backlog_peak %0d cells of channel %0d at cycle %0d, reorder buffer 2048 (packets whose first good copy had arrived and that had not left the output, one cell per 64 bytes of text)",
               test_name, model.backlog_peak, model.k("backlog_ch"),
               model.backlog_peak_at - time_start);
    if (model.k("backlog_ch", -1) >= 0 && model.backlog_left_at > model.backlog_peak_at)
      $display("MEASURE %s backlog_drain %0d cycles from the peak to below 16 cells", test_name,
               model.backlog_left_at - model.backlog_peak_at);
    if (model.k("reply_rate_min") != 0 && mac_r.offered_rate(busy) < model.k("reply_rate_min"))
      model.error($sformatf("reply load missed: %0.2f Gb/s offered up to the end of the line traffic, target %0d",
                            mac_r.offered_rate(busy), model.k("reply_rate_min")));
    if (model.k("measure") == 0) return;

    // TARGETS
    $display("MEASURE %s input_rate A %0.2f B %0.2f R %0.2f Gb/s offered on the wire up to cycle %0d, the end of the line traffic",
             test_name, mac_a.offered_rate(busy), mac_b.offered_rate(busy),
             mac_r.offered_rate(busy), busy);
    if (model.k("burst_len") != 0)
      $display("MEASURE %s loss_model both-line bursts of %0d sequences every %0d, server delay %0d cycles",
               test_name, model.k("burst_len"), model.k("burst_every"), model.k("server_delay"));
    if (model.lat_n == 0) begin
      model.error("no in-order packet to measure");
      return;
    end
    $display("MEASURE %s latency min %0d max %0d cycles over %0d in-order packets, target 24",
             test_name, model.lat_min, model.lat_max, model.lat_n);
    $display("NOTE worst latency %s", model.lat_worst);
    $display("MEASURE %s latency_net min %0d max %0d cycles over %0d in-order packets, target 24 (not counting the message in progress and the messages ready before the packet's first one)",
             test_name, model.lat_net_min, model.lat_net_max, model.lat_n);
    $display("NOTE worst net latency %s", model.lat_net_worst);
    if (model.k("latency_target") != 0 && model.lat_net_max > LatencyLimit)
      model.error($sformatf("latency target missed: %0d cycles net of the messages not counted",
                            model.lat_net_max));
    if (model.fill_n != 0)
      $display("MEASURE %s peer_fill_raw min %0d max %0d cycles over %0d fills (last input beat to first released beat)",
               test_name, model.fill_min, model.fill_max, model.fill_n);
    if (model.zfill_n != 0)
      $display("MEASURE %s peer_fill_zero_message_raw min %0d max %0d cycles over %0d fills",
               test_name, model.zfill_min, model.zfill_max, model.zfill_n);
    if (model.fill_n != 0 || model.zfill_n != 0) begin
      $display("MEASURE %s peer_fill %0d cycles at least, target 8 (raw less the fastest in-order latency of the same frame length)",
               test_name, model.fill_excess);
      $display("NOTE worst fill %s", model.fill_worst);
      $display("MEASURE %s peer_fill_net %0d cycles at least, target 8 (as peer_fill, not counting the message in progress and the messages ready before the fill's first one)",
               test_name, model.fill_net_excess);
      $display("NOTE worst net fill %s", model.fill_net_worst);
      if (model.fill_net_excess > PeerFillLimit)
        model.error($sformatf("peer fill target missed: %0d cycles net of the messages not counted",
                              model.fill_net_excess));
    end
    for (int sp = 0; sp < model.k("span_count"); sp++) begin
      if (model.span_lat_n.exists(sp))
        $display("MEASURE %s span %0d latency_net min %0d max %0d cycles over %0d in-order packets",
                 test_name, sp, model.span_lat_min[sp], model.span_lat_max[sp],
                 model.span_lat_n[sp]);
      if (model.span_fill_n.exists(sp))
        $display("MEASURE %s span %0d peer_fill_net max %0d cycles over %0d fills", test_name, sp,
                 model.span_fill_max[sp], model.span_fill_n[sp]);
    end
    if (model.k("run_gap_target") != 0 && model.run_n != 0) begin
      $display("MEASURE %s peer_fill_run_gap max %0d cycles over %0d released packets, budget 8 (idle cycles before a held packet, beyond the beats of the record ahead of it)",
               test_name, model.run_gap_max, model.run_n);
      $display("MEASURE %s after_fill_delay max %0d cycles (last input beat to first beat, packets arriving after the fill)",
               test_name, model.after_fill_max);
      $display("NOTE worst run gap %s", model.run_worst);
      if (model.run_gap_max > 8)
        model.error($sformatf("held packets released %0d cycles late behind another channel's drain",
                              model.run_gap_max));
    end
    if (model.retx_n != 0) begin
      $display("MEASURE %s retx_request max %0d cycles at most, min %0d, over %0d first requests, target 32 (from the gap-opening copy's last input beat plus PEER_WAIT, so its verdict latency is included)",
               test_name, model.retx_max, model.retx_min, model.retx_n);
      if (model.retx_max - model.lat_min > 32)
        model.error($sformatf("retransmission target missed: %0d cycles after the fastest verdict",
                              model.retx_max - model.lat_min));
    end
  endtask

  // MAIN
  initial begin
    bit finished;
    longint unsigned limit;
    model = new();
    if (!$value$plusargs("outdir=%s", outdir)) outdir = ".";
    test_name = "unnamed";
    void'(load_scenario({outdir, "/scenario.txt"}));
    void'(model.load_expect({outdir, "/expect.txt"}));
    void'(load_frames({outdir, "/frames_a.txt"}, LineA));
    void'(load_frames({outdir, "/frames_b.txt"}, LineB));
    void'(load_frames({outdir, "/replies.txt"}, LineR));
    void'(load_frames({outdir, "/frames_r.txt"}, LineR, 1));
    load_keys({outdir, "/keys.txt"});
    // The models' own initial blocks have run by now.
    #0.1;
    time_start = model.k("time_start");
    model.keys.enabled = model.k("key_model") != 0;
    sink_ready_pct = model.k("sink_ready_pct", 100);
    mac_a.rate = model.k("mac_rate_a", 75);
    mac_b.rate = model.k("mac_rate_b", 75);
    mac_r.rate = model.k("mac_rate_r", 75);
    mac_a.idle_pct = model.k("mac_idle_pct");
    mac_b.idle_pct = model.k("mac_idle_pct");
    mac_r.idle_pct = 0;
    server.ready_pct = model.k("tx_ready_pct", 100);
    server.delay = model.k("server_delay");
    limit = model.k("max_cycles", 200000);
    time_now = time_start;
    started = 1;

    // reset from a random state
    #0.15 rst_n = 1'b0;
    repeat (8) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    fork
      begin
        foreach (host_cmds[i]) begin
          if (go) while (cycle - go_cycle < host_at[i]) @(posedge clk);
          run_command(host_cmds[i], finished);
          if (finished) break;
        end
        while (cycle - go_cycle < model.k("end_cycle")) @(posedge clk);
        // A stall of the output counts as activity, so the counters are not
        // read while records still wait behind it.
        while (!(mac_a.idle() && mac_b.idle() && mac_r.idle() && server.idle() &&
                 cycle - last_output > model.k("drain_idle", 3000) &&
                 cycle > stall_until + model.k("drain_idle", 3000)))
          @(posedge clk);
      end
      begin
        while (cycle < limit) @(posedge clk);
        model.error($sformatf("test did not finish within %0d cycles", limit));
      end
    join_any
    disable fork;
    model.now = time_now;
    model.close_stream();
    if (cycle < limit) final_counters();
    model.final_checks();
    report();
    if (model.errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s with %0d errors", test_name, model.errors);
    $finish;
  end

endmodule

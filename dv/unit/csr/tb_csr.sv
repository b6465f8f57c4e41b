// Register file against the register map, a key store model and counter models.
module tb_csr;

  import bfh_pkg::*;

  localparam int unsigned Channels = BfhCfgEnc.Channels;
  localparam int unsigned FlowEntries = BfhCfgEnc.FlowEntries;
  localparam int unsigned LerrPorts = 4;
  localparam int unsigned Lines = 3;
  localparam int unsigned KeyBusyCycles = 30;
  localparam int unsigned TrafficCycles = 3000;
  localparam int unsigned FocusChannel = 7;
  localparam int unsigned FocusCounter = 3;
  localparam int unsigned FocusGlobal = GERR_REPLY_PARTIAL;

  typedef enum {
    ACC_RW,
    ACC_RO,
    ACC_WO,
    ACC_W1C,
    ACC_CMD,
    ACC_COUNT
  } access_e;

  typedef struct {
    logic [15:0]     addr;
    access_e access;
    logic [31:0]     reset;
    logic [31:0]     mask;
    string           name;
  } reg_info_t;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #1 clk = ~clk;

  // BUS
  // One master reaches either build, so the same tasks test both.
  bit          sel_clear = 1'b0;
  logic [15:0] awaddr;
  logic        awvalid;
  logic [31:0] wdata;
  logic [ 3:0] wstrb;
  logic        wvalid;
  logic        bready;
  logic [15:0] araddr;
  logic        arvalid;
  logic        rready;
  logic        awready;
  logic        wready;
  logic [ 1:0] bresp;
  logic        bvalid;
  logic        arready;
  logic [31:0] rdata;
  logic [ 1:0] rresp;
  logic        rvalid;

  logic awready_e, wready_e, bvalid_e, arready_e, rvalid_e;
  logic awready_c, wready_c, bvalid_c, arready_c, rvalid_c;
  logic [1:0] bresp_e, rresp_e, bresp_c, rresp_c;
  logic [31:0] rdata_e, rdata_c;

  assign awready = sel_clear ? awready_c : awready_e;
  assign wready  = sel_clear ? wready_c : wready_e;
  assign bvalid  = sel_clear ? bvalid_c : bvalid_e;
  assign bresp   = sel_clear ? bresp_c : bresp_e;
  assign arready = sel_clear ? arready_c : arready_e;
  assign rvalid  = sel_clear ? rvalid_c : rvalid_e;
  assign rdata   = sel_clear ? rdata_c : rdata_e;
  assign rresp   = sel_clear ? rresp_c : rresp_e;

  // BLOCK SIDE
  bfh_regs_t                             regs_e;
  bfh_regs_t                             regs_c;
  flow_entry_t   [ FlowEntries-1:0]      flow_e;
  flow_entry_t   [ FlowEntries-1:0]      flow_c;
  logic                                  flush_valid_e;
  logic                                  flush_valid_c;
  logic          [       ChanW-1:0]      flush_channel_e;
  logic          [       ChanW-1:0]      flush_channel_c;
  logic                                  flush_ready;
  logic                                  key_cmd_valid_e;
  logic                                  key_cmd_valid_c;
  key_cmd_t                              key_cmd_e;
  key_cmd_t                              key_cmd_c;
  key_status_t                           key_status;
  key_slot_t     [    Channels-1:0][1:0] key_slots;
  logic          [    Channels-1:0][DeadlineW-1:0] key_expiry;
  logic                                  chan_cnt_valid;
  chan_cnt_evt_t                         chan_cnt;
  logic          [   LerrPorts-1:0]      lerr_valid;
  line_err_evt_t [   LerrPorts-1:0]      lerr;
  logic          [GlobCounters-1:0]      glob_retx;
  logic          [GlobCounters-1:0]      glob_core;
  logic                                  gap_lost_valid;
  logic          [       ChanW-1:0]      gap_lost_channel;
  logic                                  stale_set_valid;
  line_e                                 stale_set_line;
  logic          [       ChanW-1:0]      stale_set_channel;
  logic                                  irq_e;
  logic                                  irq_c;

  // DESIGNS UNDER TEST
  bfh_csr #(
      .Cfg(BfhCfgEnc)
  ) dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .s_axil_awaddr_i    (awaddr),
      .s_axil_awvalid_i   (awvalid && !sel_clear),
      .s_axil_awready_o   (awready_e),
      .s_axil_wdata_i     (wdata),
      .s_axil_wstrb_i     (wstrb),
      .s_axil_wvalid_i    (wvalid && !sel_clear),
      .s_axil_wready_o    (wready_e),
      .s_axil_bresp_o     (bresp_e),
      .s_axil_bvalid_o    (bvalid_e),
      .s_axil_bready_i    (bready && !sel_clear),
      .s_axil_araddr_i    (araddr),
      .s_axil_arvalid_i   (arvalid && !sel_clear),
      .s_axil_arready_o   (arready_e),
      .s_axil_rdata_o     (rdata_e),
      .s_axil_rresp_o     (rresp_e),
      .s_axil_rvalid_o    (rvalid_e),
      .s_axil_rready_i    (rready && !sel_clear),
      .regs_o             (regs_e),
      .flow_o             (flow_e),
      .flush_valid_o      (flush_valid_e),
      .flush_ready_i      (flush_ready),
      .flush_channel_o    (flush_channel_e),
      .key_cmd_valid_o    (key_cmd_valid_e),
      .key_cmd_o          (key_cmd_e),
      .key_status_i       (key_status),
      .key_slots_i        (key_slots),
      .key_expiry_i       (key_expiry),
      .chan_cnt_valid_i   (chan_cnt_valid),
      .chan_cnt_i         (chan_cnt),
      .lerr_valid_i       (lerr_valid),
      .lerr_i             (lerr),
      .glob_retx_i        (glob_retx),
      .glob_core_i        (glob_core),
      .gap_lost_valid_i   (gap_lost_valid),
      .gap_lost_channel_i (gap_lost_channel),
      .stale_set_valid_i  (stale_set_valid),
      .stale_set_line_i   (stale_set_line),
      .stale_set_channel_i(stale_set_channel),
      .irq_o              (irq_e)
  );

  bfh_csr #(
      .Cfg(BfhCfgClear)
  ) dut_clear (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .s_axil_awaddr_i    (awaddr),
      .s_axil_awvalid_i   (awvalid && sel_clear),
      .s_axil_awready_o   (awready_c),
      .s_axil_wdata_i     (wdata),
      .s_axil_wstrb_i     (wstrb),
      .s_axil_wvalid_i    (wvalid && sel_clear),
      .s_axil_wready_o    (wready_c),
      .s_axil_bresp_o     (bresp_c),
      .s_axil_bvalid_o    (bvalid_c),
      .s_axil_bready_i    (bready && sel_clear),
      .s_axil_araddr_i    (araddr),
      .s_axil_arvalid_i   (arvalid && sel_clear),
      .s_axil_arready_o   (arready_c),
      .s_axil_rdata_o     (rdata_c),
      .s_axil_rresp_o     (rresp_c),
      .s_axil_rvalid_o    (rvalid_c),
      .s_axil_rready_i    (rready && sel_clear),
      .regs_o             (regs_c),
      .flow_o             (flow_c),
      .flush_valid_o      (flush_valid_c),
      .flush_ready_i      (flush_ready),
      .flush_channel_o    (flush_channel_c),
      .key_cmd_valid_o    (key_cmd_valid_c),
      .key_cmd_o          (key_cmd_c),
      .key_status_i       ('0),
      .key_slots_i        ('0),
      .key_expiry_i       ('0),
      .chan_cnt_valid_i   (chan_cnt_valid && sel_clear),
      .chan_cnt_i         (chan_cnt),
      .lerr_valid_i       (lerr_valid & {LerrPorts{sel_clear}}),
      .lerr_i             (lerr),
      .glob_retx_i        (glob_retx & {GlobCounters{sel_clear}}),
      .glob_core_i        (glob_core & {GlobCounters{sel_clear}}),
      .gap_lost_valid_i   (gap_lost_valid && sel_clear),
      .gap_lost_channel_i (gap_lost_channel),
      .stale_set_valid_i  (stale_set_valid && sel_clear),
      .stale_set_line_i   (stale_set_line),
      .stale_set_channel_i(stale_set_channel),
      .irq_o              (irq_c)
  );

  int errors = 0;

  function automatic void fail(input string text);
    $error("csr: %s", text);
    errors++;
  endfunction

  // REGISTER MAP
  reg_info_t map[$];
  reg_info_t map_clear[$];

  function automatic void add(ref reg_info_t list[$], input logic [15:0] addr,
                              input access_e access, input logic [31:0] reset,
                              input logic [31:0] mask, input string name);
    reg_info_t r;
    r.addr   = addr;
    r.access = access;
    r.reset  = reset;
    r.mask   = mask;
    r.name   = name;
    list.push_back(r);
  endfunction

  function automatic void build_map(ref reg_info_t list[$], input bit encrypted);
    add(list, 16'h0000, ACC_RO, 32'h4246_4801, '0, "ID");
    add(list, 16'h000C, ACC_RO, 0, '0, "IRQ_STATUS");
    add(list, 16'h0010, ACC_RW, 0, 32'h3, "IRQ_ENABLE");
    add(list, 16'h0014, ACC_RW, 0, 32'hFFFF_FFFF, "CHAN_ENABLE");
    add(list, 16'h0018, ACC_CMD, 0, '0, "CHAN_FLUSH");
    add(list, 16'h001C, ACC_W1C, 0, '0, "LOST_STATUS");
    add(list, 16'h0020, ACC_W1C, 0, '0, "STALE_A");
    add(list, 16'h0024, ACC_W1C, 0, '0, "STALE_B");
    add(list, 16'h0040, ACC_RW, 4096, 32'hFFFF, "WINDOW");
    add(list, 16'h0044, ACC_RW, 4096, 32'hFFFF, "STALE_DIST");
    add(list, 16'h0048, ACC_RW, 1000, 32'hFFFF_FFFF, "PEER_WAIT");
    add(list, 16'h004C, ACC_RW, 4000, 32'hFFFF_FFFF, "RETRY_INTERVAL");
    add(list, 16'h0050, ACC_RW, 3, 32'hF, "RETRY_LIMIT");
    add(list, 16'h0054, ACC_RW, 100, 32'hFFFF_FFFF, "REQ_PACING");
    add(list, 16'h0058, ACC_RW, 20000, 32'hFFFF_FFFF, "REPLY_TIMEOUT");
    add(list, 16'h005C, ACC_RW, 1000000, 32'hFFFF_FFFF, "STALE_TIMEOUT");
    add(list, 16'h0060, ACC_RW, 100000, 32'hFFFF_FFFF, "GRACE");
    add(list, 16'h0064, ACC_RW, 1000, 32'hFFFF_FFFF, "HOLDOFF");
    add(list, 16'h0068, ACC_RW, 64, 32'hFFF, "LOW_WATER");
    add(list, 16'h0080, ACC_RW, 0, 32'hFFFF, "LOCAL_MAC_HI");
    add(list, 16'h0084, ACC_RW, 0, 32'hFFFF_FFFF, "LOCAL_MAC_LO");
    add(list, 16'h0088, ACC_RW, 0, 32'hFFFF_FFFF, "LOCAL_IP");
    add(list, 16'h008C, ACC_RW, 0, 32'hFFFF, "LOCAL_PORT");
    add(list, 16'h0090, ACC_RW, 0, 32'hFFFF, "SERVER_MAC_HI");
    add(list, 16'h0094, ACC_RW, 0, 32'hFFFF_FFFF, "SERVER_MAC_LO");
    add(list, 16'h0098, ACC_RW, 0, 32'hFFFF_FFFF, "SERVER_IP");
    add(list, 16'h009C, ACC_RW, 0, 32'hFFFF, "SERVER_PORT");
    add(list, 16'h00A0, ACC_RW, 0, 32'h1_FFFF, "REQ_VLAN");
    if (encrypted) begin
      for (int k = 0; k < 8; k++) add(list, 16'(16'h0100 + 4 * k), ACC_WO, 0, '0, "KEY_WORD");
      add(list, 16'h0120, ACC_WO, 0, '0, "KEY_SALT");
      add(list, 16'h0124, ACC_RW, 0, 32'h01FF_011F, "KEY_CTRL");
      add(list, 16'h0128, ACC_CMD, 0, '0, "KEY_CMD");
      add(list, 16'h012C, ACC_RO, 0, '0, "KEY_STATUS");
      for (int c = 0; c < Channels; c++)
      add(list, 16'(16'h0140 + 4 * c), ACC_RO, 0, '0, "KEY_SLOT");
      for (int c = 0; c < Channels; c++)
      add(list, 16'(16'h0600 + 4 * c), ACC_RO, 0, '0, "KEY_GRACE");
    end
    for (int e = 0; e < FlowEntries; e++) begin
      add(list, 16'(16'h0200 + 16 * e), ACC_RW, 0, 32'hFFFF_FFFF, "FLOW_GROUP");
      add(list, 16'(16'h0204 + 16 * e), ACC_RW, 0, 32'hFFFF, "FLOW_PORT");
      add(list, 16'(16'h0208 + 16 * e), ACC_RW, 0, 32'h8000_001F, "FLOW_CHAN");
    end
    for (int l = 0; l < Lines; l++) begin
      for (int k = 0; k < LineErrors; k++) begin
        add(list, 16'(16'h0800 + 16'h80 * l + 4 * k), ACC_COUNT, 0, '0, "LINE_ERR");
      end
    end
    for (int k = 0; k < GlobCounters; k++) begin
      add(list, 16'(16'h0A00 + 8 * k), ACC_COUNT, 0, '0, "GLOBAL_LO");
      add(list, 16'(16'h0A04 + 8 * k), ACC_COUNT, 0, '0, "GLOBAL_HI");
    end
    for (int c = 0; c < Channels; c++) begin
      for (int k = 0; k < ChanCounters; k++) begin
        add(list, 16'(16'h1000 + 16'h80 * c + 8 * k), ACC_COUNT, 0, '0, "CHAN_LO");
        add(list, 16'(16'h1004 + 16'h80 * c + 8 * k), ACC_COUNT, 0, '0, "CHAN_HI");
      end
    end
  endfunction

  function automatic bit mapped(ref reg_info_t list[$], input logic [15:0] addr);
    foreach (list[i]) if (list[i].addr == addr) return 1'b1;
    return 1'b0;
  endfunction

  // BUS TASKS
  // Every task starts and ends a little after a rising edge.
  task automatic step(input int cycles);
    repeat (cycles) @(posedge clk);
    #0.2;
  endtask

  task automatic write_addr(input logic [15:0] addr);
    awaddr  = addr;
    awvalid = 1'b1;
    forever begin
      @(posedge clk);
      if (awready) break;
    end
    #0.2;
    awvalid = 1'b0;
    awaddr  = 16'hxxxx;
  endtask

  task automatic write_data(input logic [31:0] data, input logic [3:0] strobe);
    wdata  = data;
    wstrb  = strobe;
    wvalid = 1'b1;
    forever begin
      @(posedge clk);
      if (wready) break;
    end
    #0.2;
    wvalid = 1'b0;
    wdata  = 32'hxxxx_xxxx;
  endtask

  task automatic write_resp(output logic [1:0] resp);
    if ($urandom_range(2) == 0) step($urandom_range(4, 1));
    bready = 1'b1;
    forever begin
      @(posedge clk);
      if (bvalid) break;
    end
    resp = bresp;
    #0.2;
    bready = 1'b0;
  endtask

  // order 0 sends AW and W together, 1 AW first, 2 W first
  task automatic axi_write(input logic [15:0] addr, input logic [31:0] data,
                           input logic [3:0] strobe, input int order, output logic [1:0] resp);
    int lag = $urandom_range(3, 1);
    fork
      begin
        if (order == 2) step(lag);
        write_addr(addr);
      end
      begin
        if (order == 1) step(lag);
        write_data(data, strobe);
      end
    join
    write_resp(resp);
  endtask

  task automatic axi_read(input logic [15:0] addr, output logic [31:0] data,
                          output logic [1:0] resp);
    araddr  = addr;
    arvalid = 1'b1;
    forever begin
      @(posedge clk);
      if (arready) break;
    end
    #0.2;
    arvalid = 1'b0;
    araddr  = 16'hxxxx;
    if ($urandom_range(2) == 0) step($urandom_range(4, 1));
    rready = 1'b1;
    forever begin
      @(posedge clk);
      if (rvalid) break;
    end
    data = rdata;
    resp = rresp;
    #0.2;
    rready = 1'b0;
  endtask

  task automatic write_ok(input logic [15:0] addr, input logic [31:0] data);
    logic [1:0] resp;
    axi_write(addr, data, 4'hF, $urandom_range(2), resp);
    if (resp != 2'b00) fail($sformatf("write %h answered %0d", addr, resp));
  endtask

  task automatic expect_read(input logic [15:0] addr, input logic [31:0] value,
                             input logic [1:0] resp_expected, input string what);
    logic [31:0] data;
    logic [ 1:0] resp;
    axi_read(addr, data, resp);
    if (resp !== resp_expected || data !== value) begin
      fail($sformatf(
           "%s: read %h gave %h resp %0d, expected %h resp %0d",
           what,
           addr,
           data,
           resp,
           value,
           resp_expected
           ));
    end
  endtask

  // KEY STORE MODEL
  int       key_busy_left = 0;
  int       key_cmds_seen = 0;
  key_cmd_t key_cmd_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      key_busy_left = 0;
    end else begin
      if (key_cmd_valid_c) fail("key command from the clear build");
      if (key_busy_left > 0) begin
        key_busy_left--;
        if (key_busy_left == 0) begin
          key_slots[key_cmd_last.channel][key_cmd_last.slot].valid <= 1'b1;
          key_slots[key_cmd_last.channel][key_cmd_last.slot].epoch <= key_cmd_last.epoch;
        end
      end
      if (key_cmd_valid_e) begin
        key_cmds_seen++;
        key_cmd_last = key_cmd_e;
        if (key_cmd_e.cmd == KEY_CMD_COMMIT) begin
          if (key_busy_left != 0) fail("commit sent while the loader is busy");
          key_busy_left = KeyBusyCycles;
        end else if (key_cmd_e.cmd == KEY_CMD_RETIRE) begin
          key_slots[key_cmd_e.channel][key_cmd_e.slot].valid <= 1'b0;
        end else begin
          fail("key command without a command");
        end
      end
      key_status.busy <= (key_busy_left != 0);
    end
  end

  // FLUSH MONITOR
  int flush_seen[$];

  always @(posedge clk) begin
    if (rst_n && flush_ready) begin
      if (flush_valid_e) flush_seen.push_back(int'(flush_channel_e));
      if (flush_valid_c) flush_seen.push_back(100 + int'(flush_channel_c));
    end
  end

  // COUNTER MODELS
  longint chan_model           [    Channels] [ChanCounters];
  longint line_model           [       Lines] [  LineErrors];
  longint glob_model           [GlobCounters];
  bit     traffic_on = 1'b0;
  bit     focus_only = 1'b0;
  bit     manual_events = 1'b0;

  // NOT_REPLY exists on line R alone
  function automatic bit counts_on(input line_e line, input int k);
    return (k != LERR_NOT_REPLY) || (line == LINE_R);
  endfunction

  function automatic void clear_models();
    foreach (chan_model[c, k]) chan_model[c][k] = 0;
    foreach (line_model[l, k]) line_model[l][k] = 0;
    foreach (glob_model[k]) glob_model[k] = 0;
  endfunction

  // Events are drawn after each rising edge and counted in the model at the
  // edge that presents them.
  always @(posedge clk) begin
    if (rst_n) begin
      if (chan_cnt_valid) begin
        for (int k = 0; k < ChanCounters; k++) begin
          if (chan_cnt.inc[k]) chan_model[chan_cnt.channel][k]++;
        end
      end
      for (int p = 0; p < LerrPorts; p++) begin
        if (lerr_valid[p]) begin
          for (int k = 0; k < LineErrors; k++) begin
            if (lerr[p].inc[k] && counts_on(lerr[p].line, k)) line_model[lerr[p].line][k]++;
          end
        end
      end
      for (int k = 0; k < GlobCounters; k++) glob_model[k] += glob_retx[k] + glob_core[k];
    end
    #0.1;
    if (traffic_on && focus_only) begin
      chan_cnt_valid = 1'b1;
      chan_cnt.channel = ChanW'(FocusChannel);
      chan_cnt.inc = ChanCounters'(1) << FocusCounter;
      lerr_valid = '0;
      glob_retx = '0;
      glob_core = '0;
    end else if (traffic_on) begin
      chan_cnt_valid = ($urandom_range(4) != 0);
      if ($urandom_range(1) == 0) chan_cnt.channel = ChanW'($urandom_range(Channels - 1));
      chan_cnt.inc = ChanCounters'($urandom);
      for (int p = 0; p < LerrPorts; p++) begin
        lerr_valid[p] = ($urandom_range(1) == 0);
        lerr[p].line  = line_e'($urandom_range(Lines - 1));
        lerr[p].inc   = LineErrors'($urandom);
      end
      glob_retx = GlobCounters'($urandom);
      glob_core = GlobCounters'($urandom);
    end else if (!manual_events) begin
      chan_cnt_valid = 1'b0;
      lerr_valid = '0;
      glob_retx = '0;
      glob_core = '0;
    end
  end

  function automatic logic [15:0] chan_addr(input int c, input int k);
    return 16'(16'h1000 + 16'h80 * c + 8 * k);
  endfunction

  function automatic logic [15:0] glob_addr(input int k);
    return 16'(16'h0A00 + 8 * k);
  endfunction

  function automatic logic [15:0] line_addr(input int l, input int k);
    return 16'(16'h0800 + 16'h80 * l + 4 * k);
  endfunction

  task automatic read_counter48(input logic [15:0] addr, output longint value);
    logic [31:0] low;
    logic [31:0] high;
    logic [ 1:0] resp;
    axi_read(addr, low, resp);
    if (resp != 2'b00) fail($sformatf("counter %h low word answered %0d", addr, resp));
    axi_read(addr + 16'h4, high, resp);
    if (resp != 2'b00) fail($sformatf("counter %h high word answered %0d", addr, resp));
    if (high[31:16] != 0) fail($sformatf("counter %h high word %h past bit 15", addr, high));
    value = {high[15:0], low};
  endtask

  // The tests set a counter near a word boundary, which events alone would take
  // hours to reach. The value is forced over one edge, with no event on that
  // counter, and the flop then holds it.
  logic [ChanCounters-1:0][47:0] preset_row;
  logic [            47:0]       preset_word;

  task automatic preset_chan(input logic [47:0] value);
    preset_row = dut.u_chan_cnt.rows[FocusChannel];
    preset_row[FocusCounter] = value;
    force dut.u_chan_cnt.rows[FocusChannel] = preset_row;
    step(1);
    release dut.u_chan_cnt.rows[FocusChannel];
    chan_model[FocusChannel][FocusCounter] = longint'(value);
  endtask

  task automatic preset_glob(input logic [47:0] value);
    preset_word = value;
    force dut.u_err_cnt.glob_count[FocusGlobal] = preset_word;
    step(1);
    release dut.u_err_cnt.glob_count[FocusGlobal];
    glob_model[FocusGlobal] = longint'(value);
  endtask

  // TESTS
  task automatic test_reset_values(ref reg_info_t list[$], input string build);
    foreach (list[i]) begin
      logic [31:0] value;
      value = (list[i].access inside {ACC_WO, ACC_CMD}) ? 32'h0 : list[i].reset;
      expect_read(list[i].addr, value, 2'b00, {build, " reset ", list[i].name});
    end
  endtask

  task automatic test_unmapped(ref reg_info_t list[$], input string build);
    logic [15:0] holes[$];
    logic [ 1:0] resp;
    holes = '{
        16'h0004,
        16'h0008,
        16'h0028,
        16'h003C,
        16'h006C,
        16'h007C,
        16'h00A4,
        16'h00FC,
        16'h0011,
        16'h0042,
        16'h0130,
        16'h013C,
        16'h01C0,
        16'h01FC,
        16'h020C,
        16'h05FC,
        16'h0600,
        16'h067C,
        16'h0680,
        16'h07FC,
        16'h0838,
        16'h087C,
        16'h0980,
        16'h09FC,
        16'h0A38,
        16'h0A3C,
        16'h0AFC,
        16'h0C00,
        16'h0FFC,
        16'h1048,
        16'h107C,
        16'h1FFC,
        16'h2000,
        16'hFFFC,
        16'h0100,
        16'h0120,
        16'h0124,
        16'h0128,
        16'h012C,
        16'h0140,
        16'h01BC
    };
    foreach (holes[i]) begin
      if (!mapped(list, holes[i])) begin
        expect_read(holes[i], 32'h0, 2'b10, {build, " unmapped read"});
        axi_write(holes[i], $urandom, 4'hF, $urandom_range(2), resp);
        if (resp != 2'b10)
          fail($sformatf("%s unmapped write %h answered %0d", build, holes[i], resp));
      end
    end
  endtask

  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] data,
                                        input logic [3:0] strobe);
    logic [31:0] result;
    for (int b = 0; b < 4; b++) result[8*b+:8] = strobe[b] ? data[8*b+:8] : old[8*b+:8];
    return result;
  endfunction

  logic [31:0] model_reg[logic [15:0]];

  function automatic logic [31:0] reg_value(ref reg_info_t list[$], input logic [15:0] addr);
    if (model_reg.exists(addr)) return model_reg[addr];
    foreach (list[i]) if (list[i].addr == addr) return list[i].reset;
    return 0;
  endfunction

  task automatic test_access(ref reg_info_t list[$], input string build);
    logic [1:0] resp;
    model_reg.delete();
    foreach (list[i]) begin
      logic [31:0] data = $urandom;
      logic [ 3:0] strobe;
      case (list[i].access)
        ACC_RW: begin
          axi_write(list[i].addr, data, 4'hF, $urandom_range(2), resp);
          if (resp != 2'b00) fail($sformatf("%s write %s answered %0d", build, list[i].name, resp));
          model_reg[list[i].addr] = data & list[i].mask;
          strobe = 4'($urandom_range(15));
          data = $urandom;
          axi_write(list[i].addr, data, strobe, $urandom_range(2), resp);
          model_reg[list[i].addr] = merge(model_reg[list[i].addr], data, strobe) & list[i].mask;
          expect_read(list[i].addr, model_reg[list[i].addr], 2'b00, {build, " ", list[i].name});
        end
        ACC_RO, ACC_COUNT: begin
          if (list[i].access == ACC_RO || $urandom_range(15) == 0) begin
            axi_write(list[i].addr, data, 4'hF, $urandom_range(2), resp);
            if (resp != 2'b10)
              fail($sformatf("%s write to read-only %s answered %0d", build, list[i].name, resp));
            if (list[i].access == ACC_RO) begin
              expect_read(list[i].addr, list[i].reset, 2'b00, {build, " read-only ", list[i].name});
            end
          end
        end
        ACC_WO: begin
          axi_write(list[i].addr, data, 4'hF, $urandom_range(2), resp);
          if (resp != 2'b00) fail($sformatf("%s write %s answered %0d", build, list[i].name, resp));
          expect_read(list[i].addr, 32'h0, 2'b00, {build, " write-only ", list[i].name});
        end
        default: ;
      endcase
    end
  endtask

  task automatic check_outputs(ref reg_info_t list[$], input bfh_regs_t regs,
                               input flow_entry_t [FlowEntries-1:0] flow, input string build);
    logic [31:0] vlan;
    vlan = reg_value(list, 16'h00A0);
    if (regs.chan_enable != reg_value(list, 16'h0014)) fail({build, " chan_enable output"});
    if (regs.window != 16'(reg_value(list, 16'h0040))) fail({build, " window output"});
    if (regs.stale_dist != 16'(reg_value(list, 16'h0044))) fail({build, " stale_dist output"});
    if (regs.peer_wait != reg_value(list, 16'h0048)) fail({build, " peer_wait output"});
    if (regs.retry_interval != reg_value(list, 16'h004C)) fail({build, " retry_interval output"});
    if (regs.retry_limit != 4'(reg_value(list, 16'h0050))) fail({build, " retry_limit output"});
    if (regs.req_pacing != reg_value(list, 16'h0054)) fail({build, " req_pacing output"});
    if (regs.reply_timeout != reg_value(list, 16'h0058)) fail({build, " reply_timeout output"});
    if (regs.stale_timeout != reg_value(list, 16'h005C)) fail({build, " stale_timeout output"});
    if (regs.grace != reg_value(list, 16'h0060)) fail({build, " grace output"});
    if (regs.holdoff != reg_value(list, 16'h0064)) fail({build, " holdoff output"});
    if (regs.low_water != CellCntW'(reg_value(list, 16'h0068))) fail({build, " low_water output"});
    if (regs.local_ep.mac != {16'(reg_value(list, 16'h0080)), reg_value(list, 16'h0084)}) begin
      fail({build, " local mac output"});
    end
    if (regs.local_ep.ip != reg_value(list, 16'h0088)) fail({build, " local ip output"});
    if (regs.local_ep.port != 16'(reg_value(list, 16'h008C))) fail({build, " local port output"});
    if (regs.server_ep.mac != {16'(reg_value(list, 16'h0090)), reg_value(list, 16'h0094)}) begin
      fail({build, " server mac output"});
    end
    if (regs.server_ep.ip != reg_value(list, 16'h0098)) fail({build, " server ip output"});
    if (regs.server_ep.port != 16'(reg_value(list, 16'h009C))) fail({build, " server port output"});
    if (regs.server_ep.vlan_en != vlan[16] || regs.server_ep.vlan_tci != vlan[15:0]) begin
      fail({build, " vlan output"});
    end
    for (int e = 0; e < FlowEntries; e++) begin
      logic [31:0] chan_word;
      chan_word = reg_value(list, 16'(16'h0208 + 16 * e));
      if (flow[e].group != reg_value(
              list, 16'(16'h0200 + 16 * e)
          ) || flow[e].port != 16'(reg_value(
              list, 16'(16'h0204 + 16 * e)
          )) || flow[e].channel != chan_word[ChanW-1:0] || flow[e].valid != chan_word[31]) begin
        fail($sformatf("%s flow entry %0d output", build, e));
      end
    end
  endtask

  // Line R's NOT_REPLY read back on both builds, the same events on lines A
  // and B counted nowhere, then every line counter cleared by a reset. The
  // encrypted build starts from the count of the random traffic and the
  // clear build from zero.
  task automatic test_line_reset();
    longint posted[2];
    for (int b = 0; b < 2; b++) begin
      sel_clear = b[0];
      posted[b] = (b == 0) ? line_model[LINE_R][LERR_NOT_REPLY] : 0;
      manual_events = 1'b1;
      for (int n = 0; n < 40; n++) begin
        @(posedge clk);
        #0.2;
        lerr_valid = '0;
        for (int p = 0; p < LerrPorts; p++) begin
          if ($urandom_range(2) != 0) begin
            lerr_valid[p] = 1'b1;
            lerr[p].line = line_e'($urandom_range(Lines - 1));
            lerr[p].inc = LineErrors'(1) << LERR_NOT_REPLY;
            if (lerr[p].line == LINE_R) posted[b]++;
          end
        end
      end
      @(posedge clk);
      #0.2;
      lerr_valid = '0;
      manual_events = 1'b0;
      step(4);
      if (posted[b] == 0) fail("no NOT_REPLY event posted on line R");
      expect_read(line_addr(LINE_R, LERR_NOT_REPLY), 32'(posted[b]), 2'b00,
                  "NOT_REPLY of line R");
      expect_read(line_addr(LINE_A, LERR_NOT_REPLY), 32'h0, 2'b00, "NOT_REPLY of line A");
      expect_read(line_addr(LINE_B, LERR_NOT_REPLY), 32'h0, 2'b00, "NOT_REPLY of line B");
    end
    sel_clear = 1'b0;

    rst_n = 1'b0;
    step(3);
    rst_n = 1'b1;
    step(1);
    clear_models();
    for (int b = 0; b < 2; b++) begin
      sel_clear = b[0];
      for (int l = 0; l < Lines; l++) begin
        for (int k = 0; k < LineErrors; k++) begin
          expect_read(line_addr(l, k), 32'h0, 2'b00, $sformatf("line %0d error %0d after reset", l, k));
        end
      end
    end
    sel_clear = 1'b0;
  endtask

  task automatic test_same_cycle();
    for (int n = 0; n < 12; n++) begin
      logic [15:0] addr;
      logic [31:0] old_value;
      logic [31:0] new_value;
      logic [31:0] data;
      logic [ 1:0] resp;
      logic [ 1:0] read_resp;
      addr = (n % 2 == 0) ? 16'(16'h0200 + 16 * $urandom_range(FlowEntries - 1)) : 16'h0048;
      old_value = reg_value(map, addr);
      new_value = $urandom;
      fork
        axi_write(addr, new_value, 4'hF, 0, resp);
        axi_read(addr, data, read_resp);
      join
      model_reg[addr] = new_value;
      if (data !== old_value) begin
        fail($sformatf("read with a write to %h gave %h, expected the old %h", addr, data, old_value
             ));
      end
      expect_read(addr, new_value, 2'b00, "read after the same-cycle write");
    end
  endtask

  task automatic test_counters();
    bit     carry_seen[2];
    longint value;
    longint low_bound;
    longint high_bound;
    logic [31:0] word;
    logic [1:0] resp;

    // random traffic with reads in flight
    traffic_on = 1'b1;
    for (int n = 0; n < TrafficCycles / 20; n++) begin
      int c = $urandom_range(Channels - 1);
      int k = $urandom_range(ChanCounters - 1);
      low_bound = chan_model[c][k];
      read_counter48(chan_addr(c, k), value);
      high_bound = chan_model[c][k];
      if (value < low_bound - 4 || value > high_bound) begin
        fail($sformatf(
             "channel %0d counter %0d read %0d outside %0d..%0d", c, k, value, low_bound, high_bound
             ));
      end
    end
    traffic_on = 1'b0;
    step(6);

    // every counter after the traffic
    for (int c = 0; c < Channels; c++) begin
      for (int k = 0; k < ChanCounters; k++) begin
        read_counter48(chan_addr(c, k), value);
        if (value != chan_model[c][k]) begin
          fail($sformatf(
               "channel %0d counter %0d is %0d, expected %0d", c, k, value, chan_model[c][k]));
        end
      end
    end
    for (int l = 0; l < Lines; l++) begin
      for (int k = 0; k < LineErrors; k++) begin
        expect_read(line_addr(l, k), 32'(line_model[l][k]), 2'b00, $sformatf(
                    "line %0d error %0d", l, k));
      end
    end
    for (int k = 0; k < GlobCounters; k++) begin
      read_counter48(glob_addr(k), value);
      if (value != glob_model[k]) begin
        fail($sformatf("global counter %0d is %0d, expected %0d", k, value, glob_model[k]));
      end
    end

    // the high word stays latched while the counter crosses a word boundary
    preset_chan(48'h0000_FFFF_FFFD);
    expect_read(chan_addr(FocusChannel, FocusCounter), 32'hFFFF_FFFD, 2'b00, "latch low");
    focus_only = 1'b1;
    traffic_on = 1'b1;
    step(5);
    traffic_on = 1'b0;
    focus_only = 1'b0;
    step(4);
    expect_read(chan_addr(FocusChannel, FocusCounter) + 16'h4, 32'h0, 2'b00, "latched high");
    read_counter48(chan_addr(FocusChannel, FocusCounter), value);
    if (value != chan_model[FocusChannel][FocusCounter] || value < 64'h1_0000_0000) begin
      fail($sformatf("counter after the crossing is %h", value));
    end

    preset_glob(48'h0001_FFFF_FFFE);
    expect_read(glob_addr(FocusGlobal), 32'hFFFF_FFFE, 2'b00, "global latch low");
    manual_events = 1'b1;
    glob_retx = 7'(1 << FocusGlobal);
    glob_core = 7'(1 << FocusGlobal);
    step(2);
    glob_retx = '0;
    glob_core = '0;
    manual_events = 1'b0;
    step(4);
    expect_read(glob_addr(FocusGlobal) + 16'h4, 32'h1, 2'b00, "global latched high");
    read_counter48(glob_addr(FocusGlobal), value);
    if (value != glob_model[FocusGlobal] || value < 64'h2_0000_0000) begin
      fail($sformatf("global counter after the crossing is %h", value));
    end

    // one event every cycle on one counter while it is read across a word boundary
    preset_chan(48'h0001_FFFF_FF90);
    focus_only = 1'b1;
    traffic_on = 1'b1;
    for (int n = 0; n < 40; n++) begin
      low_bound = chan_model[FocusChannel][FocusCounter];
      read_counter48(chan_addr(FocusChannel, FocusCounter), value);
      high_bound = chan_model[FocusChannel][FocusCounter];
      if (value < low_bound - 4 || value > high_bound) begin
        fail($sformatf(
             "counter read %h while incrementing, outside %h..%h", value, low_bound, high_bound));
      end
    end
    traffic_on = 1'b0;
    focus_only = 1'b0;
    step(6);
    read_counter48(chan_addr(FocusChannel, FocusCounter), value);
    if (value != chan_model[FocusChannel][FocusCounter]) begin
      fail($sformatf(
           "counter after the stream is %h, expected %h",
           value,
           chan_model[FocusChannel][FocusCounter]
           ));
    end
    if (value < 64'h2_0000_0000) fail("stream did not cross the word boundary");

    // one increment swept across the low-word read at a carry into the high word
    for (int delay = 0; delay < 12; delay++) begin
      logic [31:0] low;
      logic [31:0] high;
      preset_chan(48'h0000_FFFF_FFFF);
      manual_events = 1'b1;
      fork
        begin
          step(4);
          axi_read(chan_addr(FocusChannel, FocusCounter), low, resp);
          axi_read(chan_addr(FocusChannel, FocusCounter) + 16'h4, high, resp);
        end
        begin
          step(delay);
          chan_cnt_valid = 1'b1;
          chan_cnt.channel = ChanW'(FocusChannel);
          chan_cnt.inc = ChanCounters'(1) << FocusCounter;
          step(1);
          chan_cnt_valid = 1'b0;
        end
      join
      manual_events = 1'b0;
      step(4);
      if (!((low == 32'hFFFF_FFFF && high == 32'h0) || (low == 32'h0 && high == 32'h1))) begin
        fail($sformatf("read across the carry with the event at %0d gave %h %h", delay, high, low));
      end
      carry_seen[low == 32'h0] = 1'b1;
      if (chan_model[FocusChannel][FocusCounter] != 64'h1_0000_0000) begin
        fail("carry sweep counted its event wrongly");
      end
    end
    if (!carry_seen[0] || !carry_seen[1]) fail("carry sweep did not read both before and after");

    // a high-word read that does not follow a low-word read gives the current bits
    step(4);
    preset_chan(48'h0003_0000_0010);
    expect_read(chan_addr(FocusChannel, FocusCounter), 32'h10, 2'b00, "low before the change");
    expect_read(chan_addr(FocusChannel, FocusCounter) + 16'h4, 32'h3, 2'b00, "latched high");
    preset_chan(48'h0005_0000_0010);
    expect_read(chan_addr(FocusChannel, FocusCounter) + 16'h4, 32'h5, 2'b00,
                "second high read without a low read");
    preset_chan(48'h0007_0000_0010);
    expect_read(chan_addr(FocusChannel, FocusCounter) + 16'h4, 32'h7, 2'b00,
                "high read of a counter changed since");

    // counters are read-only
    axi_write(glob_addr(0), 32'h1234, 4'hF, 0, resp);
    if (resp != 2'b10) fail("write to a global counter accepted");
    axi_read(glob_addr(0), word, resp);
    if (word != 32'(glob_model[0])) fail("write to a global counter changed it");
  endtask

  task automatic pulse_lost(input int channel);
    gap_lost_valid   = 1'b1;
    gap_lost_channel = ChanW'(channel);
    step(1);
    gap_lost_valid = 1'b0;
  endtask

  task automatic pulse_stale(input line_e line, input int channel);
    stale_set_valid = 1'b1;
    stale_set_line = line;
    stale_set_channel = ChanW'(channel);
    step(1);
    stale_set_valid = 1'b0;
  endtask

  task automatic check_irq(input logic expected, input string what);
    if (irq_e !== expected) fail($sformatf("irq_o %b, expected %b: %s", irq_e, expected, what));
  endtask

  task automatic test_status();
    logic [1:0] resp;
    write_ok(16'h0010, 32'h0);
    pulse_lost(3);
    pulse_lost(17);
    pulse_stale(LINE_A, 5);
    pulse_stale(LINE_B, 9);
    pulse_stale(LINE_R, 11);
    expect_read(16'h001C, 32'h0002_0008, 2'b00, "LOST_STATUS");
    expect_read(16'h0020, 32'h0000_0020, 2'b00, "STALE_A");
    expect_read(16'h0024, 32'h0000_0200, 2'b00, "STALE_B");
    expect_read(16'h000C, 32'h3, 2'b00, "IRQ_STATUS");
    check_irq(1'b0, "nothing enabled");
    write_ok(16'h0010, 32'h1);
    check_irq(1'b1, "gap lost enabled");
    write_ok(16'h0010, 32'h2);
    check_irq(1'b1, "line stale enabled");
    write_ok(16'h0020, 32'hFFFF_FFFF);
    check_irq(1'b1, "stale B still set");
    write_ok(16'h0024, 32'h0000_0200);
    expect_read(16'h000C, 32'h1, 2'b00, "IRQ_STATUS after the stale clears");
    check_irq(1'b0, "stale bits clear");

    // the strobe limits the clear to its bytes
    axi_write(16'h001C, 32'hFFFF_FFFF, 4'b0001, 0, resp);
    expect_read(16'h001C, 32'h0002_0000, 2'b00, "LOST_STATUS after a byte clear");
    write_ok(16'h0010, 32'h1);
    check_irq(1'b1, "lost bit 17 remains");

    // an event at or after the write's effect survives the clear
    for (int offset = 0; offset < 5; offset++) begin
      longint pulse_cycle;
      longint response_cycle;
      pulse_lost(21);
      pulse_cycle = offset + 1;
      fork
        axi_write(16'h001C, 32'h0020_0000, 4'hF, 0, resp);
        begin
          step(offset);
          pulse_lost(21);
        end
        begin
          int cycles = 0;
          forever begin
            @(posedge clk);
            cycles++;
            if (bvalid) begin
              response_cycle = cycles;
              break;
            end
          end
          #0.2;
        end
      join
      if (pulse_cycle >= response_cycle) begin
        expect_read(16'h001C, 32'h0022_0000, 2'b00, $sformatf("event at offset %0d", offset));
      end else if (pulse_cycle == response_cycle - 1) begin
        expect_read(16'h001C, 32'h0022_0000, 2'b00, $sformatf(
                    "event in the clear's cycle, offset %0d", offset));
      end else begin
        expect_read(16'h001C, 32'h0002_0000, 2'b00, $sformatf(
                    "event before the clear, offset %0d", offset));
      end
      write_ok(16'h001C, 32'h0020_0000);
    end
    write_ok(16'h001C, 32'hFFFF_FFFF);
    check_irq(1'b0, "all lost bits clear");
    write_ok(16'h0010, 32'h0);
  endtask

  task automatic test_keys();
    logic [ 31:0] words      [8];
    logic [ 31:0] salt;
    logic [255:0] key;
    logic [  1:0] resp;
    int           sent_count;

    for (int k = 0; k < 8; k++) begin
      words[k] = $urandom;
      write_ok(16'(16'h0100 + 4 * k), words[k]);
      key[255-32*k-:32] = words[k];
    end
    salt = $urandom;
    write_ok(16'h0120, salt);
    write_ok(16'h0124, 32'h015A_0106);  // channel 6, slot 1, epoch 0x5A, AES-256

    // accepted commit
    sent_count = key_cmds_seen;
    axi_write(16'h0128, 32'h1, 4'hF, 0, resp);
    if (resp != 2'b00) fail("commit into a free slot refused");
    step(2);
    if (key_cmds_seen != sent_count + 1) fail("commit not sent");
    if (key_cmd_last.cmd != KEY_CMD_COMMIT || key_cmd_last.channel != 6 || key_cmd_last.slot != 1 ||
        key_cmd_last.epoch != 8'h5A || !key_cmd_last.aes256 || key_cmd_last.key != key ||
        key_cmd_last.salt != salt) begin
      fail("commit fields differ from the staged registers");
    end
    expect_read(16'h012C, 32'h1, 2'b00, "KEY_STATUS busy");

    // refused while busy
    write_ok(16'h0124, 32'h0005_0007);
    sent_count = key_cmds_seen;
    axi_write(16'h0128, 32'h1, 4'hF, 1, resp);
    if (resp != 2'b10) fail("commit while busy accepted");
    expect_read(16'h012C, 32'h3, 2'b00, "KEY_STATUS busy and refused");
    step(KeyBusyCycles + 4);
    if (key_cmds_seen != sent_count) fail("refused commit was sent");
    expect_read(16'h012C, 32'h2, 2'b00, "KEY_STATUS refused");
    expect_read(16'h0140 + 16'(4 * 6), 32'h5A01_0000, 2'b00, "KEY_SLOT6 after the load");

    // refused into a valid slot, retire, bad codes
    write_ok(16'h0124, 32'h0000_0106);
    axi_write(16'h0128, 32'h1, 4'hF, 2, resp);
    if (resp != 2'b10) fail("commit into a valid slot accepted");
    axi_write(16'h0128, 32'h3, 4'hF, 0, resp);
    if (resp != 2'b10) fail("command 3 accepted");
    axi_write(16'h0128, 32'h0, 4'hF, 0, resp);
    if (resp != 2'b10) fail("command 0 accepted");
    axi_write(16'h0128, 32'h1, 4'h0, 0, resp);
    if (resp != 2'b00) fail("empty strobe on KEY_CMD answered an error");
    if (key_cmds_seen != sent_count) fail("refused command was sent");
    axi_write(16'h0128, 32'h2, 4'hF, 0, resp);
    if (resp != 2'b00) fail("retire refused");
    step(2);
    if (key_cmds_seen != sent_count + 1 || key_cmd_last.cmd != KEY_CMD_RETIRE ||
        key_cmd_last.channel != 6 || key_cmd_last.slot != 1) begin
      fail("retire not sent as written");
    end
    expect_read(16'h012C, 32'h0, 2'b00, "KEY_STATUS after the retire");
    expect_read(16'h0140 + 16'(4 * 6), 32'h5A00_0000, 2'b00, "KEY_SLOT6 after the retire");
    axi_write(16'h0128, 32'h1, 4'hF, 0, resp);
    if (resp != 2'b00) fail("commit after the retire refused");
    step(KeyBusyCycles + 4);
    expect_read(16'h0140 + 16'(4 * 6), 32'h0001_0000, 2'b00, "KEY_SLOT6 after the reload");
  endtask

  // Grace bits and expiries from the key store, read back per channel
  task automatic test_grace_status();
    key_slot_t   [Channels-1:0][1:0] saved;
    logic        [31:0]              word;
    logic        [ 1:0]              resp;
    saved = key_slots;
    for (int round = 0; round < 3; round++) begin
      for (int c = 0; c < Channels; c++) begin
        for (int s = 0; s < 2; s++) begin
          key_slots[c][s].valid = $urandom_range(1);
          key_slots[c][s].epoch = 8'($urandom);
          key_slots[c][s].grace = 1'b0;
        end
        // only the older slot of a channel is ever in grace
        if ($urandom_range(2) != 0) begin
          key_slots[c][$urandom_range(1)].grace = 1'b1;
          key_expiry[c] = (round == 0) ? 32'hFFFF_FFFF : $urandom;
        end else begin
          key_expiry[c] = '0;
        end
      end
      for (int c = 0; c < Channels; c++) begin
        word = '0;
        word[0] = key_slots[c][0].valid;
        word[1] = key_slots[c][0].grace;
        word[15:8] = key_slots[c][0].epoch;
        word[16] = key_slots[c][1].valid;
        word[17] = key_slots[c][1].grace;
        word[31:24] = key_slots[c][1].epoch;
        expect_read(16'(16'h0140 + 4 * c), word, 2'b00, $sformatf("KEY_SLOT%0d with grace", c));
        expect_read(16'(16'h0600 + 4 * c), key_expiry[c], 2'b00, $sformatf("KEY_GRACE%0d", c));
      end
    end
    axi_write(16'h0604, 32'h1, 4'hF, 0, resp);
    if (resp != 2'b10) fail("write to KEY_GRACE1 accepted");
    key_slots = saved;
    key_expiry = '0;
  endtask

  task automatic test_flush(input bit clear_build);
    logic [1:0] resp;
    int         base = clear_build ? 100 : 0;
    flush_seen.delete();
    flush_ready = 1'b0;
    write_ok(16'h0018, 32'h13);
    step(8);
    if ((clear_build ? flush_valid_c : flush_valid_e) !== 1'b1) fail("flush not offered");
    fork
      write_ok(16'h0018, 32'h05);
      begin
        step(10);
        if (bvalid) fail("second flush answered sent_count the first was taken");
        flush_ready = 1'b1;
        step(1);
        flush_ready = 1'b0;
        step(6);
        flush_ready = 1'b1;
      end
    join
    step(4);
    flush_ready = 1'b0;
    if (flush_seen.size() != 2 || flush_seen[0] != base + 'h13 || flush_seen[1] != base + 5) begin
      fail($sformatf("flushes taken %p", flush_seen));
    end
    axi_write(16'h0018, 32'h7, 4'b0010, 0, resp);
    step(4);
    if (flush_valid_e || flush_valid_c) fail("flush without its byte strobe");
  endtask

  // MAIN
  initial begin
    logic [31:0] data;
    logic [ 1:0] resp;
    int          edges;

    build_map(map, 1'b1);
    build_map(map_clear, 1'b0);
    clear_models();
    awvalid = 1'b0;
    wvalid = 1'b0;
    bready = 1'b0;
    arvalid = 1'b0;
    rready = 1'b0;
    awaddr = '0;
    wdata = '0;
    wstrb = '0;
    araddr = '0;
    flush_ready = 1'b0;
    key_status = '0;
    key_slots = '0;
    key_expiry = '0;
    chan_cnt_valid = 1'b0;
    chan_cnt = '0;
    lerr_valid = '0;
    lerr = '0;
    glob_retx = '0;
    glob_core = '0;
    gap_lost_valid = 1'b0;
    gap_lost_channel = '0;
    stale_set_valid = 1'b0;
    stale_set_line = LINE_A;
    stale_set_channel = '0;

    // reset, then a write and a read in the first cycle after it
    #0.1;
    rst_n = 1'b0;
    repeat (4) begin
      @(posedge clk);
      if (awready_e || wready_e || arready_e || awready_c || wready_c || arready_c) begin
        fail("ready during reset");
      end
    end
    #0.2;
    rst_n   = 1'b1;
    awaddr  = 16'h0010;
    awvalid = 1'b1;
    wdata   = 32'h3;
    wstrb   = 4'hF;
    wvalid  = 1'b1;
    araddr  = 16'h0000;
    arvalid = 1'b1;
    @(posedge clk);
    if (!(awready && wready && arready)) fail("transfer not accepted in the first cycle");
    #0.2;
    awvalid = 1'b0;
    wvalid  = 1'b0;
    arvalid = 1'b0;
    write_resp(resp);
    rready = 1'b1;
    forever begin
      @(posedge clk);
      if (rvalid) break;
    end
    if (rdata != 32'h4246_4801) fail("ID after reset");
    #0.2;
    rready = 1'b0;
    expect_read(16'h0010, 32'h3, 2'b00, "IRQ_ENABLE written in the first cycle");
    write_ok(16'h0010, 32'h0);

    // encrypted build
    test_reset_values(map, "enc");
    test_unmapped(map, "enc");
    test_access(map, "enc");
    check_outputs(map, regs_e, flow_e, "enc");
    test_same_cycle();
    test_counters();
    test_status();
    test_keys();
    test_grace_status();
    test_flush(1'b0);

    // clear build
    sel_clear = 1'b1;
    test_reset_values(map_clear, "clear");
    test_unmapped(map_clear, "clear");
    test_flush(1'b1);
    test_access(map_clear, "clear");
    check_outputs(map_clear, regs_c, flow_c, "clear");
    sel_clear = 1'b0;

    test_line_reset();

    if (errors == 0) begin
      $display("PASS tb_csr registers %0d and %0d key commands %0d", map.size(), map_clear.size(),
               key_cmds_seen);
    end else begin
      $error("csr: %0d errors", errors);
    end
    $finish;
  end

endmodule

// Retransmission server model: checks request frames and queues the replies.
module tb_server (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic [63:0]  time_i,
    input  logic         tvalid_i,
    output logic         tready_o,
    input  logic [127:0] tdata_i,
    input  logic [15:0]  tkeep_i,
    input  logic         tlast_i
);
  import tb_top_pkg::*;

  localparam int ServerFull = 0;
  localparam int ServerHalf = 1;
  localparam int ServerSilent = 2;
  localparam int ServerSkipFirst = 3;
  localparam int ServerLate = 4;

  logic [7:0] bytes[$];
  bit keep_ended;
  longint unsigned first_time;
  int ready_pct;
  longint unsigned stall_until;
  int delay;
  int seen[32];
  int frames;
  bit trace;

  // ready_pct and delay are set by the testbench top
  initial begin
    tready_o = 1'b0;
    keep_ended = 0;
    frames = 0;
    stall_until = 0;
    trace = $test$plusargs("trace");
    foreach (seen[c]) seen[c] = 0;
  end

  function automatic longint unsigned field(int offset, int count);
    longint unsigned v = 0;
    for (int i = 0; i < count; i++) v = (v << 8) | bytes[offset+i];
    return v;
  endfunction

  function automatic void expect_field(string name, int offset, int count,
                                       longint unsigned want);
    longint unsigned got = field(offset, count);
    if (got != want) model.error($sformatf("request frame %0d: %s is %0h, expected %0h", frames,
                                           name, got, want));
  endfunction

  // Replies leave in time order, so each is placed by its release time.
  function automatic void queue_reply(tb_frame f);
    int i = mac_queue[LineR].size();
    while (i > 0 && mac_queue[LineR][i-1].not_before > f.not_before) i--;
    mac_queue[LineR].insert(i, f);
  endfunction

  function automatic void send_reply(int ch, longint unsigned seq, int extra, bit late);
    key_t key = make_key(ch, seq);
    tb_frame f;
    if (!replies.exists(key)) return;
    f = replies[key].clone();
    f.line = LineR;
    f.late = late;
    f.not_before = cycle - go_cycle + delay + extra;
    queue_reply(f);
  endfunction

  function automatic void inject(int ch, longint unsigned seq);
    key_t key = make_key(ch, seq);
    tb_frame f;
    if (!replies.exists(key)) begin
      model.error($sformatf("inject: no reply for ch %0d seq %0d", ch, seq));
      return;
    end
    f = replies[key].clone();
    f.line = LineR;
    f.not_before = cycle - go_cycle;
    queue_reply(f);
  endfunction

  function automatic void check_request();
    int v = model.k("req_vlan") >> 16 & 1;
    int o = v ? 4 : 0;
    int ch;
    int count;
    int answer;
    int checksum;
    longint unsigned first;
    longint unsigned server_mac;
    longint unsigned local_mac;
    frames++;
    if (bytes.size() != 58 + o) begin
      model.error($sformatf("request frame %0d: %0d bytes, expected %0d", frames, bytes.size(),
                            58 + o));
      return;
    end
    server_mac = (model.k("server_mac_hi") & 64'hFFFF) << 32 | (model.k("server_mac_lo") & 64'hFFFF_FFFF);
    local_mac = (model.k("local_mac_hi") & 64'hFFFF) << 32 | (model.k("local_mac_lo") & 64'hFFFF_FFFF);
    expect_field("destination MAC", 0, 6, server_mac);
    expect_field("source MAC", 6, 6, local_mac);
    if (v) expect_field("VLAN tag", 12, 4, 64'h8100_0000 | (model.k("req_vlan") & 64'hFFFF));
    expect_field("EtherType", 12 + o, 2, 16'h0800);
    expect_field("IPv4 version and IHL", 14 + o, 1, 8'h45);
    expect_field("TOS", 15 + o, 1, 0);
    expect_field("IPv4 total length", 16 + o, 2, 44);
    expect_field("IPv4 identification", 18 + o, 2, 0);
    expect_field("IPv4 flags", 20 + o, 2, 16'h4000);
    expect_field("TTL", 22 + o, 1, 64);
    expect_field("protocol", 23 + o, 1, 17);
    expect_field("IPv4 source", 26 + o, 4, model.k("local_ip"));
    expect_field("IPv4 destination", 30 + o, 4, model.k("server_ip"));
    checksum = 0;
    for (int i = 0; i < 20; i += 2) checksum += field(14 + o + i, 2);
    while (checksum >> 16) checksum = (checksum & 16'hFFFF) + (checksum >> 16);
    if (checksum != 16'hFFFF) model.error($sformatf("request frame %0d: IPv4 checksum wrong",
                                                    frames));
    expect_field("UDP source port", 34 + o, 2, model.k("local_port"));
    expect_field("UDP destination port", 36 + o, 2, model.k("server_port"));
    expect_field("UDP length", 38 + o, 2, 24);
    expect_field("UDP checksum", 40 + o, 2, 0);
    expect_field("request version", 42 + o, 1, 1);
    expect_field("payload bytes 4 to 7", 46 + o, 4, 0);
    ch = field(43 + o, 1);
    count = field(44 + o, 2);
    first = field(50 + o, 8);
    if (ch >= 32 || count == 0) begin
      model.error($sformatf("request frame %0d: channel %0d count %0d", frames, ch, count));
      return;
    end
    if (trace)
      $display("TRACE %0d request ch %0d first %0d count %0d", first_time, ch, first, count);
    model.on_request(ch, first, count, first_time);

    // SERVER POLICY
    seen[ch]++;
    case (server_mode[ch])
      ServerFull: answer = count;
      ServerHalf: answer = (count + 1) / 2;
      ServerSilent: answer = 0;
      ServerSkipFirst: answer = (seen[ch] > server_param[ch]) ? count : 0;
      ServerLate: answer = count;
      default: answer = count;
    endcase
    for (int i = 0; i < answer; i++)
      send_reply(ch, first + i, server_mode[ch] == ServerLate ? server_param[ch] : 0,
                 server_mode[ch] == ServerLate);
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      bytes.delete();
    end else if (tvalid_i && tready_o) begin
      if (bytes.size() == 0) first_time = time_i;
      if (keep_ended) model.error("request frame: a partial beat before its last beat");
      for (int i = 0; i < 16; i++) begin
        if (tkeep_i[i]) begin
          if (i > 0 && !tkeep_i[i-1]) model.error("request frame: tkeep has holes");
          bytes.push_back(tdata_i[8*i+:8]);
        end
      end
      keep_ended = tkeep_i != 16'hFFFF;
      if (tlast_i) begin
        check_request();
        bytes.delete();
        keep_ended = 0;
      end
    end
    tready_o <= cycle >= stall_until && $urandom_range(99) < ready_pct;
  end

  // Any reply, so the reply port has a frame waiting when a reset ends
  function automatic void inject_any();
    key_t key;
    tb_frame f;
    if (!replies.first(key)) return;
    f = replies[key].clone();
    f.line = LineR;
    f.not_before = 0;
    mac_queue[LineR].push_front(f);
  endfunction

  function automatic bit idle();
    return mac_queue[LineR].size() == 0;
  endfunction

endmodule

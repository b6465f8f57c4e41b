// Request slots and frames against scapy frames, a slot model and a model of the gaps' ranges.
module tb_retx_if;

  import bfh_pkg::*;

  localparam int unsigned Slots = BfhCfgEnc.ReqSlots;
  localparam int unsigned MaxFrame = 64;
  localparam int unsigned Indexes = BfhCfgEnc.GapEntries;
  localparam int unsigned DrainLimit = 20000;
  localparam int unsigned LongTimeout = 1000000;

  typedef struct {
    int          index;
    int          gen;
    int          channel;
    logic [63:0] lo;
    int          count;
    int          length;
    logic [7:0]  frame[MaxFrame];
    logic [63:0] wide_lo;          // range at the deadline, sent in the request
    int          wide_count;
    bit          reused;           // no frame: the index holds a newer gap by then
    bit          split;            // the gap split after the request
    logic [63:0] split_lo;         // its lower part when the frame is built
    int          split_count;
  } vreq_t;

  typedef struct {
    logic [47:0] local_mac;
    logic [47:0] server_mac;
    logic [31:0] local_ip;
    logic [31:0] server_ip;
    int          local_port;
    int          server_port;
    int          vlan;
    int          tci;
  } template_t;

  typedef struct {
    vreq_t  req;
    longint accept_cycle;
    bit     measure;
  } pending_t;

  typedef struct {
    bit          valid;
    int          gen;
    int          channel;
    logic [63:0] lo;
    int          count;
    int          left;
    bit          sent;
  } mslot_t;

  typedef struct {
    bit          open;
    int          gen;
    logic [63:0] lo;
    int          count;
    bit          split;
  } mgap_t;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #1 clk = ~clk;

  longint cycle = 0;
  longint time_now = 0;
  int     time_step = 1;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    time_now <= time_now + time_step;
  end

  // DESIGN UNDER TEST
  bfh_regs_t                       regs;
  logic                            req_valid;
  logic                            req_ready;
  retx_req_t                       req;
  logic                            cancel_valid;
  retx_cancel_t                    cancel;
  logic                            reply_valid;
  reply_seen_t                     reply;
  logic                            tx_tvalid;
  logic                            tx_tready;
  logic         [       BeatW-1:0] tx_tdata;
  logic         [       KeepW-1:0] tx_tkeep;
  logic                            tx_tlast;
  logic         [GlobCounters-1:0] glob;
  logic         [       TimeW-1:0] time_in;
  logic                            range_valid;
  retx_read_t                      range_req;
  retx_range_t                     range_ans;

  assign time_in = TimeW'(time_now);

  bfh_retx_if dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .time_i        (time_in),
      .regs_i        (regs),
      .req_valid_i   (req_valid),
      .req_ready_o   (req_ready),
      .req_i         (req),
      .cancel_valid_i(cancel_valid),
      .cancel_i      (cancel),
      .range_valid_o (range_valid),
      .range_req_o   (range_req),
      .range_i       (range_ans),
      .reply_valid_i (reply_valid),
      .reply_i       (reply),
      .tx_tvalid_o   (tx_tvalid),
      .tx_tready_i   (tx_tready),
      .tx_tdata_o    (tx_tdata),
      .tx_tkeep_o    (tx_tkeep),
      .tx_tlast_o    (tx_tlast),
      .glob_o        (glob)
  );

  // VECTORS
  string     phase_name    [$];
  template_t phase_template[$];
  vreq_t     phase_req     [$] [$];

  task automatic read_vectors(input string path);
    int    fd;
    int    n;
    string kind;
    string text;
    vreq_t r;
    template_t t;
    vreq_t none[$];
    logic [63:0] wide_lo = '0;
    int wide_count = 0;
    logic [63:0] split_lo = '0;
    int split_count = 0;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    forever begin
      n = $fscanf(fd, "%s", kind);
      if (n != 1 || kind == "E") break;
      if (kind == "P") begin
        n = $fscanf(fd, "%s", text);
        phase_name.push_back(text);
        phase_req.push_back(none);
      end else if (kind == "T") begin
        n = $fscanf(
            fd,
            "%h %h %h %h %d %d %d %d",
            t.local_mac,
            t.server_mac,
            t.local_ip,
            t.server_ip,
            t.local_port,
            t.server_port,
            t.vlan,
            t.tci
        );
        if (n != 8) $fatal(1, "bad template line");
        phase_template.push_back(t);
      end else if (kind == "W") begin
        n = $fscanf(fd, "%h %d", wide_lo, wide_count);
        if (n != 2) $fatal(1, "bad range line");
      end else if (kind == "S") begin
        n = $fscanf(fd, "%h %d", split_lo, split_count);
        if (n != 2) $fatal(1, "bad split line");
      end else if (kind == "R") begin
        n = $fscanf(fd, "%d %d %d %h %d %d %s", r.index, r.gen, r.channel, r.lo, r.count, r.length,
                    text);
        if (n != 7 || (r.length != 0 && text.len() != 2 * r.length)) $fatal(1, "bad request line");
        r.wide_lo = (wide_count != 0) ? wide_lo : r.lo;
        r.wide_count = (wide_count != 0) ? wide_count : r.count;
        r.reused = (text == "+");
        r.split = (split_count != 0);
        r.split_lo = split_lo;
        r.split_count = split_count;
        split_count = 0;
        wide_count = 0;
        for (int i = 0; i < MaxFrame; i++) r.frame[i] = 8'h00;
        for (int i = 0; i < r.length; i++) begin
          n = $sscanf(text.substr(2 * i, 2 * i + 1), "%h", r.frame[i]);
        end
        phase_req[phase_req.size()-1].push_back(r);
      end else begin
        $fatal(1, "unknown line kind %s", kind);
      end
    end
    $fclose(fd);
  endtask

  function automatic int phase_of(input string name);
    foreach (phase_name[p]) if (phase_name[p] == name) return p;
    $fatal(1, "no phase %s", name);
    return -1;
  endfunction

  // SLOT MODEL
  mslot_t mslot      [     Indexes];
  mgap_t  mgap       [     Indexes];
  int     misses = 0;
  longint expected   [GlobCounters];
  longint counted    [GlobCounters];
  int     errors = 0;

  // WATCHDOG
  // A fault that stalls a handshake or repeats an error every cycle ends the
  // run here rather than at the wall-clock limit of the mutant runner.
  localparam longint WatchdogCycles = 200_000;
  localparam int unsigned ErrorLimit = 20;

  always @(posedge clk) begin
    if (cycle > WatchdogCycles) begin
      $fatal(1, "retx_if: watchdog, still running after %0d cycles", cycle);
    end
    if (errors >= ErrorLimit) begin
      $fatal(1, "retx_if: stopped after %0d errors", errors);
    end
  end

  function automatic int model_used();
    int used = 0;
    for (int i = 0; i < Indexes; i++) used += mslot[i].valid;
    return used;
  endfunction

  function automatic void model_request(input vreq_t r);
    mslot[r.index].sent = mslot[r.index].valid && mslot[r.index].sent;
    mslot[r.index].valid = 1'b1;
    mslot[r.index].gen = r.gen;
    mslot[r.index].channel = r.channel;
    mslot[r.index].lo = r.wide_lo;
    mslot[r.index].count = r.wide_count;
    mslot[r.index].left = r.wide_count;
    mgap[r.index] = '{open: 1'b1, gen: r.gen, lo: r.wide_lo, count: r.wide_count, split: 1'b0};
  endfunction

  function automatic void model_reply(input int channel, input logic [63:0] seq);
    bit hit = 1'b0;
    for (int i = 0; i < Indexes; i++) begin
      logic [63:0] offset;
      offset = seq - mslot[i].lo;
      if (mslot[i].valid && mslot[i].channel == channel && offset < 64'(mslot[i].count)) begin
        hit = 1'b1;
        mslot[i].left--;
        if (mslot[i].left == 0) mslot[i].valid = 1'b0;
      end
    end
    if (hit) expected[GERR_REPLY_MATCHED]++;
    else expected[GERR_REPLY_UNMATCH]++;
  endfunction

  function automatic void model_free(input int index);
    if (mslot[index].sent && mslot[index].left > 0) expected[GERR_REPLY_PARTIAL]++;
    mslot[index].valid = 1'b0;
  endfunction

  function automatic void model_cancel(input int index, input int gen);
    if (mslot[index].valid && mslot[index].gen == gen) model_free(index);
  endfunction

  // GAP MODEL
  // The range read is answered in the next cycle from the modelled gap, as
  // gap_mgr answers from its entry registers. A miss frees the slot as a
  // cancel does.
  always @(posedge clk) begin
    if (rst_n && range_valid) begin
      automatic int index = int'(range_req.index);
      automatic mgap_t g = mgap[index];
      if (!mslot[index].valid || mslot[index].gen != int'(range_req.gen)) begin
        $error("retx_if: range read for index %0d gen %0d, which holds no request", index,
               range_req.gen);
        errors++;
      end
      range_ans <= '0;
      if (g.open && g.gen == int'(range_req.gen)) begin
        range_ans.hit   <= 1'b1;
        range_ans.lo    <= g.lo;
        range_ans.count <= 16'(g.count);
        range_ans.split <= g.split;
      end else begin
        misses++;
        model_free(index);
      end
    end
  end

  function automatic void model_timeout_all();
    for (int i = 0; i < Indexes; i++) begin
      if (mslot[i].valid && mslot[i].sent) model_free(i);
    end
  endfunction

  // FRAME MONITOR
  // A frame starts in the first cycle its first beat is shown, which is where
  // latency and pacing are taken.
  pending_t       pool                [$];
  logic     [7:0] rx_bytes            [$];
  bit             rx_started = 1'b0;
  longint         rx_start_cycle;
  longint         rx_start_time;
  longint         start_times         [$];
  longint         latency_min = -1;
  longint         latency_max = -1;
  int             latency_count = 0;
  int             frames_seen = 0;
  bit             ready_random = 1'b0;

  task automatic check_frame();
    int found = -1;
    foreach (pool[p]) begin
      if (found < 0 && pool[p].req.length == rx_bytes.size()) begin
        bit same = 1'b1;
        for (int i = 0; i < rx_bytes.size(); i++) begin
          if (rx_bytes[i] !== pool[p].req.frame[i]) same = 1'b0;
        end
        if (same) found = p;
      end
    end
    frames_seen++;
    if (found < 0) begin
      string text = "";
      foreach (rx_bytes[i]) text = {text, $sformatf("%02x", rx_bytes[i])};
      $error("retx_if: frame matches no outstanding request: %s", text);
      errors++;
      return;
    end
    if (pool[found].measure) begin
      longint latency = rx_start_cycle - pool[found].accept_cycle;
      if (latency_count == 0 || latency < latency_min) latency_min = latency;
      if (latency_count == 0 || latency > latency_max) latency_max = latency;
      latency_count++;
    end
    mslot[pool[found].req.index].sent  = 1'b1;
    mslot[pool[found].req.index].lo    = pool[found].req.lo;
    mslot[pool[found].req.index].count = pool[found].req.count;
    mslot[pool[found].req.index].left  = pool[found].req.count;
    expected[GERR_REQ_SENT]++;
    pool.delete(found);
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      for (int k = 0; k < GlobCounters; k++) counted[k] += glob[k];
      if (tx_tvalid && !rx_started) begin
        rx_started = 1'b1;
        rx_start_cycle = cycle;
        rx_start_time = time_now;
        start_times.push_back(time_now);
      end
      if (tx_tvalid && tx_tready) begin
        if (!tx_tlast && tx_tkeep !== '1) begin
          $error("retx_if: partial keep %h before the last beat", tx_tkeep);
          errors++;
        end
        for (int i = 0; i < KeepW; i++) begin
          if (tx_tkeep[i]) rx_bytes.push_back(tx_tdata[8*i+:8]);
          if (i > 0 && tx_tkeep[i] && !tx_tkeep[i-1]) begin
            $error("retx_if: keep %h not contiguous", tx_tkeep);
            errors++;
          end
        end
        if (tx_tlast) begin
          check_frame();
          rx_bytes.delete();
          rx_started = 1'b0;
        end
      end
    end
  end

  always @(negedge clk) begin
    tx_tready <= ready_random ? ($urandom_range(3) != 0) : 1'b1;
  end

  // DRIVERS
  int request_edges;

  // Every driver starts and ends a little after a rising edge.
  task automatic step(input int cycles);
    repeat (cycles) @(posedge clk);
    #0.2;
  endtask

  task automatic set_template(input template_t t);
    regs.local_ep.mac       = t.local_mac;
    regs.local_ep.ip        = t.local_ip;
    regs.local_ep.port      = 16'(t.local_port);
    regs.local_ep.vlan_en   = 1'(t.vlan);
    regs.local_ep.vlan_tci  = 16'(t.tci);
    regs.server_ep.mac      = t.server_mac;
    regs.server_ep.ip       = t.server_ip;
    regs.server_ep.port     = 16'(t.server_port);
    regs.server_ep.vlan_en  = 1'(t.vlan);
    regs.server_ep.vlan_tci = 16'(t.tci);
  endtask

  task automatic send_request(input vreq_t r, input bit measure, output longint accepted);
    if (model_used() == Slots && !mslot[r.index].valid) expected[GERR_SLOTS_FULL]++;
    req_valid = 1'b1;
    req.index = GapIdxW'(r.index);
    req.gen = GenW'(r.gen);
    req.channel = ChanW'(r.channel);
    req.lo = r.wide_lo;
    req.count = 16'(r.wide_count);
    request_edges = 0;
    forever begin
      @(posedge clk);
      request_edges++;
      if (req_ready) break;
    end
    accepted = cycle;
    model_request(r);
    if (r.length != 0) pool.push_back('{req: r, accept_cycle: cycle, measure: measure});
    #0.2;
    req_valid = 1'b0;
    req = '0;
  endtask

  task automatic send_cancel(input int index, input int gen);
    cancel_valid = 1'b1;
    cancel.index = GapIdxW'(index);
    cancel.gen   = GenW'(gen);
    model_cancel(index, gen);
    step(1);
    cancel_valid = 1'b0;
  endtask

  task automatic send_reply(input int channel, input logic [63:0] seq);
    reply_valid = 1'b1;
    reply.channel = ChanW'(channel);
    reply.seq = seq;
    model_reply(channel, seq);
    step(1);
    reply_valid = 1'b0;
  endtask

  task automatic wait_frames();
    int waited = 0;
    while (pool.size() != 0 && waited < DrainLimit) begin
      step(1);
      waited++;
    end
    if (pool.size() != 0) begin
      $error("retx_if: %0d frames never sent", pool.size());
      errors++;
      pool.delete();
    end
  endtask

  task automatic check_counts(input string phase);
    step(4);
    for (int k = 0; k < GlobCounters; k++) begin
      if (counted[k] != expected[k]) begin
        $error("retx_if: phase %s counter %0d is %0d, expected %0d", phase, k, counted[k],
               expected[k]);
        errors++;
      end
    end
  endtask

  task automatic cancel_all();
    for (int i = 0; i < Indexes; i++) begin
      if (mslot[i].valid) send_cancel(i, mslot[i].gen);
    end
    step(4);
  endtask

  task automatic finish_phase(input string phase);
    wait_frames();
    cancel_all();
    check_counts(phase);
  endtask

  // PHASES
  task automatic run_basic();
    int     p = phase_of("basic");
    longint accepted;
    set_template(phase_template[p]);
    regs.req_pacing = 0;
    regs.reply_timeout = LongTimeout;
    for (int i = 0; i < phase_req[p].size(); i++) begin
      vreq_t r = phase_req[p][i];
      ready_random = (i >= phase_req[p].size() / 2);
      send_request(r, 1'b1, accepted);
      wait_frames();
      if (r.count <= 3) begin
        for (int k = 0; k < r.count; k++) send_reply(r.channel, r.lo + 64'(k));
      end else begin
        send_reply(r.channel, r.lo + 64'(r.count - 1));
        send_reply(r.channel, r.lo);
        send_reply(r.channel, r.lo + 64'(r.count));
        send_reply((r.channel + 1) % 32, r.lo);
        send_cancel(r.index, r.gen);
      end
      step(3);
    end
    finish_phase("basic");
  endtask

  task automatic run_burst(input string phase);
    int     p = phase_of(phase);
    longint accepted;
    set_template(phase_template[p]);
    ready_random = 1'b1;
    for (int i = 0; i < phase_req[p].size(); i++) send_request(phase_req[p][i], 1'b0, accepted);
    wait_frames();
    ready_random = 1'b0;
    finish_phase(phase);
  endtask

  task automatic run_pacing();
    int     p = phase_of("pacing");
    int     pacing = 40;
    longint accepted;
    longint gap_min = -1;
    longint gap_max = -1;
    set_template(phase_template[p]);
    regs.req_pacing = DeadlineW'(pacing);
    time_step = 3;
    ready_random = 1'b0;
    start_times.delete();
    for (int i = 0; i < phase_req[p].size(); i++) send_request(phase_req[p][i], 1'b0, accepted);
    wait_frames();
    for (int i = 1; i < start_times.size(); i++) begin
      longint gap = start_times[i] - start_times[i-1];
      if (gap_min < 0 || gap < gap_min) gap_min = gap;
      if (gap > gap_max) gap_max = gap;
      if (gap < pacing || gap > pacing + 3 * time_step) begin
        $error("retx_if: frames %0d time units apart, pacing %0d", gap, pacing);
        errors++;
      end
    end
    if (start_times.size() != phase_req[p].size()) begin
      $error("retx_if: %0d frame starts for %0d requests", start_times.size(), phase_req[p].size());
      errors++;
    end
    $display("MEASURE retx_if pacing %0d step %0d frame start gap min %0d max %0d time units",
             pacing, time_step, gap_min, gap_max);
    time_step = 1;
    regs.req_pacing = 0;
    finish_phase("pacing");
  endtask

  task automatic run_exhaust();
    int     p = phase_of("exhaust");
    longint accepted;
    set_template(phase_template[p]);
    ready_random = 1'b1;
    for (int i = 0; i < Slots; i++) send_request(phase_req[p][i], 1'b0, accepted);
    wait_frames();
    for (int i = Slots; i < phase_req[p].size(); i++) begin
      bit done = 1'b0;
      int oldest = phase_req[p][i-Slots].index;
      fork
        begin
          send_request(phase_req[p][i], 1'b0, accepted);
          done = 1'b1;
        end
        begin
          step(30);
          if (done) begin
            $error("retx_if: request accepted with every slot held");
            errors++;
          end
          send_cancel(oldest, mslot[oldest].gen);
        end
      join
      wait_frames();
    end
    ready_random = 1'b0;
    finish_phase("exhaust");
  endtask

  task automatic run_partial();
    int     p = phase_of("partial");
    longint accepted;
    vreq_t  a;
    vreq_t  b;
    vreq_t  c;
    vreq_t  d;
    set_template(phase_template[p]);
    regs.reply_timeout = 300;
    a = phase_req[p][0];
    b = phase_req[p][1];
    c = phase_req[p][2];
    d = phase_req[p][3];
    for (int i = 0; i < phase_req[p].size(); i++) send_request(phase_req[p][i], 1'b0, accepted);
    wait_frames();

    // some of a, all of b, c and d, back to back
    for (int k = 0; k < 4; k++) send_reply(a.channel, a.lo + 64'(2 * k));
    for (int k = b.count - 1; k >= 0; k--) send_reply(b.channel, b.lo + 64'(k));
    for (int k = 0; k < c.count; k++) send_reply(c.channel, c.lo + 64'(k));
    for (int k = 0; k < d.count; k++) send_reply(d.channel, d.lo + 64'(k));

    // outside every range
    send_reply(a.channel, a.lo + 64'(a.count));
    send_reply(a.channel, a.lo - 64'(1));
    send_reply(a.channel + 1, a.lo);
    send_reply(b.channel, b.lo - 64'(1));
    send_reply(c.channel, c.lo + 64'(c.count));
    send_reply(d.channel, d.lo - 64'(1));
    step(2);
    check_counts("partial replies");

    // a times out with part of its range open
    step(400);
    model_timeout_all();
    check_counts("partial timeout");
    send_reply(a.channel, a.lo + 64'(1));
    regs.reply_timeout = LongTimeout;
    finish_phase("partial");
  endtask

  task automatic run_cancel();
    int     p = phase_of("cancel");
    longint accepted;
    vreq_t  a;
    vreq_t  b;
    vreq_t  c;
    set_template(phase_template[p]);
    a = phase_req[p][0];
    b = phase_req[p][1];
    c = phase_req[p][2];
    for (int i = 0; i < phase_req[p].size(); i++) send_request(phase_req[p][i], 1'b0, accepted);
    wait_frames();
    send_reply(a.channel, a.lo + 64'(5));
    send_cancel(a.index, (a.gen + 1) % 16);
    send_reply(a.channel, a.lo + 64'(6));
    send_cancel(a.index, a.gen);
    send_reply(a.channel, a.lo + 64'(7));
    send_cancel(b.index, b.gen);
    send_reply(b.channel, b.lo);
    send_reply(c.channel, c.lo + 64'(c.count - 1));
    send_reply(c.channel, c.lo + 64'(c.count));
    finish_phase("cancel");
  endtask

  task automatic run_timeout();
    int     p = phase_of("timeout");
    longint accepted;
    set_template(phase_template[p]);
    regs.reply_timeout = 500;
    time_step = 0;
    for (int i = 0; i < Slots; i++) send_request(phase_req[p][i], 1'b0, accepted);
    wait_frames();
    check_counts("timeout sent");
    time_step = 1;
    step(520);
    model_timeout_all();
    check_counts("timeout expired");
    if (model_used() != 0) begin
      $error("retx_if: model holds slots after the timeout");
      errors++;
    end
    for (int i = Slots; i < phase_req[p].size(); i++) begin
      send_request(phase_req[p][i], 1'b0, accepted);
    end
    regs.reply_timeout = LongTimeout;
    finish_phase("timeout");
  endtask

  task automatic run_retry();
    int     p = phase_of("retry");
    longint accepted;
    vreq_t  first;
    vreq_t  shrunk;
    vreq_t  upper;
    vreq_t  top;
    vreq_t  top_shrunk;
    set_template(phase_template[p]);
    first = phase_req[p][0];
    shrunk = phase_req[p][1];
    upper = phase_req[p][2];
    top = phase_req[p][3];
    top_shrunk = phase_req[p][4];

    send_request(first, 1'b0, accepted);
    wait_frames();
    for (int k = 0; k < 3; k++) send_reply(first.channel, first.lo + 64'(k));

    // the gap split at lo + 10: the retry names the lower part, a new gap the upper
    send_request(shrunk, 1'b0, accepted);
    send_request(upper, 1'b0, accepted);
    wait_frames();
    check_counts("retry sent");
    send_reply(upper.channel, upper.lo + 64'(1));
    send_reply(first.channel, first.lo + 64'(10));
    send_reply(first.channel, first.lo + 64'(1));
    for (int k = 0; k < shrunk.count; k++) send_reply(shrunk.channel, shrunk.lo + 64'(k));
    send_reply(shrunk.channel, shrunk.lo + 64'(1));
    check_counts("retry split");

    // the gap shrank from above
    send_request(top, 1'b0, accepted);
    wait_frames();
    send_reply(top.channel, top.lo + 64'(8));
    send_request(top_shrunk, 1'b0, accepted);
    wait_frames();
    send_reply(top.channel, top.lo + 64'(8));
    send_reply(top.channel, top.lo + 64'(3));
    finish_phase("retry");
  endtask

  // The gap of a request shrinks, moves up or splits before the frame is
  // built, or is gone: closed, or taken by a new gap of the same index.
  task automatic trim_gap(input vreq_t r);
    if (r.split) begin
      mgap[r.index].lo    = r.split_lo;
      mgap[r.index].count = r.split_count;
      mgap[r.index].split = 1'b1;
    end else if (r.length != 0) begin
      mgap[r.index].lo    = r.lo;
      mgap[r.index].count = r.count;
    end else if (r.reused) begin
      mgap[r.index].gen = (r.gen + 1) % 16;
    end else begin
      mgap[r.index].open = 1'b0;
    end
  endtask

  task automatic run_trim();
    int     p = phase_of("trim");
    int     misses_before;
    int     want_misses = 0;
    longint accepted;
    vreq_t  first;
    vreq_t  retry;
    set_template(phase_template[p]);
    ready_random = 1'b0;
    regs.req_pacing = 150;
    time_step = 1;
    misses_before = misses;
    first = phase_req[p][0];

    // the first request leaves at once, and the pacing holds the rest while
    // their gaps change
    for (int i = 0; i < phase_req[p].size(); i++) begin
      vreq_t r = phase_req[p][i];
      if (r.index == 36) continue;
      send_request(r, 1'b0, accepted);
      trim_gap(r);
      want_misses += (r.length == 0);
    end
    wait_frames();
    step(400);
    if (misses - misses_before != want_misses) begin
      $error("retx_if: %0d requests went without a frame, expected %0d", misses - misses_before,
             want_misses);
      errors++;
    end
    check_counts("trim frames");

    // replies to the trimmed ranges, and one to a sequence trimmed off
    for (int i = 1; i < phase_req[p].size(); i++) begin
      vreq_t r = phase_req[p][i];
      if (r.index == 36) continue;
      if (r.count > 0 && r.lo != r.wide_lo) send_reply(r.channel, r.wide_lo);
      for (int k = 0; k < r.count; k++) send_reply(r.channel, r.lo + 64'(k));
    end
    check_counts("trim replies");

    // a retry after a frame that left with one of four answered, whose gap
    // fills before the retry's frame is built
    foreach (phase_req[p][i]) begin
      if (phase_req[p][i].index == 36 && phase_req[p][i].length != 0) begin
        send_request(phase_req[p][i], 1'b0, accepted);
      end
      if (phase_req[p][i].index == 36 && phase_req[p][i].length == 0) retry = phase_req[p][i];
    end
    wait_frames();
    send_reply(retry.channel, retry.wide_lo - 64'(1));
    send_request(retry, 1'b0, accepted);
    trim_gap(retry);
    step(400);
    if (misses - misses_before != want_misses + 1) begin
      $error("retx_if: retry of a filled gap sent a frame or kept its slot");
      errors++;
    end
    check_counts("trim retry");

    // every slot must be free again, so sixteen more requests need no wait
    send_cancel(first.index, first.gen);
    set_template(phase_template[phase_of("exhaust")]);
    regs.req_pacing = 0;
    for (int i = 0; i < Slots; i++) begin
      send_request(phase_req[phase_of("exhaust")][i], 1'b0, accepted);
    end
    finish_phase("trim");
  endtask

  // MAIN
  initial begin
    string  outdir;
    longint accepted;
    vreq_t  first;
    if (!$value$plusargs("outdir=%s", outdir)) $fatal(1, "no +outdir");
    read_vectors({outdir, "/frames.txt"});
    for (int k = 0; k < GlobCounters; k++) begin
      expected[k] = 0;
      counted[k]  = 0;
    end
    for (int i = 0; i < Indexes; i++) mslot[i] = '{default: 0};
    regs = '0;
    regs.req_pacing = 0;
    regs.reply_timeout = LongTimeout;
    req_valid = 1'b0;
    req = '0;
    cancel_valid = 1'b0;
    cancel = '0;
    reply_valid = 1'b0;
    reply = '0;

    // reset: no ready and no frame, then a request in the first cycle after it
    #0.1;
    rst_n = 1'b0;
    set_template(phase_template[phase_of("basic")]);
    first = phase_req[phase_of("basic")][0];
    phase_req[phase_of("basic")].delete(0);
    repeat (4) begin
      @(posedge clk);
      if (req_ready || tx_tvalid) begin
        $error("retx_if: port active during reset");
        errors++;
      end
    end
    #0.2;
    rst_n = 1'b1;
    send_request(first, 1'b1, accepted);
    if (request_edges != 1) begin
      $error("retx_if: first request accepted after %0d cycles, not in the first after reset",
             request_edges);
      errors++;
    end
    wait_frames();
    send_cancel(first.index, first.gen);

    run_basic();
    run_burst("vlan");
    run_pacing();
    run_exhaust();
    run_partial();
    run_cancel();
    run_timeout();
    run_retry();
    run_trim();

    $display(
        "MEASURE retx_if request accept to first beat min %0d max %0d cycles over %0d requests",
        latency_min, latency_max, latency_count);
    if (errors == 0 && frames_seen > 100) begin
      $display("PASS tb_retx_if frames %0d matched %0d unmatched %0d partial %0d slots_full %0d",
               frames_seen, counted[GERR_REPLY_MATCHED], counted[GERR_REPLY_UNMATCH],
               counted[GERR_REPLY_PARTIAL], counted[GERR_SLOTS_FULL]);
    end else begin
      $error("retx_if: %0d errors over %0d frames", errors, frames_seen);
    end
    $finish;
  end

endmodule

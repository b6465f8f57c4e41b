// Gap manager timers against fills, loss report order, range reads and held declarations.
module tb_gap_mgr;

  import bfh_pkg::*;

  localparam bfh_cfg_t Cfg = BfhCfgEnc;
  localparam int unsigned IdxW = $clog2(Cfg.GapEntries);
  localparam int unsigned ChanBits = $clog2(Cfg.Channels);
  localparam int unsigned PeerWait = 20;
  localparam int unsigned Interval = 16;
  localparam int Offsets[8] = '{-3, -2, -1, 0, 1, 2, 3, 4};

  // The four timer events that a fill can meet
  typedef enum int {
    MEET_WAIT_REQUEST,  // peer wait ends and asks for a request
    MEET_WAIT_LOSS,     // peer wait ends with a retry limit of 0
    MEET_RETRY,         // a retry interval ends and asks again
    MEET_LAST           // the last interval ends and declares the loss
  } meet_e;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic         [       TimeW-1:0] now_time;
  bfh_regs_t                       regs;
  gap_lookup_t                     lookup;
  logic                            lookup_by_index;
  logic         [        IdxW-1:0] lookup_index;
  gap_hit_t                        hit;
  logic         [        GenW-1:0] hit_gen;
  logic         [    ChanBits-1:0] hit_channel;
  logic                            hit_next_valid;
  logic         [        IdxW-1:0] hit_next;
  gap_hit_t                        read;
  logic                            op_valid;
  gap_op_t                         op;
  logic                            free_valid;
  logic         [        IdxW-1:0] free_index;
  logic                            evt_valid;
  gap_evt_t                        evt;
  logic                            gap_full;
  logic                            req_valid;
  retx_req_t                       req;
  logic                            cancel_valid;
  retx_cancel_t                    cancel;
  logic                            evt_ready;
  logic                            req_ready;
  logic         [        IdxW-1:0] op_link;
  logic                            range_valid;
  retx_read_t                      range_req;
  retx_range_t                     range_ans;
  logic         [Cfg.Channels-1:0] hold;
  logic                            evict_req;

  bfh_gap_mgr #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .time_i           (now_time),
      .regs_i           (regs),
      .line_stale_i     ('0),
      .lookup_i         (lookup),
      .lookup_by_index_i(lookup_by_index),
      .lookup_index_i   (lookup_index),
      .hit_o            (hit),
      .hit_gen_o        (hit_gen),
      .hit_channel_o    (hit_channel),
      .hit_next_valid_o (hit_next_valid),
      .hit_next_index_o (hit_next),
      .read_index_i     ('0),
      .read_o           (read),
      .op_valid_i       (op_valid),
      .op_i             (op),
      .op_link_i        (op_link),
      .free_valid_o     (free_valid),
      .free_index_o     (free_index),
      .evict_req_i      (evict_req),
      .gap_hold_i       (hold),
      .evt_valid_o      (evt_valid),
      .evt_ready_i      (evt_ready),
      .evt_o            (evt),
      .gap_full_o       (gap_full),
      .req_valid_o      (req_valid),
      .req_ready_i      (req_ready),
      .req_o            (req),
      .cancel_valid_o   (cancel_valid),
      .cancel_o         (cancel),
      .range_valid_i    (range_valid),
      .range_req_i      (range_req),
      .range_o          (range_ans)
  );

  // TIME AND MONITORS
  // Time advances one unit a cycle. Every request and loss event is kept
  // with its cycle.
  typedef struct {
    longint      cycle;
    int          index;
    int          gen;
    logic [63:0] lo;
    int          count;
  } seen_t;

  longint cycle = 0;
  seen_t  requests   [$];
  seen_t  losses     [$];
  int     errors = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      now_time <= '0;
    end else begin
      now_time <= now_time + 1'b1;
      if (req_valid && req_ready) begin
        requests.push_back('{cycle: cycle, index: int'(req.index), gen: int'(req.gen),
                           lo: req.lo, count: int'(req.count)});
      end
      if (evt_valid && evt_ready && evt.kind == GAP_EVT_LOST) begin
        losses.push_back('{cycle: cycle, index: int'(evt.index), gen: int'(evt.gen), lo: '0,
                         count: 0});
      end
    end
  end

  // LOSS REPORT ORDER
  // Every entry whose loss turns pending is followed until its own event is
  // taken, and no more than 2 * Entries events may be taken ahead of it: the
  // one already issued, one of each other entry, and an eviction before each
  // of those and before its own.
  localparam int unsigned Entries = Cfg.GapEntries;

  bit     report_wait          [Entries];
  int     report_ahead         [Entries];
  longint report_since         [Entries];
  bit     pend_before          [Entries];
  int     report_max_ahead = 0;
  longint report_max_wait = 0;
  int     reports_followed = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      automatic bit taken = evt_valid && evt_ready;
      for (int i = 0; i < Entries; i++) begin
        automatic bit own = taken && int'(evt.index) == i && evt.gen == u_dut.entry_q[i].gen;
        if (report_wait[i]) begin
          if (own) begin
            report_wait[i] = 1'b0;
            reports_followed++;
            if (report_ahead[i] > report_max_ahead) report_max_ahead = report_ahead[i];
            if (cycle - report_since[i] > report_max_wait)
              report_max_wait = cycle - report_since[i];
          end else if (u_dut.entry_q[i].state == GAP_FREE || u_dut.entry_q[i].state == GAP_LOST)
          begin
            report_wait[i] = 1'b0;
          end else if (taken) begin
            report_ahead[i]++;
            if (report_ahead[i] == 2 * Entries + 1) begin
              $error("tb_gap_mgr: entry %0d passed by %0d events while its loss waited", i,
                     report_ahead[i]);
              errors++;
            end
          end
        end
        if (u_dut.loss_pend_q[i] && !pend_before[i] && !own) begin
          report_wait[i]  = 1'b1;
          report_ahead[i] = 0;
          report_since[i] = cycle;
        end
        pend_before[i] = u_dut.loss_pend_q[i];
      end
    end
  end

  // DECLARATIONS
  // Every declaration is kept with its cycle. None may be made while the
  // hold of its channel is set, and the cycle in which each channel's hold
  // was last seen to fall is kept for the hold phase.
  seen_t                     declares         [           $];
  longint                    hold_fell        [Cfg.Channels];
  logic   [Cfg.Channels-1:0] hold_before = '0;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int i = 0; i < Cfg.GapEntries; i++) begin
        if (u_dut.lose_vec[i]) begin
          declares.push_back('{cycle: cycle, index: i, gen: int'(u_dut.entry_q[i].gen), lo: '0,
                             count: 0});
          if (hold[u_dut.entry_q[i].channel]) begin
            $error("tb_gap_mgr: entry %0d declared lost while channel %0d is held", i,
                   u_dut.entry_q[i].channel);
            errors++;
          end
        end
      end
      for (int c = 0; c < Cfg.Channels; c++) begin
        if (hold_before[c] && !hold[c]) hold_fell[c] = cycle;
      end
      hold_before = hold;
    end
  end

  initial begin
    #400000;
    $fatal(1, "tb_gap_mgr: watchdog, still running after %0d cycles", cycle);
  end

  // DRIVERS
  // Inputs change one unit after the rising edge.
  task automatic step(input int cycles);
    repeat (cycles) @(posedge clk);
    #1;
  endtask

  function automatic int count_after(input seen_t seen[$], input int index, input int gen,
                                     input longint after);
    int found = 0;
    foreach (seen[k]) begin
      if (seen[k].index == index && seen[k].gen == gen && seen[k].cycle > after) found++;
    end
    return found;
  endfunction

  // Requests and losses of one gap since a cycle, against the counts expected
  task automatic expect_outcome(input string what, input int index, input int gen,
                                input longint after, input int want_requests,
                                input int want_losses);
    int got_requests = count_after(requests, index, gen, after);
    int got_losses = count_after(losses, index, gen, after);
    if (got_requests != want_requests || got_losses != want_losses) begin
      $error("tb_gap_mgr: %s: %0d requests, %0d losses", what, got_requests, got_losses);
      errors++;
    end
  endtask

  // Opens a one-entry gap on the entry offered in the cycle before and
  // returns its index, generation and opening cycle. The generation is read
  // by index, whose hit comes a cycle after the lookup.
  task automatic open_gap(input int channel, input int round, output int index, output int gen,
                          output longint opened, input int write_at = 2,
                          input int unsigned new_wait = 0, input longint lo = -1,
                          input int span = 3, input bit chained = 1'b0);
    while (!free_valid) step(1);
    index = int'(free_index);
    if (write_at == -1) regs.peer_wait = DeadlineW'(new_wait);
    step(1);
    if (write_at == 0) regs.peer_wait = DeadlineW'(new_wait);
    op_valid     = 1'b1;
    op           = '0;
    op.op        = GAP_OP_OPEN;
    op.index     = IdxW'(index);
    op.channel   = ChanW'(channel);
    op.lo        = (lo < 0) ? SeqW'(64'd1000 * round + 5) : SeqW'(lo);
    op.hi        = op.lo + SeqW'(span - 1);
    op.cell_none = !chained;
    op.line      = LINE_A;
    opened       = cycle;
    step(1);
    if (write_at == 1) regs.peer_wait = DeadlineW'(new_wait);
    op_valid        = 1'b0;
    op              = '0;
    lookup          = '0;
    lookup.valid    = 1'b1;
    lookup_by_index = 1'b1;
    lookup_index    = IdxW'(index);
    step(1);
    gen             = int'(hit_gen);
    lookup          = '0;
    lookup_by_index = 1'b0;
  endtask

  // Closes the gap in the current cycle and reports whether its timer acts
  // in that cycle, which the testbench reads from the timer flags.
  task automatic close_gap(input int channel, input int index, output bit met,
                           output longint closed);
    met        = u_dut.step_vec[index] || u_dut.lose_vec[index];
    op_valid   = 1'b1;
    op         = '0;
    op.op      = GAP_OP_CLOSE;
    op.index   = IdxW'(index);
    op.channel = ChanW'(channel);
    closed     = cycle;
    step(1);
    op_valid = 1'b0;
    op       = '0;
  endtask

  // Close every entry still in use and let the table settle
  task automatic close_all();
    for (int i = 0; i < Entries; i++) begin
      if (u_dut.entry_q[i].state != GAP_FREE) begin
        op_valid   = 1'b1;
        op         = '0;
        op.op      = GAP_OP_CLOSE;
        op.index   = IdxW'(i);
        op.channel = u_dut.entry_q[i].channel;
        step(1);
      end
    end
    op_valid = 1'b0;
    op       = '0;
    step(8);
  endtask

  // ROUNDS
  // One gap per offset: the fill closes the gap at the nominal time of the
  // timer event plus the offset. A round whose close meets the timer must see
  // no request, retry or loss for that gap afterwards.
  int met_count [4];
  int round = 0;

  task automatic run_meet(input meet_e kind);
    foreach (Offsets[o]) begin
      int     index;
      int     gen;
      int     channel;
      longint opened;
      longint closed;
      longint target;
      bit     met;
      channel             = round % Cfg.Channels;
      regs.peer_wait      = DeadlineW'(PeerWait);
      regs.retry_interval = DeadlineW'(Interval);
      regs.retry_limit    = (kind == MEET_WAIT_LOSS) ? 4'd0 : (kind == MEET_LAST) ? 4'd1 : 4'd3;
      step(2);
      open_gap(channel, round, index, gen, opened);
      target = opened + PeerWait + ((kind == MEET_RETRY || kind == MEET_LAST) ? Interval : 0);
      while (cycle < target + Offsets[o]) step(1);
      close_gap(channel, index, met, closed);
      step(Interval + 8);
      if (met) begin
        met_count[kind]++;
        if (count_after(requests, index, gen, closed) != 0) begin
          $error("tb_gap_mgr: %s round %0d: request after a fill met the timer", kind.name(),
                 round);
          errors++;
        end
        if (count_after(losses, index, gen, closed) != 0) begin
          $error("tb_gap_mgr: %s round %0d: loss after a fill met the timer", kind.name(), round);
          errors++;
        end
      end
      if (!met && closed < target - 2) begin
        // A fill well before the timer: nothing follows at all.
        if (count_after(
                requests, index, gen, opened + PeerWait - 1
            ) != 0 && kind inside {MEET_WAIT_REQUEST, MEET_WAIT_LOSS}) begin
          $error("tb_gap_mgr: %s round %0d: request after an early fill", kind.name(), round);
          errors++;
        end
      end
      if (kind == MEET_RETRY && count_after(requests, index, gen, opened) == 0) begin
        $error("tb_gap_mgr: %s round %0d: no first request before the retry", kind.name(), round);
        errors++;
      end
      round++;
    end
  endtask

  // REGISTER WRITES
  // A write to PEER_WAIT in the cycles around an opening gives the gap the old
  // or the new wait, and a write to RETRY_LIMIT acts on gaps already open.
  localparam int unsigned PeerWaitNew = 35;

  longint delay_held[2];  // open to first request, each wait held
  longint write_seen[3];  // the same with a write at -1, 0 and 1

  function automatic longint first_request(input int index, input int gen, input longint after);
    foreach (requests[k]) begin
      if (requests[k].index == index && requests[k].gen == gen && requests[k].cycle > after) begin
        return requests[k].cycle;
      end
    end
    return -1;
  endfunction

  task automatic run_writes();
    int     index;
    int     gen;
    int     channel;
    longint opened;
    longint closed;
    longint seen;
    bit     met;
    regs.retry_interval = DeadlineW'(Interval);
    regs.retry_limit    = 4'd3;

    // delay from the open to the first request with each value held
    for (int k = 0; k < 2; k++) begin
      channel = round % Cfg.Channels;
      regs.peer_wait = DeadlineW'((k == 0) ? PeerWait : PeerWaitNew);
      step(2);
      open_gap(channel, round, index, gen, opened);
      step(PeerWaitNew + 8);
      delay_held[k] = first_request(index, gen, opened) - opened;
      close_gap(channel, index, met, closed);
      step(4);
      round++;
    end
    if (delay_held[0] <= 0 || delay_held[1] != delay_held[0] + (PeerWaitNew - PeerWait)) begin
      $error("tb_gap_mgr: request delays %0d and %0d for peer waits %0d and %0d", delay_held[0],
             delay_held[1], PeerWait, PeerWaitNew);
      errors++;
    end

    // a write in the cycle before, in and after the one that presents the open
    for (int at = -1; at <= 1; at++) begin
      channel = round % Cfg.Channels;
      regs.peer_wait = DeadlineW'(PeerWait);
      step(2);
      open_gap(channel, round, index, gen, opened, at, PeerWaitNew);
      step(PeerWaitNew + 8);
      seen = first_request(index, gen, opened) - opened;
      if (seen != delay_held[0] && seen != delay_held[1]) begin
        $error("tb_gap_mgr: write %0d cycles from the open gave a request after %0d cycles", at,
               seen);
        errors++;
      end
      write_seen[at+1] = seen;
      close_gap(channel, index, met, closed);
      step(4);
      round++;
    end

    // RETRY_LIMIT down to 0 in the peer wait: loss at its end, no request
    channel = round % Cfg.Channels;
    regs.peer_wait = DeadlineW'(PeerWait);
    step(2);
    open_gap(channel, round, index, gen, opened);
    step(PeerWait / 2);
    regs.retry_limit = 4'd0;
    step(PeerWait + 8);
    expect_outcome("limit written to 0 in the peer wait", index, gen, opened, 0, 1);
    close_gap(channel, index, met, closed);
    step(4);
    round++;

    // RETRY_LIMIT down to 1 after the first request: loss at the retry deadline
    channel = round % Cfg.Channels;
    regs.retry_limit = 4'd3;
    step(2);
    open_gap(channel, round, index, gen, opened);
    step(PeerWait + 8);
    regs.retry_limit = 4'd1;
    step(Interval + 8);
    expect_outcome("limit written to 1 after a request", index, gen, opened, 1, 1);
    close_gap(channel, index, met, closed);
    step(4);
    round++;
  endtask

  // REPORT ORDER
  // A small model of the core takes each event ReportHold cycles after it is
  // raised and closes the entry. Two gaps on low entries are declared lost
  // and opened again over and over, with no peer wait and no retries, while a
  // gap on a higher entry waits with its own loss declared. Taking the lowest
  // pending entry first never reaches it.
  localparam int unsigned ReportHold = 8;
  localparam int unsigned ReportCycles = 3000;
  localparam int Churn[2] = '{20, 21};
  localparam int HighChannel = 22;

  typedef struct {
    bit close;
    int index;
    int channel;
  } action_t;

  longint high_report_wait = -1;
  int     high_report_ahead = -1;

  task automatic run_report();
    action_t todo                 [$];
    int      hold = 0;
    int      last_index = -1;
    int      last_gen = -1;
    int      high_index = -1;
    int      high_gen = -1;
    longint  high_declared = -1;
    bit      high_done = 1'b0;
    bit      offered_valid = 1'b0;
    int      offered = 0;
    longint  started;
    regs.peer_wait      = '0;
    regs.retry_interval = DeadlineW'(Interval);
    regs.retry_limit    = 4'd0;
    step(4);
    foreach (Churn[k]) todo.push_back('{close: 1'b0, index: 0, channel: Churn[k]});
    todo.push_back('{close: 1'b0, index: 0, channel: HighChannel});
    started = cycle;

    while (cycle < started + ReportCycles && !(high_done && todo.size() == 0)) begin
      op_valid  = 1'b0;
      op        = '0;
      evt_ready = 1'b0;

      // core model: hold each event, then take it and close a live entry
      if (evt_valid) begin
        if (int'(evt.index) != last_index || int'(evt.gen) != last_gen) hold = 0;
        last_index = int'(evt.index);
        last_gen   = int'(evt.gen);
        if (hold >= ReportHold) begin
          evt_ready = 1'b1;
          if (u_dut.entry_q[evt.index].gen == evt.gen &&
              u_dut.entry_q[evt.index].state != GAP_FREE) begin
            todo.push_front('{close: 1'b1, index: int'(evt.index),
                            channel: int'(u_dut.entry_q[evt.index].channel)});
            if (int'(evt.index) == high_index && int'(evt.gen) == high_gen) begin
              high_done = 1'b1;
              high_report_wait = cycle - high_declared;
              high_report_ahead = report_ahead[high_index];
            end
          end
          last_index = -1;
        end
        hold++;
      end

      // one operation a cycle; an open takes the entry offered a cycle ago,
      // and the low gaps reopen only below the high one
      if (todo.size() != 0) begin
        action_t a = todo[0];
        if (a.close) begin
          op_valid   = 1'b1;
          op.op      = GAP_OP_CLOSE;
          op.index   = IdxW'(a.index);
          op.channel = ChanW'(a.channel);
          void'(todo.pop_front());
          if (a.channel != HighChannel) begin
            todo.push_back('{close: 1'b0, index: 0, channel: a.channel});
          end
        end else if (offered_valid && (high_index < 0 || offered < high_index)) begin
          op_valid     = 1'b1;
          op.op        = GAP_OP_OPEN;
          op.index     = IdxW'(offered);
          op.channel   = ChanW'(a.channel);
          op.lo        = SeqW'(64'd1000 * round + 5);
          op.hi        = SeqW'(64'd1000 * round + 5);
          op.cell_none = 1'b1;
          op.line      = LINE_A;
          round++;
          if (a.channel == HighChannel) begin
            high_index = offered;
            high_gen   = int'(u_dut.entry_q[offered].gen + 1'b1) % 16;
          end
          void'(todo.pop_front());
        end
      end
      offered_valid = free_valid && !(op_valid && op.op == GAP_OP_OPEN && op.index == free_index);
      offered       = int'(free_index);
      step(1);
      if (high_index >= 0 && high_declared < 0 && u_dut.loss_pend_q[high_index]) begin
        high_declared = cycle;
      end
    end
    op_valid  = 1'b0;
    op        = '0;
    evt_ready = 1'b1;
    step(ReportHold + 4);

    if (!high_done) begin
      $error("tb_gap_mgr: loss of entry %0d, declared at cycle %0d, not reported in %0d cycles",
             high_index, high_declared, ReportCycles);
      errors++;
    end else if (high_report_wait > (2 * Entries + 1) * (ReportHold + 2) + 1) begin
      $error("tb_gap_mgr: loss of entry %0d reported %0d cycles after it was declared", high_index,
             high_report_wait);
      errors++;
    end
    // close what the churn left open
    close_all();
  endtask

  // RANGE READS
  // A request's range is read again as its frame is built. A split after the
  // request was issued is flagged, so the frame keeps the request's end.
  localparam int RangeSpan = 10;

  longint range_reads = 0;

  task automatic read_range(input int index, input int gen, output bit hit, output logic [63:0] lo,
                            output int count, output bit split);
    range_valid     = 1'b1;
    range_req.index = IdxW'(index);
    range_req.gen   = GenW'(gen);
    step(1);
    range_valid = 1'b0;
    range_req   = '0;
    hit         = range_ans.hit;
    lo          = 64'(range_ans.lo);
    count       = int'(range_ans.count);
    split       = range_ans.split;
    range_reads++;
  endtask

  task automatic expect_range(input string what, input int index, input int gen, input bit want_hit,
                              input longint want_lo = 0, input int want_count = 0,
                              input bit want_split = 1'b0);
    bit          hit;
    logic [63:0] lo;
    int          count;
    bit          split;
    read_range(index, gen, hit, lo, count, split);
    if (hit != want_hit || (want_hit && (lo != 64'(want_lo) || count != want_count ||
                                         split != want_split))) begin
      $error(
          "tb_gap_mgr: %s: range read hit %0d lo %0d count %0d split %0d, expected %0d %0d %0d %0d",
          what, hit, lo, count, split, want_hit, want_lo, want_count, want_split);
      errors++;
    end
  endtask

  task automatic fill(input gap_op_e kind, input int index, input int channel,
                      input longint seq = 0, input int link = 0, output int target);
    target = index;
    if (kind == GAP_OP_SPLIT) begin
      while (!free_valid) step(1);
      target = int'(free_index);
      step(1);
    end
    op_valid   = 1'b1;
    op         = '0;
    op.op      = kind;
    op.index   = IdxW'(target);
    op.channel = ChanW'(channel);
    op.seq     = SeqW'(seq);
    op_link    = IdxW'(link);
    step(1);
    op_valid = 1'b0;
    op       = '0;
    op_link  = '0;
  endtask

  function automatic int requests_of(input int index, input longint after);
    int found = 0;
    foreach (requests[k]) if (requests[k].index == index && requests[k].cycle > after) found++;
    return found;
  endfunction

  task automatic wait_request(input int index, input longint after, input int limit);
    int waited = 0;
    while (requests_of(
        index, after
    ) == 0 && waited < limit) begin
      step(1);
      waited++;
    end
  endtask

  task automatic run_range();
    int     index;
    int     gen;
    int     upper;
    int     dummy;
    longint opened;
    longint mark;
    longint base;
    bit     met;
    longint closed;
    regs.peer_wait      = DeadlineW'(4);
    regs.retry_interval = DeadlineW'(5000);
    regs.retry_limit    = 4'd3;
    step(2);

    // a fill at lo after the request: the read gives the rest
    base = 64'd50000;
    open_gap(1, round, index, gen, opened, 2, 0, base, RangeSpan);
    wait_request(index, opened, 40);
    if (requests_of(
            index, opened
        ) != 1 || requests[$].lo != 64'(base) || requests[$].count != RangeSpan) begin
      $error("tb_gap_mgr: no request for the whole range of a new gap");
      errors++;
    end
    fill(GAP_OP_LO, index, 1, 0, 0, dummy);
    fill(GAP_OP_HI, index, 1, 0, 0, dummy);
    expect_range("after fills at both ends", index, gen, 1'b1, base + 1, RangeSpan - 2);
    expect_range("older generation", index, (gen + 15) % 16, 1'b0);

    // a split once the range is read: the upper part waits for its deadline
    mark = cycle;
    fill(GAP_OP_SPLIT, index, 1, base + 4, index, upper);
    step(40);
    if (requests_of(upper, mark) != 0) begin
      $error("tb_gap_mgr: upper part of a split after the range read asked at once");
      errors++;
    end
    expect_range("lower part after a later split", index, gen, 1'b1, base + 1, 3, 1'b1);
    close_gap(1, upper, met, closed);
    close_gap(1, index, met, closed);
    round++;

    // a split after the request was issued and before the read: the upper
    // part makes no request, the read gives the lower part and flags the
    // split, and both parts keep the retry count
    base = 64'd60000;
    open_gap(2, round, index, gen, opened, 2, 0, base, RangeSpan);
    wait_request(index, opened, 40);
    mark = cycle;
    fill(GAP_OP_SPLIT, index, 2, base + 6, index, upper);
    step(40);
    if (requests_of(upper, mark) != 0) begin
      $error("tb_gap_mgr: upper part of a split under an issued request asked on its own");
      errors++;
    end
    if (u_dut.entry_q[upper].retries != u_dut.entry_q[index].retries ||
        u_dut.entry_q[upper].retries != 1) begin
      $error("tb_gap_mgr: split parts count %0d and %0d retries, expected 1 each",
             u_dut.entry_q[index].retries, u_dut.entry_q[upper].retries);
      errors++;
    end
    expect_range("lower part of an early split", index, gen, 1'b1, base, 6, 1'b1);
    expect_range("upper part of an early split", upper, int'(u_dut.entry_q[upper].gen), 1'b1,
                 base + 7, 3, 1'b0);
    close_gap(2, upper, met, closed);
    close_gap(2, index, met, closed);
    round++;

    // a split while the issued request waits in gap_mgr's own register
    base = 64'd70000;
    req_ready = 1'b0;
    open_gap(3, round, index, gen, opened, 2, 0, base, RangeSpan);
    while (!req_valid) step(1);
    step(2);
    mark = cycle;
    fill(GAP_OP_SPLIT, index, 3, base + 2, index, upper);
    step(3);
    req_ready = 1'b1;
    step(12);
    if (requests_of(
            index, opened
        ) != 1 || requests_of(
            upper, mark
        ) != 0 || requests[$].lo != 64'(base) || requests[$].count != RangeSpan) begin
      $error("tb_gap_mgr: split under a held request gave %0d and %0d requests", requests_of(
             index, opened), requests_of(upper, mark));
      errors++;
    end
    expect_range("lower part under a held request", index, gen, 1'b1, base, 2, 1'b1);
    close_gap(3, upper, met, closed);
    close_gap(3, index, met, closed);
    round++;

    // a split while the request is still pending behind another gap's held
    // request: it will read the lower part only, so the upper part asks too
    base = 64'd75000;
    req_ready = 1'b0;
    begin
      int     first;
      int     first_gen;
      longint first_opened;
      open_gap(6, round, first, first_gen, first_opened, 2, 0, base + 1000, RangeSpan);
      while (!req_valid) step(1);
      open_gap(7, round, index, gen, opened, 2, 0, base, RangeSpan);
      while (!u_dut.req_pend_q[index]) step(1);
      step(2);
      mark = cycle;
      fill(GAP_OP_SPLIT, index, 7, base + 3, index, upper);
      step(3);
      req_ready = 1'b1;
      step(12);
      if (requests_of(
              first, first_opened
          ) != 1 || requests_of(
              index, opened
          ) != 1 || requests_of(
              upper, mark
          ) != 1) begin
        $error("tb_gap_mgr: split under a pending request gave %0d and %0d requests", requests_of(
               index, opened), requests_of(upper, mark));
        errors++;
      end
      foreach (requests[k]) begin
        if (requests[k].cycle > mark && requests[k].index == index &&
            (requests[k].lo != 64'(base) || requests[k].count != 3)) begin
          $error("tb_gap_mgr: lower part asked for lo %0d count %0d", requests[k].lo,
                 requests[k].count);
          errors++;
        end
        if (requests[k].cycle > mark && requests[k].index == upper &&
            (requests[k].lo != 64'(base + 4) || requests[k].count != RangeSpan - 4)) begin
          $error("tb_gap_mgr: upper part asked for lo %0d count %0d", requests[k].lo,
                 requests[k].count);
          errors++;
        end
      end
      expect_range("lower part of a split before its issue", index, gen, 1'b1, base, 3, 1'b0);
      close_gap(6, first, met, closed);
      close_gap(7, upper, met, closed);
      close_gap(7, index, met, closed);
      round++;
    end

    // a split in the cycle the request is issued: the request carries the
    // whole range, and the read flags the split
    base = 64'd77000;
    open_gap(8, round, index, gen, opened, 2, 0, base, RangeSpan);
    while (!(u_dut.u_req.svc_valid_q && int'(u_dut.u_req.svc_index_q) == index)) step(1);
    if (!u_dut.req_issue) begin
      $error("tb_gap_mgr: request service not issuing in the cycle it holds the entry");
      errors++;
    end
    mark = cycle;
    while (!free_valid) step(1);
    upper      = int'(free_index);
    op_valid   = 1'b1;
    op         = '0;
    op.op      = GAP_OP_SPLIT;
    op.index   = IdxW'(upper);
    op.channel = ChanW'(8);
    op.seq     = SeqW'(base + 5);
    op_link    = IdxW'(index);
    if (!u_dut.req_issue) begin
      $error("tb_gap_mgr: split did not meet the issue");
      errors++;
    end
    step(1);
    op_valid = 1'b0;
    op       = '0;
    op_link  = '0;
    step(20);
    if (requests_of(index, opened) != 1 || requests_of(upper, mark) != 0) begin
      $error("tb_gap_mgr: split in the issue cycle gave %0d and %0d requests", requests_of(
             index, opened), requests_of(upper, mark));
      errors++;
    end
    expect_range("lower part of a split in the issue cycle", index, gen, 1'b1, base, 5, 1'b1);
    close_gap(8, upper, met, closed);
    close_gap(8, index, met, closed);
    round++;

    // a read in the cycle of a fill sees the range before it
    base = 64'd80000;
    open_gap(4, round, index, gen, opened, 2, 0, base, RangeSpan);
    wait_request(index, opened, 40);
    range_valid     = 1'b1;
    range_req.index = IdxW'(index);
    range_req.gen   = GenW'(gen);
    op_valid        = 1'b1;
    op              = '0;
    op.op           = GAP_OP_LO;
    op.index        = IdxW'(index);
    op.channel      = ChanW'(4);
    step(1);
    op_valid    = 1'b0;
    op          = '0;
    range_valid = 1'b0;
    if (!range_ans.hit || range_ans.lo != SeqW'(base) || range_ans.count != 16'(RangeSpan)) begin
      $error("tb_gap_mgr: read in the cycle of a fill gave lo %0d count %0d", range_ans.lo,
             range_ans.count);
      errors++;
    end
    expect_range("read after the fill", index, gen, 1'b1, base + 1, RangeSpan - 1);

    // closed and declared lost: the read misses
    close_gap(4, index, met, closed);
    expect_range("closed gap", index, gen, 1'b0);
    round++;
    regs.retry_limit = 4'd0;
    open_gap(5, round, index, gen, opened, 2, 0, 64'd90000, RangeSpan);
    step(12);
    if (!u_dut.entry_q[index].expired) begin
      $error("tb_gap_mgr: gap with no retries not declared lost");
      errors++;
    end
    expect_range("gap declared lost", index, gen, 1'b0);
    close_gap(5, index, met, closed);
    round++;
    regs.retry_limit = 4'd3;
    step(4);
  endtask

  // HELD DECLARATIONS
  // A gap whose deadline passes while its channel is held is declared in
  // the first cycle the hold is low. The expected cycle comes from a gap run
  // first without a hold under the same registers. Retry steps, fills,
  // evictions and the reports of losses already declared go on under a hold.
  localparam int HoldChannel = 10;
  localparam int OtherChannel = 11;
  localparam int FullChannel = 12;
  localparam int HoldPast = 25;

  longint hold_nominal = -1;  // open to declaration with no hold
  longint hold_late = -1;  // fall of the hold to declaration
  int     hold_evicted = 0;
  int     hold_released = 0;

  function automatic longint declared_at(input int index, input int gen, input longint after);
    foreach (declares[k]) begin
      if (declares[k].index == index && declares[k].gen == gen && declares[k].cycle >= after) begin
        return declares[k].cycle;
      end
    end
    return -1;
  endfunction

  function automatic int declares_of(input int index, input int gen, input longint after);
    return count_after(declares, index, gen, after - 1);
  endfunction

  task automatic expect_declared(input string what, input int index, input int gen,
                                 input longint after, input longint want);
    longint got = declared_at(index, gen, after);
    if (got != want || declares_of(index, gen, after) != 1) begin
      $error("tb_gap_mgr: %s: declared at cycle %0d (%0d times), expected cycle %0d", what, got,
             declares_of(index, gen, after), want);
      errors++;
    end
  endtask

  task automatic run_hold();
    int     index;
    int     gen;
    bit     met;
    longint opened;
    longint closed;
    longint fall;
    longint requests_nominal[$];
    longint lose_nominal;
    int     full_index      [$];
    int     full_gen        [$];
    regs.peer_wait      = DeadlineW'(PeerWait);
    regs.retry_interval = DeadlineW'(Interval);
    regs.retry_limit    = 4'd0;
    hold                = '0;
    step(4);

    // reference with no hold
    open_gap(HoldChannel, round, index, gen, opened);
    step(PeerWait + 8);
    hold_nominal = declared_at(index, gen, opened) - opened;
    if (declared_at(index, gen, opened) < 0) begin
      $error("tb_gap_mgr: reference gap of the hold phase not declared");
      errors++;
    end
    close_gap(HoldChannel, index, met, closed);
    round++;

    // held across the deadline: declared in the cycle the hold falls
    open_gap(HoldChannel, round, index, gen, opened);
    hold[HoldChannel] = 1'b1;
    while (cycle < opened + hold_nominal + HoldPast) step(1);
    if (declares_of(index, gen, opened) != 0 || count_after(losses, index, gen, opened) != 0) begin
      $error("tb_gap_mgr: held gap declared or reported before the hold fell");
      errors++;
    end
    hold[HoldChannel] = 1'b0;
    fall = cycle;
    step(8);
    expect_declared("held across the deadline", index, gen, opened, fall);
    hold_late = declared_at(index, gen, opened) - hold_fell[HoldChannel];
    expect_outcome("held across the deadline", index, gen, opened, 0, 1);
    close_gap(HoldChannel, index, met, closed);
    round++;

    // hold that ends before the deadline, and a hold of another channel
    open_gap(HoldChannel, round, index, gen, opened);
    hold[HoldChannel]  = 1'b1;
    hold[OtherChannel] = 1'b1;
    while (cycle < opened + hold_nominal - 4) step(1);
    hold[HoldChannel] = 1'b0;
    step(PeerWait + 8);
    hold[OtherChannel] = 1'b0;
    expect_declared("hold ended before the deadline", index, gen, opened, opened + hold_nominal);
    close_gap(HoldChannel, index, met, closed);
    round++;

    // a fill during the hold after the deadline: never declared
    open_gap(HoldChannel, round, index, gen, opened);
    hold[HoldChannel] = 1'b1;
    while (cycle < opened + hold_nominal + 10) step(1);
    close_gap(HoldChannel, index, met, closed);
    step(10);
    hold[HoldChannel] = 1'b0;
    step(8);
    expect_outcome("filled under the hold", index, gen, opened, 0, 0);
    if (declares_of(index, gen, opened) != 0) begin
      $error("tb_gap_mgr: gap filled under the hold was declared");
      errors++;
    end
    round++;

    // retries go on under the hold, and only the last deadline waits
    regs.retry_limit = 4'd2;
    step(2);
    open_gap(HoldChannel, round, index, gen, opened);
    step(PeerWait + 3 * Interval + 12);
    foreach (requests[k]) begin
      if (requests[k].index == index && requests[k].gen == gen && requests[k].cycle > opened) begin
        requests_nominal.push_back(requests[k].cycle - opened);
      end
    end
    lose_nominal = declared_at(index, gen, opened) - opened;
    close_gap(HoldChannel, index, met, closed);
    round++;
    if (requests_nominal.size() != 2 || lose_nominal < 0) begin
      $error("tb_gap_mgr: reference gap with two retries gave %0d requests, declared %0d",
             requests_nominal.size(), lose_nominal);
      errors++;
    end
    open_gap(HoldChannel, round, index, gen, opened);
    hold[HoldChannel] = 1'b1;
    while (cycle < opened + lose_nominal + HoldPast) step(1);
    hold[HoldChannel] = 1'b0;
    fall = cycle;
    step(8);
    begin
      int got = 0;
      foreach (requests[k]) begin
        if (requests[k].index == index && requests[k].gen == gen && requests[k].cycle > opened)
        begin
          if (got >= requests_nominal.size() ||
              requests[k].cycle - opened != requests_nominal[got]) begin
            $error("tb_gap_mgr: request %0d of a held gap after %0d cycles", got,
                   requests[k].cycle - opened);
            errors++;
          end
          got++;
        end
      end
      if (got != requests_nominal.size()) begin
        $error("tb_gap_mgr: held gap made %0d requests, expected %0d", got,
               requests_nominal.size());
        errors++;
      end
    end
    expect_declared("held after two retries", index, gen, opened, fall);
    close_gap(HoldChannel, index, met, closed);
    round++;

    // a loss already declared is reported under the hold
    regs.retry_limit = 4'd0;
    evt_ready = 1'b0;
    step(2);
    open_gap(HoldChannel, round, index, gen, opened);
    while (!u_dut.loss_pend_q[index] && cycle < opened + PeerWait + 20) step(1);
    hold[HoldChannel] = 1'b1;
    step(4);
    evt_ready = 1'b1;
    step(8);
    if (count_after(losses, index, gen, opened) != 1) begin
      $error("tb_gap_mgr: declared loss not reported under the hold");
      errors++;
    end
    hold[HoldChannel] = 1'b0;
    close_gap(HoldChannel, index, met, closed);
    round++;

    // a full table under the hold: the eviction goes on, and every gap whose
    // deadline passed is declared in the cycle the hold falls
    hold[FullChannel] = 1'b1;
    while (full_index.size() < Cfg.GapEntries) begin
      open_gap(FullChannel, round, index, gen, opened, 2, 0, 64'd100000 + 10 * full_index.size(), 3,
               full_index.size() != 0);
      full_index.push_back(index);
      full_gen.push_back(gen);
      round++;
    end
    step(PeerWait + 8);
    if (free_valid) begin
      $error("tb_gap_mgr: table not full with %0d gaps", full_index.size());
      errors++;
    end
    opened = cycle;
    evict_req = 1'b1;
    while (!(evt_valid && evt.kind == GAP_EVT_EVICT) && cycle < opened + 40) step(1);
    if (evt_valid && evt.kind == GAP_EVT_EVICT && int'(evt.channel) == FullChannel) begin
      hold_evicted++;
      index = int'(evt.index);
      step(1);
      evict_req  = 1'b0;
      op_valid   = 1'b1;
      op         = '0;
      op.op      = GAP_OP_LOST;
      op.index   = IdxW'(index);
      op.channel = ChanW'(FullChannel);
      step(1);
      op_valid = 1'b0;
      op       = '0;
    end else begin
      $error("tb_gap_mgr: no eviction of the held channel within 40 cycles");
      errors++;
    end
    evict_req = 1'b0;
    step(HoldPast);
    hold[FullChannel] = 1'b0;
    fall = cycle;
    step(2 * Cfg.GapEntries * (ReportHold + 2));
    foreach (full_index[k]) begin
      if (full_index[k] == index) continue;
      if (declared_at(
              full_index[k], full_gen[k], fall
          ) == fall && declares_of(
              full_index[k], full_gen[k], opened
          ) == 1 && count_after(
              losses, full_index[k], full_gen[k], fall
          ) == 1) begin
        hold_released++;
      end
    end
    if (hold_released != Cfg.GapEntries - 1) begin
      $error("tb_gap_mgr: %0d of %0d held gaps declared at the fall and reported", hold_released,
             Cfg.GapEntries - 1);
      errors++;
    end
    close_all();
  endtask

  // MAIN
  initial begin
    regs            = '0;
    lookup          = '0;
    lookup_by_index = 1'b0;
    lookup_index    = '0;
    op_valid        = 1'b0;
    op              = '0;
    op_link         = '0;
    evt_ready       = 1'b1;
    req_ready       = 1'b1;
    range_valid     = 1'b0;
    range_req       = '0;
    hold            = '0;
    evict_req       = 1'b0;
    step(4);
    rst_n = 1'b1;
    step(4);

    run_meet(MEET_WAIT_REQUEST);
    run_meet(MEET_WAIT_LOSS);
    run_meet(MEET_RETRY);
    run_meet(MEET_LAST);
    run_writes();
    run_report();
    run_range();
    run_hold();

    for (int k = 0; k < 4; k++) begin
      meet_e kind;
      kind = meet_e'(k);
      if (met_count[k] == 0) begin
        $error("tb_gap_mgr: %s: no round met the timer", kind.name());
        errors++;
      end
    end
    if (errors == 0) begin
      $display("PASS tb_gap_mgr rounds %0d met %0d %0d %0d %0d requests %0d losses %0d", round,
               met_count[0], met_count[1], met_count[2], met_count[3], requests.size(),
               losses.size());
      $display("MEASURE gap_mgr peer_wait_write request delays %0d %0d %0d (waits held: %0d %0d)",
               write_seen[0], write_seen[1], write_seen[2], delay_held[0], delay_held[1]);
      $display(
          "MEASURE gap_mgr report_order high entry reported %0d cycles after its loss, %0d events ahead, each held %0d cycles",
          high_report_wait, high_report_ahead, ReportHold);
      $display(
          "MEASURE gap_mgr reports followed %0d, most events ahead %0d, longest wait %0d cycles",
          reports_followed, report_max_ahead, report_max_wait);
      $display(
          "MEASURE gap_mgr hold declared %0d cycles after the fall (%0d with no hold), %0d evicted and %0d released under a hold",
          hold_late, hold_nominal, hold_evicted, hold_released);
    end else begin
      $error("tb_gap_mgr: %0d errors", errors);
    end
    $finish;
  end

endmodule

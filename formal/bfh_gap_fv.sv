// Proof top of the gap manager: gap_mgr with a free operation stream that keeps to its rules.
module bfh_gap_fv
  import bfh_small_pkg::*;
#(
    // Cycles with marker room that the sequencing core may leave a raised
    // event untaken: its low-priority wait A + 6E + 30 at this size
    parameter int unsigned EvtWait = 16 + 6 * Cfg.GapEntries + 30
) (
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic        [bfh_pkg::TimeW-1:0] time_i,
    input bfh_regs_t                        regs_i,
    input logic        [  Cfg.Channels-1:0] stale_a_i,
    input logic        [  Cfg.Channels-1:0] stale_b_i,
    input logic        [  Cfg.Channels-1:0] hold_i,
    input gap_lookup_t                      lookup_i,
    input logic                             lookup_by_index_i,
    input logic        [       GapIdxW-1:0] lookup_index_i,
    input logic        [       GapIdxW-1:0] read_index_i,
    input logic                             op_valid_i,
    input gap_op_t                          op_i,
    input logic        [       GapIdxW-1:0] op_link_i,
    input logic                             evict_req_i,
    input logic                             evt_ready_i,
    input logic                             room_i,
    input logic                             watch_open_i,
    input logic                             watch_split_i,
    input logic                             req_ready_i,
    input logic                             range_valid_i,
    input retx_read_t                       range_req_i
);

  import bfh_pkg::DeadlineW;
  import bfh_pkg::GAP_FREE;
  import bfh_pkg::GAP_WAIT_PEER;
  import bfh_pkg::GAP_REQUESTED;
  import bfh_pkg::GAP_OP_OPEN;
  import bfh_pkg::GAP_OP_LO;
  import bfh_pkg::GAP_OP_HI;
  import bfh_pkg::GAP_OP_SPLIT;
  import bfh_pkg::GAP_OP_CLOSE;
  import bfh_pkg::GAP_OP_LOST;
  import bfh_pkg::GAP_OP_FLUSH;
  import bfh_pkg::GAP_EVT_LOST;
  import bfh_pkg::GAP_EVT_EVICT;
  import bfh_pkg::LINE_B;

  localparam int unsigned Channels = Cfg.Channels;
  localparam int unsigned Entries = Cfg.GapEntries;
  localparam int unsigned LimitW = 4;
  localparam int unsigned CountW = $clog2(Entries + 1);
  // Time advances by less than 2^TimeStepW units a cycle.
  localparam int unsigned TimeStepW = 24;
  // The bound P + I * (2^L - 1) fits in WideW bits.
  localparam int unsigned WideW = DeadlineW + (1 << LimitW);
  localparam int unsigned BoundW = 30;
  localparam int unsigned Bias = 1 << TimeStepW;
  localparam int unsigned LateW = 6;
  localparam int unsigned ReportW = 10;
  // Cycles in which the watched gap's declaration may be held in all
  localparam int unsigned HoldMax = 16;
  localparam int unsigned HoldW = $clog2(HoldMax + 1);

  // DESIGN
  gap_hit_t                   hit;
  logic         [   GenW-1:0] hit_gen;
  logic         [  ChanW-1:0] hit_channel;
  logic                       hit_next_valid;
  logic         [GapIdxW-1:0] hit_next;
  gap_hit_t                   read;
  logic                       free_valid;
  logic         [GapIdxW-1:0] free_index;
  logic                       evt_valid;
  gap_evt_t                   evt;
  logic                       gap_full;
  logic                       req_valid;
  retx_req_t                  req;
  logic                       cancel_valid;
  retx_cancel_t               cancel;
  retx_range_t                range;

  bfh_gap_mgr #(
      .Cfg     (Cfg),
      .regs_t  (bfh_regs_t),
      .lookup_t(gap_lookup_t),
      .hit_t   (gap_hit_t),
      .op_t    (gap_op_t),
      .evt_t   (gap_evt_t),
      .req_t   (retx_req_t),
      .cancel_t(retx_cancel_t),
      .read_t  (retx_read_t),
      .range_t (retx_range_t)
  ) u_gap (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .time_i           (time_i),
      .regs_i           (regs_i),
      .line_stale_i     ({stale_b_i, stale_a_i}),
      .lookup_i         (lookup_i),
      .lookup_by_index_i(lookup_by_index_i),
      .lookup_index_i   (lookup_index_i),
      .hit_o            (hit),
      .hit_gen_o        (hit_gen),
      .hit_channel_o    (hit_channel),
      .hit_next_valid_o (hit_next_valid),
      .hit_next_index_o (hit_next),
      .read_index_i     (read_index_i),
      .read_o           (read),
      .op_valid_i       (op_valid_i),
      .op_i             (op_i),
      .op_link_i        (op_link_i),
      .free_valid_o     (free_valid),
      .free_index_o     (free_index),
      .evict_req_i      (evict_req_i),
      .gap_hold_i       (hold_i),
      .evt_valid_o      (evt_valid),
      .evt_ready_i      (evt_ready_i),
      .evt_o            (evt),
      .gap_full_o       (gap_full),
      .req_valid_o      (req_valid),
      .req_ready_i      (req_ready_i),
      .req_o            (req),
      .cancel_valid_o   (cancel_valid),
      .cancel_o         (cancel),
      .range_valid_i    (range_valid_i),
      .range_req_i      (range_req_i),
      .range_o          (range)
  );

  // ENVIRONMENT
  logic                      started_q = 1'b0;  // first cycle out of reset or later
  logic                      settled_q = 1'b0;  // second cycle out of reset or later
  bfh_regs_t                 regs_q;
  logic      [DeadlineW-1:0] time_q;
  logic      [DeadlineW-1:0] now;
  logic      [DeadlineW-1:0] time_step;
  logic                      on_entry;
  logic                      alloc;
  logic                      open_now;
  logic                      split_now;
  logic                      free_valid_q;
  logic      [  GapIdxW-1:0] free_index_q;
  logic      [  Entries-1:0] last_vec;
  logic      [  ReportW-1:0] evt_stall_q;

  always_ff @(posedge clk_i) begin
    started_q    <= 1'b1;
    settled_q    <= started_q;
    regs_q       <= regs_i;
    time_q       <= now;
    free_valid_q <= free_valid;
    free_index_q <= free_index;
  end

  // gap_mgr reads only the low word of the time
  assign now = time_i[DeadlineW-1:0];
  assign time_step = now - time_q;
  assign on_entry = op_i.op == GAP_OP_LO || op_i.op == GAP_OP_HI || op_i.op == GAP_OP_CLOSE ||
      op_i.op == GAP_OP_LOST;
  assign alloc = op_i.op == GAP_OP_OPEN || op_i.op == GAP_OP_SPLIT;
  assign open_now = op_valid_i && op_i.op == GAP_OP_OPEN;
  assign split_now = op_valid_i && op_i.op == GAP_OP_SPLIT;

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      last_vec[i] = u_gap.entry_q[i].state != GAP_FREE && u_gap.entry_q[i].channel == op_i.channel &&
          !u_gap.entry_q[i].next_valid;
    end
  end

  // Cycles with marker room in which a raised event waits untaken
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_stall_q <= '0;
    end else if (!evt_valid || evt_ready_i) begin
      evt_stall_q <= '0;
    end else if (room_i) begin
      evt_stall_q <= evt_stall_q + 1'b1;
    end
  end

  always @(posedge clk_i) begin
    // One reset at the start, so every state is reached from reset.
    if (started_q) begin
      assume (rst_ni);
    end else begin
      assume (!rst_ni);
    end

    // A gap operation leaves seq_arb from a register behind its decision
    // stage, so none comes in the first cycle out of reset, while the peer
    // wait sum of gap_mgr still holds its reset value.
    if (!settled_q) begin
      assume (!op_valid_i);
    end

    // Operations keep to the rules seq_arb follows: a new entry is the one
    // offered in the cycle before, an update names a live entry of its channel, and an open
    // agrees with the channel's entries on whether it is the lowest.
    if (op_valid_i) begin
      assume (op_i.op <= GAP_OP_FLUSH);
      if (alloc) begin
        assume (free_valid_q && op_i.index == free_index_q);
      end
      if (on_entry) begin
        assume (u_gap.entry_q[op_i.index].state != GAP_FREE);
        assume (u_gap.entry_q[op_i.index].channel == op_i.channel);
      end
      if (op_i.op == GAP_OP_SPLIT) begin
        assume (u_gap.entry_q[op_link_i].state != GAP_FREE && op_link_i != op_i.index);
        assume (u_gap.entry_q[op_link_i].channel == op_i.channel);
      end
      if (op_i.op == GAP_OP_OPEN) begin
        assume ((|last_vec) == !op_i.cell_none);
      end
    end

    // The time runs forward by less than 2^TimeStepW units a cycle. Every
    // register is free and may change in any cycle.
    if (started_q) begin
      assume (time_step < DeadlineW'(1 << TimeStepW));
    end

    // The core takes a raised event within its low-priority wait.
    assume (evt_stall_q <= ReportW'(EvtWait));
  end

  // TIMERS
  // One gap is watched, picked freely at its open and followed freely into
  // either part at each split, so every part of every gap is watched in some
  // run. The watch keeps the time of the open and the peer wait and interval
  // that the gap took then, and the largest retry limit seen since.
  logic watch_q;
  logic [GapIdxW-1:0] watch_index_q;
  logic [DeadlineW-1:0] open_q;
  logic [DeadlineW-1:0] peer_q;
  logic [DeadlineW-1:0] interval_q;
  logic [LimitW-1:0] limit_q;
  logic [WideW-1:0] pow_q;  // I * 2^r
  logic [WideW-1:0] stage_q;  // P + I * (2^r - 1)
  logic [WideW-1:0] offset_q;  // deadline less the time of the open, plus Bias
  logic reached_q;  // deadline passed in the cycle before
  logic [LateW-1:0] late_q;
  logic [HoldW-1:0] withheld_q;  // cycles its declaration was held
  logic watch_d;
  logic [GapIdxW-1:0] watch_index_d;
  logic [DeadlineW-1:0] open_d;
  logic [DeadlineW-1:0] peer_d;
  logic [DeadlineW-1:0] interval_d;
  logic [LimitW-1:0] limit_d;
  logic [WideW-1:0] pow_d;
  logic [WideW-1:0] stage_d;
  logic [WideW-1:0] offset_d;
  logic reached_d;
  logic [LateW-1:0] late_d;
  logic [HoldW-1:0] withheld_d;

  bfh_pkg::gap_state_e state;
  logic expired;
  logic wait_add;
  logic [LimitW-1:0] retries;
  logic [DeadlineW-1:0] step;
  logic due;
  logic stepping;
  logic losing;
  logic withheld;  // declaration due and held
  logic live;
  logic passed;  // current deadline passed, not in the peer wait cycle
  logic [DeadlineW-1:0] deadline;
  logic [DeadlineW-1:0] elapsed;  // time since the open
  logic signed [DeadlineW-1:0] offset;  // deadline less the time of the open
  logic signed [DeadlineW-1:0] behind;  // time less the deadline
  logic [LimitW-1:0] limit;
  logic [WideW-1:0] bound;
  logic [LateW-1:0] late;
  logic [LateW-1:0] late_max;
  logic peer_stale;

  assign peer_stale = (op_i.line == LINE_B) ? stale_a_i[op_i.channel] : stale_b_i[op_i.channel];

  assign state = u_gap.entry_q[watch_index_q].state;
  assign expired = u_gap.entry_q[watch_index_q].expired;
  assign wait_add = u_gap.entry_q[watch_index_q].wait_add;
  assign retries = u_gap.entry_q[watch_index_q].retries;
  assign step = u_gap.entry_q[watch_index_q].step;
  assign due = u_gap.due_q[watch_index_q];
  assign stepping = u_gap.step_vec[watch_index_q];
  assign losing = u_gap.lose_vec[watch_index_q];
  assign withheld = live && u_gap.declare_vec[watch_index_q] &&
      hold_i[u_gap.entry_q[watch_index_q].channel];
  assign live = watch_q && (state == GAP_WAIT_PEER || state == GAP_REQUESTED) && !expired;
  assign deadline = wait_add ? u_gap.wait_deadline_q : u_gap.entry_q[watch_index_q].deadline;
  assign elapsed = now - open_q;
  assign offset = deadline - open_q;
  assign behind = now - deadline;
  assign passed = live && !wait_add && !behind[DeadlineW-1];
  assign limit = (regs_i.retry_limit > limit_q) ? regs_i.retry_limit : limit_q;
  assign bound = WideW'(peer_q) + (WideW'(interval_q) << limit) - WideW'(interval_q);
  assign late_max = LateW'(2) * LateW'(limit) + LateW'(3);

  always_comb begin
    late = '0;
    if (live && WideW'(elapsed) >= bound && !withheld) begin
      late = (late_q == '1) ? late_q : late_q + 1'b1;
    end
  end

  // A step restarts the count of cycles past the deadline. Any other
  // allocation of the entry ends the watch.
  always_comb begin
    watch_d       = watch_q;
    watch_index_d = watch_index_q;
    open_d        = open_q;
    peer_d        = peer_q;
    interval_d    = interval_q;
    limit_d       = limit;
    pow_d         = pow_q;
    stage_d       = stage_q;
    offset_d      = offset_q;
    reached_d     = passed && !stepping;
    if (stepping) begin
      pow_d    = pow_q << 1;
      stage_d  = stage_q + pow_q;
      offset_d = offset_q + WideW'(step);
    end
    late_d = late;
    withheld_d = withheld ? withheld_q + 1'b1 : withheld_q;
    if (op_valid_i && alloc && op_i.index == watch_index_q) begin
      watch_d = 1'b0;
    end
    if (split_now && op_link_i == watch_index_q && watch_split_i) begin
      watch_index_d = op_i.index;
      watch_d       = watch_q;
    end
    if (open_now && watch_open_i) begin
      watch_d = 1'b1;
      watch_index_d = op_i.index;
      open_d = now;
      peer_d = peer_stale ? '0 : regs_q.peer_wait;
      interval_d = regs_i.retry_interval;
      limit_d = '0;
      pow_d = WideW'(regs_i.retry_interval);
      stage_d = peer_stale ? '0 : WideW'(regs_q.peer_wait);
      offset_d      = peer_stale ? WideW'(Bias) :
          WideW'(regs_q.peer_wait) + WideW'(Bias) - WideW'(time_step);
      reached_d = 1'b0;
      late_d = '0;
      withheld_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_q       <= 1'b0;
      watch_index_q <= '0;
      open_q        <= '0;
      peer_q        <= '0;
      interval_q    <= '0;
      limit_q       <= '0;
      pow_q         <= '0;
      stage_q       <= '0;
      offset_q      <= '0;
      reached_q     <= 1'b0;
      late_q        <= '0;
      withheld_q    <= '0;
    end else begin
      watch_q       <= watch_d;
      watch_index_q <= watch_index_d;
      open_q        <= open_d;
      peer_q        <= peer_d;
      interval_q    <= interval_d;
      limit_q       <= limit_d;
      pow_q         <= pow_d;
      stage_q       <= stage_d;
      offset_q      <= offset_d;
      reached_q     <= reached_d;
      late_q        <= late_d;
      withheld_q    <= withheld_d;
    end
  end

  // Timer range of the proof: while the watched gap is open, its P and I * 2^L
  // stay below 2^(BoundW - 1) time units, whatever limit it meets.
  always @(posedge clk_i) begin
    if (live) begin
      assume (WideW'(peer_q) < WideW'(1 << (BoundW - 1)) &&
          (WideW'(interval_q) << limit) < WideW'(1 << (BoundW - 1)));
    end
    if (watch_q) begin
      // A larger limit never gives a smaller bound. This holds for any
      // values and is proved on its own in the lemma task.
      lemma_shift :
      assume (retries > limit || (WideW'(interval_q) << retries) <= (WideW'(interval_q) << limit));
    end
    // The hold of the gap's channel is released before its declaration has
    // waited HoldMax cycles.
    if (withheld) begin
      assume (withheld_q < HoldW'(HoldMax));
    end
  end

  always @(posedge clk_i) begin
    if (settled_q) begin
      timer_now : assert (u_gap.now_q == time_q && u_gap.peer_wait_q == regs_q.peer_wait);
    end
    if (rst_ni) begin
      // Once P + I * (2^L - 1) has passed since the open, with L the largest
      // limit seen, the gap is filled or declared lost within 2L + 3 cycles
      // that are not held.
      loss_bound : assert (late <= late_max);

      timer_wait :
      assert (!(watch_q && wait_add) || (live && state == GAP_WAIT_PEER &&
          retries == '0 && step == interval_q && !due && open_q == time_q && !reached_q &&
          stage_q == WideW'(peer_q) && late_q == '0));
      timer_pow : assert (!live || pow_q == WideW'(interval_q) << retries);
      timer_offset : assert (!live || offset == DeadlineW'(offset_q - WideW'(Bias)));
      timer_range :
      assert (!live || (pow_q < WideW'(1 << (BoundW - 1)) && stage_q < WideW'(1 << BoundW)));
      timer_room : assert (!live || (offset_q <= stage_q + WideW'(Bias) && offset_q != '0));
      timer_stage : assert (!live || stage_q + WideW'(interval_q) == WideW'(peer_q) + pow_q);
      timer_step : assert (!live || WideW'(step) <= pow_q);
      timer_withheld : assert (withheld_q <= HoldW'(HoldMax));
      timer_retries :
      assert (!live || (retries <= limit_q && (state == GAP_WAIT_PEER) == (retries == '0)));
      deadline_behind :
      assert (!live || wait_add || behind < $signed(
          DeadlineW'((2 * retries + reached_q + 3 + withheld_q) << TimeStepW)
      ));
      deadline_due : assert (!(watch_q && reached_q) || due);
      deadline_early : assert (!(live && due) || !behind[DeadlineW-1]);
      deadline_elapsed :
      assert (!live ||
          elapsed < DeadlineW'(1 << BoundW) + DeadlineW'((40 + withheld_q) << TimeStepW));
      past_bound : assert (!(live && !wait_add && WideW'(elapsed) >= bound) || passed);
      deadline_passed : assert (!(reached_q && passed) || stepping || losing || withheld);
      late_count :
      assert (!live ||
          late <= LateW'(2) * LateW'(retries) + LateW'(passed) + LateW'(reached_q) + 1'b1);
    end
  end

  // LOSS REPORTS
  // A declared loss waits for its LOST event to be taken, counting cycles
  // with marker room. An event of an earlier use of the entry does not count.
  // Losses are taken round robin from the entry after the one taken last, and
  // after an eviction a pending loss goes next. Ahead of a waiting entry are
  // at most the event in the register, one event of each other entry and an
  // eviction before each of those and before its own, each taken within
  // EvtWait + 1 cycles with room, and one cycle may pass with the register
  // empty.
  localparam int unsigned ReportMax = (2 * Entries + 1) * (EvtWait + 1) + 1;
  localparam int unsigned CostW = ReportW + 1;

  logic [Entries-1:0] told_q;
  logic [Entries-1:0] told_d;
  logic [Entries-1:0] waiting;
  logic [Entries-1:0] own_held;  // its own event is in the register
  logic [ReportW-1:0] report_q                                                     [Entries];
  logic [ReportW-1:0] report_d                                                     [Entries];
  logic [  CostW-1:0] cost                                                         [Entries];
  logic               lost_taken;
  logic               evt_held;
  logic               lost_held;
  logic               evict_held;
  logic [  CostW-1:0] held_left;  // cycles with room the held event can still take
  logic [GapIdxW-1:0] start;

  assign lost_taken = evt_valid && evt_ready_i && evt.kind == GAP_EVT_LOST &&
      u_gap.entry_q[evt.index].gen == evt.gen;
  assign evt_held = u_gap.u_evt.evt_valid_q;
  assign lost_held = evt_held && u_gap.u_evt.evt_q.kind == GAP_EVT_LOST;
  assign start = u_gap.u_evt.u_loss.start_q;
  assign evict_held = evt_held && u_gap.u_evt.evt_q.kind == GAP_EVT_EVICT;
  assign held_left = evt_held ? CostW'(EvtWait + 1) - CostW'(evt_stall_q) : CostW'(!evt_held);

  always_comb begin
    // events that can still load before an entry's own, its own included
    logic [CostW-1:0] ahead;
    for (int i = 0; i < Entries; i++) begin
      waiting[i] = (u_gap.entry_q[i].state == GAP_WAIT_PEER ||
          u_gap.entry_q[i].state == GAP_REQUESTED) && u_gap.entry_q[i].expired && !told_q[i];
      own_held[i] = lost_held && u_gap.u_evt.evt_q.index == GapIdxW'(i) &&
          u_gap.u_evt.evt_q.gen == u_gap.entry_q[i].gen;
      ahead = CostW'(2) * (CostW'(GapIdxW'(GapIdxW'(i) - start)) + 1'b1) - CostW'(evict_held);
      cost[i] = held_left;
      if (!own_held[i]) begin
        cost[i] = cost[i] + CostW'(EvtWait + 1) * ahead;
      end
      told_d[i]   = told_q[i] || (lost_taken && evt.index == GapIdxW'(i));
      report_d[i] = '0;
      if (waiting[i]) begin
        report_d[i] = (room_i && report_q[i] != '1) ? report_q[i] + 1'b1 : report_q[i];
      end
    end
    if (op_valid_i && alloc) begin
      told_d[op_i.index]   = 1'b0;
      report_d[op_i.index] = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      told_q <= '0;
      for (int i = 0; i < Entries; i++) begin
        report_q[i] <= '0;
      end
    end else begin
      told_q <= told_d;
      for (int i = 0; i < Entries; i++) begin
        report_q[i] <= report_d[i];
      end
    end
  end

  // An eviction that the table asks for waits for at most the event in the
  // register, or for the rest of the wait after an earlier eviction and one
  // report loaded meanwhile. Cycles with room are counted while it is asked
  // for and no eviction is held.
  localparam int unsigned EvictMax = 2 * (EvtWait + 1) + 5;

  logic               evict_asked;
  logic [ReportW-1:0] evict_stall_q;
  logic [  CostW-1:0] evict_rest;  // the rest of the timer and one report, or the held event

  assign evict_asked = evict_req_i && !free_valid && u_gap.u_evt.cand_valid_q && !evict_held;
  assign evict_rest = (u_gap.u_evt.evict_wait_q != '0) ?
      CostW'(u_gap.u_evt.evict_wait_q) + CostW'(EvtWait + 2) : held_left;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evict_stall_q <= '0;
    end else if (!evict_asked) begin
      evict_stall_q <= '0;
    end else if (room_i && evict_stall_q != '1) begin
      evict_stall_q <= evict_stall_q + 1'b1;
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      report_evict_wait : assert (evict_stall_q <= ReportW'(EvictMax));
      report_evict_timer : assert (u_gap.u_evt.evict_wait_q <= 3'd5);
      report_evict_cost :
      assert (!evict_asked || CostW'(evict_stall_q) + evict_rest <= CostW'(EvictMax));
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      report_start : assert (!lost_held || start == u_gap.u_evt.evt_q.index + 1'b1);
      report_evict :
      assert (!(evt_held && u_gap.u_evt.evt_q.kind == GAP_EVT_EVICT) ||
          u_gap.u_evt.evict_wait_q != '0);
    end
  end

  for (genvar i = 0; i < Entries; i++) begin : g_report
    always @(posedge clk_i) begin
      if (rst_ni) begin
        report_bound : assert (report_q[i] <= ReportW'(ReportMax));
        report_held : assert (!waiting[i] || u_gap.loss_pend_q[i] || own_held[i]);
        report_cost : assert (!waiting[i] || CostW'(report_q[i]) + cost[i] <= CostW'(ReportMax));
      end
    end
  end

  // COVERS
  // The environment admits gaps that retry and then are declared lost, at
  // the bound of the property and with timers of more than zero.
  always @(posedge clk_i) begin
    if (rst_ni) begin
      cover_retried_loss :
      cover (losing && retries == 4'd2 && peer_q != '0 && interval_q != '0 && time_step != '0);
      cover_split_requested :
      cover (split_now && watch_split_i && op_link_i == watch_index_q && state == GAP_REQUESTED);
      cover_late_max : cover (live && late == late_max && limit != '0);
      cover_lost_taken : cover (lost_taken);
      cover_held_loss : cover (losing && withheld_q != '0 && peer_q != '0);
    end
  end

  // GAP TABLE
  // Each channel's entries form one chain. The rank of an entry is its
  // place in the chain, counted from the channel's lowest entry.
  localparam int unsigned RankW = $clog2(Entries);

  logic [  RankW-1:0] rank_q     [ Entries];
  logic [  RankW-1:0] rank_d     [ Entries];
  logic [Entries-1:0] used;
  logic [ CountW-1:0] used_count [Channels];
  logic [ CountW-1:0] first_count[Channels];
  logic [ CountW-1:0] op_count;

  always_comb begin
    for (int c = 0; c < Channels; c++) begin
      used_count[c]  = '0;
      first_count[c] = '0;
    end
    for (int i = 0; i < Entries; i++) begin
      used[i] = u_gap.entry_q[i].state != GAP_FREE;
      if (used[i]) begin
        used_count[u_gap.entry_q[i].channel] = used_count[u_gap.entry_q[i].channel] + 1'b1;
        if (u_gap.entry_q[i].first) begin
          first_count[u_gap.entry_q[i].channel] = first_count[u_gap.entry_q[i].channel] + 1'b1;
        end
      end
    end
    op_count = used_count[op_i.channel];
  end

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      rank_d[i] = rank_q[i];
    end
    if (op_valid_i) begin
      unique case (op_i.op)
        GAP_OP_OPEN: begin
          rank_d[op_i.index] = op_i.cell_none ? '0 : RankW'(op_count);
        end
        GAP_OP_SPLIT: begin
          for (int i = 0; i < Entries; i++) begin
            if (used[i] && u_gap.entry_q[i].channel == op_i.channel && rank_q[i] > rank_q[op_link_i])
            begin
              rank_d[i] = rank_q[i] + 1'b1;
            end
          end
          rank_d[op_i.index] = rank_q[op_link_i] + 1'b1;
        end
        GAP_OP_CLOSE: begin
          for (int i = 0; i < Entries; i++) begin
            if (used[i] && u_gap.entry_q[i].channel == op_i.channel &&
                rank_q[i] > rank_q[op_i.index]) begin
              rank_d[i] = rank_q[i] - 1'b1;
            end
          end
        end
        default: begin
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < Entries; i++) begin
        rank_q[i] <= '0;
      end
    end else begin
      for (int i = 0; i < Entries; i++) begin
        rank_q[i] <= rank_d[i];
      end
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      table_offer :
      assert (!free_valid || (u_gap.entry_q[free_index].state == GAP_FREE &&
          !u_gap.cancel_pend_q[free_index]));
      table_pick_low :
      assert (!u_gap.u_free.free_low_valid_q ||
          (u_gap.entry_q[u_gap.u_free.free_low_q].state == GAP_FREE &&
          !u_gap.cancel_pend_q[u_gap.u_free.free_low_q] && !u_gap.due_q[u_gap.u_free.free_low_q]));
      table_pick_high :
      assert (!u_gap.u_free.free_high_valid_q ||
          (u_gap.entry_q[u_gap.u_free.free_high_q].state == GAP_FREE &&
          !u_gap.cancel_pend_q[u_gap.u_free.free_high_q] &&
          !u_gap.due_q[u_gap.u_free.free_high_q] &&
          u_gap.u_free.free_high_q != u_gap.u_free.free_low_q));
      table_alloc :
      assert (!(op_valid_i && alloc) ||
          (u_gap.entry_q[op_i.index].state == GAP_FREE && !u_gap.due_q[op_i.index]));
      table_offer_again : assert (!(op_valid_i && alloc && free_valid) || free_index != op_i.index);
      if (started_q) begin
        table_offered : assert (u_gap.u_free.offered_q == free_index_q);
        table_offer_held :
        assert (!free_valid_q || (u_gap.entry_q[free_index_q].state == GAP_FREE &&
            !u_gap.cancel_pend_q[free_index_q] && !u_gap.due_q[free_index_q]));
      end
    end
  end

  for (genvar c = 0; c < Channels; c++) begin : g_channel
    always @(posedge clk_i) begin
      if (rst_ni) begin
        table_count : assert (u_gap.u_evt.chan_count_q[c] == used_count[c]);
        table_first_one : assert (first_count[c] == CountW'(used_count[c] != '0));
      end
    end
  end

  for (genvar i = 0; i < Entries; i++) begin : g_entry
    logic [  ChanW-1:0] channel;
    logic [GapIdxW-1:0] next;
    logic [GapIdxW-1:0] prev;

    assign channel = u_gap.entry_q[i].channel;
    assign next = u_gap.entry_q[i].next;
    assign prev = u_gap.entry_q[i].prev;

    for (genvar j = i + 1; j < Entries; j++) begin : g_other
      always @(posedge clk_i) begin
        if (rst_ni && used[i]) begin
          table_distinct :
          assert (!used[j] || u_gap.entry_q[j].channel != channel || rank_q[j] != rank_q[i]);
        end
      end
    end

    always @(posedge clk_i) begin
      if (rst_ni && used[i]) begin
        table_next :
        assert (!u_gap.entry_q[i].next_valid || (used[next] &&
            u_gap.entry_q[next].prev_valid && u_gap.entry_q[next].prev == GapIdxW'(i) &&
            u_gap.entry_q[next].channel == channel && rank_q[next] == rank_q[i] + 1'b1));
        table_prev :
        assert (!u_gap.entry_q[i].prev_valid || (used[prev] &&
            u_gap.entry_q[prev].next_valid && u_gap.entry_q[prev].next == GapIdxW'(i) &&
            u_gap.entry_q[prev].channel == channel));
        table_first :
        assert (u_gap.entry_q[i].first == !u_gap.entry_q[i].prev_valid &&
            u_gap.entry_q[i].first == (rank_q[i] == '0));
        table_rank :
        assert (CountW'(rank_q[i]) < used_count[channel] &&
            u_gap.entry_q[i].next_valid == (CountW'(rank_q[i]) + 1'b1 != used_count[channel]));
      end
      if (rst_ni && !used[i]) begin
        table_idle : assert (!u_gap.entry_q[i].wait_add);
      end
      if (rst_ni) begin
        table_cancel :
        assert (!u_gap.cancel_pend_q[i] || u_gap.entry_q[i].state == GAP_FREE ||
            u_gap.entry_q[i].state == bfh_pkg::GAP_LOST);
      end
    end
  end

endmodule

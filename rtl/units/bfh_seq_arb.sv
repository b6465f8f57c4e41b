// Per-channel sequencing pipeline, the only writer of sequencing state.
module bfh_seq_arb #(
    parameter bfh_pkg::bfh_cfg_t Cfg         = bfh_pkg::BfhCfgEnc,
    parameter type               verdict_t   = bfh_pkg::arb_verdict_t,
    parameter type               disp_t      = bfh_pkg::disp_t,
    parameter type               list_op_t   = bfh_pkg::list_op_t,
    parameter type               lookup_t    = bfh_pkg::gap_lookup_t,
    parameter type               hit_t       = bfh_pkg::gap_hit_t,
    parameter type               gap_op_t    = bfh_pkg::gap_op_t,
    parameter type               gap_evt_t   = bfh_pkg::gap_evt_t,
    parameter type               cnt_evt_t   = bfh_pkg::chan_cnt_evt_t,
    parameter type               lerr_evt_t  = bfh_pkg::line_err_evt_t,
    parameter type               regs_t      = bfh_pkg::bfh_regs_t,
    // verdict reports may come a cycle ahead of their pass bit
    parameter bit                EarlyReport = 1'b0
) (
    input  logic                                                          clk_i,
    input  logic                                                          rst_ni,
    // Only the low 32 bits of time and some of the registers are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic           [        bfh_pkg::TimeW-1:0]                   time_i,
    input  regs_t                                                         regs_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // verdicts, line A first in a tie
    input  logic                                                          verdict_a_valid_i,
    output logic                                                          verdict_a_ready_o,
    input  verdict_t                                                      verdict_a_i,
    input  logic                                                          verdict_a_early_i,
    input  logic                                                          verdict_a_late_pass_i,
    input  logic                                                          verdict_b_valid_i,
    output logic                                                          verdict_b_ready_o,
    input  verdict_t                                                      verdict_b_i,
    input  logic                                                          verdict_b_early_i,
    input  logic                                                          verdict_b_late_pass_i,
    // other events
    input  logic                                                          gap_evt_valid_i,
    output logic                                                          gap_evt_ready_o,
    input  gap_evt_t                                                      gap_evt_i,
    input  logic                                                          exhaust_valid_i,
    input  logic                                                          drain_room_i,
    output logic                                                          exhaust_ready_o,
    input  logic                                                          flush_valid_i,
    output logic                                                          flush_ready_o,
    input  logic           [  $clog2(Cfg.Channels)-1:0]                   flush_channel_i,
    input  logic                                                          drain_done_valid_i,
    input  logic           [  $clog2(Cfg.Channels)-1:0]                   drain_done_channel_i,
    // reorder allocator
    input  logic                                                          alloc_valid_i,
    input  logic           [     $clog2(Cfg.Cells)-1:0]                   alloc_handle_i,
    output logic                                                          alloc_pop_o,
    input  logic           [                       1:0]                   cells_freed_i,
    // gap table
    input  logic                                                          gap_free_valid_i,
    input  logic           [$clog2(Cfg.GapEntries)-1:0]                   gap_free_index_i,
    output logic                                                          gap_evict_req_o,
    output lookup_t                                                       gap_lookup_o,
    output logic                                                          gap_lookup_by_index_o,
    output logic           [$clog2(Cfg.GapEntries)-1:0]                   gap_lookup_index_o,
    input  hit_t                                                          gap_hit_i,
    input  logic           [         bfh_pkg::GenW-1:0]                   gap_hit_gen_i,
    input  logic           [  $clog2(Cfg.Channels)-1:0]                   gap_hit_channel_i,
    input  logic                                                          gap_hit_next_valid_i,
    input  logic           [$clog2(Cfg.GapEntries)-1:0]                   gap_hit_next_index_i,
    output logic           [$clog2(Cfg.GapEntries)-1:0]                   gap_read_index_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input  hit_t                                                          gap_read_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                                          gap_op_valid_o,
    output gap_op_t                                                       gap_op_o,
    output logic           [$clog2(Cfg.GapEntries)-1:0]                   gap_op_link_o,
    // decisions
    output logic                                                          disp_a_valid_o,
    output disp_t                                                         disp_a_o,
    output logic                                                          disp_b_valid_o,
    output disp_t                                                         disp_b_o,
    output logic                                                          list_op_valid_o,
    output list_op_t                                                      list_op_o,
    // counters, interrupts and line state
    output logic                                                          cnt_valid_o,
    output cnt_evt_t                                                      cnt_o,
    output logic                                                          lerr_valid_o,
    output lerr_evt_t                                                     lerr_o,
    output logic                                                          reorder_full_o,
    output logic                                                          gap_lost_valid_o,
    output logic           [  $clog2(Cfg.Channels)-1:0]                   gap_lost_channel_o,
    output logic                                                          stale_set_valid_o,
    output bfh_pkg::line_e                                                stale_set_line_o,
    output logic           [  $clog2(Cfg.Channels)-1:0]                   stale_set_channel_o,
    output logic           [                       1:0][Cfg.Channels-1:0] line_stale_o
);

  import bfh_pkg::*;
  import bfh_seq_pkg::*;

  localparam int unsigned Channels = Cfg.Channels;
  localparam int unsigned ChanBits = $clog2(Channels);
  localparam int unsigned SeqBits = Cfg.SeqWidth;
  localparam int unsigned IdxBits = $clog2(Cfg.GapEntries);
  localparam int unsigned CellBits = $clog2(Cfg.Cells);
  localparam int unsigned CellCntBits = CellBits + 1;
  localparam int unsigned GapCntBits = IdxBits + 1;
  localparam int unsigned DrainBits = TicketW + 1;
  localparam int unsigned WideBits = (SeqBits > 17) ? SeqBits + 1 : 18;
  localparam int unsigned CellShift = $clog2(CellBytes);

  // STAGE RECORDS
  typedef struct packed {
    logic                   synced;
    logic [SeqBits-1:0]     next;
    logic [SeqBits-1:0]     highest;
    logic [CellBits-1:0]    tail;
    logic [CellCntBits-1:0] held;           // cells in the chain
    logic [CellCntBits-1:0] above;          // cells above the highest gap
    logic [GapCntBits-1:0]  gaps;
    logic [IdxBits-1:0]     low;            // lowest gap entry
    logic [TicketW-1:0]     ticket;
    logic                   hold_active;
    logic [SeqBits-1:0]     hold_next;
    logic [DeadlineW-1:0]   hold_deadline;
  } chan_state_t;

  typedef struct packed {
    logic                valid;
    follow_e             kind;
    logic [ChanBits-1:0] channel;
    logic                gap_valid;
    logic [IdxBits-1:0]  gap;
    logic [CellBits-1:0] handle;
    logic                reset;      // part of a session reset
    logic [SeqBits-1:0]  seq;        // session reset: the new packet
  } follow_t;

  typedef struct packed {
    logic     valid;
    verdict_t verdict;
  } park_t;

  typedef struct packed {
    logic                   valid;
    event_e                 kind;
    logic                   line_b;
    logic                   early;           // verdict pass bit arrives in the decision cycle
    verdict_t               verdict;
    gap_evt_t               evt;
    follow_t                follow;
    class_e                 cls;
    logic                   opens;
    logic [CellCntBits-1:0] cells;
    logic [ChanBits-1:0]    channel;
    logic [SeqBits-1:0]     seq;
    chan_state_t            state;
    hit_t                   hit;
    logic [GenW-1:0]        hit_gen;
    logic [ChanBits-1:0]    hit_channel;
    logic                   hit_next_valid;
    logic [IdxBits-1:0]     hit_next;
  } stage_t;

  chan_state_t chan_q[Channels];
  logic [DrainBits-1:0] drain_q[Channels];
  logic [CellCntBits-1:0] seg_q[Cfg.GapEntries];
  logic [CellCntBits-1:0] resv_q;
  stage_t s1_q;
  logic s2_gap_q;  // gap operation of the last decision in flight
  logic [ChanBits-1:0] s2_channel_q;
  follow_t follow_q;
  park_t park_a_q;
  park_t park_b_q;
  logic [DeadlineW-1:0] now;
  logic [DeadlineW-1:0] now_q;  // time of the previous cycle
  logic [DeadlineW-1:0] hold_end_q;  // hold-off deadline of a reset decided now

  assign now = time_i[DeadlineW-1:0];

  // Every time compare here uses the time of the previous cycle, and so
  // does the hold-off deadline, whose sum is then ready as a register.
  // Durations are kept because both ends of a compare move together.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q <= '0;
      hold_end_q <= '0;
    end else begin
      now_q <= now;
      hold_end_q <= now + regs_i.holdoff;
    end
  end

  function automatic logic reached(input logic [DeadlineW-1:0] time_now,
                                   input logic [DeadlineW-1:0] deadline);
    logic [DeadlineW-1:0] diff;
    diff = time_now - deadline;
    return !diff[DeadlineW-1];
  endfunction

  function automatic logic [CellCntBits-1:0] cells_of(input logic [LenW-1:0] text_bytes);
    logic [LenW:0] rounded;
    rounded = {1'b0, text_bytes} + (LenW + 1)'(CellBytes - 1);
    if (text_bytes == '0) return CellCntBits'(1);
    return CellCntBits'(rounded >> CellShift);
  endfunction

  // SELECT
  // Gap events, flushes and exhaustion requests rank below the verdicts. Each
  // has its own age, and once one has waited LowAgeLimit cycles every verdict
  // is held back until it is taken, so its channel leaves the pipeline and a
  // loss declaration cannot be held off by back-to-back verdicts.
  localparam int unsigned LowAgeLimit = 16;
  localparam int unsigned LowAgeBits = $clog2(LowAgeLimit + 1);
  localparam int unsigned LowSources = 3;

  // Follow-ups go first and never wait, and every other source waits while
  // its channel is in the decision stage or its gap operation is in flight.
  // Channel state is written at the end of the decision cycle, so only a
  // gap operation, which lands a cycle later, holds the channel past it.
  logic                   park_now;
  logic                   exhaust_ok;
  logic [   ChanBits-1:0] exhaust_channel;
  logic [CellCntBits-1:0] exhaust_cells;
  logic [            7:0] req;
  src_e                   grant;
  logic                   granted;
  logic                   low_urgent;
  logic [ LowSources-1:0] low_wait;
  logic [ LowSources-1:0] low_taken;
  logic [ LowSources-1:0] low_ripe;
  logic [ LowAgeBits-1:0] low_age_q       [LowSources];

  // Early reports, ignored unless the build uses them
  logic                   early_a;
  logic                   early_b;

  assign early_a = EarlyReport && verdict_a_early_i;
  assign early_b = EarlyReport && verdict_b_early_i;

  function automatic logic busy(input logic s1_valid, input logic [ChanBits-1:0] s1_channel,
                                input logic s2_valid, input logic [ChanBits-1:0] s2_channel,
                                input logic [ChanBits-1:0] channel);
    return (s1_valid && s1_channel == channel) || (s2_valid && s2_channel == channel);
  endfunction

  function automatic src_e pick(input logic [7:0] request);
    src_e winner;
    winner = SRC_FOLLOW;
    for (int i = 7; i >= 0; i--) begin
      if (request[i]) winner = src_e'(i);
    end
    return winner;
  endfunction

  // A verdict parked in this cycle holds its line's next verdict back. The
  // park decision comes late, so both grants are formed and it only picks one.
  logic [7:0] req_park;
  src_e       grant_keep;
  src_e       grant_park;

  always_comb begin
    req = '0;
    req[SRC_FOLLOW] = follow_q.valid;
    req[SRC_PARK_A] = park_a_q.valid && gap_free_valid_i &&
        !busy(s1_q.valid, s1_q.channel, s2_gap_q, s2_channel_q, park_a_q.verdict.channel);
    req[SRC_PARK_B] = park_b_q.valid && gap_free_valid_i &&
        !busy(s1_q.valid, s1_q.channel, s2_gap_q, s2_channel_q, park_b_q.verdict.channel);
    req[SRC_A] = verdict_a_valid_i && !park_a_q.valid &&
        !busy(s1_q.valid, s1_q.channel, s2_gap_q, s2_channel_q, verdict_a_i.channel);
    req[SRC_B] = verdict_b_valid_i && !park_b_q.valid &&
        !busy(s1_q.valid, s1_q.channel, s2_gap_q, s2_channel_q, verdict_b_i.channel);
    req[SRC_GAP] = gap_evt_valid_i &&
        !busy(s1_q.valid, s1_q.channel, s2_gap_q, s2_channel_q, gap_evt_i.channel);
    req[SRC_FLUSH] = flush_valid_i &&
        !busy(s1_q.valid, s1_q.channel, s2_gap_q, s2_channel_q, flush_channel_i);
    req[SRC_EXHAUST] = exhaust_valid_i && exhaust_ok &&
        !busy(s1_q.valid, s1_q.channel, s2_gap_q, s2_channel_q, exhaust_channel);

    // A full drain queue admits only the follow-ups of events already taken
    if (!drain_room_i) req[SRC_EXHAUST:SRC_PARK_A] = '0;
    if (low_urgent) req[SRC_B:SRC_PARK_A] = '0;

    req_park = req;
    if (s1_q.line_b) req_park[SRC_B] = 1'b0;
    else req_park[SRC_A] = 1'b0;

    grant_keep = pick(req);
    grant_park = pick(req_park);
  end

  assign grant = park_now ? grant_park : grant_keep;
  assign granted = park_now ? |req_park : |req;

  // LOW-PRIORITY AGES
  assign low_wait = {exhaust_valid_i && exhaust_ok, flush_valid_i, gap_evt_valid_i};
  assign low_taken = {
    granted && (grant == SRC_EXHAUST),
    granted && (grant == SRC_FLUSH),
    granted && (grant == SRC_GAP)
  };

  always_comb begin
    for (int i = 0; i < LowSources; i++) begin
      low_ripe[i] = low_wait[i] && (low_age_q[i] == LowAgeBits'(LowAgeLimit));
    end
  end

  assign low_urgent = |low_ripe;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < LowSources; i++) low_age_q[i] <= '0;
    end else begin
      for (int i = 0; i < LowSources; i++) begin
        if (!low_wait[i] || low_taken[i]) begin
          low_age_q[i] <= '0;
        end else if (low_age_q[i] != LowAgeBits'(LowAgeLimit)) begin
          low_age_q[i] <= low_age_q[i] + 1'b1;
        end
      end
    end
  end

  assign verdict_a_ready_o = granted && (grant == SRC_A);
  assign verdict_b_ready_o = granted && (grant == SRC_B);
  assign gap_evt_ready_o = granted && (grant == SRC_GAP);
  assign flush_ready_o = granted && (grant == SRC_FLUSH);
  assign exhaust_ready_o = granted && (grant == SRC_EXHAUST);

  // Channel with the most held cells, two cycles old
  logic [Channels-1:0][CellCntBits-1:0] held_flat;

  always_comb begin
    for (int c = 0; c < Channels; c++) begin
      held_flat[c] = chan_q[c].held;
    end
  end

  bfh_seq_argmax #(
      .Values(Channels),
      .Width (CellCntBits)
  ) u_fullest (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .value_i(held_flat),
      .index_o(exhaust_channel),
      .max_o  (exhaust_cells)
  );

  assign exhaust_ok = exhaust_cells != '0;

  // READ AND CLASSIFY
  // Each line's verdict is read and classified ahead of the grant, which
  // then only selects. A line's parked verdict goes before its port.
  verdict_t                      line_verdict [2];
  chan_state_t                   line_state   [2];
  class_e                        line_cls     [2];
  logic                          line_opens   [2];
  logic        [CellCntBits-1:0] line_cells   [2];
  logic        [    SeqBits-1:0] diff_next    [2];
  logic        [    SeqBits-1:0] diff_high    [2];
  logic        [    SeqBits-1:0] diff_old     [2];
  logic                          hold_live    [2];
  logic                          in_old_window[2];
  logic                          ahead_ok     [2];
  logic                          stale_ok     [2];
  logic                          after_next   [2];
  logic                          above_high   [2];
  logic                          use_b;
  stage_t                        s1_d;
  verdict_t                      sel_verdict;

  // Sequence difference as a parallel prefix subtractor. Synthesis builds a
  // ripple adder for a plain minus, which is too slow after the state read.
  function automatic logic [SeqBits-1:0] seq_minus(input logic [SeqBits-1:0] minuend,
                                                   input logic [SeqBits-1:0] subtrahend);
    logic [SeqBits-1:0] gen;
    logic [SeqBits-1:0] prop;
    logic [SeqBits-1:0] half;
    half = minuend ^ ~subtrahend;
    gen = minuend & ~subtrahend;
    prop = half;
    gen[0] = gen[0] | prop[0];  // carry in of the two's complement
    for (int span = 1; span < SeqBits; span = span * 2) begin
      for (int i = SeqBits - 1; i >= span; i--) begin
        gen[i]  = gen[i] | (prop[i] & gen[i-span]);
        prop[i] = prop[i] & prop[i-span];
      end
    end
    return half ^ {gen[SeqBits-2:0], 1'b1};
  endfunction

  // Sequence distance tests with W and Wb of up to 16 bits, for any SeqBits.
  // Past 16 bits the high part of the difference is tested alone, which keeps
  // a wide compare and a carry chain off the class decision.
  localparam int unsigned LowBits = 16;

  function automatic logic below_window(input logic [SeqBits-1:0] diff, input logic [15:0] window);
    if (SeqBits > LowBits) begin
      return ((diff >> LowBits) == '0) && (LowBits'(diff) < window);
    end
    return !diff[SeqBits-1] && (WideBits'(diff) < WideBits'(window));
  endfunction

  function automatic logic within_stale(input logic [SeqBits-1:0] diff,
                                        input logic [15:0] distance);
    logic [WideBits-1:0] sum;
    if (SeqBits > LowBits) begin
      return ((diff >> LowBits) == ('1 >> LowBits)) && (distance > ~LowBits'(diff));
    end
    sum = WideBits'(diff) + WideBits'(distance);
    return diff[SeqBits-1] && (sum >= (WideBits'(1) << SeqBits));
  endfunction

  assign line_verdict[0] = park_a_q.valid ? park_a_q.verdict : verdict_a_i;
  assign line_verdict[1] = park_b_q.valid ? park_b_q.verdict : verdict_b_i;

  always_comb begin
    for (int l = 0; l < 2; l++) begin
      line_state[l] = chan_q[line_verdict[l].channel];
      line_cells[l] = cells_of(line_verdict[l].text_bytes);

      diff_next[l] = seq_minus(line_verdict[l].seq, line_state[l].next);
      diff_high[l] = seq_minus(line_verdict[l].seq, line_state[l].highest);
      diff_old[l] = seq_minus(line_verdict[l].seq, line_state[l].hold_next);
      hold_live[l] = line_state[l].hold_active && !reached(now_q, line_state[l].hold_deadline);
      in_old_window[l] = below_window(diff_old[l], regs_i.window) ||
          within_stale(diff_old[l], regs_i.stale_dist);
      after_next[l] = !diff_next[l][SeqBits-1] && (diff_next[l] != '0);
      above_high[l] = !diff_high[l][SeqBits-1] && (diff_high[l] != '0);
      ahead_ok[l] = below_window(diff_next[l], regs_i.window);
      stale_ok[l] = within_stale(diff_next[l], regs_i.stale_dist);
      line_opens[l] = above_high[l] && (diff_high[l] != SeqBits'(1));

      if (!line_verdict[l].pass) begin
        line_cls[l] = CLS_FAIL;
      end else if (line_verdict[l].line != LINE_R && hold_live[l] && in_old_window[l]) begin
        line_cls[l] = CLS_HOLDOFF;
      end else if (!line_state[l].synced) begin
        line_cls[l] = (line_verdict[l].line == LINE_R) ? CLS_LATE : CLS_SYNC;
      end else if (diff_next[l] == '0) begin
        line_cls[l] = CLS_IN_ORDER;
      end else if (after_next[l] && !above_high[l]) begin
        line_cls[l] = CLS_INSIDE;
      end else if (line_verdict[l].line == LINE_R) begin
        line_cls[l] = CLS_LATE;
      end else if (after_next[l] && ahead_ok[l]) begin
        line_cls[l] = CLS_AHEAD;
      end else if (stale_ok[l]) begin
        line_cls[l] = CLS_STALE;
      end else if (!hold_live[l]) begin
        line_cls[l] = CLS_RESET;
      end else begin
        line_cls[l] = CLS_DROP;
      end
    end
  end

  // Class, cells and gap opening are only read for verdict events
  assign use_b = !((grant == SRC_PARK_A) || (grant == SRC_A));

  always_comb begin
    s1_d = '0;
    sel_verdict = (grant == SRC_PARK_A) ? park_a_q.verdict :
        (grant == SRC_PARK_B) ? park_b_q.verdict :
        (grant == SRC_A) ? verdict_a_i : verdict_b_i;
    s1_d.valid = granted;
    s1_d.line_b = (grant == SRC_PARK_B) || (grant == SRC_B);
    s1_d.early = ((grant == SRC_A) && early_a) || ((grant == SRC_B) && early_b);
    s1_d.verdict = sel_verdict;
    s1_d.evt = gap_evt_i;
    s1_d.follow = (grant == SRC_FOLLOW) ? follow_q : '0;
    unique case (grant)
      SRC_FOLLOW: begin
        s1_d.kind    = EV_FOLLOW;
        s1_d.channel = follow_q.channel;
        s1_d.seq     = follow_q.seq;
      end
      SRC_GAP: begin
        s1_d.kind    = EV_GAP;
        s1_d.channel = gap_evt_i.channel;
      end
      SRC_FLUSH: begin
        s1_d.kind    = EV_FLUSH;
        s1_d.channel = flush_channel_i;
      end
      SRC_EXHAUST: begin
        s1_d.kind    = EV_EXHAUST;
        s1_d.channel = exhaust_channel;
      end
      // Taken from the line candidates, which leaves one select after the grant
      default: begin
        s1_d.kind    = EV_VERDICT;
        s1_d.channel = use_b ? line_verdict[1].channel : line_verdict[0].channel;
        s1_d.seq     = use_b ? line_verdict[1].seq : line_verdict[0].seq;
      end
    endcase
    s1_d.state = chan_q[s1_d.channel];
    // The line results are merged by gates rather than a multiplexer, which
    // synthesis would otherwise move back in front of the shared logic.
    s1_d.cells = ({CellCntBits{!use_b}} & line_cells[0]) | ({CellCntBits{use_b}} & line_cells[1]);
    s1_d.cls = class_e
        '(({$bits(class_e) {!use_b}} & line_cls[0]) | ({$bits(class_e) {use_b}} & line_cls[1]));
    s1_d.opens = (!use_b && line_opens[0]) || (use_b && line_opens[1]);

    s1_d.hit = gap_hit_i;
    s1_d.hit_gen = gap_hit_gen_i;
    s1_d.hit_channel = gap_hit_channel_i;
    s1_d.hit_next_valid = gap_hit_next_valid_i;
    s1_d.hit_next = gap_hit_next_index_i;
  end

  // Gap lookup: by sequence for verdicts, by entry for everything else
  always_comb begin
    gap_lookup_o = '0;
    gap_lookup_o.valid = granted && !(grant == SRC_FLUSH) &&
        !(grant == SRC_FOLLOW && !follow_q.gap_valid);
    gap_lookup_o.channel = s1_d.channel;
    gap_lookup_o.seq = s1_d.seq;
    gap_lookup_by_index_o = (grant == SRC_FOLLOW) || (grant == SRC_GAP) || (grant == SRC_EXHAUST);
    gap_lookup_index_o = (grant == SRC_FOLLOW) ? follow_q.gap :
        (grant == SRC_GAP) ? gap_evt_i.index : chan_q[exhaust_channel].low;
  end

  // DECIDE
  logic                           late_pass;
  logic                           failed_early;
  logic                           park_now_raw;
  logic                           state_we_raw;
  logic                           disp_valid_d_raw;
  disp_t                          disp_d_raw;
  logic                           list_valid_d_raw;
  logic                           gap_valid_d_raw;
  logic        [ChanCounters-1:0] cnt_d_raw;
  logic        [  LineErrors-1:0] lerr_d_raw;
  logic                           lost_d_raw;
  logic                           full_d_raw;
  follow_t                        follow_d_raw;
  logic                           store_raw;
  logic                           drain_inc_raw;
  logic                           seg_we_raw;
  logic                           seen_valid_raw;
  chan_state_t                    state_d;
  logic                           state_we;
  logic                           disp_valid_d;
  disp_t                          disp_d;
  logic                           list_valid_d;
  list_op_t                       list_d;
  logic                           gap_valid_d;
  gap_op_t                        gap_d;
  logic        [     IdxBits-1:0] link_d;
  logic        [ChanCounters-1:0] cnt_d;
  logic        [  LineErrors-1:0] lerr_d;
  logic                           lost_d;
  logic                           full_d;
  follow_t                        follow_d;
  logic                           store;
  logic                           drain_inc;
  logic                           seg_we;
  logic        [     IdxBits-1:0] seg_index;
  logic        [ CellCntBits-1:0] seg_value;
  logic                           seen_valid;
  line_e                          line;

  assign gap_read_index_o = s1_q.hit_next;
  assign line = s1_q.verdict.line;

  bfh_seq_decide #(
      .Cfg      (Cfg),
      .stage_t  (stage_t),
      .state_t  (chan_state_t),
      .follow_t (follow_t),
      .hit_t    (hit_t),
      .disp_t   (disp_t),
      .list_op_t(list_op_t),
      .gap_op_t (gap_op_t)
  ) u_decide (
      .stage_i       (s1_q),
      .hold_end_i    (hold_end_q),
      .read_i        (gap_read_i),
      .resv_i        (resv_q),
      .alloc_valid_i (alloc_valid_i),
      .alloc_handle_i(alloc_handle_i),
      .free_valid_i  (gap_free_valid_i),
      .free_index_i  (gap_free_index_i),
      .drain_i       (drain_q[s1_q.channel]),
      .seg_hit_i     (seg_q[s1_q.hit.index]),
      .seg_next_i    (seg_q[s1_q.hit_next]),
      .park_o        (park_now_raw),
      .state_o       (state_d),
      .state_we_o    (state_we_raw),
      .disp_valid_o  (disp_valid_d_raw),
      .disp_o        (disp_d_raw),
      .list_valid_o  (list_valid_d_raw),
      .list_o        (list_d),
      .gap_valid_o   (gap_valid_d_raw),
      .gap_o         (gap_d),
      .link_o        (link_d),
      .cnt_o         (cnt_d_raw),
      .lerr_o        (lerr_d_raw),
      .lost_o        (lost_d_raw),
      .full_o        (full_d_raw),
      .follow_o      (follow_d_raw),
      .store_o       (store_raw),
      .drain_inc_o   (drain_inc_raw),
      .seg_we_o      (seg_we_raw),
      .seg_index_o   (seg_index),
      .seg_value_o   (seg_value),
      .seen_valid_o  (seen_valid_raw)
  );

  // An early verdict was classified as if it passed. When its pass bit
  // says otherwise, the decision becomes that of a failed verdict here at
  // the outputs, which keeps the late bit off the decision logic's inputs.
  assign late_pass = s1_q.line_b ? verdict_b_late_pass_i : verdict_a_late_pass_i;
  assign failed_early = s1_q.early && !late_pass;

  always_comb begin
    park_now     = park_now_raw && !failed_early;
    state_we     = state_we_raw && !failed_early;
    disp_valid_d = disp_valid_d_raw || failed_early;
    disp_d       = disp_d_raw;
    list_valid_d = list_valid_d_raw && !failed_early;
    gap_valid_d  = gap_valid_d_raw && !failed_early;
    cnt_d        = cnt_d_raw;
    lerr_d       = lerr_d_raw;
    lost_d       = lost_d_raw && !failed_early;
    full_d       = full_d_raw && !failed_early;
    follow_d     = follow_d_raw;
    store        = store_raw && !failed_early;
    drain_inc    = drain_inc_raw && !failed_early;
    seg_we       = seg_we_raw && !failed_early;
    seen_valid   = seen_valid_raw && !failed_early;
    if (failed_early) begin
      disp_d                = '0;
      disp_d.action         = DISP_DROP;
      cnt_d                 = '0;
      cnt_d[CNT_AUTH_FAIL]  = 1'b1;
      lerr_d                = '0;
      lerr_d[LERR_KEY_MISS] = s1_q.verdict.key_miss;
      follow_d              = '0;
    end
  end

  assign alloc_pop_o = store;

  // PIPELINE REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_q         <= '0;
      s2_gap_q     <= 1'b0;
      s2_channel_q <= '0;
      follow_q     <= '0;
      park_a_q     <= '0;
      park_b_q     <= '0;
    end else begin
      s1_q         <= s1_d;
      s2_gap_q     <= s1_q.valid && gap_valid_d;
      s2_channel_q <= s1_q.channel;
      follow_q     <= follow_d;
      if (granted && grant == SRC_PARK_A) begin
        park_a_q.valid <= 1'b0;
      end
      if (granted && grant == SRC_PARK_B) begin
        park_b_q.valid <= 1'b0;
      end
      if (park_now && !s1_q.line_b) begin
        park_a_q <= '{valid: 1'b1, verdict: s1_q.verdict};
      end
      if (park_now && s1_q.line_b) begin
        park_b_q <= '{valid: 1'b1, verdict: s1_q.verdict};
      end
    end
  end

  assign gap_evict_req_o = park_a_q.valid || park_b_q.valid;

  // CHANNEL STATE
  // Expired hold-offs are cleared by a sweep, so a deadline never ages past
  // the wrap-safe range of the compare.
  logic [ChanBits-1:0] hold_sweep_q;
  logic                hold_clear;

  assign hold_clear = chan_q[hold_sweep_q].hold_active && reached(
      now_q, chan_q[hold_sweep_q].hold_deadline
  ) && !(state_we && s1_q.channel == hold_sweep_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_sweep_q <= '0;
      for (int c = 0; c < Channels; c++) begin
        chan_q[c] <= '0;
      end
    end else begin
      hold_sweep_q <= hold_sweep_q + 1'b1;
      if (hold_clear) begin
        chan_q[hold_sweep_q].hold_active <= 1'b0;
      end
      if (state_we) begin
        chan_q[s1_q.channel] <= state_d;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < Channels; c++) begin
        drain_q[c] <= '0;
      end
    end else begin
      for (int c = 0; c < Channels; c++) begin
        drain_q[c] <= drain_q[c] + DrainBits'(drain_inc && s1_q.channel == ChanBits'(c)) -
            DrainBits'(drain_done_valid_i && drain_done_channel_i == ChanBits'(c));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < Cfg.GapEntries; i++) begin
        seg_q[i] <= '0;
      end
    end else if (seg_we) begin
      seg_q[seg_index] <= seg_value;
    end
  end

  // Cells not yet promised to a store
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resv_q <= CellCntBits'(Cfg.Cells);
    end else begin
      resv_q <= resv_q - (store ? s1_q.cells : '0) + CellCntBits'(cells_freed_i);
    end
  end

  // OUTPUT REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      disp_a_valid_o     <= 1'b0;
      disp_b_valid_o     <= 1'b0;
      disp_a_o           <= '0;
      disp_b_o           <= '0;
      list_op_valid_o    <= 1'b0;
      list_op_o          <= '0;
      gap_op_valid_o     <= 1'b0;
      gap_op_o           <= '0;
      gap_op_link_o      <= '0;
      cnt_valid_o        <= 1'b0;
      cnt_o              <= '0;
      lerr_valid_o       <= 1'b0;
      lerr_o             <= '0;
      reorder_full_o     <= 1'b0;
      gap_lost_valid_o   <= 1'b0;
      gap_lost_channel_o <= '0;
    end else begin
      disp_a_valid_o     <= disp_valid_d && !s1_q.line_b;
      disp_b_valid_o     <= disp_valid_d && s1_q.line_b;
      disp_a_o           <= disp_d;
      disp_b_o           <= disp_d;
      list_op_valid_o    <= list_valid_d;
      list_op_o          <= list_d;
      gap_op_valid_o     <= gap_valid_d;
      gap_op_o           <= gap_d;
      gap_op_link_o      <= link_d;
      cnt_valid_o        <= |cnt_d;
      cnt_o              <= '{channel: s1_q.channel, inc: cnt_d};
      lerr_valid_o       <= |lerr_d;
      lerr_o             <= '{line: line, inc: lerr_d};
      reorder_full_o     <= full_d;
      gap_lost_valid_o   <= lost_d;
      gap_lost_channel_o <= s1_q.channel;
    end
  end

  // LINE STALE
  logic                stale_line;
  logic [Channels-1:0] chan_active;

  always_comb begin
    for (int c = 0; c < Channels; c++) begin
      chan_active[c] = regs_i.chan_enable[c] && chan_q[c].synced;
    end
  end

  bfh_seq_stale #(
      .Channels(Channels)
  ) u_stale (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .now_i         (now_q),
      .timeout_i     (regs_i.stale_timeout),
      .active_i      (chan_active),
      .seen_valid_i  (seen_valid),
      .seen_line_i   (line == LINE_B),
      .seen_channel_i(s1_q.channel),
      .stale_o       (line_stale_o),
      .set_valid_o   (stale_set_valid_o),
      .set_line_o    (stale_line),
      .set_channel_o (stale_set_channel_o)
  );

  assign stale_set_line_o = stale_line ? LINE_B : LINE_A;

  // ASSERTIONS
`ifndef SYNTHESIS
  // One disposition per verdict, in order: each line has at most one verdict
  // between acceptance and decision.
  logic [1:0] open_a_q;
  logic [1:0] open_b_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_a_q <= '0;
      open_b_q <= '0;
    end else begin
      open_a_q <= open_a_q + 2'(verdict_a_valid_i && verdict_a_ready_o) - 2'(disp_a_valid_o);
      open_b_q <= open_b_q + 2'(verdict_b_valid_i && verdict_b_ready_o) - 2'(disp_b_valid_o);
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) open_a_q <= 2'd2 && open_b_q <= 2'd2)
  else $error("bfh_seq_arb: verdicts without disposition");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   disp_a_valid_o |-> open_a_q != '0 || $past(
      verdict_a_valid_i && verdict_a_ready_o
  ))
  else $error("bfh_seq_arb: disposition A without verdict");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   disp_b_valid_o |-> open_b_q != '0 || $past(
      verdict_b_valid_i && verdict_b_ready_o
  ))
  else $error("bfh_seq_arb: disposition B without verdict");

  // Line candidates against the plain arithmetic
  logic [1:0] line_valid;
  logic [WideBits-1:0] stale_sum;

  assign line_valid[0] = park_a_q.valid || verdict_a_valid_i;
  assign line_valid[1] = park_b_q.valid || verdict_b_valid_i;

  always_comb begin
    for (int l = 0; l < 2; l++) begin
      stale_sum = WideBits'(diff_next[l]) + WideBits'(regs_i.stale_dist);
      if (rst_ni && line_valid[l]) begin
        assert final (diff_next[l] == line_verdict[l].seq - line_state[l].next &&
                      diff_high[l] == line_verdict[l].seq - line_state[l].highest &&
                      diff_old[l] == line_verdict[l].seq - line_state[l].hold_next)
        else $error("bfh_seq_arb: sequence difference wrong");
        assert final (ahead_ok[l] == (!diff_next[l][SeqBits-1] &&
                                      WideBits'(diff_next[l]) < WideBits'(regs_i.window)))
        else $error("bfh_seq_arb: window test wrong");
        assert final (stale_ok[l] == (diff_next[l][SeqBits-1] &&
                                      stale_sum >= (WideBits'(1) << SeqBits)))
        else $error("bfh_seq_arb: stale distance test wrong");
      end
    end
  end

  logic [SeqBits-1:0] next_step;
  assign next_step = state_d.next - s1_q.state.next;

  // Within a session next only moves forward.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   state_we && s1_q.state.synced && state_d.synced &&
                   !(s1_q.kind == EV_FOLLOW && s1_q.follow.kind == FOLLOW_RESET) &&
                   !(s1_q.kind == EV_VERDICT && s1_q.cls == CLS_RESET) |-> !next_step[SeqBits-1])
  else $error("bfh_seq_arb: next moved backwards");
  // Pipeline and resources
  assert property (@(posedge clk_i) disable iff (!rst_ni) follow_q.valid |-> granted &&
                   grant == SRC_FOLLOW)
  else $error("bfh_seq_arb: follow-up not taken");
  assert property (@(posedge clk_i) disable iff (!rst_ni) resv_q <= CellCntBits'(Cfg.Cells))
  else $error("bfh_seq_arb: reservation above the cell count");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   drain_done_valid_i |-> drain_q[drain_done_channel_i] != '0 ||
                   (drain_inc && s1_q.channel == drain_done_channel_i))
  else $error("bfh_seq_arb: drain done without a pending record");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   verdict_a_valid_i && !verdict_a_ready_o && !early_a |=>
                   verdict_a_valid_i &&
                   $stable(
      verdict_a_i
  ))
  else $error("bfh_seq_arb: verdict A changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   verdict_b_valid_i && !verdict_b_ready_o && !early_b |=>
                   verdict_b_valid_i &&
                   $stable(
      verdict_b_i
  ))
  else $error("bfh_seq_arb: verdict B changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   gap_evt_valid_i && !gap_evt_ready_o |=> gap_evt_valid_i && $stable(
      gap_evt_i
  ))
  else $error("bfh_seq_arb: gap event changed while stalled");
`endif

endmodule

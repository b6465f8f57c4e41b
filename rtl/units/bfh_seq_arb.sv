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
    input  logic                                                             clk_i,
    input  logic                                                             rst_ni,
    // Only the low 33 bits of time and some of the registers are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic           [        bfh_pkg::TimeW-1:0]                      time_i,
    input  regs_t                                                            regs_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // verdicts, line A first in a tie
    input  logic                                                             verdict_a_valid_i,
    output logic                                                             verdict_a_ready_o,
    input  verdict_t                                                         verdict_a_i,
    input  logic                                                             verdict_a_early_i,
    input  logic                                                             verdict_a_late_pass_i,
    input  logic                                                             verdict_b_valid_i,
    output logic                                                             verdict_b_ready_o,
    input  verdict_t                                                         verdict_b_i,
    input  logic                                                             verdict_b_early_i,
    input  logic                                                             verdict_b_late_pass_i,
    // a verdict of each line is known, in line order, one a cycle at most
    input  logic           [                       1:0]                      verified_i,
    // other events
    input  logic                                                             gap_evt_valid_i,
    output logic                                                             gap_evt_ready_o,
    input  gap_evt_t                                                         gap_evt_i,
    input  logic                                                             exhaust_valid_i,
    input  logic                                                             drain_room_i,
    output logic                                                             exhaust_ready_o,
    input  logic                                                             flush_valid_i,
    output logic                                                             flush_ready_o,
    input  logic           [  $clog2(Cfg.Channels)-1:0]                      flush_channel_i,
    input  logic                                                             drain_done_valid_i,
    input  logic           [  $clog2(Cfg.Channels)-1:0]                      drain_done_channel_i,
    // reorder allocator
    input  logic                                                             alloc_valid_i,
    input  logic           [     $clog2(Cfg.Cells)-1:0]                      alloc_handle_i,
    output logic                                                             alloc_pop_o,
    input  logic           [                       1:0]                      cells_freed_i,
    // gap table
    input  logic                                                             gap_free_valid_i,
    input  logic           [$clog2(Cfg.GapEntries)-1:0]                      gap_free_index_i,
    output logic                                                             gap_evict_req_o,
    output lookup_t                                                          gap_lookup_o,
    output logic                                                             gap_lookup_by_index_o,
    output logic           [$clog2(Cfg.GapEntries)-1:0]                      gap_lookup_index_o,
    input  hit_t                                                             gap_hit_i,
    input  logic           [         bfh_pkg::GenW-1:0]                      gap_hit_gen_i,
    input  logic           [  $clog2(Cfg.Channels)-1:0]                      gap_hit_channel_i,
    input  logic                                                             gap_hit_next_valid_i,
    input  logic           [$clog2(Cfg.GapEntries)-1:0]                      gap_hit_next_index_i,
    output logic           [$clog2(Cfg.GapEntries)-1:0]                      gap_read_index_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input  hit_t                                                             gap_read_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                                             gap_op_valid_o,
    output gap_op_t                                                          gap_op_o,
    output logic           [$clog2(Cfg.GapEntries)-1:0]                      gap_op_link_o,
    // decisions
    output logic                                                             disp_a_valid_o,
    output disp_t                                                            disp_a_o,
    output logic                                                             disp_b_valid_o,
    output disp_t                                                            disp_b_o,
    output logic                                                             list_op_valid_o,
    output list_op_t                                                         list_op_o,
    // counters, interrupts and line state
    output logic                                                             cnt_valid_o,
    output cnt_evt_t                                                         cnt_o,
    output logic                                                             lerr_valid_o,
    output lerr_evt_t                                                        lerr_o,
    output logic                                                             reorder_full_o,
    output logic                                                             gap_lost_valid_o,
    output logic           [  $clog2(Cfg.Channels)-1:0]                      gap_lost_channel_o,
    output logic                                                             stale_set_valid_o,
    output bfh_pkg::line_e                                                   stale_set_line_o,
    output logic           [  $clog2(Cfg.Channels)-1:0]                      stale_set_channel_o,
    output logic           [                       1:0][   Cfg.Channels-1:0] line_stale_o,
    // Packets whose verdicts are parked, which the verdict buffers do not
    // preload, and channels with parked verdicts, whose gaps the gap table
    // does not declare lost meanwhile
    output logic           [                       1:0][Cfg.HoldPackets-1:0] parked_o,
    output logic           [          Cfg.Channels-1:0]                      gap_hold_o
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
  localparam int unsigned EntryBits = park_entry_bits(Cfg.HoldPackets);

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
    logic                   valid;
    follow_e                kind;
    logic [ChanBits-1:0]    channel;
    logic                   gap_valid;
    logic [IdxBits-1:0]     gap;
    logic [CellBits-1:0]    handle;
    logic                   reset;      // part of a session reset
    logic [SeqBits-1:0]     seq;        // session reset: the new packet
    logic [CellCntBits-1:0] cells;      // RUN: cells of the packet
    logic                   beside;     // one step, beside the slot's release
  } follow_t;

  typedef struct packed {
    logic                   valid;
    event_e                 kind;
    logic                   line_b;
    logic                   early;    // verdict pass bit arrives in the decision cycle
    logic                   head;     // verdict from the park, its list's head
    logic                   port;     // verdict from a port
    logic                   discard;  // parked verdict that a flush discarded
    logic [EntryBits-1:0]   entry;
    verdict_t               verdict;
    gap_evt_t               evt;
    follow_t                follow;
    class_e                 cls;
    logic                   opens;
    logic [CellCntBits-1:0] cells;
    logic [ChanBits-1:0]    channel;
    logic [SeqBits-1:0]     seq;
    chan_state_t            state;
  } stage_t;

  chan_state_t chan_q[Channels];
  logic [Channels-1:0] drain_idle_q;  // no drain record pending
  logic [CellCntBits-1:0] seg_q[Cfg.GapEntries];
  logic [CellCntBits-1:0] resv_q;
  stage_t s1_q;
  logic s2_gap_q;  // gap operation of the last decision in flight
  logic [ChanBits-1:0] s2_channel_q;
  logic [DeadlineW-1:0] now;
  logic [DeadlineW-1:0] now_q;  // time of the previous cycle
  logic now_top_q;  // and its next bit, for the line-stale compare
  logic [DeadlineW-1:0] hold_end_q;  // hold-off deadline of a reset decided now

  assign now = time_i[DeadlineW-1:0];

  // Every time compare here uses the time of the previous cycle, and so
  // does the hold-off deadline, whose sum is then ready as a register.
  // Durations are kept because both ends of a compare move together.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q <= '0;
      now_top_q <= 1'b0;
      hold_end_q <= '0;
    end else begin
      now_q <= now;
      now_top_q <= time_i[DeadlineW];
      hold_end_q <= now + regs_i.holdoff;
    end
  end

  logic [ChanBits-1:0] hold_sweep_q;
  logic                hold_clear;
  logic                state_we;  // channel state of the decision written
  logic                defer_now;  // the decision defers its channel's loss release
  src_e                grant;
  logic                granted;

  // PARK AND RELEASE SLOT
  typedef struct packed {
    logic                valid;
    logic [ChanBits-1:0] channel;
  } request_t;

  logic                     slot_busy;  // not free for the decision's channel
  logic                     s1_changes;  // the decision may change its channel's state
  logic                     s1_may_follow;  // and may leave a follow-up step
  logic                     start_valid;  // a deferred loss release may start
  logic     [ ChanBits-1:0] start_channel;
  follow_t                  follow_d;
  logic                     follow_valid;  // a step goes as a follow-up
  logic     [ ChanBits-1:0] follow_channel;
  logic                     short_park;  // a short step goes on the park's source
  logic     [ ChanBits-1:0] short_channel;
  logic                     short_first;
  logic                     short_free;
  follow_t                  read_step;
  src_e                     read_grant;
  logic                     park_now;
  logic                     park_gap_now;
  logic                     keep_short;
  class_e                   port_cls                                                   [2];
  class_e                   port_cls_q                                                 [2];
  logic     [          1:0] port_ready;
  logic     [          1:0] port_req;
  logic     [          1:0] port_free;
  logic     [EntryBits-1:0] port_entry                                                 [2];
  logic                     cand_req;
  logic                     cand_free;
  verdict_t                 cand;
  logic     [EntryBits-1:0] cand_entry;

  // Early reports, ignored unless the build uses them
  logic                     early_a;
  logic                     early_b;

  assign early_a = EarlyReport && verdict_a_early_i;
  assign early_b = EarlyReport && verdict_b_early_i;

  bfh_seq_wait #(
      .Cfg      (Cfg),
      .verdict_t(verdict_t),
      .stage_t  (stage_t),
      .follow_t (follow_t)
  ) u_wait (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .port_valid_i    ({verdict_b_valid_i, verdict_a_valid_i}),
      .port_i          ('{verdict_a_i, verdict_b_i}),
      .port_early_i    ({early_b, early_a}),
      .verified_i      (verified_i),
      .port_cls_i      (port_cls),
      .port_ready_o    (port_ready),
      .port_req_o      (port_req),
      .port_free_o     (port_free),
      .port_cls_q_o    (port_cls_q),
      .port_entry_o    (port_entry),
      .cand_req_o      (cand_req),
      .cand_free_o     (cand_free),
      .cand_o          (cand),
      .cand_entry_o    (cand_entry),
      .grant_i         (grant),
      .granted_i       (granted),
      .follow_valid_o  (follow_valid),
      .follow_channel_o(follow_channel),
      .short_park_o    (short_park),
      .short_channel_o (short_channel),
      .short_first_o   (short_first),
      .start_valid_o   (start_valid),
      .start_channel_o (start_channel),
      .read_step_o     (read_step),
      .read_grant_o    (read_grant),
      .stage_i         (s1_q),
      .s2_gap_i        (s2_gap_q),
      .s2_channel_i    (s2_channel_q),
      .keep_i          (park_now),
      .keep_gap_i      (park_gap_now),
      .keep_short_i    (keep_short),
      .defer_i         (defer_now),
      .step_i          (follow_d),
      .gap_free_i      (gap_free_valid_i),
      .write_i         ({hold_clear, state_we}),
      .write_channel_i ('{s1_q.channel, hold_sweep_q}),
      .slot_busy_o     (slot_busy),
      .short_free_o    (short_free),
      .s1_changes_o    (s1_changes),
      .s1_may_follow_o (s1_may_follow),
      .parked_o        (parked_o),
      .listed_o        (gap_hold_o),
      .evict_req_o     (gap_evict_req_o)
  );

  // SELECT
  // Requests go to the select with their channels, which it holds back while
  // the channel's state may change in the pipeline, unless the request needs
  // no free channel. Sources other than the follow-ups and the deferred loss
  // starts need room in the drain queue.
  logic                    exhaust_req;
  logic     [ChanBits-1:0] exhaust_channel;
  request_t                req             [Sources];
  logic     [ Sources-1:0] free;
  logic     [ Sources-1:0] room;

  always_comb begin
    req[SRC_FOLLOW] = '{valid: follow_valid, channel: follow_channel};
    req[SRC_DEFER]  = '{valid: start_valid, channel: start_channel};
    if (short_park) req[SRC_PARK] = '{valid: 1'b1, channel: short_channel};
    else req[SRC_PARK] = '{valid: cand_req, channel: cand.channel};
    req[SRC_A] = '{valid: port_req[0], channel: verdict_a_i.channel};
    req[SRC_B] = '{valid: port_req[1], channel: verdict_b_i.channel};
    req[SRC_GAP] = '{valid: gap_evt_valid_i, channel: gap_evt_i.channel};
    req[SRC_FLUSH] = '{valid: flush_valid_i, channel: flush_channel_i};
    req[SRC_EXHAUST] = '{valid: exhaust_req, channel: exhaust_channel};
    free = '0;
    free[SRC_PARK] = short_park ? short_first : cand_free;
    free[SRC_A] = port_free[0];
    free[SRC_B] = port_free[1];
  end

  // A full drain queue admits only the steps of releases already decided
  always_comb begin
    room = {{(Sources - 2) {drain_room_i}}, 2'b11};
    room[SRC_PARK] = drain_room_i || short_park;
  end

  bfh_seq_select #(
      .Cfg      (Cfg),
      .request_t(request_t)
  ) u_select (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .req_i       (req),
      .free_i      (free),
      .room_i      (room),
      .s1_valid_i  (s1_changes),
      .s1_channel_i(s1_q.channel),
      .s2_gap_i    (s2_gap_q),
      .s2_channel_i(s2_channel_q),
      .grant_o     (grant),
      .granted_o   (granted)
  );

  assign verdict_a_ready_o = port_ready[0];
  assign verdict_b_ready_o = port_ready[1];
  assign gap_evt_ready_o = granted && (grant == SRC_GAP);
  assign flush_ready_o = granted && (grant == SRC_FLUSH);

  bfh_seq_exhaust #(
      .Cfg    (Cfg),
      .state_t(chan_state_t)
  ) u_exhaust (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (exhaust_valid_i),
      .room_i   (drain_room_i),
      .ready_o  (exhaust_ready_o),
      .taken_i  (granted && grant == SRC_EXHAUST),
      .state_i  (chan_q),
      .req_o    (exhaust_req),
      .channel_o(exhaust_channel)
  );

  // READ
  stage_t s1_d;

  bfh_seq_read #(
      .Cfg      (Cfg),
      .verdict_t(verdict_t),
      .gap_evt_t(gap_evt_t),
      .lookup_t (lookup_t),
      .state_t  (chan_state_t),
      .follow_t (follow_t),
      .stage_t  (stage_t)
  ) u_read (
      .rst_ni               (rst_ni),
      .now_i                (now_q),
      .window_i             (regs_i.window),
      .stale_dist_i         (regs_i.stale_dist),
      .state_i              (chan_q),
      .verdict_a_valid_i    (verdict_a_valid_i),
      .verdict_a_i          (verdict_a_i),
      .early_a_i            (early_a),
      .verdict_b_valid_i    (verdict_b_valid_i),
      .verdict_b_i          (verdict_b_i),
      .early_b_i            (early_b),
      .cand_valid_i         (cand_req),
      .cand_i               (cand),
      .cand_entry_i         (cand_entry),
      .cand_discard_i       (cand_free),
      .port_free_i          (port_free),
      .port_cls_q_i         (port_cls_q),
      .port_entry_i         (port_entry),
      .port_cls_o           (port_cls),
      .gap_evt_i            (gap_evt_i),
      .flush_channel_i      (flush_channel_i),
      .exhaust_channel_i    (exhaust_channel),
      .follow_i             (read_step),
      .defer_channel_i      (start_channel),
      .grant_i              (read_grant),
      .granted_i            (granted),
      .stage_o              (s1_d),
      .gap_lookup_o         (gap_lookup_o),
      .gap_lookup_by_index_o(gap_lookup_by_index_o),
      .gap_lookup_index_o   (gap_lookup_index_o)
  );

  // DECIDE
  logic                           late_pass;
  logic                           failed_early;
  logic                           park_now_raw;
  logic                           park_gap_raw;
  logic                           park_short_raw;
  logic                           defer_raw;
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
  logic                           store;
  logic                           drain_inc;
  logic                           seg_we;
  logic        [     IdxBits-1:0] seg_index;
  logic        [ CellCntBits-1:0] seg_value;
  logic                           seen_valid;
  line_e                          line;

  // The gap table holds the hit of the read stage in its own register, and
  // the decision takes it from there.
  assign gap_read_index_o = gap_hit_next_index_i;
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
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .stage_i         (s1_q),
      .hit_i           (gap_hit_i),
      .hit_gen_i       (gap_hit_gen_i),
      .hit_channel_i   (gap_hit_channel_i),
      .hit_next_valid_i(gap_hit_next_valid_i),
      .hit_next_i      (gap_hit_next_index_i),
      .hold_end_i      (hold_end_q),
      .read_i          (gap_read_i),
      .resv_i          (resv_q),
      .alloc_valid_i   (alloc_valid_i),
      .alloc_handle_i  (alloc_handle_i),
      .free_valid_i    (gap_free_valid_i),
      .free_index_i    (gap_free_index_i),
      .drain_idle_i    (drain_idle_q[s1_q.channel]),
      .seg_hit_i       (seg_q[gap_hit_i.index]),
      .seg_next_i      (seg_q[gap_hit_next_index_i]),
      .slot_busy_i     (slot_busy),
      .short_free_i    (short_free),
      .park_o          (park_now_raw),
      .park_gap_o      (park_gap_raw),
      .park_short_o    (park_short_raw),
      .defer_o         (defer_raw),
      .state_o         (state_d),
      .state_we_o      (state_we_raw),
      .disp_valid_o    (disp_valid_d_raw),
      .disp_o          (disp_d_raw),
      .list_valid_o    (list_valid_d_raw),
      .list_o          (list_d),
      .gap_valid_o     (gap_valid_d_raw),
      .gap_o           (gap_d),
      .link_o          (link_d),
      .cnt_o           (cnt_d_raw),
      .lerr_o          (lerr_d_raw),
      .lost_o          (lost_d_raw),
      .full_o          (full_d_raw),
      .follow_o        (follow_d_raw),
      .store_o         (store_raw),
      .drain_inc_o     (drain_inc_raw),
      .seg_we_o        (seg_we_raw),
      .seg_index_o     (seg_index),
      .seg_value_o     (seg_value),
      .seen_valid_o    (seen_valid_raw)
  );

  // An early verdict was classified as if it passed. When its pass bit
  // says otherwise, the decision becomes that of a failed verdict here at
  // the outputs, which keeps the late bit off the decision logic's inputs.
  assign late_pass = s1_q.line_b ? verdict_b_late_pass_i : verdict_a_late_pass_i;
  assign failed_early = s1_q.early && !late_pass;

  always_comb begin
    park_now      = park_now_raw && !failed_early;
    park_gap_now  = park_gap_raw && !failed_early;
    keep_short    = park_short_raw && !failed_early;
    defer_now     = defer_raw && !failed_early;
    state_we      = state_we_raw && !failed_early;
    disp_valid_d  = disp_valid_d_raw || failed_early;
    disp_d        = disp_d_raw;
    list_valid_d  = list_valid_d_raw && !failed_early;
    gap_valid_d   = gap_valid_d_raw && !failed_early;
    cnt_d         = cnt_d_raw;
    lerr_d        = lerr_d_raw;
    lost_d        = lost_d_raw && !failed_early;
    full_d        = full_d_raw && !failed_early;
    follow_d      = follow_d_raw;
    store         = store_raw && !failed_early;
    drain_inc     = drain_inc_raw && !failed_early;
    seg_we        = seg_we_raw && !failed_early;
    seen_valid    = seen_valid_raw && !failed_early;
    disp_d.pkt_id = s1_q.verdict.pkt_id;
    if (failed_early) begin
      disp_d                = '0;
      disp_d.pkt_id         = s1_q.verdict.pkt_id;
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
    end else begin
      s1_q         <= s1_d;
      s2_gap_q     <= s1_q.valid && gap_valid_d;
      s2_channel_q <= s1_q.channel;
    end
  end

  // CHANNEL STATE
  bfh_seq_state #(
      .Cfg    (Cfg),
      .state_t(chan_state_t)
  ) u_state (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .now_i               (now_q),
      .state_we_i          (state_we),
      .channel_i           (s1_q.channel),
      .state_i             (state_d),
      .drain_inc_i         (drain_inc),
      .seg_we_i            (seg_we),
      .seg_index_i         (seg_index),
      .seg_value_i         (seg_value),
      .store_i             (store),
      .store_cells_i       (s1_q.cells),
      .drain_done_valid_i  (drain_done_valid_i),
      .drain_done_channel_i(drain_done_channel_i),
      .cells_freed_i       (cells_freed_i),
      .state_o             (chan_q),
      .hold_clear_o        (hold_clear),
      .hold_channel_o      (hold_sweep_q),
      .drain_idle_o        (drain_idle_q),
      .seg_o               (seg_q),
      .resv_o              (resv_q)
  );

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
      .now_i         ({now_top_q, now_q}),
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
  // One disposition per verdict: each line has at most its verdict buffer's
  // packets between acceptance and decision.
  localparam int unsigned OpenBits = $clog2(Cfg.HoldPackets + 2);

  logic [OpenBits-1:0] open_a_q;
  logic [OpenBits-1:0] open_b_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_a_q <= '0;
      open_b_q <= '0;
    end else begin
      open_a_q <= open_a_q + OpenBits'(verdict_a_valid_i && verdict_a_ready_o) -
          OpenBits'(disp_a_valid_o);
      open_b_q <= open_b_q + OpenBits'(verdict_b_valid_i && verdict_b_ready_o) -
          OpenBits'(disp_b_valid_o);
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   open_a_q <= OpenBits'(Cfg.HoldPackets) && open_b_q <= OpenBits'(Cfg.HoldPackets))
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

  // One release of several steps at a time
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(follow_d.valid && !follow_d.beside && s1_q.valid && u_wait.u_release.follow_q.valid))
  else $error("bfh_seq_arb: two releases at once");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   granted && grant == SRC_DEFER |-> !u_wait.u_release.follow_q.valid && !s1_may_follow)
  else $error("bfh_seq_arb: deferred loss started beside a release");

  // A short step granted on the park's source, which the select's proof
  // model takes as a verdict (read by the bound checks only)
  /* verilator lint_off UNUSEDSIGNAL */
  logic park_step_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) park_step_q <= 1'b0;
    else park_step_q <= granted && grant == SRC_PARK && short_park;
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


  // HOLD AND DEFERRED MARKER FIGURES
  // Both count cycles with the room flag set. A channel with parked verdicts
  // holds its declarations for the releases queued around its own and its
  // own (8E + 14C + 10), 36 cycles for each parked verdict of both lines,
  // and the same releases again for each further parked verdict that starts
  // one. A loss release deferred at a gap event has its marker out within
  // A + 8E + 14C + 28 cycles of the event's offer (A = 16).
  localparam int unsigned QueueWait = 8 * Cfg.GapEntries + 14 * Channels + 10;
  localparam int unsigned HoldBound = QueueWait + 72 * Cfg.HoldPackets;
  localparam int unsigned MarkerBound = 16 + 8 * Cfg.GapEntries + 14 * Channels + 28;

  int unsigned hold_q[Channels];
  int unsigned hold_starts_q[Channels];  // releases started by its parked verdicts
  int unsigned hold_max_q;
  int unsigned evt_age_q;  // gap event at the port
  int unsigned evt_age_s1_q;  // gap event in the decision stage
  int unsigned marker_age_q[Channels];
  logic [Channels-1:0] marker_due_q;
  int unsigned marker_max_q;
  logic head_starts;
  logic marker_out;

  assign head_starts = s1_q.valid && s1_q.kind == EV_VERDICT && s1_q.head &&
      (follow_d.valid || defer_now);
  assign marker_out = list_op_valid_o && list_op_o.op == LIST_MARKER &&
      list_op_o.marker == KIND_LOSS;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_max_q   <= 0;
      evt_age_q    <= 0;
      evt_age_s1_q <= 0;
      marker_due_q <= '0;
      marker_max_q <= 0;
      for (int c = 0; c < Channels; c++) begin
        hold_q[c]        <= 0;
        hold_starts_q[c] <= 0;
        marker_age_q[c]  <= 0;
      end
    end else begin
      for (int c = 0; c < Channels; c++) begin
        if (!gap_hold_o[c]) begin
          hold_q[c]        <= 0;
          hold_starts_q[c] <= 0;
        end else begin
          hold_q[c] <= hold_q[c] + 32'(drain_room_i);
          if (head_starts && s1_q.channel == ChanBits'(c)) hold_starts_q[c] <= hold_starts_q[c] + 1;
          if (hold_q[c] + 32'(drain_room_i) > hold_max_q)
            hold_max_q <= hold_q[c] + 32'(drain_room_i);
        end
        if (marker_due_q[c]) begin
          marker_age_q[c] <= marker_age_q[c] + 32'(drain_room_i);
        end
        if (marker_due_q[c] && marker_out && list_op_o.channel == ChanBits'(c)) begin
          marker_due_q[c] <= 1'b0;
          if (marker_age_q[c] > marker_max_q) marker_max_q <= marker_age_q[c];
        end
      end
      evt_age_q <= (gap_evt_valid_i && !gap_evt_ready_o) ? evt_age_q + 32'(drain_room_i) : 0;
      evt_age_s1_q <= evt_age_q + 32'(drain_room_i);
      if (s1_q.valid && s1_q.kind == EV_GAP && defer_now) begin
        marker_due_q[s1_q.channel] <= 1'b1;
        marker_age_q[s1_q.channel] <= evt_age_s1_q + 32'(drain_room_i);
      end
      if (s1_q.valid && s1_q.kind == EV_FLUSH) marker_due_q[s1_q.channel] <= 1'b0;
    end
  end

  for (genvar c = 0; c < Channels; c++) begin : g_figures
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     gap_hold_o[c] |-> hold_q[c] <= HoldBound + QueueWait *
                     ((hold_starts_q[c] > 1) ? hold_starts_q[c] - 1 : 0))
    else
      $error(
          "bfh_seq_arb: channel %0d held its declarations %0d cycles with %0d releases started",
          c,
          hold_q[c],
          hold_starts_q[c]
      );
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     marker_due_q[c] && marker_out && list_op_o.channel == ChanBits'(c) |->
                     marker_age_q[c] <= MarkerBound)
    else
      $error(
          "bfh_seq_arb: deferred loss marker of channel %0d out %0d cycles after its event",
          c,
          marker_age_q[c]
      );
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     marker_due_q[c] |-> marker_age_q[c] <= MarkerBound)
    else
      $error(
          "bfh_seq_arb: deferred loss marker of channel %0d waits past %0d cycles", c, MarkerBound
      );
  end
`endif

endmodule

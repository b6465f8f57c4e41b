// Sequencing core (seq_arb with gap_mgr) against a reference model of the sequencing rules.
module tb_seq_arb;

  import bfh_pkg::*;

  localparam bfh_cfg_t Cfg = BfhCfgEnc;
  localparam int Channels = Cfg.Channels;
  localparam int Entries = Cfg.GapEntries;
  localparam int Cells = Cfg.Cells;
  localparam int TicketMod = 1 << TicketW;
  localparam int HoldPackets = Cfg.HoldPackets;
  // offer to acceptance of a verdict whose channel is free
  localparam int VerdictWaitTb = bfh_seq_pkg::VerdictWait;
  localparam logic [63:0] TimeStart = 64'h0000_0001_ffff_c000;  // low word wraps early

  // REGISTER SETTINGS
  localparam int Window = 128;
  localparam int StaleDist = 128;
  localparam int PeerWait = 60;
  localparam int RetryInterval = 40;
  localparam int RetryLimit = 2;
  localparam int StaleTimeout = 3000;
  localparam int Holdoff = 400;
  localparam int TimerSlack = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  longint cycle = 0;
  logic [63:0] now_time;
  logic [63:0] time_extra = 0;
  longint time_step = 1;  // time units a cycle
  assign now_time = TimeStart + 64'(cycle) + time_extra;

  bfh_regs_t regs;

  // DUT SIGNALS
  logic va_valid, va_ready, vb_valid, vb_ready;
  arb_verdict_t va, vb;
  logic gevt_valid, gevt_ready;
  gap_evt_t gevt;
  logic exh_valid, exh_ready;
  logic flush_valid, flush_ready;
  logic [ChanW-1:0] flush_channel;
  logic done_valid;
  logic [ChanW-1:0] done_channel;
  logic alloc_valid, alloc_pop;
  logic [CellW-1:0] alloc_handle;
  logic [1:0] cells_freed;
  logic free_valid, evict_req;
  logic [GapIdxW-1:0] free_index;
  gap_lookup_t lookup;
  logic by_index;
  logic [GapIdxW-1:0] lookup_index;
  gap_hit_t hit, read_hit;
  logic [GenW-1:0] hit_gen;
  logic [ChanW-1:0] hit_channel;
  logic hit_next_valid;
  logic [GapIdxW-1:0] hit_next, read_index;
  logic gop_valid;
  gap_op_t gop;
  logic [GapIdxW-1:0] gop_link;
  logic da_valid, db_valid;
  disp_t da, db;
  logic lop_valid;
  list_op_t lop;
  logic cnt_valid;
  chan_cnt_evt_t cnt;
  logic lerr_valid;
  line_err_evt_t lerr;
  logic full_pulse, lost_valid, stale_valid;
  logic [ChanW-1:0] lost_channel, stale_channel;
  line_e stale_line;
  logic [1:0][Channels-1:0] line_stale;
  logic [1:0][Cfg.HoldPackets-1:0] parked;
  logic [Channels-1:0] gap_hold;
  logic req_valid, req_ready, cancel_valid, gap_full;
  logic [1:0] verified;
  retx_req_t req;
  retx_cancel_t cancel;

  bfh_seq_arb #(
      .Cfg(Cfg)
  ) dut (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .time_i               (now_time),
      .regs_i               (regs),
      .verdict_a_valid_i    (va_valid),
      .verdict_a_ready_o    (va_ready),
      .verdict_a_i          (va),
      .verdict_b_valid_i    (vb_valid),
      .verdict_b_ready_o    (vb_ready),
      .verdict_b_i          (vb),
      .verified_i           (verified),
      .gap_evt_valid_i      (gevt_valid),
      .gap_evt_ready_o      (gevt_ready),
      .gap_evt_i            (gevt),
      .exhaust_valid_i      (exh_valid),
      .drain_room_i         (1'b1),
      .exhaust_ready_o      (exh_ready),
      .flush_valid_i        (flush_valid),
      .flush_ready_o        (flush_ready),
      .flush_channel_i      (flush_channel),
      .drain_done_valid_i   (done_valid),
      .drain_done_channel_i (done_channel),
      .alloc_valid_i        (alloc_valid),
      .alloc_handle_i       (alloc_handle),
      .alloc_pop_o          (alloc_pop),
      .cells_freed_i        (cells_freed),
      .gap_free_valid_i     (free_valid),
      .gap_free_index_i     (free_index),
      .gap_evict_req_o      (evict_req),
      .gap_lookup_o         (lookup),
      .gap_lookup_by_index_o(by_index),
      .gap_lookup_index_o   (lookup_index),
      .gap_hit_i            (hit),
      .gap_hit_gen_i        (hit_gen),
      .gap_hit_channel_i    (hit_channel),
      .gap_hit_next_valid_i (hit_next_valid),
      .gap_hit_next_index_i (hit_next),
      .gap_read_index_o     (read_index),
      .gap_read_i           (read_hit),
      .gap_op_valid_o       (gop_valid),
      .gap_op_o             (gop),
      .gap_op_link_o        (gop_link),
      .disp_a_valid_o       (da_valid),
      .disp_a_o             (da),
      .disp_b_valid_o       (db_valid),
      .disp_b_o             (db),
      .list_op_valid_o      (lop_valid),
      .list_op_o            (lop),
      .cnt_valid_o          (cnt_valid),
      .cnt_o                (cnt),
      .lerr_valid_o         (lerr_valid),
      .lerr_o               (lerr),
      .reorder_full_o       (full_pulse),
      .gap_lost_valid_o     (lost_valid),
      .gap_lost_channel_o   (lost_channel),
      .stale_set_valid_o    (stale_valid),
      .stale_set_line_o     (stale_line),
      .stale_set_channel_o  (stale_channel),
      .line_stale_o         (line_stale),
      .parked_o             (parked),
      .gap_hold_o           (gap_hold)
  );

  bfh_gap_mgr #(
      .Cfg(Cfg)
  ) gaps (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .time_i           (now_time),
      .regs_i           (regs),
      .line_stale_i     (line_stale),
      .lookup_i         (lookup),
      .lookup_by_index_i(by_index),
      .lookup_index_i   (lookup_index),
      .hit_o            (hit),
      .hit_gen_o        (hit_gen),
      .hit_channel_o    (hit_channel),
      .hit_next_valid_o (hit_next_valid),
      .hit_next_index_o (hit_next),
      .read_index_i     (read_index),
      .read_o           (read_hit),
      .op_valid_i       (gop_valid),
      .op_i             (gop),
      .op_link_i        (gop_link),
      .free_valid_o     (free_valid),
      .free_index_o     (free_index),
      .evict_req_i      (evict_req),
      .gap_hold_i       (gap_hold),
      .evt_valid_o      (gevt_valid),
      .evt_ready_i      (gevt_ready),
      .evt_o            (gevt),
      .gap_full_o       (gap_full),
      .req_valid_o      (req_valid),
      .req_ready_i      (req_ready),
      .req_o            (req),
      .cancel_valid_o   (cancel_valid),
      .cancel_o         (cancel),
      .range_valid_i    (1'b0),
      .range_req_i      ('0),
      .range_o          ()
  );

  int errors = 0;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 30) $error("tb_seq_arb @%0d: %s", cycle, msg);
  endfunction

  function automatic int cells_of(int text_bytes);
    return (text_bytes == 0) ? 1 : (text_bytes + 63) / 64;
  endfunction

  // Sequence order with wrap: a before b when the signed distance is negative
  function automatic bit seq_before(logic [63:0] a, logic [63:0] b);
    logic [63:0] diff;
    diff = a - b;
    return diff[63];
  endfunction

  // DELIVERED ITEMS
  class Item;
    int kind;  // 0 data, 1 run, 2 loss, 3 reset
    logic [63:0] seq;
    logic [63:0] aux;
    logic [63:0] run[$];
    function string text();
      string s;
      case (kind)
        0: s = $sformatf("D %0h", seq);
        1: begin
          s = "R";
          foreach (run[i]) s = {s, $sformatf(" %0h", run[i])};
        end
        2: s = $sformatf("L %0h..%0h", seq, aux);
        default: s = $sformatf("X %0h old %0h", seq, aux);
      endcase
      return s;
    endfunction
  endclass

  // STIMULUS QUEUES
  typedef struct {
    arb_verdict_t v;
    longint ready;
    longint verified;  // cycle of its verification
  } pending_t;

  pending_t qa[$];
  pending_t qb[$];
  longint last_ready_a = 0;
  longint last_ready_b = 0;

  function automatic arb_verdict_t make_verdict(line_e line, int ch, logic [63:0] seq, int text,
                                                bit pass, bit key_miss);
    arb_verdict_t v;
    v = '0;
    v.line = line;
    v.pass = pass;
    v.key_miss = key_miss;
    v.channel = ChanW'(ch);
    v.seq = seq;
    v.msg_count = MsgCntW'(text / 50);
    v.text_bytes = LenW'(text);
    return v;
  endfunction

  // Line A feeds input A; lines B and R share input B, as the parser merges them.
  // A line verifies at most one packet a cycle.
  function automatic void push(bit to_b, arb_verdict_t v, int delay);
    pending_t p;
    p.v = v;
    if (!to_b) begin
      p.ready = (cycle + delay > last_ready_a) ? cycle + delay : last_ready_a + 1;
      last_ready_a = p.ready;
      qa.push_back(p);
    end else begin
      p.ready = (cycle + delay > last_ready_b) ? cycle + delay : last_ready_b + 1;
      last_ready_b = p.ready;
      qb.push_back(p);
    end
  endfunction

  // PUBLISHER
  logic [63:0] pub_next[Channels];
  int pub_text[Channels][logic [63:0]];
  int skew_b[Channels];
  int loss_pct = 6;
  int fail_pct = 3;
  int dup_pct = 2;
  int swap_pct = 3;

  function automatic void publish(int ch);
    logic [63:0] s;
    int text;
    bit fail_a, fail_b;
    s = pub_next[ch];
    pub_next[ch] = s + 1;
    text = ($urandom_range(9) == 0) ? 0 : $urandom_range(1440);
    pub_text[ch][s] = text;
    fail_a = $urandom_range(99) < fail_pct;
    fail_b = $urandom_range(99) < fail_pct;
    if ($urandom_range(99) >= loss_pct) begin
      push(0, make_verdict(LINE_A, ch, s, text, !fail_a, fail_a && $urandom_range(1)),
           $urandom_range(3));
      if ($urandom_range(99) < dup_pct) push(0, make_verdict(LINE_A, ch, s, text, 1, 0), 1);
      if ($urandom_range(99) < swap_pct && qa.size() >= 3) begin
        pending_t t;
        t = qa[qa.size()-1];
        qa[qa.size()-1].v = qa[qa.size()-2].v;
        qa[qa.size()-2].v = t.v;
      end
    end
    if ($urandom_range(99) >= loss_pct) begin
      push(1, make_verdict(LINE_B, ch, s, text, !fail_b, 0), skew_b[ch] + $urandom_range(3));
      if ($urandom_range(99) < swap_pct && qb.size() >= 3) begin
        pending_t t;
        t = qb[qb.size()-1];
        qb[qb.size()-1].v = qb[qb.size()-2].v;
        qb[qb.size()-2].v = t.v;
      end
    end
  endfunction

  // RETRANSMISSION SERVER
  typedef struct {
    int ch;
    logic [63:0] lo;
    int count;
    longint at;
  } reply_t;

  reply_t replies[$];
  int silent_pct = 10;
  int requests_seen = 0;
  int replies_sent = 0;

  function automatic void serve_replies();
    for (int i = 0; i < replies.size(); i++) begin
      if (replies[i].at <= cycle) begin
        reply_t r;
        r = replies[i];
        replies.delete(i);
        for (int k = 0; k < r.count && k < 64; k++) begin
          logic [63:0] s;
          s = r.lo + 64'(k);
          if (pub_text[r.ch].exists(s) && $urandom_range(9) != 0) begin
            push(1, make_verdict(LINE_R, r.ch, s, pub_text[r.ch][s], 1, 0), 0);
            replies_sent++;
          end
        end
        break;
      end
    end
  endfunction

  // REORDER AND DRAIN MODEL
  typedef struct {
    int ch;
    logic [63:0] seq;
    int cells[$];
  } packet_t;

  packet_t pkt[int];
  int pkt_cells[int][$];
  bit a_taken = 0, b_taken = 0, flush_taken = 0, exh_taken = 0;
  int chain[Channels][$];
  int pool[$];
  int free_fifo[$];

  typedef struct {
    int kind;  // 0 run, 1 marker, 2 discard
    int ch;
    int cells[$];
  } drain_rec_t;

  drain_rec_t drain[$];
  int drain_slow_pct = 40;

  // REFERENCE MODEL STATE
  typedef struct {
    logic [63:0] seq;
    int handle;
    int cells;
  } held_t;

  typedef struct {
    logic [63:0] lo;
    logic [63:0] hi;
    bit lost;
    int index;
    longint origin;
  } gap_t;

  bit m_synced[Channels];
  logic [63:0] m_next[Channels];
  logic [63:0] m_high[Channels];
  bit m_hold[Channels];
  logic [63:0] m_hold_next[Channels];
  logic [31:0] m_hold_deadline[Channels];
  int m_ticket[Channels];
  held_t m_held[Channels][$];
  gap_t m_gaps[Channels][$];
  int m_drain[Channels];
  int m_releasing[Channels];  // lost entries whose loss marker has not left
  int m_resv = Cells;
  int m_gen[Entries];
  bit m_gen_valid[Entries];
  Item m_expect[Channels][int];
  string m_disp[2][int];
  // Accepted verdicts not yet decided, by packet index, with the cycle each
  // was verified
  arb_verdict_t m_in[2][int];
  longint m_in_time[2][int];
  longint m_in_offer[2][int];

  // LINE-STALE REFERENCE
  // Each line and channel pair counts from the later of the channel's last
  // start (enabled and synchronised) and the line's last verified packet.
  // Its event may come one cycle's time early, as any timer may, and the
  // slack also covers the cycle between a decision and its state. The
  // design's flags and events of a cycle follow the decisions of earlier
  // cycles, so they are checked before this cycle's decisions count. A
  // stale flag holds until a packet of its line or the channel's next start.
  localparam int StaleSlack = 2;
  localparam int StaleCheckCycles = 128;
  localparam int StaleOnlyA = 26;
  localparam int StaleOnlyB = 27;
  bit stale_on[Channels];
  bit stale_on_prev[Channels];
  bit stale_packet[2][Channels];  // verified packet decided in this cycle
  logic [63:0] stale_from[2][Channels];
  longint stale_due[2][Channels];  // cycle in which the timeout passed, or -1
  int stale_events[2][Channels];
  bit stale_early[2][Channels];  // an event of this period came early
  bit stale_flag_bad[2][Channels];  // reported once a period
  bit stale_missing[2][Channels];  // reported once a period
  bit stale_measured = 0;
  int stale_late_max = 0;
  int stale_event_count = 0;
  int stale_part = 0;
  int stale_part_fails[5] = '{0, 0, 0, 0, 0};
  int stale_gap_opens = 0;
  int stale_gap_no_wait = 0;

  function automatic void stale_fail(string msg);
    stale_part_fails[stale_part]++;
    fail(msg);
  endfunction

  // 0 not stale, 1 stale, 2 either, for the design's flag in this cycle
  function automatic int stale_expect(int l, int c);
    logic [63:0] waited;
    waited = now_time - stale_from[l][c];
    if (stale_events[l][c] != 0 && !stale_early[l][c]) return 1;
    if (waited + 64'(StaleSlack * time_step) < 64'(regs.stale_timeout)) return 0;
    return 2;
  endfunction

  function automatic void stale_check();
    for (int c = 0; c < Channels; c++) begin
      bit on;
      on = m_synced[c] && regs.chan_enable[c];
      for (int l = 0; l < 2; l++) begin
        int expect_flag;
        expect_flag = stale_expect(l, c);

        // design output against the state before this cycle
        if (stale_valid && int'(stale_channel) == c && int'(stale_line == LINE_B) == l) begin
          stale_event_count++;
          if (!stale_on[c] && !stale_on_prev[c])
            stale_fail($sformatf("line %0d stale for ch %0d, which is not enabled and synchronised",
                                 l, c));
          else if (expect_flag == 0) begin
            stale_fail($sformatf("line %0d stale for ch %0d after %0d time units, timeout %0d", l,
                                 c, now_time - stale_from[l][c], regs.stale_timeout));
            stale_early[l][c] = 1;
          end
          else if (stale_events[l][c] != 0)
            stale_fail($sformatf("line %0d stale for ch %0d twice in one stale period", l, c));
          if (stale_due[l][c] >= 0 && (!stale_measured || cycle - stale_due[l][c] > stale_late_max))
            stale_late_max = int'(cycle - stale_due[l][c]);
          stale_measured = 1;
          stale_events[l][c]++;
          if (expect_flag == 2) expect_flag = 1;
        end
        if (stale_on[c] && stale_on_prev[c] && !stale_flag_bad[l][c] &&
            expect_flag != 2 && line_stale[l][c] != expect_flag[0]) begin
          stale_fail($sformatf("line %0d flag for ch %0d is %0d after %0d time units, timeout %0d",
                               l, c, line_stale[l][c], now_time - stale_from[l][c],
                               regs.stale_timeout));
          stale_flag_bad[l][c] = 1;
        end

        // this cycle's start and packets
        if ((on && !stale_on[c]) || stale_packet[l][c]) begin
          stale_from[l][c]     = now_time;
          stale_due[l][c]      = -1;
          stale_events[l][c]   = 0;
          stale_early[l][c]    = 0;
          stale_flag_bad[l][c] = 0;
          stale_missing[l][c]  = 0;
        end
        stale_packet[l][c] = 0;
        if (stale_due[l][c] < 0 && now_time - stale_from[l][c] >= 64'(regs.stale_timeout))
          stale_due[l][c] = cycle;
        if (on && stale_events[l][c] == 0 && !stale_missing[l][c] && stale_due[l][c] >= 0 &&
            cycle - stale_due[l][c] > StaleCheckCycles + StaleSlack) begin
          stale_fail($sformatf("line %0d silent for ch %0d for %0d time units without an event", l,
                               c, now_time - stale_from[l][c]));
          stale_missing[l][c] = 1;
        end
      end
      stale_on_prev[c] = stale_on[c];
      stale_on[c] = on;
    end
  endfunction

  // Coverage of the cases the brief names
  int cov_peer_fill = 0, cov_retx_fill = 0, cov_drain_fill = 0, cov_reset = 0, cov_stale = 0;
  int cov_holdoff = 0, cov_split = 0, cov_lost = 0, cov_stale_evt = 0, cov_park = 0;
  int cov_full_drop = 0, cov_exhaust = 0, cov_flush = 0, cov_window_edge = 0, cov_late = 0;
  int cov_evict = 0, cov_timer = 0;
  int cov_meet_lines = 0, cov_meet_flush = 0;
  int cov_moved = 0, cov_wait_release = 0, cov_deferred = 0, cov_stale_midway = 0;
  int cov_overlap = 0, cov_discard = 0, cov_held = 0;

  // Cycles from a line verdict's offer to its grant, for verdicts of other
  // channels while a release with a waiting gap event runs on one channel
  bit ripe_window = 0;
  int ripe_channel = -1;
  int ripe_wait_max = -1;
  longint offer_a = -1, offer_b = -1;

  // The same, for verdicts of other channels while two releases that were
  // decided in one cycle overlap
  bit overlap_window = 0;
  int overlap_x = -1, overlap_y = -1;
  int overlap_wait_max = -1;

  // A released lost gap keeps its entry until its loss marker leaves, as the
  // release emits the marker and frees the entry together. A release of
  // several lost gaps emits one marker at a time.
  function automatic int live_entries();
    int n = 0;
    for (int c = 0; c < Channels; c++) n += m_gaps[c].size() + m_releasing[c];
    return n;
  endfunction

  function automatic void expect_rec(int ch, Item it);
    int t;
    t = m_ticket[ch];
    if (m_expect[ch].exists(t)) fail($sformatf("model ticket %0d of channel %0d reused", t, ch));
    m_expect[ch][t] = it;
    m_ticket[ch] = (t + 1) % TicketMod;
  endfunction

  function automatic Item new_item(int kind, logic [63:0] seq, logic [63:0] aux);
    Item it = new();
    it.kind = kind;
    it.seq  = seq;
    it.aux  = aux;
    return it;
  endfunction

  function automatic void model_store(int ch, logic [63:0] s, int handle, int cells);
    held_t h;
    int pos;
    h.seq = s;
    h.handle = handle;
    h.cells = cells;
    pos = m_held[ch].size();
    while (pos > 0 && seq_before(s, m_held[ch][pos-1].seq)) pos--;
    m_held[ch].insert(pos, h);
    m_resv -= cells;
  endfunction

  // The decision being modelled defers its channel's loss release. The
  // lowest gap then stays lost in place until the deferred start.
  bit m_defer = 0;

  // The decision being modelled leaves its one step in the short register.
  // The step's records are then expected at the step's own decision, which
  // sees any loss declared meanwhile, and a flush before it discards them.
  bit m_beside = 0;
  bit short_advance[Channels];  // advance the channel at its short step
  Item short_item[Channels];  // or expect this record there
  int cov_beside = 0, cov_beside_park = 0, cov_beside_defer = 0, cov_beside_flush = 0;

  function automatic void advance_or_hold(int ch);
    if (m_beside) short_advance[ch] = 1;
    else model_advance(ch);
  endfunction

  // Cycles from a one-step release's decision to its step's, and from its
  // verdict's offer to the step, for those decided beside another channel's
  // release in the short phase
  longint short_from[Channels];
  longint short_offer[Channels];
  bit short_window = 0;
  int short_x = -1;
  int short_step_max = -1;
  int short_offer_max = -1;
  int short_count = 0;
  int short_idle_count = 0;  // steps with no port grant since their decision
  int short_ports[Channels];  // port grants since the decision

  // A short step waits only for port verdicts: with none granted since its
  // release's decision it is decided two cycles after it.
  always @(posedge clk) begin
    if (rst_n && dut.granted && dut.grant inside {bfh_seq_pkg::SRC_A, bfh_seq_pkg::SRC_B}) begin
      for (int c = 0; c < Channels; c++) short_ports[c]++;
    end
  end

  function automatic void model_short_step(int ch);
    if (short_window && ch != short_x) begin
      if (short_ports[ch] == 0) begin
        short_idle_count++;
        if (cycle - short_from[ch] != 2)
          fail($sformatf("ch %0d short step decided %0d cycles after its release with idle ports",
                         ch, cycle - short_from[ch]));
      end
      if (int'(cycle - short_from[ch]) > short_step_max) short_step_max = int'(cycle - short_from[ch]);
      if (int'(cycle - short_offer[ch]) > short_offer_max)
        short_offer_max = int'(cycle - short_offer[ch]);
      short_count++;
    end
    if (short_item[ch] != null) expect_rec(ch, short_item[ch]);
    else if (short_advance[ch]) model_advance(ch);
    else fail($sformatf("ch %0d short step without a one-step release", ch));
    short_item[ch] = null;
    short_advance[ch] = 0;
  endfunction

  // Releases what lies below the channel's lowest gap, and each lost gap
  // reached, unless the release of a lost gap is deferred.
  function automatic void model_advance(int ch);
    forever begin
      logic [63:0] upto;
      Item run;
      upto = (m_gaps[ch].size() != 0) ? m_gaps[ch][0].lo : m_high[ch] + 1;
      run  = new_item(1, 0, 0);
      while (m_held[ch].size() != 0 && seq_before(
          m_held[ch][0].seq, upto
      )) begin
        run.run.push_back(m_held[ch][0].seq);
        void'(m_held[ch].pop_front());
      end
      if (run.run.size() != 0) expect_rec(ch, run);
      m_next[ch] = upto;
      if (m_gaps[ch].size() != 0 && m_gaps[ch][0].lost && !m_defer) begin
        model_lose_lowest(ch);
      end else begin
        break;
      end
    end
  endfunction

  function automatic void model_lose_lowest(int ch);
    gap_t g;
    g = m_gaps[ch].pop_front();
    expect_rec(ch, new_item(2, g.lo, g.hi));
    m_next[ch] = g.hi + 1;
    m_gen_valid[g.index] = 0;
    m_releasing[ch]++;
    cov_lost++;
  endfunction

  function automatic void model_open(int ch, logic [63:0] lo, logic [63:0] hi, int index,
                                     longint origin);
    gap_t g;
    g.lo = lo;
    g.hi = hi;
    g.lost = 0;
    g.index = index;
    g.origin = origin;
    if (m_gen_valid[index]) fail($sformatf("entry %0d allocated twice", index));
    m_gen_valid[index] = 1;
    m_gen[index] = (m_gen[index] + 1) % 16;
    m_gaps[ch].push_back(g);
    for (
        int i = m_gaps[ch].size() - 1;
        i > 0 && seq_before(m_gaps[ch][i].lo, m_gaps[ch][i-1].lo);
        i--
    ) begin
      gap_t t;
      t = m_gaps[ch][i];
      m_gaps[ch][i] = m_gaps[ch][i-1];
      m_gaps[ch][i-1] = t;
    end
  endfunction

  // One verdict, decided in the cycle the DUT decides it. A drop that the
  // DUT classified against a channel whose release had not reached its end
  // may be a stale copy that the finished release would take as a reset.
  function automatic string model_verdict(int input_b, arb_verdict_t v, bit store_ok, int handle,
                                          bit free_ok, int free_idx, logic [31:0] time_s0,
                                          logic [31:0] time_s1, bit dut_drop_midway);
    int ch, k, gi;
    logic [63:0] s, d, dh, dold;
    bit hold_live, in_old, r_line;
    string disp;
    logic [31:0] hdiff;

    m_in[input_b].delete(v.pkt_id);
    m_in_time[input_b].delete(v.pkt_id);
    m_in_offer[input_b].delete(v.pkt_id);
    ch = v.channel;
    s = v.seq;
    k = cells_of(v.text_bytes);
    r_line = (v.line == LINE_R);
    disp = "DROP";
    if (v.pass && !r_line) stale_packet[v.line == LINE_B][ch] = 1;
    hdiff = time_s0 - m_hold_deadline[ch];
    hold_live = m_hold[ch] && hdiff[31];
    dold = s - m_hold_next[ch];
    in_old = (!dold[63] && dold < 64'(Window)) || (dold[63] && -dold <= 64'(StaleDist));
    d = s - m_next[ch];
    dh = s - m_high[ch];

    if (!v.pass) begin
      // failed packets change nothing
    end else if (!r_line && hold_live && in_old) begin
      cov_holdoff++;
    end else if (!m_synced[ch]) begin
      // With records of the old session still draining, the packet is held
      // and released alone, or dropped without cells.
      if (r_line) begin
        cov_late++;
      end else if (m_drain[ch] == 0 || store_ok) begin
        if (m_drain[ch] == 0) begin
          disp = $sformatf("DELIVER %0d", m_ticket[ch]);
          expect_rec(ch, new_item(0, s, 0));
        end else begin
          Item run;
          run = new_item(1, 0, 0);
          run.run.push_back(s);
          disp = $sformatf("STORE %0d", handle);
          if (m_beside) short_item[ch] = run;
          else expect_rec(ch, run);
          m_resv -= k;
        end
        m_synced[ch] = 1;
        m_next[ch]   = s + 1;
        m_high[ch]   = s;
      end else begin
        cov_full_drop++;
      end
    end else if (d == 0) begin
      bit gap_here;
      gap_here = m_gaps[ch].size() != 0 && m_gaps[ch][0].lo == s;
      if (gap_here && m_gaps[ch][0].lost) fail("lowest gap lost and not released");
      if (gap_here) begin
        if (m_drain[ch] == 0) begin
          disp = $sformatf("DELIVER %0d", m_ticket[ch]);
          expect_rec(ch, new_item(0, s, 0));
        end else if (store_ok) begin
          disp = $sformatf("STORE %0d", handle);
          model_store(ch, s, handle, k);
          cov_drain_fill++;
        end else begin
          cov_full_drop++;
        end
        if (m_drain[ch] == 0 || store_ok) begin
          if (r_line) cov_retx_fill++;
          else cov_peer_fill++;
          if (m_gaps[ch][0].hi == s) begin
            m_gen_valid[m_gaps[ch][0].index] = 0;
            void'(m_gaps[ch].pop_front());
          end else begin
            m_gaps[ch][0].lo = s + 1;
          end
          m_next[ch] = s + 1;
          if (m_drain[ch] == 0) model_advance(ch);
          else advance_or_hold(ch);
        end
      end else if (r_line) begin
        cov_late++;
      end else if (m_drain[ch] == 0) begin
        disp = $sformatf("DELIVER %0d", m_ticket[ch]);
        expect_rec(ch, new_item(0, s, 0));
        m_next[ch] = s + 1;
        m_high[ch] = s;
      end else if (store_ok) begin
        disp = $sformatf("STORE %0d", handle);
        model_store(ch, s, handle, k);
        m_high[ch] = s;
        m_next[ch] = s + 1;
        advance_or_hold(ch);
        cov_drain_fill++;
      end else begin
        cov_full_drop++;
      end
    end else if (!d[63] && (dh == 0 || dh[63])) begin
      gi = -1;
      foreach (m_gaps[ch][i]) begin
        if (!seq_before(s, m_gaps[ch][i].lo) && !seq_before(m_gaps[ch][i].hi, s)) gi = i;
      end
      if (gi < 0 || m_gaps[ch][gi].lost) begin
        if (r_line) cov_late++;
      end else if (!store_ok) begin
        cov_full_drop++;
      end else begin
        gap_t g;
        g = m_gaps[ch][gi];
        disp = $sformatf("STORE %0d", handle);
        model_store(ch, s, handle, k);
        if (r_line) cov_retx_fill++;
        else cov_peer_fill++;
        if (g.lo == s && g.hi == s) begin
          m_gen_valid[g.index] = 0;
          m_gaps[ch].delete(gi);
        end else if (g.lo == s) begin
          m_gaps[ch][gi].lo = s + 1;
        end else if (g.hi == s) begin
          m_gaps[ch][gi].hi = s - 1;
        end else begin
          if (!free_ok) fail("split decided without a free entry");
          m_gaps[ch][gi].hi = s - 1;
          model_open(ch, s + 1, g.hi, free_idx, g.origin);
          cov_split++;
        end
      end
    end else if (r_line) begin
      cov_late++;
    end else if (!d[63] && d < 64'(Window)) begin
      if (d == 64'(Window - 1)) cov_window_edge++;
      if (!store_ok) begin
        cov_full_drop++;
      end else begin
        disp = $sformatf("STORE %0d", handle);
        model_store(ch, s, handle, k);
        if (dh != 1) begin
          if (!free_ok) fail("gap opened without a free entry");
          model_open(ch, m_high[ch] + 1, s - 1, free_idx, cycle);
        end
        m_high[ch] = s;
      end
    end else if (d[63] && -d <= 64'(StaleDist)) begin
      cov_stale++;
      if (-d == 64'(StaleDist)) cov_window_edge++;
    end else if (d[63] && dut_drop_midway) begin
      cov_stale_midway++;
    end else if (!hold_live && !store_ok) begin
      // A reset packet without cells is dropped, and the session stays
      cov_full_drop++;
    end else if (!hold_live) begin
      // Session reset: every gap lost, the chain released in order, the
      // marker, then the new packet, held and released alone
      Item run;
      cov_reset++;
      foreach (m_gaps[ch][i]) m_gaps[ch][i].lost = 1;
      m_hold[ch] = 1;
      m_hold_next[ch] = m_high[ch] + 1;
      m_hold_deadline[ch] = time_s1 + Holdoff;
      if (m_gaps[ch].size() != 0) begin
        model_lose_lowest(ch);
        model_advance(ch);
      end
      if (m_held[ch].size() != 0) fail("reset left packets held");
      expect_rec(ch, new_item(3, s, m_high[ch] + 1));
      disp = $sformatf("STORE %0d", handle);
      run = new_item(1, 0, 0);
      run.run.push_back(s);
      expect_rec(ch, run);
      m_resv -= k;
      m_next[ch] = s + 1;
      m_high[ch] = s;
    end
    if (m_disp[input_b].exists(v.pkt_id)) fail($sformatf("packet index %0d decided twice", v.pkt_id));
    m_disp[input_b][v.pkt_id] = disp;
    return disp;
  endfunction

  function automatic void model_gap_event(gap_evt_t e);
    int ch, gi;
    ch = e.channel;
    gi = -1;
    foreach (m_gaps[ch][i]) if (m_gaps[ch][i].index == e.index) gi = i;
    if (gi < 0 || !m_gen_valid[e.index] || m_gen[e.index] != e.gen || m_gaps[ch][gi].lost) begin
      cov_stale_evt++;
      return;
    end
    if (e.kind == GAP_EVT_EVICT) cov_evict++;
    if (gi == 0 && !m_defer) begin
      model_lose_lowest(ch);
      model_advance(ch);
    end else begin
      m_gaps[ch][gi].lost = 1;
    end
  endfunction

  function automatic void model_flush(int ch);
    foreach (m_gaps[ch][i]) m_gen_valid[m_gaps[ch][i].index] = 0;
    m_gaps[ch].delete();
    m_held[ch].delete();
    m_synced[ch] = 0;
    m_hold[ch]   = 0;
    cov_flush++;
  endfunction

  // DUT RECORDS AND DELIVERED ORDER
  Item got[Channels][int];
  int got_next[Channels];
  bit chk_synced[Channels];
  logic [63:0] chk_next[Channels];
  int resync_at[Channels][$];
  int delivered_items = 0;
  int delivered_seqs = 0;
  int lost_seqs = 0;

  function automatic void order_check(int ch);
    while (got[ch].exists(
        got_next[ch]
    )) begin
      Item it;
      it = got[ch][got_next[ch]];
      got[ch].delete(got_next[ch]);
      if (resync_at[ch].size() != 0 && resync_at[ch][0] == got_next[ch]) begin
        void'(resync_at[ch].pop_front());
        chk_synced[ch] = 0;
      end
      got_next[ch] = (got_next[ch] + 1) % TicketMod;
      delivered_items++;
      case (it.kind)
        0: begin
          if (chk_synced[ch] && it.seq != chk_next[ch])
            fail($sformatf("ch %0d delivered %0h, expected %0h", ch, it.seq, chk_next[ch]));
          chk_synced[ch] = 1;
          chk_next[ch]   = it.seq + 1;
          delivered_seqs++;
        end
        1: begin
          // The packet that synchronises a channel after a flush can be a run
          // of its own, when the old session's records were still leaving.
          if (!chk_synced[ch] && it.run.size() == 1) begin
            chk_synced[ch] = 1;
            chk_next[ch]   = it.run[0];
          end
          foreach (it.run[i]) begin
            if (!chk_synced[ch] || it.run[i] != chk_next[ch])
              fail($sformatf("ch %0d run delivers %0h, expected %0h", ch, it.run[i], chk_next[ch]));
            chk_next[ch] = it.run[i] + 1;
            delivered_seqs++;
          end
        end
        2: begin
          if (!chk_synced[ch] || it.seq != chk_next[ch] || seq_before(it.aux, it.seq))
            fail($sformatf(
                 "ch %0d loss %0h..%0h, expected from %0h", ch, it.seq, it.aux, chk_next[ch]));
          lost_seqs += int'(it.aux - it.seq) + 1;
          chk_next[ch] = it.aux + 1;
        end
        default: begin
          if (!chk_synced[ch] || it.aux != chk_next[ch])
            fail($sformatf("ch %0d reset marker old %0h, expected %0h", ch, it.aux, chk_next[ch]));
          chk_next[ch] = it.seq;
        end
      endcase
    end
  endfunction

  function automatic void got_rec(int ch, int ticket, Item it);
    if (!m_expect[ch].exists(ticket)) begin
      fail($sformatf("ch %0d ticket %0d: DUT %s, model has nothing", ch, ticket, it.text()));
    end else begin
      if (m_expect[ch][ticket].text() != it.text())
        fail($sformatf(
             "ch %0d ticket %0d: DUT %s, model %s",
             ch,
             ticket,
             it.text(),
             m_expect[ch][ticket].text()
             ));
      m_expect[ch].delete(ticket);
    end
    if (got[ch].exists(ticket)) fail($sformatf("ch %0d ticket %0d issued twice", ch, ticket));
    got[ch][ticket] = it;
    order_check(ch);
  endfunction

  // Disposition in order per line, checked against the model
  arb_verdict_t disp_in[2][int];
  longint disp_in_time[2][int];
  int lat_min = 1000, lat_max = 0;
  longint lat_sum = 0;
  int lat_count = 0;
  int fill_min = 1000, fill_max = 0, fill_count = 0;
  longint dec_time[2][$];
  int dec_min = 1000, dec_max = 0;

  function automatic void take_disp(int input_b, disp_t dsp, output Item direct,
                                    output int direct_ticket, output longint accepted,
                                    output int channel);
    arb_verdict_t v;
    string s;
    direct = null;
    direct_ticket = -1;
    accepted = 0;
    channel = 0;
    if (!disp_in[input_b].exists(dsp.pkt_id)) begin
      fail($sformatf("disposition for packet index %0d without verdict", dsp.pkt_id));
      return;
    end
    v = disp_in[input_b][dsp.pkt_id];
    accepted = disp_in_time[input_b][dsp.pkt_id];
    disp_in[input_b].delete(dsp.pkt_id);
    disp_in_time[input_b].delete(dsp.pkt_id);
    channel = v.channel;
    if (cycle - accepted < lat_min) lat_min = int'(cycle - accepted);
    if (cycle - accepted > lat_max) lat_max = int'(cycle - accepted);
    lat_sum += cycle - accepted;
    lat_count++;
    case (dsp.action)
      DISP_DELIVER: s = $sformatf("DELIVER %0d", dsp.ticket);
      DISP_STORE: s = $sformatf("STORE %0d", dsp.handle);
      default: s = "DROP";
    endcase
    if (!m_disp[input_b].exists(dsp.pkt_id)) fail("disposition before the model's decision");
    else begin
      string e;
      e = m_disp[input_b][dsp.pkt_id];
      m_disp[input_b].delete(dsp.pkt_id);
      if (e != s)
        fail($sformatf(
             "line %s ch %0d seq %0h: DUT %s, model %s", input_b ? "B" : "A", v.channel, v.seq, s, e
             ));
    end
    if (dsp.action == DISP_STORE) begin
      packet_t p;
      p.ch  = v.channel;
      p.seq = v.seq;
      if (pkt.exists(dsp.handle)) fail($sformatf("handle %0d stored twice", dsp.handle));
      pkt[dsp.handle] = p;
    end
    if (dsp.action == DISP_DELIVER) begin
      direct = new_item(0, v.seq, 0);
      direct_ticket = dsp.ticket;
    end
  endfunction

  function automatic int chain_find(int ch, int handle);
    foreach (chain[ch][i]) if (chain[ch][i] == handle) return i;
    return -1;
  endfunction

  function automatic void take_list_op(list_op_t op);
    int ch, pos;
    drain_rec_t r;
    Item it;
    ch = op.channel;
    case (op.op)
      LIST_APPEND: chain[ch].push_back(op.handle);
      LIST_INSERT: begin
        if (op.at_head) chain[ch].push_front(op.handle);
        else begin
          pos = chain_find(ch, op.after);
          if (pos < 0) fail($sformatf("insert after handle %0d not in chain %0d", op.after, ch));
          else chain[ch].insert(pos + 1, op.handle);
        end
      end
      LIST_DETACH: begin
        pos = chain_find(ch, op.last);
        if (pos < 0) fail($sformatf("detach to handle %0d not in chain %0d", op.last, ch));
        it = new_item(1, 0, 0);
        r.kind = 0;
        r.ch = ch;
        for (int i = 0; i <= pos; i++) begin
          int h;
          h = chain[ch].pop_front();
          foreach (pkt_cells[h][j]) r.cells.push_back(pkt_cells[h][j]);
          pkt_cells.delete(h);
          it.run.push_back(pkt[h].seq);
          pkt.delete(h);
        end
        drain.push_back(r);
        got_rec(ch, op.ticket, it);
      end
      LIST_MARKER: begin
        r.kind = 1;
        r.ch   = ch;
        drain.push_back(r);
        got_rec(ch, op.ticket, new_item((op.marker == KIND_LOSS) ? 2 : 3, op.seq, op.seq_aux));
        if (op.marker == KIND_LOSS) begin
          if (m_releasing[ch] == 0) fail($sformatf("ch %0d loss marker without a released gap", ch));
          else m_releasing[ch]--;
        end
      end
      LIST_FLUSH: begin
        r.kind = 2;
        r.ch   = ch;
        while (chain[ch].size() != 0) begin
          int h;
          h = chain[ch].pop_front();
          foreach (pkt_cells[h][j]) r.cells.push_back(pkt_cells[h][j]);
          pkt_cells.delete(h);
          pkt.delete(h);
        end
        drain.push_back(r);
      end
      default: fail("unknown list operation");
    endcase
  endfunction

  // GAP TIMER CHECKS
  longint entry_origin[Entries];
  bit entry_no_wait[Entries];
  longint entry_held[Entries];  // cycles its due declaration was held
  int timer_bound;
  longint evict_seen = 0;

  // PARK BITS
  // A slot's parked bit is set only while its verdict is accepted and not
  // disposed of, and it is low in the cycle before the disposition, which
  // the verdict buffer checks as well.
  logic [1:0][HoldPackets-1:0] parked_last = '0;
  bit parked_seen[2][HoldPackets];
  int cov_parked_disp = 0;

  function automatic void park_bits_check();
    for (int l = 0; l < 2; l++) begin
      for (int p = 0; p < HoldPackets; p++) begin
        if (parked[l][p]) begin
          if (!disp_in[l].exists(p))
            fail($sformatf("line %0d slot %0d reported parked without a verdict", l, p));
          parked_seen[l][p] = 1;
        end
      end
    end
    if (da_valid && parked_last[0][da.pkt_id])
      fail($sformatf("line A slot %0d disposed of while parked a cycle before", da.pkt_id));
    if (db_valid && parked_last[1][db.pkt_id])
      fail($sformatf("line B slot %0d disposed of while parked a cycle before", db.pkt_id));
    if (da_valid && parked_seen[0][da.pkt_id]) cov_parked_disp++;
    if (db_valid && parked_seen[1][db.pkt_id]) cov_parked_disp++;
    if (da_valid) parked_seen[0][da.pkt_id] = 0;
    if (db_valid) parked_seen[1][db.pkt_id] = 0;
    parked_last = parked;
  endfunction

  // MONITOR
  // Every cycle: inputs taken, outputs of the previous decision, then the
  // decision of this cycle, then the frees and drain completions.
  logic [31:0] time_prev;
  longint measure_fill_acc[Channels];

  always @(posedge clk) begin
    if (rst_n) begin
      Item direct_a, direct_b;
      int ticket_a, ticket_b, ch_a, ch_b;
      longint acc_a, acc_b;
      direct_a = null;
      direct_b = null;

      // Meetings at the inputs. The order of a channel's decisions is
      // checked below, when they are made.
      if (va_valid && vb_valid && va.channel == vb.channel && va.seq == vb.seq &&
          vb.line == LINE_B && va.pass && vb.pass)
        cov_meet_lines++;
      if (flush_valid && va_valid && flush_channel == va.channel) cov_meet_flush++;
      if (va_valid && offer_a < 0) offer_a = cycle;
      if (vb_valid && offer_b < 0) offer_b = cycle;

      // accepted inputs
      if (va_valid && va_ready) begin
        if (m_in[0].exists(va.pkt_id)) fail($sformatf("line A packet index %0d reused", va.pkt_id));
        m_in[0][va.pkt_id] = va;
        m_in_time[0][va.pkt_id] = cycle;
        m_in_offer[0][va.pkt_id] = va_verified;
        disp_in[0][va.pkt_id] = va;
        disp_in_time[0][va.pkt_id] = cycle;
        if (ripe_window && va.channel != ripe_channel && cycle - offer_a > ripe_wait_max)
          ripe_wait_max = int'(cycle - offer_a);
        if (overlap_window && va.channel != overlap_x && va.channel != overlap_y &&
            cycle - offer_a > overlap_wait_max)
          overlap_wait_max = int'(cycle - offer_a);
        offer_a = -1;
      end
      if (vb_valid && vb_ready) begin
        if (m_in[1].exists(vb.pkt_id)) fail($sformatf("line B packet index %0d reused", vb.pkt_id));
        m_in[1][vb.pkt_id] = vb;
        m_in_time[1][vb.pkt_id] = cycle;
        m_in_offer[1][vb.pkt_id] = vb_verified;
        disp_in[1][vb.pkt_id] = vb;
        disp_in_time[1][vb.pkt_id] = cycle;
        if (ripe_window && vb.channel != ripe_channel && cycle - offer_b > ripe_wait_max)
          ripe_wait_max = int'(cycle - offer_b);
        if (overlap_window && vb.channel != overlap_x && vb.channel != overlap_y &&
            cycle - offer_b > overlap_wait_max)
          overlap_wait_max = int'(cycle - offer_b);
        offer_b = -1;
      end
      if (va_valid && va_ready && !(dut.granted && dut.grant == bfh_seq_pkg::SRC_A)) cov_moved++;
      if (vb_valid && vb_ready && !(dut.granted && dut.grant == bfh_seq_pkg::SRC_B)) cov_moved++;

      // outputs
      a_taken = va_valid && va_ready;
      b_taken = vb_valid && vb_ready;
      flush_taken = flush_valid && flush_ready;
      exh_taken = exh_valid && exh_ready;
      park_bits_check();
      if (da_valid) take_disp(0, da, direct_a, ticket_a, acc_a, ch_a);
      if (db_valid) take_disp(1, db, direct_b, ticket_b, acc_b, ch_b);
      if (direct_a != null) got_rec(ch_a, ticket_a, direct_a);
      if (direct_b != null) got_rec(ch_b, ticket_b, direct_b);
      // Peer-fill release: the run leaves with the fill's own disposition
      if (lop_valid && lop.op == LIST_DETACH) begin
        if (direct_a != null && (ticket_a + 1) % TicketMod == int'(lop.ticket) && ch_a == lop.channel)
          note_fill(cycle - acc_a);
        if (direct_b != null && (ticket_b + 1) % TicketMod == int'(lop.ticket) && ch_b == lop.channel)
          note_fill(cycle - acc_b);
      end
      if (lop_valid) take_list_op(lop);

      // decision
      m_defer = dut.defer_now;
      if (dut.s1_q.valid) begin
        if (dut.park_now) begin
          if (dut.park_gap_now) begin
            cov_park++;
            if (live_entries() < Entries - 2)
              fail($sformatf("parked with %0d of %0d gap entries in use", live_entries(), Entries));
          end else begin
            cov_wait_release++;
          end
        end else begin
          case (int'(dut.s1_q.kind))
            0: begin
              int b, p;
              arb_verdict_t v;
              string disp;
              b = dut.s1_q.line_b;
              v = dut.s1_q.verdict;
              p = v.pkt_id;
              if (!m_in[b].exists(p) || m_in[b][p].channel != v.channel ||
                  m_in[b][p].seq != v.seq) begin
                fail("decision without accepted verdict");
              end else begin
                longint offer;
                offer = m_in_offer[b][p];
                dec_time[b].push_back(cycle - m_in_time[b][p]);
                if (cycle - m_in_time[b][p] < dec_min) dec_min = int'(cycle - m_in_time[b][p]);
                if (cycle - m_in_time[b][p] > dec_max) dec_max = int'(cycle - m_in_time[b][p]);
                if (dut.s1_q.discard) begin
                  // discarded by a flush of its channel while it was parked
                  m_in[b].delete(p);
                  m_in_time[b].delete(p);
                  m_in_offer[b].delete(p);
                  m_disp[b][p] = "DROP";
                  cov_discard++;
                  disp = "DROP";
                end else begin
                  m_beside = dut.follow_d.valid && dut.follow_d.beside;
                  if (m_beside) begin
                    cov_beside++;
                    short_from[v.channel]  = cycle;
                    short_offer[v.channel] = offer;
                    short_ports[v.channel] = 0;
                  end
                  disp = model_verdict(
                      b, v, (m_resv >= cells_of(v.text_bytes)) && alloc_valid, alloc_handle,
                      free_valid, free_index, time_prev, now_time[31:0],
                      bfh_seq_pkg::counter_only(dut.s1_q.cls) && dut.u_wait.releasing[v.channel]);
                end
                // A decision that changes the channel goes after every verdict
                // of its channel verified before it, line A first in a tie.
                if (disp != "DROP") begin
                  for (int k = 0; k < ver_count[0] - offer_count[0]; k++) begin
                    if (qa[k].v.channel == v.channel && qa[k].verified < offer)
                      fail($sformatf("ch %0d seq %0h decided ahead of line A seq %0h verified earlier",
                                     v.channel, v.seq, qa[k].v.seq));
                  end
                  for (int k = 0; k < ver_count[1] - offer_count[1]; k++) begin
                    if (qb[k].v.channel == v.channel && qb[k].verified < offer)
                      fail($sformatf("ch %0d seq %0h decided ahead of line B seq %0h verified earlier",
                                     v.channel, v.seq, qb[k].v.seq));
                  end
                  if (va_valid && !(va_ready) && va.channel == v.channel && va_verified < offer)
                    fail($sformatf("ch %0d seq %0h decided ahead of line A's offered seq %0h",
                                   v.channel, v.seq, va.seq));
                  if (vb_valid && !(vb_ready) && vb.channel == v.channel && vb_verified < offer)
                    fail($sformatf("ch %0d seq %0h decided ahead of line B's offered seq %0h",
                                   v.channel, v.seq, vb.seq));
                  for (int l = 0; l < 2; l++) begin
                    foreach (m_in[l][q]) begin
                      if (m_in[l][q].channel == v.channel &&
                          (m_in_offer[l][q] < offer || (m_in_offer[l][q] == offer && l < b)))
                        fail($sformatf(
                             "ch %0d seq %0h decided ahead of line %0d seq %0h verified earlier",
                             v.channel, v.seq, l, m_in[l][q].seq));
                    end
                  end
                end
              end
            end
            1: begin
              if (m_defer) cov_deferred++;
              model_gap_event(dut.s1_q.evt);
            end
            2: begin
              if (short_item[dut.s1_q.channel] != null || short_advance[dut.s1_q.channel])
                cov_beside_flush++;
              short_item[dut.s1_q.channel] = null;
              short_advance[dut.s1_q.channel] = 0;
              model_flush(dut.s1_q.channel);
              resync_at[dut.s1_q.channel].push_back(m_ticket[dut.s1_q.channel]);
            end
            3: begin
              int ch;
              ch = dut.s1_q.channel;
              cov_exhaust++;
              // A channel whose lowest gap waits for its loss release has no
              // open lowest gap to declare.
              if (m_gaps[ch].size() != 0 && !m_gaps[ch][0].lost) begin
                if (m_defer) begin
                  m_gaps[ch][0].lost = 1;
                end else begin
                  model_lose_lowest(ch);
                  model_advance(ch);
                end
              end
            end
            4: begin
              if (dut.s1_q.follow.beside) begin
                if (dut.park_step_q) cov_beside_park++;
                if (m_defer) cov_beside_defer++;
                model_short_step(dut.s1_q.channel);
              end
            end
            5: begin
              // deferred start of the lowest lost gap's release
              int ch;
              ch = dut.s1_q.channel;
              if (m_gaps[ch].size() == 0 || !m_gaps[ch][0].lost)
                fail($sformatf("ch %0d deferred loss start without a lost lowest gap", ch));
              else begin
                m_defer = 0;
                model_lose_lowest(ch);
                model_advance(ch);
              end
            end
            default: ;
          endcase
        end
      end

      // drain records and frees of this cycle
      if (lop_valid && (lop.op == LIST_DETACH || lop.op == LIST_MARKER)) m_drain[lop.channel]++;
      if (done_valid) m_drain[done_channel]--;
      m_resv += cells_freed;
      if (alloc_pop) begin
        int k;
        k = cells_of(dut.s1_q.verdict.text_bytes);
        if (pool.size() < k) fail("store promised more cells than are free");
        else begin
          void'(pool.pop_front());
          if (pkt_cells.exists(alloc_handle)) fail("allocated handle still holds cells");
          pkt_cells[alloc_handle].push_back(alloc_handle);
          for (int i = 1; i < k; i++) pkt_cells[alloc_handle].push_back(pool.pop_front());
        end
      end

      // gap manager
      // A split keeps its parent's schedule.
      if (gop_valid && gop.op == GAP_OP_OPEN) begin
        entry_origin[gop.index]  = cycle;
        entry_no_wait[gop.index] = line_stale[(gop.line==LINE_B)?0 : 1][gop.channel];
        entry_held[gop.index]    = 0;
        begin
          int peer, expect_flag;
          peer = (gop.line == LINE_B) ? 0 : 1;
          expect_flag = stale_expect(peer, gop.channel);
          if (expect_flag != 2 && line_stale[peer][gop.channel] != expect_flag[0])
            stale_fail($sformatf("ch %0d gap at %0h opens with line %0d stale %0d, expected %0d",
                                 gop.channel, gop.lo, peer, line_stale[peer][gop.channel],
                                 expect_flag));
          if (int'(gop.channel) == StaleOnlyA && stale_part == 1 && expect_flag == 0)
            stale_gap_opens++;
          if (int'(gop.channel) == StaleOnlyA && stale_part == 3 && expect_flag == 1)
            stale_gap_no_wait++;
        end
      end
      if (gop_valid && gop.op == GAP_OP_SPLIT) begin
        entry_origin[gop.index]  = entry_origin[gop_link];
        entry_no_wait[gop.index] = entry_no_wait[gop_link];
        entry_held[gop.index]    = entry_held[gop_link];
      end
      if (gevt_valid && gevt_ready && gevt.kind == GAP_EVT_EVICT) evict_seen++;
      // Loss declared exactly on the retry schedule from the gap's opening,
      // not counting the cycles in which the park held the declaration
      for (int i = 0; i < Entries; i++) begin
        if (gaps.declare_vec[i] && gaps.hold_vec[i]) begin
          entry_held[i]++;
          cov_held++;
        end
        if (gaps.lose_vec[i]) begin
          longint age, due;
          age = cycle - entry_origin[i] - entry_held[i];
          due = RetryInterval * ((1 << RetryLimit) - 1) + (entry_no_wait[i] ? 0 : PeerWait);
          if (age < due || age > due + TimerSlack)
            fail($sformatf("entry %0d declared lost after %0d cycles, schedule %0d", i, age, due));
          cov_timer++;
        end
      end
      if (req_valid && req_ready) begin
        reply_t r;
        int ch, gi;
        requests_seen++;
        ch = req.channel;
        gi = -1;
        foreach (m_gaps[ch][i]) if (m_gaps[ch][i].index == req.index) gi = i;
        if (gi >= 0 && (seq_before(
                m_gaps[ch][gi].lo, req.lo
            ) || seq_before(
                req.lo + 64'(req.count) - 1, m_gaps[ch][gi].hi
            )))
          fail($sformatf(
               "request %0h+%0d does not cover gap %0h..%0h",
               req.lo,
               req.count,
               m_gaps[ch][gi].lo,
               m_gaps[ch][gi].hi
               ));
        if ($urandom_range(99) >= silent_pct) begin
          r.ch = ch;
          r.lo = req.lo;
          r.count = req.count;
          r.at = cycle + $urandom_range(20, 150);
          replies.push_back(r);
        end
      end
      stale_check();
      time_prev <= now_time[31:0];
      cycle <= cycle + 1;
      time_extra <= time_extra + 64'(time_step - 1);
    end
  end

  function automatic void note_fill(longint lat);
    if (lat < fill_min) fill_min = int'(lat);
    if (lat > fill_max) fill_max = int'(lat);
    fill_count++;
  endfunction

  // DRIVERS
  int free_cursor = 0;
  bit alloc_steady = 0;  // the allocator always offers a handle
  bit reorder_slow = 0;
  int exhaust_gap = 0;

  // A verdict names its packet by a verdict buffer slot, which stays taken
  // until its disposition. A line without a free slot offers nothing.
  int slot_next[2] = '{0, 0};

  function automatic int free_slot(int b);
    for (int k = 0; k < HoldPackets; k++) begin
      int p;
      p = (slot_next[b] + k) % HoldPackets;
      if (!disp_in[b].exists(p)) begin
        slot_next[b] = (p + 1) % HoldPackets;
        return p;
      end
    end
    return -1;
  endfunction

  // Each line's verdicts are verified one a cycle at most, in line order,
  // and wait as a verdict buffer would until their report is taken. A
  // verdict is offered only after its verification, and no more verdicts
  // wait verified than a verdict buffer holds packets.
  int ver_count[2] = '{0, 0};  // verified
  longint va_verified = 0, vb_verified = 0;
  int offer_count[2] = '{0, 0};  // offered at the port
  int taken_count[2] = '{0, 0};

  task automatic drive_inputs();
    int p;
    if (a_taken) taken_count[0]++;
    if (b_taken) taken_count[1]++;
    // verifications
    verified = '0;
    if (qa.size() > ver_count[0] - offer_count[0] &&
        ver_count[0] - taken_count[0] < HoldPackets - 2) begin
      if (qa[ver_count[0] - offer_count[0]].ready <= cycle) begin
        qa[ver_count[0] - offer_count[0]].verified = cycle;
        verified[0] = 1'b1;
        ver_count[0]++;
      end
    end
    if (qb.size() > ver_count[1] - offer_count[1] &&
        ver_count[1] - taken_count[1] < HoldPackets - 2) begin
      if (qb[ver_count[1] - offer_count[1]].ready <= cycle) begin
        qb[ver_count[1] - offer_count[1]].verified = cycle;
        verified[1] = 1'b1;
        ver_count[1]++;
      end
    end
    // verdicts: valid held until taken
    if (!va_valid || a_taken) begin
      p = free_slot(0);
      if (qa.size() != 0 && ver_count[0] > offer_count[0] && p >= 0) begin
        va_verified = qa[0].verified;
        va = qa.pop_front().v;
        va.pkt_id = PktIdW'(p);
        va_valid = 1;
        offer_count[0]++;
      end else va_valid = 0;
    end
    if (!vb_valid || b_taken) begin
      p = free_slot(1);
      if (qb.size() != 0 && ver_count[1] > offer_count[1] && p >= 0) begin
        vb_verified = qb[0].verified;
        vb = qb.pop_front().v;
        vb.pkt_id = PktIdW'(p);
        vb_valid = 1;
        offer_count[1]++;
      end else vb_valid = 0;
    end
    serve_replies();

    // allocator offer
    alloc_valid  = pool.size() != 0 && (alloc_steady || $urandom_range(19) != 0);
    alloc_handle = (pool.size() != 0) ? CellW'(pool[0]) : '0;

    // drain: one record at a time, two cells a cycle
    cells_freed  = 0;
    done_valid   = 0;
    if (drain.size() != 0 && $urandom_range(99) >= (reorder_slow ? 90 : drain_slow_pct)) begin
      drain_rec_t r;
      r = drain[0];
      if (r.cells.size() != 0) begin
        while (drain[0].cells.size() != 0 && cells_freed < 2) begin
          pool.push_back(drain[0].cells.pop_front());
          cells_freed++;
        end
      end else begin
        if (r.kind != 2) begin
          done_valid   = 1;
          done_channel = ChanW'(r.ch);
        end
        void'(drain.pop_front());
      end
    end

    // exhaustion request while the pool is low, held until taken
    if (!exh_valid || exh_taken) begin
      exh_valid = 0;
      if (exhaust_gap > 0) exhaust_gap--;
      else if (pool.size() < 256) begin
        exh_valid   = 1;
        exhaust_gap = 64;
      end
    end
    if (flush_taken) flush_valid = 0;
    req_ready = $urandom_range(3) != 0;
  endtask

  always @(negedge clk) begin
    if (rst_n) begin
      drive_inputs();
    end
  end

  // SCENARIOS
  task automatic run_random(int cycles, int active, int rate_pct);
    repeat (cycles) begin
      @(negedge clk);
      if ($urandom_range(99) < rate_pct) publish($urandom_range(active - 1));
    end
  endtask

  task automatic wait_idle(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic flush(int ch);
    @(negedge clk);
    flush_channel = ChanW'(ch);
    flush_valid   = 1;
    while (flush_valid) @(negedge clk);
  endtask

  // Restart with the lagging line B still carrying the old session, then an
  // old-session reply.
  task automatic restart(int ch, logic [63:0] new_seq);
    logic [63:0] old;
    old = pub_next[ch] - 3;
    pub_next[ch] = new_seq;
    repeat (4) begin
      run_random(3, 1, 0);
      publish(ch);
    end
    // late copies of the old session on line B and a late reply
    push(1, make_verdict(LINE_B, ch, old, 100, 1, 0), 2);
    push(1, make_verdict(LINE_R, ch, old - 1, 100, 1, 0), 4);
    push(0, make_verdict(LINE_A, ch, old + 1, 100, 1, 0), 6);
  endtask

  // R9: an entry's loss event waits while a fill frees the entry and
  // another channel's new gap reuses it. Line A is kept busy on three
  // channels in turn, so the event cannot be taken meanwhile.
  int flood_turn = 0;

  function automatic void flood_one();
    int ch;
    ch = 22 + (flood_turn % 3);
    flood_turn++;
    push(0, make_verdict(LINE_A, ch, pub_next[ch], 0, 1, 0), 0);
    pub_next[ch]++;
  endfunction

  task automatic race_generation();
    int ch0 = 20, ch1 = 21;
    logic [63:0] base0, base1;
    int waited;
    silent_pct = 100;
    base0 = pub_next[ch0];
    base1 = pub_next[ch1];
    push(0, make_verdict(LINE_A, ch0, base0, 0, 1, 0), 0);
    push(0, make_verdict(LINE_A, ch1, base1, 0, 1, 0), 0);
    push(0, make_verdict(LINE_A, ch0, base0 + 2, 0, 1, 0), 1);
    wait_idle(20);
    waited = 0;
    while (!(gevt_valid && gevt.channel == ch0) && waited < 2000) begin
      @(negedge clk);
      if (qa.size() < 2) flood_one();
      waited++;
    end
    if (!(gevt_valid && gevt.channel == ch0))
      fail($sformatf("ch %0d gap event not raised within %0d cycles", ch0, waited));
    push(0, make_verdict(LINE_A, ch0, base0 + 1, 0, 1, 0), 0);
    repeat (6) flood_one();
    push(0, make_verdict(LINE_A, ch1, base1 + 2, 0, 1, 0), 0);
    repeat (8) flood_one();
    pub_next[ch0] = base0 + 3;
    pub_next[ch1] = base1 + 3;
    push(0, make_verdict(LINE_A, ch1, base1 + 1, 0, 1, 0), 40);
    silent_pct = 10;
  endtask

  // Window edges on one channel: d = W-1 is held, d = -Wb is stale, and just
  // past either a session reset.
  task automatic window_edges(int ch);
    logic [63:0] n;
    n = pub_next[ch];
    push(0, make_verdict(LINE_A, ch, n, 10, 1, 0), 0);
    push(0, make_verdict(LINE_A, ch, n + Window, 10, 1, 0), 2);
    push(0, make_verdict(LINE_A, ch, n - StaleDist + 1, 10, 1, 0), 2);
    for (logic [63:0] s = n + 1; s != n + Window; s++) begin
      push(1, make_verdict(LINE_B, ch, s, 0, 1, 0), 1);
    end
    push(1, make_verdict(LINE_B, ch, n + Window + 1, 0, 1, 0), 1);
    pub_next[ch] = n + Window + 2;
    // one past the window resets the session
    n = pub_next[ch+1];
    push(0, make_verdict(LINE_A, ch + 1, n, 10, 1, 0), 0);
    push(0, make_verdict(LINE_A, ch + 1, n + 1 + Window, 10, 1, 0), 2);
    pub_next[ch+1] = n + Window + 2;
  endtask

  // Table full: many single-sequence gaps across channels with silent replies.
  // The lines' backlogs drain first, so that loss events are taken at once
  // and the event register is free for an eviction.
  task automatic fill_table();
    silent_pct = 100;
    for (int i = 0; i < 5000 && (qa.size() + qb.size()) != 0; i++) wait_idle(1);
    for (int i = 0; i < 90; i++) begin
      int ch;
      ch = 24 + (i % 8);
      push(0, make_verdict(LINE_A, ch, pub_next[ch] + 1, 0, 1, 0), 0);
      pub_next[ch] += 2;
    end
    wait_idle(400);
    silent_pct = 10;
  endtask

  // The watched sequence of channel 1 (props tap u_props_c1) lost on both
  // lines after a session reset back to 'start', so its gap is in the table
  // and its loss marker passes it. The server stays silent meanwhile.
  task automatic lose_watched(int ch, logic [63:0] start, logic [63:0] lost);
    int keep_fail, keep_dup, keep_swap;
    keep_fail = fail_pct;
    keep_dup = dup_pct;
    keep_swap = swap_pct;
    fail_pct = 0;
    dup_pct = 0;
    swap_pct = 0;
    silent_pct = 100;
    pub_next[ch] = start;
    while (pub_next[ch] != lost + 4) begin
      loss_pct = (pub_next[ch] == lost) ? 100 : 0;
      publish(ch);
      run_random(3, 1, 0);
    end
    loss_pct = 0;
    wait_idle(400);
    silent_pct = 10;
    fail_pct = keep_fail;
    dup_pct = keep_dup;
    swap_pct = keep_swap;
  endtask

  // The same sequence verified on lines A and B in one cycle: in order, as
  // the fill of the lowest gap and as a fill inside a gap.
  task automatic meet_lines(int ch);
    logic [63:0] n;
    n = pub_next[ch];
    push(0, make_verdict(LINE_A, ch, n, 40, 1, 0), 0);
    wait_idle(8);
    push(0, make_verdict(LINE_A, ch, n + 1, 40, 1, 0), 1);
    push(1, make_verdict(LINE_B, ch, n + 1, 40, 1, 0), 1);
    wait_idle(8);
    push(0, make_verdict(LINE_A, ch, n + 6, 40, 1, 0), 0);
    wait_idle(8);
    push(0, make_verdict(LINE_A, ch, n + 2, 40, 1, 0), 1);
    push(1, make_verdict(LINE_B, ch, n + 2, 40, 1, 0), 1);
    wait_idle(8);
    push(0, make_verdict(LINE_A, ch, n + 4, 40, 1, 0), 1);
    push(1, make_verdict(LINE_B, ch, n + 4, 40, 1, 0), 1);
    wait_idle(8);
    push(1, make_verdict(LINE_B, ch, n + 3, 40, 1, 0), 0);
    push(1, make_verdict(LINE_B, ch, n + 5, 40, 1, 0), 0);
    wait_idle(16);
    pub_next[ch] = n + 7;
  endtask

  // A flush request in the cycle a verdict of its channel is offered: for
  // a direct delivery and for the fill of a gap.
  task automatic meet_flush_one(int ch, logic [63:0] s);
    push(0, make_verdict(LINE_A, ch, s, 40, 1, 0), 1);
    @(negedge clk);
    flush_channel = ChanW'(ch);
    flush_valid   = 1;
    while (flush_valid) @(negedge clk);
    wait_idle(8);
  endtask

  task automatic meet_flush(int ch);
    logic [63:0] n;
    n = pub_next[ch];
    push(0, make_verdict(LINE_A, ch, n, 40, 1, 0), 0);
    wait_idle(8);
    meet_flush_one(ch, n + 1);
    push(0, make_verdict(LINE_A, ch, n + 2, 40, 1, 0), 0);
    wait_idle(8);
    push(0, make_verdict(LINE_A, ch, n + 4, 40, 1, 0), 0);
    wait_idle(8);
    meet_flush_one(ch, n + 3);
    pub_next[ch] = n + 5;
  endtask

  // A session reset of channel c releases ten gaps while their loss events
  // come due, so the events wait for the release and ripen. Line B carries
  // in-order packets of channel d meanwhile, which must not wait for them.
  task automatic release_with_ripe_event(int c, int d);
    logic [63:0] n, m;
    silent_pct = 100;
    n = pub_next[c];
    m = pub_next[d];
    // Line B sees channel c too, so it is not stale and the gaps wait for it.
    push(0, make_verdict(LINE_A, c, n, 0, 1, 0), 0);
    push(1, make_verdict(LINE_B, c, n, 0, 1, 0), 0);
    push(1, make_verdict(LINE_B, d, m, 0, 1, 0), 0);
    wait_idle(8);
    for (int i = 1; i <= 10; i++) push(0, make_verdict(LINE_A, c, n + 64'(2 * i), 0, 1, 0), 0);
    // The gaps open two cycles apart and are declared lost 180 cycles after
    // they open, the first just after the reset starts its release and the
    // others before the release reaches them.
    wait_idle(178);
    ripe_channel = c;
    ripe_window = 1;
    push(0, make_verdict(LINE_A, c, n + 64'(21 + 4 * Window), 0, 1, 0), 0);
    for (int i = 1; i <= 40; i++) begin
      push(1, make_verdict(LINE_B, d, m + 64'(i), 0, 1, 0), 0);
      wait_idle(2);
    end
    ripe_window = 0;
    wait_idle(100);
    pub_next[c] = n + 64'(22 + 4 * Window);
    pub_next[d] = m + 41;
    silent_pct = 10;
  endtask

  // Two channels each hold packets above eight gaps, and both publishers
  // restart in the same cycle, x first seen on line A and y on line B. The
  // two releases overlap from that cycle on, while the new sessions go on
  // at once on both lines and park behind their releases. Lines A and B
  // carry in-order packets of channel d meanwhile, which must not wait.
  task automatic overlap_resets(int x, int y, int d);
    logic [63:0] nx, ny, m, rx, ry;
    silent_pct = 100;
    nx = pub_next[x];
    ny = pub_next[y];
    m  = pub_next[d];
    push(0, make_verdict(LINE_A, x, nx, 40, 1, 0), 0);
    push(1, make_verdict(LINE_B, x, nx, 40, 1, 0), 0);
    push(0, make_verdict(LINE_A, y, ny, 40, 1, 0), 0);
    push(1, make_verdict(LINE_B, y, ny, 40, 1, 0), 0);
    push(0, make_verdict(LINE_A, d, m, 0, 1, 0), 0);
    push(1, make_verdict(LINE_B, d, m, 0, 1, 0), 0);
    wait_idle(6);
    for (int i = 1; i <= 8; i++) begin
      push(0, make_verdict(LINE_A, x, nx + 64'(2 * i), 40, 1, 0), 0);
      push(1, make_verdict(LINE_B, y, ny + 64'(2 * i), 40, 1, 0), 0);
      push(1, make_verdict(LINE_B, x, nx + 64'(2 * i), 40, 1, 0), 0);
      push(0, make_verdict(LINE_A, y, ny + 64'(2 * i), 40, 1, 0), 0);
    end
    wait_idle(40);
    // both restarts reach the ports in one cycle
    rx = nx + 64'(20 + 4 * Window);
    ry = ny + 64'(20 + 4 * Window);
    wait (qa.size() == 0 && qb.size() == 0);
    @(negedge clk);
    overlap_x = x;
    overlap_y = y;
    overlap_window = 1;
    push(0, make_verdict(LINE_A, x, rx, 40, 1, 0), 0);
    push(1, make_verdict(LINE_B, y, ry, 40, 1, 0), 0);
    // A flush of y waits while y releases and ripens meanwhile, so it is
    // taken ahead of y's parked verdicts and discards them. It is requested
    // once y has parked a verdict, because the release may be short.
    fork
      begin
        for (int i = 0; i < 200 && !(dut.u_wait.releasing[y] && dut.u_wait.u_park.count_q[y] != 0); i++)
          @(negedge clk);
        flush(y);
      end
    join_none
    for (int i = 1; i <= 24; i++) begin
      push(0, make_verdict(LINE_A, x, rx + 64'(i), 40, 1, 0), 0);
      push(1, make_verdict(LINE_B, y, ry + 64'(i), 40, 1, 0), 0);
      push(0, make_verdict(LINE_A, d, m + 64'(i), 0, 1, 0), 0);
      push(1, make_verdict(LINE_B, x, rx + 64'(i), 40, 1, 0), 0);
      push(0, make_verdict(LINE_A, y, ry + 64'(i), 40, 1, 0), 0);
      push(1, make_verdict(LINE_B, d, m + 64'(i), 0, 1, 0), 0);
      wait_idle(3);
    end
    wait_idle(200);
    overlap_window = 0;
    cov_overlap++;
    pub_next[x] = rx + 25;
    pub_next[y] = ry + 25;
    pub_next[d] = m + 25;
    silent_pct = 10;
  endtask

  // One-step releases beside a running release: channel x restarts over 20
  // gaps, and while its release runs, channels y and z each store an
  // in-order packet and a fill that closes a gap behind their pending
  // drains. Every such release takes the short register, and its step is
  // decided within two cycles of its verdict's decision, since the ports
  // leave the cycles free.
  task automatic short_beside(int x, int y, int z);
    logic [63:0] nx, ny, nz;
    int keep_slow;
    silent_pct = 100;
    keep_slow = drain_slow_pct;
    drain_slow_pct = 97;
    alloc_steady = 1;
    nx = pub_next[x];
    ny = pub_next[y];
    nz = pub_next[z];
    push(0, make_verdict(LINE_A, x, nx, 40, 1, 0), 0);
    for (int i = 1; i <= 20; i++) push(0, make_verdict(LINE_A, x, nx + 64'(2 * i), 40, 1, 0), 0);
    // a run of y and of z is left in the drain by a fill of their gap
    push(1, make_verdict(LINE_B, y, ny, 40, 1, 0), 0);
    push(1, make_verdict(LINE_B, y, ny + 2, 40, 1, 0), 0);
    push(1, make_verdict(LINE_B, y, ny + 3, 40, 1, 0), 0);
    push(1, make_verdict(LINE_B, z, nz, 40, 1, 0), 0);
    push(1, make_verdict(LINE_B, z, nz + 2, 40, 1, 0), 0);
    push(1, make_verdict(LINE_B, z, nz + 3, 40, 1, 0), 0);
    wait (qa.size() == 0 && qb.size() == 0);
    wait_idle(4);
    push(1, make_verdict(LINE_B, y, ny + 1, 40, 1, 0), 0);
    push(1, make_verdict(LINE_B, z, nz + 1, 40, 1, 0), 0);
    wait_idle(6);
    // the restart of x, then the one-step releases while its release runs
    push(0, make_verdict(LINE_A, x, nx + 64'(44 + 4 * Window), 40, 1, 0), 0);
    for (int i = 0; i < 40 && !dut.u_wait.releasing[x]; i++) @(negedge clk);
    short_x = x;
    short_window = 1;
    push(1, make_verdict(LINE_B, y, ny + 4, 40, 1, 0), 0);
    push(1, make_verdict(LINE_B, z, nz + 4, 40, 1, 0), 0);
    push(1, make_verdict(LINE_B, y, ny + 6, 40, 1, 0), 0);
    push(1, make_verdict(LINE_B, z, nz + 6, 40, 1, 0), 0);
    push(0, make_verdict(LINE_A, y, ny + 5, 40, 1, 0), 6);
    push(0, make_verdict(LINE_A, z, nz + 5, 40, 1, 0), 0);
    wait (qa.size() == 0 && qb.size() == 0);
    wait_idle(60);
    short_window = 0;
    alloc_steady = 0;
    drain_slow_pct = keep_slow;
    wait_idle(300);
    pub_next[x] = nx + 64'(45 + 4 * Window);
    pub_next[y] = ny + 7;
    pub_next[z] = nz + 7;
    silent_pct = 10;
  endtask

  // A short step that reaches a lost gap: channel w's lowest gap is declared
  // lost and released, which leaves records in the slow drain, its next gap
  // waits 3000 cycles for its peer, and the gap above that is declared lost
  // in place. While channel x restarts over 20 gaps, w's fill closes the
  // waiting gap, its detach takes the short register and defers the loss of
  // the gap above, which x's release holds.
  int defer_seen = 0;

  task automatic short_defer(int w, int x);
    logic [63:0] nw, nx;
    int keep_slow;
    silent_pct = 100;
    keep_slow = drain_slow_pct;
    drain_slow_pct = 97;
    alloc_steady = 1;
    nw = pub_next[w];
    nx = pub_next[x];
    push(0, make_verdict(LINE_A, w, nw, 40, 1, 0), 0);
    push(1, make_verdict(LINE_B, w, nw, 40, 1, 0), 0);
    push(0, make_verdict(LINE_A, w, nw + 2, 40, 1, 0), 2);
    wait (qa.size() == 0 && qb.size() == 0);
    wait_idle(6);
    regs.peer_wait = 3000;
    wait_idle(2);
    push(0, make_verdict(LINE_A, w, nw + 4, 40, 1, 0), 0);
    wait (qa.size() == 0);
    wait_idle(8);
    regs.peer_wait = PeerWait;
    wait_idle(2);
    push(0, make_verdict(LINE_A, w, nw + 6, 40, 1, 0), 0);
    wait_idle(90);
    push(0, make_verdict(LINE_A, x, nx, 40, 1, 0), 0);
    for (int i = 1; i <= 20; i++) push(0, make_verdict(LINE_A, x, nx + 64'(2 * i), 40, 1, 0), 0);
    // The gaps at w's next and two above it are lost by now, the one between waits.
    // The drain is held until the fill is decided, so the fill finds w's
    // records of the first loss still pending and is stored.
    drain_slow_pct = 100;
    for (int i = 0; i < 400 && !(m_gaps[w].size() == 2 && m_gaps[w][1].lost); i++) @(negedge clk);
    push(0, make_verdict(LINE_A, x, nx + 64'(44 + 4 * Window), 40, 1, 0), 0);
    for (int i = 0; i < 40 && !dut.u_wait.releasing[x]; i++) @(negedge clk);
    push(1, make_verdict(LINE_B, w, nw + 3, 40, 1, 0), 0);
    wait (qb.size() == 0);
    wait_idle(20);
    drain_slow_pct = 97;
    wait_idle(180);
    alloc_steady = 0;
    drain_slow_pct = keep_slow;
    wait_idle(300);
    pub_next[w] = nw + 7;
    pub_next[x] = nx + 64'(45 + 4 * Window);
    silent_pct = 10;
  endtask

  // Longest queue of releases: thirty channels hold two gaps each with a
  // packet above each gap and restart in a burst, so all but the first park
  // and queue for the release slot. The lowest gap of channel 30 is declared
  // lost as the queue forms, so its deferred marker waits for the queued
  // releases. Channel 31 restarts last, with two packets of its new session
  // behind the reset, which are stored behind its pending drain and start a
  // release each, so its declarations are held through the queue, its own
  // releases and its list.
  localparam int QueueChannels = 30;
  localparam int MarkerChannel = 30;
  localparam int HoldChannel = 31;
  bit queue_marker_seen = 0;
  int queue_starts_max = 0;

  task automatic long_queue();
    logic [63:0] n[Channels];
    logic [63:0] r[Channels];
    silent_pct = 100;
    for (int c = 0; c < Channels; c++) begin
      n[c] = pub_next[c];
      r[c] = n[c] + 64'(20 + 4 * Window);
    end
    // Every store gets its handle, and the drain is slow, so that channel
    // 31's records are still leaving when its new packets are decided.
    alloc_steady = 1;
    reorder_slow = 1;
    push(0, make_verdict(LINE_A, HoldChannel, n[HoldChannel], 40, 1, 0), 0);
    for (int c = 0; c < QueueChannels; c++) begin
      line_e line;
      line = (c % 2 != 0) ? LINE_B : LINE_A;
      push(c % 2, make_verdict(line, c, n[c], 40, 1, 0), 0);
      push(c % 2, make_verdict(line, c, n[c] + 2, 40, 1, 0), 0);
      push(c % 2, make_verdict(line, c, n[c] + 4, 40, 1, 0), 0);
    end
    // Line B is stale for channel 30, so its gap is declared lost once the
    // resets have queued.
    push(0, make_verdict(LINE_A, MarkerChannel, n[MarkerChannel], 40, 1, 0), 0);
    push(0, make_verdict(LINE_A, MarkerChannel, n[MarkerChannel] + 2, 40, 1, 0), 0);
    wait (qa.size() == 0 && qb.size() == 0);
    wait_idle(4);
    for (int c = 0; c < QueueChannels; c++) begin
      push(c % 2, make_verdict((c % 2 != 0) ? LINE_B : LINE_A, c, r[c], 40, 1, 0), 0);
    end
    for (int k = 0; k < 3; k++) begin
      push(1, make_verdict(LINE_B, HoldChannel, r[HoldChannel] + 64'(k), 40, 1, 0), 0);
    end
    for (int i = 0; i < 3000 && !(queue_marker_seen && gap_hold == '0); i++) begin
      @(negedge clk);
      if (dut.marker_due_q[MarkerChannel]) queue_marker_seen = 1;
      if (dut.hold_starts_q[HoldChannel] > queue_starts_max)
        queue_starts_max = dut.hold_starts_q[HoldChannel];
    end
    alloc_steady = 0;
    reorder_slow = 0;
    wait_idle(400);
    for (int c = 0; c < QueueChannels; c++) pub_next[c] = r[c] + 1;
    pub_next[MarkerChannel] = n[MarkerChannel] + 3;
    pub_next[HoldChannel] = r[HoldChannel] + 3;
    silent_pct = 10;
  endtask

  // LINE-STALE PERIODS
  // Runs first, while the low word of the time is above 2^31. Channel 26
  // is carried by line A only and channel 27 by line B only. Each part
  // starts an active period and waits out the timeout:
  // 1. the first synchronisation, with a gap 100 cycles later that must
  //    still wait for line B,
  // 2. a flush and resynchronisation,
  // 3. a disable, during which a packet already past the header check opens
  //    a gap that does not wait for the stale line B, and an enable whose
  //    timeout spans the wrap of the low word of the time,
  // 4. a flush and resynchronisation with a timeout just below 2^32 and a
  //    time step of 2^21 units a cycle.
  task automatic stale_wait();
    wait_idle(int'((longint'(regs.stale_timeout) + time_step - 1) / time_step) +
              StaleCheckCycles + 64);
    for (int l = 0; l < 2; l++) begin
      if (stale_events[l][StaleOnlyA] != 1 || stale_events[l][StaleOnlyB] != 1)
        stale_fail($sformatf("stale part %0d: line %0d had %0d and %0d events for ch %0d and %0d",
                             stale_part, l, stale_events[l][StaleOnlyA],
                             stale_events[l][StaleOnlyB], StaleOnlyA, StaleOnlyB));
    end
  endtask

  task automatic stale_resync(logic [63:0] a, logic [63:0] b);
    flush(StaleOnlyA);
    flush(StaleOnlyB);
    push(0, make_verdict(LINE_A, StaleOnlyA, a, 40, 1, 0), 0);
    push(1, make_verdict(LINE_B, StaleOnlyB, b, 40, 1, 0), 0);
  endtask

  task automatic stale_periods();
    logic [63:0] a, b;
    longint wrap_at;
    a = pub_next[StaleOnlyA];
    b = pub_next[StaleOnlyB];
    pub_text[StaleOnlyA][a+1] = 40;
    pub_text[StaleOnlyA][a+4] = 40;
    alloc_steady = 1;

    stale_part = 1;
    push(0, make_verdict(LINE_A, StaleOnlyA, a, 40, 1, 0), 0);
    push(0, make_verdict(LINE_A, StaleOnlyA, a + 2, 40, 1, 0), 100);
    push(1, make_verdict(LINE_B, StaleOnlyB, b, 40, 1, 0), 0);
    stale_wait();
    if (stale_gap_opens == 0) stale_fail("stale part 1 opened no gap");

    stale_part = 2;
    stale_resync(a + 3, b + 1);
    stale_wait();

    stale_part = 3;
    regs.chan_enable[StaleOnlyA] = 1'b0;
    regs.chan_enable[StaleOnlyB] = 1'b0;
    wait_idle(2);
    push(0, make_verdict(LINE_A, StaleOnlyA, a + 5, 40, 1, 0), 0);
    wrap_at = longint'(33'h1_0000_0000 - 33'(TimeStart[31:0]));
    while (cycle < wrap_at - StaleTimeout / 2) @(negedge clk);
    if (stale_gap_no_wait == 0) stale_fail("stale part 3 opened no gap beside a stale line");
    regs.chan_enable[StaleOnlyA] = 1'b1;
    regs.chan_enable[StaleOnlyB] = 1'b1;
    stale_wait();

    stale_part = 4;
    regs.stale_timeout = 32'hffff_ff00;
    time_step = longint'(1) << 21;
    stale_resync(a + 6, b + 2);
    stale_wait();
    time_step = 1;
    regs.stale_timeout = StaleTimeout;

    stale_part = 0;
    alloc_steady = 0;
    $display("STALE parts 1 to 4: %0d, %0d, %0d and %0d failed checks", stale_part_fails[1],
             stale_part_fails[2], stale_part_fails[3], stale_part_fails[4]);
    pub_next[StaleOnlyA] = a + 7;
    pub_next[StaleOnlyB] = b + 3;
  endtask

  initial begin
    regs = '0;
    regs.chan_enable = '1;
    regs.window = 16'(Window);
    regs.stale_dist = 16'(StaleDist);
    regs.peer_wait = PeerWait;
    regs.retry_interval = RetryInterval;
    regs.retry_limit = 4'(RetryLimit);
    regs.stale_timeout = StaleTimeout;
    regs.holdoff = Holdoff;
    timer_bound = PeerWait + RetryInterval * ((1 << RetryLimit) - 1) + TimerSlack;
    va_valid = 0;
    vb_valid = 0;
    va = '0;
    vb = '0;
    exh_valid = 0;
    flush_valid = 0;
    flush_channel = '0;
    done_valid = 0;
    done_channel = '0;
    alloc_valid = 0;
    alloc_handle = '0;
    cells_freed = 0;
    req_ready = 0;
    for (int i = 0; i < Cells; i++) pool.push_back(i);
    for (int c = 0; c < Channels; c++) begin
      pub_next[c] = 64'(1000 * c + 5);
      skew_b[c] = $urandom_range(0, 12);
      m_next[c] = 0;
      m_high[c] = 0;
      m_ticket[c] = 0;
      m_drain[c] = 0;
      m_releasing[c] = 0;
      m_synced[c] = 0;
      m_hold[c] = 0;
      got_next[c] = 0;
      chk_synced[c] = 0;
    end
    // two channels wrap their 64-bit sequence during the run
    pub_next[3] = 64'hffff_ffff_ffff_ffc0;
    pub_next[5] = 64'hffff_ffff_ffff_fff0;
    for (int i = 0; i < Entries; i++) begin
      m_gen[i] = 0;
      m_gen_valid[i] = 0;
    end
    repeat (4) @(posedge clk);
    #0.5 rst_n = 1;

    stale_periods();
    // random traffic with loss, duplicates, swaps, failures and skew
    run_random(6000, 8, 30);
    restart(2, pub_next[2] + 64'(Window * 40));
    run_random(3000, 8, 30);
    restart(6, 64'd1);
    run_random(3000, 8, 30);
    flush(4);
    run_random(2000, 8, 30);
    window_edges(10);
    run_random(2000, 12, 30);
    wait_idle(1500);
    race_generation();
    wait_idle(300);
    // slow drain: in-order packets during a drain, reservation exhaustion
    reorder_slow = 1;
    loss_pct = 20;
    run_random(6000, 8, 40);
    reorder_slow = 0;
    loss_pct = 6;
    fill_table();
    run_random(4000, 16, 30);
    // quiet: the backlog drains, then timers resolve every gap
    loss_pct = 0;
    for (int i = 0; i < 20000 && (qa.size() + qb.size() + replies.size()) != 0; i++) wait_idle(1);
    wait_idle(2000);
    // directed: a watched sequence lost on both lines, and the two meetings
    lose_watched(1, 64'd1000, 64'd1020);
    meet_lines(18);
    meet_flush(19);
    release_with_ripe_event(17, 16);
    wait_idle(600);
    overlap_resets(12, 13, 14);
    wait_idle(600);
    long_queue();
    wait_idle(600);
    short_beside(8, 9, 11);
    wait_idle(600);
    short_defer(15, 7);
    wait_idle(600);
    finish();
  end

  task automatic finish();
    int open_gaps, held, expected_left, entries_used;
    open_gaps = 0;
    held = 0;
    expected_left = 0;
    entries_used = 0;
    for (int c = 0; c < Channels; c++) begin
      open_gaps += m_gaps[c].size();
      held += m_held[c].size();
      expected_left += m_expect[c].size();
      if (got[c].size() != 0)
        fail($sformatf("ch %0d has %0d records past a missing ticket", c, got[c].size()));
      if (m_expect[c].size() != 0) begin
        foreach (m_expect[c][t]) begin
          fail($sformatf("ch %0d ticket %0d never issued: %s", c, t, m_expect[c][t].text()));
          break;
        end
      end
    end
    for (int i = 0; i < Entries; i++) if (gaps.entry_q[i].state != GAP_FREE) entries_used++;
    if (open_gaps != 0) fail($sformatf("%0d gaps neither filled nor lost", open_gaps));
    if (entries_used != 0) fail($sformatf("%0d gap entries still in use", entries_used));
    if (held != 0) fail($sformatf("%0d packets still held", held));
    for (int c = 0; c < Channels; c++) begin
      if (m_releasing[c] != 0)
        fail($sformatf("ch %0d released %0d lost gaps without their markers", c, m_releasing[c]));
    end

    // reservation and held cells back at idle
    if (m_resv != Cells || pool.size() != Cells)
      fail($sformatf("model reservation %0d and pool %0d, not %0d cells", m_resv, pool.size(), Cells
           ));
    if (dut.resv_q != ($bits(dut.resv_q))'(Cells))
      fail($sformatf("design reserves %0d cells with all traffic drained", dut.resv_q));
    for (int c = 0; c < Channels; c++) begin
      if (dut.chan_q[c].held != '0 || dut.chan_q[c].above != '0)
        fail($sformatf(
             "ch %0d holds %0d cells, %0d above its gaps, with all traffic drained",
             c,
             dut.chan_q[c].held,
             dut.chan_q[c].above
             ));
    end
    if (m_disp[0].size() + m_disp[1].size() != 0) fail("decisions without disposition");
    if (m_in[0].size() + m_in[1].size() != 0) fail("verdicts accepted and never decided");
    if (qa.size() + qb.size() != 0) fail("stimulus left over");
    $display("COVER peer_fill %0d retx_fill %0d drain_fill %0d reset %0d holdoff %0d split %0d",
             cov_peer_fill, cov_retx_fill, cov_drain_fill, cov_reset, cov_holdoff, cov_split);
    $display("COVER lost %0d stale_event %0d park %0d evict %0d full_drop %0d exhaust %0d",
             cov_lost, cov_stale_evt, cov_park, cov_evict, cov_full_drop, cov_exhaust);
    $display("COVER window_edge %0d late %0d flush %0d stale %0d requests %0d replies %0d",
             cov_window_edge, cov_late, cov_flush, cov_stale, requests_seen, replies_sent);
    $display("COVER meet_lines %0d meet_flush %0d", cov_meet_lines, cov_meet_flush);
    $display("COVER parked_at_port %0d parked_for_release %0d deferred_loss %0d discard %0d",
             cov_moved, cov_wait_release, cov_deferred, cov_discard);
    $display("COVER stale_against_release %0d held_declaration %0d parked_disposition %0d",
             cov_stale_midway, cov_held, cov_parked_disp);
    $display("COVER beside %0d beside_on_park %0d beside_deferred %0d beside_flushed %0d",
             cov_beside, cov_beside_park, cov_beside_defer, cov_beside_flush);
    if (cov_peer_fill == 0 || cov_retx_fill == 0 || cov_drain_fill == 0 || cov_reset < 2 ||
        cov_holdoff == 0 || cov_split == 0 || cov_lost == 0 || cov_stale_evt == 0 ||
        cov_park == 0 || cov_evict == 0 || cov_window_edge < 2 || cov_late == 0 ||
        cov_flush == 0 || cov_stale == 0 || cov_meet_lines < 2 || cov_meet_flush < 2 ||
        cov_moved == 0 || cov_wait_release == 0 || cov_overlap == 0 || cov_discard == 0 ||
        cov_deferred == 0 || cov_parked_disp == 0 || cov_beside == 0 || cov_beside_park == 0 ||
        cov_beside_defer == 0)
      fail("a required case was not reached");
    $display("MEASURE seq_arb other_channel_wait_during_overlap_cycles max %0d", overlap_wait_max);
    if (overlap_wait_max < 0 || overlap_wait_max > VerdictWaitTb)
      fail($sformatf("verdicts of other channels waited %0d cycles while two releases overlapped",
                     overlap_wait_max));
    $display("MEASURE seq_arb other_channel_wait_during_release_cycles max %0d", ripe_wait_max);
    if (ripe_wait_max < 0 || ripe_wait_max > 4)
      fail($sformatf("verdicts of other channels waited %0d cycles behind a waiting gap event",
                     ripe_wait_max));
    $display("MEASURE seq_arb verdict_to_decision_cycles min %0d max %0d", dec_min, dec_max);
    $display("MEASURE seq_arb verdict_to_disposition_cycles min %0d max %0d mean %0.2f", lat_min,
             lat_max, real'(lat_sum) / real'(lat_count));
    $display("MEASURE seq_arb peer_fill_to_release_cycles min %0d max %0d count %0d", fill_min,
             fill_max, fill_count);
    if (fill_count == 0) fail("no peer-fill release measured");
    $display("MEASURE seq_arb declaration_hold_cycles max %0d bound %0d plus %0d per further start",
             dut.hold_max_q, dut.HoldBound, dut.QueueWait);
    $display("MEASURE seq_arb deferred_marker_cycles max %0d bound %0d", dut.marker_max_q,
             dut.MarkerBound);
    if (!queue_marker_seen) fail("the long queue deferred no loss marker");
    $display("MEASURE seq_arb stale_event_after_timeout_cycles max %0d count %0d", stale_late_max,
             stale_event_count);
    $display("MEASURE seq_arb short_step_after_decision_cycles max %0d count %0d",
             short_step_max, short_count);
    $display("MEASURE seq_arb one_step_release_offer_to_step_cycles max %0d", short_offer_max);
    if (short_count < 4) fail($sformatf("only %0d one-step releases beside a release", short_count));
    if (short_idle_count == 0) fail("no short step beside a release with idle ports");
    if (queue_starts_max < 2) fail("the long queue's held channel started fewer than two releases");
    if (errors == 0)
      $display(
          "PASS tb_seq_arb items %0d seqs %0d lost %0d", delivered_items, delivered_seqs, lost_seqs
      );
    else $error("tb_seq_arb: %0d errors", errors);
    $finish;
  endtask

endmodule

// Proof top of the sequencing core: free inputs, the environment it needs, and the properties.
module bfh_seq_fv
  import bfh_small_pkg::*;
(
    input logic                              clk_i,
    input logic                              rst_ni,
    input logic         [bfh_pkg::TimeW-1:0] time_i,
    input bfh_regs_t                         regs_i,
    input logic                              verdict_a_valid_i,
    input arb_verdict_t                      verdict_a_i,
    input logic                              verdict_a_early_i,
    input logic                              verdict_a_late_pass_i,
    input logic                              verdict_b_valid_i,
    input arb_verdict_t                      verdict_b_i,
    input logic                              verdict_b_early_i,
    input logic                              verdict_b_late_pass_i,
    input logic                              exhaust_valid_i,
    input logic                              drain_room_i,
    input logic                              flush_valid_i,
    input logic         [         ChanW-1:0] flush_channel_i,
    input logic                              drain_done_valid_i,
    input logic         [         ChanW-1:0] drain_done_channel_i,
    input logic                              alloc_valid_i,
    input logic         [         CellW-1:0] alloc_handle_i,
    input logic         [               1:0] cells_freed_i,
    input logic                              req_ready_i,
    input logic         [         ChanW-1:0] watch_channel_i,
    input logic         [          SeqW-1:0] watch_seq_i
);

  import bfh_pkg::MaxTextBytes;
  import bfh_pkg::LINE_A;
  import bfh_pkg::LINE_B;
  import bfh_pkg::LINE_R;
  import bfh_pkg::LIST_DETACH;
  import bfh_pkg::LIST_MARKER;
  import bfh_seq_pkg::EV_VERDICT;
  import bfh_seq_pkg::CLS_RESET;

  localparam int unsigned Channels = Cfg.Channels;
  localparam int unsigned Entries = Cfg.GapEntries;

  // DESIGN
  logic [1:0]   verified;  // a verdict first offered at its port was verified then
  logic         verdict_a_ready;
  logic         verdict_b_ready;
  logic         exhaust_ready;
  logic         flush_ready;
  logic         alloc_pop;
  logic         req_valid;
  retx_req_t    req;
  logic         cancel_valid;
  retx_cancel_t cancel;
  logic         disp_a_valid;
  disp_t        disp_a;
  logic         disp_b_valid;
  disp_t        disp_b;
  logic         list_op_valid;
  list_op_t     list_op;

  bfh_seq_core_fv u_core (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .time_i              (time_i),
      .regs_i              (regs_i),
      .verdict_a_valid_i   (verdict_a_valid_i),
      .verdict_a_ready_o   (verdict_a_ready),
      .verdict_a_i         (verdict_a_i),
      .verdict_a_early_i   (verdict_a_early_i),
      .verdict_a_late_pass_i(verdict_a_late_pass_i),
      .verdict_b_valid_i   (verdict_b_valid_i),
      .verdict_b_ready_o   (verdict_b_ready),
      .verdict_b_i         (verdict_b_i),
      .verdict_b_early_i   (verdict_b_early_i),
      .verdict_b_late_pass_i(verdict_b_late_pass_i),
      .verified_i          (verified),
      .exhaust_valid_i     (exhaust_valid_i),
      .drain_room_i        (drain_room_i),
      .exhaust_ready_o     (exhaust_ready),
      .flush_valid_i       (flush_valid_i),
      .flush_ready_o       (flush_ready),
      .flush_channel_i     (flush_channel_i),
      .drain_done_valid_i  (drain_done_valid_i),
      .drain_done_channel_i(drain_done_channel_i),
      .alloc_valid_i       (alloc_valid_i),
      .alloc_handle_i      (alloc_handle_i),
      .alloc_pop_o         (alloc_pop),
      .cells_freed_i       (cells_freed_i),
      .req_ready_i         (req_ready_i),
      .req_valid_o         (req_valid),
      .req_o               (req),
      .cancel_valid_o      (cancel_valid),
      .cancel_o            (cancel),
      .disp_a_valid_o      (disp_a_valid),
      .disp_a_o            (disp_a),
      .disp_b_valid_o      (disp_b_valid),
      .disp_b_o            (disp_b),
      .list_op_valid_o     (list_op_valid),
      .list_op_o           (list_op)
  );

  // ENVIRONMENT
  logic                    started_q = 1'b0;
  logic                    hold_a_q;
  logic                    hold_b_q;
  logic                    hold_flush_q;
  logic [ChanW-1:0]        flush_channel_q;
  logic                    early_a_q;
  logic                    early_b_q;
  arb_verdict_t            verdict_a_q;
  arb_verdict_t            verdict_b_q;
  bfh_regs_t               regs_q;
  logic [ChanW+SeqW-1:0]   watch_q;
  logic [TicketW:0]        drain_pending_q [Channels];
  logic [  Channels-1:0]   drain_add;

  assign verified = {verdict_b_valid_i && !hold_b_q, verdict_a_valid_i && !hold_a_q};

  // Packet slots taken at a port and not yet given their disposition. The
  // verdict buffer keeps a slot until then, so a port never offers it again.
  localparam int unsigned Slots = Cfg.HoldPackets;

  logic [1:0][Slots-1:0] slot_taken_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_taken_q <= '0;
    end else begin
      if (disp_a_valid) slot_taken_q[0][disp_a.pkt_id] <= 1'b0;
      if (disp_b_valid) slot_taken_q[1][disp_b.pkt_id] <= 1'b0;
      if (verdict_a_valid_i && verdict_a_ready) slot_taken_q[0][verdict_a_i.pkt_id] <= 1'b1;
      if (verdict_b_valid_i && verdict_b_ready) slot_taken_q[1][verdict_b_i.pkt_id] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    started_q   <= 1'b1;
    hold_a_q    <= rst_ni && verdict_a_valid_i && !verdict_a_ready;
    hold_b_q    <= rst_ni && verdict_b_valid_i && !verdict_b_ready;
    hold_flush_q <= rst_ni && flush_valid_i && !flush_ready;
    flush_channel_q <= flush_channel_i;
    early_a_q   <= verdict_a_early_i;
    early_b_q   <= verdict_b_early_i;
    verdict_a_q <= verdict_a_i;
    verdict_b_q <= verdict_b_i;
    regs_q      <= regs_i;
    watch_q     <= {watch_channel_i, watch_seq_i};
  end

  always_comb begin
    for (int c = 0; c < Channels; c++) begin
      drain_add[c] = list_op_valid && list_op.channel == ChanW'(c) &&
          (list_op.op == LIST_DETACH || list_op.op == LIST_MARKER);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < Channels; c++) begin
        drain_pending_q[c] <= '0;
      end
    end else begin
      for (int c = 0; c < Channels; c++) begin
        drain_pending_q[c] <= drain_pending_q[c] + (TicketW + 1)'(drain_add[c]) -
            (TicketW + 1)'(drain_done_valid_i && drain_done_channel_i == ChanW'(c));
      end
    end
  end

  always @(posedge clk_i) begin
    // One reset at the start, so every state is reached from reset.
    if (started_q) begin
      assume (rst_ni);
    end else begin
      assume (!rst_ni);
    end

    // A verdict buffer holds its head verdict until it is taken. An early
    // report shows a pass, and if it waits it comes back as an ordinary
    // report of the same packet with its real pass bit.
    if (verdict_a_early_i) begin
      assume (verdict_a_valid_i && verdict_a_i.pass);
    end
    if (verdict_b_early_i) begin
      assume (verdict_b_valid_i && verdict_b_i.pass);
    end
    if (hold_a_q) begin
      assume (verdict_a_valid_i);
      if (early_a_q) begin
        assume (!verdict_a_early_i && {verdict_a_i.line, verdict_a_i.channel, verdict_a_i.seq,
            verdict_a_i.msg_count, verdict_a_i.text_bytes} == {verdict_a_q.line,
            verdict_a_q.channel, verdict_a_q.seq, verdict_a_q.msg_count, verdict_a_q.text_bytes});
      end else begin
        assume (verdict_a_i == verdict_a_q && verdict_a_early_i == early_a_q);
      end
    end
    if (hold_b_q) begin
      assume (verdict_b_valid_i);
      if (early_b_q) begin
        assume (!verdict_b_early_i && {verdict_b_i.line, verdict_b_i.channel, verdict_b_i.seq,
            verdict_b_i.msg_count, verdict_b_i.text_bytes} == {verdict_b_q.line,
            verdict_b_q.channel, verdict_b_q.seq, verdict_b_q.msg_count, verdict_b_q.text_bytes});
      end else begin
        assume (verdict_b_i == verdict_b_q && verdict_b_early_i == early_b_q);
      end
    end

    // A flush request holds its channel until it is taken, as the register
    // block checks.
    if (hold_flush_q) begin
      env_flush_hold : assume (flush_valid_i && flush_channel_i == flush_channel_q);
    end

    if (verdict_a_valid_i) begin
      env_slot_a : assume (!slot_taken_q[0][verdict_a_i.pkt_id]);
    end
    if (verdict_b_valid_i) begin
      env_slot_b : assume (!slot_taken_q[1][verdict_b_i.pkt_id]);
    end

    // Line A verdicts come from line A, and replies share line B's path.
    assume (verdict_a_i.line == LINE_A);
    assume (verdict_b_i.line == LINE_B || verdict_b_i.line == LINE_R);

    // The parser refuses longer packets.
    assume (verdict_a_i.text_bytes <= LenW'(MaxTextBytes));
    assume (verdict_b_i.text_bytes <= LenW'(MaxTextBytes));

    // The reorder buffer frees only cells that were stored, and reports a
    // drained record only after its list operation.
    assume (CellCntW'(cells_freed_i) <= CellCntW'(Cfg.Cells) - u_core.u_seq.resv_q);
    if (drain_done_valid_i) begin
      assume (drain_pending_q[drain_done_channel_i] != '0);
    end

    // Registers are static while traffic flows, within the limits of the build.
    if (started_q) begin
      assume (regs_i == regs_q);
    end

    // The watched channel and sequence are picked once.
    if (started_q) begin
      assume ({watch_channel_i, watch_seq_i} == watch_q);
    end
    assume (regs_i.window != '0 && regs_i.window <= 16'(Cfg.WindowMax));
    assume (regs_i.stale_dist <= 16'(Cfg.WindowMax));
  end

  // PROPERTIES
  logic                                   decide_reset;
  logic [Channels-1:0]                    chan_synced;
  logic [Channels-1:0][SeqW-1:0]          chan_next;
  logic [Channels-1:0][SeqW-1:0]          chan_highest;
  gap_state_e [Entries-1:0]               entry_state;
  logic [Entries-1:0][ChanW-1:0]          entry_channel;
  logic [Entries-1:0][SeqW-1:0]           entry_lo;
  logic [Entries-1:0][SeqW-1:0]           entry_hi;
  logic [Entries-1:0][GenW-1:0]           entry_gen;
  logic [Entries-1:0]                     entry_expired;

  // An early verdict whose late pass bit fails writes no state, so the
  // write enable tells a real session reset from a cancelled one.
  assign decide_reset = u_core.u_seq.s1_q.valid && u_core.u_seq.s1_q.kind == EV_VERDICT &&
      u_core.u_seq.s1_q.cls == CLS_RESET && u_core.u_seq.state_we;

  always_comb begin
    for (int c = 0; c < Channels; c++) begin
      chan_synced[c]  = u_core.u_seq.chan_q[c].synced;
      chan_next[c]    = u_core.u_seq.chan_q[c].next;
      chan_highest[c] = u_core.u_seq.chan_q[c].highest;
    end
    for (int i = 0; i < Entries; i++) begin
      entry_state[i]   = u_core.u_gap.entry_q[i].state;
      entry_channel[i] = u_core.u_gap.entry_q[i].channel;
      entry_lo[i]      = u_core.u_gap.entry_q[i].lo;
      entry_hi[i]      = u_core.u_gap.entry_q[i].hi;
      entry_gen[i]     = u_core.u_gap.entry_q[i].gen;
      entry_expired[i] = u_core.u_gap.entry_q[i].expired;
    end
  end

  bfh_seq_props #(
      .Cfg      (Cfg),
      .verdict_t(arb_verdict_t),
      .disp_t   (disp_t),
      .list_op_t(list_op_t),
      .gap_op_t (gap_op_t),
      .gap_evt_t(gap_evt_t)
  ) u_props (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .watch_channel_i (watch_channel_i),
      .watch_seq_i     (watch_seq_i),
      .disp_a_valid_i  (disp_a_valid),
      .disp_a_i        (disp_a),
      .disp_b_valid_i  (disp_b_valid),
      .disp_b_i        (disp_b),
      .list_op_valid_i (list_op_valid),
      .list_op_i       (list_op),
      .gap_op_valid_i  (u_core.gop_valid),
      .gap_op_i        (u_core.gop),
      .gap_op_link_i   (u_core.gop_link),
      .gap_evt_valid_i (u_core.evt_valid),
      .gap_evt_ready_i (u_core.evt_ready),
      .gap_evt_i       (u_core.evt),
      .decide_verdict_i(u_core.u_seq.s1_q.verdict),
      .decide_reset_i  (decide_reset),
      .chan_synced_i   (chan_synced),
      .chan_next_i     (chan_next),
      .chan_highest_i  (chan_highest),
      .entry_state_i   (entry_state),
      .entry_channel_i (entry_channel),
      .entry_lo_i      (entry_lo),
      .entry_hi_i      (entry_hi),
      .entry_gen_i     (entry_gen),
      .entry_expired_i (entry_expired),
      .age_limit_i     ('0)
  );

  // STRENGTHENING INVARIANTS
  // The gap table takes an operation a cycle after the channel state, so it
  // is compared with the channel state of the cycle before.
  logic [Channels-1:0]                  prev_synced_q;
  logic [Channels-1:0][SeqW-1:0]        prev_next_q;
  logic [Channels-1:0][SeqW-1:0]        prev_highest_q;
  logic [Channels-1:0][GapIdxW:0]       prev_gaps_q;
  logic [Channels-1:0][GapIdxW-1:0]     prev_low_q;
  logic [Entries-1:0]                   used;
  logic [Channels-1:0][GapIdxW:0]       used_count;
  logic [Channels-1:0][GapIdxW:0]       first_count;
  logic [Entries-1:0][SeqW-1:0]         lo_offset;
  logic [Entries-1:0][SeqW-1:0]         hi_offset;
  logic                                 prev_follow_valid_q;
  bfh_seq_pkg::follow_e                 prev_follow_kind_q;
  logic [ChanW-1:0]                     prev_follow_channel_q;
  logic                                 prev_step_q;
  bfh_seq_pkg::follow_e                 prev_step_kind_q;
  logic [ChanW-1:0]                     prev_step_channel_q;
  logic [Channels-1:0]                  prev_detach;  // a run waits for its release step
  logic [Channels-1:0]                  prev_deferred_q;
  logic                                 prev_start_q;  // deferred loss release decided
  logic [Channels-1:0]                  prev_busy;  // a loss release step waits or is decided
  logic                                 prev_changes_q;  // the decision may change its channel
  logic [ChanW-1:0]                     prev_channel_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_synced_q  <= '0;
      prev_next_q    <= '0;
      prev_highest_q <= '0;
      prev_gaps_q    <= '0;
      prev_low_q     <= '0;
      prev_follow_valid_q   <= 1'b0;
      prev_follow_kind_q    <= bfh_seq_pkg::FOLLOW_RUN;
      prev_follow_channel_q <= '0;
      prev_step_q           <= 1'b0;
      prev_step_kind_q      <= bfh_seq_pkg::FOLLOW_RUN;
      prev_step_channel_q   <= '0;
      prev_deferred_q       <= '0;
      prev_start_q          <= 1'b0;
      prev_changes_q        <= 1'b0;
      prev_channel_q        <= '0;
    end else begin
      prev_changes_q        <= u_core.u_seq.s1_changes;
      prev_channel_q        <= u_core.u_seq.s1_q.channel;
      prev_start_q          <= u_core.u_seq.s1_q.valid && u_core.u_seq.s1_q.kind == bfh_seq_pkg::EV_DEFER;
      prev_deferred_q       <= u_core.u_seq.u_wait.u_release.deferred_q;
      prev_follow_valid_q   <= u_core.u_seq.u_wait.u_release.follow_q.valid;
      prev_follow_kind_q    <= u_core.u_seq.u_wait.u_release.follow_q.kind;
      prev_follow_channel_q <= u_core.u_seq.u_wait.u_release.follow_q.channel;
      prev_step_q           <= u_core.u_seq.s1_q.valid &&
          u_core.u_seq.s1_q.kind == bfh_seq_pkg::EV_FOLLOW;
      prev_step_kind_q      <= u_core.u_seq.s1_q.follow.kind;
      prev_step_channel_q   <= u_core.u_seq.s1_q.channel;
      for (int c = 0; c < Channels; c++) begin
        prev_synced_q[c]  <= u_core.u_seq.chan_q[c].synced;
        prev_next_q[c]    <= u_core.u_seq.chan_q[c].next;
        prev_highest_q[c] <= u_core.u_seq.chan_q[c].highest;
        prev_gaps_q[c]    <= u_core.u_seq.chan_q[c].gaps;
        prev_low_q[c]     <= u_core.u_seq.chan_q[c].low;
      end
    end
  end

  always_comb begin
    used_count  = '0;
    first_count = '0;
    for (int i = 0; i < Entries; i++) begin
      used[i] = u_core.u_gap.entry_q[i].state != bfh_pkg::GAP_FREE;
      lo_offset[i] = u_core.u_gap.entry_q[i].lo - prev_next_q[u_core.u_gap.entry_q[i].channel];
      hi_offset[i] = u_core.u_gap.entry_q[i].hi - prev_next_q[u_core.u_gap.entry_q[i].channel];
      if (used[i]) begin
        used_count[u_core.u_gap.entry_q[i].channel] =
            used_count[u_core.u_gap.entry_q[i].channel] + 1'b1;
        if (u_core.u_gap.entry_q[i].first) begin
          first_count[u_core.u_gap.entry_q[i].channel] =
              first_count[u_core.u_gap.entry_q[i].channel] + 1'b1;
        end
      end
    end
  end

  // Channel state against the gap table
  for (genvar c = 0; c < Channels; c++) begin : g_inv_channel
    logic [SeqW-1:0]    span;
    logic [GapIdxW:0]   ahead_count;  // entries once the operation out now is taken

    always_comb begin
      ahead_count = used_count[c];
      if (u_core.gop_valid && u_core.gop.channel == ChanW'(c)) begin
        unique case (u_core.gop.op)
          bfh_pkg::GAP_OP_OPEN, bfh_pkg::GAP_OP_SPLIT: ahead_count = used_count[c] + 1'b1;
          bfh_pkg::GAP_OP_CLOSE: ahead_count = used_count[c] - 1'b1;
          bfh_pkg::GAP_OP_FLUSH: ahead_count = '0;
          default: begin
          end
        endcase
      end
    end

    assign prev_detach[c] = (prev_follow_valid_q && prev_follow_channel_q == ChanW'(c) &&
        prev_follow_kind_q == bfh_seq_pkg::FOLLOW_DETACH) || (prev_step_q &&
        prev_step_channel_q == ChanW'(c) && prev_step_kind_q == bfh_seq_pkg::FOLLOW_DETACH);
    assign prev_busy[c] = (prev_follow_valid_q && prev_follow_channel_q == ChanW'(c) &&
        (prev_follow_kind_q == bfh_seq_pkg::FOLLOW_DETACH ||
        prev_follow_kind_q == bfh_seq_pkg::FOLLOW_LOSS)) || (prev_step_q &&
        prev_step_channel_q == ChanW'(c) && (prev_step_kind_q == bfh_seq_pkg::FOLLOW_DETACH ||
        prev_step_kind_q == bfh_seq_pkg::FOLLOW_LOSS)) || (prev_start_q &&
        prev_step_channel_q == ChanW'(c));

    assign span = prev_highest_q[c] + 1'b1 - prev_next_q[c];

    always @(posedge clk_i) begin
      if (rst_ni && started_q) begin
        inv_gap_count : assert (used_count[c] == prev_gaps_q[c]);
        inv_gap_ahead : assert (ahead_count == u_core.u_seq.chan_q[c].gaps);
        inv_gap_first : assert (first_count[c] == (GapIdxW + 1)'(prev_gaps_q[c] != '0));
        inv_gap_low :
        assert (prev_gaps_q[c] == '0 || (used[prev_low_q[c]] &&
            u_core.u_gap.entry_q[prev_low_q[c]].channel == ChanW'(c) &&
            u_core.u_gap.entry_q[prev_low_q[c]].first));
        inv_gap_synced : assert (prev_synced_q[c] || prev_gaps_q[c] == '0);
        inv_span : assert (!prev_synced_q[c] || span <= SeqW'(Cfg.WindowMax));
        inv_deferred_lost :
        assert (!prev_deferred_q[c] || (prev_gaps_q[c] != '0 &&
            u_core.u_gap.entry_q[prev_low_q[c]].state == bfh_pkg::GAP_LOST));
        inv_lost_low :
        assert (!prev_synced_q[c] || prev_gaps_q[c] == '0 || prev_busy[c] || prev_deferred_q[c] ||
            u_core.u_gap.entry_q[prev_low_q[c]].state != bfh_pkg::GAP_LOST);
        inv_settled :
        assert (!prev_synced_q[c] || prev_detach[c] || (prev_gaps_q[c] == '0 ? span == '0 :
            u_core.u_gap.entry_q[prev_low_q[c]].lo == prev_next_q[c]));
      end
    end
  end

  // Entries of a channel lie between next and highest, in sequence order
  // along their links, with received data between neighbours.
  for (genvar i = 0; i < Entries; i++) begin : g_inv_entry
    logic [ChanW-1:0]   channel;
    logic [GapIdxW-1:0] next;
    logic [SeqW-1:0]    span;

    assign channel = u_core.u_gap.entry_q[i].channel;
    assign next = u_core.u_gap.entry_q[i].next;
    assign span = prev_highest_q[channel] + 1'b1 - prev_next_q[channel];

    always @(posedge clk_i) begin
      if (rst_ni && started_q && used[i]) begin
        inv_entry_range :
        assert (prev_synced_q[channel] && lo_offset[i] <= hi_offset[i] &&
            (SeqW + 1)'(hi_offset[i]) + 1'b1 < (SeqW + 1)'(span));
        inv_entry_next :
        assert (!u_core.u_gap.entry_q[i].next_valid || (used[next] &&
            u_core.u_gap.entry_q[next].channel == channel &&
            u_core.u_gap.entry_q[next].prev_valid &&
            u_core.u_gap.entry_q[next].prev == GapIdxW'(i) &&
            (SeqW + 1)'(lo_offset[next]) > (SeqW + 1)'(hi_offset[i]) + 1'b1));
        inv_entry_prev :
        assert (!u_core.u_gap.entry_q[i].prev_valid || (used[u_core.u_gap.entry_q[i].prev] &&
            u_core.u_gap.entry_q[u_core.u_gap.entry_q[i].prev].next_valid &&
            u_core.u_gap.entry_q[u_core.u_gap.entry_q[i].prev].next == GapIdxW'(i)));
        inv_entry_first : assert (u_core.u_gap.entry_q[i].first == !u_core.u_gap.entry_q[i].prev_valid);
      end
    end
  end

  // Free entries offered by the gap table
  logic               offer_valid_q;
  logic [GapIdxW-1:0] offer_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_valid_q <= 1'b0;
      offer_index_q <= '0;
    end else begin
      offer_valid_q <= u_core.free_valid;
      offer_index_q <= u_core.free_index;
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      inv_free_offer :
      assert (!u_core.free_valid || (!used[u_core.free_index] &&
          !u_core.u_gap.cancel_pend_q[u_core.free_index]));
      inv_free_low :
      assert (!u_core.u_gap.u_free.free_low_valid_q ||
          (!used[u_core.u_gap.u_free.free_low_q] &&
          !u_core.u_gap.cancel_pend_q[u_core.u_gap.u_free.free_low_q]));
      inv_free_high :
      assert (!u_core.u_gap.u_free.free_high_valid_q ||
          (!used[u_core.u_gap.u_free.free_high_q] &&
          !u_core.u_gap.cancel_pend_q[u_core.u_gap.u_free.free_high_q] &&
          u_core.u_gap.u_free.free_high_q != u_core.u_gap.u_free.free_low_q));
      inv_free_alloc :
      assert (!(u_core.gop_valid && (u_core.gop.op == bfh_pkg::GAP_OP_OPEN ||
          u_core.gop.op == bfh_pkg::GAP_OP_SPLIT)) || (offer_valid_q &&
          u_core.gop.index == offer_index_q && !used[u_core.gop.index] &&
          !(u_core.free_valid && u_core.free_index == u_core.gop.index)));
      inv_free_offered : assert (u_core.u_gap.u_free.offered_q == offer_index_q);
      inv_free_held :
      assert (!offer_valid_q || (!used[offer_index_q] &&
          !u_core.u_gap.cancel_pend_q[offer_index_q]) ||
          (u_core.gop_valid && u_core.gop.index == offer_index_q));
    end
  end

  // Operations from the core keep to the rules that the gap table's own
  // proof assumes.
  logic op_on_entry;

  assign op_on_entry = u_core.gop.op == bfh_pkg::GAP_OP_LO || u_core.gop.op == bfh_pkg::GAP_OP_HI ||
      u_core.gop.op == bfh_pkg::GAP_OP_CLOSE || u_core.gop.op == bfh_pkg::GAP_OP_LOST;

  always @(posedge clk_i) begin
    if (rst_ni && u_core.gop_valid) begin
      inv_op_kind : assert (u_core.gop.op <= bfh_pkg::GAP_OP_FLUSH);
      inv_op_entry :
      assert (!op_on_entry || (used[u_core.gop.index] &&
          u_core.u_gap.entry_q[u_core.gop.index].channel == u_core.gop.channel));
      inv_op_split :
      assert (u_core.gop.op != bfh_pkg::GAP_OP_SPLIT || (used[u_core.gop_link] &&
          u_core.gop_link != u_core.gop.index &&
          u_core.u_gap.entry_q[u_core.gop_link].channel == u_core.gop.channel));
      inv_op_open :
      assert (u_core.gop.op != bfh_pkg::GAP_OP_OPEN ||
          u_core.gop.cell_none == (used_count[u_core.gop.channel] == '0));
    end
  end

  for (genvar i = 0; i < Entries; i++) begin : g_inv_idle
    always @(posedge clk_i) begin
      if (rst_ni) begin
        inv_entry_idle : assert (used[i] || !u_core.u_gap.entry_q[i].wait_add);
        inv_entry_cancel :
        assert (!u_core.u_gap.cancel_pend_q[i] || !used[i] ||
            u_core.u_gap.entry_q[i].state == bfh_pkg::GAP_LOST);
      end
    end
  end

  for (genvar c = 0; c < Channels; c++) begin : g_inv_count
    always @(posedge clk_i) begin
      if (rst_ni) begin
        inv_gap_counter : assert (u_core.u_gap.u_evt.chan_count_q[c] == used_count[c]);
      end
    end
  end

  // Decision stage and follow-up steps against the channel state
  logic                 s1_valid;
  bfh_seq_pkg::event_e  s1_kind;
  logic [ChanW-1:0]     s1_channel;
  logic                 follow_valid;
  bfh_seq_pkg::follow_e follow_kind;
  logic [ChanW-1:0]     follow_channel;
  logic                 follow_gap_valid;
  logic [GapIdxW-1:0]   follow_gap;
  logic                 short_valid;
  logic                 short_first;  // short step left by the last decision
  logic [ChanW-1:0]     short_channel;

  assign s1_valid = u_core.u_seq.s1_q.valid;
  assign s1_kind = u_core.u_seq.s1_q.kind;
  assign s1_channel = u_core.u_seq.s1_q.channel;
  assign follow_valid = u_core.u_seq.u_wait.u_release.follow_q.valid;
  assign follow_kind = u_core.u_seq.u_wait.u_release.follow_q.kind;
  assign follow_channel = u_core.u_seq.u_wait.u_release.follow_q.channel;
  assign follow_gap_valid = u_core.u_seq.u_wait.u_release.follow_q.gap_valid;
  assign follow_gap = u_core.u_seq.u_wait.u_release.follow_q.gap;
  assign short_valid = u_core.u_seq.u_wait.u_release.short_q.valid;
  assign short_first = u_core.u_seq.u_wait.u_release.short_first_q;
  assign short_channel = u_core.u_seq.u_wait.u_release.short_q.channel;

  always @(posedge clk_i) begin
    if (rst_ni) begin
      inv_s1_follow : assert (s1_kind == bfh_seq_pkg::EV_FOLLOW || u_core.u_seq.s1_q.follow == '0);
      inv_s1_line :
      assert (s1_kind == bfh_seq_pkg::EV_VERDICT || !(u_core.u_seq.s1_q.early ||
          u_core.u_seq.s1_q.head || u_core.u_seq.s1_q.port || u_core.u_seq.s1_q.discard ||
          u_core.u_seq.s1_q.line_b));
      inv_s1_idle : assert (s1_valid || !u_core.u_seq.s1_q.early);
      inv_s1_channel :
      assert ((s1_kind != bfh_seq_pkg::EV_GAP || s1_channel == u_core.u_seq.s1_q.evt.channel) &&
          (s1_kind != bfh_seq_pkg::EV_FOLLOW || s1_channel == u_core.u_seq.s1_q.follow.channel) &&
          (s1_kind != bfh_seq_pkg::EV_VERDICT || (s1_channel == u_core.u_seq.s1_q.verdict.channel &&
          u_core.u_seq.s1_q.seq == u_core.u_seq.s1_q.verdict.seq)));
      inv_state_stage :
      assert (!u_core.u_seq.s1_changes || {u_core.u_seq.s1_q.state.synced,
          u_core.u_seq.s1_q.state.next, u_core.u_seq.s1_q.state.highest,
          u_core.u_seq.s1_q.state.tail, u_core.u_seq.s1_q.state.held,
          u_core.u_seq.s1_q.state.above, u_core.u_seq.s1_q.state.gaps,
          u_core.u_seq.s1_q.state.low, u_core.u_seq.s1_q.state.ticket,
          u_core.u_seq.s1_q.state.hold_next, u_core.u_seq.s1_q.state.hold_deadline} ==
          {u_core.u_seq.chan_q[s1_channel].synced, u_core.u_seq.chan_q[s1_channel].next,
          u_core.u_seq.chan_q[s1_channel].highest, u_core.u_seq.chan_q[s1_channel].tail,
          u_core.u_seq.chan_q[s1_channel].held, u_core.u_seq.chan_q[s1_channel].above,
          u_core.u_seq.chan_q[s1_channel].gaps, u_core.u_seq.chan_q[s1_channel].low,
          u_core.u_seq.chan_q[s1_channel].ticket, u_core.u_seq.chan_q[s1_channel].hold_next,
          u_core.u_seq.chan_q[s1_channel].hold_deadline});
      inv_pipe_grant :
      assert (!(u_core.u_seq.s1_changes && prev_changes_q) || s1_channel != prev_channel_q);
      inv_pipe_follow :
      assert (!follow_valid || (prev_changes_q && follow_channel == prev_channel_q));
      inv_pipe_short :
      assert (!short_first || (short_valid && prev_changes_q && short_channel == prev_channel_q));
      inv_pipe_short_alone :
      assert (!short_valid || !(follow_valid && follow_channel == short_channel));
      inv_pipe_op :
      assert (u_core.gop_valid == u_core.u_seq.s2_gap_q &&
          (!u_core.gop_valid || u_core.gop.channel == u_core.u_seq.s2_channel_q));
      inv_pipe_gap :
      assert (!u_core.u_seq.s2_gap_q || (prev_changes_q &&
          u_core.u_seq.s2_channel_q == prev_channel_q));
    end
  end

  // Steps of the follow-up and the short register against the channel state
  logic [1:0]           step_valid;
  bfh_seq_pkg::follow_e step_kind[2];
  logic [ChanW-1:0]     step_channel[2];
  logic [1:0]           step_gap_valid;
  logic [GapIdxW-1:0]   step_gap[2];

  assign step_valid = {short_valid, follow_valid};
  assign step_kind = '{follow_kind, u_core.u_seq.u_wait.u_release.short_q.kind};
  assign step_channel = '{follow_channel, short_channel};
  assign step_gap_valid = {u_core.u_seq.u_wait.u_release.short_q.gap_valid, follow_gap_valid};
  assign step_gap = '{follow_gap, u_core.u_seq.u_wait.u_release.short_q.gap};

  for (genvar r = 0; r < 2; r++) begin : g_inv_step
    always @(posedge clk_i) begin
      if (rst_ni && step_valid[r]) begin
        inv_follow_synced : assert (u_core.u_seq.chan_q[step_channel[r]].synced);
        inv_follow_entry :
        assert (!step_gap_valid[r] || (used[step_gap[r]] &&
            u_core.u_gap.entry_q[step_gap[r]].channel == step_channel[r] &&
            (step_kind[r] != bfh_seq_pkg::FOLLOW_LOSS ||
            u_core.u_gap.entry_q[step_gap[r]].lo == u_core.u_seq.chan_q[step_channel[r]].next) &&
            (step_kind[r] != bfh_seq_pkg::FOLLOW_DETACH ||
            SeqW'(u_core.u_gap.entry_q[step_gap[r]].lo - u_core.u_seq.chan_q[step_channel[r]].next) -
            1'b1 < SeqW'(u_core.u_seq.chan_q[step_channel[r]].highest -
            u_core.u_seq.chan_q[step_channel[r]].next))));
        inv_follow_loss :
        assert (step_kind[r] != bfh_seq_pkg::FOLLOW_LOSS || (step_gap_valid[r] &&
            u_core.u_seq.chan_q[step_channel[r]].gaps != '0 &&
            step_gap[r] == u_core.u_seq.chan_q[step_channel[r]].low));
        inv_follow_detach :
        assert (step_kind[r] != bfh_seq_pkg::FOLLOW_DETACH || (step_gap_valid[r] ?
            (u_core.u_seq.chan_q[step_channel[r]].gaps != '0 &&
            step_gap[r] == u_core.u_seq.chan_q[step_channel[r]].low) :
            u_core.u_seq.chan_q[step_channel[r]].gaps == '0));
        inv_follow_reset :
        assert (step_kind[r] != bfh_seq_pkg::FOLLOW_RESET ||
            (u_core.u_seq.chan_q[step_channel[r]].gaps == '0 &&
            u_core.u_seq.chan_q[step_channel[r]].next ==
            u_core.u_seq.chan_q[step_channel[r]].highest + 1'b1));
      end
    end
  end

  // Gap hit of the decision against the table. Between the lookup and the
  // decision only the timers and other channels' operations change the table,
  // and a close just ahead of a follow-up step, which clears the first flag.
  logic               look_valid_q;
  logic               look_by_index_q;
  logic [ChanW-1:0]   look_channel_q;
  logic [SeqW-1:0]    look_seq_q;
  logic [GapIdxW-1:0] look_index_q;
  gap_hit_t           hit;
  logic [Entries-1:0] look_covers;

  assign hit = u_core.hit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      look_valid_q    <= 1'b0;
      look_by_index_q <= 1'b0;
      look_channel_q  <= '0;
      look_seq_q      <= '0;
      look_index_q    <= '0;
    end else begin
      look_index_q    <= u_core.lookup_index;
      look_valid_q    <= u_core.lookup.valid;
      look_by_index_q <= u_core.by_index;
      look_channel_q  <= u_core.lookup.channel;
      look_seq_q      <= u_core.lookup.seq;
    end
  end

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      look_covers[i] = used[i] && u_core.u_gap.entry_q[i].channel == look_channel_q &&
          SeqW'(look_seq_q - u_core.u_gap.entry_q[i].lo) <=
          SeqW'(u_core.u_gap.entry_q[i].hi - u_core.u_gap.entry_q[i].lo);
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni && u_core.u_seq.s1_changes) begin
      inv_hit_entry :
      assert (!hit.hit || u_core.hit_channel != s1_channel || (used[hit.index] &&
          u_core.u_gap.entry_q[hit.index].channel == u_core.hit_channel &&
          u_core.u_gap.entry_q[hit.index].lo == hit.lo &&
          u_core.u_gap.entry_q[hit.index].hi == hit.hi &&
          u_core.u_gap.entry_q[hit.index].ins == hit.ins &&
          u_core.u_gap.entry_q[hit.index].gen == u_core.hit_gen &&
          u_core.u_gap.entry_q[hit.index].next_valid == u_core.hit_next_valid &&
          u_core.u_gap.entry_q[hit.index].next == u_core.hit_next &&
          (u_core.u_gap.entry_q[hit.index].state == hit.state ||
          (hit.state == bfh_pkg::GAP_WAIT_PEER &&
          u_core.u_gap.entry_q[hit.index].state == bfh_pkg::GAP_REQUESTED))));
      inv_hit_seq :
      assert (!look_valid_q || look_by_index_q || (hit.hit ? (look_covers[hit.index] &&
          u_core.hit_channel == look_channel_q) : look_covers == '0));
    end
    if (rst_ni) begin
      inv_hit_request :
      assert (look_channel_q == s1_channel && look_seq_q == u_core.u_seq.s1_q.seq &&
          look_valid_q == (s1_valid && s1_kind != bfh_seq_pkg::EV_FLUSH &&
          !(s1_kind == bfh_seq_pkg::EV_FOLLOW && !u_core.u_seq.s1_q.follow.gap_valid)) &&
          look_by_index_q == (s1_kind != bfh_seq_pkg::EV_VERDICT &&
          s1_kind != bfh_seq_pkg::EV_FLUSH));
      inv_hit_index :
      assert (!look_by_index_q || (hit.index == look_index_q &&
          look_index_q == (s1_kind == bfh_seq_pkg::EV_FOLLOW ? u_core.u_seq.s1_q.follow.gap :
          s1_kind == bfh_seq_pkg::EV_GAP ? u_core.u_seq.s1_q.evt.index :
          u_core.u_seq.s1_q.state.low)));
    end
  end

  // Release slot: deferred loss releases and the queue of waiting channels
  logic [Channels-1:0] queued;
  logic [Channels-1:0] deferred;
  logic [1:0]          queue_count;
  logic                queue_rd;
  logic [ChanW-1:0]    queue_head;
  logic [ChanW-1:0]    queue_second;

  assign queued = u_core.u_seq.u_wait.u_release.queued_q;
  assign deferred = u_core.u_seq.u_wait.u_release.deferred_q;
  assign queue_count = u_core.u_seq.u_wait.u_release.u_queue.count;
  assign queue_rd = u_core.u_seq.u_wait.u_release.u_queue.rd_ptr;
  assign queue_head = u_core.u_seq.u_wait.u_release.u_queue.mem[queue_rd];
  assign queue_second = u_core.u_seq.u_wait.u_release.u_queue.mem[!queue_rd];

  always @(posedge clk_i) begin
    if (rst_ni) begin
      inv_queue_count : assert (queue_count == 2'(queued[0]) + 2'(queued[1]));
      inv_queue_ptr :
      assert (u_core.u_seq.u_wait.u_release.u_queue.wr_ptr == (queue_rd ^ queue_count[0]));
      inv_queue_head : assert (queue_count == '0 || queued[queue_head]);
      inv_queue_two : assert (queue_count != 2'd2 || queue_head != queue_second);
    end
  end

  for (genvar c = 0; c < Channels; c++) begin : g_inv_release
    always @(posedge clk_i) begin
      if (rst_ni && deferred[c]) begin
        inv_deferred :
        assert (queued[c] && u_core.u_seq.chan_q[c].synced && u_core.u_seq.chan_q[c].gaps != '0);
        inv_deferred_alone :
        assert (!(follow_valid && follow_channel == ChanW'(c)) && !(s1_valid &&
            (s1_kind == bfh_seq_pkg::EV_FOLLOW || s1_kind == bfh_seq_pkg::EV_DEFER) &&
            s1_channel == ChanW'(c)));
      end
    end
  end

  // Park: each parked verdict is on the list of its own channel, and its
  // slot stays taken until its disposition.
  localparam int unsigned ParkEntries = 2 * Slots;
  localparam int unsigned EntryW = $clog2(ParkEntries);
  localparam int unsigned ParkCountW = EntryW + 1;

  logic [ParkEntries-1:0]            listed;
  logic [ParkEntries-1:0][ChanW-1:0] owner_q;
  logic [ParkEntries-1:0][ChanW-1:0] stored_channel;
  logic [ParkEntries-1:0][PktIdW-1:0] stored_slot;
  logic [1:0][ChanW-1:0]             read_channel;
  logic [1:0][PktIdW-1:0]            read_slot;
  logic [Channels-1:0][ParkCountW-1:0] owned_count;
  logic [ParkEntries-1:0][EntryW-1:0] rank_q;  // place in its list from the head

  assign listed = u_core.u_seq.u_wait.u_park.listed_entry_q;

  always_comb begin
    for (int e = 0; e < ParkEntries; e++) begin
      arb_verdict_t stored;
      if (e < Slots) begin
        stored = arb_verdict_t'(u_core.u_seq.u_wait.u_park.g_verdicts[0].u_verdicts.g_flops.mem[e]);
      end else begin
        stored = arb_verdict_t'(u_core.u_seq.u_wait.u_park.g_verdicts[1].u_verdicts.g_flops.mem[e-Slots]);
      end
      stored_channel[e] = stored.channel;
      stored_slot[e] = stored.pkt_id;
    end
    for (int l = 0; l < 2; l++) begin
      read_channel[l] = arb_verdict_t'(u_core.u_seq.u_wait.u_park.line_rbits[l]).channel;
      read_slot[l] = arb_verdict_t'(u_core.u_seq.u_wait.u_park.line_rbits[l]).pkt_id;
    end
    owned_count = '0;
    for (int e = 0; e < ParkEntries; e++) begin
      if (listed[e]) owned_count[owner_q[e]] = owned_count[owner_q[e]] + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int l = 0; l < 2; l++) begin
      if (u_core.u_seq.u_wait.u_park.port_move[l]) begin
        owner_q[u_core.u_seq.u_wait.u_park.port_entry[l]] <= u_core.u_seq.u_wait.u_park.port_i[l].channel;
      end
    end
    if (u_core.u_seq.u_wait.u_park.s1_keep_port) begin
      owner_q[u_core.u_seq.s1_q.entry] <= s1_channel;
    end
  end

  always_ff @(posedge clk_i) begin
    if (u_core.u_seq.u_wait.u_park.s1_pop) begin
      for (int e = 0; e < ParkEntries; e++) begin
        if (listed[e] && owner_q[e] == s1_channel && rank_q[e] != '0) begin
          rank_q[e] <= rank_q[e] - 1'b1;
        end
      end
    end
    if (u_core.u_seq.u_wait.u_park.pair) begin
      rank_q[u_core.u_seq.u_wait.u_park.port_entry[u_core.u_seq.u_wait.u_park.older]] <=
          EntryW'(u_core.u_seq.u_wait.u_park.count_q[u_core.u_seq.u_wait.u_park.port_i[0].channel]);
      rank_q[u_core.u_seq.u_wait.u_park.port_entry[!u_core.u_seq.u_wait.u_park.older]] <=
          EntryW'(u_core.u_seq.u_wait.u_park.count_q[u_core.u_seq.u_wait.u_park.port_i[0].channel] + 1'b1);
    end else begin
      for (int l = 0; l < 2; l++) begin
        if (u_core.u_seq.u_wait.u_park.port_move[l]) begin
          rank_q[u_core.u_seq.u_wait.u_park.port_entry[l]] <=
              EntryW'(u_core.u_seq.u_wait.u_park.count_q[u_core.u_seq.u_wait.u_park.port_i[l].channel]);
        end
      end
    end
    if (u_core.u_seq.u_wait.u_park.s1_keep_port) begin
      rank_q[u_core.u_seq.s1_q.entry] <= '0;
    end
  end

  for (genvar e = 0; e < ParkEntries; e++) begin : g_inv_park_entry
    always @(posedge clk_i) begin
      if (rst_ni && listed[e]) begin
        inv_park_taken : assert (slot_taken_q[e/Slots][e%Slots]);
        inv_park_channel :
        assert (stored_channel[e] == owner_q[e] && stored_slot[e] == PktIdW'(e % Slots));
        inv_park_link :
        assert (u_core.u_seq.u_wait.u_park.tail_q[owner_q[e]] == EntryW'(e) ||
            (listed[u_core.u_seq.u_wait.u_park.link_q[e]] &&
            owner_q[u_core.u_seq.u_wait.u_park.link_q[e]] == owner_q[e] &&
            rank_q[u_core.u_seq.u_wait.u_park.link_q[e]] == rank_q[e] + 1'b1));
        inv_park_rank :
        assert (ParkCountW'(rank_q[e]) < u_core.u_seq.u_wait.u_park.count_q[owner_q[e]] &&
            (u_core.u_seq.u_wait.u_park.tail_q[owner_q[e]] == EntryW'(e)) ==
            (ParkCountW'(rank_q[e]) + 1'b1 == u_core.u_seq.u_wait.u_park.count_q[owner_q[e]]) &&
            (u_core.u_seq.u_wait.u_park.head_q[owner_q[e]] == EntryW'(e)) == (rank_q[e] == '0));
      end
    end
  end

  for (genvar c = 0; c < Channels; c++) begin : g_inv_park_list
    logic [EntryW-1:0] head;
    logic [EntryW-1:0] tail;

    assign head = u_core.u_seq.u_wait.u_park.head_q[c];
    assign tail = u_core.u_seq.u_wait.u_park.tail_q[c];

    always @(posedge clk_i) begin
      if (rst_ni) begin
        inv_park_count : assert (u_core.u_seq.u_wait.u_park.count_q[c] == owned_count[c]);
        inv_park_discard : assert (u_core.u_seq.u_wait.u_park.discard_q[c] <= u_core.u_seq.u_wait.u_park.count_q[c]);
        inv_park_ends :
        assert (u_core.u_seq.u_wait.u_park.count_q[c] == '0 || (listed[head] && owner_q[head] == ChanW'(c) &&
            listed[tail] && owner_q[tail] == ChanW'(c)));
      end
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni && s1_valid && s1_kind == bfh_seq_pkg::EV_VERDICT) begin
      inv_slot_stage :
      assert (u_core.u_seq.s1_q.entry == {u_core.u_seq.s1_q.line_b,
          u_core.u_seq.s1_q.verdict.pkt_id} &&
          slot_taken_q[u_core.u_seq.s1_q.line_b][u_core.u_seq.s1_q.verdict.pkt_id] &&
          (u_core.u_seq.s1_q.head || u_core.u_seq.s1_q.port) &&
          u_core.u_seq.s1_q.head == listed[u_core.u_seq.s1_q.entry] &&
          (!u_core.u_seq.s1_q.head || owner_q[u_core.u_seq.s1_q.entry] == s1_channel));
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni && u_core.u_seq.cand_req) begin
      inv_cand_read :
      assert (read_channel[u_core.u_seq.cand_entry[EntryW-1]] == owner_q[u_core.u_seq.cand_entry] &&
          read_slot[u_core.u_seq.cand_entry[EntryW-1]] == u_core.u_seq.cand_entry[PktIdW-1:0]);
    end
  end

  // A flushed channel's parked verdicts are discarded before it starts again.
  for (genvar c = 0; c < Channels; c++) begin : g_inv_flushed
    always @(posedge clk_i) begin
      if (rst_ni) begin
        inv_state_flushed :
        assert (u_core.u_seq.u_wait.u_park.discard_q[c] == '0 || (!u_core.u_seq.chan_q[c].synced &&
            !deferred[c] && !(follow_valid && follow_channel == ChanW'(c)) && !(s1_valid &&
            (s1_kind == bfh_seq_pkg::EV_FOLLOW || s1_kind == bfh_seq_pkg::EV_DEFER) &&
            s1_channel == ChanW'(c))));
      end
    end
  end

  // Tickets and drain counts against the records at the outputs
  for (genvar c = 0; c < Channels; c++) begin : g_inv_drain
    always @(posedge clk_i) begin
      if (rst_ni) begin
        inv_drain :
        assert (u_core.u_seq.u_state.drain_q[c] == drain_pending_q[c] + (TicketW + 1)'(drain_add[c]));
        inv_drain_idle :
        assert (u_core.u_seq.u_state.drain_idle_q[c] == (u_core.u_seq.u_state.drain_q[c] == '0));
      end
    end
  end

  // The checkers' own counts against the core
  for (genvar c = 0; c < Channels; c++) begin : g_tie_ticket
    always @(posedge clk_i) begin
      if (rst_ni) begin
        tie_ticket :
        assert (u_core.u_seq.chan_q[c].ticket == u_props.g_ticket[c].expect_q +
            u_props.g_ticket[c].step);
        tie_ticket_pend : assert (!u_props.g_ticket[c].pend_q);
      end
    end
  end

endmodule

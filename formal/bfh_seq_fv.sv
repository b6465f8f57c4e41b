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
  logic                    early_a_q;
  logic                    early_b_q;
  arb_verdict_t            verdict_a_q;
  arb_verdict_t            verdict_b_q;
  bfh_regs_t               regs_q;
  logic [ChanW+SeqW-1:0]   watch_q;
  logic [TicketW:0]        drain_pending_q [Channels];
  logic [  Channels-1:0]   drain_add;

  assign verified = {verdict_b_valid_i && !hold_b_q, verdict_a_valid_i && !hold_a_q};

  always_ff @(posedge clk_i) begin
    started_q   <= 1'b1;
    hold_a_q    <= rst_ni && verdict_a_valid_i && !verdict_a_ready;
    hold_b_q    <= rst_ni && verdict_b_valid_i && !verdict_b_ready;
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

endmodule

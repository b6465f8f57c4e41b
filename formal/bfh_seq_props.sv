// Sequencing invariants of seq_arb with gap_mgr, checked from their ports and a few state taps.
module bfh_seq_props #(
    parameter bfh_pkg::bfh_cfg_t Cfg        = bfh_pkg::BfhCfgEnc,
    parameter type               verdict_t  = bfh_pkg::arb_verdict_t,
    parameter type               disp_t     = bfh_pkg::disp_t,
    parameter type               list_op_t  = bfh_pkg::list_op_t,
    parameter type               gap_op_t   = bfh_pkg::gap_op_t,
    parameter type               gap_evt_t  = bfh_pkg::gap_evt_t,
    parameter bit                Progress   = 1'b0,  // check the gap age bound
    parameter int unsigned       AgeBits    = 6
) (
    input logic                                                         clk_i,
    input logic                                                         rst_ni,
    // watched channel and sequence
    input logic           [  $clog2(Cfg.Channels)-1:0]                  watch_channel_i,
    input logic           [          Cfg.SeqWidth-1:0]                  watch_seq_i,
    // decisions
    input logic                                                         disp_a_valid_i,
    input disp_t                                                        disp_a_i,
    input logic                                                         disp_b_valid_i,
    input disp_t                                                        disp_b_i,
    input logic                                                         list_op_valid_i,
    input list_op_t                                                     list_op_i,
    input logic                                                         gap_op_valid_i,
    input gap_op_t                                                      gap_op_i,
    input logic           [$clog2(Cfg.GapEntries)-1:0]                  gap_op_link_i,
    input logic                                                         gap_evt_valid_i,
    input logic                                                         gap_evt_ready_i,
    input gap_evt_t                                                     gap_evt_i,
    // taps of the decision stage: its verdict and whether it is a session reset
    input verdict_t                                                     decide_verdict_i,
    input logic                                                         decide_reset_i,
    // taps of the channel state
    input logic           [          Cfg.Channels-1:0]                  chan_synced_i,
    input logic           [          Cfg.Channels-1:0][Cfg.SeqWidth-1:0] chan_next_i,
    input logic           [          Cfg.Channels-1:0][Cfg.SeqWidth-1:0] chan_highest_i,
    // taps of the gap table
    input bfh_pkg::gap_state_e [Cfg.GapEntries-1:0]                     entry_state_i,
    input logic           [        Cfg.GapEntries-1:0][$clog2(Cfg.Channels)-1:0] entry_channel_i,
    input logic           [        Cfg.GapEntries-1:0][Cfg.SeqWidth-1:0] entry_lo_i,
    input logic           [        Cfg.GapEntries-1:0][Cfg.SeqWidth-1:0] entry_hi_i,
    input logic           [        Cfg.GapEntries-1:0][bfh_pkg::GenW-1:0] entry_gen_i,
    input logic           [        Cfg.GapEntries-1:0]                  entry_expired_i,
    // cycles an open gap may stay open before its loss is raised
    input logic           [               AgeBits-1:0]                  age_limit_i
);

  import bfh_pkg::*;

  localparam int unsigned Channels = Cfg.Channels;
  localparam int unsigned Entries = Cfg.GapEntries;
  localparam int unsigned ChanBits = $clog2(Channels);
  localparam int unsigned SeqBits = Cfg.SeqWidth;
  localparam int unsigned IdxBits = $clog2(Entries);

  // Simulation takes concurrent properties, the proof flow one expression each.
`ifdef FORMAL
`define BFH_CHECK(name, ante, cons) \
  always @(posedge clk_i) if (rst_ni) name: assert (!(ante) || (cons));
`define BFH_COVER(name, expr) \
  always @(posedge clk_i) if (rst_ni) name: cover (expr);
`else
`define BFH_CHECK(name, ante, cons) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni) (ante) |-> (cons));
`define BFH_COVER(name, expr) \
  name: cover property (@(posedge clk_i) disable iff (!rst_ni) (expr));
`endif

  // DECISIONS SEEN THIS CYCLE
  // Outputs leave one cycle after their decision, so the decided verdict and
  // the channel state before it are taken one cycle late.
  verdict_t                                  verdict_q;
  logic                                      reset_q;
  logic          [Channels-1:0]              synced_q;
  logic          [Channels-1:0][SeqBits-1:0] next_q;
  logic          [Channels-1:0][SeqBits-1:0] highest_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      verdict_q <= '0;
      reset_q   <= 1'b0;
      synced_q  <= '0;
      next_q    <= '0;
      highest_q <= '0;
    end else begin
      verdict_q <= decide_verdict_i;
      reset_q   <= decide_reset_i;
      synced_q  <= chan_synced_i;
      next_q    <= chan_next_i;
      highest_q <= chan_highest_i;
    end
  end

  logic        disp_valid;
  disp_t       disp;
  logic        deliver;
  logic        store;
  logic        record_list;
  logic        marker_reset;
  logic        marker_loss;
  logic        flush;

  assign disp_valid = disp_a_valid_i || disp_b_valid_i;
  assign disp = disp_a_valid_i ? disp_a_i : disp_b_i;
  assign deliver = disp_valid && disp.action == DISP_DELIVER;
  assign store = disp_valid && disp.action == DISP_STORE;
  assign record_list = list_op_valid_i && (list_op_i.op == LIST_DETACH ||
      list_op_i.op == LIST_MARKER);
  assign marker_reset = list_op_valid_i && list_op_i.op == LIST_MARKER &&
      list_op_i.marker == KIND_RESET;
  assign marker_loss = list_op_valid_i && list_op_i.op == LIST_MARKER &&
      list_op_i.marker == KIND_LOSS;
  assign flush = list_op_valid_i && list_op_i.op == LIST_FLUSH;

  // TICKETS
  // Records of a channel carry consecutive tickets. The packet that starts a
  // new session is stored and leaves as a run after the reset marker, so it
  // never takes a delivery ticket ahead of the marker.
  for (genvar c = 0; c < Channels; c++) begin : g_ticket
    logic               rec_disp;
    logic               rec_list;
    logic               early;
    logic               reset_here;
    logic               pend_q;
    logic [TicketW-1:0] pend_ticket_q;
    logic [TicketW-1:0] expect_q;
    logic [TicketW-1:0] step;

    assign rec_disp = deliver && verdict_q.channel == ChanBits'(c);
    assign rec_list = record_list && list_op_i.channel == ChanBits'(c);
    assign reset_here = marker_reset && list_op_i.channel == ChanBits'(c);
    assign early = rec_disp && reset_q && !reset_here;
    assign step = TicketW'(rec_list) + TicketW'(rec_disp && !early) +
        TicketW'(reset_here && pend_q);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pend_q        <= 1'b0;
        pend_ticket_q <= '0;
        expect_q      <= '0;
      end else begin
        expect_q <= expect_q + step;
        if (early) begin
          pend_q        <= 1'b1;
          pend_ticket_q <= disp.ticket;
        end else if (reset_here) begin
          pend_q <= 1'b0;
        end
      end
    end

    `BFH_CHECK(ticket_single_list, rec_list && !(rec_disp && !early) && !(reset_here && pend_q),
               list_op_i.ticket == expect_q)
    `BFH_CHECK(ticket_single_disp, rec_disp && !early && !rec_list,
               disp.ticket == expect_q)
    `BFH_CHECK(ticket_pair, rec_disp && !early && rec_list,
               (list_op_i.ticket == expect_q && disp.ticket == expect_q + 1'b1) ||
               (disp.ticket == expect_q && list_op_i.ticket == expect_q + 1'b1))
    `BFH_CHECK(ticket_reset_pending, reset_here && pend_q,
               list_op_i.ticket == expect_q && pend_ticket_q == expect_q + 1'b1)
    `BFH_CHECK(ticket_reset_stored, rec_disp, !reset_q)
    `BFH_CHECK(ticket_early_once, early, !pend_q)
    `BFH_COVER(cover_ticket_pair, rec_disp && rec_list)
  end

  // WATCHED SEQUENCE
  // A sequence of the watched channel is released when next moves past it.
  // It must then be held, or go out as the packet delivered or the loss
  // marker of that step.
  logic                watch_pre_synced;
  logic [ SeqBits-1:0] watch_pre_next;
  logic                watch_synced;
  logic [ SeqBits-1:0] watch_next;
  logic [ SeqBits-1:0] watch_highest;
  logic                watch_verdict;
  logic                deliver_seq;
  logic                deliver_in_session;
  logic                store_seq;
  logic                store_in_session;
  logic                list_on_channel;
  logic                loss_covers;
  logic                session_change;
  logic                sync_now;
  logic                steady;
  logic [ SeqBits-1:0] next_step;
  logic [ SeqBits-1:0] seq_ahead;
  logic [ SeqBits-1:0] seq_behind;
  logic                pass;
  logic                held_q;
  logic                out_q;
  logic                new_out_q;

  assign watch_pre_synced = synced_q[watch_channel_i];
  assign watch_pre_next = next_q[watch_channel_i];
  assign watch_synced = chan_synced_i[watch_channel_i];
  assign watch_next = chan_next_i[watch_channel_i];
  assign watch_highest = chan_highest_i[watch_channel_i];

  assign watch_verdict = verdict_q.channel == watch_channel_i && verdict_q.seq == watch_seq_i;
  assign deliver_seq = deliver && watch_verdict;
  assign deliver_in_session = deliver_seq && !reset_q;
  assign store_seq = store && watch_verdict;
  assign store_in_session = store_seq && !reset_q && watch_pre_synced;
  assign list_on_channel = list_op_valid_i && list_op_i.channel == watch_channel_i;
  assign loss_covers = marker_loss && list_on_channel &&
      (SeqBits'(watch_seq_i - list_op_i.seq) <= SeqBits'(list_op_i.seq_aux - list_op_i.seq));
  assign session_change = list_on_channel && (list_op_i.op == LIST_FLUSH ||
      (list_op_i.op == LIST_MARKER && list_op_i.marker == KIND_RESET));
  assign sync_now = !watch_pre_synced && watch_synced;
  assign steady = watch_pre_synced && watch_synced && !session_change;
  assign next_step = watch_next - watch_pre_next;
  assign seq_ahead = watch_seq_i - watch_pre_next;
  assign seq_behind = watch_seq_i - watch_next;
  assign pass = steady && (seq_ahead < next_step);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q    <= 1'b0;
      out_q     <= 1'b0;
      new_out_q <= 1'b0;
    end else begin
      if ((deliver_seq || store_seq) && reset_q && !session_change) begin
        new_out_q <= 1'b1;
      end
      if (session_change) begin
        held_q    <= 1'b0;
        out_q     <= !flush && (new_out_q || deliver_seq);
        new_out_q <= 1'b0;
      end else if (sync_now) begin
        held_q <= 1'b0;
        out_q  <= deliver_seq || store_seq;
      end else if (pass || deliver_in_session || loss_covers) begin
        held_q <= 1'b0;
        out_q  <= 1'b1;
      end else if (store_in_session) begin
        held_q <= 1'b1;
      end else if (!seq_behind[SeqBits-1]) begin
        // After the sequence space wraps the number is new again.
        out_q <= 1'b0;
      end
    end
  end

  // At most once
  `BFH_CHECK(once_deliver, deliver_in_session && watch_pre_synced, !out_q && !held_q)
  `BFH_CHECK(once_store, store_in_session, !out_q && !held_q)
  `BFH_CHECK(once_loss, loss_covers, !out_q && !held_q)
  `BFH_CHECK(once_reset_clean, session_change && !flush, !held_q)

  // In order
  `BFH_CHECK(order_deliver_next, deliver_in_session && watch_pre_synced,
             watch_seq_i == watch_pre_next && pass)
  `BFH_CHECK(order_store_ahead, store_in_session,
             watch_pre_synced && !seq_ahead[SeqBits-1] && (seq_ahead != '0 || pass))
  `BFH_CHECK(order_loss_next, marker_loss && list_on_channel,
             list_op_i.seq == watch_pre_next && watch_next == list_op_i.seq_aux + 1'b1)
  `BFH_CHECK(order_forward, steady, !next_step[SeqBits-1])
  `BFH_CHECK(order_release_held, pass, held_q || store_in_session || deliver_in_session ||
             loss_covers)

  `BFH_COVER(cover_deliver_direct, deliver_in_session && watch_pre_synced)
  `BFH_COVER(cover_release_run, pass && held_q)
  `BFH_COVER(cover_release_loss, pass && loss_covers)
  `BFH_COVER(cover_session_reset, session_change && !flush && out_q)

  // GAP TABLE
  // Compared against the channel state one cycle old, which the gap table
  // and the held set have caught up with.
  logic [ IdxBits:0] covers;
  logic [SeqBits-1:0] span;
  logic [SeqBits-1:0] offset;
  logic               in_range;

  always_comb begin
    covers = '0;
    for (int i = 0; i < Entries; i++) begin
      if (entry_state_i[i] != GAP_FREE && entry_channel_i[i] == watch_channel_i &&
          SeqBits'(watch_seq_i - entry_lo_i[i]) <= SeqBits'(entry_hi_i[i] - entry_lo_i[i])) begin
        covers = covers + 1'b1;
      end
    end
  end

  assign span = highest_q[watch_channel_i] + 1'b1 - next_q[watch_channel_i];
  assign offset = watch_seq_i - next_q[watch_channel_i];
  assign in_range = synced_q[watch_channel_i] && offset < span;

  `BFH_CHECK(table_exactly_one, in_range, (covers + (IdxBits + 1)'(held_q)) == 1)
  `BFH_CHECK(table_outside, !in_range, covers == '0 && !held_q)
  `BFH_CHECK(table_span, synced_q[watch_channel_i], !span[SeqBits-1])

  `BFH_COVER(cover_table_gap, in_range && covers == 1)
  `BFH_COVER(cover_table_held, in_range && held_q)

  // GENERATION CHECK
  // An event taken while its entry is free, lost, reused or on another channel
  // leaves no operation and no channel state change behind.
  logic                evt_take;
  logic                evt_stale;
  logic                stale_s1_q;
  logic                stale_s2_q;
  logic [ChanBits-1:0] stale_channel_s1_q;
  logic [ChanBits-1:0] stale_channel_s2_q;
  logic                stale_synced_q;
  logic [ SeqBits-1:0] stale_next_q;
  logic [ SeqBits-1:0] stale_highest_q;

  assign evt_take = gap_evt_valid_i && gap_evt_ready_i;
  assign evt_stale = !((entry_state_i[gap_evt_i.index] == GAP_WAIT_PEER ||
      entry_state_i[gap_evt_i.index] == GAP_REQUESTED) &&
      entry_gen_i[gap_evt_i.index] == gap_evt_i.gen &&
      entry_channel_i[gap_evt_i.index] == gap_evt_i.channel);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_s1_q         <= 1'b0;
      stale_s2_q         <= 1'b0;
      stale_channel_s1_q <= '0;
      stale_channel_s2_q <= '0;
      stale_synced_q     <= 1'b0;
      stale_next_q       <= '0;
      stale_highest_q    <= '0;
    end else begin
      stale_s1_q         <= evt_take && evt_stale;
      stale_s2_q         <= stale_s1_q;
      stale_channel_s1_q <= gap_evt_i.channel;
      stale_channel_s2_q <= stale_channel_s1_q;
      stale_synced_q     <= chan_synced_i[stale_channel_s1_q];
      stale_next_q       <= chan_next_i[stale_channel_s1_q];
      stale_highest_q    <= chan_highest_i[stale_channel_s1_q];
    end
  end

  `BFH_CHECK(generation_stale, stale_s2_q,
             !list_op_valid_i && !gap_op_valid_i && !disp_valid &&
             chan_synced_i[stale_channel_s2_q] == stale_synced_q &&
             chan_next_i[stale_channel_s2_q] == stale_next_q &&
             chan_highest_i[stale_channel_s2_q] == stale_highest_q)

  `BFH_COVER(cover_generation_stale, stale_s2_q && entry_state_i[gap_evt_i.index] != GAP_FREE)
  `BFH_COVER(cover_generation_live, evt_take && !evt_stale)

  // PROGRESS
  // Cycles since each entry opened. A split part keeps the age of its parent,
  // as it keeps the parent's timers.
  logic [AgeBits-1:0] age_q[Entries];
  logic [AgeBits-1:0] age_d[Entries];

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      age_d[i] = (age_q[i] == '1) ? age_q[i] : age_q[i] + 1'b1;
    end
    if (gap_op_valid_i && gap_op_i.op == GAP_OP_OPEN) begin
      age_d[gap_op_i.index] = '0;
    end
    if (gap_op_valid_i && gap_op_i.op == GAP_OP_SPLIT) begin
      age_d[gap_op_i.index] = age_d[gap_op_link_i];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < Entries; i++) begin
        age_q[i] <= '0;
      end
    end else begin
      for (int i = 0; i < Entries; i++) begin
        age_q[i] <= age_d[i];
      end
    end
  end

  if (Progress) begin : g_progress
    for (genvar i = 0; i < Entries; i++) begin : g_entry
      `BFH_CHECK(progress_bound,
                 entry_state_i[i] == GAP_WAIT_PEER || entry_state_i[i] == GAP_REQUESTED,
                 entry_expired_i[i] || age_q[i] <= age_limit_i)
    end
  end

`undef BFH_CHECK
`undef BFH_COVER

endmodule

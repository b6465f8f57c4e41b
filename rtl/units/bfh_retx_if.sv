// Retransmission request slots, pacing, request frames and reply matching.
module bfh_retx_if #(
    parameter bfh_pkg::bfh_cfg_t Cfg      = bfh_pkg::BfhCfgEnc,
    parameter type               regs_t   = bfh_pkg::bfh_regs_t,
    parameter type               req_t    = bfh_pkg::retx_req_t,
    parameter type               cancel_t = bfh_pkg::retx_cancel_t,
    parameter type               read_t   = bfh_pkg::retx_read_t,
    parameter type               range_t  = bfh_pkg::retx_range_t,
    parameter type               reply_t  = bfh_pkg::reply_seen_t
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    // Timers compare the low 32 bits of time.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic    [       bfh_pkg::TimeW-1:0] time_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  regs_t                               regs_i,
    // gap manager
    input  logic                                req_valid_i,
    output logic                                req_ready_o,
    input  req_t                                req_i,
    input  logic                                cancel_valid_i,
    input  cancel_t                             cancel_i,
    // range read as a frame is built, answered in the next cycle
    output logic                                range_valid_o,
    output read_t                               range_req_o,
    input  range_t                              range_i,
    // verified replies
    input  logic                                reply_valid_i,
    input  reply_t                              reply_i,
    // request transmit port
    output logic                                tx_tvalid_o,
    input  logic                                tx_tready_i,
    output logic    [       bfh_pkg::BeatW-1:0] tx_tdata_o,
    output logic    [       bfh_pkg::KeepW-1:0] tx_tkeep_o,
    output logic                                tx_tlast_o,
    // global counter increments
    output logic    [bfh_pkg::GlobCounters-1:0] glob_o
);

  import bfh_pkg::*;

  localparam int unsigned Slots = Cfg.ReqSlots;
  localparam int unsigned SlotBits = $clog2(Slots);
  localparam int unsigned SeqBits = Cfg.SeqWidth;
  localparam int unsigned BlockBits = SeqBits - 16;  // sequence bits above one count range
  localparam int unsigned PendBits = $clog2(2 * Slots);

  function automatic logic reached(input logic [DeadlineW-1:0] time_now,
                                   input logic [DeadlineW-1:0] deadline);
    logic [DeadlineW-1:0] diff;
    diff = time_now - deadline;
    return !diff[DeadlineW-1];
  endfunction

  function automatic logic [SlotBits-1:0] lowest(input logic [Slots-1:0] vec);
    logic [SlotBits-1:0] index;
    index = '0;
    for (int s = Slots - 1; s >= 0; s--) begin
      if (vec[s]) index = SlotBits'(s);
    end
    return index;
  endfunction

  // TIME
  // The timers run on the time and settings of the cycle before, so that
  // their adders and compares start from registers. Every timer of the unit
  // sees the same delay.
  logic [DeadlineW-1:0] now_q;
  logic [DeadlineW-1:0] pacing_q;
  logic [DeadlineW-1:0] timeout_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q     <= '0;
      pacing_q  <= '0;
      timeout_q <= '0;
    end else begin
      now_q     <= time_i[DeadlineW-1:0];
      pacing_q  <= regs_i.req_pacing;
      timeout_q <= regs_i.reply_timeout;
    end
  end

  // SLOT TABLE
  // A range [lo, lo + count) with count below 2^16 spans at most two blocks
  // of 2^16 sequences, so a reply is matched with two equality compares on
  // the upper bits and 17-bit compares on the lower bits. The upper block
  // number and the end of the range are worked out when the slot is written.
  logic                 slot_valid_q   [Slots];
  req_t                 slot_req_q     [Slots];
  logic [BlockBits-1:0] slot_next_blk_q[Slots];  // lo's block plus one
  logic [         16:0] slot_end_q     [Slots];  // lo[15:0] + count
  logic [         15:0] slot_left_q    [Slots];  // sequences not yet answered
  logic                 slot_fresh_q   [Slots];  // written last cycle, count not yet loaded
  logic [         15:0] slot_left_now  [Slots];
  logic                 slot_pend_q    [Slots];  // frame wanted
  logic                 slot_sent_q    [Slots];  // a frame has gone out
  logic                 slot_armed_q   [Slots];  // reply timeout running
  logic [DeadlineW-1:0] slot_deadline_q[Slots];

  // REQUEST ACCEPT
  logic [    Slots-1:0] index_hit;
  logic [    Slots-1:0] slot_free;
  logic [    Slots-1:0] first_free;
  logic                 req_hit;
  logic                 req_blocked;
  logic                 req_take;
  logic [ SlotBits-1:0] alloc_slot;
  logic [    Slots-1:0] alloc;

  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      index_hit[s] = slot_valid_q[s] && (slot_req_q[s].index == req_i.index);
      slot_free[s] = !slot_valid_q[s];
    end
  end

  // A cancel of the same gap index goes first and the request follows it.
  assign req_hit = index_hit != '0;
  assign req_blocked = cancel_valid_i && (cancel_i.index == req_i.index);
  assign req_ready_o = rst_ni && (req_hit || (slot_free != '0)) && !req_blocked;
  assign req_take = req_valid_i && req_ready_o;
  assign alloc_slot = req_hit ? lowest(index_hit) : lowest(slot_free);

  // The slot is chosen by one-hot vectors rather than through an encoded
  // index, which keeps the request's compare close to the slot registers.
  // The first free slot depends on registers alone.
  always_comb begin
    first_free = '0;
    for (int s = Slots - 1; s >= 0; s--) begin
      if (slot_free[s]) first_free = Slots'(1) << s;
    end
    for (int s = 0; s < Slots; s++) begin
      alloc[s] = req_valid_i && !req_blocked && (index_hit[s] || (!req_hit && first_free[s]));
    end
  end

  // REPLY MATCH
  logic                   reply_valid_q;
  reply_t                 reply_q;
  logic   [    Slots-1:0] match;
  logic   [    Slots-1:0] complete;
  logic   [BlockBits-1:0] reply_blk;
  logic   [         15:0] reply_low;

  assign reply_blk = reply_q.seq[SeqBits-1:16];
  assign reply_low = reply_q.seq[15:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reply_valid_q <= 1'b0;
      reply_q       <= '0;
    end else begin
      reply_valid_q <= reply_valid_i;
      if (reply_valid_i) begin
        reply_q <= reply_i;
      end
    end
  end

  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      logic in_first;
      logic in_next;
      in_first = (reply_blk == slot_req_q[s].lo[SeqBits-1:16]) &&
          (reply_low >= slot_req_q[s].lo[15:0]) && ({1'b0, reply_low} < slot_end_q[s]);
      in_next = (reply_blk == slot_next_blk_q[s]) && ({1'b1, reply_low} < slot_end_q[s]);
      match[s] = reply_valid_q && slot_valid_q[s] &&
          (reply_q.channel == slot_req_q[s].channel) && (in_first || in_next);
      complete[s] = match[s] && (slot_left_now[s] <= 16'd1);
    end
  end

  // CANCEL AND TIMEOUT
  // Expiry is registered, and a slot written in that cycle is left out
  // because its deadline has just changed.
  logic [Slots-1:0] cancel_hit;
  logic [Slots-1:0] expired_q;
  logic [Slots-1:0] touched;
  logic [Slots-1:0] release_slot;
  logic [Slots-1:0] release_base;  // freed by a reply, cancel or timeout
  logic [Slots-1:0] partial;
  logic             start;
  logic [Slots-1:0] start_slot;
  logic [Slots-1:0] drop_slot;

  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      cancel_hit[s] = cancel_valid_i && slot_valid_q[s] &&
          (slot_req_q[s].index == cancel_i.index) && (slot_req_q[s].gen == cancel_i.gen);
      touched[s] = alloc[s] || start_slot[s] || release_slot[s];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expired_q <= '0;
    end else begin
      for (int s = 0; s < Slots; s++) begin
        expired_q[s] <= slot_valid_q[s] && slot_armed_q[s] && !touched[s] &&
            reached(now_q, slot_deadline_q[s]);
      end
    end
  end

  // A request for the slot's gap replaces the slot, so nothing else frees it
  // in that cycle.
  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      release_base[s] = slot_valid_q[s] && !alloc[s] &&
          (complete[s] || cancel_hit[s] || expired_q[s]);
      release_slot[s] = release_base[s] || (drop_slot[s] && !alloc[s]);
      partial[s] = release_slot[s] && slot_sent_q[s] && !complete[s];
    end
  end

  // PACING, RANGE READ AND FRAME START
  // The slot whose turn it is has its range read from gap_mgr, and its frame
  // starts with the answer in the next cycle. A miss means the gap is gone,
  // so the slot frees without a frame. The read may go out in the last cycle
  // of the pacing interval, so that the read costs no time between frames.
  logic                 pace_ok_q;
  logic                 pace_due;
  logic                 first_wait_q;  // frame started, first beat not yet taken
  logic [DeadlineW-1:0] last_start_q;
  logic                 frame_busy;
  logic                 frame_sent;
  logic [    Slots-1:0] pend_vec;
  logic [    Slots-1:0] pend_upper;
  logic [ SlotBits-1:0] rr_next_q;
  logic [ SlotBits-1:0] pick;
  logic                 ask;
  logic                 ask_q;
  logic [ SlotBits-1:0] ask_slot_q;
  logic                 ask_live;

  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      pend_vec[s]   = slot_valid_q[s] && slot_pend_q[s];
      pend_upper[s] = pend_vec[s] && (SlotBits'(s) >= rr_next_q);
    end
  end

  assign pick = (pend_upper != '0) ? lowest(pend_upper) : lowest(pend_vec);
  assign pace_due = !first_wait_q && (now_q - last_start_q >= pacing_q);
  assign ask = (pend_vec != '0) && (pace_ok_q || pace_due) && !frame_busy && !ask_q;
  assign range_valid_o = ask;
  assign range_req_o.index = slot_req_q[pick].index;
  assign range_req_o.gen = slot_req_q[pick].gen;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ask_q      <= 1'b0;
      ask_slot_q <= '0;
    end else begin
      ask_q      <= ask;
      ask_slot_q <= pick;
    end
  end

  assign ask_live = ask_q && pend_vec[ask_slot_q] && !release_base[ask_slot_q];
  assign start = ask_live && range_i.hit;

  // A gap split since its request keeps the request's end, because the part
  // above the split has no request of its own until its next deadline. Both
  // ends lie in one window, so 16-bit offsets are exact.
  /* verilator lint_off UNUSEDSIGNAL */
  req_t        ask_req;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [15:0] frame_count;

  assign ask_req = slot_req_q[ask_slot_q];
  assign frame_count = range_i.split ? ask_req.count - (range_i.lo[15:0] - ask_req.lo[15:0]) :
      range_i.count;

  always_comb begin
    start_slot = '0;
    drop_slot  = '0;
    if (start) begin
      start_slot[ask_slot_q] = 1'b1;
    end
    if (ask_live && !range_i.hit) begin
      drop_slot[ask_slot_q] = 1'b1;
    end
  end

  // A request leaves when its first beat is taken, so the interval counts
  // from that handshake. A port that holds the first beat back then delays
  // the next request as well.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pace_ok_q    <= 1'b1;
      first_wait_q <= 1'b0;
      last_start_q <= '0;
      rr_next_q    <= '0;
    end else begin
      if (ask) begin
        rr_next_q <= pick + 1'b1;
      end
      if (start) begin
        pace_ok_q    <= 1'b0;
        first_wait_q <= 1'b1;
      end else if (first_wait_q) begin
        if (tx_tvalid_o && tx_tready_i) begin
          first_wait_q <= 1'b0;
          last_start_q <= now_q;
        end
      end else if (pace_due) begin
        pace_ok_q <= 1'b1;
      end
    end
  end

  // ANSWER COUNT
  // A new slot loads its count in the cycle after it was written, from the
  // stored request, and again after its frame starts with the range read.
  // The count then does not depend on the slot choice, which synthesis would
  // otherwise place in front of the decrement.
  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      slot_left_now[s] = slot_fresh_q[s] ? slot_req_q[s].count : slot_left_q[s];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < Slots; s++) begin
        slot_fresh_q[s] <= 1'b0;
        slot_left_q[s]  <= '0;
      end
    end else begin
      for (int s = 0; s < Slots; s++) begin
        slot_fresh_q[s] <= alloc[s] || start_slot[s];
        if (slot_fresh_q[s]) begin
          slot_left_q[s] <= slot_req_q[s].count - 16'(match[s]);
        end else if (match[s]) begin
          slot_left_q[s] <= slot_left_q[s] - 1'b1;
        end
      end
    end
  end

  // SLOT UPDATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < Slots; s++) begin
        slot_valid_q[s]    <= 1'b0;
        slot_req_q[s]      <= '0;
        slot_next_blk_q[s] <= '0;
        slot_end_q[s]      <= '0;
        slot_pend_q[s]     <= 1'b0;
        slot_sent_q[s]     <= 1'b0;
        slot_armed_q[s]    <= 1'b0;
        slot_deadline_q[s] <= '0;
      end
    end else begin
      for (int s = 0; s < Slots; s++) begin
        if (alloc[s]) begin
          // new request, or a retry that replaces the slot's range
          slot_valid_q[s]    <= 1'b1;
          slot_req_q[s]      <= req_i;
          slot_next_blk_q[s] <= req_i.lo[SeqBits-1:16] + 1'b1;
          slot_end_q[s]      <= 17'(req_i.lo[15:0]) + 17'(req_i.count);
          slot_pend_q[s]     <= 1'b1;
          slot_sent_q[s]     <= slot_valid_q[s] && slot_sent_q[s];
          slot_armed_q[s]    <= 1'b0;
        end else if (release_slot[s]) begin
          slot_valid_q[s] <= 1'b0;
          slot_pend_q[s]  <= 1'b0;
          slot_sent_q[s]  <= 1'b0;
          slot_armed_q[s] <= 1'b0;
        end else begin
          // the frame's range replaces the request's for matching
          if (start_slot[s]) begin
            slot_req_q[s].lo    <= range_i.lo;
            slot_req_q[s].count <= frame_count;
            slot_next_blk_q[s]  <= range_i.lo[SeqBits-1:16] + 1'b1;
            slot_end_q[s]       <= 17'(range_i.lo[15:0]) + 17'(frame_count);
            slot_pend_q[s]      <= 1'b0;
            slot_sent_q[s]      <= 1'b1;
            slot_armed_q[s]     <= 1'b1;
            slot_deadline_q[s]  <= now_q + timeout_q;
          end
        end
      end
    end
  end

  // FRAME
  bfh_retx_frame #(
      .Cfg   (Cfg),
      .regs_t(regs_t)
  ) u_frame (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .regs_i     (regs_i),
      .start_i    (start),
      .channel_i  (ask_req.channel),
      .lo_i       (range_i.lo),
      .count_i    (frame_count),
      .busy_o     (frame_busy),
      .sent_o     (frame_sent),
      .tx_tvalid_o(tx_tvalid_o),
      .tx_tready_i(tx_tready_i),
      .tx_tdata_o (tx_tdata_o),
      .tx_tkeep_o (tx_tkeep_o),
      .tx_tlast_o (tx_tlast_o)
  );

  // GLOBAL COUNTS
  // Several slots can free with part of their range open in one cycle, so
  // those posts queue and leave one per cycle.
  logic                slots_full_posted_q;
  logic [PendBits-1:0] partial_pend_q;
  logic [PendBits-1:0] partial_new;
  logic [PendBits-1:0] partial_total;
  logic                no_slot;

  always_comb begin
    partial_new = '0;
    for (int s = 0; s < Slots; s++) begin
      partial_new += PendBits'(partial[s]);
    end
  end

  assign partial_total = partial_pend_q + partial_new;
  assign no_slot = req_valid_i && !req_hit && (slot_free == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      glob_o              <= '0;
      slots_full_posted_q <= 1'b0;
      partial_pend_q      <= '0;
    end else begin
      glob_o                     <= '0;
      glob_o[GERR_REQ_SENT]      <= frame_sent;
      glob_o[GERR_REPLY_MATCHED] <= reply_valid_q && (match != '0);
      glob_o[GERR_REPLY_UNMATCH] <= reply_valid_q && (match == '0);
      glob_o[GERR_SLOTS_FULL]    <= no_slot && !slots_full_posted_q;
      glob_o[GERR_REPLY_PARTIAL] <= partial_total != '0;
      partial_pend_q             <= (partial_total != '0) ? partial_total - 1'b1 : '0;
      if (req_take) begin
        slots_full_posted_q <= 1'b0;
      end else if (no_slot) begin
        slots_full_posted_q <= 1'b1;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // transmit and request handshakes
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   tx_tvalid_o && !tx_tready_i |=> tx_tvalid_o &&
                   $stable(
      {tx_tdata_o, tx_tkeep_o, tx_tlast_o}
  ))
  else $error("bfh_retx_if: request beat changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   req_valid_i && !req_ready_o |=> req_valid_i && $stable(
      req_i
  ))
  else $error("bfh_retx_if: request changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid_i |-> req_i.count != '0)
  else $error("bfh_retx_if: request for no sequences");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {req_valid_i, cancel_valid_i, reply_valid_i, tx_tready_i}
  ))
  else $error("bfh_retx_if: unknown handshake");
  assert property (@(posedge clk_i) !rst_ni |-> !req_ready_o && !tx_tvalid_o)
  else $error("bfh_retx_if: port active during reset");

  // slot ownership
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(index_hit))
  else $error("bfh_retx_if: a gap index holds two slots");
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(cancel_hit))
  else $error("bfh_retx_if: a cancel hits two slots");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   req_take |-> req_hit || !slot_valid_q[alloc_slot])
  else $error("bfh_retx_if: request takes an owned slot");
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      alloc
  ) && ((alloc != '0) == req_take) && (!req_take || alloc[alloc_slot]))
  else $error("bfh_retx_if: slot choice disagrees with the accepted request");
  assert property (@(posedge clk_i) disable iff (!rst_ni) start |-> pend_vec[ask_slot_q])
  else $error("bfh_retx_if: frame for a slot without a request");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   start |-> frame_count != '0 && frame_count <= ask_req.count)
  else $error("bfh_retx_if: frame for no sequences or beyond its request");
  assert property (@(posedge clk_i) disable iff (!rst_ni) ask |=> !frame_busy && pace_ok_q)
  else $error("bfh_retx_if: range read while a frame may not start next");
  assert property (@(posedge clk_i) disable iff (!rst_ni) ask |=> !ask)
  else $error("bfh_retx_if: range reads in consecutive cycles");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(ask_q ? range_i.hit : 1'b0))
  else $error("bfh_retx_if: unknown range answer");
  assert property (@(posedge clk_i) disable iff (!rst_ni) {1'b0, partial_pend_q} + {1'b0, partial_new} < {1'b1, PendBits'(0)})
  else $error("bfh_retx_if: partial count queue overflow");
  for (genvar s = 0; s < Slots; s++) begin : g_slot_check
    assert property (@(posedge clk_i) disable iff (!rst_ni) release_slot[s] |-> slot_valid_q[s])
    else $error("bfh_retx_if: slot %0d freed while free", s);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     slot_valid_q[s] |-> slot_left_now[s] != '0)
    else $error("bfh_retx_if: slot %0d held with its range answered", s);
    for (genvar t = s + 1; t < Slots; t++) begin : g_pair
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       !(slot_valid_q[s] && slot_valid_q[t] &&
                         (slot_req_q[s].index == slot_req_q[t].index)))
      else $error("bfh_retx_if: slots %0d and %0d share a gap index", s, t);
    end
  end
`endif

endmodule

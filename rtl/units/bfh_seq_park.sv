// Park of the sequencing pipeline: verdicts that wait for their channel, one entry per packet slot, listed per channel.
module bfh_seq_park #(
    parameter bfh_pkg::bfh_cfg_t Cfg       = bfh_pkg::BfhCfgEnc,
    parameter type               verdict_t = bfh_pkg::arb_verdict_t
) (
    input logic clk_i,
    input logic rst_ni,
    // ports, with the read stage's class of each port's verdict
    input logic [1:0] port_valid_i,
    input verdict_t port_i[2],
    input logic [1:0] port_early_i,
    input logic [1:0] verified_i,  // a verdict of the line is known
    input bfh_seq_pkg::class_e port_cls_i[2],
    output logic [1:0] port_ready_o,
    // requests of the ports and of the park's candidate to the select
    output logic [1:0] port_req_o,
    output logic [1:0] port_free_o,  // counter class
    output bfh_seq_pkg::class_e port_cls_q_o[2],
    output logic [bfh_seq_pkg::park_entry_bits(Cfg.HoldPackets)-1:0] port_entry_o[2],
    output logic cand_req_o,
    output logic cand_free_o,  // discarded by a flush
    output logic cand_claim_o,  // picked for the release slot
    output verdict_t cand_o,
    output logic [bfh_seq_pkg::park_entry_bits(Cfg.HoldPackets)-1:0] cand_entry_o,
    input bfh_seq_pkg::src_e grant_i,
    input logic granted_i,
    // channels that are releasing, and for which the release slot is not free
    input logic [Cfg.Channels-1:0] releasing_i,
    input logic [Cfg.Channels-1:0] channel_busy_i,  // release slot not free for it
    input logic claim_valid_i,  // the slot is kept for this channel's head
    input logic [$clog2(Cfg.Channels)-1:0] claim_channel_i,
    input logic short_free_i,  // the short register can take a step
    input logic gap_free_i,
    // decision stage
    input logic s1_verdict_i,  // a verdict is decided
    input logic [$clog2(Cfg.Channels)-1:0] s1_channel_i,
    input logic [bfh_seq_pkg::park_entry_bits(Cfg.HoldPackets)-1:0] s1_entry_i,
    input logic s1_head_i,  // it is its list's head
    input logic s1_port_i,  // it came from its port
    input logic keep_i,  // it waits again
    input logic keep_gap_i,  // for a gap entry
    input logic keep_short_i,  // for the slot, with a one-step release
    input logic flush_i,
    input logic [$clog2(Cfg.Channels)-1:0] flush_channel_i,
    // channel state written at the end of this cycle
    input logic [1:0] write_i,
    input logic [$clog2(Cfg.Channels)-1:0] write_channel_i[2],
    // slots whose verdicts are parked, and channels that have parked verdicts
    output logic [2*Cfg.HoldPackets-1:0] parked_o,
    output logic [Cfg.Channels-1:0] waiting_o,  // head waits for the release slot
    output logic short_wait_o,  // a head with a one-step release waits
    output logic [Cfg.Channels-1:0] listed_o,
    output logic evict_req_o
);

  import bfh_pkg::*;
  import bfh_seq_pkg::*;

  localparam int unsigned Channels = Cfg.Channels;
  localparam int unsigned ChanBits = $clog2(Channels);
  localparam int unsigned SlotBits = $clog2(Cfg.HoldPackets);
  localparam int unsigned ParkEntries = 2 * Cfg.HoldPackets;
  localparam int unsigned EntryBits = park_entry_bits(Cfg.HoldPackets);
  localparam int unsigned CountBits = EntryBits + 1;
  localparam int unsigned StampBits = 16;

  // ENTRIES AND LISTS
  // A verdict's entry is its packet slot, which its verdict buffer keeps
  // until the disposition, so every verdict has one and the park never fills.
  logic [ParkEntries-1:0] listed_entry_q;  // entry is on its channel's list
  logic [ParkEntries-1:0] passed_q;  // the parked verdict passed
  logic [EntryBits-1:0] link_q[ParkEntries];
  logic [EntryBits-1:0] head_q[Channels];
  logic [EntryBits-1:0] tail_q[Channels];
  logic [CountBits-1:0] count_q[Channels];
  logic [CountBits-1:0] discard_q[Channels];
  logic [Channels-1:0] wait_gap_q;
  logic [Channels-1:0] wait_slot_q;
  logic [Channels-1:0] wait_short_q;  // and could take the short register
  logic gap_free_q;
  logic [1:0][EntryBits-1:0] port_entry;

  always_comb begin
    for (int c = 0; c < Channels; c++) begin
      listed_o[c] = count_q[c] != '0;
    end
    for (int l = 0; l < 2; l++) begin
      port_entry[l]   = {1'(l), port_i[l].pkt_id[SlotBits-1:0]};
      port_entry_o[l] = port_entry[l];
    end
  end

  // VERIFICATION ORDER
  // Each line's verdicts reach seq_arb's port in the order in which they
  // were verified, and may wait in the verdict buffer meanwhile. A queue of
  // verification cycles per line gives the port's verdict its cycle and the
  // other line the cycle of its oldest verdict not yet taken. A verdict that
  // is reported early is taken before its verification is seen, which the
  // count owes until then.
  localparam int unsigned QueueBits = $clog2(Cfg.HoldPackets);
  localparam int unsigned PendBits = QueueBits + 2;  // signed, owes one at -1

  logic [StampBits-1:0] stamp_count_q;
  logic [StampBits-1:0] verify_q[2][Cfg.HoldPackets];
  logic [QueueBits-1:0] verify_rd_q[2];
  logic [QueueBits-1:0] verify_wr_q[2];
  logic [PendBits-1:0] pending_q[2];  // verified and not yet taken
  logic [1:0] queued;  // the line has a verified verdict not taken
  logic [StampBits-1:0] stamp[2];  // the port's verdict, or the line's oldest
  logic [StampBits-1:0] second[2];  // the line's second oldest
  logic [1:0] has_second;
  logic [StampBits-1:0] stamp_diff;
  logic a_first;
  logic [1:0] blocked;  // the other line holds an older verdict
  logic [1:0] pair_ok;  // and nothing older than this one behind it

  function automatic logic older_than(input logic [StampBits-1:0] first,
                                      input logic [StampBits-1:0] later);
    logic [StampBits-1:0] diff;
    diff = first - later;
    return diff[StampBits-1];
  endfunction

  always_comb begin
    for (int l = 0; l < 2; l++) begin
      queued[l] = !pending_q[l][PendBits-1] && pending_q[l] != '0;
      stamp[l] = queued[l] ? verify_q[l][verify_rd_q[l]] : stamp_count_q;
      has_second[l] = queued[l] && pending_q[l] != PendBits'(1);
      second[l] = verify_q[l][QueueBits'(verify_rd_q[l]+1'b1)];
    end
    stamp_diff = stamp[0] - stamp[1];
    a_first = stamp_diff[StampBits-1] || stamp_diff == '0;
    blocked[0] = (queued[1] || port_valid_i[1]) && !a_first;
    blocked[1] = (queued[0] || port_valid_i[0]) && a_first;
    pair_ok[0] = !has_second[1] || !older_than(second[1], stamp[0]);
    pair_ok[1] = !has_second[0] || older_than(stamp[1], second[0]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stamp_count_q <= '0;
      for (int l = 0; l < 2; l++) begin
        verify_rd_q[l] <= '0;
        verify_wr_q[l] <= '0;
        pending_q[l]   <= '0;
      end
    end else begin
      stamp_count_q <= stamp_count_q + 1'b1;
      for (int l = 0; l < 2; l++) begin
        logic owed;
        owed = pending_q[l][PendBits-1];
        pending_q[l] <= pending_q[l] + PendBits'(verified_i[l]) - PendBits'(port_ready_o[l]);
        if (verified_i[l] && !owed && !(port_ready_o[l] && !queued[l])) begin
          verify_wr_q[l] <= verify_wr_q[l] + 1'b1;
        end
        if (port_ready_o[l] && queued[l]) begin
          verify_rd_q[l] <= verify_rd_q[l] + 1'b1;
        end
      end
    end
  end

  // The cycles themselves hold no control state.
  always_ff @(posedge clk_i) begin
    for (int l = 0; l < 2; l++) begin
      if (verified_i[l]) verify_q[l][verify_wr_q[l]] <= stamp_count_q;
    end
  end

  // PORT CLASS
  // The class of the cycle before feeds the port's requests, which keeps the
  // sequence compares off the grant. It is dropped for a verdict reported
  // early, whose pass bit was not known when it was classified, and when its
  // channel's state was written after it was formed. A verdict of a channel
  // that is flushed in the decision stage waits, because it may start the
  // next session.
  class_e cls_q[2];
  logic [1:0] cls_fresh_q;
  logic [1:0] port_counter;
  logic [1:0] port_may_move;  // may enter the park, order aside
  logic [1:0] port_move;
  logic [1:0] port_granted;
  logic pair;  // both ports park verdicts of one channel, the older first
  logic older;  // port of the older verdict

  for (genvar l = 0; l < 2; l++) begin : g_port
    logic [ChanBits-1:0] channel;
    logic                decided_here;  // its channel's list changes at the decision

    assign channel = port_i[l].channel;
    assign decided_here = s1_verdict_i && s1_channel_i == channel;
    assign port_counter[l] = cls_fresh_q[l] && counter_only(
        cls_q[l]
    ) && !(flush_i && flush_channel_i == channel);

    // A verdict of a counter class needs no free channel. Any other goes to
    // the select only while its channel has nothing parked and no release,
    // and to the park otherwise, from its second cycle at the port on.
    assign port_req_o[l] = port_valid_i[l] && (port_counter[l] ||
        (!blocked[l] && !releasing_i[channel] && !listed_o[channel]));
    assign port_free_o[l] = port_counter[l];
    assign port_may_move[l] = port_valid_i[l] && cls_fresh_q[l] && !port_counter[l] &&
        (releasing_i[channel] || listed_o[channel]) && !decided_here;
    assign port_granted[l] = granted_i && grant_i == ((l == 0) ? SRC_A : SRC_B);
    assign port_ready_o[l] = port_granted[l] || port_move[l];
    assign port_cls_q_o[l] = cls_q[l];
  end

  // Both copies of a packet usually reach the ports together. They enter the
  // park in one cycle, the older first, so neither line falls behind.
  always_comb begin
    older = !a_first;
    if (a_first) begin
      port_move[0] = port_may_move[0] && !blocked[0];
      port_move[1] = port_may_move[1] && (!blocked[1] || (port_move[0] && pair_ok[1]));
    end else begin
      port_move[1] = port_may_move[1] && !blocked[1];
      port_move[0] = port_may_move[0] && (!blocked[0] || (port_move[1] && pair_ok[0]));
    end
    pair = port_move[0] && port_move[1] && port_i[0].channel == port_i[1].channel;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cls_fresh_q <= '0;
      for (int l = 0; l < 2; l++) begin
        cls_q[l] <= CLS_FAIL;
      end
    end else begin
      for (int l = 0; l < 2; l++) begin
        cls_q[l] <= port_cls_i[l];
        cls_fresh_q[l] <= port_valid_i[l] && !port_ready_o[l] && !port_early_i[l] &&
            !(write_i[0] && write_channel_i[0] == port_i[l].channel) &&
            !(write_i[1] && write_channel_i[1] == port_i[l].channel);
      end
    end
  end

  // CANDIDATE
  // A round robin picks a channel whose head may be decided, the head's
  // verdict is read in the next cycle, and the select checks again that it
  // is still the head of a free channel.
  logic [Channels-1:0] pickable;
  logic                pick_valid;
  logic [ChanBits-1:0] pick_channel;
  logic                pick_valid_q;
  logic [ChanBits-1:0] pick_channel_q;
  logic                cand_valid_q;
  logic [ChanBits-1:0] cand_channel_q;
  logic                pick_claim_q;
  logic                cand_claim_q;

  always_comb begin
    for (int c = 0; c < Channels; c++) begin
      pickable[c] = count_q[c] != '0 && (discard_q[c] != '0 || (!releasing_i[c] &&
          !(wait_gap_q[c] && !gap_free_q) &&
          !(wait_slot_q[c] && channel_busy_i[c] && !(wait_short_q[c] && short_free_i))));
    end
  end

  // The head that the release slot is kept for goes ahead of the round
  // robin, so the slot idles only for its pick and grant.
  logic pick_claim;

  assign pick_claim = claim_valid_i && pickable[claim_channel_i];

  bfh_gap_rr #(
      .Requests(Channels)
  ) u_pick (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (pickable),
      .take_i (1'b1),
      .valid_o(pick_valid),
      .index_o(pick_channel)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q   <= 1'b0;
      pick_channel_q <= '0;
      pick_claim_q   <= 1'b0;
      cand_valid_q   <= 1'b0;
      cand_channel_q <= '0;
      cand_claim_q   <= 1'b0;
      cand_entry_o   <= '0;
      gap_free_q     <= 1'b0;
    end else begin
      pick_valid_q   <= pick_valid || pick_claim;
      pick_channel_q <= pick_claim ? claim_channel_i : pick_channel;
      pick_claim_q   <= pick_claim;
      cand_valid_q   <= pick_valid_q;
      cand_channel_q <= pick_channel_q;
      cand_claim_q   <= pick_claim_q;
      cand_entry_o   <= head_q[pick_channel_q];
      gap_free_q     <= gap_free_i;
    end
  end

  // VERDICTS
  // Each line's parked verdicts sit in a RAM at their slots, written as a
  // port hands a verdict over and read for the candidate. The pass bit is a
  // flop of its own, because a verdict that its decision parks has passed
  // also when it was reported early.
  verdict_t                        line_rdata[2];
  logic     [$bits(verdict_t)-1:0] line_rbits[2];
  logic     [        SlotBits-1:0] head_slot;

  assign head_slot = head_q[pick_channel_q][SlotBits-1:0];

  for (genvar l = 0; l < 2; l++) begin : g_verdicts
    verdict_t wdata;

    always_comb begin
      wdata = port_i[l];
      wdata.msg_count = '0;
    end

    bfh_ram_1r1w #(
        .Words(Cfg.HoldPackets),
        .Width($bits(verdict_t))
    ) u_verdicts (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (port_ready_o[l]),
        .waddr_i(port_entry[l][SlotBits-1:0]),
        .wdata_i(wdata),
        .re_i   (pick_valid_q),
        .raddr_i(head_slot),
        .rdata_o(line_rbits[l])
    );

    assign line_rdata[l] = verdict_t'(line_rbits[l]);
  end

  always_comb begin
    cand_o = line_rdata[cand_entry_o[EntryBits-1]];
    cand_o.pass = passed_q[cand_entry_o];
  end

  assign cand_free_o = discard_q[cand_channel_q] != '0;
  assign cand_claim_o = cand_claim_q;
  assign cand_req_o = cand_valid_q && pickable[cand_channel_q] &&
      head_q[cand_channel_q] == cand_entry_o &&
      !(s1_verdict_i && s1_head_i && s1_channel_i == cand_channel_q);

  assign evict_req_o = |wait_gap_q;

  // LIST UPDATES
  // Each cycle a list takes at most one verdict: two ports never move
  // verdicts of one channel in one cycle, and a port does not move one of the
  // channel being decided.
  logic s1_pop;
  logic s1_keep_port;

  assign s1_pop = s1_verdict_i && s1_head_i && !keep_i;
  assign s1_keep_port = s1_verdict_i && s1_port_i && keep_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      listed_entry_q <= '0;
      wait_gap_q     <= '0;
      wait_slot_q    <= '0;
      wait_short_q   <= '0;
      for (int c = 0; c < Channels; c++) begin
        head_q[c]    <= '0;
        tail_q[c]    <= '0;
        count_q[c]   <= '0;
        discard_q[c] <= '0;
      end
    end else begin
      // verdicts entering a list at its tail
      if (pair) begin
        logic [ChanBits-1:0] c;
        c = port_i[0].channel;
        listed_entry_q[port_entry[0]] <= 1'b1;
        listed_entry_q[port_entry[1]] <= 1'b1;
        if (count_q[c] == '0) head_q[c] <= port_entry[older];
        tail_q[c]  <= port_entry[!older];
        count_q[c] <= count_q[c] + CountBits'(2);
      end else begin
        for (int l = 0; l < 2; l++) begin
          if (port_move[l]) begin
            logic [ChanBits-1:0] c;
            c = port_i[l].channel;
            listed_entry_q[port_entry[l]] <= 1'b1;
            if (count_q[c] == '0) head_q[c] <= port_entry[l];
            tail_q[c]  <= port_entry[l];
            count_q[c] <= count_q[c] + 1'b1;
          end
        end
      end

      // the decided verdict leaves its list, or stays to wait again
      if (s1_pop) begin
        listed_entry_q[s1_entry_i] <= 1'b0;
        head_q[s1_channel_i]       <= link_q[head_q[s1_channel_i]];
        count_q[s1_channel_i]      <= count_q[s1_channel_i] - 1'b1;
        if (discard_q[s1_channel_i] != '0) begin
          discard_q[s1_channel_i] <= discard_q[s1_channel_i] - 1'b1;
        end
      end
      if (s1_keep_port) begin
        listed_entry_q[s1_entry_i] <= 1'b1;
        head_q[s1_channel_i]       <= s1_entry_i;
        tail_q[s1_channel_i]       <= s1_entry_i;
        count_q[s1_channel_i]      <= CountBits'(1);
      end
      if (s1_verdict_i && (s1_head_i || s1_port_i)) begin
        wait_gap_q[s1_channel_i]   <= keep_i && keep_gap_i;
        wait_slot_q[s1_channel_i]  <= keep_i && !keep_gap_i;
        wait_short_q[s1_channel_i] <= keep_i && keep_short_i;
      end

      // a flush discards what its channel has parked
      if (flush_i) begin
        discard_q[flush_channel_i] <= count_q[flush_channel_i];
        wait_gap_q[flush_channel_i] <= 1'b0;
        wait_slot_q[flush_channel_i] <= 1'b0;
        wait_short_q[flush_channel_i] <= 1'b0;
      end
    end
  end

  // Pass bits and links hold no control state and are written only with an
  // entry, the pass bit at every verdict a port hands over.
  always_ff @(posedge clk_i) begin
    for (int l = 0; l < 2; l++) begin
      if (port_ready_o[l]) passed_q[port_entry[l]] <= port_i[l].pass;
      if (port_move[l] && !(pair && l != int'(older)) && count_q[port_i[l].channel] != '0) begin
        link_q[tail_q[port_i[l].channel]] <= port_entry[l];
      end
    end
    if (pair) link_q[port_entry[older]] <= port_entry[!older];
    // A verdict parked at its decision has passed, also when it was reported early.
    if (s1_keep_port) passed_q[s1_entry_i] <= 1'b1;
  end

  // The head in the decision stage is no longer reported, so its bit falls a
  // cycle ahead of its disposition and the verdict buffer can load the
  // packet meanwhile. A head that waits again is reported from the next
  // cycle, after one cycle in which a load of it may start.
  always_comb begin
    parked_o = listed_entry_q;
    if (s1_verdict_i && s1_head_i) parked_o[s1_entry_i] = 1'b0;
  end

  assign waiting_o = wait_slot_q;
  assign short_wait_o = |wait_short_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar l = 0; l < 2; l++) begin : g_check
    assert property (@(posedge clk_i) disable iff (!rst_ni) port_move[l] |->
                     !listed_entry_q[port_entry[l]])
    else $error("bfh_seq_park: line %0d parked a verdict in a slot that is parked", l);
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(port_move[l] && port_granted[l]))
    else $error("bfh_seq_park: line %0d verdict both granted and parked", l);
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni) pair |-> older == !a_first)
  else $error("bfh_seq_park: the younger of two verdicts of one channel parked first");
  for (genvar l = 0; l < 2; l++) begin : g_order
    assert property (@(posedge clk_i) disable iff (!rst_ni) !pending_q[l][PendBits-1] ||
                     pending_q[l] == '1)
    else $error("bfh_seq_park: line %0d took a verdict that was not verified", l);
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   s1_keep_port |-> count_q[s1_channel_i] == '0)
  else $error("bfh_seq_park: verdict parked at its decision behind others of its channel");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   s1_verdict_i && s1_head_i |-> count_q[s1_channel_i] != '0 &&
                   head_q[s1_channel_i] == s1_entry_i)
  else $error("bfh_seq_park: decided verdict is not its list's head");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (port_move[0] || port_move[1]) && s1_verdict_i |->
                   !(port_move[0] && port_i[0].channel == s1_channel_i) &&
                   !(port_move[1] && port_i[1].channel == s1_channel_i))
  else $error("bfh_seq_park: list took a verdict while its head was decided");
  for (genvar c = 0; c < Channels; c++) begin : g_list
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     count_q[c] != '0 |-> listed_entry_q[head_q[c]] && listed_entry_q[tail_q[c]])
    else $error("bfh_seq_park: list of channel %0d ends on an entry off its list", c);
    assert property (@(posedge clk_i) disable iff (!rst_ni) discard_q[c] <= count_q[c])
    else $error("bfh_seq_park: channel %0d discards more than it has parked", c);
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   cand_req_o |-> listed_entry_q[cand_entry_o])
  else $error("bfh_seq_park: candidate off its list");
  assert property (@(posedge clk_i) disable iff (!rst_ni) (wait_short_q & ~wait_slot_q) == '0)
  else $error("bfh_seq_park: head waits for the short register but not for the slot");
`endif

endmodule

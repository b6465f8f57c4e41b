// Release slot of the sequencing pipeline: the running release, one-step releases beside it, deferred loss releases and their order.
module bfh_seq_release #(
    parameter bfh_pkg::bfh_cfg_t Cfg      = bfh_pkg::BfhCfgEnc,
    // Follow-up step of bfh_seq_arb, with valid, channel and beside fields
    parameter type               follow_t = logic
) (
    input logic clk_i,
    input logic rst_ni,
    // decision stage
    input logic s1_valid_i,
    input bfh_seq_pkg::event_e s1_kind_i,
    input logic [$clog2(Cfg.Channels)-1:0] s1_channel_i,
    input bfh_seq_pkg::class_e s1_cls_i,
    input bfh_seq_pkg::follow_e s1_follow_i,  // kind of a follow-up step
    input logic s1_discard_i,
    input logic s2_gap_i,  // gap operation of the last decision in flight
    input logic [$clog2(Cfg.Channels)-1:0] s2_channel_i,
    input logic defer_i,  // the decision defers a loss release
    input logic claim_i,  // the decision parks a verdict for the slot
    input logic [Cfg.Channels-1:0] waiting_i,  // parked head waits for the slot
    // follow-up steps that the decision leaves
    input follow_t step_i,
    input logic step_beside_i,  // the step goes to the short register
    // park's candidate
    input logic cand_req_i,
    input logic cand_claim_i,  // picked for the slot
    // grants of this cycle
    input bfh_seq_pkg::src_e grant_i,
    input logic granted_i,
    output logic [Cfg.Channels-1:0] releasing_o,
    output logic slot_busy_o,  // not free for the decision's channel
    output logic [Cfg.Channels-1:0] channel_busy_o,  // not free for the channel
    output logic s1_changes_o,  // may change its channel's state
    output logic s1_may_follow_o,  // may leave a follow-up step
    output logic claim_valid_o,  // a parked head's claim is at the front
    output logic start_valid_o,
    output logic [$clog2(Cfg.Channels)-1:0] start_channel_o,
    // steps offered to the select, and the one the read stage takes
    output logic follow_valid_o,
    output logic [$clog2(Cfg.Channels)-1:0] follow_channel_o,
    output logic short_park_o,  // short step on the park's source
    output logic [$clog2(Cfg.Channels)-1:0] short_channel_o,
    output logic short_first_o,  // in the cycle after its starter's decision
    output logic short_free_o,  // the short register can take a step
    output follow_t read_step_o,
    output bfh_seq_pkg::src_e read_grant_o
);

  import bfh_seq_pkg::*;

  localparam int unsigned Channels = Cfg.Channels;
  localparam int unsigned ChanBits = $clog2(Channels);

  // RUNNING RELEASE
  // One release of several steps runs at a time, from the follow-up
  // register. A channel is releasing while its follow-up step waits or is
  // decided, while its one-step release waits in the short register, and
  // while its loss release is deferred.
  follow_t                follow_q;
  follow_t                short_q;
  logic                   short_first_q;
  logic    [Channels-1:0] deferred_q;
  logic                   s1_step;  // the decision stage holds a release step
  logic                   running;  // a step of the follow-up register may follow
  logic                   start_i;  // a deferred loss start is granted

  assign s1_step = s1_valid_i && (s1_kind_i == EV_FOLLOW || s1_kind_i == EV_DEFER);
  assign s1_changes_o = s1_valid_i && !(s1_kind_i == EV_VERDICT && (s1_discard_i || counter_only(
      s1_cls_i
  )));
  assign s1_may_follow_o = s1_valid_i && ((s1_step && !(s1_kind_i == EV_FOLLOW &&
      s1_follow_i == FOLLOW_RUN)) || s1_kind_i == EV_GAP || s1_kind_i == EV_EXHAUST ||
      (s1_kind_i == EV_VERDICT && s1_cls_i inside {CLS_SYNC, CLS_IN_ORDER, CLS_RESET}));
  assign running = follow_q.valid || (s1_step && s1_may_follow_o);

  always_comb begin
    for (int c = 0; c < Channels; c++) begin
      releasing_o[c] = deferred_q[c] || (follow_q.valid && follow_q.channel == ChanBits'(c)) ||
          (short_q.valid && short_q.channel == ChanBits'(c)) ||
          (s1_step && s1_channel_i == ChanBits'(c));
    end
  end

  // WAITING STARTERS
  // Deferred loss releases and parked heads that wait for the slot take it
  // in the order in which they first asked, so a starter waits for the
  // releases of at most the other channels. A channel is queued once. While
  // the head is a parked verdict's claim, the slot is kept free for its
  // channel alone. An entry whose flags a flush or a decision has cleared
  // leaves the queue when it reaches the head.
  logic [          Channels-1:0] queued_q;
  logic                          head_valid;
  logic [          ChanBits-1:0] head;
  logic                          push;
  logic                          pop;
  logic                          push_ready;
  logic                          head_short;  // the head's channel has a short step waiting
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(Channels+1)-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign head_short = short_q.valid && short_q.channel == head;
  assign push = s1_valid_i && (defer_i || claim_i) &&
      (!queued_q[s1_channel_i] || (pop && head == s1_channel_i));
  assign pop = head_valid && !waiting_i[head] && (!deferred_q[head] || start_i);
  assign start_valid_o = head_valid && deferred_q[head] && !s1_may_follow_o && !head_short;
  assign start_channel_o = head;
  assign claim_valid_o = head_valid && waiting_i[head] && !deferred_q[head];

  // The slot is taken for a channel while a step of the follow-up register
  // waits or may follow from the decision stage, which keeps the kept head's
  // pick until its decision can find the slot free.
  always_comb begin
    for (int c = 0; c < Channels; c++) begin
      channel_busy_o[c] = running || (head_valid && !(head == ChanBits'(c) && !deferred_q[head]));
    end
  end
  assign slot_busy_o = follow_q.valid || (head_valid && !(head == s1_channel_i &&
      !deferred_q[head])) || (short_q.valid && short_q.channel == s1_channel_i);

  bfh_fifo #(
      .T    (logic [ChanBits-1:0]),
      .Depth(Channels)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (push),
      .in_ready_o (push_ready),
      .in_data_i  (s1_channel_i),
      .out_valid_o(head_valid),
      .out_ready_i(pop),
      .out_data_o (head),
      .count_o    (queue_count)
  );

  // SHORT STEP
  // A one-step release whose slot is taken leaves its step here. The step
  // goes as a follow-up step while the slot is free for its channel, and on
  // the park's source otherwise, ahead of the candidate unless that is the
  // kept head or has waited behind a short step. In the cycle after its
  // starter it ignores its channel's busy flag, which is its starter's.
  logic short_busy;
  logic short_follow;
  logic short_last_q;  // the park's source last went to a short step
  logic short_taken;

  assign start_i = granted_i && grant_i == SRC_DEFER;
  assign short_busy = (s1_changes_o && s1_channel_i == short_q.channel) ||
      (s2_gap_i && s2_channel_i == short_q.channel);
  assign short_follow = short_q.valid && !running &&
      (!head_valid || head == short_q.channel) && (short_first_q || !short_busy);
  assign short_park_o = short_q.valid && !short_follow &&
      !(cand_req_i && (cand_claim_i || short_last_q)) && (short_first_q || !short_busy);
  assign short_first_o = short_first_q;
  assign short_channel_o = short_q.channel;
  assign short_free_o = !short_q.valid;
  assign follow_valid_o = follow_q.valid || short_follow;
  assign follow_channel_o = follow_q.valid ? follow_q.channel : short_q.channel;
  assign read_step_o = follow_q.valid ? follow_q : short_q;
  assign read_grant_o = (grant_i == SRC_PARK && short_park_o) ? SRC_FOLLOW : grant_i;
  assign short_taken = granted_i && read_grant_o == SRC_FOLLOW && !follow_q.valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      follow_q      <= '0;
      short_q       <= '0;
      short_first_q <= 1'b0;
      short_last_q  <= 1'b0;
    end else begin
      follow_q      <= step_beside_i ? '0 : step_i;
      short_first_q <= step_beside_i;
      if (granted_i && grant_i == SRC_PARK) short_last_q <= short_park_o;
      if (step_beside_i) begin
        short_q <= step_i;
      end else if (short_taken || (s1_valid_i && s1_kind_i == EV_FLUSH &&
                                   s1_channel_i == short_q.channel)) begin
        short_q.valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      deferred_q <= '0;
      queued_q   <= '0;
    end else begin
      if (pop) queued_q[head] <= 1'b0;
      if (push) queued_q[s1_channel_i] <= 1'b1;
      if (start_i) deferred_q[head] <= 1'b0;
      if (s1_valid_i && s1_kind_i == EV_FLUSH) deferred_q[s1_channel_i] <= 1'b0;
      if (s1_valid_i && defer_i) deferred_q[s1_channel_i] <= 1'b1;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> push_ready)
  else $error("bfh_seq_release: deferred loss queue full");
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> start_valid_o)
  else $error("bfh_seq_release: deferred loss started without a request");
  for (genvar c = 0; c < Channels; c++) begin : g_deferred
    assert property (@(posedge clk_i) disable iff (!rst_ni) deferred_q[c] |-> queued_q[c])
    else $error("bfh_seq_release: deferred loss of channel %0d not queued", c);
    assert property (@(posedge clk_i) disable iff (!rst_ni) waiting_i[c] |-> queued_q[c])
    else $error("bfh_seq_release: parked head of channel %0d waits for the slot unqueued", c);
  end

  // Steps: one of each register at a time, and a short step only beside a
  // taken slot
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   step_i.valid && !step_beside_i |-> !follow_q.valid)
  else $error("bfh_seq_release: follow-up step left while one waits");
  assert property (@(posedge clk_i) disable iff (!rst_ni) step_beside_i |-> !short_q.valid &&
                   step_i.valid && step_i.beside)
  else $error("bfh_seq_release: short step left while one waits");
  assert property (@(posedge clk_i) disable iff (!rst_ni) short_taken |-> short_q.valid)
  else $error("bfh_seq_release: short step taken from an empty register");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   granted_i && grant_i == SRC_PARK && short_park_o |-> !follow_q.valid)
  else $error("bfh_seq_release: short step on the park's source beside a follow-up step");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   short_first_q |-> !(follow_q.valid && follow_q.channel == short_q.channel))
  else $error("bfh_seq_release: short step beside a release of its own channel");

  // A short step is granted within three turns of the park's source,
  // counting cycles in which its channel is not busy
  localparam int unsigned ShortWait = 3 * VerdictWait;
  int unsigned short_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      short_wait_q <= 0;
    end else if (!short_q.valid || short_taken || step_beside_i) begin
      short_wait_q <= 0;
    end else if (short_first_q || !short_busy) begin
      short_wait_q <= short_wait_q + 1;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   short_q.valid |-> short_wait_q <= ShortWait)
  else $error("bfh_seq_release: short step waited past %0d cycles", ShortWait);
`endif

endmodule

// Release slot of the sequencing pipeline: the running release, deferred loss releases and their order.
module bfh_seq_release #(
    parameter bfh_pkg::bfh_cfg_t Cfg = bfh_pkg::BfhCfgEnc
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
    input logic defer_i,  // the decision defers a loss release
    input logic claim_i,  // the decision parks a verdict for the slot
    input logic [Cfg.Channels-1:0] waiting_i,  // parked head waits for the slot
    // follow-up step waiting for its grant
    input logic follow_valid_i,
    input logic [$clog2(Cfg.Channels)-1:0] follow_channel_i,
    // a deferred loss start is granted
    input logic start_i,
    output logic [Cfg.Channels-1:0] releasing_o,
    output logic slot_busy_o,  // not free for the decision's channel
    output logic [Cfg.Channels-1:0] channel_busy_o,  // not free for the channel
    output logic s1_changes_o,  // may change its channel's state
    output logic s1_may_follow_o,  // may leave a follow-up step
    output logic claim_valid_o,  // a parked head's claim is at the front
    output logic start_valid_o,
    output logic [$clog2(Cfg.Channels)-1:0] start_channel_o
);

  import bfh_seq_pkg::*;

  localparam int unsigned Channels = Cfg.Channels;
  localparam int unsigned ChanBits = $clog2(Channels);

  // RUNNING RELEASE
  // One release runs at a time. A channel is releasing while its follow-up
  // step waits or is decided, and while its loss release is deferred.
  logic [Channels-1:0] deferred_q;
  logic                s1_step;  // the decision stage holds a release step

  assign s1_step = s1_valid_i && (s1_kind_i == EV_FOLLOW || s1_kind_i == EV_DEFER);
  assign s1_changes_o = s1_valid_i && !(s1_kind_i == EV_VERDICT && (s1_discard_i || counter_only(
      s1_cls_i
  )));
  assign s1_may_follow_o = s1_valid_i && ((s1_step && !(s1_kind_i == EV_FOLLOW &&
      s1_follow_i == FOLLOW_RUN)) || s1_kind_i == EV_GAP || s1_kind_i == EV_EXHAUST ||
      (s1_kind_i == EV_VERDICT && s1_cls_i inside {CLS_SYNC, CLS_IN_ORDER, CLS_RESET}));

  always_comb begin
    for (int c = 0; c < Channels; c++) begin
      releasing_o[c] = deferred_q[c] || (follow_valid_i && follow_channel_i == ChanBits'(c)) ||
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
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(Channels+1)-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign push = s1_valid_i && (defer_i || claim_i) &&
      (!queued_q[s1_channel_i] || (pop && head == s1_channel_i));
  assign pop = head_valid && !waiting_i[head] && (!deferred_q[head] || start_i);
  assign start_valid_o = head_valid && deferred_q[head] && !s1_may_follow_o;
  assign start_channel_o = head;
  assign claim_valid_o = head_valid && waiting_i[head] && !deferred_q[head];

  always_comb begin
    for (int c = 0; c < Channels; c++) begin
      channel_busy_o[c] = follow_valid_i ||
          (head_valid && !(head == ChanBits'(c) && !deferred_q[head]));
    end
  end
  assign slot_busy_o = channel_busy_o[s1_channel_i];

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
`endif

endmodule

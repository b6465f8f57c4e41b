// Proof top of the gap timers: gap_mgr with a free operation stream that keeps to its rules.
module bfh_gap_fv
  import bfh_small_pkg::*;
(
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input logic            [bfh_pkg::TimeW-1:0] time_i,
    input bfh_regs_t                            regs_i,
    input logic            [  Cfg.Channels-1:0] stale_a_i,
    input logic            [  Cfg.Channels-1:0] stale_b_i,
    input gap_lookup_t                          lookup_i,
    input logic                                 lookup_by_index_i,
    input logic            [       GapIdxW-1:0] lookup_index_i,
    input logic            [       GapIdxW-1:0] read_index_i,
    input logic                                 op_valid_i,
    input gap_op_t                              op_i,
    input logic            [       GapIdxW-1:0] op_link_i,
    input logic                                 evict_req_i,
    input logic                                 evt_ready_i,
    input logic                                 req_ready_i
);

  import bfh_pkg::TimeW;
  import bfh_pkg::DeadlineW;
  import bfh_pkg::GAP_FREE;
  import bfh_pkg::GAP_OP_OPEN;
  import bfh_pkg::GAP_OP_LO;
  import bfh_pkg::GAP_OP_HI;
  import bfh_pkg::GAP_OP_SPLIT;
  import bfh_pkg::GAP_OP_CLOSE;
  import bfh_pkg::GAP_OP_LOST;
  import bfh_pkg::GAP_OP_FLUSH;

  localparam int unsigned Channels = Cfg.Channels;
  localparam int unsigned Entries = Cfg.GapEntries;
  localparam int unsigned AgeBits = 6;
  // Timer registers of the progress proof
  localparam int unsigned PeerWaitMax = 2;
  localparam int unsigned IntervalMax = 2;
  localparam int unsigned LimitMax = 2;
  localparam int unsigned TimeStepMax = 4;
  // Cycles beyond the timer bound, per timer step (each retry and the loss).
  // A step takes two cycles, one for the due flag and one for the update,
  // and the peer wait is added a cycle after the open. A part made by a split
  // starts with its due flag clear, so it steps a cycle after its parent.
  // Splits of the newest part in consecutive cycles add up, each holding an
  // entry, so one step can slip by up to Entries - 1 cycles.
  localparam int unsigned StepSlack = 2 + (Entries - 1);

  // DESIGN
  gap_hit_t     hit;
  logic [GenW-1:0] hit_gen;
  logic [ChanW-1:0] hit_channel;
  logic         hit_next_valid;
  logic [GapIdxW-1:0] hit_next;
  gap_hit_t     read;
  logic         free_valid;
  logic [GapIdxW-1:0] free_index;
  logic         evt_valid;
  gap_evt_t     evt;
  logic         gap_full;
  logic         req_valid;
  retx_req_t    req;
  logic         cancel_valid;
  retx_cancel_t cancel;

  bfh_gap_mgr #(
      .Cfg     (Cfg),
      .regs_t  (bfh_regs_t),
      .lookup_t(gap_lookup_t),
      .hit_t   (gap_hit_t),
      .op_t    (gap_op_t),
      .evt_t   (gap_evt_t),
      .req_t   (retx_req_t),
      .cancel_t(retx_cancel_t)
  ) u_gap (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .time_i           (time_i),
      .regs_i           (regs_i),
      .line_stale_i     ({stale_b_i, stale_a_i}),
      .lookup_i         (lookup_i),
      .lookup_by_index_i(lookup_by_index_i),
      .lookup_index_i   (lookup_index_i),
      .hit_o            (hit),
      .hit_gen_o        (hit_gen),
      .hit_channel_o    (hit_channel),
      .hit_next_valid_o (hit_next_valid),
      .hit_next_index_o (hit_next),
      .read_index_i     (read_index_i),
      .read_o           (read),
      .op_valid_i       (op_valid_i),
      .op_i             (op_i),
      .op_link_i        (op_link_i),
      .free_valid_o     (free_valid),
      .free_index_o     (free_index),
      .evict_req_i      (evict_req_i),
      .evt_valid_o      (evt_valid),
      .evt_ready_i      (evt_ready_i),
      .evt_o            (evt),
      .gap_full_o       (gap_full),
      .req_valid_o      (req_valid),
      .req_ready_i      (req_ready_i),
      .req_o            (req),
      .cancel_valid_o   (cancel_valid),
      .cancel_o         (cancel)
  );

  // ENVIRONMENT
  logic              started_q = 1'b0;
  bfh_regs_t         regs_q;
  logic [TimeW-1:0]  time_q;
  logic [DeadlineW-1:0] time_step;
  logic              on_entry;
  logic              alloc;
  logic              free_valid_q;
  logic [GapIdxW-1:0] free_index_q;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    regs_q    <= regs_i;
    time_q    <= time_i;
    free_valid_q <= free_valid;
    free_index_q <= free_index;
  end

  // gap_mgr reads only the low word of the time
  assign time_step = time_i[DeadlineW-1:0] - time_q[DeadlineW-1:0];
  assign on_entry = op_i.op == GAP_OP_LO || op_i.op == GAP_OP_HI || op_i.op == GAP_OP_CLOSE ||
      op_i.op == GAP_OP_LOST;
  assign alloc = op_i.op == GAP_OP_OPEN || op_i.op == GAP_OP_SPLIT;

  always @(posedge clk_i) begin
    // One reset at the start, so every state is reached from reset.
    if (started_q) begin
      assume (rst_ni);
    end else begin
      assume (!rst_ni);
    end

    // Operations keep to the rules seq_arb follows: a new entry is the one
    // offered in the decision cycle before, an update names a live entry of its channel, and an open
    // agrees with the channel's entries on whether it is the lowest.
    if (op_valid_i) begin
      assume (op_i.op <= GAP_OP_FLUSH);
      if (alloc) begin
        assume (free_valid_q && op_i.index == free_index_q);
      end
      if (on_entry) begin
        assume (u_gap.entry_q[op_i.index].state != GAP_FREE);
        assume (u_gap.entry_q[op_i.index].channel == op_i.channel);
      end
      if (op_i.op == GAP_OP_SPLIT) begin
        assume (u_gap.entry_q[op_link_i].state != GAP_FREE && op_link_i != op_i.index);
        assume (u_gap.entry_q[op_link_i].channel == op_i.channel);
      end
      if (op_i.op == GAP_OP_OPEN) begin
        assume ((|u_gap.last_vec) == !op_i.cell_none);
      end
    end

    // Registers are static, time advances by one to four units a cycle, and
    // the timers are small.
    if (started_q) begin
      assume (regs_i == regs_q);
      assume (time_step != '0 && time_step <= DeadlineW'(TimeStepMax));
    end
    assume (regs_i.peer_wait <= DeadlineW'(PeerWaitMax));
    assume (regs_i.retry_interval <= DeadlineW'(IntervalMax));
    assume (regs_i.retry_limit <= 4'(LimitMax));
  end

  // PROPERTIES
  bfh_pkg::gap_state_e [Entries-1:0] entry_state;
  logic [Entries-1:0][ChanW-1:0]      entry_channel;
  logic [Entries-1:0][SeqW-1:0]       entry_lo;
  logic [Entries-1:0][SeqW-1:0]       entry_hi;
  logic [Entries-1:0][GenW-1:0]       entry_gen;
  logic [Entries-1:0]                 entry_expired;
  logic [AgeBits-1:0]                 age_limit;

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      entry_state[i]   = u_gap.entry_q[i].state;
      entry_channel[i] = u_gap.entry_q[i].channel;
      entry_lo[i]      = u_gap.entry_q[i].lo;
      entry_hi[i]      = u_gap.entry_q[i].hi;
      entry_gen[i]     = u_gap.entry_q[i].gen;
      entry_expired[i] = u_gap.entry_q[i].expired;
    end
  end

  // P + I * (2^L - 1) time units, each at least one cycle, and the slack of
  // L + 1 timer steps
  assign age_limit = AgeBits'(regs_i.peer_wait) +
      AgeBits'(regs_i.retry_interval) * ((AgeBits'(1) << regs_i.retry_limit) - 1'b1) +
      AgeBits'(StepSlack) * (AgeBits'(regs_i.retry_limit) + 1'b1);

  bfh_seq_props #(
      .Cfg      (Cfg),
      .verdict_t(arb_verdict_t),
      .disp_t   (disp_t),
      .list_op_t(list_op_t),
      .gap_op_t (gap_op_t),
      .gap_evt_t(gap_evt_t),
      .Progress (1'b1),
      .AgeBits  (AgeBits)
  ) u_props (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .watch_channel_i ('0),
      .watch_seq_i     ('0),
      .disp_a_valid_i  (1'b0),
      .disp_a_i        ('0),
      .disp_b_valid_i  (1'b0),
      .disp_b_i        ('0),
      .list_op_valid_i (1'b0),
      .list_op_i       ('0),
      .gap_op_valid_i  (op_valid_i),
      .gap_op_i        (op_i),
      .gap_op_link_i   (op_link_i),
      .gap_evt_valid_i (1'b0),
      .gap_evt_ready_i (1'b0),
      .gap_evt_i       ('0),
      .decide_verdict_i('0),
      .decide_reset_i  (1'b0),
      .chan_synced_i   ('0),
      .chan_next_i     ('0),
      .chan_highest_i  ('0),
      .entry_state_i   (entry_state),
      .entry_channel_i (entry_channel),
      .entry_lo_i      (entry_lo),
      .entry_hi_i      (entry_hi),
      .entry_gen_i     (entry_gen),
      .entry_expired_i (entry_expired),
      .age_limit_i     (age_limit)
  );

endmodule

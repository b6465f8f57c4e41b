// Gap table with range lookup, neighbour links, wait and retry timers, loss and eviction events.
module bfh_gap_mgr #(
    parameter bfh_pkg::bfh_cfg_t Cfg      = bfh_pkg::BfhCfgEnc,
    parameter type               regs_t   = bfh_pkg::bfh_regs_t,
    parameter type               lookup_t = bfh_pkg::gap_lookup_t,
    parameter type               hit_t    = bfh_pkg::gap_hit_t,
    parameter type               op_t     = bfh_pkg::gap_op_t,
    parameter type               evt_t    = bfh_pkg::gap_evt_t,
    parameter type               req_t    = bfh_pkg::retx_req_t,
    parameter type               cancel_t = bfh_pkg::retx_cancel_t,
    parameter type               read_t   = bfh_pkg::retx_read_t,
    parameter type               range_t  = bfh_pkg::retx_range_t
) (
    input  logic                                                   clk_i,
    input  logic                                                   rst_ni,
    // Only the low 32 bits of time and the timer registers are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic    [        bfh_pkg::TimeW-1:0]                   time_i,
    input  regs_t                                                  regs_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic    [                       1:0][Cfg.Channels-1:0] line_stale_i,
    // lookup, with its hit registered for the next cycle
    input  lookup_t                                                lookup_i,
    input  logic                                                   lookup_by_index_i,
    input  logic    [$clog2(Cfg.GapEntries)-1:0]                   lookup_index_i,
    output hit_t                                                   hit_o,
    output logic    [         bfh_pkg::GenW-1:0]                   hit_gen_o,
    output logic    [  $clog2(Cfg.Channels)-1:0]                   hit_channel_o,
    output logic                                                   hit_next_valid_o,
    output logic    [$clog2(Cfg.GapEntries)-1:0]                   hit_next_index_o,
    input  logic    [$clog2(Cfg.GapEntries)-1:0]                   read_index_i,
    output hit_t                                                   read_o,
    // updates
    input  logic                                                   op_valid_i,
    input  op_t                                                    op_i,
    input  logic    [$clog2(Cfg.GapEntries)-1:0]                   op_link_i,
    output logic                                                   free_valid_o,
    output logic    [$clog2(Cfg.GapEntries)-1:0]                   free_index_o,
    input  logic                                                   evict_req_i,
    // channels whose deadline declarations wait, from a register of seq_arb
    input  logic    [          Cfg.Channels-1:0]                   gap_hold_i,
    // events
    output logic                                                   evt_valid_o,
    input  logic                                                   evt_ready_i,
    output evt_t                                                   evt_o,
    output logic                                                   gap_full_o,
    // retransmission
    output logic                                                   req_valid_o,
    input  logic                                                   req_ready_i,
    output req_t                                                   req_o,
    output logic                                                   cancel_valid_o,
    output cancel_t                                                cancel_o,
    // range read as a request's frame is built, answered in the next cycle
    input  logic                                                   range_valid_i,
    input  read_t                                                  range_req_i,
    output range_t                                                 range_o
);

  import bfh_pkg::*;

  localparam int unsigned Entries = Cfg.GapEntries;
  localparam int unsigned Channels = Cfg.Channels;
  localparam int unsigned IdxBits = $clog2(Entries);
  localparam int unsigned ChanBits = $clog2(Channels);
  localparam int unsigned SeqBits = Cfg.SeqWidth;
  localparam int unsigned CellBits = $clog2(Cfg.Cells);
  localparam int unsigned OffBits = (SeqBits < OffsetW) ? SeqBits : OffsetW;
  localparam int unsigned RetryBits = 4;
  localparam logic [DeadlineW-1:0] StepMax = {1'b0, {(DeadlineW - 1) {1'b1}}};

  typedef struct packed {
    gap_state_e           state;
    logic [ChanBits-1:0]  channel;
    logic [SeqBits-1:0]   lo;
    logic [SeqBits-1:0]   hi;
    logic [GenW-1:0]      gen;
    logic [DeadlineW-1:0] deadline;
    logic [DeadlineW-1:0] step;        // next retry interval
    logic [RetryBits-1:0] retries;     // retry deadlines passed
    logic                 expired;     // retry limit reached, loss reported
    logic                 wait_add;    // peer wait not yet in the deadline
    logic [CellBits-1:0]  ins;
    logic                 first;       // lowest entry of its channel
    logic                 prev_valid;
    logic [IdxBits-1:0]   prev;
    logic                 next_valid;
    logic [IdxBits-1:0]   next;
  } entry_t;

  entry_t                 entry_q       [Entries];
  entry_t                 entry_d       [Entries];
  logic   [  Entries-1:0] loss_pend_q;
  logic   [  Entries-1:0] loss_pend_d;
  logic   [  Entries-1:0] req_pend_q;
  logic   [  Entries-1:0] req_pend_d;
  logic   [  Entries-1:0] cancel_pend_q;
  logic   [  Entries-1:0] cancel_pend_d;
  logic   [  Entries-1:0] split_q;
  logic   [  Entries-1:0] split_d;
  logic   [  Entries-1:0] due_q;
  logic   [DeadlineW-1:0] now;

  assign now = time_i[DeadlineW-1:0];

  function automatic logic is_open(input gap_state_e state);
    return (state == GAP_WAIT_PEER) || (state == GAP_REQUESTED);
  endfunction

  // Deadlines are compared wrap-safe, so a deadline may lie up to 2^31 units ahead.
  function automatic logic reached(input logic [DeadlineW-1:0] time_now,
                                   input logic [DeadlineW-1:0] deadline);
    logic [DeadlineW-1:0] diff;
    diff = time_now - deadline;
    return !diff[DeadlineW-1];
  endfunction

  function automatic logic [DeadlineW-1:0] double_step(input logic [DeadlineW-1:0] step);
    if (step[DeadlineW-1:DeadlineW-2] != '0) return StepMax;
    return step << 1;
  endfunction

  // Sequence steps by one use a log-depth prefix of the carry, because
  // synthesis ripples a plain add of one through all the bits.
  function automatic logic [SeqBits-1:0] below_all(input logic [SeqBits-1:0] bits);
    logic [SeqBits-1:0] run;
    run = bits;
    for (int span = 1; span < SeqBits; span = span * 2) begin
      for (int i = SeqBits - 1; i >= span; i--) begin
        run[i] = run[i] & run[i-span];
      end
    end
    return {run[SeqBits-2:0], 1'b1};
  endfunction

  function automatic logic [SeqBits-1:0] seq_inc(input logic [SeqBits-1:0] seq);
    return seq ^ below_all(seq);
  endfunction

  function automatic logic [SeqBits-1:0] seq_dec(input logic [SeqBits-1:0] seq);
    return seq ^ below_all(~seq);
  endfunction

  // A gap is narrower than 2^OffBits, so when a step of one end carries out
  // of the offset bits, the upper bits become those of the other end. This
  // keeps the wide carry off the path from the op to the entry.
  localparam logic [SeqBits-1:0] UpperMask = ~SeqBits'((65'd1 << OffBits) - 1);

  function automatic logic [SeqBits-1:0] lo_step(input logic [SeqBits-1:0] lo,
                                                 input logic [SeqBits-1:0] hi);
    logic [OffBits-1:0] low;
    low = lo[OffBits-1:0] + 1'b1;
    return (((&lo[OffBits-1:0]) ? hi : lo) & UpperMask) | SeqBits'(low);
  endfunction

  function automatic logic [SeqBits-1:0] hi_step(input logic [SeqBits-1:0] lo,
                                                 input logic [SeqBits-1:0] hi);
    logic [OffBits-1:0] low;
    low = hi[OffBits-1:0] - 1'b1;
    return (((hi[OffBits-1:0] == '0) ? lo : hi) & UpperMask) | SeqBits'(low);
  endfunction

  // LOOKUP
  bfh_gap_lookup #(
      .Cfg     (Cfg),
      .entry_t (entry_t),
      .lookup_t(lookup_t),
      .hit_t   (hit_t)
  ) u_lookup (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .entry_i          (entry_q),
      .lookup_i         (lookup_i),
      .lookup_by_index_i(lookup_by_index_i),
      .lookup_index_i   (lookup_index_i),
      .hit_o            (hit_o),
      .hit_gen_o        (hit_gen_o),
      .hit_channel_o    (hit_channel_o),
      .hit_next_valid_o (hit_next_valid_o),
      .hit_next_index_o (hit_next_index_o),
      .read_index_i     (read_index_i),
      .read_o           (read_o)
  );

  // FREE ENTRY
  logic               op_alloc;
  logic [Entries-1:0] free_vec;

  assign op_alloc = op_valid_i && (op_i.op == GAP_OP_OPEN || op_i.op == GAP_OP_SPLIT);

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      free_vec[i] = (entry_q[i].state == GAP_FREE) && !cancel_pend_q[i];
    end
  end

  bfh_gap_free #(
      .Entries(Entries)
  ) u_free (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .free_i      (free_vec),
      .op_alloc_i  (op_alloc),
      .op_index_i  (op_i.index),
      .free_valid_o(free_valid_o),
      .free_index_o(free_index_o)
  );

  // TIMERS
  logic [Entries-1:0] kill_vec;
  logic [Entries-1:0] final_vec;
  logic [Entries-1:0] lose_vec;
  logic [Entries-1:0] step_vec;
  logic [Entries-1:0] hold_vec;
  logic [Entries-1:0] declare_vec;  // loss due, whether held or not

  // An entry whose deadline moves this cycle, by a step or by the peer wait,
  // is not due in the next one, as its compare still sees the old deadline.
  // The upper part of a split takes its parent's flag, so both parts step in
  // the same cycle.
  logic [Entries-1:0] due_next;
  logic               split_now;

  assign split_now = op_valid_i && (op_i.op == GAP_OP_SPLIT);

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      due_next[i] = is_open(entry_q[i].state) && !entry_q[i].expired &&
          reached(now, entry_q[i].deadline) && !step_vec[i] && !entry_q[i].wait_add;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      due_q <= '0;
    end else begin
      for (int i = 0; i < Entries; i++) begin
        due_q[i] <= (split_now && (op_i.index == IdxBits'(i))) ? due_next[op_link_i] : due_next[i];
      end
    end
  end

  // A fill or release of an entry in this cycle wins over its timer. The
  // timer step is applied regardless and the operation then overrides it,
  // which keeps the operation off the deadline adders. A close, loss or
  // flush clears every pending flag that the step sets.
  // A held declaration leaves the entry due, because its deadline stays
  // reached, so it is made in the first cycle the channel's hold is low.
  // Retry steps are not held.
  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      hold_vec[i] = gap_hold_i[entry_q[i].channel];
      kill_vec[i] = op_valid_i && ((((op_i.op == GAP_OP_CLOSE) || (op_i.op == GAP_OP_LOST)) &&
          (op_i.index == IdxBits'(i))) || ((op_i.op == GAP_OP_FLUSH) &&
          (op_i.channel == entry_q[i].channel)));
      final_vec[i] = ((entry_q[i].state == GAP_WAIT_PEER) && (regs_i.retry_limit == '0)) ||
          ((entry_q[i].state == GAP_REQUESTED) && (entry_q[i].retries >= regs_i.retry_limit));
      declare_vec[i] = due_q[i] && is_open(entry_q[i].state) && !entry_q[i].expired && final_vec[i];
      lose_vec[i] = declare_vec[i] && !hold_vec[i];
      step_vec[i] = due_q[i] && is_open(entry_q[i].state) && !entry_q[i].expired && !final_vec[i];
    end
  end

  // REQUESTS AND CANCELS
  logic               pend_clear;
  logic [IdxBits-1:0] pend_clear_index;
  logic               req_issue;
  logic               cancel_take;
  logic [IdxBits-1:0] cancel_index;

  bfh_gap_req #(
      .Cfg     (Cfg),
      .entry_t (entry_t),
      .req_t   (req_t),
      .cancel_t(cancel_t),
      .read_t  (read_t),
      .range_t (range_t)
  ) u_req (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .entry_i           (entry_q),
      .req_pend_i        (req_pend_q),
      .split_i           (split_q),
      .cancel_pend_i     (cancel_pend_q),
      .kill_i            (kill_vec),
      .pend_clear_o      (pend_clear),
      .pend_clear_index_o(pend_clear_index),
      .issue_o           (req_issue),
      .cancel_take_o     (cancel_take),
      .cancel_index_o    (cancel_index),
      .req_valid_o       (req_valid_o),
      .req_ready_i       (req_ready_i),
      .req_o             (req_o),
      .cancel_valid_o    (cancel_valid_o),
      .cancel_o          (cancel_o),
      .range_valid_i     (range_valid_i),
      .range_req_i       (range_req_i),
      .range_o           (range_o)
  );

  // EVENTS
  logic               loss_take;
  logic [IdxBits-1:0] loss_index;

  bfh_gap_evt #(
      .Cfg    (Cfg),
      .entry_t(entry_t),
      .op_t   (op_t),
      .evt_t  (evt_t)
  ) u_evt (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .entry_i     (entry_q),
      .op_i        (op_i),
      .op_valid_i  (op_valid_i),
      .loss_pend_i (loss_pend_q),
      .free_valid_i(free_valid_o),
      .evict_req_i (evict_req_i),
      .loss_take_o (loss_take),
      .loss_index_o(loss_index),
      .evt_valid_o (evt_valid_o),
      .evt_ready_i (evt_ready_i),
      .evt_o       (evt_o),
      .gap_full_o  (gap_full_o)
  );

  // ENTRY UPDATE
  // The timer service is applied first and an operation from seq_arb on top,
  // so a close or loss in the same cycle always wins.
  logic [  Entries-1:0] last_vec;
  logic [  IdxBits-1:0] last_index;
  logic                 peer_stale;
  logic [DeadlineW-1:0] now_q;
  logic [DeadlineW-1:0] peer_wait_q;
  logic [DeadlineW-1:0] wait_deadline_q;  // time plus peer wait, two cycles old

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      last_vec[i] = (entry_q[i].state != GAP_FREE) && (entry_q[i].channel == op_i.channel) &&
          !entry_q[i].next_valid;
    end
  end

  // A channel's entries form one chain, so at most one entry is its last.
  // The index is encoded from the one-hot vector rather than by priority.
  always_comb begin
    last_index = '0;
    for (int i = 0; i < Entries; i++) begin
      if (last_vec[i]) last_index = last_index | IdxBits'(i);
    end
  end

  assign peer_stale = line_stale_i[(op_i.line==LINE_B)?0 : 1][op_i.channel];

  // The sum is formed from registers, so no adder hangs on the time input.
  // The deadline then counts from the time of the cycle before the open,
  // which makes the peer wait end up to one cycle's worth of time early.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q           <= '0;
      peer_wait_q     <= '0;
      wait_deadline_q <= '0;
    end else begin
      now_q           <= now;
      peer_wait_q     <= regs_i.peer_wait;
      wait_deadline_q <= now_q + peer_wait_q;
    end
  end

  always_comb begin
    logic [IdxBits-1:0] target;
    logic [IdxBits-1:0] parent;
    entry_d       = entry_q;
    loss_pend_d   = loss_pend_q;
    req_pend_d    = req_pend_q;
    cancel_pend_d = cancel_pend_q;
    split_d       = split_q;
    target        = op_i.index;
    parent        = op_link_i;

    // timers
    // Retry deadlines follow the previous deadline, not the time of the
    // request, so a request held up by retx_if does not delay the loss.
    // A new entry takes the time as its deadline, and the peer wait is
    // added one cycle later from a register unless the peer is stale. The
    // sum is registered before it fans out to every entry.
    for (int i = 0; i < Entries; i++) begin
      if (entry_q[i].wait_add) begin
        entry_d[i].deadline = wait_deadline_q;
        entry_d[i].wait_add = 1'b0;
      end
      if (lose_vec[i]) begin
        entry_d[i].expired = 1'b1;
        loss_pend_d[i]     = 1'b1;
        req_pend_d[i]      = 1'b0;
      end
      if (step_vec[i]) begin
        entry_d[i].state    = GAP_REQUESTED;
        entry_d[i].deadline = entry_q[i].deadline + entry_q[i].step;
        entry_d[i].step     = double_step(entry_q[i].step);
        entry_d[i].retries  = entry_q[i].retries + 1'b1;
        req_pend_d[i]       = 1'b1;
      end
    end
    if (pend_clear) begin
      req_pend_d[pend_clear_index] = 1'b0;
    end
    if (req_issue) begin
      split_d[pend_clear_index] = 1'b0;
    end
    if (loss_take) begin
      loss_pend_d[loss_index] = 1'b0;
    end
    if (cancel_take) begin
      cancel_pend_d[cancel_index] = 1'b0;
    end

    // operation
    if (op_valid_i) begin
      unique case (op_i.op)
        GAP_OP_OPEN: begin
          entry_d[target] = '{
              state: GAP_WAIT_PEER,
              channel: op_i.channel,
              lo: op_i.lo,
              hi: op_i.hi,
              gen: entry_q[target].gen + 1'b1,
              deadline: now,
              step: regs_i.retry_interval,
              retries: '0,
              expired: 1'b0,
              wait_add: !peer_stale,
              ins: op_i.handle,
              first: op_i.cell_none,
              prev_valid: !op_i.cell_none,
              prev: last_index,
              next_valid: 1'b0,
              next: '0
          };
          loss_pend_d[target] = 1'b0;
          req_pend_d[target] = 1'b0;
          split_d[target] = 1'b0;
          for (int i = 0; i < Entries; i++) begin
            if (last_vec[i] && !op_i.cell_none) begin
              entry_d[i].next_valid = 1'b1;
              entry_d[i].next       = target;
            end
          end
        end
        GAP_OP_LO: begin
          entry_d[target].lo  = lo_step(entry_q[target].lo, entry_q[target].hi);
          entry_d[target].ins = op_i.handle;
        end
        GAP_OP_HI: begin
          entry_d[target].hi = hi_step(entry_q[target].lo, entry_q[target].hi);
        end
        // The upper part keeps the parent's timers, so the split does not
        // extend the time until the range is declared lost. A request that
        // the parent has issued already covers the upper part, and its frame
        // runs to the request's end. The split is marked after the issue
        // clears the mark, because a request issued in this cycle read the
        // range before the split.
        GAP_OP_SPLIT: begin
          entry_d[target]            = entry_d[parent];
          entry_d[target].lo         = seq_inc(op_i.seq);
          entry_d[target].hi         = entry_q[parent].hi;
          entry_d[target].gen        = entry_q[target].gen + 1'b1;
          entry_d[target].ins        = op_i.handle;
          entry_d[target].first      = 1'b0;
          entry_d[target].prev_valid = 1'b1;
          entry_d[target].prev       = parent;
          entry_d[target].next_valid = entry_q[parent].next_valid;
          entry_d[target].next       = entry_q[parent].next;
          loss_pend_d[target]        = entry_d[parent].expired;
          req_pend_d[target]         = req_pend_d[parent];
          split_d[target]            = 1'b0;
          split_d[parent]            = 1'b1;
          entry_d[parent].hi         = seq_dec(op_i.seq);
          entry_d[parent].next_valid = 1'b1;
          entry_d[parent].next       = target;
          if (entry_q[parent].next_valid) begin
            entry_d[entry_q[parent].next].prev = target;
          end
        end
        GAP_OP_CLOSE: begin
          if (entry_q[target].state == GAP_REQUESTED) begin
            cancel_pend_d[target] = 1'b1;
          end
          entry_d[target].state = GAP_FREE;
          loss_pend_d[target]   = 1'b0;
          req_pend_d[target]    = 1'b0;
          if (entry_q[target].prev_valid) begin
            entry_d[entry_q[target].prev].next_valid = entry_q[target].next_valid;
            entry_d[entry_q[target].prev].next = entry_q[target].next;
          end
          if (entry_q[target].next_valid) begin
            entry_d[entry_q[target].next].prev_valid = entry_q[target].prev_valid;
            entry_d[entry_q[target].next].prev = entry_q[target].prev;
            entry_d[entry_q[target].next].first = !entry_q[target].prev_valid;
          end
        end
        GAP_OP_LOST: begin
          if (entry_q[target].state == GAP_REQUESTED) begin
            cancel_pend_d[target] = 1'b1;
          end
          entry_d[target].state   = GAP_LOST;
          entry_d[target].expired = 1'b0;
          loss_pend_d[target]     = 1'b0;
          req_pend_d[target]      = 1'b0;
        end
        GAP_OP_FLUSH: begin
          for (int i = 0; i < Entries; i++) begin
            if (entry_q[i].state != GAP_FREE && entry_q[i].channel == op_i.channel) begin
              if (entry_q[i].state == GAP_REQUESTED) begin
                cancel_pend_d[i] = 1'b1;
              end
              entry_d[i].state = GAP_FREE;
              loss_pend_d[i]   = 1'b0;
              req_pend_d[i]    = 1'b0;
            end
          end
        end
        default: begin
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loss_pend_q   <= '0;
      req_pend_q    <= '0;
      cancel_pend_q <= '0;
      split_q       <= '0;
      for (int i = 0; i < Entries; i++) begin
        entry_q[i] <= '{state: GAP_FREE, default: '0};
      end
    end else begin
      loss_pend_q   <= loss_pend_d;
      req_pend_q    <= req_pend_d;
      cancel_pend_q <= cancel_pend_d;
      split_q       <= split_d;
      for (int i = 0; i < Entries; i++) begin
        entry_q[i] <= entry_d[i];
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic op_on_entry;
  assign op_on_entry = op_valid_i && (op_i.op == GAP_OP_LO || op_i.op == GAP_OP_HI ||
      op_i.op == GAP_OP_CLOSE || op_i.op == GAP_OP_LOST);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   op_on_entry |-> entry_q[op_i.index].state != GAP_FREE)
  else $error("bfh_gap_mgr: operation on a free entry");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   op_alloc |-> entry_q[op_i.index].state == GAP_FREE)
  else $error("bfh_gap_mgr: allocation of an entry in use");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   op_valid_i && op_i.op == GAP_OP_SPLIT |->
                   entry_q[op_link_i].state != GAP_FREE && op_link_i != op_i.index)
  else $error("bfh_gap_mgr: split of a free entry");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   op_on_entry || (op_valid_i && op_i.op == GAP_OP_SPLIT) |->
                   entry_q[(op_i.op == GAP_OP_SPLIT) ? op_link_i : op_i.index].channel ==
                   op_i.channel)
  else $error("bfh_gap_mgr: operation names the wrong channel");
  logic               alloc_q;
  logic [IdxBits-1:0] alloc_index_q;
  logic [   GenW-1:0] alloc_gen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_q       <= 1'b0;
      alloc_index_q <= '0;
      alloc_gen_q   <= '0;
    end else begin
      alloc_q       <= op_alloc;
      alloc_index_q <= op_i.index;
      alloc_gen_q   <= entry_q[op_i.index].gen + 1'b1;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   alloc_q |-> entry_q[alloc_index_q].gen == alloc_gen_q)
  else $error("bfh_gap_mgr: generation not bumped at allocation");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   op_valid_i && op_i.op == GAP_OP_OPEN |-> (|last_vec) == !op_i.cell_none)
  else $error("bfh_gap_mgr: open disagrees on the channel's entries");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   free_valid_o |-> entry_q[free_index_o].state == GAP_FREE)
  else $error("bfh_gap_mgr: offered entry in use");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   op_valid_i && (op_i.op == GAP_OP_LO || op_i.op == GAP_OP_HI) |->
                   entry_q[op_i.index].lo != entry_q[op_i.index].hi &&
                   (SeqBits'(entry_q[op_i.index].hi - entry_q[op_i.index].lo) >> OffBits) == '0)
  else $error("bfh_gap_mgr: end of a one-sequence gap moved, or gap wider than the window");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   op_valid_i && op_i.op == GAP_OP_OPEN |-> $onehot0(
      last_vec
  ))
  else $error("bfh_gap_mgr: channel has two last entries");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({op_valid_i, gap_hold_i}))
  else $error("bfh_gap_mgr: unknown operation valid or hold");

  // Links stay consistent: a live entry's neighbours are live, on its channel.
  for (genvar i = 0; i < Entries; i++) begin : g_link
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     entry_q[i].state != GAP_FREE && entry_q[i].next_valid |->
                     entry_q[entry_q[i].next].state != GAP_FREE &&
                     entry_q[entry_q[i].next].prev_valid &&
                     entry_q[entry_q[i].next].prev == IdxBits'(i) &&
                     entry_q[entry_q[i].next].channel == entry_q[i].channel)
    else $error("bfh_gap_mgr: broken link at entry %0d", i);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     entry_q[i].state != GAP_FREE |-> entry_q[i].first == !entry_q[i].prev_valid)
    else $error("bfh_gap_mgr: first flag disagrees with links at entry %0d", i);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     declare_vec[i] && hold_vec[i] && !kill_vec[i] |=> due_q[i])
    else $error("bfh_gap_mgr: held declaration of entry %0d no longer due", i);
  end
`endif

endmodule

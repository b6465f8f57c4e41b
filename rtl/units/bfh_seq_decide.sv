// Decision stage of the sequencing pipeline: the outcome of one event from its registered stage record.
module bfh_seq_decide #(
    parameter bfh_pkg::bfh_cfg_t Cfg       = bfh_pkg::BfhCfgEnc,
    // Stage records of bfh_seq_arb, whose widths follow Cfg
    parameter type               stage_t   = logic,
    parameter type               state_t   = logic,
    parameter type               follow_t  = logic,
    parameter type               hit_t     = bfh_pkg::gap_hit_t,
    parameter type               disp_t    = bfh_pkg::disp_t,
    parameter type               list_op_t = bfh_pkg::list_op_t,
    parameter type               gap_op_t  = bfh_pkg::gap_op_t
) (
    // Clock and reset, read only by the checks
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk_i,
    input logic rst_ni,
    /* verilator lint_on UNUSEDSIGNAL */

    // The stage record and the neighbour entry are read only in part.
    /* verilator lint_off UNUSEDSIGNAL */
    input  stage_t                                stage_i,
    input  hit_t                                  read_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // entry found by the lookup of the read stage
    input  hit_t                                  hit_i,
    input  logic     [         bfh_pkg::GenW-1:0] hit_gen_i,
    input  logic     [  $clog2(Cfg.Channels)-1:0] hit_channel_i,
    input  logic                                  hit_next_valid_i,
    input  logic     [$clog2(Cfg.GapEntries)-1:0] hit_next_i,
    input  logic     [    bfh_pkg::DeadlineW-1:0] hold_end_i,
    input  logic     [       $clog2(Cfg.Cells):0] resv_i,
    input  logic                                  alloc_valid_i,
    input  logic     [     $clog2(Cfg.Cells)-1:0] alloc_handle_i,
    input  logic                                  free_valid_i,
    input  logic     [$clog2(Cfg.GapEntries)-1:0] free_index_i,
    input  logic                                  drain_idle_i,
    input  logic     [       $clog2(Cfg.Cells):0] seg_hit_i,
    input  logic     [       $clog2(Cfg.Cells):0] seg_next_i,
    input  logic                                  slot_busy_i,  // a release runs or a loss waits
    input  logic                                  short_free_i, // the short register takes a step
    output logic                                  park_o,
    output logic                                  park_gap_o,   // parked for a gap entry
    output logic                                  park_short_o, // parked, a one-step release
    output logic                                  defer_o,      // the channel's loss release waits
    output state_t                                state_o,
    output logic                                  state_we_o,
    output logic                                  disp_valid_o,
    output disp_t                                 disp_o,
    output logic                                  list_valid_o,
    output list_op_t                              list_o,
    output logic                                  gap_valid_o,
    output gap_op_t                               gap_o,
    output logic     [$clog2(Cfg.GapEntries)-1:0] link_o,
    output logic     [ bfh_pkg::ChanCounters-1:0] cnt_o,
    output logic     [   bfh_pkg::LineErrors-1:0] lerr_o,
    output logic                                  lost_o,
    output logic                                  full_o,
    output follow_t                               follow_o,
    output logic                                  store_o,
    output logic                                  drain_inc_o,
    output logic                                  seg_we_o,
    output logic     [$clog2(Cfg.GapEntries)-1:0] seg_index_o,
    output logic     [       $clog2(Cfg.Cells):0] seg_value_o,
    output logic                                  seen_valid_o
);

  import bfh_pkg::*;
  import bfh_seq_pkg::*;

  localparam int unsigned SeqBits = Cfg.SeqWidth;
  localparam int unsigned CellCntBits = $clog2(Cfg.Cells) + 1;
  localparam int unsigned OffBits = (SeqBits < OffsetW) ? SeqBits : OffsetW;

  // Increment as a parallel prefix of the trailing ones. Synthesis built a
  // ripple chain for a plain plus one, which missed the clock on the way to
  // the channel state.
  function automatic logic [SeqBits-1:0] plus_one(input logic [SeqBits-1:0] value);
    logic [SeqBits-1:0] ones;
    ones = value;
    for (int span = 1; span < SeqBits; span = span * 2) begin
      for (int i = SeqBits - 1; i >= span; i--) begin
        ones[i] = ones[i] & ones[i-span];
      end
    end
    return value ^ {ones[SeqBits-2:0], 1'b1};
  endfunction

  function automatic int unsigned win_counter(input line_e line);
    return (line == LINE_A) ? CNT_WIN_A : (line == LINE_B) ? CNT_WIN_B : CNT_WIN_R;
  endfunction

  logic                    store_ok;
  logic                    hit_open;
  logic                    at_lo;
  logic                    at_hi;
  logic                    evt_live;
  logic                    do_loss;
  logic  [CellCntBits-1:0] seg_succ;
  logic  [    SeqBits-1:0] hit_hi_next;
  logic  [    SeqBits-1:0] seq_next;
  logic  [    SeqBits-1:0] seq_prev;
  logic  [    SeqBits-1:0] high_next;
  logic  [    TicketW-1:0] ticket;
  line_e                   line;

  assign store_ok = (resv_i >= stage_i.cells) && alloc_valid_i;
  assign hit_open = hit_i.hit && (hit_i.state == GAP_WAIT_PEER || hit_i.state == GAP_REQUESTED);
  assign at_lo = stage_i.seq[OffBits-1:0] == hit_i.lo[OffBits-1:0];
  assign at_hi = stage_i.seq[OffBits-1:0] == hit_i.hi[OffBits-1:0];
  assign evt_live = hit_open && (hit_gen_i == stage_i.evt.gen) &&
      (hit_channel_i == stage_i.evt.channel);
  assign seg_succ = hit_next_valid_i ? seg_next_i : stage_i.state.above;
  assign hit_hi_next = plus_one(hit_i.hi);
  assign seq_next = plus_one(stage_i.seq);
  assign seq_prev = ~plus_one(~stage_i.seq);
  assign high_next = plus_one(stage_i.state.highest);
  assign ticket = stage_i.state.ticket;
  assign line = stage_i.verdict.line;

  // A verdict that needs a new gap entry while none is free waits in the
  // park, so gap events keep flowing and can free one. So does a verdict
  // that would start a release while another one runs or a loss waits,
  // unless its release has one step and the short register can take it.
  logic decide_verdict;
  logic drop_only;
  logic starts_release;
  logic one_step;
  logic beside;

  assign decide_verdict = stage_i.valid && stage_i.kind == EV_VERDICT;
  assign drop_only = stage_i.discard || counter_only(stage_i.cls);
  assign starts_release = store_ok && ((stage_i.cls == CLS_RESET) ||
      (!drain_idle_i && (stage_i.cls == CLS_SYNC ||
      (stage_i.cls == CLS_IN_ORDER && (hit_open || line != LINE_R)))));
  assign park_gap_o = decide_verdict && !drop_only && store_ok && !free_valid_i &&
      (((stage_i.cls == CLS_INSIDE) && hit_open && !at_lo && !at_hi) ||
      ((stage_i.cls == CLS_AHEAD) && stage_i.opens));
  assign one_step = starts_release && stage_i.cls != CLS_RESET;
  assign beside = decide_verdict && !drop_only && one_step && slot_busy_i && short_free_i;
  assign park_o = park_gap_o ||
      (decide_verdict && !drop_only && starts_release && slot_busy_i && !beside);
  assign park_short_o = park_o && !park_gap_o && one_step;

  always_comb begin
    state_o          = stage_i.state;
    state_we_o       = 1'b0;
    disp_valid_o     = 1'b0;
    disp_o           = '0;
    list_valid_o     = 1'b0;
    list_o           = '0;
    gap_valid_o      = 1'b0;
    gap_o            = '0;
    link_o           = '0;
    cnt_o            = '0;
    lerr_o           = '0;
    lost_o           = 1'b0;
    full_o           = 1'b0;
    follow_o         = '0;
    store_o          = 1'b0;
    drain_inc_o      = 1'b0;
    seg_we_o         = 1'b0;
    seg_index_o      = hit_i.index;
    seg_value_o      = '0;
    seen_valid_o     = 1'b0;
    defer_o          = 1'b0;
    do_loss          = 1'b0;

    list_o.channel   = stage_i.channel;
    list_o.handle    = alloc_handle_i;
    list_o.ticket    = ticket;
    gap_o.channel    = stage_i.channel;
    gap_o.index      = hit_i.index;
    gap_o.line       = line;
    follow_o.channel = stage_i.channel;
    follow_o.reset   = stage_i.follow.reset;
    follow_o.seq     = stage_i.follow.seq;
    follow_o.handle  = stage_i.follow.handle;
    follow_o.cells   = stage_i.follow.cells;

    if (stage_i.valid && !park_o) begin
      // Drops write no channel state, because their channel may be changing.
      state_we_o = !(decide_verdict && drop_only);
      unique case (stage_i.kind)

        // VERDICTS
        EV_VERDICT: if (stage_i.discard) begin
          disp_valid_o  = 1'b1;
          disp_o.action = DISP_DROP;
        end else begin
          disp_valid_o  = 1'b1;
          disp_o.action = DISP_DROP;
          seen_valid_o  = stage_i.verdict.pass && (line != LINE_R);
          unique case (stage_i.cls)
            CLS_FAIL: begin
              cnt_o[CNT_AUTH_FAIL]  = 1'b1;
              lerr_o[LERR_KEY_MISS] = stage_i.verdict.key_miss;
            end
            CLS_HOLDOFF, CLS_STALE: begin
              cnt_o[CNT_DUPLICATE] = 1'b1;
              lerr_o[LERR_STALE]   = 1'b1;
            end
            CLS_LATE: begin
              cnt_o[CNT_DUPLICATE]    = 1'b1;
              lerr_o[LERR_LATE_REPLY] = 1'b1;
            end
            CLS_DROP: begin
              cnt_o[CNT_DUPLICATE] = 1'b1;
            end
            CLS_SYNC: begin
              // Records released before a flush may still be leaving. The
              // packet then waits in the reorder and leaves after them, so
              // its line never waits for the channel's drain.
              if (drain_idle_i) begin
                disp_o.action   = DISP_DELIVER;
                disp_o.ticket   = ticket;
                state_o.ticket  = ticket + 1'b1;
                state_o.synced  = 1'b1;
                state_o.next    = seq_next;
                state_o.highest = stage_i.seq;
                state_o.gaps    = '0;
                state_o.held    = '0;
                state_o.above   = '0;
                cnt_o[win_counter(line)] = 1'b1;
              end else if (store_ok) begin
                store_o                  = 1'b1;
                disp_o.action            = DISP_STORE;
                disp_o.handle            = alloc_handle_i;
                list_valid_o             = 1'b1;
                list_o.op                = LIST_INSERT;
                list_o.at_head           = 1'b1;
                state_o.synced           = 1'b1;
                state_o.next             = seq_next;
                state_o.highest          = stage_i.seq;
                state_o.gaps             = '0;
                state_o.held             = '0;
                state_o.above            = '0;
                state_o.tail             = alloc_handle_i;
                follow_o.valid           = 1'b1;
                follow_o.kind            = FOLLOW_RUN;
                follow_o.handle          = alloc_handle_i;
                follow_o.cells           = stage_i.cells;
                cnt_o[win_counter(line)] = 1'b1;
              end else begin
                full_o = 1'b1;
              end
            end
            CLS_IN_ORDER: begin
              if (!hit_open) begin
                if (line == LINE_R) begin
                  cnt_o[CNT_DUPLICATE]    = 1'b1;
                  lerr_o[LERR_LATE_REPLY] = 1'b1;
                end else if (drain_idle_i) begin
                  disp_o.action   = DISP_DELIVER;
                  disp_o.ticket   = ticket;
                  state_o.ticket  = ticket + 1'b1;
                  state_o.next    = seq_next;
                  state_o.highest = stage_i.seq;
                  cnt_o[win_counter(line)] = 1'b1;
                end else if (store_ok) begin
                  // Held behind the channel's drain: stored and released alone
                  store_o                  = 1'b1;
                  disp_o.action            = DISP_STORE;
                  disp_o.handle            = alloc_handle_i;
                  list_valid_o             = 1'b1;
                  list_o.op                = LIST_INSERT;
                  list_o.at_head           = 1'b1;
                  state_o.next             = seq_next;
                  state_o.highest          = stage_i.seq;
                  state_o.tail             = alloc_handle_i;
                  follow_o.valid           = 1'b1;
                  follow_o.kind            = FOLLOW_RUN;
                  follow_o.handle          = alloc_handle_i;
                  follow_o.cells           = stage_i.cells;
                  cnt_o[win_counter(line)] = 1'b1;
                end else begin
                  full_o = 1'b1;
                end
              end else if (drain_idle_i) begin
                // Peer fill of the lowest gap: the packet goes straight out
                // and the run it uncovers is released in the same cycle.
                disp_o.action = DISP_DELIVER;
                disp_o.ticket = ticket;
                cnt_o[win_counter(line)] = 1'b1;
                cnt_o[(line==LINE_R)?CNT_FILL_RETX : CNT_FILL_PEER] = 1'b1;
                gap_valid_o = 1'b1;
                if (at_hi) begin
                  gap_o.op       = GAP_OP_CLOSE;
                  list_valid_o   = 1'b1;
                  list_o.op      = LIST_DETACH;
                  list_o.last    = hit_next_valid_i ? read_i.ins : stage_i.state.tail;
                  list_o.cells   = seg_succ;
                  list_o.ticket  = ticket + 1'b1;
                  drain_inc_o    = 1'b1;
                  state_o.ticket = ticket + TicketW'(2);
                  state_o.next   = hit_next_valid_i ? read_i.lo : high_next;
                  state_o.gaps   = stage_i.state.gaps - 1'b1;
                  state_o.low    = hit_next_i;
                  state_o.held   = stage_i.state.held - seg_succ;
                  if (hit_next_valid_i) begin
                    seg_we_o    = 1'b1;
                    seg_index_o = hit_next_i;
                    seg_value_o = '0;
                  end else begin
                    state_o.above = '0;
                  end
                  if (hit_next_valid_i && read_i.state == GAP_LOST) begin
                    defer_o            = slot_busy_i;
                    follow_o.valid     = !slot_busy_i;
                    follow_o.kind      = FOLLOW_LOSS;
                    follow_o.gap_valid = 1'b1;
                    follow_o.gap       = hit_next_i;
                  end
                end else begin
                  gap_o.op       = GAP_OP_LO;
                  state_o.ticket = ticket + 1'b1;
                  state_o.next   = seq_next;
                end
              end else if (store_ok) begin
                // Fill behind a pending drain goes to the chain head and out with the run
                store_o                                             = 1'b1;
                disp_o.action                                       = DISP_STORE;
                disp_o.handle                                       = alloc_handle_i;
                list_valid_o                                        = 1'b1;
                list_o.op                                           = LIST_INSERT;
                list_o.at_head                                      = 1'b1;
                gap_valid_o                                         = 1'b1;
                follow_o.valid                                      = 1'b1;
                state_o.next                                        = seq_next;
                cnt_o[win_counter(line)]                            = 1'b1;
                cnt_o[(line==LINE_R)?CNT_FILL_RETX : CNT_FILL_PEER] = 1'b1;
                if (at_hi) begin
                  gap_o.op           = GAP_OP_CLOSE;
                  state_o.gaps       = stage_i.state.gaps - 1'b1;
                  state_o.low        = hit_next_i;
                  state_o.held       = stage_i.state.held + stage_i.cells;
                  follow_o.kind      = FOLLOW_DETACH;
                  follow_o.gap_valid = hit_next_valid_i;
                  follow_o.gap       = hit_next_i;
                  if (hit_next_valid_i) begin
                    seg_we_o    = 1'b1;
                    seg_index_o = hit_next_i;
                    seg_value_o = seg_succ + stage_i.cells;
                  end else begin
                    state_o.above = stage_i.state.above + stage_i.cells;
                  end
                end else begin
                  gap_o.op        = GAP_OP_LO;
                  gap_o.handle    = alloc_handle_i;
                  follow_o.kind   = FOLLOW_RUN;
                  follow_o.handle = alloc_handle_i;
                  follow_o.cells  = stage_i.cells;
                end
              end else begin
                full_o = 1'b1;
              end
            end
            CLS_INSIDE: begin
              if (!hit_open) begin
                cnt_o[CNT_DUPLICATE] = 1'b1;
                lerr_o[LERR_LATE_REPLY] = (line == LINE_R);
              end else if (!store_ok) begin
                full_o = 1'b1;
              end else begin
                store_o = 1'b1;
                disp_o.action = DISP_STORE;
                disp_o.handle = alloc_handle_i;
                list_valid_o = 1'b1;
                list_o.op = LIST_INSERT;
                list_o.after = hit_i.ins;
                list_o.at_head = hit_i.ins_none;
                gap_valid_o = 1'b1;
                state_o.held = stage_i.state.held + stage_i.cells;
                cnt_o[win_counter(line)] = 1'b1;
                cnt_o[(line==LINE_R)?CNT_FILL_RETX : CNT_FILL_PEER] = 1'b1;
                if (at_lo && at_hi) begin
                  gap_o.op     = GAP_OP_CLOSE;
                  state_o.gaps = stage_i.state.gaps - 1'b1;
                  if (hit_next_valid_i) begin
                    seg_we_o    = 1'b1;
                    seg_index_o = hit_next_i;
                    seg_value_o = seg_succ + seg_hit_i + stage_i.cells;
                  end else begin
                    state_o.above = stage_i.state.above + seg_hit_i + stage_i.cells;
                  end
                end else if (at_lo) begin
                  gap_o.op     = GAP_OP_LO;
                  gap_o.handle = alloc_handle_i;
                  seg_we_o     = 1'b1;
                  seg_value_o  = seg_hit_i + stage_i.cells;
                end else if (at_hi) begin
                  gap_o.op = GAP_OP_HI;
                  if (hit_next_valid_i) begin
                    seg_we_o    = 1'b1;
                    seg_index_o = hit_next_i;
                    seg_value_o = seg_succ + stage_i.cells;
                  end else begin
                    state_o.above = stage_i.state.above + stage_i.cells;
                  end
                end else begin
                  gap_o.op     = GAP_OP_SPLIT;
                  gap_o.index  = free_index_i;
                  gap_o.seq    = stage_i.seq;
                  gap_o.handle = alloc_handle_i;
                  link_o       = hit_i.index;
                  state_o.gaps = stage_i.state.gaps + 1'b1;
                  seg_we_o     = 1'b1;
                  seg_index_o  = free_index_i;
                  seg_value_o  = stage_i.cells;
                end
              end
            end
            CLS_AHEAD: begin
              if (!store_ok) begin
                full_o = 1'b1;
              end else begin
                store_o                  = 1'b1;
                disp_o.action            = DISP_STORE;
                disp_o.handle            = alloc_handle_i;
                list_valid_o             = 1'b1;
                list_o.op                = LIST_APPEND;
                state_o.tail             = alloc_handle_i;
                state_o.highest          = stage_i.seq;
                state_o.held             = stage_i.state.held + stage_i.cells;
                cnt_o[win_counter(line)] = 1'b1;
                if (stage_i.opens) begin
                  gap_valid_o         = 1'b1;
                  gap_o.op            = GAP_OP_OPEN;
                  gap_o.index         = free_index_i;
                  gap_o.lo            = high_next;
                  gap_o.hi            = seq_prev;
                  gap_o.handle        = stage_i.state.tail;
                  gap_o.cell_none     = (stage_i.state.gaps == '0);
                  state_o.gaps        = stage_i.state.gaps + 1'b1;
                  state_o.above       = stage_i.cells;
                  seg_we_o            = 1'b1;
                  seg_index_o         = free_index_i;
                  seg_value_o         = stage_i.state.above;
                  cnt_o[CNT_GAP_OPEN] = 1'b1;
                  if (stage_i.state.gaps == '0) begin
                    state_o.low = free_index_i;
                  end
                end else begin
                  state_o.above = stage_i.state.above + stage_i.cells;
                end
              end
            end
            CLS_RESET: begin
              // The new packet is appended behind the held packets and stays
              // until the follow-ups have released every gap and run with
              // its marker, and the reset marker. It then leaves as a run of
              // its own. Without cells it is dropped and the session stays.
              if (!store_ok) begin
                full_o = 1'b1;
              end else begin
                store_o                  = 1'b1;
                disp_o.action            = DISP_STORE;
                disp_o.handle            = alloc_handle_i;
                list_valid_o             = 1'b1;
                list_o.op                = LIST_APPEND;
                state_o.hold_active      = 1'b1;
                state_o.hold_next        = high_next;
                state_o.hold_deadline    = hold_end_i;
                cnt_o[win_counter(line)] = 1'b1;
                lerr_o[LERR_RESET]       = 1'b1;
                follow_o.valid           = 1'b1;
                follow_o.reset           = 1'b1;
                follow_o.seq             = stage_i.seq;
                follow_o.handle          = alloc_handle_i;
                follow_o.cells           = stage_i.cells;
                if (stage_i.state.gaps == '0) begin
                  follow_o.kind = FOLLOW_RESET;
                end else begin
                  follow_o.kind      = FOLLOW_LOSS;
                  follow_o.gap_valid = 1'b1;
                  follow_o.gap       = stage_i.state.low;
                end
              end
            end
            default: begin
            end
          endcase
        end

        // LOSS AND EVICTION EVENTS
        // An event whose entry was freed or reused since it was raised is dropped.
        EV_GAP: begin
          if (evt_live) begin
            if (hit_i.ins_none && !slot_busy_i) begin
              do_loss = 1'b1;
            end else begin
              defer_o         = hit_i.ins_none;
              gap_valid_o     = 1'b1;
              gap_o.op        = GAP_OP_LOST;
              cnt_o[CNT_LOST] = 1'b1;
              lost_o          = 1'b1;
            end
          end
        end

        EV_EXHAUST: begin
          if ((stage_i.state.gaps != '0) && hit_open && hit_i.ins_none) begin
            if (!slot_busy_i) begin
              do_loss = 1'b1;
            end else begin
              defer_o         = 1'b1;
              gap_valid_o     = 1'b1;
              gap_o.op        = GAP_OP_LOST;
              cnt_o[CNT_LOST] = 1'b1;
              lost_o          = 1'b1;
            end
          end
        end

        // A deferred loss release starts at the channel's lowest gap, which
        // was counted when it was declared.
        EV_DEFER: begin
          do_loss = 1'b1;
        end

        EV_FLUSH: begin
          list_valid_o        = 1'b1;
          list_o.op           = LIST_FLUSH;
          list_o.cells        = stage_i.state.held;
          gap_valid_o         = 1'b1;
          gap_o.op            = GAP_OP_FLUSH;
          state_o.synced      = 1'b0;
          state_o.hold_active = 1'b0;
          state_o.gaps        = '0;
          state_o.held        = '0;
          state_o.above       = '0;
        end

        // FOLLOW-UP STEPS
        EV_FOLLOW: begin
          unique case (stage_i.follow.kind)
            FOLLOW_RUN: begin
              list_valid_o   = 1'b1;
              list_o.op      = LIST_DETACH;
              list_o.last    = stage_i.follow.handle;
              list_o.cells   = stage_i.follow.cells;
              drain_inc_o    = 1'b1;
              state_o.ticket = ticket + 1'b1;
            end
            FOLLOW_DETACH: begin
              list_valid_o   = 1'b1;
              list_o.op      = LIST_DETACH;
              list_o.last    = stage_i.follow.gap_valid ? hit_i.ins : stage_i.state.tail;
              list_o.cells   = stage_i.follow.gap_valid ? seg_hit_i : stage_i.state.above;
              drain_inc_o    = 1'b1;
              state_o.ticket = ticket + 1'b1;
              state_o.next   = stage_i.follow.gap_valid ? hit_i.lo : high_next;
              if (stage_i.follow.gap_valid) begin
                state_o.held = stage_i.state.held - seg_hit_i;
                seg_we_o     = 1'b1;
                seg_value_o  = '0;
              end else begin
                state_o.held  = stage_i.state.held - stage_i.state.above;
                state_o.above = '0;
              end
              if (stage_i.follow.gap_valid && (stage_i.follow.reset || hit_i.state == GAP_LOST)) begin
                // A short step reaching a lost gap defers its loss while the slot is taken.
                defer_o            = stage_i.follow.beside && slot_busy_i;
                follow_o.valid     = !defer_o;
                follow_o.kind      = FOLLOW_LOSS;
                follow_o.gap_valid = 1'b1;
                follow_o.gap       = stage_i.follow.gap;
              end else if (stage_i.follow.reset) begin
                follow_o.valid = 1'b1;
                follow_o.kind  = FOLLOW_RESET;
              end
            end
            FOLLOW_LOSS: begin
              do_loss = 1'b1;
            end
            FOLLOW_RESET: begin
              list_valid_o    = 1'b1;
              list_o.op       = LIST_MARKER;
              list_o.marker   = KIND_RESET;
              list_o.seq      = stage_i.seq;
              list_o.seq_aux  = stage_i.state.next;
              drain_inc_o     = 1'b1;
              state_o.ticket  = ticket + 1'b1;
              state_o.next    = seq_next;
              state_o.highest = stage_i.seq;
              state_o.tail    = stage_i.follow.handle;
              follow_o.valid  = 1'b1;
              follow_o.kind   = FOLLOW_RUN;
              follow_o.reset  = 1'b0;
            end
            default: begin
            end
          endcase
        end

        default: begin
        end
      endcase

      // Release of the lowest gap as lost: marker, free the entry, then the run above it
      if (do_loss) begin
        list_valid_o       = 1'b1;
        list_o.op          = LIST_MARKER;
        list_o.marker      = KIND_LOSS;
        list_o.seq         = hit_i.lo;
        list_o.seq_aux     = hit_i.hi;
        drain_inc_o        = 1'b1;
        state_o.ticket     = ticket + 1'b1;
        state_o.next       = hit_hi_next;
        state_o.gaps       = stage_i.state.gaps - 1'b1;
        state_o.low        = hit_next_i;
        gap_valid_o        = 1'b1;
        gap_o.op           = GAP_OP_CLOSE;
        // A gap declared lost while above the lowest was counted then
        cnt_o[CNT_LOST]    = (hit_i.state != GAP_LOST);
        lost_o             = (hit_i.state != GAP_LOST);
        follow_o.valid     = 1'b1;
        follow_o.kind      = FOLLOW_DETACH;
        follow_o.gap_valid = hit_next_valid_i;
        follow_o.gap       = hit_next_i;
      end

      // STORED CELLS
      if (store_o) begin
        list_o.cells = stage_i.cells;
      end
    end
    follow_o.beside = beside && follow_o.valid;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // In order per channel: a direct delivery is always the next sequence,
  // and a loss marker starts at it, at the channel's lowest gap.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   stage_i.valid && disp_valid_o && disp_o.action == DISP_DELIVER &&
                   stage_i.cls == CLS_IN_ORDER |-> stage_i.seq == stage_i.state.next)
  else $error("bfh_seq_decide: direct delivery out of order");

  // A loss follow-up right behind a peer fill reads the entry a cycle before
  // the fill's close clears its first flag, so only the sequence is checked
  // there. A marker at next is at the channel's lowest gap in either case.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   do_loss |-> hit_i.lo == stage_i.state.next &&
                   (hit_i.ins_none || stage_i.kind == EV_FOLLOW || stage_i.kind == EV_DEFER))
  else $error("bfh_seq_decide: loss marker not at the channel's next sequence");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   stage_i.valid && stage_i.kind == EV_VERDICT && stage_i.cls == CLS_IN_ORDER &&
                   hit_i.hit |-> hit_i.state != GAP_LOST && hit_i.ins_none && at_lo)
  else $error("bfh_seq_decide: lowest gap lost or not at next");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   gap_valid_o && (gap_o.op == GAP_OP_OPEN || gap_o.op == GAP_OP_SPLIT) |->
                   free_valid_i)
  else $error("bfh_seq_decide: gap allocation without a free entry");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   store_o |-> alloc_valid_i && resv_i >= stage_i.cells)
  else $error("bfh_seq_decide: store without cells");

  // One release of several steps at a time, and one-step releases beside it
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   follow_o.valid && !follow_o.beside && stage_i.kind != EV_FOLLOW &&
                   stage_i.kind != EV_DEFER |-> !slot_busy_i)
  else $error("bfh_seq_decide: release started while another runs");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   follow_o.beside |-> follow_o.valid && slot_busy_i && short_free_i &&
                   follow_o.kind inside {FOLLOW_RUN, FOLLOW_DETACH} && !follow_o.reset)
  else $error("bfh_seq_decide: short step that is not a one-step release");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   stage_i.valid && stage_i.kind == EV_DEFER |-> hit_i.hit && hit_i.state == GAP_LOST)
  else $error("bfh_seq_decide: deferred loss start without its lost gap");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   decide_verdict && drop_only |-> !list_valid_o && !gap_valid_o && !store_o &&
                   !follow_o.valid && !park_o)
  else $error("bfh_seq_decide: a drop changed sequencing state");
`endif

endmodule

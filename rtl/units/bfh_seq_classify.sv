// Class of one line's verdict against its channel's state, formed ahead of the grant.
module bfh_seq_classify #(
    parameter bfh_pkg::bfh_cfg_t Cfg       = bfh_pkg::BfhCfgEnc,
    parameter type               verdict_t = bfh_pkg::arb_verdict_t,
    // Channel state record of bfh_seq_arb, whose widths follow Cfg
    parameter type               state_t   = logic
) (
    // Reset and valid only gate the checks of the arithmetic.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                      rst_ni,
    input  logic                                      valid_i,
    input  verdict_t                                  verdict_i,
    input  state_t                                    state_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                      hold_live_i,
    input  logic                [               15:0] window_i,
    input  logic                [               15:0] stale_dist_i,
    output bfh_seq_pkg::class_e                       cls_o,
    output logic                                      opens_o,
    output logic                [$clog2(Cfg.Cells):0] cells_o
);

  import bfh_pkg::*;
  import bfh_seq_pkg::*;

  localparam int unsigned SeqBits = Cfg.SeqWidth;
  localparam int unsigned CellCntBits = $clog2(Cfg.Cells) + 1;
  localparam int unsigned WideBits = (SeqBits > 17) ? SeqBits + 1 : 18;
  localparam int unsigned CellShift = $clog2(CellBytes);

  logic [SeqBits-1:0] diff_next;
  logic [SeqBits-1:0] diff_high;
  logic [SeqBits-1:0] diff_old;
  logic               in_old_window;
  logic               ahead_ok;
  logic               stale_ok;
  logic               after_next;
  logic               above_high;

  function automatic logic [CellCntBits-1:0] cells_of(input logic [LenW-1:0] text_bytes);
    logic [LenW:0] rounded;
    rounded = {1'b0, text_bytes} + (LenW + 1)'(CellBytes - 1);
    if (text_bytes == '0) return CellCntBits'(1);
    return CellCntBits'(rounded >> CellShift);
  endfunction

  // Sequence difference as a parallel prefix subtractor. Synthesis builds a
  // ripple adder for a plain minus, which is too slow after the state read.
  function automatic logic [SeqBits-1:0] seq_minus(input logic [SeqBits-1:0] minuend,
                                                   input logic [SeqBits-1:0] subtrahend);
    logic [SeqBits-1:0] gen;
    logic [SeqBits-1:0] prop;
    logic [SeqBits-1:0] half;
    half = minuend ^ ~subtrahend;
    gen = minuend & ~subtrahend;
    prop = half;
    gen[0] = gen[0] | prop[0];  // carry in of the two's complement
    for (int span = 1; span < SeqBits; span = span * 2) begin
      for (int i = SeqBits - 1; i >= span; i--) begin
        gen[i]  = gen[i] | (prop[i] & gen[i-span]);
        prop[i] = prop[i] & prop[i-span];
      end
    end
    return half ^ {gen[SeqBits-2:0], 1'b1};
  endfunction

  // Sequence distance tests with W and Wb of up to 16 bits, for any SeqBits.
  // Past 16 bits the high part of the difference is tested alone, which keeps
  // a wide compare and a carry chain off the class decision.
  localparam int unsigned LowBits = 16;

  function automatic logic below_window(input logic [SeqBits-1:0] diff, input logic [15:0] window);
    if (SeqBits > LowBits) begin
      return ((diff >> LowBits) == '0) && (LowBits'(diff) < window);
    end
    return !diff[SeqBits-1] && (WideBits'(diff) < WideBits'(window));
  endfunction

  function automatic logic within_stale(input logic [SeqBits-1:0] diff,
                                        input logic [15:0] distance);
    logic [WideBits-1:0] sum;
    if (SeqBits > LowBits) begin
      return ((diff >> LowBits) == ('1 >> LowBits)) && (distance > ~LowBits'(diff));
    end
    sum = WideBits'(diff) + WideBits'(distance);
    return diff[SeqBits-1] && (sum >= (WideBits'(1) << SeqBits));
  endfunction

  // CLASS
  always_comb begin
    cells_o = cells_of(verdict_i.text_bytes);

    diff_next = seq_minus(verdict_i.seq, state_i.next);
    diff_high = seq_minus(verdict_i.seq, state_i.highest);
    diff_old = seq_minus(verdict_i.seq, state_i.hold_next);
    in_old_window = below_window(diff_old, window_i) || within_stale(diff_old, stale_dist_i);
    after_next = !diff_next[SeqBits-1] && (diff_next != '0);
    above_high = !diff_high[SeqBits-1] && (diff_high != '0);
    ahead_ok = below_window(diff_next, window_i);
    stale_ok = within_stale(diff_next, stale_dist_i);
    opens_o = above_high && (diff_high != SeqBits'(1));

    if (!verdict_i.pass) begin
      cls_o = CLS_FAIL;
    end else if (verdict_i.line != LINE_R && hold_live_i && in_old_window) begin
      cls_o = CLS_HOLDOFF;
    end else if (!state_i.synced) begin
      cls_o = (verdict_i.line == LINE_R) ? CLS_LATE : CLS_SYNC;
    end else if (diff_next == '0) begin
      cls_o = CLS_IN_ORDER;
    end else if (after_next && !above_high) begin
      cls_o = CLS_INSIDE;
    end else if (verdict_i.line == LINE_R) begin
      cls_o = CLS_LATE;
    end else if (after_next && ahead_ok) begin
      cls_o = CLS_AHEAD;
    end else if (stale_ok) begin
      cls_o = CLS_STALE;
    end else if (!hold_live_i) begin
      cls_o = CLS_RESET;
    end else begin
      cls_o = CLS_DROP;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Candidates against the plain arithmetic
  logic [WideBits-1:0] stale_sum;

  always_comb begin
    stale_sum = WideBits'(diff_next) + WideBits'(stale_dist_i);
    if (rst_ni && valid_i) begin
      assert final (diff_next == verdict_i.seq - state_i.next &&
                    diff_high == verdict_i.seq - state_i.highest &&
                    diff_old == verdict_i.seq - state_i.hold_next)
      else $error("bfh_seq_classify: sequence difference wrong");
      assert final (ahead_ok == (!diff_next[SeqBits-1] &&
                                 WideBits'(diff_next) < WideBits'(window_i)))
      else $error("bfh_seq_classify: window test wrong");
      assert final (stale_ok == (diff_next[SeqBits-1] && stale_sum >= (WideBits'(1) << SeqBits)))
      else $error("bfh_seq_classify: stale distance test wrong");
    end
  end
`endif

endmodule

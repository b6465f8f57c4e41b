// Read stage of the sequencing pipeline: the stage record of the granted event and its gap lookup.
module bfh_seq_read #(
    parameter bfh_pkg::bfh_cfg_t Cfg       = bfh_pkg::BfhCfgEnc,
    parameter type               verdict_t = bfh_pkg::arb_verdict_t,
    parameter type               gap_evt_t = bfh_pkg::gap_evt_t,
    parameter type               lookup_t  = bfh_pkg::gap_lookup_t,
    // Stage records of bfh_seq_arb, whose widths follow Cfg
    parameter type               state_t   = logic,
    parameter type               follow_t  = logic,
    parameter type               stage_t   = logic
) (
    input  logic                                           rst_ni,
    input  logic              [    bfh_pkg::DeadlineW-1:0] now_i,
    input  logic              [                      15:0] window_i,
    input  logic              [                      15:0] stale_dist_i,
    input  state_t                                         state_i              [Cfg.Channels],
    // line candidates
    input  logic                                           park_a_valid_i,
    input  verdict_t                                       park_a_i,
    input  logic                                           park_b_valid_i,
    input  verdict_t                                       park_b_i,
    input  logic                                           verdict_a_valid_i,
    input  verdict_t                                       verdict_a_i,
    input  logic                                           early_a_i,
    input  logic                                           verdict_b_valid_i,
    input  verdict_t                                       verdict_b_i,
    input  logic                                           early_b_i,
    // other sources
    input  gap_evt_t                                       gap_evt_i,
    input  logic              [  $clog2(Cfg.Channels)-1:0] flush_channel_i,
    input  logic              [  $clog2(Cfg.Channels)-1:0] exhaust_channel_i,
    input  follow_t                                        follow_i,
    // grant of this cycle
    input  bfh_seq_pkg::src_e                              grant_i,
    input  logic                                           granted_i,
    output stage_t                                         stage_o,
    output lookup_t                                        gap_lookup_o,
    output logic                                           gap_lookup_by_index_o,
    output logic              [$clog2(Cfg.GapEntries)-1:0] gap_lookup_index_o
);

  import bfh_pkg::*;
  import bfh_seq_pkg::*;

  localparam int unsigned CellCntBits = $clog2(Cfg.Cells) + 1;

  // LINE CANDIDATES
  // Each line's verdict is read and classified ahead of the grant, which
  // then only selects. A line's parked verdict goes before its port.
  verdict_t                   line_verdict[2];
  state_t                     line_state  [2];
  class_e                     line_cls    [2];
  logic                       line_opens  [2];
  logic     [CellCntBits-1:0] line_cells  [2];
  logic                       line_valid  [2];
  logic                       hold_live   [2];
  logic                       use_b;
  verdict_t                   sel_verdict;

  assign line_verdict[0] = park_a_valid_i ? park_a_i : verdict_a_i;
  assign line_verdict[1] = park_b_valid_i ? park_b_i : verdict_b_i;
  assign line_valid[0]   = park_a_valid_i || verdict_a_valid_i;
  assign line_valid[1]   = park_b_valid_i || verdict_b_valid_i;

  // The port's and the parked verdict's states are read apart and chosen
  // after the read, which keeps the park select off the channel index path.
  state_t port_state[2];
  state_t park_state[2];

  always_comb begin
    port_state[0] = state_i[verdict_a_i.channel];
    port_state[1] = state_i[verdict_b_i.channel];
    park_state[0] = state_i[park_a_i.channel];
    park_state[1] = state_i[park_b_i.channel];
    line_state[0] = park_a_valid_i ? park_state[0] : port_state[0];
    line_state[1] = park_b_valid_i ? park_state[1] : port_state[1];
    for (int l = 0; l < 2; l++) begin
      hold_live[l] = line_state[l].hold_active && !reached(now_i, line_state[l].hold_deadline);
    end
  end

  for (genvar l = 0; l < 2; l++) begin : g_line
    bfh_seq_classify #(
        .Cfg      (Cfg),
        .verdict_t(verdict_t),
        .state_t  (state_t)
    ) u_classify (
        .rst_ni      (rst_ni),
        .valid_i     (line_valid[l]),
        .verdict_i   (line_verdict[l]),
        .state_i     (line_state[l]),
        .hold_live_i (hold_live[l]),
        .window_i    (window_i),
        .stale_dist_i(stale_dist_i),
        .cls_o       (line_cls[l]),
        .opens_o     (line_opens[l]),
        .cells_o     (line_cells[l])
    );
  end

  // STAGE RECORD
  // Class, cells and gap opening are only read for verdict events
  assign use_b = !((grant_i == SRC_PARK_A) || (grant_i == SRC_A));

  always_comb begin
    stage_o = '0;
    sel_verdict = (grant_i == SRC_PARK_A) ? park_a_i :
        (grant_i == SRC_PARK_B) ? park_b_i :
        (grant_i == SRC_A) ? verdict_a_i : verdict_b_i;
    stage_o.valid = granted_i;
    stage_o.line_b = (grant_i == SRC_PARK_B) || (grant_i == SRC_B);
    stage_o.early = ((grant_i == SRC_A) && early_a_i) || ((grant_i == SRC_B) && early_b_i);
    stage_o.verdict = sel_verdict;
    stage_o.evt = gap_evt_i;
    stage_o.follow = (grant_i == SRC_FOLLOW) ? follow_i : '0;
    unique case (grant_i)
      SRC_FOLLOW: begin
        stage_o.kind    = EV_FOLLOW;
        stage_o.channel = follow_i.channel;
        stage_o.seq     = follow_i.seq;
      end
      SRC_GAP: begin
        stage_o.kind    = EV_GAP;
        stage_o.channel = gap_evt_i.channel;
      end
      SRC_FLUSH: begin
        stage_o.kind    = EV_FLUSH;
        stage_o.channel = flush_channel_i;
      end
      SRC_EXHAUST: begin
        stage_o.kind    = EV_EXHAUST;
        stage_o.channel = exhaust_channel_i;
      end
      // Taken from the line candidates, which leaves one select after the grant
      default: begin
        stage_o.kind    = EV_VERDICT;
        stage_o.channel = use_b ? line_verdict[1].channel : line_verdict[0].channel;
        stage_o.seq     = use_b ? line_verdict[1].seq : line_verdict[0].seq;
      end
    endcase
    stage_o.state = state_i[stage_o.channel];
    // The line results are merged by gates rather than a multiplexer, which
    // synthesis would otherwise move back in front of the shared logic.
    stage_o.cells = ({CellCntBits{!use_b}} & line_cells[0]) |
        ({CellCntBits{use_b}} & line_cells[1]);
    stage_o.cls = class_e
        '(({$bits(class_e) {!use_b}} & line_cls[0]) | ({$bits(class_e) {use_b}} & line_cls[1]));
    stage_o.opens = (!use_b && line_opens[0]) || (use_b && line_opens[1]);
  end

  // GAP LOOKUP
  // By sequence for verdicts, by entry for everything else
  always_comb begin
    gap_lookup_o = '0;
    gap_lookup_o.valid = granted_i && !(grant_i == SRC_FLUSH) &&
        !(grant_i == SRC_FOLLOW && !follow_i.gap_valid);
    gap_lookup_o.channel = stage_o.channel;
    gap_lookup_o.seq = stage_o.seq;
    gap_lookup_by_index_o = (grant_i == SRC_FOLLOW) || (grant_i == SRC_GAP) ||
        (grant_i == SRC_EXHAUST);
    gap_lookup_index_o = (grant_i == SRC_FOLLOW) ? follow_i.gap :
        (grant_i == SRC_GAP) ? gap_evt_i.index : state_i[exhaust_channel_i].low;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  always_comb begin
    if (rst_ni && granted_i && stage_o.kind == EV_VERDICT) begin
      assert final (line_valid[use_b])
      else $error("bfh_seq_read: verdict event without a line candidate");
    end
  end
`endif

endmodule

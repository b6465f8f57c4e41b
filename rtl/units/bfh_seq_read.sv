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
    // line candidates: the two ports and the park's candidate
    input  logic                                           verdict_a_valid_i,
    input  verdict_t                                       verdict_a_i,
    input  logic                                           early_a_i,
    input  logic                                           verdict_b_valid_i,
    input  verdict_t                                       verdict_b_i,
    input  logic                                           early_b_i,
    input  logic                                           cand_valid_i,
    input  verdict_t                                       cand_i,
    input  logic              [bfh_seq_pkg::park_entry_bits(Cfg.HoldPackets)-1:0] cand_entry_i,
    input  logic                                           cand_discard_i,
    // ports granted for a counter class take the class of the cycle before
    input  logic              [                      1:0] port_free_i,
    input  bfh_seq_pkg::class_e                            port_cls_q_i         [2],
    input  logic              [bfh_seq_pkg::park_entry_bits(Cfg.HoldPackets)-1:0] port_entry_i [2],
    output bfh_seq_pkg::class_e                            port_cls_o           [2],
    // other sources
    input  gap_evt_t                                       gap_evt_i,
    input  logic              [  $clog2(Cfg.Channels)-1:0] flush_channel_i,
    input  logic              [  $clog2(Cfg.Channels)-1:0] exhaust_channel_i,
    input  follow_t                                        follow_i,
    input  logic              [  $clog2(Cfg.Channels)-1:0] defer_channel_i,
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
  // Each candidate is read and classified ahead of the grant, which then
  // only selects: port A, port B and the park's candidate.
  localparam int unsigned Candidates = 3;

  verdict_t                   line_verdict[Candidates];
  state_t                     line_state  [Candidates];
  class_e                     line_cls    [Candidates];
  logic                       line_opens  [Candidates];
  logic     [CellCntBits-1:0] line_cells  [Candidates];
  logic                       line_valid  [Candidates];
  logic                       hold_live   [Candidates];
  logic     [ Candidates-1:0] use_line;
  logic                       free_port;  // a port granted for its registered class
  class_e                     free_cls;

  assign line_verdict[0] = verdict_a_i;
  assign line_verdict[1] = verdict_b_i;
  assign line_verdict[2] = cand_i;
  assign line_valid[0]   = verdict_a_valid_i;
  assign line_valid[1]   = verdict_b_valid_i;
  assign line_valid[2]   = cand_valid_i;

  always_comb begin
    for (int l = 0; l < Candidates; l++) begin
      line_state[l] = state_i[line_verdict[l].channel];
      hold_live[l]  = line_state[l].hold_active && !reached(now_i, line_state[l].hold_deadline);
    end
  end

  for (genvar l = 0; l < Candidates; l++) begin : g_line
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

  assign port_cls_o[0] = line_cls[0];
  assign port_cls_o[1] = line_cls[1];

  // STAGE RECORD
  // Class, cells and gap opening are only read for verdict events
  assign use_line[0] = grant_i == SRC_A;
  assign use_line[1] = grant_i == SRC_B;
  assign use_line[2] = grant_i == SRC_PARK;
  assign free_port = (use_line[0] && port_free_i[0]) || (use_line[1] && port_free_i[1]);
  assign free_cls = use_line[1] ? port_cls_q_i[1] : port_cls_q_i[0];

  always_comb begin
    stage_o = '0;
    stage_o.valid = granted_i;
    stage_o.evt = gap_evt_i;
    stage_o.follow = (grant_i == SRC_FOLLOW) ? follow_i : '0;
    stage_o.early = (use_line[0] && early_a_i) || (use_line[1] && early_b_i);
    stage_o.line_b = use_line[1] || (use_line[2] && cand_entry_i[$bits(cand_entry_i)-1]);
    stage_o.head = use_line[2];
    stage_o.port = use_line[0] || use_line[1];
    stage_o.discard = use_line[2] && cand_discard_i;
    stage_o.entry = use_line[2] ? cand_entry_i : use_line[1] ? port_entry_i[1] : port_entry_i[0];
    unique case (grant_i)
      SRC_FOLLOW: begin
        stage_o.kind    = EV_FOLLOW;
        stage_o.channel = follow_i.channel;
        stage_o.seq     = follow_i.seq;
      end
      SRC_DEFER: begin
        stage_o.kind    = EV_DEFER;
        stage_o.channel = defer_channel_i;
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
      default: begin
        stage_o.kind = EV_VERDICT;
      end
    endcase

    // The line results are merged by gates rather than a multiplexer, which
    // synthesis would otherwise move back in front of the shared logic.
    for (int l = 0; l < Candidates; l++) begin
      stage_o.verdict = verdict_t'(stage_o.verdict | ({$bits(verdict_t) {use_line[l]}} &
                                                      line_verdict[l]));
      stage_o.cells = stage_o.cells | ({CellCntBits{use_line[l]}} & line_cells[l]);
      stage_o.cls = class_e'(stage_o.cls | ({$bits(class_e) {use_line[l]}} & line_cls[l]));
      stage_o.opens = stage_o.opens || (use_line[l] && line_opens[l]);
    end
    if (free_port) stage_o.cls = free_cls;
    if (|use_line) begin
      stage_o.channel = stage_o.verdict.channel;
      stage_o.seq     = stage_o.verdict.seq;
    end
    stage_o.state = state_i[stage_o.channel];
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
        (grant_i == SRC_EXHAUST) || (grant_i == SRC_DEFER);
    gap_lookup_index_o = (grant_i == SRC_FOLLOW) ? follow_i.gap :
        (grant_i == SRC_GAP) ? gap_evt_i.index :
        (grant_i == SRC_DEFER) ? state_i[defer_channel_i].low : state_i[exhaust_channel_i].low;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  always_comb begin
    if (rst_ni && granted_i && stage_o.kind == EV_VERDICT) begin
      assert final ($onehot(use_line) && (use_line & {line_valid[2], line_valid[1], line_valid[0]})
                    != '0)
      else $error("bfh_seq_read: verdict event without a line candidate");
    end
  end
`endif

endmodule

// Exhaustion request of the sequencing pipeline, naming the channel with the most held cells.
module bfh_seq_exhaust #(
    parameter bfh_pkg::bfh_cfg_t Cfg     = bfh_pkg::BfhCfgEnc,
    parameter type               state_t = logic
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              valid_i,
    input  logic                              room_i,
    output logic                              ready_o,
    input  logic                              taken_i,                  // granted by the select
    input  state_t                            state_i  [Cfg.Channels],
    output logic                              req_o,
    output logic   [$clog2(Cfg.Channels)-1:0] channel_o
);

  localparam int unsigned Channels = Cfg.Channels;
  localparam int unsigned ChanBits = $clog2(Channels);
  localparam int unsigned CellCntBits = $clog2(Cfg.Cells) + 1;

  logic                                    found;
  logic                                    empty;
  logic [   ChanBits-1:0]                  fullest;
  logic [CellCntBits-1:0]                  fullest_cells;
  logic                                    held_q;  // presented and not yet taken
  logic [   ChanBits-1:0]                  held_channel_q;
  logic [   Channels-1:0][CellCntBits-1:0] held;

  always_comb begin
    for (int c = 0; c < Channels; c++) begin
      held[c] = state_i[c].held;
    end
  end

  // Channel with the most held cells, two cycles old
  bfh_seq_argmax #(
      .Values(Channels),
      .Width (CellCntBits)
  ) u_fullest (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .value_i(held),
      .index_o(fullest),
      .max_o  (fullest_cells)
  );

  assign found = fullest_cells != '0;

  // A request raised while no channel holds cells above a gap is taken at
  // once and declares nothing. Presenting it would name channel 0, the
  // argmax of all zeros, and declare whatever gap that channel opens next.
  assign empty = valid_i && !held_q && !found;

  // A request keeps the channel it first named until it is taken, as the
  // wait bound of the select assumes for every low-priority source. The
  // decision still checks that the channel has an open lowest gap.
  assign req_o = valid_i && (held_q || found);
  assign channel_o = held_q ? held_channel_q : fullest;
  assign ready_o = taken_i || empty;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q         <= 1'b0;
      held_channel_q <= '0;
    end else begin
      held_q         <= req_o && !ready_o;
      held_channel_q <= channel_o;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Wait in cycles with room: select age 16 plus 6 E + 30
  localparam int unsigned WaitBound = 16 + 6 * Cfg.GapEntries + 30;
  int unsigned wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= 0;
    end else if (!valid_i || ready_o) begin
      wait_q <= 0;
    end else if (room_i) begin
      wait_q <= wait_q + 1;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> wait_q <= WaitBound)
  else $error("bfh_seq_exhaust: exhaustion request waited past %0d cycles with room", WaitBound);
  assert property (@(posedge clk_i) disable iff (!rst_ni) taken_i |-> req_o)
  else $error("bfh_seq_exhaust: request taken while not presented");
`endif

endmodule

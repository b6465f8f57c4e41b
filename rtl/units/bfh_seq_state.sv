// Channel state of the sequencing pipeline, with its drain counts, gap segments and cell reservation.
module bfh_seq_state #(
    parameter bfh_pkg::bfh_cfg_t Cfg     = bfh_pkg::BfhCfgEnc,
    parameter type               state_t = logic
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [bfh_pkg::DeadlineW-1:0] now_i,  // time of the cycle before
    // decision stage
    input logic state_we_i,
    input logic [$clog2(Cfg.Channels)-1:0] channel_i,
    input state_t state_i,
    input logic drain_inc_i,
    input logic seg_we_i,
    input logic [$clog2(Cfg.GapEntries)-1:0] seg_index_i,
    input logic [$clog2(Cfg.Cells):0] seg_value_i,
    input logic store_i,
    input logic [$clog2(Cfg.Cells):0] store_cells_i,
    // reorder
    input logic drain_done_valid_i,
    input logic [$clog2(Cfg.Channels)-1:0] drain_done_channel_i,
    input logic [1:0] cells_freed_i,
    output state_t state_o[Cfg.Channels],
    output logic hold_clear_o,  // swept channel's hold-off ends
    output logic [$clog2(Cfg.Channels)-1:0] hold_channel_o,
    output logic [Cfg.Channels-1:0] drain_idle_o,  // no drain record pending
    output logic [$clog2(Cfg.Cells):0] seg_o[Cfg.GapEntries],
    output logic [$clog2(Cfg.Cells):0] resv_o  // cells not yet promised
);

  import bfh_pkg::*;
  import bfh_seq_pkg::*;

  localparam int unsigned Channels = Cfg.Channels;
  localparam int unsigned ChanBits = $clog2(Channels);
  localparam int unsigned CellCntBits = $clog2(Cfg.Cells) + 1;
  localparam int unsigned DrainBits = TicketW + 1;

  state_t                 chan_q       [Channels];
  logic   [DrainBits-1:0] drain_q      [Channels];
  logic   [DrainBits-1:0] drain_d      [Channels];
  logic   [ Channels-1:0] drain_idle_q;
  logic   [ Channels-1:0] drain_idle_d;
  logic   [ ChanBits-1:0] hold_sweep_q;
  logic                   hold_clear;

  assign state_o = chan_q;
  assign hold_clear_o = hold_clear;
  assign hold_channel_o = hold_sweep_q;
  assign drain_idle_o = drain_idle_q;

  // CHANNEL STATE
  // Expired hold-offs are cleared by a sweep, so a deadline never ages past
  // the wrap-safe range of the compare.
  assign hold_clear = chan_q[hold_sweep_q].hold_active && reached(
      now_i, chan_q[hold_sweep_q].hold_deadline
  ) && !(state_we_i && channel_i == hold_sweep_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_sweep_q <= '0;
      for (int c = 0; c < Channels; c++) begin
        chan_q[c] <= '0;
      end
    end else begin
      hold_sweep_q <= hold_sweep_q + 1'b1;
      if (hold_clear) begin
        chan_q[hold_sweep_q].hold_active <= 1'b0;
      end
      if (state_we_i) begin
        chan_q[channel_i] <= state_i;
      end
    end
  end

  // DRAIN RECORDS
  // The idle flag is formed from compares of the count before the step, so
  // the late increment only selects one of them.
  always_comb begin
    for (int c = 0; c < Channels; c++) begin
      logic inc;
      logic done;
      inc = drain_inc_i && channel_i == ChanBits'(c);
      done = drain_done_valid_i && drain_done_channel_i == ChanBits'(c);
      drain_d[c] = drain_q[c] + DrainBits'(inc) - DrainBits'(done);
      if (inc == done) begin
        drain_idle_d[c] = drain_q[c] == '0;
      end else if (done) begin
        drain_idle_d[c] = drain_q[c] == DrainBits'(1);
      end else begin
        drain_idle_d[c] = drain_q[c] == '1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_idle_q <= '1;
      for (int c = 0; c < Channels; c++) begin
        drain_q[c] <= '0;
      end
    end else begin
      drain_idle_q <= drain_idle_d;
      for (int c = 0; c < Channels; c++) begin
        drain_q[c] <= drain_d[c];
      end
    end
  end

  // GAP SEGMENTS
  logic [CellCntBits-1:0] seg_q[Cfg.GapEntries];

  assign seg_o = seg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < Cfg.GapEntries; i++) begin
        seg_q[i] <= '0;
      end
    end else if (seg_we_i) begin
      seg_q[seg_index_i] <= seg_value_i;
    end
  end

  // CELL RESERVATION
  logic [CellCntBits-1:0] resv_q;

  assign resv_o = resv_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resv_q <= CellCntBits'(Cfg.Cells);
    end else begin
      resv_q <= resv_q - (store_i ? store_cells_i : '0) + CellCntBits'(cells_freed_i);
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) resv_q <= CellCntBits'(Cfg.Cells))
  else $error("bfh_seq_state: reservation above the cell count");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   drain_done_valid_i |-> drain_q[drain_done_channel_i] != '0 ||
                   (drain_inc_i && channel_i == drain_done_channel_i))
  else $error("bfh_seq_state: drain done without a pending record");
  for (genvar c = 0; c < Channels; c++) begin : g_drain
    assert property (@(posedge clk_i) disable iff (!rst_ni) drain_idle_q[c] == (drain_q[c] == '0))
    else $error("bfh_seq_state: idle flag of channel %0d disagrees with its drain count", c);
  end
`endif

endmodule

// Per-channel 48-bit event counters with one read-modify-write row per cycle.
module bfh_csr_chan_cnt #(
    parameter bfh_pkg::bfh_cfg_t Cfg       = bfh_pkg::BfhCfgEnc,
    parameter type               cnt_evt_t = bfh_pkg::chan_cnt_evt_t,
    parameter int unsigned       CountW    = 48
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic                                         evt_valid_i,
    input  cnt_evt_t                                     evt_i,
    input  logic     [         $clog2(Cfg.Channels)-1:0] read_channel_i,
    input  logic     [$clog2(bfh_pkg::ChanCounters)-1:0] read_counter_i,
    output logic     [                       CountW-1:0] read_value_o
);

  import bfh_pkg::*;

  localparam int unsigned Channels = Cfg.Channels;
  localparam int unsigned ChanBits = $clog2(Channels);
  localparam int unsigned Counters = ChanCounters;

  typedef logic [Counters-1:0][CountW-1:0] row_t;

  row_t                rows          [Channels];
  logic                stage_valid;
  logic [ChanBits-1:0] stage_channel;
  logic [Counters-1:0] stage_inc;
  row_t                stage_row;
  row_t                stage_sum;
  logic                forward;

  // ROW READ
  // The row written by the event in the second stage is forwarded to a
  // following event of the same channel, whose row read would miss it.
  assign forward = stage_valid && (stage_channel == evt_i.channel);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid   <= 1'b0;
      stage_channel <= '0;
      stage_inc     <= '0;
      stage_row     <= '0;
    end else begin
      stage_valid   <= evt_valid_i && (evt_i.inc != '0);
      stage_channel <= evt_i.channel;
      stage_inc     <= evt_i.inc;
      if (evt_valid_i) begin
        stage_row <= forward ? stage_sum : rows[evt_i.channel];
      end
    end
  end

  // INCREMENT AND WRITE BACK
  always_comb begin
    for (int k = 0; k < Counters; k++) begin
      stage_sum[k] = stage_row[k] + CountW'(stage_inc[k]);
    end
  end

  for (genvar c = 0; c < Channels; c++) begin : g_row
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rows[c] <= '0;
      end else if (stage_valid && (stage_channel == ChanBits'(c))) begin
        rows[c] <= stage_sum;
      end
    end
  end

  // HOST READ
  row_t read_row;

  assign read_row = rows[read_channel_i];

  always_comb begin
    read_value_o = '0;
    for (int k = 0; k < Counters; k++) begin
      if (read_counter_i == $bits(read_counter_i)'(k)) read_value_o = read_row[k];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(evt_valid_i))
  else $error("bfh_csr_chan_cnt: unknown event valid");
  assert property (@(posedge clk_i) disable iff (!rst_ni) evt_valid_i |-> !$isunknown(
      evt_i
  ) && (32'(evt_i.channel) < Channels))
  else $error("bfh_csr_chan_cnt: bad event");
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(read_counter_i) < Counters |-> !$isunknown(
      read_value_o
  ))
  else $error("bfh_csr_chan_cnt: unknown counter value");
`endif

endmodule

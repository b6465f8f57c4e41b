// Loss and eviction events of the gap table, with the entry count of each channel.
module bfh_gap_evt #(
    parameter bfh_pkg::bfh_cfg_t Cfg     = bfh_pkg::BfhCfgEnc,
    // Entry record of bfh_gap_mgr, whose widths follow Cfg
    parameter type               entry_t = logic,
    parameter type               op_t    = bfh_pkg::gap_op_t,
    parameter type               evt_t   = bfh_pkg::gap_evt_t
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    // Each user takes a few fields of an entry or operation.
    /* verilator lint_off UNUSEDSIGNAL */
    input  entry_t                              entry_i     [Cfg.GapEntries],
    input  op_t                                 op_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                op_valid_i,
    input  logic   [        Cfg.GapEntries-1:0] loss_pend_i,
    input  logic                                free_valid_i,
    input  logic                                evict_req_i,
    output logic                                loss_take_o,
    output logic   [$clog2(Cfg.GapEntries)-1:0] loss_index_o,
    output logic                                evt_valid_o,
    input  logic                                evt_ready_i,
    output evt_t                                evt_o,
    output logic                                gap_full_o
);

  import bfh_pkg::*;

  localparam int unsigned Entries = Cfg.GapEntries;
  localparam int unsigned Channels = Cfg.Channels;
  localparam int unsigned IdxBits = $clog2(Entries);
  localparam int unsigned ChanBits = $clog2(Channels);
  localparam int unsigned CountBits = $clog2(Entries + 1);
  // Cycles from an accepted eviction until its entry is offered as free
  localparam logic [2:0] EvictGap = 3'd5;
  localparam int unsigned AheadBits = $clog2(2 * Entries + 1);

  function automatic logic [IdxBits-1:0] lowest(input logic [Entries-1:0] vec);
    logic [IdxBits-1:0] index;
    index = '0;
    for (int i = Entries - 1; i >= 0; i--) begin
      if (vec[i]) index = IdxBits'(i);
    end
    return index;
  endfunction

  // ENTRIES PER CHANNEL
  logic [CountBits-1:0] chan_count_q[Channels];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < Channels; c++) begin
        chan_count_q[c] <= '0;
      end
    end else if (op_valid_i) begin
      unique case (op_i.op)
        GAP_OP_OPEN, GAP_OP_SPLIT: begin
          chan_count_q[op_i.channel] <= chan_count_q[op_i.channel] + 1'b1;
        end
        GAP_OP_CLOSE: begin
          chan_count_q[entry_i[op_i.index].channel] <=
              chan_count_q[entry_i[op_i.index].channel] - 1'b1;
        end
        GAP_OP_FLUSH: begin
          chan_count_q[op_i.channel] <= '0;
        end
        default: begin
        end
      endcase
    end
  end

  // EVICTION CANDIDATE
  logic [ Channels-1:0][CountBits-1:0] count_flat;
  logic [ ChanBits-1:0]                most_channel;
  logic [CountBits-1:0]                most_count;
  logic [  Entries-1:0]                cand_vec;
  logic                                cand_valid_q;
  logic [  IdxBits-1:0]                cand_index_q;
  logic [ ChanBits-1:0]                cand_channel_q;
  logic [     GenW-1:0]                cand_gen_q;

  always_comb begin
    for (int c = 0; c < Channels; c++) begin
      count_flat[c] = chan_count_q[c];
    end
    for (int i = 0; i < Entries; i++) begin
      cand_vec[i] = (entry_i[i].state != GAP_FREE) && entry_i[i].first &&
          (entry_i[i].channel == most_channel);
    end
  end

  bfh_seq_argmax #(
      .Values(Channels),
      .Width (CountBits)
  ) u_most (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .value_i(count_flat),
      .index_o(most_channel),
      .max_o  (most_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_valid_q   <= 1'b0;
      cand_index_q   <= '0;
      cand_channel_q <= '0;
      cand_gen_q     <= '0;
    end else begin
      cand_valid_q   <= (|cand_vec) && (most_count != '0);
      cand_index_q   <= lowest(cand_vec);
      cand_channel_q <= most_channel;
      cand_gen_q     <= entry_i[lowest(cand_vec)].gen;
    end
  end

  // EVENTS
  logic       evt_valid_q;
  evt_t       evt_q;
  logic       evt_load;
  logic       evict_go;
  logic [2:0] evict_wait_q;
  logic       loss_any;

  assign evt_load = !evt_valid_q || evt_ready_i;
  assign evict_go = !free_valid_i && evict_req_i && cand_valid_q && (evict_wait_q == '0) &&
      !(evt_valid_q && evt_q.kind == GAP_EVT_EVICT);
  assign loss_take_o = evt_load && !evict_go && loss_any;

  // Pending losses are taken round robin from the entry after the one taken
  // last. Taking the lowest first let an entry that was declared lost again
  // and again hold back every entry above it.
  bfh_gap_rr #(
      .Requests(Entries)
  ) u_loss (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (loss_pend_i),
      .take_i (loss_take_o),
      .valid_o(loss_any),
      .index_o(loss_index_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_valid_q  <= 1'b0;
      evt_q        <= '0;
      evict_wait_q <= '0;
      gap_full_o   <= 1'b0;
    end else begin
      gap_full_o <= evt_load && evict_go;
      if (evt_load && evict_go) begin
        evt_valid_q   <= 1'b1;
        evt_q         <= '0;
        evt_q.kind    <= GAP_EVT_EVICT;
        evt_q.index   <= cand_index_q;
        evt_q.channel <= cand_channel_q;
        evt_q.gen     <= cand_gen_q;
        evict_wait_q  <= EvictGap;
      end else begin
        if (loss_take_o) begin
          evt_valid_q   <= 1'b1;
          evt_q         <= '0;
          evt_q.kind    <= GAP_EVT_LOST;
          evt_q.index   <= loss_index_o;
          evt_q.channel <= entry_i[loss_index_o].channel;
          evt_q.gen     <= entry_i[loss_index_o].gen;
        end else if (evt_load) begin
          evt_valid_q <= 1'b0;
        end
        // The wait runs once the eviction is taken, also while a report
        // holds the register. The eviction cannot load again while it runs,
        // so after an eviction a pending report always goes next.
        if (!(evt_valid_q && evt_q.kind == GAP_EVT_EVICT) && evict_wait_q != '0) begin
          evict_wait_q <= evict_wait_q - 1'b1;
        end
      end
    end
  end

  assign evt_valid_o = evt_valid_q;
  assign evt_o = evt_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   evt_valid_o && !evt_ready_i |=> evt_valid_o && $stable(
      evt_o
  ))
  else $error("bfh_gap_evt: event changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {op_valid_i, evt_ready_i, evict_req_i}
  ))
  else $error("bfh_gap_evt: unknown control input");
  assert property (@(posedge clk_i) disable iff (!rst_ni) loss_take_o |-> loss_pend_i[loss_index_o])
  else $error("bfh_gap_evt: loss taken for an entry with none pending");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   evt_valid_q && evt_q.kind == GAP_EVT_EVICT |-> evict_wait_q != '0)
  else $error("bfh_gap_evt: eviction held with its wait run out");

  // report order: while a loss waits, one report of each other entry and an
  // eviction before each report, its own included, are loaded ahead of it at most

  for (genvar i = 0; i < Entries; i++) begin : g_ahead
    logic [AheadBits-1:0] ahead_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ahead_q <= '0;
      end else if (!loss_pend_i[i]) begin
        ahead_q <= '0;
      end else if (evt_load && (evict_go || loss_take_o) && ahead_q != '1 &&
                   !(loss_take_o && loss_index_o == IdxBits'(i))) begin
        ahead_q <= ahead_q + 1'b1;
      end
    end

    assert property (@(posedge clk_i) disable iff (!rst_ni) ahead_q <= AheadBits'(2 * Entries - 1))
    else $error("bfh_gap_evt: loss of entry %0d passed by %0d events", i, ahead_q);
  end
`endif

endmodule

// Request service of the gap table: requests to retx_if one at a time, cancels and range reads.
module bfh_gap_req #(
    parameter bfh_pkg::bfh_cfg_t Cfg      = bfh_pkg::BfhCfgEnc,
    // Entry record of bfh_gap_mgr, whose widths follow Cfg
    parameter type               entry_t  = logic,
    parameter type               req_t    = bfh_pkg::retx_req_t,
    parameter type               cancel_t = bfh_pkg::retx_cancel_t,
    parameter type               read_t   = bfh_pkg::retx_read_t,
    parameter type               range_t  = bfh_pkg::retx_range_t
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // Each user takes a few fields of an entry.
    /* verilator lint_off UNUSEDSIGNAL */
    input  entry_t                               entry_i           [Cfg.GapEntries],
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic    [        Cfg.GapEntries-1:0] req_pend_i,
    input  logic    [        Cfg.GapEntries-1:0] split_i,
    input  logic    [        Cfg.GapEntries-1:0] cancel_pend_i,
    input  logic    [        Cfg.GapEntries-1:0] kill_i,
    // flags that the service clears
    output logic                                 pend_clear_o,
    output logic    [$clog2(Cfg.GapEntries)-1:0] pend_clear_index_o,
    output logic                                 issue_o,
    output logic                                 cancel_take_o,
    output logic    [$clog2(Cfg.GapEntries)-1:0] cancel_index_o,
    // retransmission
    output logic                                 req_valid_o,
    input  logic                                 req_ready_i,
    output req_t                                 req_o,
    output logic                                 cancel_valid_o,
    output cancel_t                              cancel_o,
    input  logic                                 range_valid_i,
    input  read_t                                range_req_i,
    output range_t                               range_o
);

  import bfh_pkg::*;

  localparam int unsigned Entries = Cfg.GapEntries;
  localparam int unsigned IdxBits = $clog2(Entries);
  localparam int unsigned SeqBits = Cfg.SeqWidth;
  localparam int unsigned OffBits = (SeqBits < OffsetW) ? SeqBits : OffsetW;
  localparam int unsigned CountMax = 65535;

  function automatic logic [IdxBits-1:0] lowest(input logic [Entries-1:0] vec);
    logic [IdxBits-1:0] index;
    index = '0;
    for (int i = Entries - 1; i >= 0; i--) begin
      if (vec[i]) index = IdxBits'(i);
    end
    return index;
  endfunction

  function automatic logic is_open(input gap_state_e state);
    return (state == GAP_WAIT_PEER) || (state == GAP_REQUESTED);
  endfunction

  // A gap lies inside the window, so its span is exact on the offset bits.
  function automatic logic [15:0] request_count(input logic [OffBits-1:0] lo,
                                                input logic [OffBits-1:0] hi);
    logic [OffBits-1:0] diff;
    logic [  OffBits:0] span;
    diff = hi - lo;
    span = (OffBits + 1)'(diff) + 1'b1;
    if (32'(span) > CountMax) return 16'(CountMax);
    return 16'(span);
  endfunction

  // SERVICE
  // Every entry at a deadline moves on its schedule in the same cycle. The
  // requests this leaves pending are sent one at a time, picked round robin,
  // so a slow retx_if delays a request but never the loss.
  logic                 svc_valid_q;
  logic   [IdxBits-1:0] svc_index_q;
  logic   [   GenW-1:0] svc_gen_q;
  /* verilator lint_off UNUSEDSIGNAL */
  entry_t               svc_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                 svc_live;
  logic                 svc_killed;
  logic                 svc_request;
  logic                 svc_done;
  logic                 svc_load;
  logic   [Entries-1:0] pick_req;
  logic                 pick_valid;
  logic   [IdxBits-1:0] pick_index;
  logic                 req_valid_q;
  req_t                 req_q;
  logic                 req_free;

  assign svc_entry = entry_i[svc_index_q];
  assign svc_live = svc_valid_q && is_open(
      svc_entry.state
  ) && !svc_entry.expired && (svc_entry.gen == svc_gen_q) && req_pend_i[svc_index_q];
  assign svc_killed = kill_i[svc_index_q];
  assign req_free = !req_valid_q || req_ready_i;
  assign svc_request = svc_live && !svc_killed && req_free;
  assign svc_done = !svc_live || svc_killed || svc_request;
  assign svc_load = pick_valid && (!svc_valid_q || svc_done);

  // The kill term is left out of the flag clear because an operation that
  // kills the entry clears its flag anyway. This keeps the operation off the
  // flags that a split copies from its parent.
  assign pend_clear_o = (svc_live && req_free) || (svc_valid_q && !svc_live);
  assign pend_clear_index_o = svc_index_q;
  assign issue_o = svc_request;

  always_comb begin
    pick_req = req_pend_i;
    if (svc_valid_q) begin
      pick_req[svc_index_q] = 1'b0;
    end
  end

  bfh_gap_rr #(
      .Requests(Entries)
  ) u_pick (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (pick_req),
      .take_i (svc_load),
      .valid_o(pick_valid),
      .index_o(pick_index)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      svc_valid_q <= 1'b0;
      svc_index_q <= '0;
      svc_gen_q   <= '0;
    end else if (svc_load) begin
      svc_valid_q <= 1'b1;
      svc_index_q <= pick_index;
      svc_gen_q   <= entry_i[pick_index].gen;
    end else if (svc_done) begin
      svc_valid_q <= 1'b0;
    end
  end

  // REQUEST REGISTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_q       <= '0;
    end else if (svc_request) begin
      req_valid_q   <= 1'b1;
      req_q         <= '0;
      req_q.index   <= svc_index_q;
      req_q.gen     <= svc_entry.gen;
      req_q.channel <= svc_entry.channel;
      req_q.lo      <= svc_entry.lo;
      req_q.count   <= request_count(svc_entry.lo[OffBits-1:0], svc_entry.hi[OffBits-1:0]);
    end else if (req_ready_i) begin
      req_valid_q <= 1'b0;
    end
  end

  assign req_valid_o = req_valid_q;
  assign req_o = req_q;

  // CANCELS
  // A cancel waits while its entry's request is still offered, so retx_if
  // never sees the cancel ahead of the request.
  logic [Entries-1:0] cancel_vec;

  always_comb begin
    cancel_vec = cancel_pend_i;
    if (req_valid_q) begin
      cancel_vec[req_q.index] = 1'b0;
    end
  end

  assign cancel_take_o  = |cancel_vec;
  assign cancel_index_o = lowest(cancel_vec);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cancel_valid_o <= 1'b0;
      cancel_o       <= '0;
    end else begin
      cancel_valid_o <= cancel_take_o;
      cancel_o       <= '0;
      cancel_o.index <= cancel_index_o;
      cancel_o.gen   <= entry_i[cancel_index_o].gen;
    end
  end

  // RANGE READ
  // retx_if reads a request's range as it builds the frame. The answer is
  // registered, so it shows the entry as it was in the cycle of the read. An
  // entry split since its request was issued tells retx_if to keep the
  // request's end, which covers the part above the split.
  /* verilator lint_off UNUSEDSIGNAL */
  entry_t range_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic   range_live;

  assign range_entry = entry_i[range_req_i.index];
  assign range_live = is_open(
      range_entry.state
  ) && !range_entry.expired && (range_entry.gen == range_req_i.gen);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      range_o <= '0;
    end else begin
      range_o.hit <= range_valid_i && range_live;
      if (range_valid_i) begin
        range_o.split <= split_i[range_req_i.index];
        range_o.lo    <= range_entry.lo;
        range_o.count <= request_count(range_entry.lo[OffBits-1:0], range_entry.hi[OffBits-1:0]);
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   svc_request |-> (SeqBits'(svc_entry.hi - svc_entry.lo) >> OffBits) == '0)
  else $error("bfh_gap_req: requested range wider than the window");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   req_valid_o && !req_ready_i |=> req_valid_o && $stable(
      req_o
  ))
  else $error("bfh_gap_req: request changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({req_ready_i, range_valid_i}))
  else $error("bfh_gap_req: unknown request ready or range read");
`endif

endmodule

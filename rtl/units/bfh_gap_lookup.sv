// Range lookup and neighbour read of the gap table.
module bfh_gap_lookup #(
    parameter bfh_pkg::bfh_cfg_t Cfg      = bfh_pkg::BfhCfgEnc,
    // Entry record of bfh_gap_mgr, whose widths follow Cfg
    parameter type               entry_t  = logic,
    parameter type               lookup_t = bfh_pkg::gap_lookup_t,
    parameter type               hit_t    = bfh_pkg::gap_hit_t
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // Each user takes a few fields of an entry.
    /* verilator lint_off UNUSEDSIGNAL */
    input  entry_t                               entry_i          [Cfg.GapEntries],
    input  lookup_t                              lookup_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                 lookup_by_index_i,
    input  logic    [$clog2(Cfg.GapEntries)-1:0] lookup_index_i,
    output hit_t                                 hit_o,
    output logic    [         bfh_pkg::GenW-1:0] hit_gen_o,
    output logic    [  $clog2(Cfg.Channels)-1:0] hit_channel_o,
    output logic                                 hit_next_valid_o,
    output logic    [$clog2(Cfg.GapEntries)-1:0] hit_next_index_o,
    input  logic    [$clog2(Cfg.GapEntries)-1:0] read_index_i,
    output hit_t                                 read_o
);

  import bfh_pkg::*;

  localparam int unsigned Entries = Cfg.GapEntries;
  localparam int unsigned IdxBits = $clog2(Entries);
  localparam int unsigned SeqBits = Cfg.SeqWidth;
  localparam int unsigned OffBits = (SeqBits < OffsetW) ? SeqBits : OffsetW;

  // MATCH
  // A range test on 16-bit offsets is exact because every sequence that is
  // looked up lies inside the window, which is at most 2^15 wide. The sign
  // of each offset is formed from a prefix compare of the bits below it,
  // because synthesis built the subtractions as ripple chains on the path
  // from the lookup to the hit.
  function automatic logic less_than(input logic [OffBits-2:0] a, input logic [OffBits-2:0] b);
    logic [OffBits-2:0] lt;
    logic [OffBits-2:0] eq;
    lt = ~a & b;
    eq = ~(a ^ b);
    for (int span = 1; span < OffBits - 1; span = span * 2) begin
      for (int i = OffBits - 2; i >= span; i--) begin
        lt[i] = lt[i] | (eq[i] & lt[i-span]);
        eq[i] = eq[i] & eq[i-span];
      end
    end
    return lt[OffBits-2];
  endfunction

  logic [Entries-1:0] live;
  logic [Entries-1:0] lookup_match;

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      logic [OffBits-1:0] seq;
      logic [OffBits-1:0] lo;
      logic [OffBits-1:0] hi;
      logic               below_lo;
      logic               above_hi;
      seq = lookup_i.seq[OffBits-1:0];
      lo = entry_i[i].lo[OffBits-1:0];
      hi = entry_i[i].hi[OffBits-1:0];
      below_lo = seq[OffBits-1] ^ lo[OffBits-1] ^ less_than(seq[OffBits-2:0], lo[OffBits-2:0]);
      above_hi = hi[OffBits-1] ^ seq[OffBits-1] ^ less_than(hi[OffBits-2:0], seq[OffBits-2:0]);
      live[i] = entry_i[i].state != GAP_FREE;
      lookup_match[i] = live[i] && (entry_i[i].channel == lookup_i.channel) && !below_lo &&
          !above_hi;
    end
  end

  // GATHER
  // The ranges of a channel never overlap, so at most one entry matches. A
  // lookup by index decodes its index into the same select, and one AND-OR
  // gathers the entry for both kinds. The index is encoded from the one-hot
  // select rather than by priority.
  logic   [       Entries-1:0] select;
  logic   [$bits(entry_t)-1:0] gather;
  logic   [       IdxBits-1:0] hit_index;
  /* verilator lint_off UNUSEDSIGNAL */
  entry_t                      hit_entry;
  entry_t                      read_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      select[i] = lookup_by_index_i ? (lookup_index_i == IdxBits'(i)) : lookup_match[i];
    end
  end

  always_comb begin
    gather    = '0;
    hit_index = '0;
    for (int i = 0; i < Entries; i++) begin
      if (select[i]) begin
        gather    = gather | entry_i[i];
        hit_index = hit_index | IdxBits'(i);
      end
    end
  end

  assign hit_entry  = entry_t'(gather);
  assign read_entry = entry_i[read_index_i];

  // RESULTS
  // The hit is registered here and read in the decision stage, so the
  // lookup is no path from port to port. The read is answered at once.
  hit_t hit_d;

  always_comb begin
    hit_d           = '0;
    hit_d.hit       = lookup_i.valid && ((select & live) != '0);
    hit_d.index     = hit_index;
    hit_d.state     = hit_entry.state;
    hit_d.lo        = hit_entry.lo;
    hit_d.hi        = hit_entry.hi;
    hit_d.ins       = hit_entry.ins;
    hit_d.ins_none  = hit_entry.first;
    read_o          = '0;
    read_o.hit      = read_entry.state != GAP_FREE;
    read_o.index    = read_index_i;
    read_o.state    = read_entry.state;
    read_o.lo       = read_entry.lo;
    read_o.hi       = read_entry.hi;
    read_o.ins      = read_entry.ins;
    read_o.ins_none = read_entry.first;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_o            <= '0;
      hit_gen_o        <= '0;
      hit_channel_o    <= '0;
      hit_next_valid_o <= 1'b0;
      hit_next_index_o <= '0;
    end else begin
      hit_o            <= hit_d;
      hit_gen_o        <= hit_entry.gen;
      hit_channel_o    <= hit_entry.channel;
      hit_next_valid_o <= hit_entry.next_valid;
      hit_next_index_o <= hit_entry.next;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   lookup_i.valid && !lookup_by_index_i |-> $onehot0(
      lookup_match
  ))
  else $error("bfh_gap_lookup: lookup matches two entries");
`endif

endmodule

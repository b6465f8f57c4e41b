// GHASH over four interleaved lanes, tag check and verdicts in packet order.
module bfh_ghash #(
    parameter bfh_pkg::bfh_cfg_t Cfg       = bfh_pkg::BfhCfgEnc,
    parameter type               blk_t     = bfh_pkg::line_blk_t,
    parameter type               desc_t    = bfh_pkg::pkt_desc_t,
    parameter type               key_rsp_t = bfh_pkg::key_rsp_t
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          blk_valid_i,
    input  blk_t                          blk_i,
    input  desc_t                         desc_i,           // with START
    input  key_rsp_t                      key_i,            // with START
    input  logic                          ekj0_valid_i,
    input  logic     [bfh_pkg::BeatW-1:0] ekj0_i,
    output logic                          verdict_soon_o,   // a verdict follows next cycle
    output logic                          verdict_valid_o,
    output logic                          verdict_pass_o,
    output logic                          verdict_miss_o    // key miss, with the verdict
);

  import bfh_pkg::*;

  localparam int unsigned Lanes = 4;
  localparam int unsigned LaneW = $clog2(Lanes);
  localparam int unsigned LeftW = $clog2(MaxTextBlocks + 3);
  localparam int unsigned MultStages = 3;
  localparam int unsigned TagDepth = 2;
  localparam int unsigned ResultDepth = 8;
  localparam int unsigned MaskDepth = 2;
  localparam int unsigned AesDepth = 15;  // START to E_K(J0) in bfh_aes_ctr
  localparam int unsigned SelectCopies = 4;
  localparam int unsigned SelectBits = BeatW / SelectCopies;

  typedef struct packed {
    logic [LaneW-1:0] lane;
    logic             final_block;  // multiplied by its own power, then folded
    logic             last;         // length block, closes the packet
  } side_t;

  typedef struct packed {
    logic [BeatW-1:0] tag;
    logic             ok;    // key hit and not marked bad
    logic             miss;
  } tag_entry_t;

  typedef struct packed {
    logic [BeatW-1:0] diff;  // GHASH result XOR received tag
    logic             ok;
    logic             miss;
  } result_t;

  logic is_start;
  logic is_text;
  logic is_tag;
  logic take;

  logic [BeatW-1:0] pkt_h[Lanes];  // H^1 .. H^4
  logic pkt_hit;
  logic [LenW-1:0] pkt_text_bytes;
  logic [LeftW-1:0] pkt_left;  // blocks still to come
  logic [LaneW-1:0] pkt_lane;
  logic [Lanes-1:0] pkt_power;  // one-hot power of the next block
  logic pkt_wrapped;  // every lane holds a block of this packet

  logic [BeatW-1:0] key_h[Lanes];
  logic [LeftW-1:0] start_left;
  logic [LeftW-1:0] left_now;
  logic [LaneW-1:0] lane_now;
  logic fresh;
  logic final_now;
  logic [LeftW-1:0] next_left;
  logic [Lanes-1:0] next_power;
  logic [Lanes-1:0] start_power;
  logic [BeatW-1:0] power;
  logic [BeatW-1:0] block;
  logic [BeatW-1:0] operand;

  logic [BeatW-1:0] lane_acc[Lanes];
  side_t side[MultStages];
  logic [MultStages-1:0] side_valid;
  logic mult_valid;
  logic [BeatW-1:0] product;
  logic fold_any;
  logic [BeatW-1:0] fold_acc;
  logic [BeatW-1:0] sum;
  logic close;

  tag_entry_t tag_head;
  logic tag_ready;
  logic tag_valid;
  logic [$clog2(TagDepth+1)-1:0] tag_count;
  result_t result_head;
  logic result_ready;
  logic result_valid;
  logic [$clog2(ResultDepth+1)-1:0] result_count;
  logic [BeatW-1:0] mask_head;
  logic [BeatW-1:0] mask_queue_head;
  logic mask_ready;
  logic mask_valid;
  logic mask_queued;
  logic mask_bypass;
  logic mask_push;
  logic [$clog2(MaskDepth+1)-1:0] mask_count;
  logic mask_queued_next;
  logic result_valid_next;
  logic [AesDepth-2:0] start_pipe_q;  // bit k: a START k + 1 cycles ago
  logic ekj0_next;  // E_K(J0) arrives next cycle
  logic decide_q;  // result and E_K(J0) meet this cycle
  logic decide;
  logic unused_fields;

  // Record fields that GHASH does not use
  assign unused_fields = ^{desc_i.line, desc_i.channel, desc_i.epoch, desc_i.seq,
                           desc_i.msg_count, desc_i.time_stamp, key_i.aes256, key_i.key,
                           key_i.salt};

  assign is_start = blk_valid_i && (blk_i.kind == BLK_START);
  assign is_text = blk_valid_i && (blk_i.kind == BLK_TEXT);
  assign is_tag = blk_valid_i && (blk_i.kind == BLK_TAG);
  assign take = is_start || is_text || is_tag;

  // BLOCK PLAN
  // A packet has the AAD, its text blocks and the length block. Block i of
  // m uses lane (i - 1) mod 4. The last four blocks are multiplied by
  // H^(m - i + 1) and folded, every earlier block by H^4.
  assign key_h[0] = key_i.h1;
  assign key_h[1] = key_i.h2;
  assign key_h[2] = key_i.h3;
  assign key_h[3] = key_i.h4;

  assign start_left = LeftW'((desc_i.text_bytes + LenW'(KeepW - 1)) >> $clog2(KeepW)) + LeftW'(2);
  assign left_now = is_start ? start_left : pkt_left;
  assign lane_now = is_start ? '0 : pkt_lane;
  assign fresh = is_start || !pkt_wrapped;
  assign final_now = (left_now <= LeftW'(Lanes));

  // The power select is one-hot and never waits for the block count. The
  // AAD block takes H^2, H^3 or H^4 by the text length, and the power of
  // every later block is planned one take ahead.
  assign start_power[0] = 1'b0;
  assign start_power[1] = (desc_i.text_bytes == '0);
  assign start_power[2] = (desc_i.text_bytes != '0) && (desc_i.text_bytes <= LenW'(KeepW));
  assign start_power[3] = (desc_i.text_bytes > LenW'(KeepW));

  assign next_left = left_now - 1'b1;
  for (genvar k = 0; k < Lanes; k++) begin : gen_next_power
    if (k < Lanes - 1) begin : gen_final
      assign next_power[k] = (next_left == LeftW'(k + 1));
    end else begin : gen_full
      assign next_power[k] = (next_left >= LeftW'(k + 1));
    end
  end

  always_comb begin
    power = '0;
    for (int k = 0; k < Lanes; k++) begin
      power = power | ({BeatW{is_start && start_power[k]}} & key_h[k]) |
          ({BeatW{!is_start && pkt_power[k]}} & pkt_h[k]);
    end
  end

  always_comb begin
    if (is_tag) begin
      block = {64'(ClearHdrBytes * 8), 61'(pkt_text_bytes), 3'b000};
    end else begin
      block = blk_i.data;
    end
  end

  assign operand = (fresh ? '0 : lane_acc[lane_now]) ^ block;

  // PACKET STATE
  always_ff @(posedge clk_i) begin
    if (is_start) begin
      pkt_h          <= key_h;
      pkt_hit        <= key_i.hit;
      pkt_text_bytes <= desc_i.text_bytes;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pkt_left    <= '0;
      pkt_lane    <= '0;
      pkt_power   <= '0;
      pkt_wrapped <= 1'b0;
    end else if (take) begin
      pkt_left    <= next_left;
      pkt_power   <= next_power;
      pkt_lane    <= lane_now + 1'b1;
      pkt_wrapped <= (lane_now == LaneW'(Lanes - 1)) || (pkt_wrapped && !is_start);
    end
  end

  // MULTIPLIER
  bfh_gf_mult mult (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (take),
      .a_i      (operand),
      .b_i      (power),
      .valid_o  (mult_valid),
      .product_o(product)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      side_valid <= '0;
    end else begin
      side_valid <= {side_valid[MultStages-2:0], take};
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      side[0] <= '{lane: lane_now, final_block: final_now, last: is_tag};
    end
    for (int s = 1; s < MultStages; s++) begin
      if (side_valid[s-1]) begin
        side[s] <= side[s-1];
      end
    end
  end

  // LANES AND FOLD
  // A product of a final block is never read back by its lane, because the
  // next packet starts its lanes from zero.
  always_ff @(posedge clk_i) begin
    if (mult_valid) begin
      lane_acc[side[MultStages-1].lane] <= product;
    end
  end

  assign sum   = (fold_any ? fold_acc : '0) ^ product;
  assign close = mult_valid && side[MultStages-1].last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fold_any <= 1'b0;
    end else if (mult_valid && side[MultStages-1].final_block) begin
      fold_any <= !side[MultStages-1].last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (mult_valid && side[MultStages-1].final_block) begin
      fold_acc <= sum;
    end
  end

  // TAG CHECK
  // Results and E_K(J0) queue apart because either can come first: short
  // packets finish GHASH before their E_K(J0) leaves the AES pipeline.
  bfh_fifo #(
      .T    (tag_entry_t),
      .Depth(TagDepth)
  ) tag_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (is_tag),
      .in_ready_o (tag_ready),
      .in_data_i  ('{tag: blk_i.data, ok: pkt_hit && !blk_i.bad, miss: !pkt_hit}),
      .out_valid_o(tag_valid),
      .out_ready_i(close),
      .out_data_o (tag_head),
      .count_o    (tag_count)
  );

  bfh_fifo #(
      .T    (result_t),
      .Depth(ResultDepth)
  ) result_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (close),
      .in_ready_o (result_ready),
      .in_data_i  ('{diff: sum ^ tag_head.tag, ok: tag_head.ok, miss: tag_head.miss}),
      .out_valid_o(result_valid),
      .out_ready_i(decide),
      .out_data_o (result_head),
      .count_o    (result_count)
  );

  // Copies of the queue's valid flag for the mask select
  // The flag comes from the queue count, and as one net it would carry the
  // select of all 128 bits on the way to verdict_soon_o. Registers that
  // synthesis keeps apart hold it for the next cycle instead.
  (* keep *)
  logic [SelectCopies-1:0] mask_select_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_select_q <= '0;
    end else begin
      mask_select_q <= {SelectCopies{mask_queued_next}};
    end
  end

  // E_K(J0) leaves the AES pipeline from a register, so a result that is
  // already waiting takes it in the same cycle and it never enters the queue.
  assign mask_bypass = !mask_queued && ekj0_valid_i;
  assign mask_valid  = mask_queued || ekj0_valid_i;
  for (genvar b = 0; b < BeatW; b++) begin : gen_mask_bit
    assign mask_head[b] = mask_select_q[b/SelectBits] ? mask_queue_head[b] : ekj0_i[b];
  end
  assign mask_push = ekj0_valid_i && !(mask_bypass && result_valid);

  bfh_fifo #(
      .T    (logic [BeatW-1:0]),
      .Depth(MaskDepth)
  ) mask_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (mask_push),
      .in_ready_o (mask_ready),
      .in_data_i  (ekj0_i),
      .out_valid_o(mask_queued),
      .out_ready_i(decide),
      .out_data_o (mask_queue_head),
      .count_o    (mask_count)
  );

  // DECISION
  // AES never stalls, so E_K(J0) arrives a fixed time after its START. A
  // shift register of STARTs tells a cycle ahead that it comes, and the
  // decision of the next cycle is registered from the queue states.
  // verdict_soon_o then leaves from a register instead of following the
  // E_K(J0) valid of AES straight through to the verdict buffer.
  assign mask_queued_next = mask_push || (mask_count > 1) || (mask_queued && !decide);
  assign result_valid_next = close || (result_count > 1) || (result_valid && !decide);
  assign ekj0_next = start_pipe_q[AesDepth-2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_pipe_q <= '0;
      decide_q     <= 1'b0;
    end else begin
      start_pipe_q <= {start_pipe_q[AesDepth-3:0], is_start};
      decide_q     <= result_valid_next && (mask_queued_next || ekj0_next);
    end
  end

  assign decide = decide_q;
  assign verdict_soon_o = decide_q;

  // VERDICT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      verdict_valid_o <= 1'b0;
      verdict_pass_o  <= 1'b0;
      verdict_miss_o  <= 1'b0;
    end else begin
      verdict_valid_o <= decide;
      verdict_pass_o  <= decide && result_head.ok && ((result_head.diff ^ mask_head) == '0);
      verdict_miss_o  <= decide && result_head.miss;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  int unsigned open_packets;
  logic [LaneW-1:0] power_index;

  assign power_index = final_now ? LaneW'(left_now - 1'b1) : LaneW'(Lanes - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_packets <= 0;
    end else begin
      open_packets <= open_packets + (is_tag ? 1 : 0) - (verdict_valid_o ? 1 : 0);
    end
  end

  initial begin
    assert (Cfg.Encrypted == 1)
    else $error("bfh_ghash: needs the encrypted build");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({blk_valid_i, ekj0_valid_i}))
  else $error("bfh_ghash: unknown valid");
  assert property (@(posedge clk_i) disable iff (!rst_ni) is_start |-> pkt_left == '0)
  else $error("bfh_ghash: START before the previous packet's TAG");
  assert property (@(posedge clk_i) disable iff (!rst_ni) is_text |-> pkt_left > LeftW'(1))
  else $error("bfh_ghash: text block beyond the descriptor's length");
  assert property (@(posedge clk_i) disable iff (!rst_ni) is_tag |-> pkt_left == LeftW'(1))
  else $error("bfh_ghash: TAG before the last text block");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   take |-> power == (is_start ? key_h[power_index] : pkt_h[power_index]))
  else $error("bfh_ghash: power select differs from the block plan");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   take && !fresh |-> !(side_valid[0] && side[0].lane == lane_now)
                                   && !(side_valid[1] && side[1].lane == lane_now)
                                   && !(side_valid[2] && side[2].lane == lane_now))
  else $error("bfh_ghash: lane read while its product is in flight");
  assert property (@(posedge clk_i) disable iff (!rst_ni) mult_valid == side_valid[MultStages-1])
  else $error("bfh_ghash: multiplier and sideband out of step");
  assert property (@(posedge clk_i) disable iff (!rst_ni) is_tag |-> tag_ready)
  else $error("bfh_ghash: tag queue overflow");
  assert property (@(posedge clk_i) disable iff (!rst_ni) tag_count == ($bits(
      tag_count
  ))'(side_valid[0] && side[0].last) + ($bits(
      tag_count
  ))'(side_valid[1] && side[1].last) + ($bits(
      tag_count
  ))'(side_valid[2] && side[2].last))
  else $error("bfh_ghash: queued tags differ from length blocks in flight");
  assert property (@(posedge clk_i) disable iff (!rst_ni) close |-> tag_valid && result_ready)
  else $error("bfh_ghash: result without its tag, or result queue overflow");
  assert property (@(posedge clk_i) disable iff (!rst_ni) mask_push |-> mask_ready)
  else $error("bfh_ghash: E_K(J0) queue overflow");
  assert property (@(posedge clk_i) disable iff (!rst_ni) ekj0_next |=> ekj0_valid_i)
  else $error("bfh_ghash: E_K(J0) later than planned");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !ekj0_next |=> !ekj0_valid_i)
  else $error("bfh_ghash: E_K(J0) earlier than planned");
  assert property (@(posedge clk_i) disable iff (!rst_ni) decide == (result_valid && mask_valid))
  else $error("bfh_ghash: registered decision differs from the queues");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   mask_select_q == {SelectCopies{mask_queued}})
  else $error("bfh_ghash: mask select copies differ from the queue");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ekj0_valid_i && result_valid && !mask_queued |=> verdict_valid_o)
  else $error("bfh_ghash: waiting result missed the E_K(J0) bypass");
  assert property (@(posedge clk_i) disable iff (!rst_ni) verdict_valid_o |-> open_packets != 0)
  else $error("bfh_ghash: verdict without a packet");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   close && result_count == '0 && mask_count != '0 |-> ##2 verdict_valid_o)
  else $error("bfh_ghash: verdict latency with E_K(J0) waiting");
  assert property (@(posedge clk_i) disable iff (!rst_ni) is_tag |-> ##MultStages close)
  else $error("bfh_ghash: length block latency");
  assert property (@(posedge clk_i) disable iff (!rst_ni) verdict_valid_o |-> !$isunknown(
      verdict_pass_o
  ))
  else $error("bfh_ghash: unknown verdict");
`endif

endmodule

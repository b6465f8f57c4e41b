// AES-GCM counter mode for one line: keystream per block and plaintext out.
module bfh_aes_ctr #(
    parameter bfh_pkg::bfh_cfg_t Cfg = bfh_pkg::BfhCfgEnc,
    parameter type blk_t = bfh_pkg::line_blk_t,
    parameter type desc_t = bfh_pkg::pkt_desc_t,
    parameter type key_rsp_t = bfh_pkg::key_rsp_t
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          blk_valid_i,
    input  blk_t                          blk_i,
    input  desc_t                         desc_i,         // with START
    input  key_rsp_t                      key_i,          // with START
    output logic                          plain_valid_o,
    output logic     [bfh_pkg::BeatW-1:0] plain_o,
    output logic                          ekj0_valid_o,
    output logic     [bfh_pkg::BeatW-1:0] ekj0_o
);

  import bfh_pkg::*;

  localparam int unsigned Rounds = 14;
  localparam int unsigned Depth = Rounds + 1;  // issue register and one per round
  localparam int unsigned DelayEntries = 2 ** $clog2(Depth + 1);
  localparam int unsigned PtrW = $clog2(DelayEntries);
  localparam int unsigned CtrW = $clog2(MaxTextBlocks + 2);
  localparam int unsigned KeyW = 256;
  localparam int unsigned BlockW = 128;

  typedef struct packed {
    logic [BeatW-1:0] data;
    logic [KeepW-1:0] keep;
  } cipher_t;

  logic                  is_start;
  logic                  is_text;
  logic                  issue;
  logic    [ BlockW-1:0] first_key128;
  logic    [   KeyW-1:0] start_keys;
  logic    [   KeyW-1:0] issue_keys;
  logic                  issue_aes256;
  logic    [ BlockW-1:0] issue_block;
  logic    [  KeepW-1:0] issue_keep;

  logic    [   KeyW-1:0] pkt_keys;  // round keys 0 and 1 of the packet's key
  logic                  pkt_aes256;
  logic    [       31:0] pkt_salt;
  logic    [   SeqW-1:0] pkt_seq;
  logic    [   CtrW-1:0] pkt_counter;
  logic    [   LenW-1:0] pkt_left;  // text bytes not yet issued

  logic                  stage_valid                                         [    Rounds+1];
  logic                  stage_aes256                                        [    Rounds+1];
  logic    [ BlockW-1:0] stage_state                                         [    Rounds+1];
  logic    [   KeyW-1:0] stage_keys                                          [      Rounds];
  logic                  stage_j0                                            [    Rounds+1];
  logic    [   KeyW-1:0] unused_keys;

  cipher_t               delay                                               [DelayEntries];
  logic    [   PtrW-1:0] delay_ptr;
  cipher_t               delayed;
  logic    [KeepW*8-1:0] delayed_mask;
  logic                  text_out;
  logic                  unused_fields;

  // Record fields that counter mode does not use
  assign unused_fields = ^{blk_i.bad, desc_i.line, desc_i.channel, desc_i.epoch,
                           desc_i.msg_count, desc_i.time_stamp, key_i.hit, key_i.h1,
                           key_i.h2, key_i.h3, key_i.h4};

  assign is_start = blk_valid_i && (blk_i.kind == BLK_START);
  assign is_text = blk_valid_i && (blk_i.kind == BLK_TEXT);
  assign issue = is_start || is_text;

  // KEY SNAPSHOT
  // Round keys 0 and 1 enter the pipeline. For AES-128 round key 1 is one
  // schedule step from the raw key, for AES-256 it is the key's second half.
  bfh_aes_key_step first_step (
      .aes256_i(1'b0),
      .round_i (4'd0),
      .keys_i  ({key_i.key[KeyW-1:BlockW], key_i.key[KeyW-1:BlockW]}),
      .next_o  (first_key128)
  );

  assign start_keys = key_i.aes256 ? key_i.key : {key_i.key[KeyW-1:BlockW], first_key128};

  always_ff @(posedge clk_i) begin
    if (is_start) begin
      pkt_keys   <= start_keys;
      pkt_aes256 <= key_i.aes256;
      pkt_salt   <= key_i.salt;
      pkt_seq    <= desc_i.seq;
    end
  end

  // COUNTER AND TEXT LENGTH
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pkt_counter <= '0;
      pkt_left    <= '0;
    end else if (is_start) begin
      pkt_counter <= CtrW'(2);
      pkt_left    <= desc_i.text_bytes;
    end else if (is_text) begin
      pkt_counter <= pkt_counter + 1'b1;
      pkt_left    <= (pkt_left > LenW'(KeepW)) ? pkt_left - LenW'(KeepW) : '0;
    end
  end

  for (genvar i = 0; i < KeepW; i++) begin : gen_keep
    assign issue_keep[i] = (pkt_left > LenW'(i));
  end

  // ISSUE
  // J0 goes in with START, counter k + 2 with TEXT block k, so each keystream
  // block meets its own ciphertext block at the end of the pipeline.
  assign issue_keys = is_start ? start_keys : pkt_keys;
  assign issue_aes256 = is_start ? key_i.aes256 : pkt_aes256;
  assign issue_block = is_start ? {key_i.salt, desc_i.seq, 32'd1}
                                : {pkt_salt, pkt_seq, 32'(pkt_counter)};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid[0] <= 1'b0;
    end else begin
      stage_valid[0] <= issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      stage_aes256[0] <= issue_aes256;
      stage_state[0]  <= issue_block ^ issue_keys[KeyW-1:BlockW];
      stage_keys[0]   <= issue_keys;
      stage_j0[0]     <= is_start;
    end
  end

  // ROUNDS
  for (genvar r = 1; r <= Rounds; r++) begin : gen_round
    logic [KeyW-1:0] keys_out;

    bfh_aes_stage #(
        .Round(r),
        .SideW(1)
    ) stage (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .valid_i (stage_valid[r-1]),
        .aes256_i(stage_aes256[r-1]),
        .state_i (stage_state[r-1]),
        .keys_i  (stage_keys[r-1]),
        .side_i  (stage_j0[r-1]),
        .valid_o (stage_valid[r]),
        .aes256_o(stage_aes256[r]),
        .state_o (stage_state[r]),
        .keys_o  (keys_out),
        .side_o  (stage_j0[r])
    );

    if (r < Rounds) begin : gen_keys
      assign stage_keys[r] = keys_out;
    end else begin : gen_last
      assign unused_keys = keys_out;
    end
  end

  // CIPHERTEXT DELAY
  // A ring with a free-running pointer. The entry read is the one written
  // Depth cycles earlier, whose keystream leaves the last round now.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delay_ptr <= '0;
    end else begin
      delay_ptr <= delay_ptr + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (is_text) begin
      delay[delay_ptr] <= '{data: blk_i.data, keep: issue_keep};
    end
  end

  assign delayed = delay[delay_ptr-PtrW'(Depth)];

  for (genvar i = 0; i < KeepW; i++) begin : gen_mask
    assign delayed_mask[BeatW-1-8*i-:8] = {8{delayed.keep[i]}};
  end

  // OUTPUTS
  assign text_out = stage_valid[Rounds] && !stage_j0[Rounds];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plain_valid_o <= 1'b0;
    end else begin
      plain_valid_o <= text_out;
    end
  end

  always_ff @(posedge clk_i) begin
    if (text_out) begin
      plain_o <= (stage_state[Rounds] ^ delayed.data) & delayed_mask;
    end
  end

  assign ekj0_valid_o = stage_valid[Rounds] && stage_j0[Rounds];
  assign ekj0_o = stage_state[Rounds];

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (Cfg.Encrypted == 1 && Cfg.SeqWidth == SeqW && SeqW == 64)
    else $error("bfh_aes_ctr: needs the encrypted build with 64-bit sequences");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(blk_valid_i))
  else $error("bfh_aes_ctr: unknown valid");
  assert property (@(posedge clk_i) disable iff (!rst_ni) blk_valid_i |-> !$isunknown(
      blk_i.kind
  ) && blk_i.kind != 2'd3)
  else $error("bfh_aes_ctr: bad record kind");
  assert property (@(posedge clk_i) disable iff (!rst_ni) is_text |-> pkt_left != '0)
  else $error("bfh_aes_ctr: text block beyond the descriptor's length");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   blk_valid_i && blk_i.kind != BLK_TEXT |-> pkt_left == '0)
  else $error("bfh_aes_ctr: START or TAG before the last text block");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   is_start |-> desc_i.text_bytes <= LenW'(MaxTextBytes))
  else $error("bfh_aes_ctr: text longer than the maximum");
  assert property (@(posedge clk_i) disable iff (!rst_ni) is_start |-> !$isunknown(
      {key_i.aes256, key_i.key, key_i.salt, desc_i.seq}
  ))
  else $error("bfh_aes_ctr: unknown key or sequence at START");
  assert property (@(posedge clk_i) disable iff (!rst_ni) is_start |-> ##(Depth) ekj0_valid_o)
  else $error("bfh_aes_ctr: E_K(J0) latency");
  assert property (@(posedge clk_i) disable iff (!rst_ni) is_text |-> ##(Depth+1) plain_valid_o)
  else $error("bfh_aes_ctr: plaintext latency");
  assert property (@(posedge clk_i) disable iff (!rst_ni) plain_valid_o |-> !$isunknown(plain_o))
  else $error("bfh_aes_ctr: unknown plaintext");
  assert property (@(posedge clk_i) disable iff (!rst_ni) ekj0_valid_o |-> !$isunknown(ekj0_o))
  else $error("bfh_aes_ctr: unknown E_K(J0)");
`endif

endmodule

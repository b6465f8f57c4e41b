// Iterative AES encryption for the key loader, one state word per cycle.
module bfh_key_aes (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         start_i,
    input  logic         stop_i,    // abandons the block in progress
    input  logic         aes256_i,
    input  logic [255:0] key_i,     // AES-128 keys sit in bits 255:128
    input  logic [127:0] block_i,
    output logic         busy_o,
    output logic         done_o,    // pulse, block_o holds the result from then on
    output logic [127:0] block_o
);

  localparam int unsigned WordW = 32;
  localparam int unsigned Words = 4;
  localparam int unsigned Rounds128 = 10;
  localparam int unsigned Rounds256 = 14;

  logic             busy;
  logic             aes256;
  logic [      3:0] round;  // 0 is the extra key step of AES-128
  logic [      1:0] word;
  logic [    127:0] state;
  logic [    255:0] keys;  // round keys round - 1 and round
  logic [WordW-1:0] sub_in;
  logic [WordW-1:0] sub_out;
  logic [    127:0] substituted;
  logic [    127:0] mixed;
  logic [    127:0] next_key;
  logic             last_round;
  logic             finish;

  // SUBBYTES, ONE WORD PER CYCLE
  assign sub_in = state[127-WordW*word-:WordW];

  for (genvar i = 0; i < 4; i++) begin : gen_sbox
    bfh_aes_sbox sbox (
        .in_i (sub_in[8*i+:8]),
        .out_o(sub_out[8*i+:8])
    );
  end

  // ROUND TAIL
  // Words 0 to 2 were substituted in place, word 3 joins them in the cycle
  // that finishes the round.
  assign substituted = {state[127:WordW], sub_out};
  assign last_round  = (round == (aes256 ? 4'(Rounds256) : 4'(Rounds128)));

  bfh_aes_mix mix (
      .final_i(last_round),
      .sub_i  (substituted),
      .key_i  (keys[127:0]),
      .state_o(mixed)
  );

  bfh_aes_key_step key_step (
      .aes256_i(aes256),
      .round_i (round),
      .keys_i  (keys),
      .next_o  (next_key)
  );

  assign finish = busy && (round != '0) && (word == 2'(Words - 1)) && last_round;

  // CONTROL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy   <= 1'b0;
      round  <= '0;
      word   <= '0;
      done_o <= 1'b0;
    end else begin
      done_o <= finish && !stop_i;
      if (stop_i) begin
        busy <= 1'b0;
      end else if (start_i) begin
        busy  <= 1'b1;
        round <= aes256_i ? 4'd1 : 4'd0;
        word  <= '0;
      end else if (busy) begin
        if (round == '0) begin
          round <= 4'd1;
        end else if (word == 2'(Words - 1)) begin
          busy  <= !last_round;
          round <= round + 1'b1;
          word  <= '0;
        end else begin
          word <= word + 1'b1;
        end
      end
    end
  end

  // DATAPATH
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      aes256 <= aes256_i;
      state  <= block_i ^ key_i[255:128];
      keys   <= aes256_i ? key_i : {key_i[255:128], key_i[255:128]};
    end else if (busy) begin
      if (round == '0) begin
        keys <= {keys[127:0], next_key};
      end else if (word == 2'(Words - 1)) begin
        state <= mixed;
        keys  <= {keys[127:0], next_key};
      end else begin
        state[127-WordW*word-:WordW] <= sub_out;
      end
    end
  end

  assign busy_o  = busy;
  assign block_o = state;

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(start_i))
  else $error("bfh_key_aes: unknown start");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(stop_i))
  else $error("bfh_key_aes: unknown stop");
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !busy && !stop_i)
  else $error("bfh_key_aes: start while busy");
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy |-> round <= 4'(Rounds256))
  else $error("bfh_key_aes: round past the last");
`endif

endmodule

// One stage of the AES keystream pipeline: a round and the next round key.
module bfh_aes_stage #(
    parameter int unsigned Round = 1,
    parameter int unsigned SideW = 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             valid_i,
    input  logic             aes256_i,
    input  logic [    127:0] state_i,
    input  logic [    255:0] keys_i,    // round keys Round - 1 and Round
    input  logic [SideW-1:0] side_i,
    output logic             valid_o,
    output logic             aes256_o,
    output logic [    127:0] state_o,
    output logic [    255:0] keys_o,    // round keys Round and Round + 1
    output logic [SideW-1:0] side_o
);

  localparam int unsigned Rounds128 = 10;
  localparam int unsigned Rounds256 = 14;

  logic [127:0] sub;
  logic [127:0] round_out;
  logic [127:0] state_next;
  logic         final_round;

  // ROUND
  for (genvar i = 0; i < 16; i++) begin : gen_sbox
    bfh_aes_sbox sbox (
        .in_i (state_i[8*i+:8]),
        .out_o(sub[8*i+:8])
    );
  end

  assign final_round = aes256_i ? (Round == Rounds256) : (Round == Rounds128);

  bfh_aes_mix mix (
      .final_i(final_round),
      .sub_i  (sub),
      .key_i  (keys_i[127:0]),
      .state_o(round_out)
  );

  // AES-128 blocks pass the stages after their last round unchanged, so both
  // key sizes leave the pipeline at the same depth.
  assign state_next = (!aes256_i && Round > Rounds128) ? state_i : round_out;

  // PIPELINE REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o <= 1'b0;
    end else begin
      valid_o <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      aes256_o <= aes256_i;
      state_o  <= state_next;
      side_o   <= side_i;
    end
  end

  // NEXT ROUND KEY
  if (Round < Rounds256) begin : gen_key
    logic [127:0] next_key;

    bfh_aes_key_step key_step (
        .aes256_i(aes256_i),
        .round_i (4'(Round)),
        .keys_i  (keys_i),
        .next_o  (next_key)
    );

    always_ff @(posedge clk_i) begin
      if (valid_i) begin
        keys_o <= {keys_i[127:0], next_key};
      end
    end
  end else begin : gen_last
    logic unused_keys;

    assign unused_keys = ^keys_i[255:128];
    assign keys_o = '0;
  end

endmodule

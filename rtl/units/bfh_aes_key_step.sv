// AES forward key schedule step: the round key after the two given ones.
module bfh_aes_key_step (
    input  logic         aes256_i,
    input  logic [  3:0] round_i,   // keys_i holds round keys round_i - 1 and round_i
    input  logic [255:0] keys_i,
    output logic [127:0] next_o     // round key round_i + 1
);

  localparam int unsigned WordW = 32;
  localparam int unsigned KeyW = 128;

  logic [      3:0] step;
  logic [      7:0] rcon;
  logic             rotate;
  logic [WordW-1:0] last_word;
  logic [WordW-1:0] sub_word;
  logic [WordW-1:0] temp;
  logic [ KeyW-1:0] base;

  // RCON AND WORD TRANSFORM
  // AES-128 takes a rotated word and Rcon every round. AES-256 alternates
  // between that and a plain SubWord, and steps Rcon every second round key.
  assign step   = round_i + 4'd1;
  assign rotate = !aes256_i || !step[0];

  always_comb begin
    logic [3:0] index;
    index = aes256_i ? {1'b0, step[3:1]} : step;
    case (index)
      4'd1: rcon = 8'h01;
      4'd2: rcon = 8'h02;
      4'd3: rcon = 8'h04;
      4'd4: rcon = 8'h08;
      4'd5: rcon = 8'h10;
      4'd6: rcon = 8'h20;
      4'd7: rcon = 8'h40;
      4'd8: rcon = 8'h80;
      4'd9: rcon = 8'h1b;
      4'd10: rcon = 8'h36;
      default: rcon = 8'h00;
    endcase
  end

  assign last_word = keys_i[WordW-1:0];
  assign base = aes256_i ? keys_i[2*KeyW-1:KeyW] : keys_i[KeyW-1:0];

  // SUBWORD
  // SubWord and RotWord commute, so the S-boxes always see the last word and
  // the rotation follows them.
  for (genvar i = 0; i < 4; i++) begin : gen_sbox
    bfh_aes_sbox sbox (
        .in_i (last_word[8*i+:8]),
        .out_o(sub_word[8*i+:8])
    );
  end

  always_comb begin
    if (rotate) begin
      temp = {sub_word[23:0], sub_word[31:24]} ^ {rcon, 24'h000000};
    end else begin
      temp = sub_word;
    end
  end

  // WORD CHAIN
  assign next_o[127:96] = base[127:96] ^ temp;
  assign next_o[95:64]  = base[95:64] ^ base[127:96] ^ temp;
  assign next_o[63:32]  = base[63:32] ^ base[95:64] ^ base[127:96] ^ temp;
  assign next_o[31:0]   = base[31:0] ^ base[63:32] ^ base[95:64] ^ base[127:96] ^ temp;

endmodule

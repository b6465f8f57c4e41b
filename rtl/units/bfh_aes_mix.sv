// AES round tail: ShiftRows, MixColumns unless final, and AddRoundKey.
module bfh_aes_mix (
    input  logic         final_i,
    input  logic [127:0] sub_i,    // state after SubBytes
    input  logic [127:0] key_i,
    output logic [127:0] state_o
);

  logic [7:0] shifted[16];
  logic [7:0] mixed  [16];
  logic [7:0] result [16];

  function automatic logic [7:0] xtime(input logic [7:0] value);
    return {value[6:0], 1'b0} ^ (value[7] ? 8'h1b : 8'h00);
  endfunction

  // SHIFTROWS
  // Byte r + 4c sits in row r, column c, and row r moves left by r columns.
  for (genvar c = 0; c < 4; c++) begin : gen_column
    for (genvar r = 0; r < 4; r++) begin : gen_row
      assign shifted[r+4*c] = sub_i[127-8*(r+4*((c+r)%4))-:8];
    end

    // MIXCOLUMNS
    assign mixed[4*c] = xtime(
        shifted[4*c]
    ) ^ xtime(
        shifted[4*c+1]
    ) ^ shifted[4*c+1] ^ shifted[4*c+2] ^ shifted[4*c+3];
    assign mixed[4*c+1] = shifted[4*c] ^ xtime(
        shifted[4*c+1]
    ) ^ xtime(
        shifted[4*c+2]
    ) ^ shifted[4*c+2] ^ shifted[4*c+3];
    assign mixed[4*c+2] = shifted[4*c] ^ shifted[4*c+1] ^ xtime(
        shifted[4*c+2]
    ) ^ xtime(
        shifted[4*c+3]
    ) ^ shifted[4*c+3];
    assign mixed[4*c+3] = xtime(
        shifted[4*c]
    ) ^ shifted[4*c] ^ shifted[4*c+1] ^ shifted[4*c+2] ^ xtime(
        shifted[4*c+3]
    );
  end

  // ADDROUNDKEY
  for (genvar i = 0; i < 16; i++) begin : gen_key
    assign result[i] = (final_i ? shifted[i] : mixed[i]) ^ key_i[127-8*i-:8];
    assign state_o[127-8*i-:8] = result[i];
  end

endmodule

// AES round stage of the keystream pipeline at round ten, as laid out.
module bfh_aes_stage_layout #(
    parameter int unsigned Round = 10,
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

  bfh_aes_stage #(
      .Round(Round),
      .SideW(SideW)
  ) u_aes_stage (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (valid_i),
      .aes256_i(aes256_i),
      .state_i (state_i),
      .keys_i  (keys_i),
      .side_i  (side_i),
      .valid_o (valid_o),
      .aes256_o(aes256_o),
      .state_o (state_o),
      .keys_o  (keys_o),
      .side_o  (side_o)
  );

endmodule


// Key store at the two-channel size of the formal build, for the proof of mutant row 7.
module bfh_key_store_small (
    input  logic                                                 clk_i,
    input  logic                                                 rst_ni,
    input  logic                   [bfh_pkg::DeadlineW-1:0]      time_i,
    input  logic                   [bfh_pkg::DeadlineW-1:0]      grace_i,
    input  logic                   [                   1:0]      req_valid_i,
    input  bfh_pkg::key_req_t      [                   1:0]      req_i,
    output logic                   [                   1:0]      rsp_valid_o,
    output bfh_pkg::key_rsp_t      [                   1:0]      rsp_o,
    input  logic                   [                   1:0]      verdict_valid_i,
    input  logic                   [                   1:0]      verdict_pass_i,
    input  logic                                                 cmd_valid_i,
    input  bfh_pkg::key_cmd_t                                    cmd_i,
    output bfh_pkg::key_status_t                                 status_o,
    output bfh_pkg::key_slot_t     [bfh_pkg::BfhCfgFormal.Channels-1:0][1:0] slots_o,
    output bfh_pkg::key_expiry_t   [bfh_pkg::BfhCfgFormal.Channels-1:0]      expiry_o
);

  bfh_key_store #(
      .Cfg(bfh_pkg::BfhCfgFormal)
  ) u_key_store (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .time_i         (time_i),
      .grace_i        (grace_i),
      .req_valid_i    (req_valid_i),
      .req_i          (req_i),
      .rsp_valid_o    (rsp_valid_o),
      .rsp_o          (rsp_o),
      .verdict_valid_i(verdict_valid_i),
      .verdict_pass_i (verdict_pass_i),
      .cmd_valid_i    (cmd_valid_i),
      .cmd_i          (cmd_i),
      .status_o       (status_o),
      .slots_o        (slots_o),
      .expiry_o       (expiry_o)
  );

endmodule

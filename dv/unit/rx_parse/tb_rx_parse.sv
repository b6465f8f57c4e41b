// Line A and line B with replies, on both builds, against the vectors of gen.py.
module tb_rx_parse;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  bit done_enc_a;
  bit done_enc_b;
  bit done_clear_a;
  bit done_clear_b;
  int errors_enc_a;
  int errors_enc_b;
  int errors_clear_a;
  int errors_clear_b;

  rx_parse_harness #(
      .Cfg       (bfh_pkg::BfhCfgEnc),
      .Line      (bfh_pkg::LINE_A),
      .ReplyMerge(1'b0),
      .Name      ("enc_a")
  ) u_enc_a (
      .clk   (clk),
      .done  (done_enc_a),
      .errors(errors_enc_a)
  );

  rx_parse_harness #(
      .Cfg       (bfh_pkg::BfhCfgEnc),
      .Line      (bfh_pkg::LINE_B),
      .ReplyMerge(1'b1),
      .Name      ("enc_b")
  ) u_enc_b (
      .clk   (clk),
      .done  (done_enc_b),
      .errors(errors_enc_b)
  );

  rx_parse_harness #(
      .Cfg       (bfh_pkg::BfhCfgClear),
      .Line      (bfh_pkg::LINE_A),
      .ReplyMerge(1'b0),
      .Name      ("clear_a")
  ) u_clear_a (
      .clk   (clk),
      .done  (done_clear_a),
      .errors(errors_clear_a)
  );

  rx_parse_harness #(
      .Cfg       (bfh_pkg::BfhCfgClear),
      .Line      (bfh_pkg::LINE_B),
      .ReplyMerge(1'b1),
      .Name      ("clear_b")
  ) u_clear_b (
      .clk   (clk),
      .done  (done_clear_b),
      .errors(errors_clear_b)
  );

  initial begin
    wait (done_enc_a && done_enc_b && done_clear_a && done_clear_b);
    if (errors_enc_a + errors_enc_b + errors_clear_a + errors_clear_b != 0) begin
      $error("tb_rx_parse: %0d errors",
             errors_enc_a + errors_enc_b + errors_clear_a + errors_clear_b);
    end else begin
      $display("PASS tb_rx_parse enc_a enc_b clear_a clear_b");
    end
    $finish;
  end

endmodule

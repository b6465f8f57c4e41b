// Encrypted and clear verdict buffers against queue models of their neighbours.
module tb_verdict_buf;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  bit done_enc;
  bit done_clear;
  int errors_enc;
  int errors_clear;

  verdict_buf_harness #(
      .Cfg (bfh_pkg::BfhCfgEnc),
      .Name("enc")
  ) u_enc (
      .clk   (clk),
      .done  (done_enc),
      .errors(errors_enc)
  );

  verdict_buf_harness #(
      .Cfg (bfh_pkg::BfhCfgClear),
      .Name("clear")
  ) u_clear (
      .clk   (clk),
      .done  (done_clear),
      .errors(errors_clear)
  );

  initial begin
    wait (done_enc && done_clear);
    if (errors_enc + errors_clear != 0) begin
      $error("tb_verdict_buf: %0d errors", errors_enc + errors_clear);
    end else begin
      $display("PASS tb_verdict_buf enc clear");
    end
    $finish;
  end

endmodule

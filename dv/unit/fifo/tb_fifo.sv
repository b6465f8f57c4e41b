// FIFO and skid buffer against a queue, with random stalls on both sides.
module tb_fifo;

  localparam int unsigned Depth = 5;
  localparam int unsigned Items = 4000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic [15:0] in_data;
  logic        in_valid;
  logic        fifo_in_ready;
  logic        fifo_out_valid;
  logic [15:0] fifo_out_data;
  logic        skid_out_valid;
  logic        skid_out_ready;
  logic [15:0] skid_out_data;
  logic [$clog2(Depth+1)-1:0] count;
  logic        skid_in_ready;

  bfh_fifo #(
      .T(logic [15:0]),
      .Depth(Depth)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .flush_i(1'b0),
      .in_valid_i(in_valid),
      .in_ready_o(fifo_in_ready),
      .in_data_i(in_data),
      .out_valid_o(fifo_out_valid),
      .out_ready_i(skid_in_ready),
      .out_data_o(fifo_out_data),
      .count_o(count)
  );

  bfh_skid #(
      .T(logic [15:0])
  ) skid (
      .clk_i(clk),
      .rst_ni(rst_n),
      .in_valid_i(fifo_out_valid),
      .in_ready_o(skid_in_ready),
      .in_data_i(fifo_out_data),
      .out_valid_o(skid_out_valid),
      .out_ready_i(skid_out_ready),
      .out_data_o(skid_out_data)
  );

  logic [15:0] expected[$];
  int unsigned sent;
  int unsigned received;
  int unsigned errors;
  int unsigned max_count;
  bit          accepted;

  // STIMULUS AND CHECK
  // Valid is held until accepted, so the FIFO's input assertions apply.
  initial begin
    sent = 0;
    received = 0;
    errors = 0;
    max_count = 0;
    in_valid = 1'b0;
    in_data = '0;
    skid_out_ready = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    while (received < Items) begin
      @(posedge clk);
      accepted = in_valid && fifo_in_ready;
      if (accepted) begin
        expected.push_back(in_data);
        sent++;
      end
      if (skid_out_valid && skid_out_ready) begin
        if (expected.size() == 0 || expected[0] != skid_out_data) begin
          $error("fifo: got %h expected %h", skid_out_data,
                 expected.size() ? expected[0] : 16'hxxxx);
          errors++;
        end
        if (expected.size() != 0) void'(expected.pop_front());
        received++;
      end
      if (count > max_count) max_count = count;
      #1;
      if (!in_valid || accepted) begin
        in_valid = ($urandom_range(3) != 0) && (sent < Items);
        in_data = 16'($urandom);
      end
      skid_out_ready = ($urandom_range(4) > 1);
    end
    if (errors != 0 || received != Items || max_count != Depth) begin
      $error("fifo: errors %0d received %0d max count %0d", errors, received, max_count);
    end else begin
      $display("PASS tb_fifo items %0d", received);
    end
    $finish;
  end

endmodule

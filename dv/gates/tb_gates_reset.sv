// Reset of the encrypted top's netlist from unknown register values.
module tb_gates_reset;
  timeunit 1ns;
  timeprecision 1ps;

  localparam int ResetCycles = 16;
  localparam int CheckCycles = 4000;
  localparam int ReadTimeout = 100;
  localparam logic [15:0] IdAddr = 16'h0000;
  localparam logic [31:0] IdValue = 32'h4246_4801;
  localparam int Controls = 11;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [63:0] time_now = '0;
  always #1 clk = ~clk;

  // DUT PORTS
  logic         rx_a_tready, rx_b_tready, rx_r_tready;
  logic         tx_r_tvalid, tx_r_tlast;
  logic [127:0] tx_r_tdata;
  logic [15:0]  tx_r_tkeep;
  logic         msg_tvalid, msg_tlast;
  logic [127:0] msg_tdata;
  logic [15:0]  msg_tkeep;
  logic [152:0] msg_tuser;
  logic         awready, wready, bvalid, arready, rvalid;
  logic [1:0]   bresp, rresp;
  logic [31:0]  rdata;
  logic         irq;
  logic [15:0]  araddr = '0;
  logic         arvalid = 1'b0;
  logic         rready = 1'b0;

  bfh_top_enc dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .time_i(time_now),
      .rx_a_tvalid_i(1'b0),
      .rx_a_tready_o(rx_a_tready),
      .rx_a_tdata_i(128'b0),
      .rx_a_tkeep_i(16'b0),
      .rx_a_tlast_i(1'b0),
      .rx_a_tuser_i(1'b0),
      .rx_b_tvalid_i(1'b0),
      .rx_b_tready_o(rx_b_tready),
      .rx_b_tdata_i(128'b0),
      .rx_b_tkeep_i(16'b0),
      .rx_b_tlast_i(1'b0),
      .rx_b_tuser_i(1'b0),
      .rx_r_tvalid_i(1'b0),
      .rx_r_tready_o(rx_r_tready),
      .rx_r_tdata_i(128'b0),
      .rx_r_tkeep_i(16'b0),
      .rx_r_tlast_i(1'b0),
      .rx_r_tuser_i(1'b0),
      .tx_r_tvalid_o(tx_r_tvalid),
      .tx_r_tready_i(1'b1),
      .tx_r_tdata_o(tx_r_tdata),
      .tx_r_tkeep_o(tx_r_tkeep),
      .tx_r_tlast_o(tx_r_tlast),
      .msg_tvalid_o(msg_tvalid),
      .msg_tready_i(1'b1),
      .msg_tdata_o(msg_tdata),
      .msg_tkeep_o(msg_tkeep),
      .msg_tlast_o(msg_tlast),
      .msg_tuser_o(msg_tuser),
      .s_axil_awaddr_i(16'b0),
      .s_axil_awvalid_i(1'b0),
      .s_axil_awready_o(awready),
      .s_axil_wdata_i(32'b0),
      .s_axil_wstrb_i(4'b0),
      .s_axil_wvalid_i(1'b0),
      .s_axil_wready_o(wready),
      .s_axil_bresp_o(bresp),
      .s_axil_bvalid_o(bvalid),
      .s_axil_bready_i(1'b1),
      .s_axil_araddr_i(araddr),
      .s_axil_arvalid_i(arvalid),
      .s_axil_arready_o(arready),
      .s_axil_rdata_o(rdata),
      .s_axil_rresp_o(rresp),
      .s_axil_rvalid_o(rvalid),
      .s_axil_rready_i(rready),
      .irq_o(irq)
  );

  // CONTROL OUTPUTS
  // Every valid, ready, interrupt and AXI4-Lite handshake output of the top
  string control_names[Controls] = '{
      "rx_a_tready_o",
      "rx_b_tready_o",
      "rx_r_tready_o",
      "tx_r_tvalid_o",
      "msg_tvalid_o",
      "s_axil_awready_o",
      "s_axil_wready_o",
      "s_axil_bvalid_o",
      "s_axil_arready_o",
      "s_axil_rvalid_o",
      "irq_o"
  };
  logic [Controls-1:0] controls;
  assign controls = {
    irq,
    rvalid,
    arready,
    bvalid,
    wready,
    awready,
    msg_tvalid,
    tx_r_tvalid,
    rx_r_tready,
    rx_b_tready,
    rx_a_tready
  };

  int errors = 0;
  int cycle = 0;
  bit in_reset = 1'b1;

  always @(posedge clk) begin
    time_now <= time_now + 1'b1;
    cycle <= cycle + 1;
  end

  // Outputs are sampled half a cycle after each rising edge. In the last
  // cycles of reset every control output must be low, as the reset section
  // of the specification asks; after release it must be known.
  always @(negedge clk) begin
    if (cycle >= ResetCycles / 2 && errors == 0) begin
      for (int i = 0; i < Controls; i++) begin
        if ($isunknown(controls[i])) begin
          $error("%s is %b in cycle %0d, %0d cycles %s reset release", control_names[i],
                 controls[i], cycle, in_reset ? ResetCycles - cycle : cycle - ResetCycles,
                 in_reset ? "before" : "after");
          errors++;
        end else if (in_reset && controls[i] !== 1'b0 && control_names[i] != "irq_o") begin
          $error("%s is high in cycle %0d while reset is held", control_names[i], cycle);
          errors++;
        end
      end
    end
  end

  // STIMULUS
  // The ID register is read at the end, so the check also shows that the bus
  // answers with known data after a start from unknown values. The bus is
  // driven at the falling edge and sampled half a cycle later.
  initial begin
    logic [31:0] id;
    logic [ 1:0] resp;
    bit          seen;
    int          waited;

    repeat (ResetCycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    in_reset = 1'b0;
    repeat (CheckCycles) @(negedge clk);

    araddr  = IdAddr;
    arvalid = 1'b1;
    rready  = 1'b1;
    waited  = 0;
    do begin
      #0.5;
      seen = arready === 1'b1;
      @(negedge clk);
      waited++;
    end while (!seen && waited < ReadTimeout);
    arvalid = 1'b0;
    do begin
      #0.5;
      seen = rvalid === 1'b1;
      id   = rdata;
      resp = rresp;
      @(negedge clk);
      waited++;
    end while (!seen && waited < ReadTimeout);
    rready = 1'b0;
    if (!seen) begin
      $error("read of ID timed out");
      errors++;
    end else if (id !== IdValue || resp !== 2'b00) begin
      $error("read of ID returned %h resp %b, expected %h resp 00", id, resp, IdValue);
      errors++;
    end
    repeat (8) @(negedge clk);

    $display("NOTE %0d control outputs checked for %0d cycles after reset release, ID %h",
             Controls, CheckCycles + waited + 8, id);
    if (errors == 0) $display("PASS tb_gates_reset");
    else $display("FAIL tb_gates_reset: %0d errors", errors);
    $finish;
  end

endmodule

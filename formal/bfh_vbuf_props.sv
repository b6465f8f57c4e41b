// Checks that no beat of a packet whose verdict failed leaves a verdict buffer.
module bfh_vbuf_props #(
    parameter  bfh_pkg::bfh_cfg_t Cfg      = bfh_pkg::BfhCfgEnc,
    localparam int unsigned       Outputs  = bfh_pkg::LineStreams + 1 + bfh_pkg::LineFronts,
    localparam int unsigned       PktAddrW = $clog2(Cfg.HoldPackets),
    localparam int unsigned       PktPtrW  = PktAddrW + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Packet starts and verdicts as the buffer takes them
    input logic start_i,
    input logic verdict_i,
    input logic pass_i,

    // Verdict report
    input logic                report_valid_i,
    input logic                report_ready_i,
    input logic                report_early_i,
    input logic [PktAddrW-1:0] report_id_i,
    input logic                report_pass_i,
    input logic                report_late_pass_i,

    // Disposition
    input logic                          disp_valid_i,
    input logic           [PktAddrW-1:0] disp_id_i,
    input bfh_pkg::disp_e                disp_action_i,

    // Streams, store engine and front slots, with the packet each engine has loaded
    input logic [Outputs-1:0]               out_valid_i,
    input logic [Outputs-1:0][PktAddrW-1:0] out_id_i
);

  import bfh_pkg::*;

  localparam int unsigned Slots = Cfg.HoldPackets;

  // SHADOW STATE
  // The flags of a slot belong to the packet that took it last, so a START
  // clears them.
  logic [ PktPtrW-1:0] start_ptr_q;
  logic [ PktPtrW-1:0] verdict_ptr_q;
  logic [   Slots-1:0] passed_q;
  logic [   Slots-1:0] failed_q;
  logic [   Slots-1:0] sent_q;  // given a delivery or a store
  logic                early_q;  // an early report was taken last cycle
  logic [PktAddrW-1:0] early_id_q;

  logic [   Slots-1:0] arriving;
  logic [   Slots-1:0] passed;
  logic [   Slots-1:0] failed;
  logic [   Slots-1:0] sent;
  logic                report_done;

  assign report_done = report_valid_i && report_ready_i;

  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      arriving[s] = verdict_i && (verdict_ptr_q[PktAddrW-1:0] == PktAddrW'(s));
      passed[s] = passed_q[s] || (arriving[s] && pass_i);
      failed[s] = failed_q[s] || (arriving[s] && !pass_i);
      sent[s]     = sent_q[s] ||
          (disp_valid_i && disp_id_i == PktAddrW'(s) && disp_action_i != DISP_DROP);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_ptr_q   <= '0;
      verdict_ptr_q <= '0;
      passed_q      <= '0;
      failed_q      <= '0;
      sent_q        <= '0;
      early_q       <= 1'b0;
      early_id_q    <= '0;
    end else begin
      passed_q <= passed;
      failed_q <= failed;
      sent_q   <= sent;
      if (start_i) begin
        start_ptr_q                         <= start_ptr_q + 1'b1;
        passed_q[start_ptr_q[PktAddrW-1:0]] <= 1'b0;
        failed_q[start_ptr_q[PktAddrW-1:0]] <= 1'b0;
        sent_q[start_ptr_q[PktAddrW-1:0]]   <= 1'b0;
      end
      if (verdict_i) verdict_ptr_q <= verdict_ptr_q + 1'b1;
      early_q    <= report_done && report_early_i;
      early_id_q <= report_id_i;
    end
  end

  // PROPERTIES
  // A report carries the verdict of its packet. An early report has its
  // verdict in the next cycle, whose pass bit goes out beside it.
  logic               report_true;
  logic               early_true;
  logic               failed_dropped;
  logic [  Slots-1:0] sent_passed;
  logic [Outputs-1:0] out_sent;
  logic [Outputs-1:0] out_passed;

  assign report_true = !(report_done && !report_early_i) ||
      (report_pass_i ? passed[report_id_i] : failed[report_id_i]);
  assign early_true = !early_q || (arriving[early_id_q] && report_late_pass_i == pass_i);
  assign failed_dropped = !(disp_valid_i && failed[disp_id_i]) || (disp_action_i == DISP_DROP);

  for (genvar s = 0; s < Slots; s++) begin : g_slot
    assign sent_passed[s] = !sent[s] || passed[s];
  end

  // The beat check is proved as out_sent with sent_passed, from which
  // out_passed follows.
  for (genvar o = 0; o < Outputs; o++) begin : g_out
    assign out_sent[o]   = !out_valid_i[o] || sent[out_id_i[o]];
    assign out_passed[o] = !out_valid_i[o] || (passed[out_id_i[o]] && sent[out_id_i[o]]);
  end

`ifdef FORMAL
  always @(posedge clk_i) begin
    if (rst_ni) begin
      vbuf_report_true : assert (report_true);
      vbuf_early_true : assert (early_true);
      vbuf_failed_dropped : assert (failed_dropped);
      vbuf_sent_passed : assert (&sent_passed);
      vbuf_out_sent : assert (&out_sent);
      vbuf_out_passed : assert (&out_passed);
    end
  end
`else
  vbuf_report_true :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   report_done && !report_early_i |->
                   (report_pass_i ? passed[report_id_i] : failed[report_id_i]))
  else $error("bfh_vbuf_props: report %0d differs from its verdict", report_id_i);
  vbuf_early_true :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   early_q |-> arriving[early_id_q] && report_late_pass_i == pass_i)
  else $error("bfh_vbuf_props: early report %0d without its verdict", early_id_q);
  vbuf_failed_dropped :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   disp_valid_i && failed[disp_id_i] |-> disp_action_i == DISP_DROP)
  else $error("bfh_vbuf_props: failed packet %0d given %s", disp_id_i, disp_action_i.name());
  for (genvar s = 0; s < Slots; s++) begin : g_slot_checks
    vbuf_sent_passed :
    assert property (@(posedge clk_i) disable iff (!rst_ni) sent[s] |-> passed[s])
    else $error("bfh_vbuf_props: packet %0d sent without a passed verdict", s);
  end
  for (genvar o = 0; o < Outputs; o++) begin : g_out_checks
    vbuf_out_sent :
    assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_i[o] |-> sent[out_id_i[o]])
    else
      $error(
          "bfh_vbuf_props: output %0d shows packet %0d without a delivery or a store",
          o,
          out_id_i[o]
      );
    vbuf_out_passed :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     out_valid_i[o] |-> passed[out_id_i[o]] && sent[out_id_i[o]])
    else
      $error(
          "bfh_vbuf_props: output %0d shows packet %0d without a passed verdict and a send",
          o,
          out_id_i[o]
      );
  end
`endif

endmodule

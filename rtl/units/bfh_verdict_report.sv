// Verdict report of a verdict buffer: per-packet flags, report pointer and the report to seq_arb.
module bfh_verdict_report #(
    parameter  bfh_pkg::bfh_cfg_t Cfg         = bfh_pkg::BfhCfgEnc,
    // Descriptor record of bfh_verdict_buf
    parameter  type               held_t      = logic,
    parameter  type               verdict_t   = bfh_pkg::arb_verdict_t,
    parameter  bit                EarlyReport = 1'b0,
    localparam int unsigned       PktAddrW    = $clog2(Cfg.HoldPackets),
    localparam int unsigned       PktPtrW     = PktAddrW + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Packet starts and verdicts
    input  logic                                start_i,
    input  logic                                hit_i,
    input  bfh_pkg::line_e                      start_line_i,
    input  logic           [bfh_pkg::ChanW-1:0] start_channel_i,
    input  logic           [       PktPtrW-1:0] start_ptr_i,
    input  logic                                verdict_i,
    input  logic                                pass_i,
    input  logic                                verdict_soon_i,
    output logic           [       PktPtrW-1:0] report_ptr_o,

    // Descriptor read port, shared with the store engine
    input  logic                 head_want_i,
    input  logic  [PktAddrW-1:0] head_read_addr_i,
    output logic                 report_issue_o,
    output logic  [PktAddrW-1:0] report_read_addr_o,
    output logic                 desc_shared_o,
    // The time stamp and the first beat are the engines'.
    /* verilator lint_off UNUSEDSIGNAL */
    input  held_t                held_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Verdict report to seq_arb
    output logic     arb_valid_o,
    input  logic     arb_ready_i,
    output verdict_t arb_o,
    output logic     arb_early_o,
    output logic     arb_late_pass_o
);

  import bfh_pkg::*;

  // Descriptor fields of a verdict report
  typedef struct packed {
    logic [SeqW-1:0]    seq;
    logic [MsgCntW-1:0] msg_count;
    logic [LenW-1:0]    text_bytes;
  } report_t;

  // Line and channel of a packet, which seq_arb decodes first
  typedef struct packed {
    line_e            line;
    logic [ChanW-1:0] channel;
  } route_t;

  localparam int unsigned ReportW = $bits(report_t);
  localparam int unsigned SelectCopies = 8;
  localparam int unsigned SelectBits = (ReportW + SelectCopies - 1) / SelectCopies;

  logic                start_in;
  logic                hit_in;
  logic [ PktPtrW-1:0] start_ptr_q;
  logic                verdict_in;
  logic                pass_in;
  logic                head_want;
  logic [PktAddrW-1:0] head_read_addr;
  logic                report_issue;
  logic [ PktPtrW-1:0] report_read_ptr;

  assign start_in       = start_i;
  assign hit_in         = hit_i;
  assign start_ptr_q    = start_ptr_i;
  assign verdict_in     = verdict_i;
  assign pass_in        = pass_i;
  assign head_want      = head_want_i;
  assign head_read_addr = head_read_addr_i;

  // VERDICT POINTER AND PER-PACKET FLAGS
  logic   [PktPtrW-1:0] verdict_ptr_q;
  logic   [PktPtrW-1:0] report_ptr_q;
  logic                 pass_q        [Cfg.HoldPackets];
  logic                 hit_q         [Cfg.HoldPackets];
  route_t               route_q       [Cfg.HoldPackets];
  route_t               start_route;

  assign start_route = '{line: start_line_i, channel: start_channel_i};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      verdict_ptr_q <= '0;
    end else if (verdict_in) begin
      verdict_ptr_q <= verdict_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_in) hit_q[start_ptr_q[PktAddrW-1:0]] <= hit_in;
    if (start_in) route_q[start_ptr_q[PktAddrW-1:0]] <= start_route;
    if (verdict_in) pass_q[verdict_ptr_q[PktAddrW-1:0]] <= pass_in;
  end

  // REPORT
  // The descriptor of the next packet to report is read as soon as it is
  // written, so the report goes out in the cycle its verdict arrives. After
  // a handshake the following descriptor is read at once and shown straight
  // from the RAM output, then from the holding register.
  // When GHASH announces the verdict one cycle ahead, the report goes out in
  // that cycle marked early, and seq_arb takes the pass bit one cycle after
  // the handshake. An early report that waits becomes an ordinary one.
  logic                  report_fresh_q;  // RAM output holds the report descriptor
  logic                  report_loaded_q;  // holding register holds it
  report_t               report_desc_q;
  report_t               report_desc;
  report_t               report_read;
  logic                  report_done;
  logic                  report_want;
  logic                  desc_shared;
  logic                  report_known;
  logic                  report_verdict;
  logic                  report_early;
  logic                  report_pass;
  logic                  report_ahead_q;  // early report taken, its verdict arrives now
  logic    [PktPtrW-1:0] report_next;
  logic    [PktPtrW-1:0] verdict_ptr_next;
  logic                  report_apart_q;  // report pointer differs from the verdict pointer
  logic                  report_pass_q;  // stored pass flag of the report packet
  logic                  report_hit_q;  // stored key hit flag of the report packet
  logic                  apart_done;
  logic                  apart_held;
  logic                  pass_done;
  logic                  pass_held;
  logic                  hit_done;
  logic                  hit_held;
  route_t                report_route_q;  // stored line and channel of the report packet
  route_t                route_done;
  route_t                route_held;

  always_comb begin
    report_read.seq        = held_i.seq;
    report_read.msg_count  = held_i.msg_count;
    report_read.text_bytes = held_i.text_bytes;
  end

  // Copies of report_fresh_q for the descriptor select
  (* keep *)
  logic [SelectCopies-1:0] report_select_q;

  // The descriptor select reaches every report bit on its way to the
  // decision logic of seq_arb. It is split over copies of report_fresh_q that
  // synthesis keeps apart, so that no one register drives the whole report.
  for (genvar b = 0; b < ReportW; b++) begin : gen_report_bit
    assign report_desc[b] = report_select_q[b/SelectBits] ? report_read[b] : report_desc_q[b];
  end

  assign report_known = report_fresh_q || report_loaded_q;
  assign report_verdict = !report_ahead_q && (report_apart_q || verdict_in);
  assign report_early = EarlyReport && verdict_soon_i && !report_verdict;
  assign report_done = arb_valid_o && arb_ready_i;
  assign report_next = report_ptr_q + 1'b1;
  assign report_read_ptr = report_done ? report_next : report_ptr_q;
  assign report_want = (report_done || !report_known) && (report_read_ptr != start_ptr_q);

  // The engine's read goes first while the report still waits for its
  // verdict, and one read serves both when they want the same descriptor. A
  // slot holds one packet at a time, so its address names the packet.
  assign desc_shared = report_want && head_want &&
      (report_read_ptr[PktAddrW-1:0] == head_read_addr);
  assign report_issue = report_want && (report_verdict || !head_want || desc_shared);

  // A verdict that arrives this cycle bypasses its flag
  assign report_pass = report_early || (report_apart_q ? report_pass_q : pass_in);

  // Report flags for the next cycle
  // The pointer compare and the flag reads are registered to keep them off
  // the verdict-to-decision path. Both outcomes of the handshake are formed,
  // so the late ready only selects.
  assign verdict_ptr_next = verdict_in ? verdict_ptr_q + 1'b1 : verdict_ptr_q;
  assign apart_done = report_next != verdict_ptr_next;
  assign apart_held = report_ptr_q != verdict_ptr_next;
  assign pass_done = (verdict_in && verdict_ptr_q == report_next) ? pass_in :
      pass_q[report_next[PktAddrW-1:0]];
  assign pass_held = (verdict_in && verdict_ptr_q == report_ptr_q) ? pass_in :
      pass_q[report_ptr_q[PktAddrW-1:0]];
  assign hit_done = (start_in && start_ptr_q == report_next) ? hit_in :
      hit_q[report_next[PktAddrW-1:0]];
  assign hit_held = (start_in && start_ptr_q == report_ptr_q) ? hit_in :
      hit_q[report_ptr_q[PktAddrW-1:0]];

  // Line and channel leave from a register of their own, so that the
  // channel decode in seq_arb never waits for the descriptor select.
  assign route_done = (start_in && start_ptr_q == report_next) ? start_route :
      route_q[report_next[PktAddrW-1:0]];
  assign route_held = (start_in && start_ptr_q == report_ptr_q) ? start_route :
      route_q[report_ptr_q[PktAddrW-1:0]];

  always_comb begin
    arb_o            = '0;
    arb_o.pkt_id     = report_ptr_q[PktAddrW-1:0];
    arb_o.line       = report_route_q.line;
    arb_o.pass       = report_pass;
    arb_o.key_miss   = !report_hit_q;
    arb_o.channel    = report_route_q.channel;
    arb_o.seq        = report_desc.seq;
    arb_o.msg_count  = report_desc.msg_count;
    arb_o.text_bytes = report_desc.text_bytes;
  end

  assign arb_valid_o = report_known && (report_verdict || report_early);
  assign arb_early_o = report_known && report_early;
  assign arb_late_pass_o = pass_in;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_ptr_q    <= '0;
      report_fresh_q  <= 1'b0;
      report_loaded_q <= 1'b0;
      report_ahead_q  <= 1'b0;
      report_apart_q  <= 1'b0;
      report_pass_q   <= 1'b0;
      report_hit_q    <= 1'b0;
      report_route_q  <= '0;
    end else begin
      report_fresh_q <= report_issue;
      report_ahead_q <= report_done && arb_early_o;
      report_apart_q <= report_done ? apart_done : apart_held;
      report_pass_q  <= report_done ? pass_done : pass_held;
      report_hit_q   <= report_done ? hit_done : hit_held;
      report_route_q <= report_done ? route_done : route_held;
      if (report_done) begin
        report_ptr_q    <= report_next;
        report_loaded_q <= 1'b0;
      end else if (report_fresh_q) begin
        report_loaded_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_select_q <= '0;
    end else begin
      report_select_q <= {SelectCopies{report_issue}};
    end
  end

  // The holding register follows the report, so it needs no load enable
  always_ff @(posedge clk_i) begin
    report_desc_q <= report_desc;
  end

  assign report_ptr_o       = report_ptr_q;
  assign report_issue_o     = report_issue;
  assign report_read_addr_o = report_read_ptr[PktAddrW-1:0];
  assign desc_shared_o      = desc_shared;

  // ASSERTIONS
`ifndef SYNTHESIS
  route_t read_route;

  assign read_route = '{line: held_i.line, channel: held_i.channel};

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   verdict_in |-> verdict_ptr_q != start_ptr_q)
  else $error("bfh_verdict_report: verdict without a packet");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   arb_valid_o && !arb_ready_i && !arb_early_o |=> arb_valid_o && $stable(
      arb_o
  ))
  else $error("bfh_verdict_report: verdict report changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   arb_early_o && !arb_ready_i |=> arb_valid_o && !arb_early_o && verdict_in &&
                   $stable(
      {arb_o.line, arb_o.channel, arb_o.seq}
  ))
  else $error("bfh_verdict_report: early report without its verdict");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   report_ahead_q |-> verdict_in && (verdict_ptr_q + 1'b1 == report_ptr_q))
  else $error("bfh_verdict_report: early report without its verdict in the next cycle");
  // Registered report flags
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   report_apart_q == (report_ptr_q != verdict_ptr_q))
  else $error("bfh_verdict_report: report pointer flag out of step");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   report_apart_q |-> report_pass_q == pass_q[report_ptr_q[PktAddrW-1:0]])
  else $error("bfh_verdict_report: report pass flag out of step");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   report_known |-> report_hit_q == hit_q[report_ptr_q[PktAddrW-1:0]])
  else $error("bfh_verdict_report: report key hit flag out of step");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   report_known |-> report_route_q == route_q[report_ptr_q[PktAddrW-1:0]])
  else $error("bfh_verdict_report: report line and channel out of step");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   report_fresh_q |-> report_route_q == read_route)
  else $error("bfh_verdict_report: report line and channel differ from the descriptor");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   report_select_q == {SelectCopies{report_fresh_q}})
  else $error("bfh_verdict_report: descriptor select copies differ");
`endif

endmodule

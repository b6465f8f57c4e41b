// Per-line error counters and global counters, several events per cycle.
module bfh_csr_err_cnt #(
    parameter type         lerr_evt_t = bfh_pkg::line_err_evt_t,
    parameter int unsigned LerrPorts  = 4,
    parameter int unsigned LineCountW = 32,
    parameter int unsigned GlobCountW = 48
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic      [                    LerrPorts-1:0] lerr_valid_i,
    input  lerr_evt_t [                    LerrPorts-1:0] lerr_i,
    input  logic      [        bfh_pkg::GlobCounters-1:0] glob_retx_i,
    input  logic      [        bfh_pkg::GlobCounters-1:0] glob_core_i,
    input  logic      [                              1:0] read_line_i,
    input  logic      [  $clog2(bfh_pkg::LineErrors)-1:0] read_line_counter_i,
    output logic      [                   LineCountW-1:0] read_line_value_o,
    input  logic      [$clog2(bfh_pkg::GlobCounters)-1:0] read_glob_counter_i,
    output logic      [                   GlobCountW-1:0] read_glob_value_o
);

  import bfh_pkg::*;

  localparam int unsigned Lines = 3;
  localparam int unsigned AddW = $clog2(LerrPorts + 1);

  // EVENT REGISTERS
  logic      [   LerrPorts-1:0] stage_valid;
  lerr_evt_t [   LerrPorts-1:0] stage_evt;
  logic      [GlobCounters-1:0] stage_retx;
  logic      [GlobCounters-1:0] stage_core;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid <= '0;
      stage_evt   <= '0;
      stage_retx  <= '0;
      stage_core  <= '0;
    end else begin
      stage_valid <= lerr_valid_i;
      stage_evt   <= lerr_i;
      stage_retx  <= glob_retx_i;
      stage_core  <= glob_core_i;
    end
  end

  // NOT_REPLY is kept for line R alone
  function automatic logic line_counted(input int l, input int k);
    return (k != int'(LERR_NOT_REPLY)) || (l == int'(LINE_R));
  endfunction

  // LINE ERROR COUNTERS
  // Every port can hit the same counter in one cycle, so each counter adds
  // the number of ports that hit it.
  logic [LineCountW-1:0] line_count[Lines][LineErrors];
  logic [      AddW-1:0] line_add  [Lines][LineErrors];

  always_comb begin
    for (int l = 0; l < Lines; l++) begin
      for (int k = 0; k < LineErrors; k++) begin
        line_add[l][k] = '0;
        for (int p = 0; p < LerrPorts; p++) begin
          line_add[l][k] += AddW'(stage_valid[p] && (stage_evt[p].line == line_e'(l)) &&
                                  stage_evt[p].inc[k]);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int l = 0; l < Lines; l++) begin
        for (int k = 0; k < LineErrors; k++) begin
          line_count[l][k] <= '0;
        end
      end
    end else begin
      for (int l = 0; l < Lines; l++) begin
        for (int k = 0; k < LineErrors; k++) begin
          if (line_counted(l, k)) begin
            line_count[l][k] <= line_count[l][k] + LineCountW'(line_add[l][k]);
          end else begin
            line_count[l][k] <= '0;
          end
        end
      end
    end
  end

  // GLOBAL COUNTERS
  logic [GlobCountW-1:0] glob_count[GlobCounters];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = 0; k < GlobCounters; k++) begin
        glob_count[k] <= '0;
      end
    end else begin
      for (int k = 0; k < GlobCounters; k++) begin
        glob_count[k] <= glob_count[k] + GlobCountW'(stage_retx[k]) + GlobCountW'(stage_core[k]);
      end
    end
  end

  // HOST READ
  always_comb begin
    read_line_value_o = '0;
    read_glob_value_o = '0;
    for (int l = 0; l < Lines; l++) begin
      for (int k = 0; k < LineErrors; k++) begin
        if ((read_line_i == 2'(l)) && (read_line_counter_i == $bits(read_line_counter_i)'(k))) begin
          read_line_value_o = line_count[l][k];
        end
      end
    end
    for (int k = 0; k < GlobCounters; k++) begin
      if (read_glob_counter_i == $bits(read_glob_counter_i)'(k)) read_glob_value_o = glob_count[k];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {lerr_valid_i, glob_retx_i, glob_core_i}
  ))
  else $error("bfh_csr_err_cnt: unknown event");
  for (genvar p = 0; p < LerrPorts; p++) begin : g_port_check
    assert property (@(posedge clk_i) disable iff (!rst_ni) lerr_valid_i[p] |-> !$isunknown(
        lerr_i[p]
    ) && (lerr_i[p].line != 2'd3))
    else $error("bfh_csr_err_cnt: bad line error event on port %0d", p);
  end
`endif

endmodule

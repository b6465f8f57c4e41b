// FIFO held in a two-port RAM with a three-entry flop stage at its output.
module bfh_reorder_queue #(
    parameter type         T      = logic [7:0],
    parameter int unsigned Depth  = 64,
    parameter bit          Bypass = 1'b0  // a push into an empty RAM goes to the output stage
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       push_i,
    input  T                           push_data_i,
    output logic                       pop_valid_o,
    input  logic                       pop_ready_i,
    output T                           pop_data_o,
    output logic [$clog2(Depth+1)-1:0] count_o
);

  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned CntW = $clog2(Depth + 1);
  localparam int unsigned Width = $bits(T);

  logic [ PtrW-1:0] write_ptr;
  logic [ PtrW-1:0] read_ptr;
  logic [ CntW-1:0] stored;  // in the RAM, not yet read
  logic             in_flight;  // RAM read issued last cycle
  logic [      1:0] out_count;
  T                 out_data                                 [3];
  logic [Width-1:0] ram_rdata;
  logic             pop;
  logic             read;
  logic             direct;  // push written straight into the output stage
  logic [      1:0] out_after_pop;

  // A read is issued while the output stage has room even if nothing pops,
  // which keeps the consumer's pop off the RAM read and the counters. The
  // third entry keeps one pop per cycle going.
  assign pop = pop_valid_o && pop_ready_i;
  assign out_after_pop = out_count - 2'(pop);
  assign read = (stored != '0) && ((3'(out_count) + 3'(in_flight)) < 3'd3);

  // With the bypass the output stage holds an entry whenever the queue does,
  // so a pop every cycle never finds it empty behind a RAM read.
  assign direct = Bypass && push_i && (stored == '0) &&
      ((3'(out_after_pop) + 3'(in_flight)) < 3'd3);

  assign pop_valid_o = (out_count != '0);
  assign pop_data_o = out_data[0];
  assign count_o = stored + CntW'(in_flight) + CntW'(out_count);

  // STORAGE
  bfh_ram_1r1w #(
      .Words(Depth),
      .Width(Width)
  ) ram (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .we_i(push_i && !direct),
      .waddr_i(write_ptr),
      .wdata_i(push_data_i),
      .re_i(read),
      .raddr_i(read_ptr),
      .rdata_o(ram_rdata)
  );

  // POINTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      stored    <= '0;
      in_flight <= 1'b0;
      out_count <= '0;
    end else begin
      if (push_i && !direct) begin
        write_ptr <= (write_ptr == PtrW'(Depth - 1)) ? '0 : write_ptr + 1'b1;
      end
      if (read) begin
        read_ptr <= (read_ptr == PtrW'(Depth - 1)) ? '0 : read_ptr + 1'b1;
      end
      stored    <= stored + CntW'(push_i && !direct) - CntW'(read);
      in_flight <= read;
      out_count <= out_after_pop + 2'(in_flight) + 2'(direct);
    end
  end

  // OUTPUT STAGE
  always_ff @(posedge clk_i) begin
    if (pop) begin
      out_data[0] <= out_data[1];
      out_data[1] <= out_data[2];
    end
    if (in_flight) begin
      out_data[out_after_pop] <= T'(ram_rdata);
    end
    if (direct) begin
      out_data[out_after_pop+2'(in_flight)] <= push_data_i;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(push_i && count_o == CntW'(Depth)))
  else $error("bfh_reorder_queue: push into a full queue");
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_flight |-> out_after_pop < 2'd3)
  else $error("bfh_reorder_queue: output stage overrun");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({push_i, pop_ready_i}))
  else $error("bfh_reorder_queue: unknown handshake");
  if (Bypass) begin : gen_bypass_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     (stored != '0 || in_flight) |-> out_count != '0)
    else $error("bfh_reorder_queue: output stage empty with entries behind it");
  end
`endif

endmodule

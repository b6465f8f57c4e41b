// Age order of deliver's requests, granting the oldest request that can go.
module bfh_deliver_age #(
    parameter int unsigned Requests = 4
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic [Requests-1:0] req_i,    // request present
    input  logic [Requests-1:0] renew_i,  // a new request replaces the one granted last cycle
    input  logic [Requests-1:0] go_i,     // request can be granted now
    output logic [Requests-1:0] pick_o    // oldest request that can go
);

  // older_q[i][j] is set when request i came before request j. Requests that
  // arrive in the same cycle are ordered by index, lower first.
  logic [Requests-1:0][Requests-1:0] older_q;
  logic [Requests-1:0]               req_q;
  logic [Requests-1:0]               arrive;

  assign arrive = req_i & (~req_q | renew_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q   <= '0;
      older_q <= '0;
    end else begin
      req_q <= req_i;
      for (int i = 0; i < Requests; i++) begin
        for (int j = 0; j < Requests; j++) begin
          if (i != j) begin
            if (arrive[i] && arrive[j]) older_q[i][j] <= (i < j);
            else if (arrive[j]) older_q[i][j] <= 1'b1;
            else if (arrive[i]) older_q[i][j] <= 1'b0;
          end
        end
      end
    end
  end

  // The order of this cycle's arrivals among themselves is the index order,
  // and they are younger than every request already waiting.
  always_comb begin
    for (int i = 0; i < Requests; i++) begin
      pick_o[i] = go_i[i];
      for (int j = 0; j < Requests; j++) begin
        if (i != j && go_i[j]) begin
          if (arrive[i] && arrive[j] && j < i) pick_o[i] = 1'b0;
          if (arrive[i] && !arrive[j]) pick_o[i] = 1'b0;
          if (!arrive[i] && !arrive[j] && older_q[j][i]) pick_o[i] = 1'b0;
        end
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(pick_o))
  else $error("bfh_deliver_age: two requests picked");
  assert property (@(posedge clk_i) disable iff (!rst_ni) (go_i & req_i) != '0 |-> pick_o != '0)
  else $error("bfh_deliver_age: no request picked while one can go");
  assert property (@(posedge clk_i) disable iff (!rst_ni) (pick_o & ~req_i) == '0)
  else $error("bfh_deliver_age: request picked that is not present");
`endif

endmodule

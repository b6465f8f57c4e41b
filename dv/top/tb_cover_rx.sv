// Frame fields of one receive port, decoded for the cover points.
module tb_cover_rx #(
    parameter bit Clear = 1'b0
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         tvalid_i,
    input  logic         tready_i,
    input  logic [127:0] tdata_i,
    input  logic         tlast_i,
    output logic         vlan_o,          // first beat of a tagged frame
    output logic         heartbeat_o,     // UDP length beat of a heartbeat
    output logic         max_text_o,      // UDP length beat of a 1440-byte text
    output logic         idle_in_frame_o  // frame paced with an idle cycle
);

  localparam int unsigned HeaderBytes = 16;
  localparam int unsigned TagBytes = Clear ? 0 : 16;
  localparam logic [15:0] HeartbeatLength = 16'(8 + HeaderBytes + TagBytes);
  localparam logic [15:0] MaxTextLength = 16'(8 + HeaderBytes + TagBytes + 1440);

  logic [7:0] beat_index;
  logic       in_frame;
  logic       vlan_seen;
  logic       accept;
  logic [15:0] udp_length;

  function automatic logic [7:0] byte_of(logic [127:0] data, int index);
    return data[8*index+:8];
  endfunction

  assign accept = tvalid_i && tready_i;

  // FRAME POSITION
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_index <= '0;
      in_frame <= 1'b0;
      vlan_seen <= 1'b0;
    end else if (accept) begin
      beat_index <= tlast_i ? '0 : (beat_index == 8'hFF ? beat_index : beat_index + 8'd1);
      in_frame <= !tlast_i;
      if (beat_index == 0) vlan_seen <= vlan_o;
    end
  end

  // UDP length lies in the third beat, four bytes later behind a tag
  assign udp_length = vlan_seen ? {byte_of(tdata_i, 10), byte_of(tdata_i, 11)}
                             : {byte_of(tdata_i, 6), byte_of(tdata_i, 7)};

  assign vlan_o = accept && beat_index == 0 &&
                  byte_of(tdata_i, 12) == 8'h81 && byte_of(tdata_i, 13) == 8'h00;
  assign heartbeat_o = accept && beat_index == 2 && udp_length == HeartbeatLength;
  assign max_text_o = accept && beat_index == 2 && udp_length == MaxTextLength;
  assign idle_in_frame_o = rst_ni && in_frame && !tvalid_i;

endmodule

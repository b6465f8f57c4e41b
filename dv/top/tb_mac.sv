// Receive MAC model: wire at a set rate into a 2 KiB FIFO, drained under tready.
module tb_mac #(
    parameter int Line = 0
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic [63:0]  time_i,
    output logic         tvalid_o,
    input  logic         tready_i,
    output logic [127:0] tdata_o,
    output logic [15:0]  tkeep_o,
    output logic         tlast_o,
    output logic         tuser_o
);
  import tb_top_pkg::*;

  typedef struct {
    tb_frame frame;
    int index;
  } fifo_beat_t;

  int rate;             // eighths of a byte per cycle
  int idle_pct;
  fifo_beat_t fifo[$];
  int fifo_bytes;
  int high_water;
  int overflows;
  int frames_in;
  int stall_cycles;
  longint unsigned wire_end[$];  // cycle after go of each frame's last byte on the wire
  int wire_bytes[$];

  tb_frame wire_frame;
  int wire_index;
  bit wire_drop;
  int credit;
  int gap_left;

  tb_frame out_frame;   // frame being presented, first beat accepted
  bit out_started;
  int pad_watch;
  int pad_low;
  tb_frame pad_frame;
  bit trace;

  initial begin
    tvalid_o = 1'b0;
    tdata_o = '0;
    tkeep_o = '0;
    tlast_o = 1'b0;
    tuser_o = 1'b0;
    fifo_bytes = 0;
    high_water = 0;
    overflows = 0;
    frames_in = 0;
    stall_cycles = 0;
    wire_frame = null;
    credit = 0;
    gap_left = 0;
    out_started = 0;
    pad_watch = -1;
    trace = $test$plusargs("trace");
  end

  function automatic logic [15:0] keep_of(int bytes);
    return (bytes >= 16) ? 16'hFFFF : ((16'h1 << bytes) - 16'h1);
  endfunction

  // WIRE INTO THE FIFO
  // credit counts wire bytes in eighths, gap_left the preamble and gap still owed.
  task automatic wire_step();
    int need;
    fifo_beat_t b;
    if (wire_frame == null) begin
      if (gap_left > 0) gap_left -= rate;
      if (gap_left > 0) return;
      if (mac_queue[Line].size() == 0 || mac_queue[Line][0].not_before > cycle - go_cycle) begin
        gap_left = 0;
        return;
      end
      wire_frame = mac_queue[Line].pop_front();
      wire_index = 0;
      frames_in++;
      wire_drop = fifo_bytes + 16 * wire_frame.beats.size() > FifoBytes;
      if (wire_drop) overflows++;
      credit = (gap_left < 0) ? -gap_left : rate;
      gap_left = 0;
    end else begin
      credit += rate;
    end
    while (wire_frame != null) begin
      need = 8 * wire_frame.beat_bytes(wire_index);
      if (credit < need) break;
      credit -= need;
      if (!wire_drop) begin
        b.frame = wire_frame;
        b.index = wire_index;
        fifo.push_back(b);
        fifo_bytes += 16;
        if (fifo_bytes > high_water) high_water = fifo_bytes;
      end
      wire_index++;
      if (wire_index == wire_frame.beats.size()) begin
        wire_end.push_back(cycle - go_cycle);
        wire_bytes.push_back(wire_frame.nbytes);
        wire_frame = null;
        gap_left = 8 * 20 - credit;
        credit = 0;
      end
    end
  endtask

  // AXI4-STREAM SIDE
  always @(posedge clk_i) begin
    fifo_beat_t head;
    if (rst_ni && tvalid_o && !tready_i) stall_cycles++;
    if (rst_ni && tvalid_o && tready_i) begin
      head = fifo.pop_front();
      fifo_bytes -= 16;
      if (head.index == 0) begin
        head.frame.t_first = time_i;
        head.frame.live = model.live;
        out_started = 1;
      end
      if (head.index == 3) head.frame.t_hdr = time_i;
      if (tlast_o) begin
        head.frame.t_last = time_i;
        if (trace)
          $display("TRACE %0d line %0d frame %0d ch %0d seq %0d class %0d first %0d last %0d",
                   time_i, Line, head.frame.id, head.frame.ch, head.frame.seq, head.frame.cls,
                   head.frame.t_first, time_i);
        out_started = 0;
        model.copy_accepted(head.frame);
        if (head.frame.pad_budget > 0) begin
          pad_watch = head.frame.pad_budget + 2;
          pad_low = 0;
          pad_frame = head.frame;
        end
      end
    end else if (pad_watch >= 0) begin
      if (!tready_i) pad_low++;
    end
    if (pad_watch >= 0 && rst_ni && tready_i && !(tvalid_o && tlast_o)) begin
      if (pad_low > pad_watch)
        model.error($sformatf("line %0d: tready low %0d cycles after truncated frame %0d, bound %0d",
                              Line, pad_low, pad_frame.id, pad_watch));
      pad_watch = -1;
    end

    // A partly accepted frame is not resumed after a block reset, and the beats
    // of it still on the wire are dropped too.
    if (!rst_ni) begin
      if (out_started) begin
        while (fifo.size() != 0 && fifo[0].frame == out_frame) begin
          void'(fifo.pop_front());
          fifo_bytes -= 16;
        end
        if (wire_frame == out_frame) wire_drop = 1;
        out_started = 0;
      end
      pad_watch = -1;
    end

    if (go) wire_step();

    if (!tvalid_o || (rst_ni && tready_i) || !rst_ni) begin
      if (fifo.size() != 0 && (tvalid_o && !rst_ni ? 1'b1 : $urandom_range(99) >= idle_pct)) begin
        head = fifo[0];
        out_frame = head.frame;
        tvalid_o <= 1'b1;
        tdata_o <= head.frame.beats[head.index];
        tkeep_o <= keep_of(head.frame.beat_bytes(head.index));
        tlast_o <= head.index == head.frame.beats.size() - 1;
        tuser_o <= (head.index == head.frame.beats.size() - 1) && head.frame.tuser;
      end else begin
        tvalid_o <= 1'b0;
        tdata_o <= 'x;
        tkeep_o <= 'x;
        tlast_o <= 1'bx;
        tuser_o <= 1'bx;
      end
    end
  end

  // Frames offered on the wire, with preamble and gap, that ended within the
  // first span cycles after go. A frame dropped at the FIFO counts too.
  function automatic real offered_rate(longint unsigned span);
    longint unsigned total = 0;
    foreach (wire_end[i]) if (wire_end[i] <= span) total += wire_bytes[i] + 20;
    return total * 8.0 / (span * 3.0);
  endfunction

  function automatic bit idle();
    return fifo.size() == 0 && wire_frame == null && mac_queue[Line].size() == 0;
  endfunction

endmodule

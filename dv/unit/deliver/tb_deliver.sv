// Deliver against a message model, with per-channel tickets over line streams and drain lanes.
module tb_deliver;

  timeunit 1ns; timeprecision 1ps;

  import bfh_pkg::*;

  localparam int unsigned Channels = BfhCfgEnc.Channels;
  localparam int unsigned LineSources = 2 * LineStreams;  // release streams of lines A and B
  localparam int unsigned Fronts = 2 * LineFronts;  // front stream slots of lines A and B
  localparam int unsigned LineSrc = LineSources + Fronts;
  localparam int unsigned DrainLanes = 6;  // short, long and four lead lanes
  localparam int unsigned Sources = LineSrc + DrainLanes;
  localparam int unsigned FrontA = LineSources;
  localparam int unsigned Short = LineSrc;
  localparam int unsigned Long = LineSrc + 1;
  localparam int unsigned Lead = LineSrc + 2;  // first lead lane
  localparam int unsigned StallLimit = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // DUT PORTS
  logic          [Sources-1:0] src_valid;
  logic          [Sources-1:0] src_ready;
  src_beat_t                   src_beat     [Sources];
  logic                        tvalid;
  logic                        tready;
  logic          [  BeatW-1:0] tdata;
  logic          [  KeepW-1:0] tkeep;
  logic                        tlast;
  msg_user_t                   tuser;
  logic                        done_valid;
  logic          [  ChanW-1:0] done_channel;
  logic                        err_valid;
  line_err_evt_t               err_event;

  logic                        part_valid;
  logic          [  ChanW-1:0] part_channel;
  logic          [ Fronts-1:0] front_go;
  logic          [ Fronts-1:0] front_done;

  bfh_deliver #(
      .DrainLanes(DrainLanes)
  ) dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .line_valid_i        (src_valid[LineSources-1:0]),
      .line_ready_o        (src_ready[LineSources-1:0]),
      .line_beat_i         (line_beat),
      .line_idle_o         (),
      .front_valid_i       (src_valid[LineSrc-1:LineSources]),
      .front_ready_o       (src_ready[LineSrc-1:LineSources]),
      .front_beat_i        (front_beat),
      .front_go_o          (front_go),
      .front_done_o        (front_done),
      .lane_valid_i        (src_valid[Sources-1:LineSrc]),
      .lane_ready_o        (src_ready[Sources-1:LineSrc]),
      .lane_beat_i         (lane_beat),
      .m_axis_tvalid_o     (tvalid),
      .m_axis_tready_i     (tready),
      .m_axis_tdata_o      (tdata),
      .m_axis_tkeep_o      (tkeep),
      .m_axis_tlast_o      (tlast),
      .m_axis_tuser_o      (tuser),
      .drain_done_valid_o  (done_valid),
      .drain_done_channel_o(done_channel),
      .drain_part_valid_o  (part_valid),
      .drain_part_channel_o(part_channel),
      .line_err_valid_o    (err_valid),
      .line_err_o          (err_event)
  );

  src_beat_t [LineSources-1:0] line_beat;
  src_beat_t [     Fronts-1:0] front_beat;
  src_beat_t [ DrainLanes-1:0] lane_beat;

  always_comb begin
    for (int s = 0; s < LineSources; s++) line_beat[s] = src_beat[s];
    for (int l = 0; l < Fronts; l++) front_beat[l] = src_beat[LineSources+l];
    for (int l = 0; l < DrainLanes; l++) lane_beat[l] = src_beat[LineSrc+l];
  end

  // MODEL
  typedef struct {
    logic [BeatW-1:0] data;
    logic [KeepW-1:0] keep;
    logic             last;
    msg_user_t        user;
  } out_beat_t;

  src_beat_t                  src_q         [ Sources] [$];
  out_beat_t                  expected      [Channels] [$];
  logic         [TicketW-1:0] next_ticket   [Channels];
  int unsigned                exp_errors    [       4];
  int unsigned                got_errors    [       4];
  int unsigned                exp_done      [Channels];
  int unsigned                got_done      [Channels];
  int unsigned                exp_part      [Channels];
  int unsigned                got_part      [Channels];
  src_beat_t                  deferred      [Channels] [$];  // rest of a run behind a lead part
  int unsigned                cont_beats    [Channels] [$];  // beats deferred by each lead part
  bit                         defer;  // send_packet holds the beats back for the long lane
  // A rest beat waits at its stream until deliver has reported the first
  // message of its packet: the tag is 1 + the packet's number among the led
  // packets of its front slot, and the slot is in the top bits.
  int unsigned                src_tag       [Sources] [$];
  int unsigned                exp_front     [ Fronts];
  int unsigned                got_front     [ Fronts];
  int unsigned                led_packets;
  int unsigned                led_whole;
  logic         [       63:0] next_seq;

  longint                     cycle;
  longint                     last_progress;
  int unsigned                errors;
  int unsigned                out_beats;
  int unsigned                messages;
  int unsigned                packets;
  int unsigned                markers;
  int unsigned                framing;
  int unsigned                empty_packets;
  int unsigned                valid_pct     [ Sources];
  int unsigned                ready_pct;

  // Messages of the packet being built
  byte unsigned               text          [       $];

  // Expected output of one packet, from the message rules of the wire format
  task automatic expect_packet(src_beat_t hdr_beat, int unsigned line_index);
    int unsigned pos;
    int unsigned index;
    int unsigned remain;
    int unsigned length;
    int unsigned take;
    out_beat_t   beat;
    bit          fault;
    pos   = 0;
    index = 0;
    fault = 1'b0;
    while (1) begin
      remain = text.size() - pos;
      if (remain == 0) begin
        if (index != hdr_beat.hdr.msg_count) fault = 1'b1;
        break;
      end
      if (remain < 2) begin
        fault = 1'b1;
        break;
      end
      length = {text[pos], text[pos+1]};
      if (length == 0 || length > remain - 2 || index >= hdr_beat.hdr.msg_count) begin
        fault = 1'b1;
        break;
      end
      pos += 2;
      while (length != 0) begin
        take = (length > 16) ? 16 : length;
        beat.data = '0;
        beat.keep = '0;
        for (int j = 0; j < take; j++) begin
          beat.data[8*j+:8] = text[pos+j];
          beat.keep[j] = 1'b1;
        end
        length -= take;
        pos += take;
        beat.last = (length == 0);
        beat.user.kind = KIND_DATA;
        beat.user.line = hdr_beat.hdr.line;
        beat.user.channel = hdr_beat.hdr.channel;
        beat.user.seq = hdr_beat.hdr.seq;
        beat.user.msg_index = MsgCntW'(index);
        beat.user.time_stamp = hdr_beat.hdr.time_stamp;
        expected[hdr_beat.hdr.channel].push_back(beat);
      end
      index++;
      messages++;
    end
    if (fault) begin
      exp_errors[line_index]++;
      framing++;
    end
  endtask

  // Send the current text as one packet on a source.
  task automatic send_packet(int unsigned source, src_beat_t hdr_beat, bit rec_last);
    src_beat_t   beat;
    int unsigned beats;
    beats = (text.size() == 0) ? 1 : (text.size() + 15) / 16;
    hdr_beat.hdr.text_bytes = LenW'(text.size());
    expect_packet(hdr_beat, int'(hdr_beat.hdr.line));
    for (int b = 0; b < beats; b++) begin
      beat = hdr_beat;
      beat.data = '0;
      for (int j = 0; j < 16; j++) begin
        if (16 * b + j < text.size()) beat.data[BeatW-1-8*j-:8] = text[16*b+j];
      end
      beat.first = (b == 0);
      beat.last = (b == beats - 1);
      beat.rec_last = beat.last && rec_last;
      if (defer) begin
        deferred[hdr_beat.hdr.channel].push_back(beat);
      end else begin
        src_q[source].push_back(beat);
        src_tag[source].push_back(0);
      end
    end
    // A packet of one message on a front stream is sent whole there
    if (source >= LineSources && source < LineSrc) exp_front[source-LineSources]++;
    packets++;
    if (text.size() == 0) empty_packets++;
  endtask

  function automatic src_beat_t new_header(int unsigned channel, line_e line);
    src_beat_t h;
    h = '0;
    h.hdr.kind = KIND_DATA;
    h.hdr.line = line;
    h.hdr.channel = ChanW'(channel);
    h.hdr.seq = next_seq;
    next_seq += 64'd1;
    h.hdr.time_stamp = {$urandom, $urandom};
    h.hdr.ticket = next_ticket[channel];
    return h;
  endfunction

  // Random messages filling up to a random text length, with an optional fault.
  function automatic int unsigned build_text(int unsigned max_msg);
    int unsigned budget;
    int unsigned count;
    int unsigned length;
    text.delete();
    count  = 0;
    budget = $urandom_range(MaxTextBytes);
    if ($urandom_range(9) == 0) budget = 0;
    while (text.size() + 3 <= budget) begin
      length = $urandom_range((max_msg < budget - text.size() - 2) ? max_msg :
                              budget - text.size() - 2, 1);
      text.push_back(byte'(length >> 8));
      text.push_back(byte'(length));
      for (int i = 0; i < length; i++) text.push_back(byte'($urandom));
      count++;
    end
    return count;
  endfunction

  // Damage a packet's framing in one of the ways the wire format forbids.
  function automatic int unsigned damage(int unsigned count);
    int unsigned kind;
    kind = $urandom_range(4);
    case (kind)
      0:
      if (text.size() >= 2) begin  // zero length
        text[0] = 8'h00;
        text[1] = 8'h00;
      end
      1:
      if (text.size() >= 2) begin  // length past the end
        text[0] = byte'((text.size() - 1) >> 8);
        text[1] = byte'(text.size() - 1);
      end
      2: return count + 1;  // count above the messages
      3: if (count != 0) return count - 1;  // count below the messages
      default: begin  // bytes left over
        repeat ($urandom_range(3, 1)) text.push_back(byte'($urandom));
      end
    endcase
    return count;
  endfunction

  // A source that is not a front stream, from any number
  function automatic int unsigned plain_source(int unsigned k);
    int unsigned s;
    s = k % (Sources - Fronts);
    return (s < LineSources) ? s : s + Fronts;
  endfunction

  // A packet whose first message leaves on a front stream slot of its line,
  // as a packet of that message alone, and whose rest follows on a release
  // stream once deliver reports the first message out. The rest starts with a
  // lead-in beat whose length prefix reaches the second message, and
  // skip_first makes the splitter send none of that message. A packet whose
  // first message fills the text goes whole on the slot, and so does a
  // malformed one or one without text, as its first beat alone.
  task automatic add_led(int unsigned line_index, int unsigned channel, int unsigned max_msg,
                         int unsigned fault_pct);
    src_beat_t   h;
    src_beat_t   beat;
    int unsigned count;
    int unsigned first_bytes;
    int unsigned beats;
    int unsigned stream;
    int unsigned slot;
    int unsigned skip;
    bit          fits;
    bit          whole;
    count = build_text(max_msg);
    h = new_header(channel, (line_index == 0) ? LINE_A : LINE_B);
    if ($urandom_range(99) < fault_pct) count = damage(count);
    h.hdr.msg_count = MsgCntW'(count);
    h.hdr.text_bytes = LenW'(text.size());
    first_bytes = (text.size() >= 2) ? 2 + {text[0], text[1]} : 0;
    fits = (text.size() >= 2) && (count != 0) && (first_bytes > 2) && (first_bytes <= text.size());
    whole = !fits || (first_bytes == text.size());
    expect_packet(h, int'(h.hdr.line));
    slot = FrontA + line_index * LineFronts + $urandom_range(LineFronts - 1);
    if (!fits) begin
      beat = h;
      beat.hdr.text_bytes = LenW'((text.size() > 16) ? 16 : text.size());
      beat.data = '0;
      for (int j = 0; j < 16; j++) if (j < text.size()) beat.data[BeatW-1-8*j-:8] = text[j];
      beat.first = 1'b1;
      beat.last = 1'b1;
      beat.rec_last = 1'b1;
      src_q[slot].push_back(beat);
      src_tag[slot].push_back(0);
    end else begin
      beats = (first_bytes + 15) / 16;
      for (int b = 0; b < beats; b++) begin
        beat = h;
        beat.hdr.text_bytes = LenW'(first_bytes);
        beat.hdr.msg_count = whole ? h.hdr.msg_count : MsgCntW'(1);
        beat.data = '0;
        for (int j = 0; j < 16; j++) begin
          if (16 * b + j < first_bytes) beat.data[BeatW-1-8*j-:8] = text[16*b+j];
        end
        beat.first = (b == 0);
        beat.last = (b == beats - 1);
        beat.rec_last = beat.last && whole;
        src_q[slot].push_back(beat);
        src_tag[slot].push_back(0);
      end
    end
    if (!whole) begin
      stream = line_index * LineStreams + $urandom_range(LineStreams - 1);
      skip = first_bytes / 16;
      beats = 1 + (text.size() + 15) / 16 - skip;
      for (int b = 0; b < beats; b++) begin
        beat = h;
        beat.hdr.text_bytes = LenW'(text.size() - 16 * skip + 16);
        beat.data = '0;
        if (b == 0) begin
          beat.data[BeatW-1-:16] = 16'(14 + first_bytes % 16);
        end else begin
          for (int j = 0; j < 16; j++) begin
            if (16 * (skip + b - 1) + j < text.size())
              beat.data[BeatW-1-8*j-:8] = text[16*(skip+b-1)+j];
          end
        end
        beat.first = (b == 0);
        beat.last = (b == beats - 1);
        beat.rec_last = beat.last;
        beat.skip_first = 1'b1;
        src_q[stream].push_back(beat);
        src_tag[stream].push_back(((slot - FrontA) << 24) | (exp_front[slot-FrontA] + 1));
      end
    end
    exp_front[slot-FrontA]++;
    led_packets++;
    if (whole) led_whole++;
    packets++;
    if (text.size() == 0) empty_packets++;
    next_ticket[channel]++;
  endtask

  // One record: a packet on a line source, or a run or marker on the drain.
  task automatic add_record(int unsigned source, int unsigned channel, int unsigned max_msg,
                            int unsigned fault_pct);
    src_beat_t   h;
    int unsigned count;
    int unsigned run;
    out_beat_t   beat;
    line_e       line;
    int unsigned deferred_before;
    bit          marked;
    if (source >= LineSources && source < LineSrc) begin
      add_led((source - LineSources) / LineFronts, channel, max_msg, fault_pct);
      return;
    end
    // Each lead lane serves two channels of its own, and a record of a
    // channel whose run still continues from a lead lane goes to the short
    // lane. A run continued from a lead lane enters the long lane alone:
    // while one is pending no other record goes to the long lane, and a run
    // starts on a lead lane only when the long lane is empty. A queued record
    // ahead of the continuation could otherwise wait on a record behind it.
    if (source >= Lead) channel = 16 + 2 * (source - Lead) + channel % 2;
    if (source == Long && continuation_pending()) source = Short;
    if (source >= Short && $urandom_range(5) == 0) begin
      h = new_header(channel, LINE_A);
      h.hdr.kind = ($urandom_range(1) == 0) ? KIND_LOSS : KIND_RESET;
      h.hdr.seq_aux = {$urandom, $urandom};
      h.first = 1'b1;
      h.last = 1'b1;
      h.rec_last = 1'b1;
      src_q[source].push_back(h);
      src_tag[source].push_back(0);
      beat.data = {h.hdr.seq_aux, h.hdr.seq};
      beat.keep = '1;
      beat.last = 1'b1;
      beat.user.kind = h.hdr.kind;
      beat.user.line = h.hdr.line;
      beat.user.channel = h.hdr.channel;
      beat.user.seq = h.hdr.seq;
      beat.user.msg_index = '0;
      beat.user.time_stamp = h.hdr.time_stamp;
      expected[channel].push_back(beat);
      markers++;
      exp_done[channel]++;
      if (source >= Lead) begin
        exp_part[channel]++;
        cont_beats[channel].push_back(0);
      end
    end else begin
      run = (source >= Short) ? $urandom_range(4, 1) : 1;
      if (source >= Lead && (src_q[Long].size() != 0 || continuation_pending())) run = 1;
      // A record that starts at once in the short or long lane marks its
      // first packet, whose messages then rank with the first messages.
      marked = (source == Short || source == Long) && $urandom_range(2) == 0;
      deferred_before = deferred[channel].size();
      for (int p = 0; p < run; p++) begin
        line = (source < LineStreams) ? LINE_A : (source < LineSources) ?
            (($urandom_range(3) == 0) ? LINE_R : LINE_B) : line_e'($urandom_range(2));
        h = new_header(channel, line);
        count = build_text(max_msg);
        if ($urandom_range(99) < fault_pct) count = damage(count);
        h.hdr.msg_count = MsgCntW'(count);
        // The lead lane reads a run's first packet, and the long lane the rest
        // once the drain has seen that packet leave.
        defer = (source >= Lead && p != 0);
        h.lead = marked && p == 0;
        send_packet(source, h, p == run - 1);
        defer = 1'b0;
      end
      if (source >= Short) exp_done[channel]++;
      if (source >= Lead) begin
        exp_part[channel]++;
        cont_beats[channel].push_back(deferred[channel].size() - deferred_before);
      end
    end
    next_ticket[channel]++;
  endtask

  // A run continued from the lead lane not yet handed to the long lane
  function automatic bit continuation_pending();
    for (int c = 0; c < Channels; c++) if (deferred[c].size() != 0) return 1'b1;
    return 1'b0;
  endfunction

  // Runs of several channels on the long lane, interleaved packet by packet
  // as the lane switches channels between packets.
  task automatic add_interleaved(int unsigned channels, int unsigned packets_each,
                                 int unsigned max_msg);
    src_beat_t h;
    int unsigned count;
    if (continuation_pending()) run_out();
    for (int p = 0; p < packets_each; p++) begin
      for (int c = 0; c < channels; c++) begin
        h = new_header(c, line_e'($urandom_range(2)));
        count = build_text(max_msg);
        h.hdr.msg_count = MsgCntW'(count);
        send_packet(Long, h, p == packets_each - 1);
      end
    end
    for (int c = 0; c < channels; c++) begin
      exp_done[c]++;
      next_ticket[c]++;
    end
  endtask

  // WATCHDOG
  // A fault that stalls a handshake or repeats an error every cycle ends the
  // run here rather than at the wall-clock limit of the mutant runner.
  localparam longint WatchdogCycles = 3_000_000;
  localparam int unsigned ErrorLimit = 20;
  longint watchdog_cycles = 0;

  always @(posedge clk) begin
    watchdog_cycles++;
    if (watchdog_cycles > WatchdogCycles) begin
      $fatal(1, "deliver: watchdog, still running after %0d cycles", watchdog_cycles);
    end
    if (errors >= ErrorLimit) begin
      $fatal(1, "deliver: stopped after %0d errors", errors);
    end
  end

  // ARBITRATION WATCH
  // Message starts at the output. A short or long lane message that passes a
  // line message that could go is counted until a line message goes, a short
  // lane message that passes a waiting long lane until the long lane goes, and
  // a later line message or an undue drain message must never pass a first
  // message that could go.
  bit arb_watch = 1'b0;
  int unsigned drain_run = 0;
  int unsigned drain_run_max = 0;
  int unsigned short_run = 0;
  int unsigned short_run_max = 0;
  int unsigned first_passed = 0;
  int unsigned first_waits = 0;  // grants made while a first message could go

  function automatic bit marked_first(int unsigned source);
    return dut.item_lead[source] && dut.item_user[source].msg_index == '0;
  endfunction

  function automatic bit line_can_go();
    for (int s = 0; s < LineSrc; s++) if (dut.can_go[s]) return 1'b1;
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    if (rst_n && dut.granted && !dut.locked) begin
      if ((dut.first_go & ~dut.grant) != '0) begin
        first_waits++;
        if (!dut.first_go[dut.grant_index]) first_passed++;
      end
    end
    if (rst_n && arb_watch && dut.granted && !dut.locked) begin
      // The first message of a marked packet of the short or long lane goes
      // among the first messages
      if ((dut.grant_index == Short || dut.grant_index == Long) && !marked_first(dut.grant_index)) begin
        if (line_can_go()) drain_run++;
        if (drain_run > drain_run_max) drain_run_max = drain_run;
      end else if (dut.grant_index < LineSrc) begin
        drain_run = 0;
      end
      if (dut.grant_index == Short && !marked_first(Short) && dut.can_go[Long]) begin
        short_run++;
        if (short_run > short_run_max) short_run_max = short_run;
      end else if (dut.grant_index == Long) begin
        short_run = 0;
      end
    end
  end

  // SAMPLE AND DRIVE
  bit src_taken[Sources];

  task automatic sample ();
    out_beat_t   exp;
    int unsigned ch;
    for (int s = 0; s < Sources; s++) begin
      src_taken[s] = src_valid[s] && src_ready[s];
      if (src_taken[s]) begin
        void'(src_q[s].pop_front());
        void'(src_tag[s].pop_front());
        last_progress = cycle;
      end
    end
    if (tvalid && tready) begin
      last_progress = cycle;
      out_beats++;
      ch = tuser.channel;
      if (expected[ch].size() == 0) begin
        $error("deliver: unexpected beat on channel %0d seq %0h", ch, tuser.seq);
        errors++;
      end else begin
        exp = expected[ch].pop_front();
        if (tdata !== exp.data || tkeep !== exp.keep || tlast !== exp.last || tuser !== exp.user) begin
          errors++;
          if (errors < 20) begin
            $error("deliver: channel %0d got seq %0h idx %0d kind %0d keep %h last %0b data %h",
                   ch, tuser.seq, tuser.msg_index, tuser.kind, tkeep, tlast, tdata);
            $display("  expected seq %0h idx %0d kind %0d keep %h last %0b data %h", exp.user.seq,
                     exp.user.msg_index, exp.user.kind, exp.keep, exp.last, exp.data);
          end
        end
      end
    end
    if (err_valid) begin
      if (err_event.inc != (LineErrors'(1) << LERR_FRAMING)) begin
        $error("deliver: error event with counters %b", err_event.inc);
        errors++;
      end
      got_errors[err_event.line]++;
    end
    if (done_valid) got_done[done_channel]++;
    for (int l = 0; l < Fronts; l++) begin
      if (!front_done[l]) continue;
      got_front[l]++;
      if (got_front[l] > exp_front[l]) begin
        $error("deliver: front stream report on line %0d without a first message", l);
        errors++;
      end
    end
    if (part_valid) begin
      got_part[part_channel]++;
      if (cont_beats[part_channel].size() == 0) begin
        $error("deliver: lead lane part of channel %0d not sent", part_channel);
        errors++;
      end else begin
        repeat (cont_beats[part_channel].pop_front()) begin
          src_q[Long].push_back(deferred[part_channel].pop_front());
          src_tag[Long].push_back(0);
        end
      end
    end
  endtask

  task automatic drive();
    for (int s = 0; s < Sources; s++) begin
      if (src_valid[s] && !src_taken[s]) continue;
      src_valid[s] = (src_q[s].size() != 0) && ($urandom_range(99) < valid_pct[s]);
      // The verdict buffer offers a front stream's first beat only while its
      // ticket is due, and gives the packet up otherwise.
      if (src_valid[s] && s >= LineSources && s < LineSrc && src_q[s][0].first &&
          dut.next_ticket[src_q[s][0].hdr.channel] != src_q[s][0].hdr.ticket)
        src_valid[s] = 1'b0;
      if (src_valid[s] && src_tag[s][0] != 0 &&
          got_front[src_tag[s][0] >> 24] < (src_tag[s][0] & 32'h00ff_ffff))
        src_valid[s] = 1'b0;
      if (src_valid[s]) src_beat[s] = src_q[s][0];
    end
    tready = ($urandom_range(99) < ready_pct);
  endtask

  task automatic step();
    @(posedge clk);
    cycle++;
    sample ();
    #0.5;
    drive();
  endtask

  function automatic bit all_done();
    for (int s = 0; s < Sources; s++) if (src_q[s].size() != 0) return 1'b0;
    for (int c = 0; c < Channels; c++) if (expected[c].size() != 0) return 1'b0;
    return 1'b1;
  endfunction

  task automatic run_out();
    last_progress = cycle;
    while (!all_done() && cycle - last_progress < StallLimit) step();
    repeat (10) step();
    if (!all_done()) begin
      $error("deliver: stalled with work left");
      errors++;
      for (int i = 0; i < Sources; i++) begin
        if (src_q[i].size() != 0)
          $display("  source %0d: %0d beats, head channel %0d ticket %0d (next %0d)", i,
                   src_q[i].size(), src_q[i][0].hdr.channel, src_q[i][0].hdr.ticket,
                   dut.next_ticket[src_q[i][0].hdr.channel]);
      end
      for (int c = 0; c < Channels; c++) begin
        if (deferred[c].size() != 0)
          $display("  channel %0d: %0d deferred beats, next ticket %0d", c, deferred[c].size(),
                   dut.next_ticket[c]);
      end
    end
  endtask

  // Drain and part counts of a one-packet record, and the channel's next ticket
  function automatic void count_record(int unsigned source, int unsigned channel);
    if (source >= Short) exp_done[channel]++;
    if (source >= Lead) begin
      exp_part[channel]++;
      cont_beats[channel].push_back(0);
    end
    next_ticket[channel]++;
  endfunction

  // A long packet of two-beat messages leaves from one line stream, and a
  // one-message packet of another channel arrives on another source while it
  // leaves. Returns the cycles from the short packet's first beat at its
  // source to its first output beat, less the beats that the long packet
  // still sent after that beat without a gap. For a packet of a drain lane
  // only the message in progress is taken off, so a wait for the turn of the
  // drain lanes shows.
  task automatic measure_behind_long(int unsigned source, int unsigned other, output int result,
                                     input bit marked = 1'b0);
    src_beat_t h;
    longint start;
    int unsigned in_progress;
    bit          in_message;
    build_long_text(40, 32);
    h = new_header(5, LINE_A);
    h.hdr.msg_count = 40;
    send_packet(source, h, 1'b1);
    count_record(source, 5);
    while (!tvalid) step();
    repeat (20) step();
    text.delete();
    text.push_back(8'h00);
    text.push_back(8'd10);
    for (int i = 0; i < 10; i++) text.push_back(byte'($urandom));
    h = new_header(6, LINE_A);
    h.hdr.msg_count = 1;
    h.lead = marked;
    send_packet(other, h, 1'b1);
    count_record(other, 6);
    start = -1;
    result = -1;
    in_progress = 0;
    in_message = 1'b1;
    while (result < 0) begin
      step();
      if (start < 0 && src_valid[other]) start = cycle;
      if (start >= 0 && in_message && tvalid && tuser.channel == 5 &&
          in_progress == cycle - start - 1) begin
        in_progress++;
        if (tlast && other >= Short) in_message = 1'b0;
      end
      if (start >= 0 && tvalid && tuser.channel == 6) result = int'(cycle - start) - in_progress;
    end
    run_out();
  endtask

  // A text of the given number of messages, each of the given body length
  function automatic void build_long_text(int unsigned count, int unsigned length);
    text.delete();
    for (int m = 0; m < count; m++) begin
      text.push_back(byte'(length >> 8));
      text.push_back(byte'(length));
      for (int i = 0; i < length; i++) text.push_back(byte'($urandom));
    end
  endfunction

  // Cycles from a source's first beat to the first output beat, output idle.
  task automatic measure_latency(int unsigned source, int unsigned length, output int result);
    src_beat_t h;
    longint start;
    text.delete();
    text.push_back(byte'(length >> 8));
    text.push_back(byte'(length));
    for (int i = 0; i < length; i++) text.push_back(byte'($urandom));
    h = new_header(4, (source < LineStreams) ? LINE_A : LINE_B);
    h.hdr.msg_count = 1;
    send_packet(source, h, 1'b1);
    count_record(source, 4);
    start  = -1;
    result = -1;
    while (result < 0) begin
      step();
      if (start < 0 && src_valid[source]) start = cycle;
      if (start >= 0 && tvalid) result = int'(cycle - start);
    end
    run_out();
  endtask

  // PHASES
  initial begin
    int latency[Sources];
    int latency_long;
    int behind[8];
    longint start;
    int unsigned beats_before;
    real rate_long;
    real rate_tiny;
    errors = 0;
    cycle = 0;
    next_seq = 64'h100;
    out_beats = 0;
    src_valid = '0;
    foreach (src_beat[s]) src_beat[s] = '0;
    foreach (next_ticket[c]) next_ticket[c] = '0;
    foreach (exp_done[c]) begin
      exp_done[c] = 0;
      got_done[c] = 0;
      exp_part[c] = 0;
      got_part[c] = 0;
    end
    defer = 1'b0;
    led_packets = 0;
    led_whole = 0;
    foreach (exp_front[l]) begin
      exp_front[l] = 0;
      got_front[l] = 0;
    end
    foreach (exp_errors[i]) begin
      exp_errors[i] = 0;
      got_errors[i] = 0;
    end
    tready = 1'b1;
    ready_pct = 100;
    foreach (valid_pct[s]) valid_pct[s] = 100;
    repeat (4) @(posedge clk);
    #0.5 rst_n = 1'b1;

    // Latency on an idle output
    for (int s = 0; s < Sources; s++) measure_latency(s, 10, latency[s]);
    measure_latency(0, 40, latency_long);
    $display(
        "MEASURE deliver source_to_output cycles A %0d %0d %0d B %0d %0d %0d front A %0d B %0d short %0d long %0d lead %0d (10-byte message)",
        latency[0], latency[1], latency[2], latency[3], latency[4], latency[5], latency[FrontA],
        latency[FrontA+LineFronts], latency[Short], latency[Long], latency[Lead]);
    $display("MEASURE deliver source_to_output cycles %0d (40-byte message, back-to-back beats)",
             latency_long);

    // A short packet on one stream of a line while a long packet of two-beat
    // messages leaves from the other: it waits only for the message in progress.
    measure_behind_long(0, 1, behind[0]);
    measure_behind_long(1, 0, behind[1]);
    measure_behind_long(3, 5, behind[2]);
    measure_behind_long(0, 4, behind[3]);
    measure_behind_long(0, FrontA, behind[4]);
    measure_behind_long(1, FrontA + LineFronts + 1, behind[5]);
    // A marked packet of the short or long lane does not wait for the turn
    // of those lanes, which falls due only after two line messages.
    measure_behind_long(0, Short, behind[6], 1'b1);
    measure_behind_long(3, Long, behind[7], 1'b1);
    $display("MEASURE deliver behind_long cycles %0d %0d %0d %0d, front stream %0d %0d (short packet behind a long one, less the beats of the long packet without a gap), marked short lane %0d, marked long lane %0d (less the message in progress alone)",
             behind[0], behind[1], behind[2], behind[3], behind[4], behind[5], behind[6],
             behind[7]);
    foreach (behind[i]) begin
      if (behind[i] > latency[(i == 6) ? Short : (i == 7) ? Long : 0]) begin
        $error("deliver: a first message waited %0d cycles beyond the message in progress", behind[i]);
        errors++;
      end
    end

    // Every message length at every offset of its first body byte
    for (int length = 1; length <= 1438; length++) begin
      src_beat_t   h;
      int unsigned lead;
      lead = (length - 1) % 17;  // leading message moves the offset
      text.delete();
      if (lead != 0 && lead + 2 + length + 2 <= MaxTextBytes) begin
        text.push_back(8'h00);
        text.push_back(byte'(lead));
        for (int i = 0; i < lead; i++) text.push_back(byte'($urandom));
      end
      text.push_back(byte'(length >> 8));
      text.push_back(byte'(length));
      for (int i = 0; i < length; i++) text.push_back(byte'($urandom));
      h = new_header(length % Channels, LINE_A);
      h.hdr.msg_count = (text.size() == length + 2) ? 1 : 2;
      send_packet(plain_source(length), h, 1'b1);
      count_record(plain_source(length), length % Channels);
      if (length % 64 == 0) run_out();
    end
    run_out();

    // Short messages at every offset, behind a leading message of 0 to 16 bytes
    for (int length = 1; length <= 40; length++) begin
      for (int lead = 0; lead <= 16; lead++) begin
        src_beat_t h;
        text.delete();
        if (lead != 0) begin
          text.push_back(8'h00);
          text.push_back(byte'(lead));
          for (int i = 0; i < lead; i++) text.push_back(byte'($urandom));
        end
        for (int m = 0; m < 3; m++) begin
          text.push_back(byte'(length >> 8));
          text.push_back(byte'(length));
          for (int i = 0; i < length; i++) text.push_back(byte'($urandom));
        end
        h = new_header(lead % 8, LINE_B);
        h.hdr.msg_count = (lead != 0) ? 4 : 3;
        send_packet(plain_source(lead), h, 1'b1);
        count_record(plain_source(lead), lead % 8);
      end
      run_out();
    end

    // Mixed records over every source, tickets in decision order
    ready_pct = 70;
    foreach (valid_pct[s]) valid_pct[s] = 70 + 20 * (s % 2);
    for (int i = 0; i < 3000; i++) begin
      add_record($urandom_range(Sources - 1), $urandom_range(5),
                 ($urandom_range(3) == 0) ? 1438 : 40, 8);
      if (i % 7 == 3) add_interleaved($urandom_range(4, 2), $urandom_range(3, 1), 40);
      if (i % 100 == 99) run_out();
    end
    run_out();

    // Every source saturated with short messages: a line message waits for at
    // most one short or long lane message, and the long lane gets a turn after
    // two of the short lane's.
    ready_pct = 100;
    foreach (valid_pct[s]) valid_pct[s] = 100;
    arb_watch = 1'b1;
    for (int i = 0; i < 400; i++) add_record(i % Sources, 8 + i % 16, 10, 0);
    run_out();
    arb_watch = 1'b0;
    $display("MEASURE deliver drain_messages_between_line_messages max %0d, short_between_long max %0d",
             drain_run_max, short_run_max);
    if (drain_run_max > 1 || short_run_max > 2) begin
      $error("deliver: %0d drain messages passed a waiting line, %0d short-lane messages a waiting long lane",
             drain_run_max, short_run_max);
      errors++;
    end
    $display("MEASURE deliver grants while a first message could go %0d, of them passing it %0d",
             first_waits, first_passed);
    if (first_waits == 0 || first_passed != 0) begin
      $error("deliver: %0d grants passed a first message that could go, in %0d", first_passed,
             first_waits);
      errors++;
    end

    // Throughput, long messages, no backpressure
    ready_pct = 100;
    foreach (valid_pct[s]) valid_pct[s] = 100;
    for (int i = 0; i < 300; i++)
    add_record($urandom_range(Sources - 1), $urandom_range(Channels - 1), 1438, 0);
    beats_before = out_beats;
    start = cycle;
    run_out();
    rate_long = real'(out_beats - beats_before) / real'(cycle - start - 10);

    // Throughput, tiny messages
    for (int i = 0; i < 300; i++)
    add_record($urandom_range(Sources - 1), $urandom_range(Channels - 1), 3, 0);
    beats_before = out_beats;
    start = cycle;
    run_out();
    rate_tiny = real'(out_beats - beats_before) / real'(cycle - start - 10);
    $display("MEASURE deliver output_beats_per_cycle %0.3f (long messages) %0.3f (1 to 3 bytes)",
             rate_long, rate_tiny);

    // Heavy backpressure with one channel spread over all sources
    ready_pct = 20;
    for (int i = 0; i < 600; i++) add_record($urandom_range(Sources - 1), 7, 100, 10);
    run_out();

    // FINAL CHECKS
    for (int l = 0; l < Fronts; l++) begin
      if (got_front[l] != exp_front[l]) begin
        $error("deliver: line %0d front stream reports %0d expected %0d", l, got_front[l],
               exp_front[l]);
        errors++;
      end
    end
    $display("MEASURE deliver front stream packets %0d, %0d of them sent whole there", led_packets,
             led_whole);
    if (led_packets < 100 || led_whole == 0) begin
      $error("deliver: %0d led packets, %0d whole", led_packets, led_whole);
      errors++;
    end
    for (int i = 0; i < 4; i++) begin
      if (got_errors[i] != exp_errors[i]) begin
        $error("deliver: line %0d framing errors %0d expected %0d", i, got_errors[i],
               exp_errors[i]);
        errors++;
      end
    end
    for (int c = 0; c < Channels; c++) begin
      if (got_done[c] != exp_done[c]) begin
        $error("deliver: channel %0d drain records done %0d expected %0d", c, got_done[c],
               exp_done[c]);
        errors++;
      end
      if (got_part[c] != exp_part[c]) begin
        $error("deliver: channel %0d lead lane parts %0d expected %0d", c, got_part[c],
               exp_part[c]);
        errors++;
      end
    end
    foreach (latency[s]) begin
      if (latency[s] > 3) begin
        $error("deliver: source %0d to output latency %0d cycles", s, latency[s]);
        errors++;
      end
    end
    if (rate_long < 0.9) begin
      $error("deliver: long-message throughput %0.3f beats per cycle", rate_long);
      errors++;
    end
    if (errors == 0 && framing > 100 && markers > 100 && empty_packets > 100) begin
      $display(
          "PASS tb_deliver packets %0d messages %0d markers %0d framing %0d empty %0d beats %0d",
          packets, messages, markers, framing, empty_packets, out_beats);
    end else begin
      $error("deliver: errors %0d framing %0d markers %0d empty %0d", errors, framing, markers,
             empty_packets);
    end
    $finish;
  end

endmodule

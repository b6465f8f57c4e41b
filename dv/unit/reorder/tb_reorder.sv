// Reorder buffer against a model of the per-channel chains and drain order.
module tb_reorder;

  timeunit 1ns; timeprecision 1ps;

  import bfh_pkg::*;

  localparam int unsigned Cells = BfhCfgEnc.Cells;
  localparam int unsigned Channels = BfhCfgEnc.Channels;
  localparam int unsigned ExhaustInterval = 256;
  localparam int unsigned TimeoutCycles = 200000;
  localparam int unsigned ShareCells = 300;  // one-cell packets waiting for the drain
  localparam int unsigned ShareWrites = 400;  // one-cell packets held at the writers
  localparam int unsigned ShareStart = 8;  // detach to first read, and one slot round
  localparam int ChainGapMax = 8;  // cycles between beats of a channel whose items wait
  localparam int ShownMax = 4;  // release to first beat shown, as on an idle buffer
  localparam int QueuedMax = 6;  // a lead lane's last beat to the next run's, slot wait included
  localparam int unsigned Lanes = 6;  // short, long and four lead lanes
  localparam int unsigned LaneLead = 2;  // first lead lane
  // Cells kept out of the reservation. The sequencer promises every cell,
  // and a writer that waits for a cell takes one held for another client.
  localparam int HeldCells = 0;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // DUT PORTS
  logic        [CellCntW-1:0] low_water;
  logic                       alloc_valid;
  logic        [   CellW-1:0] alloc_handle;
  logic                       alloc_pop;
  logic        [         1:0] cells_freed;
  logic        [         1:0] store_valid;
  logic        [         1:0] store_ready;
  store_beat_t                store_beat    [2];
  logic                       list_valid;
  list_op_t                   list_op;
  logic        [   Lanes-1:0] lane_valid;
  logic        [   Lanes-1:0] lane_ready;
  src_beat_t   [   Lanes-1:0] lane_beat;
  logic                       done_valid;
  logic        [   ChanW-1:0] done_channel;
  logic                       part_valid;
  logic        [   ChanW-1:0] part_channel;
  logic                       drain_room;
  logic                       exhaust_valid;
  logic                       exhaust_ready;

  bfh_reorder #(
      .ExhaustInterval(ExhaustInterval)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .low_water_i(low_water),
      .alloc_valid_o(alloc_valid),
      .alloc_handle_o(alloc_handle),
      .alloc_pop_i(alloc_pop),
      .cells_freed_o(cells_freed),
      .store_a_valid_i(store_valid[0]),
      .store_a_ready_o(store_ready[0]),
      .store_a_i(store_beat[0]),
      .store_b_valid_i(store_valid[1]),
      .store_b_ready_o(store_ready[1]),
      .store_b_i(store_beat[1]),
      .list_valid_i(list_valid),
      .list_op_i(list_op),
      .lane_valid_o(lane_valid),
      .lane_ready_i(lane_ready),
      .lane_beat_o(lane_beat),
      .drain_done_valid_i(done_valid),
      .drain_done_channel_i(done_channel),
      .drain_part_valid_i(part_valid),
      .drain_part_channel_i(part_channel),
      .exhaust_valid_o(exhaust_valid),
      .exhaust_ready_i(exhaust_ready),
      .drain_room_o(drain_room)
  );

  // FREE LIST QUEUE
  // A bypass queue of the allocator's kind, driven alone by the queue checks
  localparam int unsigned QueueDepth = 16;
  logic                              queue_push = 1'b0;
  logic                              queue_pop = 1'b0;
  logic                              queue_valid;
  logic [                       7:0] queue_in = '0;
  logic [                       7:0] queue_out;
  logic [$clog2(QueueDepth + 1)-1:0] queue_count;

  bfh_reorder_queue #(
      .T(logic [7:0]),
      .Depth(QueueDepth),
      .Bypass(1'b1)
  ) queue_dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .push_i(queue_push),
      .push_data_i(queue_in),
      .pop_valid_o(queue_valid),
      .pop_ready_i(queue_pop),
      .pop_data_o(queue_out),
      .count_o(queue_count)
  );

  // MODEL
  class packet_c;
    int unsigned         handle;
    int unsigned         channel;
    int unsigned         text_bytes;
    line_e               line;
    logic        [ 63:0] seq;
    logic        [ 15:0] msg_count;
    logic        [ 63:0] time_stamp;
    logic        [127:0] beats      [];
    longint              not_before;

    function int unsigned cells();
      return (text_bytes == 0) ? 1 : (text_bytes + 63) / 64;
    endfunction

    function int unsigned beat_count();
      return (text_bytes == 0) ? 1 : (text_bytes + 15) / 16;
    endfunction
  endclass

  typedef struct {
    src_beat_t beat;
    bit        marker;
    bit        check_data;
    bit        short_record;  // the record belongs in the short lane
    bit        first_packet;  // the beat belongs to its record's first packet
  } expect_t;

  packet_c chain[Channels][$];
  packet_c writer_q[2][$];
  int unsigned beat_index[2];
  bit store_taken[2];
  expect_t expected[Channels][$];
  int unsigned expected_total;
  // Ends reported by deliver, in output order: record ends of every lane
  // and packet ends of the lead lane
  typedef struct {
    int unsigned channel;
    bit          record;
    bit          part;
    longint      at;
  } report_t;
  report_t reports[$];
  bit part_open[Channels];  // lead lane packet started and not yet reported
  longint part_report_at[Channels];  // cycle of the channel's latest part report
  longint seen_valid[Channels];  // first beat shown since the watch was armed
  longint cycle_of_op;  // edge that took the latest timed op
  longint lead_sent_at[Channels];  // last beat of the channel's lead lane packet taken
  int seen_lane[Channels];  // lane of that beat
  bit seen_marked[Channels];  // that beat carries the lead mark
  longint long_valid_at[Channels];  // first beat shown by the long lane since then
  longint seen_first[Channels];  // first beat of a channel since the watch was armed
  bit gap_watch[Channels];  // record the longest wait between beats of the channel
  longint last_beat_at[Channels];
  int beat_gap[Channels];
  int unsigned chan_beats[Channels];
  int unsigned lane_beats[Lanes];
  int unsigned lead_parts;  // lead lane packets whose record goes on in the long lane
  int unsigned marked_beats;  // beats of first packets of records started at once
  logic [TicketW-1:0] next_ticket[Channels];
  logic [63:0] next_seq;

  longint cycle;
  int reserve;
  int unsigned errors;
  int unsigned stored_cells;
  int unsigned freed_cells;
  int unsigned stored_packets;
  int unsigned released_items;
  int unsigned open_items;  // released, last beat not yet out
  int unsigned flushed_packets;
  int unsigned checked_beats;
  int unsigned heartbeats;
  int unsigned exhaust_count;
  longint exhaust_last;
  int unsigned exhaust_min_gap;
  longint exhaust_rise;  // cycle of the latest request that was raised
  int model_unreserved;  // the low-water count as the design holds it this cycle
  int unsigned model_wait;  // the request interval as the design holds it this cycle
  logic model_valid;
  logic model_ready;
  int model_store_cells;
  logic [CellCntW-1:0] model_low_water;
  logic [1:0] freed_last;
  int unsigned handle_misses;  // cycles with cells unreserved and no handle offered

  // Traffic controls
  int unsigned store_weight;
  int unsigned detach_weight;
  int unsigned flush_weight;
  int unsigned marker_weight;
  int unsigned chan_span;
  int unsigned drain_ready_pct;
  int unsigned writer_valid_pct[2];
  bit writer_hold[2];
  bit lane_block[Lanes];  // deliver takes nothing from the lane
  bit big_packets;
  int unsigned follow_pct;  // stores released in the next cycle
  int follow_channel;  // detach this channel next cycle (release after store)

  // Measurement
  bit measure_armed;
  longint measure_start;
  int measure_result;
  longint accepted_beats[2];
  longint offered_cycles[2];
  logic [1:0] share_owed;  // writers that lost a slot to a drain start

  // WATCHDOG
  // A fault that stalls the buffer or repeats an error every cycle ends the
  // run here rather than at the wall-clock limit of the mutant runner.
  localparam longint WatchdogCycles = 600_000;
  localparam int unsigned ErrorLimit = 20;
  longint watchdog_cycles = 0;

  always @(posedge clk) begin
    watchdog_cycles++;
    if (watchdog_cycles > WatchdogCycles) begin
      $fatal(1, "reorder: watchdog, still running after %0d cycles", watchdog_cycles);
    end
    if (errors >= ErrorLimit) begin
      $fatal(1, "reorder: stopped after %0d errors", errors);
    end
  end

  // SAMPLING
  task automatic sample ();
    expect_t exp;
    // freed cells
    reserve += int'(cells_freed);
    freed_cells += cells_freed;
    // store beats
    for (int w = 0; w < 2; w++) begin
      store_taken[w] = store_valid[w] && store_ready[w];
      if (store_valid[w]) offered_cycles[w]++;
      if (store_taken[w]) begin
        accepted_beats[w]++;
        beat_index[w]++;
        if (beat_index[w] == writer_q[w][0].beat_count()) begin
          void'(writer_q[w].pop_front());
          beat_index[w] = 0;
        end
      end
    end
    // drain output, one lane a cycle as at deliver
    if (lane_valid != '0 && measure_armed) begin
      measure_result = int'(cycle - measure_start);
      measure_armed  = 1'b0;
    end
    for (int l = 0; l < Lanes; l++) begin
      int unsigned c;
      c = lane_beat[l].hdr.channel;
      if (lane_valid[l] && seen_valid[c] < 0) begin
        seen_valid[c]  = cycle;
        seen_lane[c]   = l;
        seen_marked[c] = lane_beat[l].lead;
      end
      if (lane_valid[l] && l == 1 && long_valid_at[c] < 0) long_valid_at[c] = cycle;
      // A lane other than the lead lane may not show a channel whose lead
      // lane packet deliver has not yet reported as ended.
      if (lane_valid[l] && l < LaneLead && part_open[c]) begin
        $error("reorder: lane %0d shows channel %0d before its lead lane packet ended", l, c);
        errors++;
      end
      if (!(lane_valid[l] && lane_ready[l])) continue;
      if (expected[c].size() == 0) begin
        $error("reorder: unexpected beat on lane %0d channel %0d ticket %0d", l, c,
               lane_beat[l].hdr.ticket);
        errors++;
      end else begin
        exp = expected[c].pop_front();
        expected_total--;
        check_beat(exp, lane_beat[l]);
        // A short record may take the long lane when it starts at once.
        if (l == 0 && !exp.short_record) begin
          $error("reorder: channel %0d ticket %0d, a long record, on the short lane", c,
                 exp.beat.hdr.ticket);
          errors++;
        end
        if (l >= LaneLead && !exp.first_packet) begin
          $error("reorder: channel %0d ticket %0d, a later packet, on the lead lane", c,
                 exp.beat.hdr.ticket);
          errors++;
        end
        // Only the first packet of a record that started at once is marked
        if (lane_beat[l].lead && !exp.first_packet) begin
          $error("reorder: channel %0d ticket %0d, a later packet, marked on lane %0d", c,
                 exp.beat.hdr.ticket, l);
          errors++;
        end
        if (lane_beat[l].lead) marked_beats++;
        if (l >= LaneLead) part_open[c] = 1'b1;
        if (l >= LaneLead && exp.beat.last) lead_sent_at[c] = cycle;
        if (l >= LaneLead && exp.beat.last && !exp.beat.rec_last) lead_parts++;
        if (exp.beat.rec_last) open_items--;
        if (exp.beat.rec_last || (l >= LaneLead && exp.beat.last)) begin
          report_t r;
          r.channel = c;
          r.record = exp.beat.rec_last;
          r.part = (l >= LaneLead) && exp.beat.last;
          r.at = cycle + 1 + $urandom_range(4);
          if (reports.size() != 0 && reports[$].at > r.at) r.at = reports[$].at;
          reports.push_back(r);
        end
      end
      if (seen_first[c] < 0) seen_first[c] = cycle;
      if (gap_watch[c]) begin
        if (last_beat_at[c] >= 0 && int'(cycle - last_beat_at[c]) > beat_gap[c]) begin
          beat_gap[c] = int'(cycle - last_beat_at[c]);
        end
        last_beat_at[c] = cycle;
      end
      chan_beats[c]++;
      lane_beats[l]++;
      checked_beats++;
    end
    // exhaustion, against a model of the unreserved count and the request
    // interval. Sampled at the edge, the design's registers still show the
    // cycle that ends there, so the model runs one cycle behind and checks
    // that cycle's request from the state of the cycle before.
    begin
      logic expect_valid;
      int count;
      int unsigned wait_left;
      expect_valid = model_valid;
      wait_left = (model_wait != 0) ? model_wait - 1 : 0;
      if (model_valid && model_ready) begin
        expect_valid = 1'b0;
        wait_left = ExhaustInterval;
      end else if (!model_valid && model_wait == 0 && model_unreserved < int'(model_low_water)) begin
        expect_valid = 1'b1;
      end
      count = model_unreserved - model_store_cells + int'(freed_last);
      if (exhaust_valid !== expect_valid) begin
        $error("reorder: exhaustion request %0b, expected %0b with %0d unreserved cells, low water %0d",
               exhaust_valid, expect_valid, model_unreserved, model_low_water);
        errors++;
      end
      if (exhaust_valid && !model_valid) exhaust_rise = cycle - 1;
      model_valid = exhaust_valid;
      model_ready = exhaust_ready;
      model_wait = wait_left;
      model_unreserved = count;
      model_low_water = low_water;
      model_store_cells = (list_valid && list_op.op inside {LIST_APPEND, LIST_INSERT}) ?
          int'(list_op.cells) : 0;
      freed_last = cells_freed;
    end
    if (exhaust_valid && exhaust_ready) begin
      if (exhaust_count != 0 && (cycle - exhaust_last) < exhaust_min_gap) begin
        exhaust_min_gap = int'(cycle - exhaust_last);
      end
      exhaust_count++;
      exhaust_last = cycle;
    end
  endtask

  task automatic check_beat(expect_t exp, src_beat_t drain_beat);
    bit bad;
    bad = 1'b0;
    if (drain_beat.first !== exp.beat.first || drain_beat.last !== exp.beat.last ||
        drain_beat.rec_last !== exp.beat.rec_last)
      bad = 1'b1;
    if (drain_beat.hdr.kind !== exp.beat.hdr.kind || drain_beat.hdr.channel !== exp.beat.hdr.channel ||
        drain_beat.hdr.ticket !== exp.beat.hdr.ticket || drain_beat.hdr.seq !== exp.beat.hdr.seq)
      bad = 1'b1;
    if (exp.marker) begin
      if (drain_beat.hdr.seq_aux !== exp.beat.hdr.seq_aux) bad = 1'b1;
    end else begin
      if (drain_beat.hdr.line !== exp.beat.hdr.line ||
          drain_beat.hdr.msg_count !== exp.beat.hdr.msg_count ||
          drain_beat.hdr.text_bytes !== exp.beat.hdr.text_bytes ||
          drain_beat.hdr.time_stamp !== exp.beat.hdr.time_stamp)
        bad = 1'b1;
      if (exp.check_data && drain_beat.data !== exp.beat.data) bad = 1'b1;
    end
    if (bad) begin
      errors++;
      if (errors < 20) begin
        $error("reorder: beat mismatch got ch %0d tk %0d seq %0h kind %0d f%0b l%0b r%0b data %h",
               drain_beat.hdr.channel, drain_beat.hdr.ticket, drain_beat.hdr.seq,
               drain_beat.hdr.kind, drain_beat.first, drain_beat.last, drain_beat.rec_last,
               drain_beat.data);
        $display("  expected ch %0d tk %0d seq %0h kind %0d f%0b l%0b r%0b data %h",
                 exp.beat.hdr.channel, exp.beat.hdr.ticket, exp.beat.hdr.seq, exp.beat.hdr.kind,
                 exp.beat.first, exp.beat.last, exp.beat.rec_last, exp.beat.data);
      end
    end
  endtask

  // MODEL OPERATIONS
  function automatic packet_c new_packet(int unsigned channel, int unsigned text_bytes,
                                         int unsigned line);
    packet_c p;
    p = new();
    p.channel = channel;
    p.text_bytes = text_bytes;
    p.line = line_e'(line);
    p.seq = next_seq;
    next_seq += 64'd1;
    p.msg_count = 16'($urandom);
    p.time_stamp = {$urandom, $urandom};
    p.beats = new[p.beat_count()];
    foreach (p.beats[i]) p.beats[i] = {$urandom, $urandom, $urandom, $urandom};
    return p;
  endfunction

  function automatic int unsigned pick_length();
    int unsigned r;
    r = $urandom_range(99);
    if (big_packets) return $urandom_range(MaxTextBytes, 600);
    if (r < 20) return 0;
    if (r < 60) return $urandom_range(64, 1);
    if (r < 85) return $urandom_range(256, 65);
    return $urandom_range(MaxTextBytes, 257);
  endfunction

  // Store a packet in a channel's chain, at the tail or after a random packet.
  task automatic do_store(int unsigned channel, int unsigned text_bytes, int unsigned line,
                          int mode, int position);
    packet_c p;
    int unsigned writer;
    while (!alloc_valid || reserve < int'((text_bytes == 0) ? 1 : (text_bytes + 63) / 64)) step();
    p = new_packet(channel, text_bytes, line);
    p.handle = alloc_handle;
    alloc_pop = 1'b1;
    list_valid = 1'b1;
    list_op = '0;
    list_op.channel = ChanW'(channel);
    list_op.handle = CellW'(p.handle);
    list_op.cells = CellCntW'(p.cells());
    if (mode == 0 || chain[channel].size() == 0 && mode == 2) begin
      list_op.op = LIST_APPEND;
      chain[channel].push_back(p);
    end else if (mode == 1 || chain[channel].size() == 0) begin
      list_op.op = LIST_INSERT;
      list_op.at_head = 1'b1;
      list_op.after = CellW'($urandom);
      chain[channel].push_front(p);
    end else begin
      list_op.op = LIST_INSERT;
      list_op.at_head = 1'b0;
      if (position < 0 || position >= chain[channel].size())
        position = $urandom_range(chain[channel].size() - 1);
      list_op.after = CellW'(chain[channel][position].handle);
      chain[channel].insert(position + 1, p);
    end
    reserve -= int'(p.cells());
    stored_cells += p.cells();
    stored_packets++;
    if (text_bytes == 0) heartbeats++;
    writer = (line == 0) ? 0 : 1;
    p.not_before = cycle + 1 + $urandom_range(3);
    writer_q[writer].push_back(p);
  endtask

  task automatic do_detach(int unsigned channel, int unsigned count);
    expect_t exp;
    packet_c p;
    int unsigned cells;
    cells = 0;
    for (int i = 0; i < count; i++) cells += chain[channel][i].cells();
    list_valid = 1'b1;
    list_op = '0;
    list_op.op = LIST_DETACH;
    list_op.channel = ChanW'(channel);
    list_op.ticket = next_ticket[channel];
    list_op.last = CellW'(chain[channel][count-1].handle);
    list_op.cells = CellCntW'(cells);
    for (int i = 0; i < count; i++) begin
      p = chain[channel].pop_front();
      for (int b = 0; b < p.beat_count(); b++) begin
        exp.beat = '0;
        exp.marker = 1'b0;
        exp.check_data = (p.text_bytes != 0);
        exp.beat.hdr.kind = KIND_DATA;
        exp.beat.hdr.line = p.line;
        exp.beat.hdr.channel = ChanW'(channel);
        exp.beat.hdr.seq = p.seq;
        exp.beat.hdr.msg_count = p.msg_count;
        exp.beat.hdr.text_bytes = LenW'(p.text_bytes);
        exp.beat.hdr.time_stamp = p.time_stamp;
        exp.beat.hdr.ticket = next_ticket[channel];
        exp.beat.data = p.beats[b];
        exp.beat.first = (b == 0);
        exp.beat.last = (b == p.beat_count() - 1);
        exp.beat.rec_last = exp.beat.last && (i == count - 1);
        exp.short_record = (cells <= 4);
        exp.first_packet = (i == 0);
        expected[channel].push_back(exp);
        expected_total++;
      end
    end
    next_ticket[channel]++;
    released_items++;
    open_items++;
  endtask

  task automatic do_flush(int unsigned channel);
    list_valid = 1'b1;
    list_op = '0;
    list_op.op = LIST_FLUSH;
    list_op.channel = ChanW'(channel);
    foreach (chain[channel][i]) list_op.cells += CellCntW'(chain[channel][i].cells());
    flushed_packets += chain[channel].size();
    chain[channel].delete();
  endtask

  task automatic do_marker(int unsigned channel);
    expect_t exp;
    list_valid = 1'b1;
    list_op = '0;
    list_op.op = LIST_MARKER;
    list_op.channel = ChanW'(channel);
    list_op.ticket = next_ticket[channel];
    list_op.marker = ($urandom_range(1) == 0) ? KIND_LOSS : KIND_RESET;
    list_op.seq = {$urandom, $urandom};
    list_op.seq_aux = {$urandom, $urandom};
    exp.beat = '0;
    exp.marker = 1'b1;
    exp.check_data = 1'b0;
    exp.beat.hdr.kind = list_op.marker;
    exp.beat.hdr.channel = ChanW'(channel);
    exp.beat.hdr.seq = list_op.seq;
    exp.beat.hdr.seq_aux = list_op.seq_aux;
    exp.beat.hdr.ticket = next_ticket[channel];
    exp.beat.first = 1'b1;
    exp.beat.last = 1'b1;
    exp.beat.rec_last = 1'b1;
    exp.short_record = 1'b1;
    exp.first_packet = 1'b1;
    expected[channel].push_back(exp);
    expected_total++;
    next_ticket[channel]++;
    released_items++;
    open_items++;
  endtask

  // DRIVE
  task automatic drive_writers();
    packet_c p;
    for (int w = 0; w < 2; w++) begin
      if (store_valid[w] && !store_taken[w]) continue;  // held until accepted
      store_valid[w] = 1'b0;
      if (writer_q[w].size() == 0 || writer_hold[w]) continue;
      p = writer_q[w][0];
      if (cycle < p.not_before) continue;
      if ($urandom_range(99) >= writer_valid_pct[w]) continue;
      store_valid[w] = 1'b1;
      store_beat[w] = '0;
      store_beat[w].handle = CellW'(p.handle);
      store_beat[w].channel = ChanW'(p.channel);
      store_beat[w].hdr.kind = KIND_DATA;
      store_beat[w].hdr.line = p.line;
      store_beat[w].hdr.channel = ChanW'(p.channel);
      store_beat[w].hdr.seq = p.seq;
      store_beat[w].hdr.msg_count = p.msg_count;
      store_beat[w].hdr.text_bytes = LenW'(p.text_bytes);
      store_beat[w].hdr.time_stamp = p.time_stamp;
      store_beat[w].hdr.ticket = TicketW'($urandom);
      store_beat[w].data = p.beats[beat_index[w]];
      store_beat[w].first = (beat_index[w] == 0);
      store_beat[w].last = (beat_index[w] == p.beat_count() - 1);
      store_beat[w].empty = (p.text_bytes == 0);
    end
  endtask

  function automatic int pick_busy_channel();
    int c;
    for (int tries = 0; tries < 8; tries++) begin
      c = $urandom_range(chan_span - 1);
      if (chain[c].size() != 0) return c;
    end
    for (int i = 0; i < Channels; i++) if (chain[i].size() != 0) return i;
    return -1;
  endfunction

  task automatic drive_ops();
    int unsigned total;
    int unsigned r;
    int c;
    int unsigned len;
    int unsigned line;
    if (follow_channel >= 0) begin
      if (chain[follow_channel].size() != 0)
        do_detach(follow_channel, chain[follow_channel].size());
      follow_channel = -1;
      return;
    end
    total = store_weight + detach_weight + flush_weight + marker_weight;
    if (total == 0) return;
    r = $urandom_range(99);
    if (r >= total) return;
    // The sequencer takes no new event while the marker room is low.
    if (r >= store_weight + detach_weight + flush_weight && !drain_room) return;
    if (r < store_weight) begin
      c = $urandom_range(chan_span - 1);
      len = pick_length();
      line = $urandom_range(2);
      // Each verdict buffer holds a limited number of packets, as the line path would.
      if (alloc_valid && reserve >= int'((len == 0) ? 1 : (len + 63) / 64) &&
          writer_q[(line == 0) ? 0 : 1].size() < 16) begin
        do_store(c, len, line, $urandom_range(2), -1);
        if ($urandom_range(99) < follow_pct) follow_channel = c;
      end
    end else if (r < store_weight + detach_weight) begin
      c = pick_busy_channel();
      if (c >= 0) do_detach(c, $urandom_range(chain[c].size(), 1));
    end else if (r < store_weight + detach_weight + flush_weight) begin
      c = pick_busy_channel();
      if (c >= 0) do_flush(c);
    end else begin
      do_marker($urandom_range(chan_span - 1));
    end
  endtask

  task automatic step();
    @(posedge clk);
    cycle++;
    sample ();
    #0.5;
    alloc_pop  = 1'b0;
    list_valid = 1'b0;
    // The sequencer refuses a store that finds no handle, so the handle must
    // be there whenever a cell is unreserved.
    if (reserve >= 1 && !alloc_valid) begin
      handle_misses++;
      if (handle_misses <= 5) begin
        $error("reorder: cycle %0d, %0d cells unreserved and no handle offered", cycle, reserve);
      end
    end
    drive_writers();
    // Deliver takes one beat a cycle, a lead lane in one cycle of three
    // when one has a beat, and otherwise the short lane first. It reports the
    // ends in output order, at most one a cycle.
    lane_ready = '0;
    if ($urandom_range(99) < drain_ready_pct) begin
      logic [Lanes-1:0] open_lanes;
      int lead_pick;
      foreach (lane_block[l]) open_lanes[l] = lane_valid[l] && !lane_block[l];
      lead_pick = -1;
      for (int k = 0; k < Lanes - LaneLead; k++) begin
        int l;
        l = LaneLead + (k + int'(cycle)) % (Lanes - LaneLead);
        if (lead_pick < 0 && open_lanes[l]) lead_pick = l;
      end
      if (lead_pick >= 0 && (open_lanes[1:0] == '0 || $urandom_range(2) == 0))
        lane_ready[lead_pick] = 1'b1;
      else if (open_lanes[0] && (!open_lanes[1] || $urandom_range(2) != 0)) lane_ready[0] = 1'b1;
      else if (open_lanes[1]) lane_ready[1] = 1'b1;
    end
    done_valid = 1'b0;
    part_valid = 1'b0;
    if (reports.size() != 0 && reports[0].at <= cycle) begin
      report_t r;
      r = reports.pop_front();
      done_valid   = r.record;
      done_channel = ChanW'(r.channel);
      part_valid   = r.part;
      part_channel = ChanW'(r.channel);
      if (r.part) begin
        part_open[r.channel] = 1'b0;
        part_report_at[r.channel] = cycle;
      end
    end
    exhaust_ready = ($urandom_range(3) != 0);
  endtask

  task automatic run_random(int unsigned cycles);
    for (int i = 0; i < cycles; i++) begin
      step();
      drive_ops();
    end
  endtask

  task automatic idle(int unsigned cycles);
    for (int i = 0; i < cycles; i++) begin
      step();
      alloc_pop  = 1'b0;
      list_valid = 1'b0;
    end
  endtask

  // Release every chain and wait until all beats and cells are back.
  task automatic settle();
    longint start;
    for (int c = 0; c < Channels; c++) begin
      if (chain[c].size() != 0) begin
        step();
        do_detach(c, chain[c].size());
      end
    end
    step();
    alloc_pop = 1'b0;
    list_valid = 1'b0;
    start = cycle;
    while ((expected_total != 0 || writer_q[0].size() != 0 || writer_q[1].size() != 0 ||
            reserve != int'(Cells) - HeldCells || reports.size() != 0) && cycle - start < TimeoutCycles) begin
      step();
    end
    if (cycle - start >= TimeoutCycles) begin
      $error("reorder: settle timeout, %0d beats expected, reserve %0d", expected_total, reserve);
      $display("  lanes valid %b idle %b queued %h slot_active %h lead_open %h reports %0d",
               lane_valid, dut.drain.lane_idle, dut.drain.queued, dut.drain.slot_active,
               dut.drain.lead_open, reports.size());
      for (int c = 0; c < Channels; c++)
        if (expected[c].size() != 0)
          $display("  ch %0d expects %0d beats, ticket %0d, owned %0d lane %0d queued %0b head_valid %0b short %0b slot %0b",
                   c, expected[c].size(), expected[c][0].beat.hdr.ticket, dut.drain.owned[c],
                   dut.drain.owned_lane[c], dut.drain.queued[c], dut.drain.head_valid[c],
                   dut.drain.head_short[c], dut.drain.slot_active[c]);
      errors++;
    end
  endtask

  // Store one packet on an idle buffer, release it once written, and count the
  // cycles from the detach to the first drain beat.
  task automatic measure_detach(int unsigned text_bytes, output int result);
    step();
    do_store(5, text_bytes, 0, 0, -1);
    idle(30);
    step();
    do_detach(5, 1);
    measure_armed = 1'b1;
    measure_start = cycle + 1;  // the op is taken at the next edge
    idle(30);
    result = measure_result;
  endtask

  // Store packets of a channel and wait until every writer has landed them
  task automatic store_written(int unsigned channel, int unsigned packets, int unsigned bytes);
    for (int i = 0; i < packets; i++) begin
      step();
      do_store(channel, bytes, i % 2, 0, -1);
    end
    idle(1);
    while (writer_q[0].size() != 0 || writer_q[1].size() != 0) idle(1);
    idle(4);
  endtask

  // Release a run and count the cycles from the op to its first beat
  task automatic timed_detach(int unsigned channel, output int result);
    longint start;
    seen_first[channel] = -1;
    step();
    do_detach(channel, chain[channel].size());
    start = cycle + 1;
    while (seen_first[channel] < 0 && cycle - start < 5000) idle(1);
    result = int'(seen_first[channel] - start);
  endtask

  // A long backlog drains while other channels release. A short record of an
  // idle channel starts at once in the short lane. A marker of the draining
  // channel waits for the backlog and holds up no other channel. Further long
  // runs share the long lane with the backlog packet by packet.
  task automatic backlog_phase(output int short_wait, output int behind_wait,
                               output int long_wait);
    int unsigned beats_before[Channels];
    int wait_21;
    int wait_22;
    store_written(20, 300, 40);
    step();
    do_detach(20, chain[20].size());
    idle(40);
    store_written(7, 1, 40);
    timed_detach(7, short_wait);
    step();
    do_marker(20);
    store_written(8, 2, 50);
    timed_detach(8, behind_wait);
    store_written(21, 40, 40);
    store_written(22, 40, 40);
    foreach (beats_before[c]) beats_before[c] = chan_beats[c];
    timed_detach(21, wait_21);
    timed_detach(22, wait_22);
    long_wait = (wait_21 > wait_22) ? wait_21 : wait_22;
    idle(300);
    for (int c = 20; c <= 22; c++) begin
      if (chan_beats[c] - beats_before[c] < 20) begin
        $error("reorder: channel %0d sent %0d beats while three long runs shared the lane", c,
               chan_beats[c] - beats_before[c]);
        errors++;
      end
    end
    settle();
  endtask

  task automatic watch_gaps(int unsigned channel);
    gap_watch[channel] = 1'b1;
    last_beat_at[channel] = -1;
    beat_gap[channel] = 0;
  endtask

  // Release chains. Follow-up releases of a channel come every second cycle
  // and push onto its list while its earlier items wait, which must not keep
  // those items from leaving. First one chain of markers, then two chains on
  // alternate cycles while a queued long run waits for its channel's slot.
  // Returns the longest wait between consecutive beats of the chain channels
  // and of the long run's channel.
  task automatic chain_phase(output int one_gap, output int pair_gap, output int long_gap);
    watch_gaps(3);
    for (int i = 0; i < 12; i++) begin
      step();
      do_marker(3);
      step();
      list_valid = 1'b0;
    end
    settle();
    one_gap = beat_gap[3];
    gap_watch[3] = 1'b0;

    store_written(9, 2, 6 * 64);
    step();
    do_detach(9, 1);
    step();
    list_valid = 1'b0;
    step();
    do_detach(9, 1);
    watch_gaps(9);
    watch_gaps(10);
    watch_gaps(11);
    for (int i = 0; i < 40; i++) begin
      step();
      do_marker((i % 2 == 0) ? 10 : 11);
    end
    settle();
    pair_gap = (beat_gap[10] > beat_gap[11]) ? beat_gap[10] : beat_gap[11];
    long_gap = beat_gap[9];
    gap_watch[9] = 1'b0;
    gap_watch[10] = 1'b0;
    gap_watch[11] = 1'b0;
  endtask

  // Runs and markers alternate on two channels, and one of them is flushed
  // while its backlog drains with stores still held at a writer.
  task automatic marker_flush_phase();
    for (int round = 0; round < 3; round++) begin
      for (int c = 26; c <= 27; c++) begin
        store_written(c, 8, 100);
        step();
        do_detach(c, chain[c].size());
        step();
        do_marker(c);
        store_written(c, 1, 30);
        step();
        do_detach(c, 1);
        step();
        do_marker(c);
      end
    end
    idle(20);
    store_written(25, 60, 40);
    step();
    do_detach(25, chain[25].size());
    writer_hold[0] = 1'b1;
    for (int i = 0; i < 10; i++) begin
      step();
      do_store(25, pick_length(), 0, 0, -1);
    end
    idle(30);
    step();
    do_flush(25);
    idle(50);
    writer_hold[0] = 1'b0;
    settle();
  endtask

  // With the output held, markers fill the marker pool until the room flag
  // clears, and it sets again once they leave.
  task automatic room_phase(output int pushed);
    drain_ready_pct = 0;
    pushed = 0;
    while (drain_room && pushed < 400) begin
      step();
      do_marker(pushed % Channels);
      pushed++;
    end
    idle(4);
    drain_ready_pct = 100;
    settle();
    idle(4);
    if (!drain_room) begin
      $error("reorder: marker room still clear after the markers left");
      errors++;
    end
  endtask

  // Both writers land one-cell packets as fast as their slots allow while a
  // run started straight from the list pipeline drains another channel. Its
  // first read takes whatever slot it finds, a writer's included, and the
  // writer is repaid once. The detach is placed by the slot counter, so the
  // four calls put the first read in each of the four slots.
  task automatic drain_share(int unsigned start_slot, output int beats, output int cycles);
    longint start;
    int unsigned beats_before;

    // cells for the drain, landed before the writers get busy
    for (int i = 0; i < ShareCells; i++) begin
      step();
      do_store(20, $urandom_range(16, 1), 0, 0, -1);
    end
    idle(1);
    while (writer_q[0].size() != 0) idle(1);
    idle(10);

    // writer load, held back until the whole batch is allocated
    writer_hold[0] = 1'b1;
    writer_hold[1] = 1'b1;
    for (int i = 0; i < ShareWrites; i++) begin
      step();
      do_store(21 + i % 2, $urandom_range(16, 1), (i % 2 == 0) ? 0 : 1, 0, -1);
    end
    writer_hold[0] = 1'b0;
    writer_hold[1] = 1'b0;
    idle(4);
    while (32'(dut.slot) != start_slot) idle(1);

    // drain run from an idle drain, measured while both writers are busy
    step();
    do_detach(20, chain[20].size());
    start = cycle + 1;
    beats_before = checked_beats;
    do begin
      idle(1);
      for (int w = 0; w < 2; w++) if (dut.owed[w]) share_owed[w] = 1'b1;
    end while (writer_q[0].size() != 0 && writer_q[1].size() != 0);
    cycles = int'(cycle - start);
    beats  = int'(checked_beats - beats_before);
    if (chain[20].size() != 0 || expected_total == 0) begin
      $error("reorder: drain share run ended before the writers");
      errors++;
    end
    settle();
  endtask

  // Stores are decided with both writers held, so no cell of theirs is
  // allocated yet. The request must rise when the unreserved cells go one
  // below the mark and not while they sit at it.
  task automatic low_water_phase(int unsigned mark, output int rise_delay);
    int unsigned requests;
    longint start;
    writer_hold[0] = 1'b1;
    writer_hold[1] = 1'b1;
    low_water = CellCntW'(mark);
    while (reserve > int'(mark)) begin
      step();
      do_store(16 + reserve % 4, (reserve - int'(mark) >= 4) ? 200 : 64, reserve % 2, 0, -1);
    end
    idle(2 * ExhaustInterval);
    requests = exhaust_count;
    if (requests != 0 || exhaust_valid) begin
      $error("reorder: exhaustion requested with the unreserved cells at the mark %0d", mark);
      errors++;
    end
    step();
    do_store(17, 40, 1, 0, -1);
    start = cycle;
    idle(8);
    rise_delay = (exhaust_rise >= start) ? int'(exhaust_rise - start) : -1;
    if (rise_delay < 0 || rise_delay > 2) begin
      $error("reorder: no exhaustion request within 2 cycles of going one cell below the mark");
      errors++;
    end
    low_water = '0;
    writer_hold[0] = 1'b0;
    writer_hold[1] = 1'b0;
    settle();
    exhaust_count = 0;
  endtask

  task automatic watch_start(int unsigned channel);
    seen_valid[channel] = -1;
    seen_lane[channel] = -1;
    long_valid_at[channel] = -1;
  endtask

  // Release a run and count the cycles from the op to its first beat shown
  task automatic shown_detach(int unsigned channel, int unsigned count, output int result);
    longint start;
    watch_start(channel);
    step();
    do_detach(channel, count);
    start = cycle + 1;
    cycle_of_op = start;
    while (seen_valid[channel] < 0 && cycle - start < 5000) idle(1);
    result = int'(seen_valid[channel] - start);
  endtask

  // Deliver takes nothing from the lead lanes, or from every lane
  task automatic block_lead(bit on);
    for (int l = LaneLead; l < Lanes; l++) lane_block[l] = on;
  endtask

  task automatic block_all(bit on);
    foreach (lane_block[l]) lane_block[l] = on;
  endtask

  // Six runs of idle channels released in quick succession while deliver
  // takes nothing, as behind one long message at the output: a one-packet
  // run of 22 cells, runs of two and eight one-cell packets and a run whose
  // first packet has two cells take the four lead lanes, and a short run and
  // a one-cell run start in the empty short and long lanes with their first
  // packets marked. Each is shown at once. A seventh waits in the queue and
  // starts in the lead lane that deliver empties first. A long run continues
  // in the long lane, which shows its next packet only after deliver has
  // reported the end of the first.
  task automatic lead_phase(output int marked_wait, output int queued_wait,
                            output int handoff_gap);
    int unused;
    int wait_of[8];
    int lanes_expected[8];
    store_written(1, 1, 1390);
    store_written(2, 2, 40);
    store_written(3, 8, 40);
    store_written(4, 1, 120);
    store_written(4, 1, 40);
    store_written(5, 1, 120);
    store_written(5, 1, 40);
    store_written(6, 1, 22);
    store_written(7, 1, 40);
    lanes_expected = '{-1, LaneLead, LaneLead + 1, LaneLead + 2, LaneLead + 3, 0, 1, LaneLead + 1};
    block_all(1'b1);
    for (int c = 1; c <= 6; c++) shown_detach(c, chain[c].size(), wait_of[c]);
    marked_wait = wait_of[6];
    for (int c = 1; c <= 6; c++) begin
      if (wait_of[c] > ShownMax) begin
        $error("reorder: run %0d of six released in a row shown %0d cycles after its release",
               c, wait_of[c]);
        errors++;
      end
      if (c >= 5 && !seen_marked[c]) begin
        $error("reorder: run of channel %0d started at once on lane %0d, first packet unmarked",
               c, seen_lane[c]);
        errors++;
      end
    end
    watch_start(7);
    step();
    do_detach(7, 1);
    idle(30);
    if (seen_valid[7] >= 0) begin
      $error("reorder: seventh run shown while every lane held another");
      errors++;
    end
    lane_block[LaneLead+1] = 1'b0;
    while (seen_valid[7] < 0) idle(1);
    queued_wait = int'(seen_valid[7] - lead_sent_at[2]);
    for (int c = 1; c <= 7; c++) begin
      if (seen_lane[c] != lanes_expected[c]) begin
        $error("reorder: run of channel %0d on lane %0d, expected %0d", c, seen_lane[c],
               lanes_expected[c]);
        errors++;
      end
    end
    block_all(1'b0);
    settle();

    // Deliver holds the lead lanes back for a while, so the rest of the run
    // waits in the long lane.
    store_written(5, 8, 150);
    block_lead(1'b1);
    shown_detach(5, 8, unused);
    idle(40);
    if (long_valid_at[5] >= 0) begin
      $error("reorder: rest of a lead run shown before its first packet left");
      errors++;
    end
    block_lead(1'b0);
    while (long_valid_at[5] < 0 && expected[5].size() != 0) idle(1);
    handoff_gap = int'(long_valid_at[5] - part_report_at[5]);
    settle();
  endtask

  // Runs of several packets are released for channels with nothing left in
  // the drain while four backlogs keep the short and long lanes busy, so
  // most of them go through the lead lane and hand their rest to the long
  // lane. Deliver holds the lead lane back now and then, so the hold of the
  // other lanes meets cells of the held channels.
  task automatic lead_stress(int unsigned cycles);
    int c;
    drain_ready_pct = 70;
    for (int b = 28; b < 32; b++) begin
      store_written(b, 40, (b % 2 == 0) ? 40 : 300);
      step();
      do_detach(b, chain[b].size());
    end
    for (int i = 0; i < cycles; i++) begin
      step();
      if (i % 64 == 0) begin
        for (int l = LaneLead; l < Lanes; l++) lane_block[l] = ($urandom_range(3) == 0);
      end
      if (i % 2000 == 1999) begin
        for (int b = 28; b < 32; b++) begin
          if (chain[b].size() != 0) begin
            do_detach(b, chain[b].size());
            break;
          end
        end
        continue;
      end
      c = $urandom_range(27);
      if ($urandom_range(99) < 40) begin
        if (alloc_valid && reserve > 200 && writer_q[c % 2].size() < 16)
          do_store(($urandom_range(3) == 0) ? 28 + c % 4 : c, $urandom_range(200, 1), c % 2, 0,
                   -1);
      end else if (chain[c].size() >= 2 && expected[c].size() == 0 && $urandom_range(99) < 60) begin
        do_detach(c, chain[c].size());
      end else if (expected[c].size() == 0 && $urandom_range(99) < 2) begin
        do_marker(c);
      end
    end
    block_lead(1'b0);
    settle();
  endtask

  // CELL ALLOCATION
  // A store that the count allows is refused when no handle is offered, as
  // the sequencer would drop it.
  task automatic try_store(int unsigned channel, int unsigned text_bytes, int unsigned line,
                           inout int unsigned refused, output bit stored);
    stored = 1'b0;
    if (reserve < int'((text_bytes == 0) ? 1 : (text_bytes + 63) / 64)) return;
    if (!alloc_valid) begin
      refused++;
      return;
    end
    do_store(channel, text_bytes, line, 0, -1);
    stored = 1'b1;
  endtask

  task automatic release_chains(int unsigned first, int unsigned count);
    for (int c = first; c < first + count; c++) begin
      if (chain[c].size() != 0) begin
        step();
        do_detach(c, chain[c].size());
      end
    end
  endtask

  // One cycle of the queue check. An entry in the queue must be ready to pop,
  // or a free cell counted by the sequencer is out of the allocator's reach.
  task automatic queue_cycle(bit push, bit pop, ref logic [7:0] model[$],
                             inout int unsigned misses);
    step();
    if (queue_count != 0 && !queue_valid) misses++;
    queue_pop = pop && queue_valid;
    if (queue_pop) begin
      if (model.size() == 0 || queue_out !== model[0]) begin
        $error("reorder: queue popped %0h, expected %0h", queue_out,
               (model.size() != 0) ? model[0] : 8'hxx);
        errors++;
      end
      if (model.size() != 0) void'(model.pop_front());
    end
    queue_push = push && int'(queue_count) < int'(QueueDepth);
    if (queue_push) begin
      queue_in = 8'($urandom);
      model.push_back(queue_in);
    end
  endtask

  // A few entries pushed and popped at once, one of them while a RAM read is
  // in flight, then random traffic at several rates
  task automatic queue_phase(output int unsigned misses);
    logic [7:0] model[$];
    bit push_seq[10] = '{1, 1, 1, 1, 0, 0, 1, 0, 0, 0};
    bit pop_seq[10] = '{0, 0, 0, 0, 1, 1, 1, 1, 1, 1};
    misses = 0;
    foreach (push_seq[i]) queue_cycle(push_seq[i], pop_seq[i], model, misses);
    for (int i = 0; i < 20000; i++) begin
      int unsigned rate;
      rate = 20 + 20 * ((i / 1000) % 4);
      queue_cycle($urandom_range(99) < rate, $urandom_range(99) < 100 - rate / 2, model, misses);
    end
    while (model.size() != 0) queue_cycle(1'b0, 1'b1, model, misses);
    step();
    queue_push = 1'b0;
    queue_pop  = 1'b0;
  endtask

  // Stores in consecutive cycles while both writers take cells, the buffer
  // filled to its last cell with one-cell packets, and single cells freed
  // from the free list with a store waiting for each.
  task automatic alloc_phase(output int unsigned burst_refused, output int unsigned fill_left,
                             output int unsigned free_refused, output int free_gap,
                             output int unsigned writer_waits);
    bit stored;
    int unsigned fill_refused;
    longint last_store;
    burst_refused = 0;
    fill_refused = 0;
    free_refused = 0;
    free_gap = 0;
    writer_waits = 0;
    drain_ready_pct = 100;
    writer_valid_pct[0] = 100;
    writer_valid_pct[1] = 100;
    if (dut.alloc.bump_left) begin
      $error("reorder: allocation phase started before the bump pointer reached the end");
      errors++;
    end

    // Runs of stores while the writers take a cell every four cycles
    for (int round = 0; round < 200; round++) begin
      step();
      try_store(20, 600, 0, burst_refused, stored);
      step();
      try_store(21, 600, 1, burst_refused, stored);
      idle($urandom_range(10, 2));
      for (int i = 0; i < 2 + round % 3; i++) begin
        step();
        try_store(22 + i % 4, $urandom_range(64, 1), i % 2, burst_refused, stored);
      end
      if (round % 4 == 3) release_chains(20, 6);
    end
    settle();

    // A store every cycle for 60 cycles while both writers write long
    // packets. With the free list well stocked no writer may wait for a cell.
    for (int round = 0; round < 20; round++) begin
      step();
      try_store(20, 1400, 0, burst_refused, stored);
      step();
      try_store(21, 1400, 1, burst_refused, stored);
      idle(6);
      for (int i = 0; i < 60; i++) begin
        step();
        if (dut.client_want != '0) writer_waits++;
        try_store(22 + i % 4, $urandom_range(64, 1), i % 2, burst_refused, stored);
      end
      while (writer_q[0].size() != 0 || writer_q[1].size() != 0) begin
        step();
        if (dut.client_want != '0) writer_waits++;
      end
      release_chains(20, 6);
    end
    settle();

    // Every cell promised, one store a cycle
    last_store = cycle;
    while (reserve > 0 && cycle - last_store < 64) begin
      step();
      try_store(30, $urandom_range(64), $urandom_range(1), fill_refused, stored);
      if (stored) last_store = cycle;
    end
    fill_left = reserve;
    while (writer_q[0].size() != 0 || writer_q[1].size() != 0) idle(1);
    idle(8);

    // One packet of one cell released at a time. The first cycle in which
    // the count has the freed cell must offer the handle as well.
    for (int k = 0; k < 40; k++) begin
      int reserve_before;
      longint start;
      longint rise_at;
      step();
      do_detach(30, 1);
      reserve_before = reserve;
      start = cycle;
      rise_at = -1;
      while (cycle - start < 40) begin
        step();
        if (rise_at < 0 && reserve > reserve_before) rise_at = cycle;
        if (rise_at >= 0 && alloc_valid) begin
          if (int'(cycle - rise_at) > free_gap) free_gap = int'(cycle - rise_at);
          break;
        end
      end
      if (rise_at < 0) begin
        $error("reorder: no cell came back within 40 cycles of a release");
        errors++;
      end
      try_store(31, $urandom_range(64), k % 2, free_refused, stored);
      idle(k % 5);
    end

    // Runs of eight cells released with the buffer full and a store tried in
    // every cycle, so the free list is popped as fast as it is filled
    for (int k = 0; k < 40; k++) begin
      step();
      do_detach(30, 8);
      for (int i = 0; i < 30; i++) begin
        step();
        try_store(31, $urandom_range(64), i % 2, free_refused, stored);
      end
    end
    settle();
  endtask

  // PHASES
  initial begin
    int detach_cycles;
    int detach_hb_cycles;
    int share_beats;
    int share_cycles;
    int share_min;
    int unsigned sent;
    longint start;
    errors = 0;
    cycle = 0;
    reserve = int'(Cells) - HeldCells;
    model_unreserved = int'(Cells);
    model_wait = 0;
    model_valid = 1'b0;
    model_ready = 1'b0;
    model_store_cells = 0;
    model_low_water = '0;
    freed_last = '0;
    handle_misses = 0;
    exhaust_rise = -1;
    next_seq = 64'h1000;
    foreach (next_ticket[i]) next_ticket[i] = '0;
    store_valid = '0;
    store_beat[0] = '0;
    store_beat[1] = '0;
    list_valid = 1'b0;
    list_op = '0;
    alloc_pop = 1'b0;
    lane_ready = '0;
    done_valid = 1'b0;
    done_channel = '0;
    part_valid = 1'b0;
    part_channel = '0;
    expected_total = 0;
    lane_beats = '{default: 0};
    marked_beats = 0;
    lead_parts = 0;
    foreach (seen_first[c]) begin
      seen_first[c] = -1;
      seen_valid[c] = -1;
      seen_lane[c] = -1;
      long_valid_at[c] = -1;
      part_open[c] = 1'b0;
      part_report_at[c] = -1;
      lead_sent_at[c] = -1;
      if (c < Lanes) lane_block[c] = 1'b0;
      chan_beats[c] = 0;
    end
    exhaust_ready = 1'b1;
    low_water = '0;
    follow_channel = -1;
    measure_armed = 1'b0;
    exhaust_min_gap = 1 << 30;
    store_weight = 0;
    detach_weight = 0;
    flush_weight = 0;
    marker_weight = 0;
    chan_span = 8;
    drain_ready_pct = 100;
    writer_valid_pct[0] = 100;
    writer_valid_pct[1] = 100;
    writer_hold[0] = 1'b0;
    writer_hold[1] = 1'b0;
    big_packets = 1'b0;
    follow_pct = 30;
    repeat (4) @(posedge clk);

    // The slot schedule leaves reset at writer A's slot with nothing owed
    if (32'(dut.slot) != 0 || dut.owed != '0) begin
      $error("reorder: slot %0d owed %b during reset", dut.slot, dut.owed);
      errors++;
    end
    #0.5 rst_n = 1'b1;

    // Peer-fill path on an idle buffer
    measure_detach(40, detach_cycles);
    measure_detach(0, detach_hb_cycles);
    settle();
    $display("MEASURE reorder detach_to_first_drain_beat cycles %0d (one-cell packet)",
             detach_cycles);
    $display("MEASURE reorder detach_to_first_drain_beat cycles %0d (heartbeat)", detach_hb_cycles);

    // Heartbeats held above a gap, then the fill inserted at the head
    step();
    do_store(3, 100, 0, 0, -1);
    for (int i = 0; i < 3; i++) begin
      step();
      do_store(3, 0, 1, 0, -1);
    end
    step();
    do_store(3, 0, 1, 0, -1);
    idle(5);
    step();
    do_store(3, 30, 2, 1, -1);
    step();
    do_detach(3, chain[3].size());
    settle();

    // Release in the cycle after the store decision, writers held back
    writer_hold[0] = 1'b1;
    for (int i = 0; i < 20; i++) begin
      step();
      do_store(i % 4, pick_length(), 0, 0, -1);
      step();
      do_detach(i % 4, chain[i%4].size());
    end
    idle(50);
    writer_hold[0] = 1'b0;
    settle();

    // Random traffic with backpressure
    store_weight = 40;
    detach_weight = 10;
    flush_weight = 1;
    marker_weight = 2;
    chan_span = 32;
    drain_ready_pct = 70;
    writer_valid_pct[0] = 80;
    writer_valid_pct[1] = 60;
    run_random(30000);
    settle();

    store_weight   = 0;
    detach_weight  = 0;
    flush_weight   = 0;
    marker_weight  = 0;
    lead_stress(20000);

    // Flush with stores in flight on one channel while another channel stores
    store_weight   = 0;
    detach_weight  = 0;
    flush_weight   = 0;
    marker_weight  = 0;
    writer_hold[0] = 1'b1;
    for (int i = 0; i < 12; i++) begin
      step();
      do_store(9, pick_length(), 0, 0, -1);
    end
    step();
    do_flush(9);
    for (int i = 0; i < 40; i++) begin
      step();
      if (alloc_valid && reserve > 40) do_store(12, pick_length(), 1, $urandom_range(2), -1);
      if (i % 10 == 9 && chain[12].size() != 0) begin
        step();
        do_detach(12, chain[12].size());
      end
    end
    idle(100);
    writer_hold[0] = 1'b0;
    settle();

    // Exhaustion: fill the buffer without releases under a high low-water mark
    low_water = CellCntW'(Cells / 2);
    big_packets = 1'b1;
    follow_pct = 0;
    store_weight = 30;
    chan_span = 4;
    drain_ready_pct = 100;
    run_random(6000);
    store_weight = 0;
    idle(3 * ExhaustInterval);
    if (exhaust_count < 2) begin
      $error("reorder: %0d exhaustion requests while below low water", exhaust_count);
      errors++;
    end
    if (exhaust_min_gap < ExhaustInterval) begin
      $error("reorder: exhaustion requests %0d cycles apart", exhaust_min_gap);
      errors++;
    end
    $display("MEASURE reorder exhaustion requests %0d min_gap_cycles %0d", exhaust_count,
             exhaust_min_gap);
    low_water   = '0;
    big_packets = 1'b0;
    settle();

    // Low-water mark to the cell, stores decided but not yet written
    begin
      int rise_delay;
      exhaust_count = 0;
      idle(ExhaustInterval);
      low_water_phase(Cells - 120, rise_delay);
      $display("MEASURE reorder low_water request %0d cycles after the store op one cell below the mark",
               rise_delay);
    end

    // Full load: both writers at one beat per cycle while the drain runs
    writer_valid_pct[0] = 100;
    writer_valid_pct[1] = 100;
    accepted_beats[0] = 0;
    accepted_beats[1] = 0;
    offered_cycles[0] = 0;
    offered_cycles[1] = 0;
    big_packets = 1'b1;
    chan_span = 4;
    sent = 0;
    start = cycle;
    while (cycle - start < 20000) begin
      step();
      alloc_pop  = 1'b0;
      list_valid = 1'b0;
      if (writer_q[sent%2].size() < 3 && alloc_valid && reserve > 200) begin
        do_store(sent % 4, pick_length(), (sent % 2 == 0) ? 0 : 1, 0, -1);
        sent++;
      end else begin
        for (int c = 0; c < 4; c++) begin
          if (chain[c].size() > 2) begin
            do_detach(c, chain[c].size());
            break;
          end
        end
      end
    end
    big_packets = 1'b0;
    settle();
    $display("MEASURE reorder full_load writer_a beats_per_offered_cycle %0.3f writer_b %0.3f",
             real'(accepted_beats[0]) / real'(offered_cycles[0]),
             real'(accepted_beats[1]) / real'(offered_cycles[1]));
    if (real'(accepted_beats[0]) / real'(offered_cycles[0]) < 0.9 ||
        real'(accepted_beats[1]) / real'(offered_cycles[1]) < 0.9) begin
      $error("reorder: writers below 0.9 beats per cycle at full load");
      errors++;
    end

    // Drain lanes: a backlog with other channels' releases, markers between
    // runs, a flush while draining, and the marker room
    begin
      int short_wait;
      int behind_wait;
      int long_wait;
      int pushed;
      int lead_one;
      int lead_long;
      int lead_gap;
      int one_gap;
      int pair_gap;
      int long_gap;
      drain_ready_pct = 100;
      backlog_phase(short_wait, behind_wait, long_wait);
      $display("MEASURE reorder release_to_first_beat cycles %0d (short run during a 300-packet backlog), %0d (behind a marker waiting for that backlog), %0d (long run joining two others)",
               short_wait, behind_wait, long_wait);
      if (short_wait > 4 || behind_wait > 4) begin
        $error("reorder: a short release waited %0d and %0d cycles behind another channel's backlog",
               short_wait, behind_wait);
        errors++;
      end
      if (long_wait > 60) begin
        $error("reorder: a long release waited %0d cycles for its first beat", long_wait);
        errors++;
      end
      chain_phase(one_gap, pair_gap, long_gap);
      $display("MEASURE reorder chain_beat_gap cycles %0d (one marker chain), %0d (two interleaved chains), %0d (long run queued behind its slot meanwhile)",
               one_gap, pair_gap, long_gap);
      if (one_gap > ChainGapMax || pair_gap > 2 * ChainGapMax || long_gap > ChainGapMax) begin
        $error("reorder: items of release chains waited %0d and %0d cycles, a queued long run %0d",
               one_gap, pair_gap, long_gap);
        errors++;
      end
      lead_phase(lead_one, lead_long, lead_gap);
      $display("MEASURE reorder release_to_first_beat cycles %0d (sixth run in a row, long lane, every lane held), %0d after the last beat of the lead lane that deliver emptied (seventh, queued), part report to next packet %0d",
               lead_one, lead_long, lead_gap);
      if (lead_one > detach_cycles || lead_long > QueuedMax) begin
        $error("reorder: runs released in quick succession waited %0d and %0d cycles",
               lead_one, lead_long);
        errors++;
      end
      if (lead_gap < 1 || lead_gap > 4) begin
        $error("reorder: next packet shown %0d cycles after the lead lane's part report", lead_gap);
        errors++;
      end
      marker_flush_phase();
      room_phase(pushed);
      $display("MEASURE reorder marker_room cleared after %0d markers with the output held", pushed);
      // The flag clears once fewer than the reserve of 104 of the 256 entries
      // are free. Markers that start at once, one per channel, take no entry,
      // and the short lane holds three more.
      if (pushed < 153 || pushed > 192) begin
        $error("reorder: marker room cleared after %0d markers", pushed);
        errors++;
      end
    end

    // Drain share under full write load. The drain owns two slots in four and
    // a read blocks the next cycle, so it reads at least one cell, one beat
    // here, in every four cycles once the run has started.
    drain_ready_pct = 100;
    writer_valid_pct[0] = 100;
    writer_valid_pct[1] = 100;
    share_min = -1;
    share_owed = '0;
    for (int start_slot = 0; start_slot < 4; start_slot++) begin
      drain_share(start_slot, share_beats, share_cycles);
      if (share_beats < (share_cycles - int'(ShareStart)) / 4) begin
        $error("reorder: drain sent %0d beats in %0d cycles of full write load", share_beats,
               share_cycles);
        errors++;
      end
      if (share_min < 0 || share_beats * 1000 / share_cycles < share_min)
        share_min = share_beats * 1000 / share_cycles;
    end
    if (share_owed != '1) begin
      $error("reorder: drain starts took slots from writers %b only", share_owed);
      errors++;
    end
    $display("MEASURE reorder drain_share beats_per_cycle %0.3f (one-cell packets, writers busy)",
             real'(share_min) / 1000.0);

    // Cell allocation with the free list in use
    begin
      int unsigned burst_refused;
      int unsigned fill_left;
      int unsigned free_refused;
      int free_gap;
      int unsigned writer_waits;
      int unsigned queue_misses;
      queue_phase(queue_misses);
      $display("MEASURE reorder queue cycles with entries and nothing to pop %0d", queue_misses);
      if (queue_misses != 0) begin
        $error("reorder: queue held entries with nothing to pop in %0d cycles", queue_misses);
        errors++;
      end
      alloc_phase(burst_refused, fill_left, free_refused, free_gap, writer_waits);
      $display("MEASURE reorder alloc refused %0d (store runs, writers busy), cells left %0d (filled one store a cycle), refused %0d and handle %0d cycles after the count (cells freed with the buffer full), writer waits %0d cycles (store every cycle)",
               burst_refused, fill_left, free_refused, free_gap, writer_waits);
      if (burst_refused != 0 || fill_left != 0 || free_refused != 0 || free_gap != 0) begin
        $error("reorder: stores refused with cells unreserved: %0d in runs, %0d cells left unpromised, %0d after a free, handle %0d cycles late",
               burst_refused, fill_left, free_refused, free_gap);
        errors++;
      end
      if (writer_waits != 0) begin
        $error("reorder: writers waited %0d cycles for a cell with the free list stocked",
               writer_waits);
        errors++;
      end
    end

    // FINAL CHECKS
    if (handle_misses != 0) begin
      $error("reorder: %0d cycles with cells unreserved and no handle offered", handle_misses);
      errors++;
    end
    if (reserve != int'(Cells) - HeldCells || freed_cells != stored_cells) begin
      $error("reorder: cells stored %0d freed %0d reserve %0d", stored_cells, freed_cells, reserve);
      errors++;
    end
    if (detach_cycles > 4 || detach_hb_cycles > 4) begin
      $error("reorder: detach to first drain beat took %0d and %0d cycles", detach_cycles,
             detach_hb_cycles);
      errors++;
    end
    $display("MEASURE reorder lane_beats short %0d long %0d lead %0d %0d %0d %0d, marked %0d, lead packets handed on %0d",
             lane_beats[0], lane_beats[1], lane_beats[LaneLead], lane_beats[LaneLead+1],
             lane_beats[LaneLead+2], lane_beats[LaneLead+3], marked_beats, lead_parts);
    if (lead_parts < 200) begin
      $error("reorder: only %0d runs went on from the lead lanes to the long lane", lead_parts);
      errors++;
    end
    for (int l = LaneLead; l < Lanes; l++) begin
      if (lane_beats[l] == 0) begin
        $error("reorder: lead lane %0d sent nothing", l);
        errors++;
      end
    end
    if (marked_beats == 0) begin
      $error("reorder: no record started at once in the short or long lane");
      errors++;
    end
    if (errors == 0 && checked_beats > 10000 && flushed_packets > 0 && heartbeats > 100) begin
      $display("PASS tb_reorder packets %0d heartbeats %0d flushed %0d items %0d beats %0d",
               stored_packets, heartbeats, flushed_packets, released_items, checked_beats);
    end else begin
      $error("reorder: errors %0d beats %0d flushed %0d heartbeats %0d", errors, checked_beats,
             flushed_packets, heartbeats);
    end
    $finish;
  end

endmodule

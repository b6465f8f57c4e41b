// Reorder buffer against a model of the per-channel chains and the drain queue.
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
  logic                       drain_valid;
  logic                       drain_ready;
  src_beat_t                  drain_beat;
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
      .drain_valid_o(drain_valid),
      .drain_ready_i(drain_ready),
      .drain_beat_o(drain_beat),
      .exhaust_valid_o(exhaust_valid),
      .exhaust_ready_i(exhaust_ready)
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
  } expect_t;

  packet_c chain[Channels][$];
  packet_c writer_q[2][$];
  int unsigned beat_index[2];
  bit store_taken[2];
  expect_t expected[$];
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
  bit exhaust_seen_valid;

  // Traffic controls
  int unsigned store_weight;
  int unsigned detach_weight;
  int unsigned flush_weight;
  int unsigned marker_weight;
  int unsigned chan_span;
  int unsigned drain_ready_pct;
  int unsigned writer_valid_pct[2];
  bit writer_hold[2];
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
    // drain output
    if (drain_valid && measure_armed) begin
      measure_result = int'(cycle - measure_start);
      measure_armed  = 1'b0;
    end
    if (drain_valid && drain_ready) begin
      if (expected.size() == 0) begin
        $error("reorder: unexpected drain beat channel %0d ticket %0d", drain_beat.hdr.channel,
               drain_beat.hdr.ticket);
        errors++;
      end else begin
        exp = expected.pop_front();
        check_beat(exp);
        if (exp.beat.rec_last) open_items--;
      end
      checked_beats++;
    end
    // exhaustion
    if (exhaust_valid && !exhaust_seen_valid) begin
      // The design counts unallocated cells, which are at least the unreserved ones less the
      // three cells held ready for the clients.
      if (reserve >= int'(low_water) + 4) begin
        $error("reorder: exhaustion raised with %0d unreserved cells, low water %0d", reserve,
               low_water);
        errors++;
      end
    end
    exhaust_seen_valid = exhaust_valid && !exhaust_ready;
    if (exhaust_valid && exhaust_ready) begin
      if (exhaust_count != 0 && (cycle - exhaust_last) < exhaust_min_gap) begin
        exhaust_min_gap = int'(cycle - exhaust_last);
      end
      exhaust_count++;
      exhaust_last = cycle;
    end
  endtask

  task automatic check_beat(expect_t exp);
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
    list_valid = 1'b1;
    list_op = '0;
    list_op.op = LIST_DETACH;
    list_op.channel = ChanW'(channel);
    list_op.ticket = next_ticket[channel];
    list_op.last = CellW'(chain[channel][count-1].handle);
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
        expected.push_back(exp);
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
    expected.push_back(exp);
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
    // The sequencer keeps its pending releases well inside the drain queue.
    if (r >= store_weight && open_items >= 200) return;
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
    drive_writers();
    drain_ready   = ($urandom_range(99) < drain_ready_pct);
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
    while ((expected.size() != 0 || writer_q[0].size() != 0 || writer_q[1].size() != 0 ||
            reserve != int'(Cells)) && cycle - start < TimeoutCycles) begin
      step();
    end
    if (cycle - start >= TimeoutCycles) begin
      $error("reorder: settle timeout, %0d beats expected, reserve %0d", expected.size(), reserve);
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
    if (chain[20].size() != 0 || expected.size() == 0) begin
      $error("reorder: drain share run ended before the writers");
      errors++;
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
    reserve = int'(Cells);
    next_seq = 64'h1000;
    foreach (next_ticket[i]) next_ticket[i] = '0;
    store_valid = '0;
    store_beat[0] = '0;
    store_beat[1] = '0;
    list_valid = 1'b0;
    list_op = '0;
    alloc_pop = 1'b0;
    drain_ready = 1'b1;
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

    // FINAL CHECKS
    if (reserve != int'(Cells) || freed_cells != stored_cells) begin
      $error("reorder: cells stored %0d freed %0d reserve %0d", stored_cells, freed_cells, reserve);
      errors++;
    end
    if (detach_cycles > 4 || detach_hb_cycles > 4) begin
      $error("reorder: detach to first drain beat took %0d and %0d cycles", detach_cycles,
             detach_hb_cycles);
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

// One verdict buffer with parser, AES, GHASH and seq_arb models and output checks.
module verdict_buf_harness #(
    parameter bfh_pkg::bfh_cfg_t Cfg  = bfh_pkg::BfhCfgEnc,
    parameter string             Name = "enc"
) (
    input  logic clk,
    output bit   done,
    output int   errors
);

  import bfh_pkg::*;

  localparam int unsigned CreditW = $clog2(Cfg.HoldBeats + 1);
  localparam int unsigned AesLatency = 14;
  localparam int unsigned Streams = LineStreams;
  localparam int unsigned Fronts = LineFronts;

  // DUT
  logic                                   rst_n;
  logic                                   blk_valid;
  line_blk_t                              blk;
  pkt_desc_t                              desc;
  logic                                   key_hit;
  logic                                   pt_valid;
  logic         [        BeatW-1:0]       pt_data;
  logic                                   verdict_valid;
  logic                                   verdict_pass;
  logic         [      CreditW-1:0]       credit_beats;
  logic                                   credit_pkt;
  logic                                   arb_valid;
  logic                                   arb_ready;
  arb_verdict_t                           arb;
  logic                                   disp_valid;
  disp_t                                  disp;
  logic         [Cfg.HoldPackets-1:0]     parked;
  logic         [      Streams-1:0]       src_valid;
  logic         [      Streams-1:0]       src_ready;
  src_beat_t    [      Streams-1:0]       src;
  logic         [      Streams-1:0]       src_idle;
  logic                                   store_valid;
  logic                                   store_ready;
  store_beat_t                            store;
  logic         [       Fronts-1:0]       front_valid;
  logic         [       Fronts-1:0]       front_ready;
  src_beat_t    [       Fronts-1:0]       front;
  logic         [       Fronts-1:0]       front_go;
  logic         [       Fronts-1:0]       front_done;

  bfh_verdict_buf #(
      .Cfg(Cfg)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .blk_valid_i    (blk_valid),
      .blk_i          (blk),
      .desc_i         (desc),
      .key_hit_i      (key_hit),
      .pt_valid_i     (pt_valid),
      .pt_data_i      (pt_data),
      .verdict_soon_i (1'b0),
      .verdict_valid_i(verdict_valid),
      .verdict_pass_i (verdict_pass),
      .credit_beats_o (credit_beats),
      .credit_pkt_o   (credit_pkt),
      .arb_valid_o    (arb_valid),
      .arb_ready_i    (arb_ready),
      .arb_o          (arb),
      .arb_early_o    (),
      .arb_late_pass_o(),
      .disp_valid_i   (disp_valid),
      .disp_i         (disp),
      .parked_i       (parked),
      .src_valid_o    (src_valid),
      .src_ready_i    (src_ready),
      .src_o          (src),
      .src_idle_i     (src_idle),
      .store_valid_o  (store_valid),
      .store_ready_i  (store_ready),
      .store_o        (store),
      .front_valid_o  (front_valid),
      .front_ready_i  (front_ready),
      .front_o        (front),
      .front_go_i     (front_go),
      .front_done_i   (front_done)
  );

  // MODEL STATE
  typedef struct {
    pkt_desc_t          d;
    bit                 hit;
    bit                 pass;    // verdict of GHASH, or TAG not bad in the clear build
    int                 first;   // index of its first block in blocks
    int                 blocks;
    disp_e              action;
    logic [TicketW-1:0] ticket;
    logic [CellW-1:0]   handle;
    longint             disp_cycle;
    bit                 finished;  // left, or dropped
    bit                 preset;    // action chosen by the phase
    int                 sent;      // beats taken from an output
    bit                 go;        // deliver's ticket check passes its first beat
    bit                 parked;    // its verdict waits in seq_arb's park
    int                 front;     // 0 not on the front stream, 1 first message sent, 2 whole
    longint             front_out; // cycle of the front report, or -1 before it
  } pkt_t;

  typedef struct {
    longint due;
    logic [BeatW-1:0] data;
    bit flag;
    int index;
  } timed_t;

  // A packet being read out on one output, with its next beat and the cycle
  // at which the modelled splitter behind the output is empty again
  typedef struct {
    bit active;
    int index;
    int beat;
    longint drained;
  } reading_t;

  pkt_t pkts[$];
  logic [BeatW-1:0] blocks[$];
  timed_t aes_line[$];
  timed_t ghash_line[$];
  timed_t pending[$];  // reported packets waiting for their disposition
  int chan_order[int][$];  // deliveries of each channel in disposition order
  int seq_index[logic [SeqW-1:0]];
  reading_t reading[Streams];
  reading_t storing;
  reading_t fronting[Fronts];
  longint front_reports[$];  // cycles at which deliver reports a first message out
  int front_report_pkt[$];
  int front_report_slot[$];

  longint cycle;
  int beat_credits;
  int pkt_credits;
  int credits_back;  // packet credits returned in this phase
  int beats_back;
  int send_idx;
  int send_blk;
  int send_state;  // 0 START, 1 TEXT, 2 TAG
  int report_idx;
  int done_pkts;
  int free_idx;  // first packet of the line not yet finished
  int free_beats;  // blocks of the packets before free_idx
  longint last_ghash_due;
  int phase_base;  // first packet of the phase
  int drop_issued;  // packet of the drop issued this cycle, or -1

  // Phase knobs
  string phase;
  int phase_pkts;
  int gap_pct;
  int ready_pct[Streams];
  int store_pct;
  int front_pct;  // front stream ready
  int go_pct;  // ticket check of the front stream's first beat passes
  int park_pct;  // verdicts that seq_arb parks
  int parked_pkts;
  int arb_pct;
  int max_disp_delay;
  bit shuffle;  // dispositions in any order among the due ones
  bit one_at_a_time;
  int size_mode;
  int channels;  // channels drawn from 0 .. channels-1, or all when 0
  bit no_drop;  // every packet passes and leaves
  int first_mode;  // first message: 0 random, 1 well formed, 2 the whole text
  bit last_front;  // the directed phase's last packet started on the front stream
  int front_hold;  // directed phase: slots of other packets held this long after the last's disposition
  longint front_freed;  // first report of a slot's message once that hold has ended
  longint start_cycle;
  int lat_min, lat_max, lat_count;
  longint out_beats, out_first, out_last_cycle;

  // Corner cases that the run must reach
  int both_streams;  // cycles with a beat taken on each stream
  int one_stalled;  // cycles with one stream held back while the other moved a beat
  int store_beside;  // cycles with a store beat and a delivery beat taken
  int out_of_order;  // dispositions issued ahead of an older undecided packet
  int early_finish;  // packets finished while an older packet was unfinished
  int drop_between;  // drops decided while an older and a younger packet were leaving
  int front_firsts;  // first messages sent on the front stream
  int front_wholes;  // packets sent whole on the front stream
  int front_rests;  // led packets whose rest left on a stream
  int front_declines;  // first beats offered with the ticket check failing

  function automatic void fail(string msg);
    $error("%s [%s] cycle %0d: %s", Name, phase, cycle, msg);
    errors++;
  endfunction

  function automatic int pick_size();
    int r;
    r = $urandom_range(99);
    case (size_mode)
      1: return 1440 - $urandom_range(20);
      2: return $urandom_range(48);
      default: begin
        if (r < 10) return 0;
        if (r < 50) return $urandom_range(1, 64);
        if (r < 80) return $urandom_range(65, 256);
        return $urandom_range(257, 1440);
      end
    endcase
  endfunction

  function automatic void new_packet(int size, int channel);
    pkt_t p;
    logic [BeatW-1:0] b;
    p.d.line = line_e'($urandom_range(2));
    p.d.channel = (channel >= 0) ? ChanW'(channel) :
        (channels != 0) ? ChanW'($urandom_range(channels - 1)) : ChanW'($urandom);
    p.d.epoch = EpochW'($urandom);
    p.d.seq = {$urandom, $urandom};
    p.d.msg_count = MsgCntW'($urandom);
    p.d.text_bytes = LenW'(size);
    p.d.time_stamp = {$urandom, $urandom};
    p.hit = ($urandom_range(9) != 0) || (Cfg.Encrypted == 0) || no_drop;
    p.pass = (($urandom_range(3) != 0) && p.hit) || no_drop;
    p.first = blocks.size();
    p.blocks = (size + 15) / 16;
    for (int k = 0; k < p.blocks; k++) begin
      b = {$urandom, $urandom, $urandom, $urandom};
      if (k == p.blocks - 1 && size % 16 != 0) begin
        for (int i = size % 16; i < 16; i++) b[BeatW-1-8*i-:8] = 8'h00;
      end
      blocks.push_back(b);
    end
    // A length prefix that fits the text, so the front stream can take the
    // packet, for half of the packets or as the phase asks
    if (size >= 4 && (first_mode != 0 || $urandom_range(1) == 0)) begin
      int len;
      len = (first_mode == 2 || (first_mode == 0 && $urandom_range(3) == 0)) ? size - 2 :
          $urandom_range(1, size - 3);
      blocks[p.first][BeatW-1-:16] = 16'(len);
      if (p.d.msg_count == 0) p.d.msg_count = 1;
    end
    p.action = DISP_DROP;
    p.ticket = '0;
    p.handle = '0;
    p.disp_cycle = -1;
    p.finished = 0;
    p.preset = 0;
    p.sent = 0;
    p.go = ($urandom_range(99) < go_pct);
    p.parked = 0;
    p.front = 0;
    p.front_out = -1;
    seq_index[p.d.seq] = pkts.size();
    pkts.push_back(p);
  endfunction

  function automatic bit leaving(int index);
    for (int s = 0; s < Streams; s++) if (reading[s].active && reading[s].index == index) return 1;
    for (int k = 0; k < Fronts; k++) if (fronting[k].active && fronting[k].index == index) return 1;
    return storing.active && storing.index == index;
  endfunction

  // The ticket check of deliver passes or fails for the whole packet, as a
  // channel's next ticket moves only with its own records.
  always_comb begin
    for (int k = 0; k < Fronts; k++) begin
      front_go[k] = 1'b0;
      if (seq_index.exists(front[k].hdr.seq)) front_go[k] = pkts[seq_index[front[k].hdr.seq]].go;
    end
  end

  // PARSER, AES, GHASH AND SEQ_ARB MODELS
  function automatic void issue_disposition();
    int pick;
    int older;
    timed_t t;
    pkt_t p;
    pick = -1;
    for (int i = 0; i < pending.size(); i++) begin
      if (pending[i].due > cycle + 1) continue;
      if (pick < 0 || (shuffle && $urandom_range(1) == 0)) pick = i;
      if (!shuffle) break;
    end
    if (pick < 0) return;
    t = pending[pick];
    pending.delete(pick);
    p = pkts[t.index];
    disp_valid  = 1'b1;
    disp.pkt_id = PktIdW'(t.index % Cfg.HoldPackets);
    disp.action = p.action;
    disp.ticket = p.ticket;
    disp.handle = p.handle;
    pkts[t.index].disp_cycle = cycle + 1;
    if (p.action == DISP_DELIVER) chan_order[int'(p.d.channel)].push_back(t.index);
    older = 0;
    foreach (pending[i]) if (pending[i].index < t.index) older = 1;
    if (older) out_of_order++;
    if (p.action == DISP_DROP) begin
      drop_issued = t.index;
      older = 0;
      for (int i = free_idx; i < t.index; i++) if (leaving(i)) older = 1;
      for (int i = t.index + 1; i < pkts.size(); i++) if (older && leaving(i)) older = 2;
      if (older == 2) drop_between++;
    end
  endfunction

  function automatic void drive_inputs();
    timed_t t;
    pkt_t   p;
    blk_valid = 1'b0;
    blk = '0;
    key_hit = 1'b0;
    pt_valid = 1'b0;
    verdict_valid = 1'b0;
    disp_valid = 1'b0;
    disp = '0;
    if (aes_line.size() != 0 && aes_line[0].due == cycle + 1) begin
      t = aes_line.pop_front();
      pt_valid = 1'b1;
      pt_data = t.data;
    end
    if (ghash_line.size() != 0 && ghash_line[0].due == cycle + 1) begin
      t = ghash_line.pop_front();
      verdict_valid = 1'b1;
      verdict_pass = t.flag;
    end
    issue_disposition();
    parked = '0;
    foreach (pending[i]) begin
      if (pkts[pending[i].index].parked && cycle + 2 < pending[i].due)
        parked[pending[i].index%Cfg.HoldPackets] = 1'b1;
    end
    arb_ready = ($urandom_range(99) < arb_pct);
    for (int s = 0; s < Streams; s++) begin
      src_ready[s] = ($urandom_range(99) < ready_pct[s]);
      src_idle[s]  = !reading[s].active && (cycle + 1 >= reading[s].drained);
    end
    store_ready = ($urandom_range(99) < store_pct);
    for (int k = 0; k < Fronts; k++) front_ready[k] = ($urandom_range(99) < front_pct);
    front_done = '0;
    if (front_reports.size() != 0 && front_reports[0] <= cycle + 1) begin
      int index;
      void'(front_reports.pop_front());
      index = front_report_pkt.pop_front();
      front_done[front_report_slot.pop_front()] = 1'b1;
      pkts[index].front_out = cycle + 1;
      if (pkts[index].front == 2) begin
        void'(chan_order[int'(pkts[index].d.channel)].pop_front());
        finish(index, 1);
      end
    end

    if (send_idx >= phase_pkts) return;
    if ($urandom_range(99) < gap_pct) return;
    if (one_at_a_time && send_state == 0 && done_pkts < send_idx) return;
    p = pkts[send_idx];
    case (send_state)
      0: begin
        if (pkt_credits == 0) return;
        pkt_credits--;
        blk_valid = 1'b1;
        blk.kind = BLK_START;
        blk.data = {$urandom, $urandom, $urandom, $urandom};
        desc = p.d;
        key_hit = p.hit;
        start_cycle = cycle + 1;
        send_blk = 0;
        send_state = (p.blocks == 0) ? 2 : 1;
      end
      1: begin
        if (beat_credits == 0) return;
        beat_credits--;
        blk_valid = 1'b1;
        blk.kind  = BLK_TEXT;
        if (Cfg.Encrypted != 0) begin
          blk.data = {$urandom, $urandom, $urandom, $urandom};
          t.due = cycle + 1 + AesLatency;
          t.data = blocks[p.first+send_blk];
          t.flag = 1'b0;
          aes_line.push_back(t);
        end else begin
          blk.data = blocks[p.first+send_blk];
        end
        send_blk++;
        if (send_blk == p.blocks) send_state = 2;
      end
      default: begin
        blk_valid = 1'b1;
        blk.kind  = BLK_TAG;
        blk.data  = {$urandom, $urandom, $urandom, $urandom};
        blk.bad   = (Cfg.Encrypted != 0) ? 1'($urandom) : !p.pass;
        if (Cfg.Encrypted != 0) begin
          // The verdict may come before the last plaintext beat, but never
          // before E_K(J0), which leaves AES after its START.
          t.due = cycle + 1 + 3 + $urandom_range(16);
          if (t.due < start_cycle + AesLatency + 2) t.due = start_cycle + AesLatency + 2;
          if (t.due <= last_ghash_due) t.due = last_ghash_due + 1;
          last_ghash_due = t.due;
          t.flag = p.pass;
          ghash_line.push_back(t);
        end
        send_idx++;
        send_state = 0;
      end
    endcase
  endfunction

  // OUTPUT CHECKS
  function automatic void check_item_hdr(item_hdr_t h, pkt_t p, int text);
    if (h.kind !== KIND_DATA || h.line !== p.d.line || h.channel !== p.d.channel ||
        h.seq !== p.d.seq || h.seq_aux !== '0 || h.msg_count !== p.d.msg_count ||
        h.text_bytes !== LenW'(text) || h.time_stamp !== p.d.time_stamp)
      fail($sformatf("item header %p", h));
  endfunction

  function automatic void finish(int index, bit left);
    pkts[index].finished = 1;
    done_pkts++;
    for (int i = free_idx; i < index && left; i++) begin
      if (!pkts[i].finished) begin
        early_finish++;
        break;
      end
    end
    while (free_idx < pkts.size() && pkts[free_idx].finished) begin
      free_beats += pkts[free_idx].blocks;
      free_idx++;
    end
  endfunction

  // Looks up the packet of a first beat and checks that it may start.
  function automatic int start_of(item_hdr_t h, disp_e action);
    int index;
    if (!seq_index.exists(h.seq)) begin
      fail($sformatf("beat of an unknown packet, sequence %h", h.seq));
      return -1;
    end
    index = seq_index[h.seq];
    if (pkts[index].finished || leaving(index)) fail($sformatf("packet %0d sent twice", index));
    if (pkts[index].disp_cycle < 0) fail($sformatf("packet %0d left before its disposition", index));
    if (pkts[index].action != action)
      fail($sformatf("packet %0d left as %s, decided %s", index, action.name(),
                     pkts[index].action.name()));
    if (action == DISP_DELIVER) begin
      if (chan_order[int'(h.channel)].size() == 0 || chan_order[int'(h.channel)][0] != index)
        fail($sformatf("delivery %0d of channel %0d out of decision order", index, h.channel));
    end
    lat_count++;
    if (cycle - pkts[index].disp_cycle < lat_min) lat_min = int'(cycle - pkts[index].disp_cycle);
    if (cycle - pkts[index].disp_cycle > lat_max) lat_max = int'(cycle - pkts[index].disp_cycle);
    return index;
  endfunction

  // Checks one beat taken from an output, and returns 1 when its packet ends.
  function automatic bit take_beat(inout reading_t r, input item_hdr_t h, input logic [BeatW-1:0] data,
                                   input bit first, input bit last, input disp_e action);
    pkt_t p;
    bit empty;
    int skip;
    int total;
    int text;
    int first_end;
    logic [BeatW-1:0] want;
    if (!r.active) begin
      if (!first) fail("beat without a first beat");
      r.index = start_of(h, action);
      if (r.index < 0) return 0;
      r.active = 1;
      r.beat = 0;
    end else if (first) begin
      fail("first beat inside a packet");
    end
    p = pkts[r.index];
    empty = (p.blocks == 0);
    // The rest of a led packet starts with a lead-in beat whose length prefix
    // reaches the second message, followed by the beats from that message on.
    skip = 0;
    total = p.blocks;
    text = int'(p.d.text_bytes);
    want = empty ? '0 : blocks[p.first+r.beat];
    if (action == DISP_DELIVER && p.front == 1) begin
      first_end = int'(blocks[p.first][BeatW-1-:16]) + 2;
      skip = first_end / 16;
      total = 1 + p.blocks - skip;
      text = text - 16 * skip + 16;
      want = (r.beat == 0) ? {16'(14 + first_end % 16), 112'h0} :
          blocks[p.first+skip+r.beat-1];
    end
    check_item_hdr(h, p, text);
    if (data !== want) fail($sformatf("packet %0d beat %0d data %h expected %h", r.index, r.beat, data, want));
    if (last !== (empty || r.beat == total - 1)) fail("last flag");
    if (out_beats == 0) out_first = cycle;
    out_beats++;
    if (!(action == DISP_DELIVER && p.front == 1 && r.beat == 0)) pkts[r.index].sent++;
    out_last_cycle = cycle;
    r.beat++;
    if (empty || r.beat == total) begin
      r.active  = 0;
      r.drained = cycle + $urandom_range(4);
      return 1;
    end
    return 0;
  endfunction

  // First message rules of the front stream for one packet: the beats it
  // sends, its header's text and count, and whether it ends the record.
  function automatic void front_rule(pkt_t p, output int beats, output int text, output int count,
                                     output bit whole);
    int len;
    bit fits;
    len = (p.blocks == 0) ? 0 : int'(blocks[p.first][BeatW-1-:16]);
    fits = (p.blocks != 0) && (p.d.msg_count != 0) && (len != 0) && (len + 2 <= int'(p.d.text_bytes));
    if (fits) begin
      beats = (len + 17) / 16;
      text  = len + 2;
      whole = (len + 2 == int'(p.d.text_bytes));
      count = whole ? int'(p.d.msg_count) : 1;
    end else begin
      // Malformed or without text: its first beat alone, for the record end
      beats = 1;
      text  = (int'(p.d.text_bytes) > 16) ? 16 : int'(p.d.text_bytes);
      count = int'(p.d.msg_count);
      whole = 1;
    end
  endfunction

  // Checks one beat of a front stream slot: the first message of a delivery
  // as a packet of its own, or the first beat of a whole one.
  function automatic void take_front(int k);
    pkt_t p;
    int beats;
    int text;
    int count;
    bit whole;
    longint due;
    logic [BeatW-1:0] want;
    if (!fronting[k].active) begin
      if (!front[k].first) fail("front stream beat without a first beat");
      fronting[k].index = start_of(front[k].hdr, DISP_DELIVER);
      if (fronting[k].index < 0) return;
      if (pkts[fronting[k].index].front != 0) fail("first message sent twice");
      fronting[k].active = 1;
      fronting[k].beat = 0;
    end else if (front[k].first) begin
      fail("first beat inside a first message");
    end
    p = pkts[fronting[k].index];
    front_rule(p, beats, text, count, whole);
    if (front[k].hdr.kind !== KIND_DATA || front[k].hdr.line !== p.d.line ||
        front[k].hdr.channel !== p.d.channel || front[k].hdr.seq !== p.d.seq ||
        front[k].hdr.seq_aux !== '0 || front[k].hdr.msg_count !== MsgCntW'(count) ||
        front[k].hdr.text_bytes !== LenW'(text) || front[k].hdr.time_stamp !== p.d.time_stamp ||
        front[k].hdr.ticket !== p.ticket)
      fail($sformatf("front stream header %p for packet %0d", front[k].hdr, fronting[k].index));
    want = (p.blocks == 0) ? '0 : blocks[p.first+fronting[k].beat];
    if (front[k].data !== want)
      fail($sformatf("front stream packet %0d beat %0d data %h expected %h", fronting[k].index,
                     fronting[k].beat, front[k].data, want));
    if (front[k].last !== (fronting[k].beat == beats - 1)) fail("front stream last flag");
    if (front[k].rec_last !== (whole && fronting[k].beat == beats - 1))
      fail("front stream rec_last flag");
    if (front[k].skip_first !== 1'b0) fail("front stream beat with skip_first");
    if (out_beats == 0) out_first = cycle;
    out_beats++;
    out_last_cycle = cycle;
    fronting[k].beat++;
    if (fronting[k].beat == beats) begin
      fronting[k].active = 0;
      pkts[fronting[k].index].front = whole ? 2 : 1;
      if (whole) front_wholes++;
      else front_firsts++;
      // Deliver reports the message out a cycle after its last grant at the
      // soonest, one report a cycle and in order.
      due = cycle + 1 + $urandom_range(3);
      if (front_reports.size() != 0 && due <= front_reports[$]) due = front_reports[$] + 1;
      front_reports.push_back(due);
      front_report_pkt.push_back(fronting[k].index);
      front_report_slot.push_back(k);
    end
  endfunction

  function automatic void sample_outputs();
    pkt_t p;
    timed_t t;
    int moved;
    int stalled;
    int ended;

    beat_credits += int'(credit_beats);
    pkt_credits += int'(credit_pkt);
    credits_back += int'(credit_pkt);
    beats_back += int'(credit_beats);
    if (beat_credits > int'(Cfg.HoldBeats)) fail("beat credits over capacity");
    if (pkt_credits > int'(Cfg.HoldPackets)) fail("packet credits over capacity");
    // Space is freed in line order, and only once every older packet is
    // finished, except that the oldest packet's beats may be freed as they leave.
    if (credits_back > free_idx - phase_base) fail("packet credit returned ahead of an unfinished packet");
    if (beats_back > free_beats + ((free_idx < pkts.size()) ? pkts[free_idx].sent : 0))
      fail("beat credits returned ahead of an unfinished packet");

    if (arb_valid && arb_ready) begin
      if (report_idx >= send_idx) begin
        fail("verdict report for a packet not sent");
      end else begin
        p = pkts[report_idx];
        if (arb.line !== p.d.line || arb.pass !== p.pass || arb.key_miss !== !p.hit ||
            arb.channel !== p.d.channel || arb.seq !== p.d.seq ||
            arb.msg_count !== p.d.msg_count || arb.text_bytes !== p.d.text_bytes ||
            arb.pkt_id !== PktIdW'(report_idx % Cfg.HoldPackets))
          fail($sformatf("verdict report %p for packet %0d", arb, report_idx));
        if (!p.pass) begin
          p.action = DISP_DROP;
        end else if (no_drop && !p.preset) begin
          p.action = ($urandom_range(2) != 0) ? DISP_DELIVER : DISP_STORE;
        end else if (!p.preset) begin
          case ($urandom_range(9))
            0, 1: p.action = DISP_DROP;
            2, 3, 4, 5: p.action = DISP_DELIVER;
            default: p.action = DISP_STORE;
          endcase
        end
        p.ticket = TicketW'($urandom);
        p.handle = CellW'($urandom);
        pkts[report_idx] = p;
        // seq_arb decides in the cycle after it takes the report and
        // registers the disposition, so it comes two cycles later at least.
        // A parked verdict is decided much later, and its park bit falls a
        // cycle before its disposition.
        t.due = cycle + 2 + $urandom_range(max_disp_delay);
        if ($urandom_range(99) < park_pct) begin
          p.parked = 1;
          parked_pkts++;
          t.due += 20 + $urandom_range(200);
        end
        t.data = '0;
        t.index = report_idx;
        t.flag = 1'b0;
        pending.push_back(t);
        report_idx++;
      end
    end

    for (int k = 0; k < Fronts; k++) begin
      if (front_valid[k] && front_ready[k]) take_front(k);
      if (dut.front_decline[k]) front_declines++;
    end

    moved   = 0;
    stalled = 0;
    for (int s = 0; s < Streams; s++) begin
      if (src_valid[s] && !src_ready[s]) stalled++;
      if (!(src_valid[s] && src_ready[s])) continue;
      moved++;
      // The rest of a led packet follows its first message, with the first
      // message skipped at deliver.
      if (seq_index.exists(src[s].hdr.seq)) begin
        int index;
        index = seq_index[src[s].hdr.seq];
        if (src[s].first && src[s].skip_first !== (pkts[index].front == 1))
          fail($sformatf("skip_first %0d on packet %0d, front state %0d", src[s].skip_first, index,
                         pkts[index].front));
        if (src[s].first && pkts[index].front == 1) begin
          if (pkts[index].front_out < 0 || cycle <= pkts[index].front_out)
            fail($sformatf("rest of packet %0d before its first message was reported out", index));
          front_rests++;
        end
      end
      if (take_beat(
              reading[s], src[s].hdr, src[s].data, src[s].first, src[s].last, DISP_DELIVER
          )) begin
        ended = seq_index[src[s].hdr.seq];
        if (src[s].rec_last !== 1'b1) fail("rec_last missing on a packet's last beat");
        void'(chan_order[int'(src[s].hdr.channel)].pop_front());
        finish(ended, 1);
      end else if (src[s].rec_last !== 1'b0) begin
        fail("rec_last inside a packet");
      end
      if (src[s].hdr.ticket !== pkts[seq_index[src[s].hdr.seq]].ticket) fail("ticket");
    end
    if (moved == Streams) both_streams++;
    if (moved != 0 && stalled != 0) one_stalled++;
    if (store_valid && store_ready) begin
      if (moved != 0) store_beside++;
      if (store.handle !== pkts[seq_index[store.hdr.seq]].handle ||
          store.channel !== pkts[seq_index[store.hdr.seq]].d.channel)
        fail("store handle");
      if (store.empty !== (pkts[seq_index[store.hdr.seq]].blocks == 0)) fail("store empty flag");
      if (take_beat(storing, store.hdr, store.data, store.first, store.last, DISP_STORE)) begin
        finish(seq_index[store.hdr.seq], 1);
      end
    end
  endfunction

  // A drop finishes its packet when it is issued, and its space follows once
  // the packet is written.
  function automatic void sample_drops();
    if (drop_issued >= 0) finish(drop_issued, 0);
    drop_issued = -1;
  endfunction

  // PHASES
  task automatic run_phase(string name, int count, int gap, int ready, int arbp, int delay,
                           bit mixed, bit single, int sizes, bit all_leave);
    phase = name;
    no_drop = all_leave;
    gap_pct = gap;
    foreach (ready_pct[s]) ready_pct[s] = ready;
    store_pct = ready;
    front_pct = ready;
    go_pct = 90;
    park_pct = mixed ? 10 : 0;
    arb_pct = arbp;
    max_disp_delay = delay;
    shuffle = mixed;
    one_at_a_time = single;
    size_mode = sizes;
    lat_min = 1000;
    lat_max = 0;
    lat_count = 0;
    out_beats = 0;
    phase_base = pkts.size();
    credits_back = 0;
    beats_back = 0;
    free_beats = 0;
    for (int i = 0; i < count; i++) new_packet(pick_size(), -1);
    run_packets();
    $display(
        "%s phase %s: %0d packets, %0d output beats, disposition to first beat %0d to %0d cycles",
        Name, name, count, out_beats, lat_min, lat_max);
  endtask

  task automatic run_packets();
    phase_pkts = pkts.size();
    while (!(send_idx == phase_pkts && done_pkts == phase_pkts &&
             beat_credits == int'(Cfg.HoldBeats) && pkt_credits == int'(Cfg.HoldPackets))) begin
      drive_inputs();
      @(posedge clk);
      cycle++;
      sample_outputs();
      sample_drops();
      #1;
      if (cycle > 4000000) begin
        fail("stuck");
        break;
      end
    end
    if (aes_line.size() != 0 || ghash_line.size() != 0 || pending.size() != 0 ||
        report_idx != phase_pkts || reading[0].active || reading[1].active || reading[2].active ||
        storing.active || fronting[0].active || fronting[1].active || fronting[2].active ||
        fronting[3].active || front_reports.size() != 0)
      fail("phase ended with work outstanding");
    if (credits_back != phase_pkts - phase_base) fail("packet credits lost");
  endtask

  // Packets decided in order, all but the last leaving slowly (held back
  // entirely with slow_pct 0) until the last one has left at full rate.
  // Returns the cycles from the last packet's disposition to its first beat,
  // or -2 when an earlier packet that was still leaving had finished first.
  task automatic run_directed(string name, int sizes[], int chans[], disp_e actions[],
                             int slow_pct, int must_wait[], output int wait_last);
    int first;
    int last;
    bit last_out;
    phase = name;
    no_drop = 1;
    gap_pct = 0;
    arb_pct = 100;
    front_pct = 100;
    go_pct = 100;
    park_pct = 0;
    max_disp_delay = 0;
    shuffle = 0;
    one_at_a_time = 0;
    phase_base = pkts.size();
    credits_back = 0;
    beats_back = 0;
    free_beats = 0;
    first = pkts.size();
    foreach (sizes[i]) begin
      new_packet(sizes[i], chans[i]);
      pkts[first+i].action = actions[i];
      pkts[first+i].preset = 1;
    end
    last = pkts.size() - 1;
    phase_pkts = pkts.size();
    wait_last = -1;
    last_out = 0;
    last_front = 0;
    front_freed = -1;
    while (!(send_idx == phase_pkts && done_pkts == phase_pkts &&
             beat_credits == int'(Cfg.HoldBeats) && pkt_credits == int'(Cfg.HoldPackets))) begin
      foreach (ready_pct[k]) ready_pct[k] = last_out ? 100 : slow_pct;
      store_pct = last_out ? 100 : slow_pct;
      drive_inputs();
      // Deliver holds the first messages of the other packets' slots, as
      // behind a long message at the output, until the hold has ended.
      if (front_hold > 0 && !last_out) begin
        bit holding;
        holding = pkts[last].disp_cycle < 0 || cycle + 1 < pkts[last].disp_cycle + front_hold;
        for (int k = 0; k < Fronts; k++) begin
          if (holding && !(front_valid[k] && seq_index[front[k].hdr.seq] == last))
            front_ready[k] = 1'b0;
        end
        if (!holding && front_done != '0 && front_freed < 0) front_freed = cycle + 1;
      end
      for (int k = 0; k < Streams; k++) begin
        if ((reading[k].active && reading[k].index == last) ||
            (src_valid[k] && seq_index[src[k].hdr.seq] == last))
          src_ready[k] = 1'b1;
      end
      @(posedge clk);
      cycle++;
      for (int k = 0; k < Streams; k++) begin
        if (src_valid[k] && src_ready[k] && src[k].first && seq_index[src[k].hdr.seq] == last &&
            wait_last == -1) begin
          wait_last = int'(cycle - pkts[last].disp_cycle);
          foreach (must_wait[i]) if (pkts[first+must_wait[i]].finished) wait_last = -2;
        end
      end
      for (int k = 0; k < Fronts; k++) begin
        if (front_valid[k] && front_ready[k] && front[k].first &&
            seq_index[front[k].hdr.seq] == last) begin
          wait_last = int'(cycle - pkts[last].disp_cycle);
          last_front = 1;
          foreach (must_wait[i]) if (pkts[first+must_wait[i]].finished) wait_last = -2;
        end
      end
      sample_outputs();
      sample_drops();
      if (pkts[last].finished) last_out = 1;
      #1;
      if (cycle > 4000000) begin
        fail("stuck");
        break;
      end
    end
    $display("%s phase %s: last packet first beat %0d cycles after its disposition", Name, name,
             wait_last);
  endtask

  // One stream held back for a stretch while the other runs, then the other way.
  task automatic run_one_stalled(string name, int count);
    phase = name;
    no_drop = 1;
    gap_pct = 0;
    store_pct = 100;
    front_pct = 100;
    go_pct = 90;
    park_pct = 0;
    arb_pct = 100;
    max_disp_delay = 3;
    shuffle = 1;
    one_at_a_time = 0;
    size_mode = 0;
    channels = 8;
    lat_min = 1000;
    lat_max = 0;
    out_beats = 0;
    phase_base = pkts.size();
    credits_back = 0;
    beats_back = 0;
    free_beats = 0;
    for (int i = 0; i < count; i++) new_packet(pick_size(), -1);
    phase_pkts = pkts.size();
    while (!(send_idx == phase_pkts && done_pkts == phase_pkts &&
             beat_credits == int'(Cfg.HoldBeats) && pkt_credits == int'(Cfg.HoldPackets))) begin
      drive_inputs();
      for (int s = 0; s < Streams; s++) begin
        ready_pct[s] = (int'((cycle / 400) % Streams) == s) ? 0 : 100;
        src_ready[s] = (ready_pct[s] != 0);
      end
      @(posedge clk);
      cycle++;
      sample_outputs();
      sample_drops();
      #1;
      if (cycle > 4000000) begin
        fail("stuck");
        break;
      end
    end
    channels = 0;
    $display("%s phase %s: %0d packets, %0d output beats", Name, name, count, out_beats);
  endtask

  initial begin
    int wait_cycles;
    done = 0;
    errors = 0;
    cycle = 0;
    phase = "reset";
    beat_credits = int'(Cfg.HoldBeats);
    pkt_credits = int'(Cfg.HoldPackets);
    no_drop = 0;
    channels = 0;
    start_cycle = 0;
    send_idx = 0;
    send_state = 0;
    send_blk = 0;
    report_idx = 0;
    done_pkts = 0;
    free_idx = 0;
    last_ghash_due = 0;
    both_streams = 0;
    one_stalled = 0;
    store_beside = 0;
    out_of_order = 0;
    early_finish = 0;
    drop_between = 0;
    drop_issued = -1;
    foreach (reading[s]) reading[s] = '{active: 0, index: 0, beat: 0, drained: 0};
    storing = '{active: 0, index: 0, beat: 0, drained: 0};
    blk_valid = 0;
    blk = '0;
    desc = '0;
    key_hit = 0;
    pt_valid = 0;
    pt_data = '0;
    verdict_valid = 0;
    verdict_pass = 0;
    arb_ready = 0;
    disp_valid = 0;
    disp = '0;
    src_ready = '0;
    src_idle = '1;
    store_ready = 0;
    front_ready = 0;
    front_done = 0;
    front_pct = 100;
    go_pct = 100;
    first_mode = 0;
    front_hold = 0;
    park_pct = 0;
    parked_pkts = 0;
    parked = '0;
    front_firsts = 0;
    front_wholes = 0;
    front_rests = 0;
    front_declines = 0;
    foreach (fronting[k]) fronting[k] = '{active: 0, index: 0, beat: 0, drained: 0};
    rst_n = 0;
    repeat (4) @(posedge clk);
    #1;
    rst_n = 1;

    // One packet at a time with ready outputs: the latency budget
    run_phase("single", 60, 0, 100, 100, 2, 0, 1, 0, 0);
    if (lat_max > 2) fail($sformatf("disposition to first beat up to %0d cycles", lat_max));
    $display("MEASURE verdict_buf %s disposition to first beat %0d to %0d cycles (idle stream)",
             Name, lat_min, lat_max);

    // Short packets behind long ones that leave slowly or not at all
    run_directed("behind_long", '{1400, 40}, '{5, 7}, '{DISP_DELIVER, DISP_DELIVER}, 30, '{0},
                 wait_cycles);
    if (wait_cycles < 0 || wait_cycles > 2) fail($sformatf("short packet behind a long one waited %0d cycles", wait_cycles));
    $display("MEASURE verdict_buf %s short packet behind a long packet of another channel: first beat %0d cycles after its disposition",
             Name, wait_cycles);
    run_directed("same_channel", '{1400, 40, 40}, '{5, 5, 9},
                 '{DISP_DELIVER, DISP_DELIVER, DISP_DELIVER}, 30, '{0}, wait_cycles);
    if (wait_cycles < 0 || wait_cycles > 2)
      fail($sformatf("third channel behind two packets of one channel waited %0d cycles", wait_cycles));
    run_directed("behind_stores", '{1400, 1400, 40}, '{3, 3, 7},
                 '{DISP_STORE, DISP_STORE, DISP_DELIVER}, 30, '{0, 1}, wait_cycles);
    if (wait_cycles < 0 || wait_cycles > 2) fail($sformatf("delivery behind two stores waited %0d cycles", wait_cycles));
    run_directed("two_held", '{1400, 1400, 40}, '{5, 6, 7},
                 '{DISP_DELIVER, DISP_DELIVER, DISP_DELIVER}, 0, '{0, 1}, wait_cycles);
    if (wait_cycles < 0 || wait_cycles > 2)
      fail($sformatf("delivery behind two held deliveries waited %0d cycles", wait_cycles));
    $display("MEASURE verdict_buf %s delivery behind two stores or two held deliveries: first beat within %0d cycles of its disposition",
             Name, wait_cycles);
    // Three streams busy: the fourth waits in the pool and takes the first
    // stream that frees, not one behind a long packet.
    run_directed("three_busy", '{1400, 1400, 200, 40}, '{5, 6, 8, 7},
                 '{DISP_DELIVER, DISP_DELIVER, DISP_DELIVER, DISP_DELIVER}, 30, '{0, 1}, wait_cycles);
    if (wait_cycles < 0) fail("fourth delivery queued behind a long packet");
    // Three streams held by long deliveries of other channels: the fourth
    // delivery's first message leaves on the front stream, and the rest of it
    // or the whole of a one-message packet follows.
    first_mode = 1;
    run_directed("front_first", '{1400, 1400, 1400, 200}, '{5, 6, 8, 7},
                 '{DISP_DELIVER, DISP_DELIVER, DISP_DELIVER, DISP_DELIVER}, 30, '{0, 1, 2}, wait_cycles);
    if (wait_cycles < 0 || wait_cycles > 2)
      fail($sformatf("first message of a pooled delivery waited %0d cycles", wait_cycles));
    $display("MEASURE verdict_buf %s pooled delivery behind three held streams: first beat on the front stream %0d cycles after its disposition",
             Name, wait_cycles);
    first_mode = 2;
    run_directed("front_whole", '{600, 600, 600, 40, 40}, '{5, 6, 8, 7, 9},
                 '{DISP_DELIVER, DISP_DELIVER, DISP_DELIVER, DISP_DELIVER, DISP_DELIVER}, 0,
                 '{0, 1, 2}, wait_cycles);
    if (wait_cycles < 0 || wait_cycles > 2)
      fail($sformatf("second pooled one-message packet waited %0d cycles", wait_cycles));
    if (!last_front) fail("second pooled one-message packet did not start on the front stream");
    $display("MEASURE verdict_buf %s second pooled packet behind another on the front stream: first beat %0d cycles after its disposition",
             Name, wait_cycles);
    // The channel of a packet sent whole on the front stream leaves the pool
    // at its report, so its next packet is led while the entry waits for the
    // pool head.
    run_directed("front_again", '{600, 600, 600, 40, 600}, '{5, 6, 8, 7, 7},
                 '{DISP_DELIVER, DISP_DELIVER, DISP_DELIVER, DISP_DELIVER, DISP_DELIVER}, 0,
                 '{0, 1, 2}, wait_cycles);
    if (wait_cycles < 0 || wait_cycles > 2 || !last_front)
      fail($sformatf("next packet of a channel sent whole on the front stream waited %0d cycles, front %0d",
                     wait_cycles, last_front));
    // Four led deliveries hold the four slots while deliver holds their
    // first messages, so a fifth waits in the pool for a slot. It starts on
    // the slot that deliver frees first, once the hold has ended. The
    // latency target allows the hold and one message of each other slot, but
    // not the wait for the slot, which follows the message that the slot
    // sent before. The check is the slot's reload as the architecture states
    // it: the take a cycle after the report, then the descriptor read, the
    // first fetch and the beat. The packets are one message each, so that
    // the fifth leaves whole on its slot while the streams stay held.
    first_mode = 2;
    front_hold = 40;
    run_directed("front_fifth", '{600, 600, 600, 40, 40, 40, 40, 40}, '{5, 6, 8, 7, 9, 10, 11, 12},
                 '{DISP_DELIVER, DISP_DELIVER, DISP_DELIVER, DISP_DELIVER, DISP_DELIVER,
                   DISP_DELIVER, DISP_DELIVER, DISP_DELIVER}, 0, '{0, 1, 2}, wait_cycles);
    front_hold = 0;
    if (wait_cycles < 0 || !last_front || front_freed < 0)
      fail($sformatf("fifth led delivery waited %0d cycles, front %0d, slot freed at %0d",
                     wait_cycles, last_front, front_freed));
    else if (int'(pkts[pkts.size()-1].disp_cycle + wait_cycles - front_freed) > 4)
      fail($sformatf("fifth led delivery started %0d cycles after a slot was freed",
                     int'(pkts[pkts.size()-1].disp_cycle + wait_cycles - front_freed)));
    $display("MEASURE verdict_buf %s fifth led delivery with four slots held 40 cycles: first beat %0d cycles after its disposition, %0d after the report that freed its slot (the latency target allows none of the wait for a slot)",
             Name, wait_cycles, int'(pkts[pkts.size()-1].disp_cycle + wait_cycles - front_freed));
    first_mode = 0;

    run_phase("random", 3000, 20, 70, 70, 8, 0, 0, 0, 0);
    run_phase("shuffled", 3000, 20, 70, 70, 12, 1, 0, 0, 0);
    channels = 3;
    run_phase("few_channels", 2000, 10, 60, 80, 12, 1, 0, 0, 0);
    channels = 0;
    run_phase("slow_outputs", 1500, 0, 15, 60, 4, 1, 0, 0, 0);
    run_one_stalled("one_stalled", 600);
    run_phase("small", 2000, 0, 50, 50, 6, 1, 0, 2, 0);
    run_phase("small_ready", 2000, 0, 100, 100, 2, 0, 0, 2, 1);
    $display(
        "MEASURE verdict_buf %s back-to-back short packets: disposition to first beat %0d to %0d cycles",
        Name, lat_min, lat_max);
    run_phase("stream", 200, 0, 100, 100, 2, 0, 0, 1, 1);
    $display("MEASURE verdict_buf %s output rate %0d beats in %0d cycles = %0.3f beats per cycle",
             Name, out_beats, out_last_cycle - out_first + 1,
             real'(out_beats) / real'(out_last_cycle - out_first + 1));

    $display("%s corner cases: %0d cycles with both streams moving, %0d with one stalled and the other moving, %0d with a store beside a delivery",
             Name, both_streams, one_stalled, store_beside);
    $display("%s corner cases: %0d dispositions out of line order, %0d packets finished before an older one, %0d drops between two leaving packets",
             Name, out_of_order, early_finish, drop_between);
    if (both_streams == 0) fail("both streams never moved in one cycle");
    if (one_stalled == 0) fail("no stream moved while the other was held back");
    if (store_beside == 0) fail("no store beside a delivery");
    if (out_of_order == 0) fail("no disposition out of line order");
    if (early_finish == 0) fail("no packet finished before an older one");
    if (drop_between == 0) fail("no drop between two leaving packets");
    $display("%s front stream: %0d first messages, %0d packets sent whole, %0d rests on a stream, %0d declined at the ticket check",
             Name, front_firsts, front_wholes, front_rests, front_declines);
    if (front_firsts == 0 || front_wholes == 0 || front_rests == 0 || front_declines == 0)
      fail("front stream case not reached");
    $display("%s parked verdicts: %0d", Name, parked_pkts);
    if (parked_pkts == 0) fail("no parked verdict");
    done = 1;
  end

endmodule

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

  // DUT
  logic                       rst_n;
  logic                       blk_valid;
  line_blk_t                  blk;
  pkt_desc_t                  desc;
  logic                       key_hit;
  logic                       pt_valid;
  logic         [  BeatW-1:0] pt_data;
  logic                       verdict_valid;
  logic                       verdict_pass;
  logic         [CreditW-1:0] credit_beats;
  logic                       credit_pkt;
  logic                       arb_valid;
  logic                       arb_ready;
  arb_verdict_t               arb;
  logic                       disp_valid;
  disp_t                      disp;
  logic                       src_valid;
  logic                       src_ready;
  src_beat_t                  src;
  logic                       store_valid;
  logic                       store_ready;
  store_beat_t                store;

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
      .verdict_valid_i(verdict_valid),
      .verdict_pass_i (verdict_pass),
      .credit_beats_o (credit_beats),
      .credit_pkt_o   (credit_pkt),
      .arb_valid_o    (arb_valid),
      .arb_ready_i    (arb_ready),
      .arb_o          (arb),
      .disp_valid_i   (disp_valid),
      .disp_i         (disp),
      .src_valid_o    (src_valid),
      .src_ready_i    (src_ready),
      .src_o          (src),
      .store_valid_o  (store_valid),
      .store_ready_i  (store_ready),
      .store_o        (store)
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
  } pkt_t;

  typedef struct {
    longint due;
    logic [BeatW-1:0] data;
    bit flag;
    int index;
  } timed_t;

  pkt_t pkts[$];
  logic [BeatW-1:0] blocks[$];
  timed_t aes_line[$];
  timed_t ghash_line[$];
  timed_t disp_line[$];
  int out_queue[$];  // delivered or stored packets in order

  longint cycle;
  int beat_credits;
  int pkt_credits;
  int send_idx;
  int send_blk;
  int send_state;  // 0 START, 1 TEXT, 2 TAG
  int report_idx;
  int out_beat;
  bit first_seen;
  int done_pkts;
  longint last_ghash_due;
  longint last_disp_due;
  longint disp_cycle[int];

  // Phase knobs
  string phase;
  int phase_pkts;
  int gap_pct;
  int ready_pct;
  int arb_pct;
  int max_disp_delay;
  bit one_at_a_time;
  int size_mode;
  bit no_drop;  // every packet passes and leaves
  longint start_cycle;
  int lat_min, lat_max, lat_count;
  longint out_beats, out_first, out_last_cycle;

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

  function automatic void new_packet();
    pkt_t p;
    logic [BeatW-1:0] b;
    int tb;
    tb = pick_size();
    p.d.line = line_e'($urandom_range(2));
    p.d.channel = ChanW'($urandom);
    p.d.epoch = EpochW'($urandom);
    p.d.seq = {$urandom, $urandom};
    p.d.msg_count = MsgCntW'($urandom);
    p.d.text_bytes = LenW'(tb);
    p.d.time_stamp = {$urandom, $urandom};
    p.hit = ($urandom_range(9) != 0) || (Cfg.Encrypted == 0) || no_drop;
    p.pass = (($urandom_range(3) != 0) && p.hit) || no_drop;
    p.first = blocks.size();
    p.blocks = (tb + 15) / 16;
    for (int k = 0; k < p.blocks; k++) begin
      b = {$urandom, $urandom, $urandom, $urandom};
      if (k == p.blocks - 1 && tb % 16 != 0) begin
        for (int i = tb % 16; i < 16; i++) b[BeatW-1-8*i-:8] = 8'h00;
      end
      blocks.push_back(b);
    end
    p.action = DISP_DROP;
    p.ticket = '0;
    p.handle = '0;
    pkts.push_back(p);
  endfunction

  // PARSER, AES AND GHASH MODELS
  function automatic void drive_inputs();
    timed_t t;
    pkt_t   p;
    blk_valid = 1'b0;
    blk = '0;
    key_hit = 1'b0;
    pt_valid = 1'b0;
    verdict_valid = 1'b0;
    disp_valid = 1'b0;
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
    if (disp_line.size() != 0 && disp_line[0].due == cycle + 1) begin
      t = disp_line.pop_front();
      p = pkts[t.index];
      disp_valid = 1'b1;
      disp.pkt_id = PktIdW'(t.index);
      disp.action = p.action;
      disp.ticket = p.ticket;
      disp.handle = p.handle;
      disp_cycle[t.index] = cycle + 1;
    end
    arb_ready   = ($urandom_range(99) < arb_pct);
    src_ready   = ($urandom_range(99) < ready_pct);
    store_ready = ($urandom_range(99) < ready_pct);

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

  // SEQ_ARB MODEL AND OUTPUT CHECKS
  function automatic void check_item_hdr(item_hdr_t h, pkt_t p);
    if (h.kind !== KIND_DATA || h.line !== p.d.line || h.channel !== p.d.channel ||
        h.seq !== p.d.seq || h.seq_aux !== '0 || h.msg_count !== p.d.msg_count ||
        h.text_bytes !== p.d.text_bytes || h.time_stamp !== p.d.time_stamp)
      fail($sformatf("item header %p", h));
  endfunction

  // Corner cases that the run must reach, read from inside the DUT
  int drop_waits;
  int next_fetches;

  function automatic void count_corners();
    if (dut.head_ready && dut.disp.action == DISP_DROP && !dut.drop_go) drop_waits++;
    if (dut.fetch_next) next_fetches++;
  endfunction

  function automatic void sample_outputs();
    pkt_t               p;
    timed_t             t;
    int                 idx;
    bit                 empty;
    logic   [BeatW-1:0] want;

    beat_credits += int'(credit_beats);
    pkt_credits += int'(credit_pkt);
    if (credit_pkt) done_pkts++;
    if (beat_credits > int'(Cfg.HoldBeats)) fail("beat credits over capacity");
    if (pkt_credits > int'(Cfg.HoldPackets)) fail("packet credits over capacity");

    if (arb_valid && arb_ready) begin
      if (report_idx >= send_idx) begin
        fail("verdict report for a packet not sent");
      end else begin
        p = pkts[report_idx];
        if (arb.line !== p.d.line || arb.pass !== p.pass || arb.key_miss !== !p.hit ||
            arb.channel !== p.d.channel || arb.seq !== p.d.seq ||
            arb.msg_count !== p.d.msg_count || arb.text_bytes !== p.d.text_bytes ||
            arb.pkt_id !== PktIdW'(report_idx))
          fail($sformatf("verdict report %p for packet %0d", arb, report_idx));
        if (!p.pass) p.action = DISP_DROP;
        else if (no_drop) p.action = $urandom_range(1) ? DISP_DELIVER : DISP_STORE;
        else begin
          case ($urandom_range(
              9
          ))
            0, 1: p.action = DISP_DROP;
            2, 3, 4, 5: p.action = DISP_DELIVER;
            default: p.action = DISP_STORE;
          endcase
        end
        p.ticket = TicketW'($urandom);
        p.handle = CellW'($urandom);
        pkts[report_idx] = p;
        t.due = cycle + 1 + $urandom_range(max_disp_delay);
        if (t.due <= last_disp_due) t.due = last_disp_due + 1;
        last_disp_due = t.due;
        t.data = '0;
        t.index = report_idx;
        t.flag = 1'b0;
        disp_line.push_back(t);
        if (p.action != DISP_DROP) out_queue.push_back(report_idx);
        report_idx++;
      end
    end

    if (src_valid && store_valid) fail("deliver and store valid together");
    if (!(src_valid || store_valid)) return;
    if (out_queue.size() == 0) begin
      fail("output beat with nothing to send");
      return;
    end
    idx = out_queue[0];
    p   = pkts[idx];
    if (!first_seen) begin
      first_seen = 1;
      if (!disp_cycle.exists(idx)) fail("output before its disposition");
      else begin
        lat_count++;
        if (cycle - disp_cycle[idx] < lat_min) lat_min = int'(cycle - disp_cycle[idx]);
        if (cycle - disp_cycle[idx] > lat_max) lat_max = int'(cycle - disp_cycle[idx]);
      end
    end
    if (!((src_valid && src_ready) || (store_valid && store_ready))) return;
    empty = (p.blocks == 0);
    want  = empty ? '0 : blocks[p.first+out_beat];
    if (src_valid) begin
      if (p.action != DISP_DELIVER) fail("deliver beat for a packet not delivered");
      check_item_hdr(src.hdr, p);
      if (src.hdr.ticket !== p.ticket) fail("ticket");
      if (src.data !== want) fail($sformatf("deliver data %h expected %h", src.data, want));
      if (src.first !== (out_beat == 0) || src.last !== (empty || out_beat == p.blocks - 1) ||
          src.rec_last !== src.last)
        fail("deliver beat flags");
    end else begin
      if (p.action != DISP_STORE) fail("store beat for a packet not stored");
      check_item_hdr(store.hdr, p);
      if (store.handle !== p.handle || store.channel !== p.d.channel) fail("store handle");
      if (store.data !== want) fail($sformatf("store data %h expected %h", store.data, want));
      if (store.first !== (out_beat == 0) || store.empty !== empty ||
          store.last !== (empty || out_beat == p.blocks - 1))
        fail("store beat flags");
    end
    if (out_beats == 0) out_first = cycle;
    out_beats++;
    out_last_cycle = cycle;
    out_beat++;
    if (empty || out_beat == p.blocks) begin
      void'(out_queue.pop_front());
      out_beat   = 0;
      first_seen = 0;
    end
  endfunction

  // PHASES
  task automatic run_phase(string name, int count, int gap, int ready, int arbp, int delay,
                           bit single, int sizes, bit all_leave);
    phase = name;
    no_drop = all_leave;
    gap_pct = gap;
    ready_pct = ready;
    arb_pct = arbp;
    max_disp_delay = delay;
    one_at_a_time = single;
    size_mode = sizes;
    lat_min = 1000;
    lat_max = 0;
    lat_count = 0;
    out_beats = 0;
    for (int i = 0; i < count; i++) new_packet();
    phase_pkts = pkts.size();
    while (!(send_idx == phase_pkts && done_pkts == phase_pkts &&
             beat_credits == int'(Cfg.HoldBeats) && pkt_credits == int'(Cfg.HoldPackets))) begin
      drive_inputs();
      @(posedge clk);
      cycle++;
      count_corners();
      sample_outputs();
      #1;
      if (cycle > 4000000) begin
        fail("stuck");
        break;
      end
    end
    if (out_queue.size() != 0 || aes_line.size() != 0 || ghash_line.size() != 0 ||
        disp_line.size() != 0 || report_idx != phase_pkts)
      fail("phase ended with work outstanding");
    $display(
        "%s phase %s: %0d packets, %0d output beats, disposition to first beat %0d to %0d cycles",
        Name, name, count, out_beats, lat_min, lat_max);
  endtask

  initial begin
    done = 0;
    errors = 0;
    cycle = 0;
    phase = "reset";
    beat_credits = int'(Cfg.HoldBeats);
    pkt_credits = int'(Cfg.HoldPackets);
    no_drop = 0;
    start_cycle = 0;
    drop_waits = 0;
    next_fetches = 0;
    send_idx = 0;
    send_state = 0;
    send_blk = 0;
    report_idx = 0;
    out_beat = 0;
    first_seen = 0;
    done_pkts = 0;
    last_ghash_due = 0;
    last_disp_due = 0;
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
    src_ready = 0;
    store_ready = 0;
    rst_n = 0;
    repeat (4) @(posedge clk);
    #1;
    rst_n = 1;

    // One packet at a time with ready outputs: the latency budget
    run_phase("single", 60, 0, 100, 100, 2, 1, 0, 0);
    if (lat_max > 2) fail($sformatf("disposition to first beat up to %0d cycles", lat_max));
    $display("MEASURE verdict_buf %s disposition to first beat %0d to %0d cycles (idle head)",
             Name, lat_min, lat_max);

    run_phase("random", 3000, 20, 70, 70, 8, 0, 0, 0);
    run_phase("slow_outputs", 1500, 0, 15, 60, 4, 0, 0, 0);
    run_phase("small", 2000, 0, 50, 50, 6, 0, 2, 0);
    run_phase("small_ready", 2000, 0, 100, 100, 2, 0, 2, 1);
    $display(
        "MEASURE verdict_buf %s back-to-back short packets: disposition to first beat %0d to %0d cycles",
        Name, lat_min, lat_max);
    run_phase("stream", 200, 0, 100, 100, 2, 0, 1, 1);
    $display("%s corner cases: %0d cycles of a drop waiting for plaintext, %0d next-packet fetches",
             Name, drop_waits, next_fetches);
    if (next_fetches == 0) fail("the next packet's first beat was never fetched early");
    if (Cfg.Encrypted != 0 && drop_waits == 0) fail("no drop waited for its plaintext");
    $display("MEASURE verdict_buf %s output rate %0d beats in %0d cycles = %0.3f beats per cycle",
             Name, out_beats, out_last_cycle - out_first + 1,
             real'(out_beats) / real'(out_last_cycle - out_first + 1));
    done = 1;
  end

endmodule

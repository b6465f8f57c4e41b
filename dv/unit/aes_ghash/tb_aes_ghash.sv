// AES-CTR and GHASH of one line against vectors from the cryptography package.
module tb_aes_ghash;

  import bfh_pkg::*;

  localparam int unsigned MaxKeys = 16;
  localparam int unsigned Lanes = 4;
  localparam int unsigned LeadSlots = 4;
  localparam int unsigned ResetSlots = 3;
  localparam int unsigned DrainCycles = 400;
  localparam int unsigned Watchdog = 4_000_000;

  typedef struct {
    int           key;
    bit           hit;
    logic [63:0]  seq;
    int           length;
    bit           bad;
    bit           pass;
    int           gap;
    int           lead;
    int           measure;
    int           abort;        // records sent before a reset cuts the packet, or -1
    logic [127:0] aad;
    logic [127:0] tag;
    logic [127:0] ekj0;
    int           first_block;
    int           blocks;
  } packet_t;

  typedef struct {
    bit        valid;
    blk_kind_e kind;
    int        packet;
    int        block;
    bit        request;         // key request for the START two slots later
    int        request_packet;
    bit        reset;
  } slot_t;

  typedef struct packed {
    logic       valid;
    logic [7:0] key;
    logic       hit;
  } key_request_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic                     blk_valid;
  line_blk_t                blk;
  pkt_desc_t                desc;
  key_rsp_t                 key_rsp;
  logic                     plain_valid;
  logic         [BeatW-1:0] plain;
  logic                     ekj0_valid;
  logic         [BeatW-1:0] ekj0;
  logic                     verdict_valid;
  logic                     verdict_pass;
  logic                     verdict_miss;
  key_request_t             key_request;
  key_request_t             key_pipe      [KeyLatency];

  // DESIGN UNDER TEST
  bfh_aes_ctr aes (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .blk_valid_i  (blk_valid),
      .blk_i        (blk),
      .desc_i       (desc),
      .key_i        (key_rsp),
      .plain_valid_o(plain_valid),
      .plain_o      (plain),
      .ekj0_valid_o (ekj0_valid),
      .ekj0_o       (ekj0)
  );

  bfh_ghash ghash (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .blk_valid_i    (blk_valid),
      .blk_i          (blk),
      .desc_i         (desc),
      .key_i          (key_rsp),
      .ekj0_valid_i   (ekj0_valid),
      .ekj0_i         (ekj0),
      .verdict_valid_o(verdict_valid),
      .verdict_pass_o (verdict_pass),
      .verdict_miss_o (verdict_miss)
  );

  // VECTORS
  packet_t         packets      [      $];
  logic    [127:0] cipher_blocks[      $];
  logic    [127:0] plain_blocks [      $];
  bit              key_aes256   [MaxKeys];
  logic    [255:0] key_raw      [MaxKeys];
  logic    [ 31:0] key_salt     [MaxKeys];
  logic    [127:0] key_power    [MaxKeys] [Lanes];
  slot_t           slots        [      $];

  task automatic read_vectors(input string path);
    int fd;
    int count;
    string kind;
    packet_t p;
    int index;
    int flag;
    logic [127:0] ct;
    logic [127:0] pt;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    forever begin
      count = $fscanf(fd, "%s", kind);
      if (count != 1 || kind == "E") break;
      if (kind == "K") begin
        // The index is read on its own, because simulators differ in when
        // they evaluate an index among the arguments of the same call.
        count = $fscanf(fd, "%d", index);
        count += $fscanf(fd, "%d %h %h", flag, key_raw[index], key_salt[index]);
        key_aes256[index] = flag[0];
        for (int i = 0; i < Lanes; i++) count += $fscanf(fd, "%h", key_power[index][i]);
        if (count != 8 || index >= MaxKeys) $fatal(1, "bad key line");
      end else if (kind == "P") begin
        count = $fscanf(
            fd,
            "%d %d %h %d %d %d %d %d %d %d %h %h %h",
            p.key,
            flag,
            p.seq,
            p.length,
            index,
            p.pass,
            p.gap,
            p.lead,
            p.measure,
            p.abort,
            p.aad,
            p.tag,
            p.ekj0
        );
        if (count != 13) $fatal(1, "bad packet line");
        p.hit = flag[0];
        p.bad = index[0];
        p.first_block = cipher_blocks.size();
        p.blocks = (p.length + 15) / 16;
        packets.push_back(p);
      end else if (kind == "B") begin
        count = $fscanf(fd, "%h %h", ct, pt);
        if (count != 2) $fatal(1, "bad block line");
        cipher_blocks.push_back(ct);
        plain_blocks.push_back(pt);
      end else begin
        $fatal(1, "unknown vector line %s", kind);
      end
    end
    $fclose(fd);
  endtask

  // SCHEDULE
  // One slot per cycle. Paced packets get random idle slots before each
  // record. Key requests go two slots ahead of their START.
  function automatic void idle(int count);
    slot_t s;
    s = '{
        valid: 0,
        kind: BLK_START,
        packet: 0,
        block: 0,
        request: 0,
        request_packet: 0,
        reset: 0
    };
    repeat (count) slots.push_back(s);
  endfunction

  function automatic void add(blk_kind_e kind, int packet, int block, int gap);
    slot_t s;
    if (gap > 0) idle($urandom_range(gap, 0));
    s = '{
        valid: 0,
        kind: BLK_START,
        packet: 0,
        block: 0,
        request: 0,
        request_packet: 0,
        reset: 0
    };
    s.valid = 1'b1;
    s.kind = kind;
    s.packet = packet;
    s.block = block;
    slots.push_back(s);
  endfunction

  function automatic void build_schedule();
    int start;
    idle(LeadSlots);
    foreach (packets[p]) begin
      idle(packets[p].lead);
      add(BLK_START, p, 0, packets[p].gap);
      start = slots.size() - 1;
      slots[start-KeyLatency].request = 1'b1;
      slots[start-KeyLatency].request_packet = p;
      for (int b = 0; b < packets[p].blocks; b++) add(BLK_TEXT, p, b, packets[p].gap);
      add(BLK_TAG, p, 0, packets[p].gap);
      if (packets[p].abort >= 0) begin
        // Cut the packet after its first records and reset for a few cycles
        slots = slots[0:start+packets[p].abort-1];
        idle(ResetSlots);
        for (int i = slots.size() - ResetSlots; i < slots.size(); i++) slots[i].reset = 1'b1;
      end
    end
  endfunction

  // KEY SOURCE
  always_ff @(posedge clk) begin
    key_pipe[0] <= key_request;
    for (int i = 1; i < KeyLatency; i++) key_pipe[i] <= key_pipe[i-1];
  end

  always_comb begin
    key_request_t r;
    r = key_pipe[KeyLatency-1];
    key_rsp = '0;
    if (r.valid && r.hit) begin
      key_rsp.hit = 1'b1;
      key_rsp.aes256 = key_aes256[r.key];
      key_rsp.key = key_raw[r.key];
      key_rsp.salt = key_salt[r.key];
      key_rsp.h1 = key_power[r.key][0];
      key_rsp.h2 = key_power[r.key][1];
      key_rsp.h3 = key_power[r.key][2];
      key_rsp.h4 = key_power[r.key][3];
    end
  end

  // CHECKS
  int          plain_expected       [$];  // block index
  int          plain_packet         [$];
  int          ekj0_expected        [$];
  int          verdict_expected     [$];
  int unsigned errors = 0;
  int unsigned plain_checked = 0;
  int unsigned ekj0_checked = 0;
  int unsigned verdicts_checked = 0;
  int unsigned fails_seen = 0;
  int unsigned tags_sent = 0;
  int unsigned verdicts_dropped = 0;
  int unsigned resets = 0;
  longint      cycle = 0;
  longint      start_cycle          [$];
  longint      tag_cycle            [int];
  longint      ekj0_cycle           [int];
  longint      verdict_cycle        [int];
  longint      sent_start           [int];
  bit          slot_reset = 0;
  int          plain_in_run = 0;
  longint      run_plain_first = -1;
  longint      run_plain_last = -1;

  always @(posedge clk) begin
    int p;
    int b;
    cycle <= cycle + 1;
    if (rst_n) begin
      if (plain_valid) begin
        if (plain_expected.size() == 0) begin
          $error("plaintext beat with none expected");
          errors++;
        end else begin
          b = plain_expected.pop_front();
          p = plain_packet.pop_front();
          if (plain !== plain_blocks[b]) begin
            $error("packet %0d block %0d plaintext %h expected %h", p, b - packets[p].first_block,
                   plain, plain_blocks[b]);
            errors++;
          end
          plain_checked++;
          if (packets[p].measure == 2) begin
            if (run_plain_first < 0) run_plain_first = cycle;
            run_plain_last = cycle;
            plain_in_run++;
          end
        end
      end
      if (ekj0_valid) begin
        if (ekj0_expected.size() == 0) begin
          $error("E_K(J0) with none expected");
          errors++;
        end else begin
          p = ekj0_expected.pop_front();
          if (ekj0 !== packets[p].ekj0) begin
            $error("packet %0d E_K(J0) %h expected %h", p, ekj0, packets[p].ekj0);
            errors++;
          end
          ekj0_cycle[p] = cycle;
          ekj0_checked++;
        end
      end
      if (verdict_valid) begin
        if (verdict_expected.size() == 0) begin
          $error("verdict with none expected");
          errors++;
        end else begin
          p = verdict_expected.pop_front();
          if (verdict_pass !== packets[p].pass || verdict_miss !== !packets[p].hit) begin
            $error("packet %0d length %0d verdict %b miss %b expected %b miss %b", p,
                   packets[p].length, verdict_pass, verdict_miss, packets[p].pass, !packets[p].hit);
            errors++;
          end
          if (!packets[p].pass) fails_seen++;
          verdict_cycle[p] = cycle;
          verdicts_checked++;
        end
      end
    end else if (slot_reset) begin
      // Whatever was in flight is lost with the reset
      verdicts_dropped += verdict_expected.size();
      verdict_expected.delete();
      plain_expected.delete();
      plain_packet.delete();
      ekj0_expected.delete();
    end
  end

  // DRIVER
  task automatic drive(int index);
    slot_t   s;
    packet_t p;
    s = slots[index];
    blk_valid = s.valid;
    if (s.reset && !slot_reset) resets++;
    slot_reset = s.reset;
    rst_n = !s.reset;
    blk = '0;
    desc = '0;
    key_request = '0;
    if (s.request) begin
      key_request.valid = 1'b1;
      key_request.key   = 8'(packets[s.request_packet].key);
      key_request.hit   = packets[s.request_packet].hit;
    end
    if (!s.valid) return;
    p = packets[s.packet];
    blk.kind = s.kind;
    case (s.kind)
      BLK_START: begin
        blk.data = p.aad;
        desc.line = LINE_A;
        desc.channel = p.aad[119:115];
        desc.epoch = p.aad[111:104];
        desc.seq = p.seq;
        desc.msg_count = p.aad[95:80];
        desc.text_bytes = LenW'(p.length);
        desc.time_stamp = 64'(cycle);
        ekj0_expected.push_back(s.packet);
        sent_start[s.packet] = cycle;
      end
      BLK_TEXT: begin
        blk.data = cipher_blocks[p.first_block+s.block];
        plain_expected.push_back(p.first_block + s.block);
        plain_packet.push_back(s.packet);
      end
      default: begin
        blk.data = p.tag;
        blk.bad  = p.bad;
        verdict_expected.push_back(s.packet);
        tags_sent++;
        tag_cycle[s.packet] = cycle;
      end
    endcase
  endtask

  // MEASUREMENTS
  task automatic report();
    longint run_first = -1;
    longint run_last = -1;
    int run_records = 0;
    longint fixed_min = 1 << 30;
    longint fixed_max = 0;
    foreach (packets[p]) begin
      if (packets[p].measure == 1) begin
        $display(
            "MEASURE aes_ghash frame128 aes%0d text_bytes=%0d start_to_ekj0=%0d tag_to_verdict=%0d start_to_verdict=%0d",
            key_aes256[packets[p].key] ? 256 : 128, packets[p].length,
            ekj0_cycle[p] - sent_start[p], verdict_cycle[p] - tag_cycle[p],
            verdict_cycle[p] - sent_start[p]);
      end
      if (packets[p].measure == 2) begin
        if (run_first < 0) run_first = sent_start[p];
        run_last = tag_cycle[p];
        run_records += packets[p].blocks + 2;
      end
      if (!verdict_cycle.exists(p)) continue;
      if (ekj0_cycle[p] < tag_cycle[p]) begin
        fixed_min = (verdict_cycle[p] - tag_cycle[p] < fixed_min) ? verdict_cycle[p] - tag_cycle[p]
                                                                 : fixed_min;
        fixed_max = (verdict_cycle[p] - tag_cycle[p] > fixed_max) ? verdict_cycle[p] - tag_cycle[p]
                                                                 : fixed_max;
      end
    end
    $display("MEASURE aes_ghash sustained records=%0d cycles=%0d records_per_cycle=%0.3f",
             run_records, run_last - run_first + 1,
             real'(run_records) / real'(run_last - run_first + 1));
    $display("MEASURE aes_ghash sustained plaintext_beats=%0d output_cycles=%0d", plain_in_run,
             run_plain_last - run_plain_first + 1);
    $display("MEASURE aes_ghash tag_to_verdict with E_K(J0) waiting min=%0d max=%0d", fixed_min,
             fixed_max);
  endtask

  initial begin
    string  outdir;
    longint limit;
    if (!$value$plusargs("outdir=%s", outdir)) $fatal(1, "no +outdir");
    read_vectors({outdir, "/vectors.txt"});
    build_schedule();
    blk_valid = 1'b0;
    blk = '0;
    desc = '0;
    key_request = '0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    foreach (slots[i]) begin
      @(posedge clk);
      #1;
      drive(i);
      if (cycle > Watchdog) $fatal(1, "watchdog");
    end
    @(posedge clk);
    #1;
    blk_valid = 1'b0;
    key_request = '0;
    limit = cycle + DrainCycles;
    while ((verdict_expected.size() != 0 || plain_expected.size() != 0) && cycle < limit) begin
      @(posedge clk);
    end
    repeat (40) @(posedge clk);
    if (verdict_expected.size() != 0 || plain_expected.size() != 0 || ekj0_expected.size() != 0) begin
      $error("outputs missing: %0d verdicts, %0d plaintext beats, %0d E_K(J0)",
             verdict_expected.size(), plain_expected.size(), ekj0_expected.size());
      errors++;
    end
    if (verdicts_checked + verdicts_dropped != tags_sent || fails_seen == 0 || resets == 0) begin
      $error("%0d verdicts and %0d lost to resets for %0d tags, %0d failures, %0d resets",
             verdicts_checked, verdicts_dropped, tags_sent, fails_seen, resets);
      errors++;
    end
    report();
    if (errors == 0) begin
      $display(
          "PASS tb_aes_ghash packets %0d verdicts %0d (%0d failed as expected, %0d lost to %0d resets) plaintext beats %0d E_K(J0) %0d",
          packets.size(), verdicts_checked, fails_seen, verdicts_dropped, resets, plain_checked,
          ekj0_checked);
    end else begin
      $display("FAIL tb_aes_ghash errors %0d", errors);
    end
    $finish;
  end

endmodule

// One parser with its MAC drivers, a verdict buffer credit model and checkers.
module rx_parse_harness #(
    parameter bfh_pkg::bfh_cfg_t Cfg        = bfh_pkg::BfhCfgEnc,
    parameter bfh_pkg::line_e    Line       = bfh_pkg::LINE_A,
    parameter bit                ReplyMerge = 1'b0,
    parameter string             Name       = "enc_a"
) (
    input  logic clk,
    output bit   done,
    output int   errors
);

  import bfh_pkg::*;

  localparam int unsigned CreditW = $clog2(Cfg.HoldBeats + 1);
  localparam int unsigned StarveCycles = 1500;
  // A frame's last beat is taken at the port only with the credits of its
  // text blocks, so its TAG follows within the record pipeline's cycles.
  localparam int unsigned TagLimit = 6;

  // DUT
  logic                             rst_n;
  logic          [       TimeW-1:0] time_now;
  logic          [       BeatW-1:0] tdata         [              2];
  logic          [       KeepW-1:0] tkeep         [              2];
  logic                             tlast         [              2];
  logic                             tuser         [              2];
  logic                             tvalid        [              2];
  logic                             tready        [              2];
  flow_entry_t                      flows         [Cfg.FlowEntries];
  logic          [Cfg.Channels-1:0] chan_enable;
  endpoint_t                        local_ep;
  logic                             key_req_valid;
  key_req_t                         key_req;
  logic                             blk_valid;
  line_blk_t                        blk;
  pkt_desc_t                        desc;
  logic          [     CreditW-1:0] credit_beats;
  logic                             credit_pkt;
  logic                             err_valid;
  line_err_evt_t                    err;

  bfh_rx_parse #(
      .Cfg       (Cfg),
      .Line      (Line),
      .ReplyMerge(ReplyMerge)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .time_i         (time_now),
      .line_tdata_i   (tdata[0]),
      .line_tkeep_i   (tkeep[0]),
      .line_tlast_i   (tlast[0]),
      .line_tuser_i   (tuser[0]),
      .line_tvalid_i  (tvalid[0]),
      .line_tready_o  (tready[0]),
      .reply_tdata_i  (tdata[1]),
      .reply_tkeep_i  (tkeep[1]),
      .reply_tlast_i  (tlast[1]),
      .reply_tuser_i  (tuser[1]),
      .reply_tvalid_i (tvalid[1]),
      .reply_tready_o (tready[1]),
      .flows_i        (flows),
      .chan_enable_i  (chan_enable),
      .local_ep_i     (local_ep),
      .key_req_valid_o(key_req_valid),
      .key_req_o      (key_req),
      .blk_valid_o    (blk_valid),
      .blk_o          (blk),
      .desc_o         (desc),
      .credit_beats_i (credit_beats),
      .credit_pkt_i   (credit_pkt),
      .err_valid_o    (err_valid),
      .err_o          (err)
  );

  // VECTORS
  typedef struct {
    int id;
    int src;
    int at;
    int gap;
    int first;    // index of its first beat
    int beats;
    int missing;  // blocks a failing frame did not complete, or -1
  } frame_t;

  typedef struct {
    byte          kind;
    int           id;
    logic [127:0] data;
    bit           check;
    bit           bad;
    int           line;
    int           chan;
    int           epoch;
    logic [63:0]  seq;
    int           count;
    int           tbytes;
  } exp_rec_t;

  typedef struct {
    int cause;
    int line;
  } exp_err_t;

  int               fd;
  string            text;
  string            tag;
  string            sec_name;
  int               sec_jitter;
  int               sec_credit;
  int               sec_measure;
  bit               at_end;
  frame_t           frames      [2]   [$];
  logic     [127:0] beat_data   [$];
  logic     [ 15:0] beat_keep   [$];
  bit               beat_last   [$];
  bit               beat_user   [$];
  exp_rec_t         exp_recs    [$];
  exp_err_t         exp_errs    [$];
  longint           first_time  [int];
  longint           last_cycle  [int];  // port handshake of each frame's last beat
  int               tag_frame;  // frame of the latest START

  function automatic bit read_line();
    text = "";
    if ($feof(fd)) return 0;
    return $fgets(text, fd) != 0;
  endfunction

  // Reads configuration lines up to the first section
  task automatic read_config();
    int idx, valid, chan, cfg_enc, cfg_merge, cfg_line;
    logic [31:0] group, mask, ip;
    logic [15:0] port;
    while (read_line()) begin
      void'($sscanf(text, "%s", tag));
      if (tag == "CFG") begin
        void'($sscanf(text, "CFG %d %d %d", cfg_enc, cfg_merge, cfg_line));
        if (cfg_enc != int'(Cfg.Encrypted) || cfg_merge != int'(ReplyMerge) ||
            cfg_line != int'(Line)) begin
          $error("%s: vector file is for another build", Name);
          errors++;
        end
      end else if (tag == "FLOW") begin
        void'($sscanf(text, "FLOW %d %d %h %h %d", idx, valid, group, port, chan));
        flows[idx].valid = valid[0];
        flows[idx].group = group;
        flows[idx].port = port;
        flows[idx].channel = ChanW'(chan);
      end else if (tag == "ENABLE") begin
        void'($sscanf(text, "ENABLE %h", mask));
        chan_enable = mask[Cfg.Channels-1:0];
      end else if (tag == "LOCAL") begin
        void'($sscanf(text, "LOCAL %h %h", ip, port));
        local_ep = '0;
        local_ep.ip = ip;
        local_ep.port = port;
        return;
      end
    end
  endtask

  // Reads one section; returns 0 at the end of the file
  task automatic read_section(output bit found);
    frame_t f;
    exp_rec_t r;
    exp_err_t e;
    logic [127:0] data;
    logic [15:0] keep;
    int last, user, check, bad;
    string hex;
    found = 0;
    beat_data.delete();
    beat_keep.delete();
    beat_last.delete();
    beat_user.delete();
    frames[0].delete();
    frames[1].delete();
    while (read_line()) begin
      void'($sscanf(text, "%s", tag));
      if (tag == "SEC") begin
        void'($sscanf(text, "SEC %s %d %d %d", sec_name, sec_jitter, sec_credit, sec_measure));
        found = 1;
      end else if (tag == "F") begin
        void'($sscanf(text, "F %d %d %d %d %d %d", f.id, f.src, f.at, f.gap, f.beats, f.missing));
        f.first = beat_data.size();
        frames[f.src].push_back(f);
      end else if (tag == "B") begin
        void'($sscanf(text, "B %h %h %d %d", data, keep, last, user));
        beat_data.push_back(data);
        beat_keep.push_back(keep);
        beat_last.push_back(last[0]);
        beat_user.push_back(user[0]);
      end else if (tag == "XS") begin
        r = '{default: 0};
        r.kind = "S";
        void'($sscanf(
            text,
            "XS %d %h %d %d %d %h %d %d",
            r.id,
            r.data,
            r.line,
            r.chan,
            r.epoch,
            r.seq,
            r.count,
            r.tbytes
        ));
        exp_recs.push_back(r);
      end else if (tag == "XT") begin
        r = '{default: 0};
        r.kind = "T";
        void'($sscanf(text, "XT %d %h", check, r.data));
        r.check = check[0];
        exp_recs.push_back(r);
      end else if (tag == "XG") begin
        r = '{default: 0};
        r.kind = "G";
        void'($sscanf(text, "XG %d %d %h", bad, check, r.data));
        r.bad   = bad[0];
        r.check = check[0];
        exp_recs.push_back(r);
      end else if (tag == "XE") begin
        void'($sscanf(text, "XE %d %d", e.cause, e.line));
        exp_errs.push_back(e);
      end else if (tag == "ENDSEC") begin
        return;
      end
    end
  endtask

  // CHECKS
  typedef struct {
    longint   cycle;
    key_req_t req;
  } key_seen_t;

  longint    cycle;
  longint    sec_cycle;
  key_seen_t key_seen                                         [$];
  longint    key_last_cycle;
  int        beats_out;  // TEXT records not yet credited back
  int        pkts_out;
  int        credit_owed_beats;
  int        credit_owed_pkts;
  int        stall_cycles;
  int        records_seen;
  int        errors_seen;
  longint    meas_first;
  longint    meas_last;
  int        meas_beats;
  longint    beat3_cycles                                     [$];
  longint    last_cycles                                      [$];
  longint key_lat_min, key_lat_max, tag_lat_min, tag_lat_max;

  function automatic void fail(string msg);
    $error("%s [%s] cycle %0d: %s", Name, sec_name, cycle, msg);
    errors++;
  endfunction

  function automatic void check_outputs();
    exp_rec_t r;
    exp_err_t e;
    key_seen_t k;
    longint lat;
    if (key_req_valid) begin
      k.cycle = cycle;
      k.req   = key_req;
      key_seen.push_back(k);
      if (Cfg.Encrypted == 0) fail("key request in the clear build");
      if (cycle - key_last_cycle < longint'(KeyReadGap))
        fail($sformatf("key request %0d cycles after the one before", cycle - key_last_cycle));
      key_last_cycle = cycle;
      if (sec_measure != 0 && beat3_cycles.size() != 0) begin
        lat = cycle - beat3_cycles.pop_front();
        if (lat < key_lat_min) key_lat_min = lat;
        if (lat > key_lat_max) key_lat_max = lat;
      end
    end
    if (blk_valid) begin
      records_seen++;
      if (exp_recs.size() == 0) begin
        fail($sformatf("unexpected record kind %0d", blk.kind));
        return;
      end
      r = exp_recs.pop_front();
      case (blk.kind)
        BLK_START: begin
          if (r.kind != "S") fail($sformatf("START where %c expected", r.kind));
          else begin
            pkts_out++;
            tag_frame = r.id;
            if (pkts_out > int'(Cfg.HoldPackets)) fail("START without a packet credit");
            if (blk.data !== r.data) fail($sformatf("AAD %h expected %h", blk.data, r.data));
            if (desc.line !== line_e'(r.line) || desc.channel !== ChanW'(r.chan) ||
                desc.epoch !== EpochW'(r.epoch) || desc.seq !== r.seq ||
                desc.msg_count !== MsgCntW'(r.count) || desc.text_bytes !== LenW'(r.tbytes))
              fail($sformatf(
                   "descriptor %p expected line %0d chan %0d epoch %0d seq %h count %0d bytes %0d",
                   desc,
                   r.line,
                   r.chan,
                   r.epoch,
                   r.seq,
                   r.count,
                   r.tbytes
                   ));
            if (!first_time.exists(r.id) || desc.time_stamp !== TimeW'(first_time[r.id]))
              fail($sformatf("time stamp %0d for frame %0d", desc.time_stamp, r.id));
            if (Cfg.Encrypted != 0) begin
              if (key_seen.size() == 0) fail("START without a key request");
              else begin
                k = key_seen.pop_front();
                if (k.cycle != cycle - KeyLatency) fail("key request not KeyLatency before START");
                if (k.req.channel !== ChanW'(r.chan) || k.req.epoch !== EpochW'(r.epoch))
                  fail("key request fields");
              end
            end
          end
        end
        BLK_TEXT: begin
          if (r.kind != "T") fail($sformatf("TEXT where %c expected", r.kind));
          else begin
            beats_out++;
            if (beats_out > int'(Cfg.HoldBeats)) fail("TEXT without a beat credit");
            if (r.check && blk.data !== r.data)
              fail($sformatf("TEXT %h expected %h", blk.data, r.data));
          end
        end
        BLK_TAG: begin
          if (r.kind != "G") fail($sformatf("TAG where %c expected", r.kind));
          else begin
            if (blk.bad !== r.bad) fail($sformatf("TAG bad %b expected %b", blk.bad, r.bad));
            // Reply frames hold line frames in the merge, and a cut frame
            // sends one filler block a cycle, so the limit holds only for
            // whole frames in sections without replies.
            if (!r.bad && (!ReplyMerge || frames[1].size() == 0) && last_cycle.exists(tag_frame))
            begin
              lat = cycle - last_cycle[tag_frame];
              if (lat > TagLimit)
                fail($sformatf("TAG %0d cycles after the last beat of frame %0d", lat, tag_frame));
            end
            if (r.check && !r.bad && blk.data !== r.data)
              fail($sformatf("TAG %h expected %h", blk.data, r.data));
            if (sec_measure != 0 && last_cycles.size() != 0) begin
              lat = cycle - last_cycles.pop_front();
              if (lat < tag_lat_min) tag_lat_min = lat;
              if (lat > tag_lat_max) tag_lat_max = lat;
            end
          end
        end
        default: fail("bad record kind");
      endcase
    end
    if (err_valid) begin
      errors_seen++;
      if (exp_errs.size() == 0) begin
        fail($sformatf("unexpected error event %b", err.inc));
      end else begin
        e = exp_errs.pop_front();
        if (err.inc !== LineErrors'(1) << e.cause || err.line !== line_e'(e.line))
          fail($sformatf(
               "error event %b line %0d expected cause %0d line %0d",
               err.inc,
               err.line,
               e.cause,
               e.line
               ));
      end
    end
  endfunction

  // PADDING BOUND
  // After the last beat of a failing frame, tready may stay low for its
  // missing blocks plus two cycles. Sections that hold credits back are
  // left out, because there the wait is the verdict buffer's.
  int pad_budget[2];
  int pad_low[2];
  int pad_id[2];
  int pad_checked;
  int pad_excess;  // most cycles of tready low beyond the missing blocks

  function automatic void watch_padding(int s);
    if (pad_budget[s] < 0) return;
    if (!tready[s]) begin
      pad_low[s]++;
      return;
    end
    if (sec_credit == 0) begin
      pad_checked++;
      if (pad_low[s] - pad_budget[s] > pad_excess) pad_excess = pad_low[s] - pad_budget[s];
      if (pad_low[s] > pad_budget[s] + 2)
        fail($sformatf(
             "tready low %0d cycles after failing frame %0d with %0d missing blocks",
             pad_low[s],
             pad_id[s],
             pad_budget[s]
             ));
    end
    pad_budget[s] = -1;
  endfunction

  // DRIVERS
  int cur_frame[2];
  int cur_beat[2];
  int wait_cycles[2];
  bit presenting[2];

  function automatic bit source_done(int s);
    return cur_frame[s] >= frames[s].size();
  endfunction

  // Decides the beat presented on source s in the coming cycle
  function automatic void drive_source(int s);
    frame_t f;
    int     b;
    if (presenting[s]) return;
    tvalid[s] = 1'b0;
    if (source_done(s)) return;
    f = frames[s][cur_frame[s]];
    if (cur_beat[s] == 0 && sec_cycle < f.at) return;
    if (wait_cycles[s] > 0) begin
      wait_cycles[s]--;
      return;
    end
    b = f.first + cur_beat[s];
    tdata[s] = beat_data[b];
    tkeep[s] = beat_keep[b];
    tlast[s] = beat_last[b];
    tuser[s] = beat_user[b];
    tvalid[s] = 1'b1;
    presenting[s] = 1'b1;
  endfunction

  function automatic void sample_source(int s);
    frame_t f;
    if (!(tvalid[s] && tready[s])) begin
      if (tvalid[s]) stall_cycles++;
      return;
    end
    f = frames[s][cur_frame[s]];
    presenting[s] = 1'b0;
    if (cur_beat[s] == 0) first_time[f.id] = time_now;
    if (sec_measure != 0) begin
      if (meas_beats == 0) meas_first = cycle;
      meas_last = cycle;
      meas_beats++;
      if (cur_beat[s] == 3) beat3_cycles.push_back(cycle);
    end
    cur_beat[s]++;
    if (cur_beat[s] == f.beats) begin
      last_cycle[f.id] = cycle;
      if (f.missing >= 0) begin
        pad_budget[s] = f.missing;
        pad_low[s] = 0;
        pad_id[s] = f.id;
      end
      if (sec_measure != 0) last_cycles.push_back(cycle);
      cur_beat[s] = 0;
      cur_frame[s]++;
      wait_cycles[s] = (sec_jitter != 0 && $urandom_range(3) == 0) ? $urandom_range(4) : 0;
    end else if (f.gap != 0) begin
      wait_cycles[s] = f.gap;
    end else begin
      wait_cycles[s] = (sec_jitter != 0 && $urandom_range(4) == 0) ? $urandom_range(2) : 0;
    end
  endfunction

  // Credits come back as the verdict buffer would return them
  function automatic void drive_credits();
    int give;
    credit_beats = '0;
    credit_pkt   = 1'b0;
    if (sec_credit == 2 && sec_cycle < StarveCycles) return;
    give = credit_owed_beats;
    if (sec_credit == 1) give = ($urandom_range(2) == 0) ? 0 : $urandom_range(credit_owed_beats);
    if (give > 0) begin
      credit_beats = CreditW'(give);
      credit_owed_beats -= give;
      beats_out -= give;
    end
    if (credit_owed_pkts > 0 && (sec_credit != 1 || $urandom_range(2) != 0)) begin
      credit_pkt = 1'b1;
      credit_owed_pkts--;
      pkts_out--;
    end
  endfunction

  // MAIN LOOP
  bit found;
  int sec_records;
  int sec_errors;
  int quiet;

  initial begin
    done = 0;
    errors = 0;
    cycle = 0;
    key_last_cycle = -1000;
    pad_checked = 0;
    pad_excess = -1000;
    sec_cycle = 0;
    sec_name = "reset";
    sec_measure = 0;
    sec_credit = 0;
    sec_jitter = 0;
    beats_out = 0;
    pkts_out = 0;
    credit_owed_beats = 0;
    credit_owed_pkts = 0;
    key_lat_min = 1000;
    key_lat_max = 0;
    tag_lat_min = 1000;
    tag_lat_max = 0;
    for (int s = 0; s < 2; s++) begin
      cur_frame[s] = 0;
      cur_beat[s] = 0;
      wait_cycles[s] = 0;
      presenting[s] = 0;
      pad_budget[s] = -1;
      tdata[s] = '1;
      tkeep[s] = '1;
      tlast[s] = 1'b0;
      tuser[s] = 1'b0;
      tvalid[s] = 1'b1;  // offered during reset, must not be taken
    end
    for (int i = 0; i < int'(Cfg.FlowEntries); i++) flows[i] = '0;
    chan_enable = '0;
    local_ep = '0;
    credit_beats = '0;
    credit_pkt = 1'b0;
    time_now = '0;
    rst_n = 1'b0;

    if (!$value$plusargs("outdir=%s", text)) text = ".";
    fd = $fopen({text, "/", Name, ".vec"}, "r");
    if (fd == 0) begin
      $error("%s: cannot open vectors", Name);
      errors++;
      done = 1;
    end else begin
      read_config();
    end

    // Reset: offered beats are refused
    repeat (6) begin
      @(posedge clk);
      if (tready[0] !== 1'b0 || tready[1] !== 1'b0) fail("tready high during reset");
      #1;
    end
    tvalid[0] = 1'b0;
    tvalid[1] = 1'b0;
    rst_n = 1'b1;
    @(posedge clk);
    if (tready[0] !== 1'b1) fail("line tready low in the first cycle after reset");
    if (ReplyMerge && tready[1] !== 1'b1) fail("reply tready low in the first cycle after reset");
    if (!ReplyMerge && tready[1] !== 1'b0) fail("reply tready high without the reply merge");
    #1;

    while (fd != 0) begin
      read_section(found);
      if (!found) break;
      for (int s = 0; s < 2; s++) begin
        cur_frame[s] = 0;
        cur_beat[s] = 0;
        wait_cycles[s] = 0;
        presenting[s] = 0;
      end
      sec_cycle = 0;
      stall_cycles = 0;
      sec_records = exp_recs.size();
      sec_errors = exp_errs.size();
      meas_beats = 0;
      beat3_cycles.delete();
      last_cycles.delete();
      quiet = 0;
      // Runs until every frame is in, every expectation is met, and the
      // outputs stay quiet for a while
      while (quiet < 40) begin
        for (int s = 0; s < 2; s++) drive_source(s);
        drive_credits();
        @(posedge clk);
        cycle++;
        sec_cycle++;
        for (int s = 0; s < 2; s++) begin
          watch_padding(s);
          sample_source(s);
        end
        check_outputs();
        if (blk_valid) credit_owed_beats += (blk.kind == BLK_TEXT);
        if (blk_valid) credit_owed_pkts += (blk.kind == BLK_START);
        if (source_done(
                0
            ) && source_done(
                1
            ) && exp_recs.size() == 0 && exp_errs.size() == 0 && !blk_valid && !err_valid)
          quiet++;
        else quiet = 0;
        if (sec_cycle > 200000) begin
          fail($sformatf(
               "section stuck, %0d records and %0d errors outstanding",
               exp_recs.size(),
               exp_errs.size()
               ));
          break;
        end
        #1;
        time_now = TimeW'(cycle);
      end
      if (sec_credit == 2 && stall_cycles == 0) fail("credits ran out but tready never fell");
      $display("%s section %s: %0d records and %0d error events checked, %0d stalled cycles", Name,
               sec_name, sec_records, sec_errors, stall_cycles);
      if (sec_measure != 0) begin
        $display("MEASURE rx_parse %s input rate %0d beats in %0d cycles = %0.3f beats per cycle",
                 Name, meas_beats, meas_last - meas_first + 1,
                 real'(meas_beats) / real'(meas_last - meas_first + 1));
        if (Cfg.Encrypted != 0)
          $display(
              "MEASURE rx_parse %s beat 3 handshake to key request %0d to %0d cycles",
              Name,
              key_lat_min,
              key_lat_max
          );
        $display("MEASURE rx_parse %s last beat handshake to TAG record %0d to %0d cycles", Name,
                 tag_lat_min, tag_lat_max);
        if (meas_beats != meas_last - meas_first + 1)
          fail("back-to-back frames not taken at one beat per cycle");
      end
    end
    $display(
        "MEASURE rx_parse %s padding: %0d failing frames, tready low at most %0d cycles beyond their missing blocks",
        Name, pad_checked, pad_excess);
    if (pad_checked == 0) fail("no failing frame with prompt credits");
    done = 1;
  end

endmodule

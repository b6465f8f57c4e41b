package tb_top_pkg;

  // FRAME CLASSES AND WIRE CONSTANTS
  localparam int ClsGood = 0;
  localparam int ClsAuthFail = 1;
  localparam int ClsMaybe = 2;
  localparam int ClsDrop = 3;

  localparam int LineA = 0;
  localparam int LineB = 1;
  localparam int LineR = 2;

  localparam int KindData = 0;
  localparam int KindLoss = 1;
  localparam int KindReset = 2;

  localparam int LineErrors = 15;
  localparam int LerrNoFlow = 3;
  localparam int LerrDisabled = 4;
  localparam int LerrFraming = 10;
  localparam int LerrReset = 13;
  localparam int LerrNotReply = 14;
  localparam int FifoBytes = 2048;
  localparam int VerdictMargin = 64;   // cycles allowed for a copy's verdict
  localparam int LossReport = 440;     // cycles to report a loss declaration
  localparam int MarkerQueue = 566;    // cycles more to queue its marker behind other releases
  localparam int ReleaseSpan = 260;    // cycles of the longest release
  localparam int HoldFirst = 5578;     // cycles a declaration is held for its channel's release
  localparam int HoldFurther = 970;    // and for each further copy that starts a release
  localparam int MarkerSlack = 64;     // free output cycles before a due loss marker leaves
  localparam int LatencyLimit = 24;
  localparam int PeerFillLimit = 8;
  localparam int ReorderCells = 2048;
  localparam int PressSlack = 160;     // cells the port-side count may lag the reorder buffer
  localparam int PressHold = 200;      // cycles a pressure span lasts past its last sighting
  localparam int MaxPacketCells = 23;
  localparam int CounterLag = 3;       // cycles a counter may lag the decision it counts
  localparam int MaxPrint = 40;

  // MODEL EVENTS, counted for the cover points
  localparam int EvHeartbeat = 0;       // heartbeat passed without a beat
  localparam int EvFillRelease = 1;     // delivered while the next sequence was held
  localparam int EvHeldAfterLoss = 2;   // data record right behind a loss marker
  localparam int EvFlushResync = 3;     // channel synchronised again after a flush
  localparam int ModelEvents = 4;
  int unsigned model_events[ModelEvents];

  typedef bit [71:0] key_t;

  function automatic key_t make_key(int ch, longint unsigned seq);
    return {ch[7:0], seq};
  endfunction

  function automatic longint signed sdiff(longint unsigned a, longint unsigned b);
    return longint'(a - b);
  endfunction

  // ONE COPY OF A PACKET ON A PORT
  class tb_frame;
    int unsigned id;
    int ch;
    longint unsigned seq;
    int session;
    int cls;
    int lerr;
    longint unsigned not_before;
    int nbytes;
    bit tuser;
    int pad_budget;
    logic [127:0] beats[$];
    int line;
    longint unsigned t_first;
    longint unsigned t_hdr;      // beat that completes the clear header
    longint unsigned t_last;
    bit live;
    bit late;
    bit pressed;                 // taken as either while the reorder buffer may be full

    function tb_frame clone();
      tb_frame f = new();
      f.id = id;
      f.ch = ch;
      f.seq = seq;
      f.session = session;
      f.cls = cls;
      f.lerr = lerr;
      f.not_before = not_before;
      f.nbytes = nbytes;
      f.tuser = tuser;
      f.pad_budget = pad_budget;
      f.beats = beats;
      f.line = line;
      return f;
    endfunction

    function int beat_bytes(int i);
      if (i < beats.size() - 1) return 16;
      return nbytes - 16 * (beats.size() - 1);
    endfunction
  endclass

`include "tb_key_model.svh"

  // EXPECTED PLAINTEXT OF ONE PACKET
  class tb_expect;
    int session;
    int nmsg;
    int len[$];
    int first_beat[$];
    logic [127:0] beats[$];
  endclass

  // WHAT THE MODEL KNOWS OF ONE (CHANNEL, SEQUENCE)
  class tb_info;
    tb_expect exp;
    tb_frame copies[$];
    bit delivered;
    bit lost;
    bit loss_exempt;
    bit nodeliver;
    int copies_due;      // good copies the scenario sends, for a flush
    bit invisible;
    longint unsigned out_time;
    longint unsigned win_last;   // last input beat of the copy that was delivered
    int win_line;
    longint unsigned win_first;
  endclass

  // ONE RECORD ON THE MESSAGE PORT, IN OUTPUT ORDER PER CHANNEL
  class tb_record;
    int kind;
    longint unsigned seq;
    longint unsigned last;
    int line;
    bit visible;
    longint unsigned out_time;
    longint unsigned left;         // last beat of the record
    int ch;
    bit released;                  // a marker, or a packet that waited for an earlier record
    longint unsigned ready;
    int frame_bytes;
    int beats;
    longint unsigned behind;       // a fill's own previous record left then, if after its arrival
  endclass

  // A LOSS MARKER OR AN OPEN GAP, judged against the loss bound
  class tb_loss_check;
    int ch;
    longint unsigned lo;
    longint unsigned hi;
    longint unsigned declared;     // the declaration was due by then
    longint unsigned seen;         // the marker left, or the gap was still open
    longint unsigned after;        // the channel's previous record had left
    tb_frame opener;
    bit open;
  endclass

  class tb_request;
    int ch;
    longint unsigned first;
    int count;
    longint unsigned t;
  endclass

  class tb_reset_mark;
    int ch;
    longint unsigned new_seq;
    longint unsigned old_next;
  endclass

  // REFERENCE MODEL AND SCOREBOARD
  class tb_model;
    longint knob[string];
    tb_info info[key_t];
    int errors;
    bit quiet;    // self-test: faults are planted, so they are only listed
    tb_key_model keys;
    bit live;
    longint unsigned now;

    bit synced[32];
    bit flushed[32];
    bit flushed_ever[32];
    bit flush_jump[32];          // a resynchronisation after the last flush is still allowed
    longint unsigned flush_times[32][$];
    longint unsigned reset_time;
    bit after_reset;
    longint unsigned next_seq[32];
    longint unsigned s0[32];
    int session[32];
    bit rec_open[32];
    longint unsigned rec_seq[32];
    int rec_idx[32];
    int rec_nmsg[32];
    int rec_line[32];
    longint unsigned rec_time[32];
    bit reset_pending[32];
    tb_record recs[32][$];

    // loss bound: copies that can open a gap, and the output's free cycles
    tb_frame openers[32][$];
    longint unsigned out_last[32];
    int unsigned free_count[$];
    longint unsigned free_base;
    tb_loss_check loss_checks[$];
    longint late_wait_max;
    longint late_margin_min;       // cycles from a loss marker to the end of its bound
    int late_markers;
    int late_queued;               // markers allowed the wait for other channels' releases
    int late_held;                 // declarations allowed the hold for their own channel
    int late_held_fills;           // fills allowed in such a hold
    longint unsigned release_out[32][$];   // first beats of released records, per channel
    longint unsigned release_ready[32];    // the latest copy time of its records so far
    int release_seen[32];
    int late_fills;

    // counts since the last block reset
    int delivered_total[32];
    int visible_line[32][3];
    int loss_markers[32];
    int reset_markers_by_line[3];
    int n_good[32];
    int n_maybe[32];
    int n_authfail[32];
    int lerr_count[3][LineErrors];
    int lerr_maybe[3][LineErrors];
    int good_replies;
    int maybe_replies;
    bit unlive_seen;
    int requests;
    longint unsigned last_request;
    bit any_request;
    tb_request reqs[$];
    tb_reset_mark resets[$];

    // message assembly
    logic [127:0] msg_beats[$];
    logic [15:0] msg_keep[$];
    logic [152:0] msg_user;
    longint unsigned msg_time;
    longint unsigned out_start[$];   // first and last beat of every message, in output order
    longint unsigned out_end[$];
    int out_ch[$];                   // its channel and record
    int out_rec[$];

    // measurements
    longint lat_min;
    longint lat_max;
    int lat_n;
    longint lat_net_min;           // latency less the cycles the limit does not count
    longint lat_net_max;
    string lat_net_worst;
    longint fill_net_excess;       // fill figure less the wait for the message in progress
    string fill_net_worst;
    // Figures of the measured channel per span of its sequences, set by the
    // knobs span_count and span_K_from and span_K_to (K from 0)
    longint span_lat_min[int];
    longint span_lat_max[int];
    int span_lat_n[int];
    longint span_fill_max[int];
    int span_fill_n[int];
    longint fill_min;
    longint fill_max;
    int fill_n;
    longint zfill_min;
    longint zfill_max;
    int zfill_n;
    longint retx_min;
    longint retx_max;
    int retx_n;
    string lat_worst;
    string fill_worst;
    longint lat_by_beats[int];     // fastest in-order latency per frame length in beats
    longint fill_excess;           // fill figure less the in-order latency of its length
    longint run_gap_max;           // idle cycles between records of a released run
    int run_n;
    string run_worst;
    longint after_fill_max;        // arrival to first beat, packets arriving after a fill
    int backlog_cells[key_t];      // cells of the backlog channel's packets not yet out
    int backlog_now;
    int backlog_peak;
    longint unsigned backlog_peak_at;
    longint unsigned backlog_left_at;  // first time below 16 cells after the peak

    // RESOURCE PRESSURE
    // With the knob pressure set, the cells of every packet whose first good
    // copy has arrived and that has not left the output bound the reorder
    // buffer's use from above. Spans in which that bound reaches LOW_WATER,
    // or in which the host saw GAP_FULL grow, may end a gap early, and spans
    // in which it nearly fills the buffer may drop a copy for want of cells.
    int occ_cells[key_t];
    int occ_now;
    int occ_peak;
    longint unsigned early_lo[$];      // a gap may have ended early in these spans
    longint unsigned early_hi[$];
    bit low_open;
    bit full_open;
    longint unsigned low_seen;
    longint unsigned full_seen;
    longint unsigned full_until;       // copies taken before then may be dropped
    int low_spans;
    int evict_spans;
    int full_spans;
    longint unsigned evictions_seen;
    longint unsigned drops_seen;
    longint unsigned poll_from;        // start of the host's last poll of the two counters
    longint unsigned poll_to;          // and its end
    bit polled;
    longint unsigned drop_lo[$];       // spans in which REORDER_FULL grew
    longint unsigned drop_hi[$];
    tb_frame pressed[$];
    tb_frame suspect_early[$];         // pressed copies that came before the winner
    tb_frame suspect_win[$];
    int press_copies;
    int press_restored;
    int press_losses;
    int occ_poll_max;                  // the bound's peak since the last poll
    int drops_below;                   // polls in which REORDER_FULL grew below the full mark
    int delivered_earlier;             // packets delivered in earlier lives of the block
    int copy_log;                      // file of every copy taken, with +copies

    function new();
      errors = 0;
      quiet = 0;
      live = 0;
      lat_n = 0;
      fill_n = 0;
      zfill_n = 0;
      run_n = 0;
      run_gap_max = 0;
      after_fill_max = 0;
      retx_n = 0;
      late_wait_max = 0;
      late_margin_min = 0;
      late_markers = 0;
      late_queued = 0;
      late_held = 0;
      late_held_fills = 0;
      late_fills = 0;
      keys = new();
      clear_state();
      copy_log = 0;
      if ($test$plusargs("copies")) begin
        string dir;
        if (!$value$plusargs("outdir=%s", dir)) dir = ".";
        copy_log = $fopen({dir, "/copies.txt"}, "w");
      end
    endfunction

    function void clear_state();
      for (int c = 0; c < 32; c++) begin
        synced[c] = 0;
        flushed[c] = 0;
        rec_open[c] = 0;
        reset_pending[c] = 0;
        delivered_total[c] = 0;
        loss_markers[c] = 0;
        n_good[c] = 0;
        n_maybe[c] = 0;
        n_authfail[c] = 0;
        for (int l = 0; l < 3; l++) visible_line[c][l] = 0;
        recs[c].delete();
        openers[c].delete();
        out_last[c] = 0;
        release_out[c].delete();
        release_ready[c] = 0;
        release_seen[c] = 0;
      end
      for (int l = 0; l < 3; l++) begin
        reset_markers_by_line[l] = 0;
        for (int k = 0; k < LineErrors; k++) begin
          lerr_count[l][k] = 0;
          lerr_maybe[l][k] = 0;
        end
      end
      good_replies = 0;
      maybe_replies = 0;
      requests = 0;
      any_request = 0;
      reqs.delete();
      resets.delete();
      msg_beats.delete();
      msg_keep.delete();
    endfunction

    function void error(string text);
      errors++;
      if (quiet) $display("expected error: %s", text);
      else if (errors <= MaxPrint) $error("model: %s", text);
      else if (errors == MaxPrint + 1) $error("model: further errors not printed");
    endfunction

    function longint k(string name, longint fallback = 0);
      if (knob.exists(name)) return knob[name];
      return fallback;
    endfunction

    function tb_info get(int ch, longint unsigned seq);
      key_t key = make_key(ch, seq);
      if (!info.exists(key)) info[key] = new();
      return info[key];
    endfunction

    function tb_info find(int ch, longint unsigned seq);
      key_t key = make_key(ch, seq);
      if (!info.exists(key)) return null;
      return info[key];
    endfunction

    // INPUT FILES
    function bit load_expect(string path);
      int fd;
      int n;
      string tag;
      int ch;
      longint unsigned seq;
      int sess;
      int nmsg;
      int len;
      logic [127:0] beat;
      tb_info inf;
      tb_expect e;
      fd = $fopen(path, "r");
      if (fd == 0) begin
        error($sformatf("cannot open %s", path));
        return 0;
      end
      forever begin
        n = $fscanf(fd, "%s", tag);
        if (n != 1) begin
          error($sformatf("%s: unexpected end", path));
          break;
        end
        if (tag == "E") break;
        if (tag != "P" || $fscanf(fd, "%d %h %d %d", ch, seq, sess, nmsg) != 4) begin
          error($sformatf("%s: bad record %s", path, tag));
          break;
        end
        e = new();
        e.session = sess;
        e.nmsg = nmsg;
        for (int m = 0; m < nmsg; m++) begin
          if ($fscanf(fd, "%s %d", tag, len) != 2 || tag != "M") begin
            error($sformatf("%s: bad message line", path));
            break;
          end
          e.len.push_back(len);
          e.first_beat.push_back(e.beats.size());
          for (int b = 0; b < (len + 15) / 16; b++) begin
            if ($fscanf(fd, "%h", beat) != 1) error($sformatf("%s: bad beat", path));
            e.beats.push_back(beat);
          end
        end
        inf = get(ch, seq);
        inf.exp = e;
      end
      $fclose(fd);
      return 1;
    endfunction

    // COPIES SEEN AT THE INPUT PORTS
    function void copy_accepted(tb_frame f);
      tb_info inf;
      bit is_live = f.live && live;
      f.live = is_live;
      keys.classify(f, f.t_last);
      if (copy_log != 0)
        $fdisplay(copy_log, "C %0d %0d %0d %0h %0d %0d %0d %0d %0d %0d %0d %0d", f.id, f.line, f.ch,
                  f.seq, f.cls, f.lerr, f.nbytes, f.t_first, f.t_hdr, f.t_last, is_live,
                  f.pad_budget);
      if (f.ch < 32) begin
        inf = get(f.ch, f.seq);
        inf.copies.push_back(f);
      end
      if (!is_live) begin
        if (after_reset && k("reset_maybe") != 0 && f.t_first >= reset_time) unlive_after_reset(f);
        else unlive_seen = 1;
        return;
      end
      if (f.ch < 32 && f.ch == k("backlog_ch", -1)) backlog_in(f.ch, f.seq, f.cls);
      if (f.ch < 32 && k("pressure") != 0) begin
        press_update();
        // A copy taken while the buffer may be full can be dropped for want of cells.
        if (f.cls == ClsGood && (full_open || now <= full_until)) begin
          f.cls = ClsMaybe;
          f.pressed = 1;
          pressed.push_back(f);
          press_copies++;
        end
        occ_in(f);
      end
      if (f.ch < 32 && f.cls == ClsGood && f.line != LineR) openers[f.ch].push_back(f);
      if (f.ch < 32) begin
        if (f.cls == ClsGood) n_good[f.ch]++;
        if (f.cls == ClsMaybe) n_maybe[f.ch]++;
        if (f.cls == ClsAuthFail) n_authfail[f.ch]++;
      end
      if (f.line == LineR && f.cls == ClsGood) good_replies++;
      if (f.line == LineR && f.cls == ClsMaybe) maybe_replies++;
      if (f.lerr >= 0 && f.lerr < LineErrors) begin
        if (f.cls == ClsMaybe) lerr_maybe[f.line][f.lerr]++;
        else lerr_count[f.line][f.lerr]++;
      end
    endfunction

    // Frames taken after a block reset and before the host has configured the
    // block again are mostly dropped before sequencing. Each may count in NO_FLOW
    // or DISABLED or in its own receive error, or pass once the channel is
    // enabled, so each is allowed in those counters and in its channel's.
    function void unlive_after_reset(tb_frame f);
      // A reply-port frame taken before LOCAL_IP and LOCAL_PORT are written again
      // is not a reply and counts in line R's NOT_REPLY.
      lerr_maybe[f.line][LerrNoFlow]++;
      lerr_maybe[f.line][LerrDisabled]++;
      if (f.line == LineR) lerr_maybe[LineR][LerrNotReply]++;
      if (f.lerr >= 0 && f.lerr < LineErrors) lerr_maybe[f.line][f.lerr]++;
      if (f.ch < 32 && f.cls != ClsDrop) n_maybe[f.ch]++;
      if (f.line == LineR && f.cls != ClsDrop) maybe_replies++;
    endfunction

    // BLOCK RESET: the new life starts from nothing
    function void dut_reset();
      tb_info inf;
      for (int c = 0; c < 32; c++) open_gap_check(c);
      judge_losses("at the block reset");
      // Copies from before the reset can neither be delivered nor fill a gap.
      foreach (info[key]) begin
        inf = info[key];
        inf.delivered = 0;
        inf.lost = 0;
        inf.invisible = 0;
        foreach (inf.copies[i]) inf.copies[i].live = 0;
        inf.copies.delete();
      end
      for (int c = 0; c < 32; c++) begin
        flushed_ever[c] = 0;
        flush_jump[c] = 0;
        flush_times[c].delete();
        delivered_earlier += delivered_total[c];
      end
      occ_cells.delete();
      occ_now = 0;
      resolve_pressed(0);
      evictions_seen = 0;
      drops_seen = 0;
      polled = 0;
      clear_state();
      keys.reset(now);
      live = 0;
      after_reset = 1;
      reset_time = now;
    endfunction

    function void flush(int ch);
      tb_info inf;
      longint unsigned margin = 200;
      // Held packets accepted well before the flush must never appear. A copy
      // close to the flush may resynchronise the channel, so it is released.
      // So may a copy that the scenario sends and that has not arrived well before.
      foreach (info[key]) begin
        int early = 0;
        if (key[71:64] != ch) continue;
        inf = info[key];
        if (!inf.nodeliver) continue;
        foreach (inf.copies[i]) begin
          if (inf.copies[i].t_last + margin > now) inf.nodeliver = 0;
          else if (inf.copies[i].cls == ClsGood && inf.copies[i].live &&
                   inf.copies[i].line != LineR)
            early++;
        end
        if (early < inf.copies_due) inf.nodeliver = 0;
      end
      flush_times[ch].push_back(now);
      // A packet already leaving when the flush is written is delivered whole.
      flushed[ch] = 1;
      flushed_ever[ch] = 1;
      flush_jump[ch] = 1;
      openers[ch].delete();
      occ_drop(ch, -1);
    endfunction

    // The cells of a packet: one per 64 bytes of text, and one for a heartbeat
    function int cells_of(tb_info inf);
      int text = 0;
      foreach (inf.exp.len[m]) text += inf.exp.len[m] + 2;
      return text == 0 ? 1 : (text + 63) / 64;
    endfunction

    function void occ_in(tb_frame f);
      key_t key = make_key(f.ch, f.seq);
      tb_info inf = find(f.ch, f.seq);
      if (k("pressure") == 0 || (f.cls != ClsGood && f.cls != ClsMaybe) || inf == null ||
          inf.exp == null || inf.delivered || inf.lost || occ_cells.exists(key))
        return;
      if (synced[f.ch] && !flushed[f.ch] && f.session < session[f.ch]) return;
      occ_cells[key] = cells_of(inf);
      occ_now += occ_cells[key];
      if (occ_now > occ_peak) occ_peak = occ_now;
      if (occ_now > occ_poll_max) occ_poll_max = occ_now;
      press_update();
    endfunction

    function void occ_out(key_t key);
      if (!occ_cells.exists(key)) return;
      occ_now -= occ_cells[key];
      occ_cells.delete(key);
    endfunction

    // Every packet of a channel (sess -1), or those of sessions before sess
    function void occ_drop(int ch, int sess);
      key_t key;
      if (!occ_cells.first(key)) return;
      do begin
        tb_info inf = find(key[71:64], key[63:0]);
        if (key[71:64] == ch && (sess < 0 || inf.exp.session < sess)) begin
          occ_now -= occ_cells[key];
          occ_cells.delete(key);
        end
      end while (occ_cells.next(key));
    endfunction

    function void press_update();
      longint low_mark = ReorderCells - k("low_water", 64) - PressSlack;
      longint full_mark = ReorderCells - MaxPacketCells - PressSlack;
      if (k("pressure") == 0) return;
      if (occ_now >= low_mark) begin
        if (!low_open && copy_log != 0) $fdisplay(copy_log, "P %0d low %0d", now, occ_now);
        if (!low_open) begin
          early_lo.push_back(now);
          early_hi.push_back(Never);
          low_spans++;
        end
        low_open = 1;
        low_seen = now;
      end else if (low_open && now > low_seen + PressHold) begin
        if (copy_log != 0) $fdisplay(copy_log, "P %0d low_end %0d", now, occ_now);
        low_open = 0;
        foreach (early_hi[i]) if (early_hi[i] == Never) early_hi[i] = now;
      end
      if (occ_now >= full_mark) begin
        if (!full_open && copy_log != 0) $fdisplay(copy_log, "P %0d full %0d", now, occ_now);
        if (!full_open) full_spans++;
        full_open = 1;
        full_seen = now;
        full_until = now + PressHold;
      end else if (full_open && now > full_seen + PressHold) begin
        if (copy_log != 0) $fdisplay(copy_log, "P %0d full_end %0d", now, occ_now);
        full_open = 0;
      end
    endfunction

    // GAP_FULL and REORDER_FULL as the host polled them in this life of the block
    // A poll's span runs from the start of the previous poll to the end of
    // this one, so an event during the reads falls in both.
    function void note_polls(longint unsigned evictions, longint unsigned drops,
                             longint unsigned t_start, longint unsigned t_end);
      longint unsigned from = polled ? poll_from : reset_time;
      if (evictions > evictions_seen) begin
        early_lo.push_back(from - CounterLag);
        early_hi.push_back(t_end);
        evict_spans++;
      end
      if (drops > drops_seen) begin
        drop_lo.push_back(from);
        drop_hi.push_back(t_end);
        if (occ_poll_max < ReorderCells - MaxPacketCells) drops_below++;
      end
      occ_poll_max = occ_now;
      if (copy_log != 0)
        $fdisplay(copy_log, "G %0d %0d %0d %0d %0d", t_start, t_end, evictions, drops, occ_now);
      evictions_seen = evictions;
      drops_seen = drops;
      poll_from = t_start;
      poll_to = t_end;
      polled = 1;
    endfunction

    function bit in_drop_span(tb_frame f);
      foreach (drop_lo[j])
        if (drop_lo[j] <= f.t_last + VerdictMargin + CounterLag && drop_hi[j] >= f.t_last)
          return 1;
      return 0;
    endfunction

    // The port-side bound can miss a full buffer, so any good copy whose
    // decision fell in a span in which REORDER_FULL grew may have been
    // dropped, and is taken as either. A pressed copy whose decision fell in
    // polled spans in which REORDER_FULL did not grow was not dropped, so it
    // is good after all. Counts move with them, and a later copy that won
    // over a copy that is still good is an error.
    function void resolve_pressed(bit count);
      foreach (info[key]) begin
        tb_info inf = info[key];
        foreach (inf.copies[i]) begin
          tb_frame f = inf.copies[i];
          if (f.cls != ClsGood || f.ch >= 32 || !in_drop_span(f)) continue;
          f.cls = ClsMaybe;
          f.pressed = 1;
          press_copies++;
          if (count && f.live) begin
            n_good[f.ch]--;
            n_maybe[f.ch]++;
            if (f.line == LineR) begin
              good_replies--;
              maybe_replies++;
            end
          end
        end
      end
      foreach (pressed[i]) begin
        tb_frame f = pressed[i];
        bit dropped = !polled || f.t_last + VerdictMargin + CounterLag > poll_to ||
                      in_drop_span(f);
        if (dropped || f.cls != ClsMaybe) continue;
        f.cls = ClsGood;
        press_restored++;
        if (count && f.live) begin
          n_maybe[f.ch]--;
          n_good[f.ch]++;
          if (f.line == LineR) begin
            maybe_replies--;
            good_replies++;
          end
        end
      end
      pressed.delete();
      foreach (suspect_early[i]) begin
        tb_frame f = suspect_early[i];
        if (f.cls == ClsGood && !in_drop_span(f))
          error($sformatf("ch %0d seq %0d: line %0d won, line %0d copy was %0d cycles earlier",
                          f.ch, f.seq, suspect_win[i].line, f.line,
                          suspect_win[i].t_last - f.t_last));
      end
      suspect_early.delete();
      suspect_win.delete();
    endfunction

    function bit early_end_between(longint unsigned t0, longint unsigned t1);
      foreach (early_lo[i]) if (early_lo[i] <= t1 && early_hi[i] >= t0) return 1;
      return 0;
    endfunction

    // BACKLOG OF ONE CHANNEL
    // The cells of packets whose first good copy has arrived and that have not
    // left the output, one per 64 bytes of text and at least one. This bounds
    // the channel's reorder occupancy from the ports.
    function void backlog_in(int ch, longint unsigned seq, int cls);
      key_t key = make_key(ch, seq);
      tb_info inf = find(ch, seq);
      int text = 0;
      if (cls != ClsGood || inf == null || inf.exp == null || inf.delivered || inf.lost ||
          backlog_cells.exists(key))
        return;
      foreach (inf.exp.len[m]) text += inf.exp.len[m] + 2;
      backlog_cells[key] = text == 0 ? 1 : (text + 63) / 64;
      backlog_now += backlog_cells[key];
      if (backlog_now > backlog_peak) begin
        backlog_peak = backlog_now;
        backlog_peak_at = now;
      end
    endfunction

    function void backlog_out(key_t key);
      occ_out(key);
      if (!backlog_cells.exists(key)) return;
      backlog_now -= backlog_cells[key];
      backlog_cells.delete(key);
      if (backlog_now < 16 && backlog_left_at <= backlog_peak_at) backlog_left_at = now;
    endfunction

    // OUTPUT BEATS
    function void on_beat(logic [127:0] data, logic [15:0] keep, logic last,
                          logic [152:0] user, longint unsigned t);
      if (msg_beats.size() == 0) begin
        msg_user = user;
        msg_time = t;
      end else if (user !== msg_user) begin
        error($sformatf("msg_tuser changed inside a message: %h then %h", msg_user, user));
      end
      msg_beats.push_back(data);
      msg_keep.push_back(keep);
      if (msg_beats.size() > 100) begin
        error("message longer than 100 beats without tlast");
        msg_beats.delete();
        msg_keep.delete();
      end
      if (last) begin
        on_message();
        msg_beats.delete();
        msg_keep.delete();
      end
    endfunction

    function void on_message();
      int kind = msg_user[152:151];
      int line = msg_user[150:149];
      int ch = msg_user[148:144];
      longint unsigned seq = msg_user[143:80];
      int idx = msg_user[79:64];
      longint unsigned ts = msg_user[63:0];
      if (line > 2) error($sformatf("ch %0d seq %0d: line field %0d", ch, seq, line));
      case (kind)
        KindData: on_data(ch, seq, idx, line, ts);
        KindLoss, KindReset: on_marker(kind, ch, seq, idx, line, ts);
        default: error($sformatf("ch %0d: record kind %0d", ch, kind));
      endcase
      out_last[ch] = now;
      note_releases(ch);
      out_start.push_back(msg_time);
      out_end.push_back(now);
      out_ch.push_back(ch);
      out_rec.push_back(recs[ch].size() - 1);
    endfunction

    // A record leaves as part of a release when it is a marker, or a packet
    // whose copy came before that of an earlier record of its channel. Only
    // records with a beat are listed, so each channel's list is in output order.
    function void note_releases(int ch);
      for (int i = release_seen[ch]; i < recs[ch].size(); i++) begin
        tb_record r = recs[ch][i];
        if (r.visible && (r.kind != KindData || (i > 0 && r.ready < release_ready[ch])))
          release_out[ch].push_back(r.out_time);
        if (i == 0 || r.ready > release_ready[ch]) release_ready[ch] = r.ready;
      end
      release_seen[ch] = recs[ch].size();
    endfunction

    // Heartbeats produce no beat, so a run of them is skipped here once each
    // is known to have had a copy that could pass.
    function void skip_invisible(int ch, longint unsigned upto);
      tb_info inf;
      tb_record r;
      int steps = 0;
      while (next_seq[ch] != upto && steps < 100000) begin
        inf = find(ch, next_seq[ch]);
        if (inf == null || inf.exp == null || inf.exp.nmsg != 0 || inf.delivered ||
            inf.lost || !has_copy(inf, 1)) break;
        inf.delivered = 1;
        backlog_out(make_key(ch, next_seq[ch]));
        inf.invisible = 1;
        model_events[EvHeartbeat]++;
        inf.out_time = now;
        delivered_total[ch]++;
        r = new();
        r.kind = KindData;
        r.seq = next_seq[ch];
        r.visible = 0;
        r.ready = earliest_good(inf);
        r.out_time = r.ready;
        r.left = r.ready;
        r.frame_bytes = inf.copies.size() != 0 ? inf.copies[0].nbytes : 0;
        r.line = -1;
        recs[ch].push_back(r);
        if (reset_pending[ch]) reset_by_heartbeat(ch, inf);
        next_seq[ch]++;
        steps++;
      end
    endfunction

    // A heartbeat can be the new session's first packet. Its earliest copy's
    // line counts the reset.
    function void reset_by_heartbeat(int ch, tb_info inf);
      longint unsigned best = '1;
      int line = -1;
      foreach (inf.copies[i]) begin
        if ((inf.copies[i].cls == ClsGood || inf.copies[i].cls == ClsMaybe) &&
            inf.copies[i].live && inf.copies[i].line != LineR && inf.copies[i].t_last < best) begin
          best = inf.copies[i].t_last;
          line = inf.copies[i].line;
        end
      end
      reset_pending[ch] = 0;
      session[ch] = inf.exp.session;
      s0[ch] = next_seq[ch];
      if (line >= 0) reset_markers_by_line[line]++;
      for (int i = openers[ch].size() - 1; i >= 0; i--)
        if (openers[ch][i].session != session[ch]) openers[ch].delete(i);
    endfunction

    // A heartbeat that arrived ahead of the first visible packet synchronised
    // the channel without a beat, so it is counted as delivered.
    // The channel synchronised on its earliest copy, so the heartbeats between
    // that copy's sequence and the first visible packet were all delivered,
    // whichever order they arrived in.
    function void sync_heartbeats(int ch, longint unsigned seq, tb_info first);
      tb_info inf;
      longint unsigned earliest = earliest_good(first);
      longint unsigned s = seq - 1;
      int below = 0;
      int count = 0;
      for (int steps = 0; steps < 1000; steps++) begin
        inf = find(ch, s);
        if (inf == null || inf.exp == null || inf.exp.nmsg != 0 || inf.delivered ||
            !has_copy(inf, 1))
          break;
        below++;
        if (earliest_good(inf) < earliest) begin
          earliest = earliest_good(inf);
          count = below;
        end
        s--;
      end
      s = seq - 1;
      for (int i = 0; i < count; i++) begin
        inf = find(ch, s);
        inf.delivered = 1;
        backlog_out(make_key(ch, s));
        inf.invisible = 1;
        model_events[EvHeartbeat]++;
        inf.out_time = now;
        delivered_total[ch]++;
        s0[ch] = s;
        s--;
      end
    endfunction

    // A marker can be a channel's first visible record when a heartbeat just
    // below it synchronised the channel.
    function void sync_on_heartbeat(int ch, longint unsigned seq);
      tb_info inf = find(ch, seq - 1);
      if (inf == null || inf.exp == null || inf.exp.nmsg != 0 || inf.delivered ||
          !has_copy(inf, 1))
        return;
      if (flushed[ch]) model_events[EvFlushResync]++;
      synced[ch] = 1;
      flushed[ch] = 0;
      next_seq[ch] = seq;
      s0[ch] = seq;
      session[ch] = inf.exp.session;
      sync_heartbeats_before(ch, seq, now);
    endfunction

    function void sync_heartbeats_before(int ch, longint unsigned seq,
                                         longint unsigned first_arrival);
      tb_info inf;
      longint unsigned s = seq - 1;
      for (int steps = 0; steps < 1000; steps++) begin
        inf = find(ch, s);
        if (inf == null || inf.exp == null || inf.exp.nmsg != 0 || inf.delivered ||
            earliest_good(inf) >= first_arrival)
          break;
        inf.delivered = 1;
        backlog_out(make_key(ch, s));
        inf.invisible = 1;
        model_events[EvHeartbeat]++;
        inf.out_time = now;
        delivered_total[ch]++;
        s0[ch] = s;
        s--;
      end
    endfunction

    // A copy of the next sequence that could pass arrived ahead of this one.
    function bit held_above(int ch, longint unsigned seq, longint unsigned t_last);
      tb_info above = find(ch, seq + 1);
      if (above == null) return 0;
      foreach (above.copies[i]) begin
        if ((above.copies[i].cls == ClsGood || above.copies[i].cls == ClsMaybe) &&
            above.copies[i].live && above.copies[i].t_last < t_last)
          return 1;
      end
      return 0;
    endfunction

    // Copies taken while the host configured the block after a reset are
    // left out, because the block drops nearly all of them.
    function bit has_copy(tb_info inf, bit maybe_too);
      foreach (inf.copies[i]) begin
        if (!inf.copies[i].live) continue;
        if (inf.copies[i].cls == ClsGood) return 1;
        if (maybe_too && inf.copies[i].cls == ClsMaybe) return 1;
      end
      return 0;
    endfunction

    function longint unsigned earliest_good(tb_info inf);
      longint unsigned best = '1;
      foreach (inf.copies[i]) begin
        if ((inf.copies[i].cls == ClsGood || inf.copies[i].cls == ClsMaybe) &&
            inf.copies[i].live && inf.copies[i].t_last < best)
          best = inf.copies[i].t_last;
      end
      return best;
    endfunction

    // Records released before a flush still leave after it, in order, and
    // the channel synchronises again only at a packet decided after the flush.
    function bit released_before_flush(int ch, longint unsigned seq, int line,
                                       longint unsigned ts);
      tb_info inf = find(ch, seq);
      if (inf == null || seq != next_seq[ch] || flush_times[ch].size() == 0) return 0;
      foreach (inf.copies[i]) begin
        if (inf.copies[i].line == line && inf.copies[i].t_first == ts &&
            inf.copies[i].t_last + VerdictMargin < flush_times[ch][$])
          return 1;
      end
      return 0;
    endfunction

    function void on_data(int ch, longint unsigned seq, int idx, int line,
                          longint unsigned ts);
      tb_info inf;
      tb_frame win;
      tb_record r;
      bit again;
      if (rec_open[ch]) begin
        if (seq != rec_seq[ch] || idx != rec_idx[ch]) begin
          error($sformatf("ch %0d: message seq %0d index %0d inside record seq %0d at index %0d",
                          ch, seq, idx, rec_seq[ch], rec_idx[ch]));
          rec_open[ch] = 0;
          return;
        end
        if (line != rec_line[ch] || ts != rec_time[ch])
          error($sformatf("ch %0d seq %0d: line or arrival time changed within the packet",
                          ch, seq));
        inf = find(ch, seq);
        check_message(ch, seq, inf.exp, idx);
        recs[ch][recs[ch].size() - 1].left = now;
        rec_idx[ch]++;
        if (rec_idx[ch] == rec_nmsg[ch]) rec_open[ch] = 0;
        return;
      end

      // NEW PACKET: order, origin and winner
      if (idx != 0) error($sformatf("ch %0d seq %0d: packet starts at message index %0d",
                                    ch, seq, idx));
      inf = find(ch, seq);
      if (inf == null || inf.exp == null) begin
        error($sformatf("ch %0d seq %0d: delivered but never published", ch, seq));
        return;
      end
      // A flush ends the exactly-once guarantee of the session before it, so
      // another copy of a sequence decided before the last flush may
      // synchronise the channel again and leave a second time.
      again = flush_times[ch].size() != 0 &&
              ((inf.delivered && inf.win_last <= flush_times[ch][$] + VerdictMargin &&
                (inf.win_line != line || inf.win_first != ts)) ||
               (inf.lost && inf.out_time <= flush_times[ch][$]));
      if (again) begin
        inf.delivered = 0;
        inf.lost = 0;
      end
      if (inf.delivered) error($sformatf("ch %0d seq %0d: delivered twice", ch, seq));
      if (inf.lost) error($sformatf("ch %0d seq %0d: delivered after its loss marker", ch, seq));
      if (inf.nodeliver) error($sformatf("ch %0d seq %0d: held packet delivered after a flush",
                                         ch, seq));
      if (!synced[ch] || again ||
          (flushed[ch] && !released_before_flush(ch, seq, line, ts))) begin
        if (flushed[ch] || again) model_events[EvFlushResync]++;
        if (synced[ch] && !again && sdiff(seq, next_seq[ch]) < 0)
          error($sformatf("ch %0d seq %0d: below %0d after a flush", ch, seq, next_seq[ch]));
        synced[ch] = 1;
        flushed[ch] = 0;
        next_seq[ch] = seq;
        s0[ch] = seq;
        session[ch] = inf.exp.session;
        sync_heartbeats(ch, seq, inf);
      end else begin
        skip_invisible(ch, seq);
        if (reset_pending[ch] && seq != next_seq[ch])
          error($sformatf("ch %0d: reset marker to %0d followed by seq %0d", ch,
                          next_seq[ch], seq));
        // Which record after a flush is the first one decided after it can be
        // told only within the verdict margin, so one jump to a packet whose
        // copy came after the flush is taken as the channel's new start.
        if (seq != next_seq[ch] && flush_jump[ch] && copy_after_flush(ch, inf, line, ts)) begin
          flush_jump[ch] = 0;
          model_events[EvFlushResync]++;
          next_seq[ch] = seq;
          s0[ch] = seq;
          session[ch] = inf.exp.session;
        end
        if (seq != next_seq[ch]) begin
          error($sformatf("ch %0d: seq %0d delivered where %0d was next (%s)", ch, seq,
                          next_seq[ch], sdiff(seq, next_seq[ch]) < 0 ? "out of order" :
                          "gap without loss marker"));
          if (sdiff(seq, next_seq[ch]) < 0) return;
        end
      end
      if (reset_pending[ch]) begin
        reset_pending[ch] = 0;
        session[ch] = inf.exp.session;
        s0[ch] = seq;
        if (line <= 2) reset_markers_by_line[line]++;
        for (int i = openers[ch].size() - 1; i >= 0; i--)
          if (openers[ch][i].session != session[ch]) openers[ch].delete(i);
      end
      prune_openers(ch, seq, inf.exp.session);
      win = null;
      foreach (inf.copies[i]) begin
        if (inf.copies[i].line == line && inf.copies[i].t_first == ts) win = inf.copies[i];
      end
      if (win == null) begin
        error($sformatf("ch %0d seq %0d: no copy on line %0d accepted at time %0d", ch, seq,
                        line, ts));
      end else if (win.cls != ClsGood && win.cls != ClsMaybe) begin
        error($sformatf("ch %0d seq %0d: delivered from line %0d copy that fails (class %0d)",
                        ch, seq, line, win.cls));
      end else if (k("winner_tol", 12) >= 0) begin
        foreach (inf.copies[i]) begin
          if (inf.copies[i].cls == ClsGood && inf.copies[i].live &&
              inf.copies[i].line != LineR && inf.copies[i] != win &&
              !flushed_between(ch, inf.copies[i].t_last, now) &&
              inf.copies[i].t_last + k("winner_tol", 12) < win.t_last) begin
            if (k("pressure") != 0) begin
              suspect_early.push_back(inf.copies[i]);
              suspect_win.push_back(win);
            end else begin
              error($sformatf("ch %0d seq %0d: line %0d won, line %0d copy was %0d cycles earlier",
                              ch, seq, line, inf.copies[i].line,
                              win.t_last - inf.copies[i].t_last));
            end
          end
          if (inf.copies[i].pressed && inf.copies[i].cls == ClsMaybe && inf.copies[i].live &&
              inf.copies[i].line != LineR && inf.copies[i] != win &&
              !flushed_between(ch, inf.copies[i].t_last, now) &&
              inf.copies[i].t_last + k("winner_tol", 12) < win.t_last) begin
            suspect_early.push_back(inf.copies[i]);
            suspect_win.push_back(win);
          end
        end
      end
      if (win != null) late_fill_check(ch, seq, inf.exp.session, win);
      if (inf.exp.nmsg == 0) begin
        error($sformatf("ch %0d seq %0d: heartbeat produced a message", ch, seq));
        return;
      end
      if (recs[ch].size() != 0 && recs[ch][$].kind == KindLoss)
        model_events[EvHeldAfterLoss]++;
      if (win != null && held_above(ch, seq, win.t_last)) model_events[EvFillRelease]++;
      inf.delivered = 1;
      inf.win_last = (win != null) ? win.t_last : now;
      inf.win_line = line;
      inf.win_first = ts;
      backlog_out(make_key(ch, seq));
      inf.out_time = now;
      delivered_total[ch]++;
      if (line <= 2) visible_line[ch][line]++;
      next_seq[ch] = seq + 1;
      r = new();
      r.kind = KindData;
      r.seq = seq;
      r.line = line;
      r.visible = 1;
      r.out_time = msg_time;
      r.left = now;
      r.ready = (win != null) ? win.t_last : now;
      r.frame_bytes = (win != null) ? win.nbytes : 0;
      r.beats = inf.exp.beats.size();
      recs[ch].push_back(r);
      rec_open[ch] = inf.exp.nmsg > 1;
      rec_seq[ch] = seq;
      rec_idx[ch] = 1;
      rec_nmsg[ch] = inf.exp.nmsg;
      rec_line[ch] = line;
      rec_time[ch] = ts;
      check_message(ch, seq, inf.exp, 0);
    endfunction

    function void check_message(int ch, longint unsigned seq, tb_expect e, int idx);
      int len;
      int nbeats;
      int rem;
      logic [15:0] want_keep;
      logic [127:0] want;
      logic [127:0] mask;
      if (idx >= e.nmsg) begin
        error($sformatf("ch %0d seq %0d: message index %0d of %0d", ch, seq, idx, e.nmsg));
        return;
      end
      len = e.len[idx];
      nbeats = (len + 15) / 16;
      if (msg_beats.size() != nbeats) begin
        error($sformatf("ch %0d seq %0d msg %0d: %0d beats, expected %0d for %0d bytes", ch, seq,
                        idx, msg_beats.size(), nbeats, len));
        return;
      end
      for (int b = 0; b < nbeats; b++) begin
        rem = (b == nbeats - 1) ? len - 16 * b : 16;
        want_keep = (rem == 16) ? 16'hFFFF : ((16'h1 << rem) - 16'h1);
        mask = '0;
        for (int i = 0; i < rem; i++) mask[8*i+:8] = 8'hFF;
        want = e.beats[e.first_beat[idx] + b];
        if (msg_keep[b] !== want_keep)
          error($sformatf("ch %0d seq %0d msg %0d beat %0d: tkeep %h expected %h", ch, seq, idx,
                          b, msg_keep[b], want_keep));
        if ((msg_beats[b] & mask) !== (want & mask))
          error($sformatf("ch %0d seq %0d msg %0d beat %0d: data %h expected %h", ch, seq, idx,
                          b, msg_beats[b] & mask, want & mask));
      end
    endfunction

    function void on_marker(int kind, int ch, longint unsigned seq, int idx, int line,
                            longint unsigned ts);
      longint unsigned lo = msg_beats[0][63:0];
      longint unsigned hi = msg_beats[0][127:64];
      string name = (kind == KindLoss) ? "loss" : "reset";
      tb_info inf;
      tb_record r;
      if (msg_beats.size() != 1 || msg_keep[0] !== 16'hFFFF)
        error($sformatf("ch %0d: %s marker of %0d beats, keep %h", ch, name, msg_beats.size(),
                        msg_keep[0]));
      if (seq != lo || idx != 0 || line != 0 || ts != 0)
        error($sformatf("ch %0d: %s marker sideband seq %0d idx %0d line %0d time %0d", ch, name,
                        seq, idx, line, ts));
      if (rec_open[ch]) begin
        error($sformatf("ch %0d: %s marker inside packet %0d", ch, name, rec_seq[ch]));
        rec_open[ch] = 0;
      end
      if (!synced[ch]) sync_on_heartbeat(ch, kind == KindLoss ? lo : hi);
      if (!synced[ch]) begin
        error($sformatf("ch %0d: %s marker on an unsynchronised channel", ch, name));
        return;
      end
      if (reset_pending[ch]) error($sformatf("ch %0d: %s marker right after a reset marker", ch,
                                             name));
      r = new();
      r.kind = kind;
      r.out_time = msg_time;
      r.left = msg_time;
      r.ready = msg_time;
      r.visible = 1;
      r.seq = lo;
      r.last = hi;
      if (kind == KindLoss) begin
        skip_invisible(ch, lo);
        if (lo != next_seq[ch] && !flushed[ch])
          error($sformatf("ch %0d: loss marker [%0d,%0d] where %0d was next", ch, lo, hi,
                          next_seq[ch]));
        if (sdiff(hi, lo) < 0 || sdiff(hi, lo) > 1000000) begin
          error($sformatf("ch %0d: loss marker [%0d,%0d] malformed", ch, lo, hi));
          return;
        end
        for (longint unsigned s = lo; s != hi + 1; s++) begin
          inf = get(ch, s);
          if (inf.delivered) error($sformatf("ch %0d seq %0d: in a loss marker after delivery",
                                             ch, s));
          if (inf.lost) error($sformatf("ch %0d seq %0d: in two loss markers", ch, s));
          if (inf.nodeliver) error($sformatf("ch %0d seq %0d: loss marker for a flushed gap",
                                             ch, s));
          inf.lost = 1;
          inf.loss_exempt = 0;
          inf.out_time = now;
          occ_out(make_key(ch, s));
        end
        loss_markers[ch]++;
        next_seq[ch] = hi + 1;
        inf = get(ch, lo);
        note_loss(ch, lo, hi, inf.exp != null ? inf.exp.session : session[ch], 0);
        prune_openers(ch, hi, inf.exp != null ? inf.exp.session : session[ch]);
      end else begin
        longint signed d = sdiff(lo, hi);
        skip_invisible(ch, hi);
        if (hi != next_seq[ch])
          error($sformatf("ch %0d: reset marker old next %0d, model next %0d", ch, hi,
                          next_seq[ch]));
        if ((d >= 0 && d < k("window")) || (d < 0 && d >= -k("stale_dist")))
          error($sformatf("ch %0d: reset to %0d from next %0d lies inside the window", ch, lo,
                          hi));
        held_past_reset(ch, lo, hi);
        begin
          tb_reset_mark mark = new();
          mark.ch = ch;
          mark.new_seq = lo;
          mark.old_next = hi;
          resets.push_back(mark);
        end
        // Gaps declared lost by the reset itself: the markers right before it,
        // and every marker that left after the new session's packet arrived,
        // since the reset releases held packets between its markers.
        begin
          tb_info first = find(ch, lo);
          longint unsigned arrived = (first != null) ? earliest_good(first) : '1;
          bit tail = 1;
          for (int i = recs[ch].size() - 1; i >= 0; i--) begin
            if (recs[ch][i].kind == KindReset) break;
            if (recs[ch][i].kind != KindLoss) tail = 0;
            if (!tail && recs[ch][i].out_time < arrived) break;
            if (recs[ch][i].kind != KindLoss) continue;
            for (longint unsigned s = recs[ch][i].seq; s != recs[ch][i].last + 1; s++) begin
              inf = get(ch, s);
              inf.loss_exempt = 1;
            end
          end
        end
        reset_pending[ch] = 1;
        next_seq[ch] = lo;
        begin
          tb_info first = find(ch, lo);
          if (first != null && first.exp != null) occ_drop(ch, first.exp.session);
        end
      end
      recs[ch].push_back(r);
    endfunction

    // The old session's held packets leave ahead of its reset marker, so no
    // good line A or B copy of that session at or above the old next may have
    // arrived well before the new session's first packet.
    function void held_past_reset(int ch, longint unsigned lo, longint unsigned hi);
      tb_info first = find(ch, lo);
      longint unsigned arrived = (first != null) ? earliest_good(first) : '1;
      key_t key = make_key(ch, hi);
      tb_info inf;
      bit more = info.exists(key);
      if (!more) more = info.next(key);
      for (int steps = 0; more && steps < 5000; steps++) begin
        if (key[71:64] != ch || sdiff(key[63:0], hi) < 0 || sdiff(key[63:0], hi) >= k("window"))
          break;
        inf = info[key];
        foreach (inf.copies[i]) begin
          tb_frame f = inf.copies[i];
          if (f.cls == ClsGood && f.live && f.line != LineR && f.session == session[ch] &&
              f.t_last + VerdictMargin < arrived && !flushed_between(ch, f.t_last, now)) begin
            error($sformatf("ch %0d seq %0d: copy on line %0d at %0d of the old session neither delivered nor declared lost before the reset marker to %0d",
                            ch, key[63:0], f.line, f.t_last, lo));
            break;
          end
        end
        more = info.next(key);
      end
    endfunction

    // LATE SIDE OF THE LOSS BOUND
    // The gap holding a sequence opened no later than the verdict of the first
    // good line A or B copy above it, and must be declared lost within the bound
    // of the programmed registers. Early ends (table or reorder full, session
    // reset) only come sooner.
    function longint loss_bound();
      return k("peer_wait") + k("retry_interval") * ((longint'(1) << k("retry_limit")) - 1);
    endfunction

    function longint unsigned loss_due(int ch, longint unsigned seq, int sess,
                                       output tb_frame opener);
      longint unsigned best = '1;
      opener = null;
      for (int i = 0; i < openers[ch].size(); i++) begin
        tb_frame f = openers[ch][i];
        if (f.session == sess && sdiff(f.seq, seq) > 0 && sdiff(f.seq, seq) <= k("window") &&
            f.t_last < best) begin
          best = f.t_last;
          opener = f;
        end
      end
      if (opener == null) return '1;
      return best + VerdictMargin + loss_bound();
    endfunction

    // The output's cycles are logged, so a record's wait can leave out the
    // cycles in which the port was stalled or carried a beat.
    function void out_cycle(longint unsigned t, bit free);
      if (low_open || full_open) press_update();
      if (free_count.size() == 0) begin
        free_base = t;
        free_count.push_back(0);
      end
      while (free_base + free_count.size() - 1 < t) free_count.push_back(free_count[$]);
      if (free_base + free_count.size() - 1 == t) free_count.push_back(free_count[$] + free);
    endfunction

    function longint free_between(longint unsigned a, longint unsigned b);
      longint ia;
      longint ib;
      if (free_count.size() == 0 || b <= a) return 0;
      ia = (a < free_base) ? 0 : longint'(a - free_base);
      ib = (b < free_base) ? 0 : longint'(b - free_base);
      if (ia > free_count.size() - 1) ia = free_count.size() - 1;
      if (ib > free_count.size() - 1) ib = free_count.size() - 1;
      return longint'(free_count[ib]) - longint'(free_count[ia]);
    endfunction

    // Each loss marker, and each gap still open when the block resets or the
    // test ends, is kept and judged once every declaration that could have been
    // reported ahead of it is known.
    function void note_loss(int ch, longint unsigned lo, longint unsigned hi, int sess,
                            bit open);
      tb_frame opener;
      longint unsigned due = loss_due(ch, lo, sess, opener);
      tb_loss_check c;
      if (due == '1) return;
      c = new();
      c.ch = ch;
      c.lo = lo;
      c.hi = hi;
      c.declared = due;
      c.seen = now;
      c.after = out_last[ch] + 1;
      c.opener = opener;
      c.open = open;
      loss_checks.push_back(c);
    endfunction

    // Declarations are reported one at a time, each within LossReport cycles of
    // the one ahead. Every other declaration due no later than this one (plus the
    // verdict margin), or declared early by a session reset, and within the
    // reporting span reached so far, is counted as ahead of it.
    function int reports_ahead(tb_loss_check c);
      int n = 0;
      int counted;
      do begin
        counted = n;
        n = 0;
        foreach (loss_checks[j]) begin
          tb_loss_check o = loss_checks[j];
          bit early = o.open ? 0 : find(o.ch, o.lo).loss_exempt;
          if (o == c) continue;
          if (o.declared + longint'(LossReport) * (counted + 1) >= c.declared &&
              (early || o.declared <= c.declared + VerdictMargin))
            n++;
        end
      end while (n > counted);
      return n;
    endfunction

    // Whether a channel left a record of a release from `from` to `upto`
    function bit released_in(int ch, longint unsigned from, longint unsigned upto);
      int lo = 0;
      int hi = release_out[ch].size();
      while (lo < hi) begin
        int mid = (lo + hi) / 2;
        if (release_out[ch][mid] < from) lo = mid + 1;
        else hi = mid;
      end
      return lo < release_out[ch].size() && release_out[ch][lo] <= upto;
    endfunction

    function longint unsigned back_from(longint unsigned t, longint span);
      return (t > span) ? t - span : 0;
    endfunction

    // A release of another channel that ran or waited when the declaration
    // could have been made left a record between that time, less the longest
    // release, and the marker's own beat.
    function bit other_release(tb_loss_check c);
      longint unsigned from = back_from(c.declared, MarkerQueue + ReleaseSpan);
      for (int ch = 0; ch < 32; ch++)
        if (ch != c.ch && released_in(ch, from, c.seen)) return 1;
      return 0;
    endfunction

    // A declaration is held while copies of its channel wait for that
    // channel's release, whose records leave ahead of the marker. Of these
    // copies, those that fill the channel's lowest gap can start a release of
    // their own, and each one after the first adds HoldFurther. The lowest gap
    // lies at or below the declared one, so every sequence from 1000 below it
    // that had a copy from `from` to `upto` is counted once.
    function longint hold_for(int ch, longint unsigned lo, longint unsigned hi,
                              longint unsigned from, longint unsigned upto);
      int starters = 0;
      for (longint unsigned s = lo - 1000; s != hi + 1 && sdiff(s, lo) < 1000; s++) begin
        tb_info inf = find(ch, s);
        if (inf == null) continue;
        foreach (inf.copies[i])
          if ((inf.copies[i].cls == ClsGood || inf.copies[i].cls == ClsMaybe) &&
              inf.copies[i].live && inf.copies[i].t_last >= from &&
              inf.copies[i].t_last <= upto) begin
            starters++;
            break;
          end
      end
      return HoldFirst + longint'(HoldFurther) * (starters > 1 ? starters - 1 : 0);
    endfunction

    function longint hold_of(tb_loss_check c);
      longint unsigned from = back_from(c.declared, HoldFirst + ReleaseSpan);
      if (!released_in(c.ch, from, c.after - 1)) return 0;
      return hold_for(c.ch, c.lo, c.hi, from, c.seen);
    endfunction

    function void judge_losses(string when);
      foreach (loss_checks[i]) begin
        tb_loss_check c = loss_checks[i];
        int ahead = reports_ahead(c);
        bit queued = other_release(c);
        longint hold = hold_of(c);
        longint unsigned due = c.declared + hold + longint'(LossReport) * (ahead + 1) +
                               (queued ? MarkerQueue : 0);
        longint unsigned start = (c.after > due) ? c.after : due;
        longint wait_free = free_between(start, c.seen);
        string what = c.open ? $sformatf("seq %0d: gap still open %s", c.lo, when) :
                               $sformatf("loss marker [%0d,%0d] left", c.lo, c.hi);
        if (!c.open) begin
          if (late_markers == 0 || longint'(due - c.seen) < late_margin_min)
            late_margin_min = longint'(due - c.seen);
          late_markers++;
          if (queued) late_queued++;
          if (hold != 0) late_held++;
          if (wait_free > late_wait_max) late_wait_max = wait_free;
        end
        if (wait_free > MarkerSlack)
          error($sformatf("ch %0d: %s at %0d, %0d free output cycles after its report was due at %0d (declaration due %0d, held %0d cycles, %0d reports ahead, %s, gap opened by seq %0d on line %0d at %0d)",
                          c.ch, what, c.seen, wait_free, due, c.declared, hold, ahead,
                          queued ? "behind releases of other channels" :
                          "no release of another channel", c.opener.seq, c.opener.line,
                          c.opener.t_last));
      end
      loss_checks.delete();
    endfunction

    // A fill may come while the gap's declaration is held for its channel's
    // release, whose records left ahead of it.
    function void late_fill_check(int ch, longint unsigned seq, int sess, tb_frame win);
      tb_frame opener;
      longint unsigned due = loss_due(ch, seq, sess, opener);
      longint unsigned from;
      if (due == '1) return;
      late_fills++;
      from = back_from(due, HoldFirst + ReleaseSpan);
      if (win.t_last > due && released_in(ch, from, now) &&
          win.t_last <= due + hold_for(ch, seq, seq, from, win.t_last))
        late_held_fills++;
      else if (win.t_last > due)
        error($sformatf("ch %0d seq %0d: filled by line %0d copy at %0d, after its gap was due to be declared lost at %0d (gap opened by seq %0d on line %0d at %0d)",
                        ch, seq, win.line, win.t_last, due, opener.seq, opener.line,
                        opener.t_last));
    endfunction

    // A gap still open when the block resets or the test ends
    function void open_gap_check(int ch);
      tb_info inf;
      if (!synced[ch] || flushed[ch] || reset_pending[ch]) return;
      skip_invisible(ch, next_seq[ch] - 1);
      inf = find(ch, next_seq[ch]);
      if (inf == null || inf.exp == null || inf.delivered || inf.lost) return;
      note_loss(ch, next_seq[ch], next_seq[ch], inf.exp.session, 1);
    endfunction

    // Copies at or below a record of their session can open no later gap.
    function void prune_openers(int ch, longint unsigned seq, int sess);
      for (int i = openers[ch].size() - 1; i >= 0; i--) begin
        if (openers[ch][i].session == sess && sdiff(openers[ch][i].seq, seq) <= 0)
          openers[ch].delete(i);
      end
    endfunction

    // REQUEST FRAMES (after their bytes were checked)
    function void on_request(int ch, longint unsigned first, int count, longint unsigned t);
      tb_info inf;
      tb_request q = new();
      q.ch = ch;
      q.first = first;
      q.count = count;
      q.t = t;
      if (any_request && t - last_request < k("req_pacing"))
        error($sformatf("request %0d time units after the previous one, pacing %0d",
                        t - last_request, k("req_pacing")));
      any_request = 1;
      last_request = t;
      if (copy_log != 0) $fdisplay(copy_log, "Q %0d %0h %0d %0d", ch, first, count, t);
      requests++;
      if (k("max_requests", -1) >= 0 && requests > k("max_requests", -1))
        error($sformatf("request ch %0d [%0d,+%0d] at %0d: request frame %0d, the test allows %0d",
                        ch, first, count, t, requests, k("max_requests", -1)));
      for (int i = 0; i < count && i < 100000; i++) begin
        inf = find(ch, first + i);
        if (inf == null || inf.exp == null) begin
          error($sformatf("request ch %0d [%0d,+%0d]: seq %0d was never published", ch, first,
                          count, first + i));
          break;
        end
        if (inf.delivered && inf.out_time + VerdictMargin < t)
          error($sformatf("request ch %0d [%0d,+%0d]: seq %0d was delivered before", ch, first,
                          count, first + i));
      end
      request_delay(q);
      reqs.push_back(q);
    endfunction

    // The gap above a request's range opened no earlier than the first good
    // copy above it, so the wait timer expired no earlier than that plus PEER_WAIT.
    function longint unsigned gap_open_bound(int ch, longint unsigned last);
      tb_info inf;
      longint unsigned best = '1;
      for (int i = 1; i <= 400; i++) begin
        inf = find(ch, last + i);
        if (inf == null) continue;
        foreach (inf.copies[j]) begin
          if ((inf.copies[j].cls == ClsGood || inf.copies[j].cls == ClsMaybe) &&
              inf.copies[j].live && inf.copies[j].line != LineR && inf.copies[j].t_last < best)
            best = inf.copies[j].t_last;
        end
      end
      return best;
    endfunction

    function void request_delay(tb_request q);
      longint unsigned opened = gap_open_bound(q.ch, q.first + q.count - 1);
      longint delay;
      foreach (reqs[i]) begin
        if (reqs[i].ch == q.ch && sdiff(reqs[i].first + reqs[i].count, q.first) > 0 &&
            sdiff(q.first + q.count, reqs[i].first) > 0)
          return;    // a retry, not the first request of its gap
      end
      if (opened == '1) begin
        error($sformatf("request ch %0d [%0d,+%0d]: no copy above the range", q.ch, q.first,
                        q.count));
        return;
      end
      delay = longint'(q.t - opened);
      if (k("req_delay_max", -1) >= 0 && q.t >= k("req_delay_from") &&
          delay > k("req_delay_max"))
        error($sformatf("request ch %0d [%0d,+%0d] left %0d cycles after the gap opened", q.ch,
                        q.first, q.count, delay));
      // The copy's last beat comes before the gap opens, so a request this
      // early has cut its peer wait short.
      if (k("req_delay_min", -1) >= 0 && delay < k("req_delay_min"))
        error($sformatf("request ch %0d [%0d,+%0d] left %0d cycles after the last beat of the copy that opened its gap, before the peer wait of %0d",
                        q.ch, q.first, q.count, delay, k("req_delay_min")));
      delay -= k("peer_wait");
      if (retx_n == 0 || delay < retx_min) retx_min = delay;
      if (retx_n == 0 || delay > retx_max) retx_max = delay;
      retx_n++;
    endfunction

    // END OF TEST
    // Trailing heartbeats are taken before the counters are read.
    function void close_stream();
      for (int c = 0; c < 32; c++) begin
        if (rec_open[c]) error($sformatf("ch %0d: packet %0d ended after message %0d of %0d", c,
                                         rec_seq[c], rec_idx[c], rec_nmsg[c]));
        if (synced[c]) skip_invisible(c, next_seq[c] - 1);
        if (reset_pending[c]) error($sformatf("ch %0d: reset marker without its packet", c));
        rec_open[c] = 0;
        open_gap_check(c);
      end
      if (msg_beats.size() != 0) error("message port stopped inside a message");
      msg_beats.delete();
      resolve_pressed(1);
    endfunction

    function void final_checks();
      tb_info inf;
      key_t key;
      longint unsigned sufmin;
      int cur_ch;
      longint bound_low;

      judge_losses("at the end of the test");
      if (copy_log != 0) begin
        foreach (info[key])
          if (info[key].exp != null)
            $fdisplay(copy_log, "S %0d %0h %0d %0d %0d %0d %0d", key[71:64], key[63:0],
                      info[key].exp.nmsg, info[key].delivered, info[key].lost,
                      info[key].invisible, info[key].out_time);
        for (int c = 0; c < 32; c++)
          foreach (recs[c][i])
            $fdisplay(copy_log, "R %0d %0d %0h %0h %0d %0d %0d", c, recs[c][i].kind,
                      recs[c][i].seq, recs[c][i].last, recs[c][i].line, recs[c][i].out_time,
                      recs[c][i].ready);
        $fclose(copy_log);
      end

      // every good copy of the current session delivered or declared lost
      foreach (info[key]) begin
        int c = key[71:64];
        longint unsigned s = key[63:0];
        inf = info[key];
        if (inf.delivered || inf.lost || inf.exp == null) continue;
        foreach (inf.copies[i]) begin
          if (inf.copies[i].cls != ClsGood || !inf.copies[i].live ||
              inf.copies[i].line == LineR)
            continue;
          if (!synced[c]) begin
            error($sformatf("ch %0d: good copy of seq %0d on line %0d, channel never delivered",
                            c, s, inf.copies[i].line));
            break;
          end
          if (inf.exp.session == session[c] && sdiff(s, s0[c]) >= 0) begin
            error($sformatf("ch %0d seq %0d: good copy on line %0d neither delivered nor lost",
                            c, s, inf.copies[i].line));
            break;
          end
        end
      end

      // losses: no good copy may have arrived in time to fill the gap
      bound_low = k("loss_bound_low", k("peer_wait") + k("retry_interval") *
                    ((longint'(1) << k("retry_limit")) - 1));
      if (k("loss_check", 1) != 0 && info.last(key)) begin
        cur_ch = -1;
        do begin
          int c = key[71:64];
          if (c != cur_ch) begin
            cur_ch = c;
            sufmin = '1;
          end
          inf = info[key];
          if (inf.lost && !inf.loss_exempt && sufmin != '1 && k("pressure") != 0 &&
              early_end_between(sufmin, inf.out_time)) begin
            press_losses++;
          end else if (inf.lost && !inf.loss_exempt && sufmin != '1) begin
            foreach (inf.copies[i]) begin
              if (inf.copies[i].cls == ClsGood && inf.copies[i].live && !inf.copies[i].late &&
                  !flushed_between(c, inf.copies[i].t_last, inf.out_time) &&
                  !(inf.copies[i].line == LineR &&
                    inf.copies[i].t_last < sufmin + VerdictMargin) &&
                  inf.copies[i].t_last + VerdictMargin < sufmin + bound_low)
                error($sformatf("ch %0d seq %0d: declared lost, yet line %0d had a good copy %0d cycles after the gap could open",
                                c, key[63:0], inf.copies[i].line,
                                longint'(inf.copies[i].t_last - sufmin)));
            end
          end
          foreach (inf.copies[i]) begin
            if ((inf.copies[i].cls == ClsGood || inf.copies[i].cls == ClsMaybe) &&
                inf.copies[i].live && inf.copies[i].line != LineR &&
                inf.copies[i].t_last < sufmin)
              sufmin = inf.copies[i].t_last;
          end
        end while (info.prev(key));
      end
      measure();
      summary();
    endfunction

    function bit copy_after_flush(int ch, tb_info inf, int line, longint unsigned ts);
      if (flush_times[ch].size() == 0) return 0;
      foreach (inf.copies[i])
        if (inf.copies[i].line == line && inf.copies[i].t_first == ts &&
            inf.copies[i].t_last + VerdictMargin >= flush_times[ch][$])
          return 1;
      return 0;
    endfunction

    // A flush near or after a copy discarded it with the gap it could fill.
    function bit flushed_between(int ch, longint unsigned t0, longint unsigned t1);
      for (int i = 0; i < flush_times[ch].size(); i++)
        if (flush_times[ch][i] + 200 >= t0 && flush_times[ch][i] <= t1) return 1;
      return 0;
    endfunction

    function void summary();
      int delivered = 0;
      int markers = 0;
      int resets = 0;
      int held_back = 0;
      foreach (delivered_total[c]) delivered += delivered_total[c];
      foreach (loss_markers[c]) markers += loss_markers[c];
      foreach (reset_markers_by_line[l]) resets += reset_markers_by_line[l];
      foreach (info[key]) if (info[key].nodeliver) held_back++;
      $display("NOTE delivered %0d packets, %0d loss markers, %0d reset markers, %0d requests, %0d flushed sequences kept out",
               delivered, markers, resets, requests, held_back);
      $display("NOTE loss bound %0d: %0d loss markers checked, %0d of them allowed %0d cycles behind releases of other channels and %0d the hold for their own channel's release, the latest %0d cycles before its bound ended, at most %0d free output cycles past it (slack %0d), %0d packets delivered behind a later copy checked, %0d of them in such a hold",
               loss_bound(), late_markers, late_queued, MarkerQueue, late_held, late_margin_min,
               late_wait_max, MarkerSlack, late_fills, late_held_fills);
      keys.report();
      if (k("pressure") != 0)
        $display("NOTE pressure: reorder bound peak %0d cells, %0d spans at LOW_WATER, %0d spans near full, %0d spans with evictions, %0d lost sequences in them left out of the early loss check, %0d copies taken as either, %0d of them good after the REORDER_FULL polls",
                 occ_peak, low_spans, full_spans, evict_spans, press_losses, press_copies,
                 press_restored);
      if (k("pressure") != 0)
        $display("NOTE pressure: %0d polls saw REORDER_FULL grow while the bound stayed below %0d cells",
                 drops_below, ReorderCells - MaxPacketCells);
      $display("NOTE run delivered %0d packets over every life of the block", delivered_earlier +
               delivered);
      if (delivered_earlier + delivered < k("min_delivered"))
        error($sformatf("run delivered %0d packets, fewer than the %0d the test asks for",
                        delivered_earlier + delivered, k("min_delivered")));
    endfunction

    // The packets a fill releases follow it out. Between two of them only the
    // earlier one's beats and other channels' messages may pass, so each idle
    // stretch beyond the earlier record's beats is charged to the release.
    function void run_release(int c, int i);
      tb_record r = recs[c][i];
      tb_record prev = r;
      longint gap;
      for (int j = i + 1; j < recs[c].size(); j++) begin
        if (recs[c][j].kind != KindData) break;
        if (recs[c][j].ready < r.ready) begin
          if (!recs[c][j].visible) continue;
          if (prev.visible) begin
            gap = longint'(recs[c][j].out_time - prev.out_time) - prev.beats;
            if (run_n == 0 || gap > run_gap_max) begin
              run_gap_max = gap;
              run_worst = $sformatf("ch %0d seq %0d waited %0d cycles after seq %0d began at %0d",
                                    c, recs[c][j].seq, gap, prev.seq, prev.out_time);
            end
            run_n++;
          end
          prev = recs[c][j];
        end else if (recs[c][j].visible) begin
          gap = longint'(recs[c][j].out_time - recs[c][j].ready);
          if (gap > after_fill_max) after_fill_max = gap;
        end
      end
    endfunction

    // The cycles from `from` to the record's first beat in which the output
    // carried messages of other records that were there before it, which the
    // latency and peer-fill limits do not count: the message in progress at
    // `from`, of any length, and then one message of each other channel (a
    // channel stands in for a source, which the ports do not show), taken from
    // a packet that arrived no later, a marker or a released record.
    function longint ahead_of(tb_record r, longint unsigned from);
      int lo = 0;
      int hi = out_end.size();
      longint total = 0;
      bit counted[32];
      longint unsigned stop = r.out_time - 1;
      while (lo < hi) begin
        int mid = (lo + hi) / 2;
        if (out_end[mid] < from) lo = mid + 1;
        else hi = mid;
      end
      for (int i = lo; i < out_start.size() && out_start[i] <= stop; i++) begin
        tb_record m = recs[out_ch[i]][out_rec[i]];
        longint unsigned last = (out_end[i] < stop) ? out_end[i] : stop;
        if (m == r || out_ch[i] == r.ch) continue;
        if (out_start[i] <= from) begin
          total += longint'(last + 1 - from);
        end else if (!counted[out_ch[i]] && (m.released || m.ready <= r.ready)) begin
          counted[out_ch[i]] = 1;
          total += longint'(last + 1 - out_start[i]);
        end
      end
      return total;
    endfunction

    function int span_of(longint unsigned seq);
      for (int sp = 0; sp < k("span_count"); sp++)
        if (sdiff(seq, k($sformatf("span_%0d_from", sp))) >= 0 &&
            sdiff(seq, k($sformatf("span_%0d_to", sp))) <= 0)
          return sp;
      return -1;
    endfunction

    // LATENCY AND FILL FIGURES FROM THE RECORD LOG
    function void measure();
      longint unsigned ready_max;
      int beats;
      tb_record fills[$];
      tb_record inorder[$];
      bit any;
      tb_record r;
      longint unsigned release_time;
      longint v;
      for (int c = 0; c < 32; c++) begin
        for (int i = 0; i < recs[c].size(); i++) begin
          recs[c][i].ch = c;
          recs[c][i].released = recs[c][i].kind != KindData ||
                                (i > 0 && recs[c][i].ready < ready_max);
          if (i == 0 || recs[c][i].ready > ready_max) ready_max = recs[c][i].ready;
        end
      end
      for (int c = 0; c < 32; c++) begin
        any = 0;
        if (k("measure_ch", -1) >= 0 && c != k("measure_ch", -1)) continue;
        if (k("measure_skip_ch", -1) == c) continue;
        for (int i = 0; i < recs[c].size(); i++) begin
          r = recs[c][i];
          if (r.kind == KindData && (!any || r.ready > ready_max)) begin
            bit fill = (i + 1 < recs[c].size()) && recs[c][i+1].ready < r.ready &&
                       recs[c][i+1].kind == KindData && i > 0 &&
                       recs[c][i-1].left <= r.ready;
            // With the knob fill_behind_ch, fills of that channel that come
            // while its own earlier records still leave are measured too, from
            // the later of their verdict and the last beat of those records.
            bit behind = (i + 1 < recs[c].size()) && recs[c][i+1].ready < r.ready &&
                         recs[c][i+1].kind == KindData && i > 0 &&
                         recs[c][i-1].left > r.ready && k("fill_behind_ch", -1) == c;
            if (any && (fill || behind)) begin
              release_time = '0;
              for (int j = i; j < recs[c].size(); j++) begin
                if (recs[c][j].visible) begin
                  release_time = recs[c][j].out_time;
                  break;
                end
              end
              if (release_time != '0 && r.line != LineR) begin
                run_release(c, i);
                v = longint'(release_time - r.ready);
                begin
                  tb_record f = new();
                  f.frame_bytes = r.frame_bytes;
                  f.ready = r.ready;
                  f.out_time = release_time;
                  f.seq = r.seq;
                  f.ch = c;
                  f.line = r.line;
                  f.behind = behind ? recs[c][i-1].left : 0;
                  fills.push_back(f);
                end
                if (fill_n + zfill_n == 0 || v > (fill_max > zfill_max ? fill_max : zfill_max))
                  fill_worst = $sformatf("ch %0d seq %0d line %0d (%0d messages): last beat %0d, released %0d",
                                         c, r.seq, r.line, r.visible, r.ready, release_time);
                if (r.visible) begin
                  if (fill_n == 0 || v < fill_min) fill_min = v;
                  if (fill_n == 0 || v > fill_max) fill_max = v;
                  fill_n++;
                end else begin
                  if (zfill_n == 0 || v < zfill_min) zfill_min = v;
                  if (zfill_n == 0 || v > zfill_max) zfill_max = v;
                  zfill_n++;
                end
              end
            end else if (any && r.visible && r.line != LineR &&
                         recs[c][i-1].left <= r.ready) begin
              v = longint'(r.out_time - r.ready);
              beats = (r.frame_bytes + 15) / 16;
              if (!lat_by_beats.exists(beats) || v < lat_by_beats[beats]) lat_by_beats[beats] = v;
              if (lat_n == 0 || v > lat_max)
                lat_worst = $sformatf("ch %0d seq %0d line %0d frame %0d bytes: last beat %0d, first beat %0d",
                                      c, r.seq, r.line, r.frame_bytes, r.ready, r.out_time);
              if (lat_n == 0 || v < lat_min) lat_min = v;
              if (lat_n == 0 || v > lat_max) lat_max = v;
              inorder.push_back(r);
              lat_n++;
            end
          end
          if (!any || r.ready > ready_max) ready_max = r.ready;
          any = 1;
        end
      end

      // The first message of an in-order packet is taken as ready when the
      // fastest in-order packet of the run had its first beat ready. Packets of
      // one frame length can all wait behind the same long message, so the
      // fastest of their own length can be far too late.
      foreach (inorder[n]) begin
        longint ahead;
        r = inorder[n];
        v = longint'(r.out_time - r.ready);
        ahead = ahead_of(r, r.ready + lat_min - 1);
        v -= ahead;
        if (n == 0 || v > lat_net_max)
          lat_net_worst = $sformatf("ch %0d seq %0d line %0d frame %0d bytes: last beat %0d, first beat %0d, %0d cycles not counted",
                                    r.ch, r.seq, r.line, r.frame_bytes, r.ready, r.out_time,
                                    ahead);
        if (n == 0 || v < lat_net_min) lat_net_min = v;
        if (n == 0 || v > lat_net_max) lat_net_max = v;
        begin
          int sp = span_of(r.seq);
          if (sp >= 0) begin
            if (!span_lat_n.exists(sp)) begin
              span_lat_n[sp] = 0;
              span_lat_min[sp] = v;
              span_lat_max[sp] = v;
            end
            if (v < span_lat_min[sp]) span_lat_min[sp] = v;
            if (v > span_lat_max[sp]) span_lat_max[sp] = v;
            span_lat_n[sp]++;
          end
        end
      end

      // Each fill is set against the fastest in-order packet of its own frame
      // length, which bounds that length's verdict latency from above.
      fill_excess = 0;
      fill_net_excess = 0;
      foreach (fills[i]) begin
        longint verdict;
        longint ahead;
        longint unsigned from;
        beats = (fills[i].frame_bytes + 15) / 16;
        verdict = lat_by_beats.exists(beats) ? lat_by_beats[beats] : lat_min;
        v = longint'(fills[i].out_time - fills[i].ready) - verdict;
        if (fills[i].behind > fills[i].ready + verdict)
          v = longint'(fills[i].out_time - fills[i].behind);
        if (i == 0 || v > fill_excess) fill_excess = v;
        from = fills[i].ready + verdict - 1;
        if (fills[i].behind > from) from = fills[i].behind;
        if (from > fills[i].out_time - 1) from = fills[i].out_time - 1;
        ahead = ahead_of(fills[i], from);
        begin
          int sp = span_of(fills[i].seq);
          if (sp >= 0) begin
            if (!span_fill_n.exists(sp)) begin
              span_fill_n[sp] = 0;
              span_fill_max[sp] = v - ahead;
            end
            if (v - ahead > span_fill_max[sp]) span_fill_max[sp] = v - ahead;
            span_fill_n[sp]++;
          end
        end
        if (i == 0 || v - ahead > fill_net_excess) begin
          fill_net_excess = v - ahead;
          fill_net_worst = $sformatf("ch %0d seq %0d, last beat %0d, released %0d, %0d cycles over the in-order latency of its length, %0d cycles not counted",
                                     fills[i].ch, fills[i].seq, fills[i].ready, fills[i].out_time,
                                     v, ahead);
        end
      end
    endfunction
  endclass

  // SHARED BETWEEN THE TESTBENCH MODULES
  tb_model model;
  tb_frame mac_queue[3][$];
  tb_frame replies[key_t];
  int server_mode[32];
  int server_param[32];
  longint unsigned cycle;
  longint unsigned go_cycle;
  bit go;

  // Frames of a line go to its MAC queue, and the reply database to replies.
  // Frames that the reply port gets at set times, outside the server, go to its
  // MAC queue with to_queue set.
  function automatic bit load_frames(string path, int line, bit to_queue = 0);
    int fd;
    string tag;
    tb_frame f;
    logic [127:0] beat;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      model.error($sformatf("cannot open %s", path));
      return 0;
    end
    forever begin
      if ($fscanf(fd, "%s", tag) != 1) begin
        model.error($sformatf("%s: unexpected end", path));
        break;
      end
      if (tag == "E") break;
      f = new();
      f.line = line;
      if (tag != "F" || $fscanf(fd, "%d %d %h %d %d %d %d %d %d %d", f.id, f.ch, f.seq,
                                 f.session, f.cls, f.lerr, f.not_before, f.nbytes, f.tuser,
                                 f.pad_budget) != 10) begin
        model.error($sformatf("%s: bad frame line", path));
        break;
      end
      for (int b = 0; b < (f.nbytes + 15) / 16; b++) begin
        if ($fscanf(fd, "%h", beat) != 1) model.error($sformatf("%s: bad beat", path));
        f.beats.push_back(beat);
      end
      if (line == LineR && !to_queue) replies[make_key(f.ch, f.seq)] = f;
      else mac_queue[line].push_back(f);
    end
    $fclose(fd);
    return 1;
  endfunction

endpackage

  // KEY SLOTS AND GRACE WINDOWS OF THE REFERENCE MODEL
  // Times are time_i values. Every edge that the specification gives only as
  // a bound is kept as an interval, and a copy whose key read falls on such an
  // edge may pass or fail.
  localparam longint unsigned Never = '1;
  localparam int KeyReadSlack = 8;     // key read after the beat that ends the header
  localparam int VerdictSlack = 25;    // verdict, and the window start one cycle later
  localparam int ExpirySlack = 5;      // older slot invalid after the expiry
  localparam int LerrKeyMiss = 9;

  // KEY EVENTS, counted for the cover points
  localparam int KevOldInGrace = 0;    // older epoch verified while its window ran
  localparam int KevMissAfterGrace = 1;  // older epoch missed after its window
  localparam int KevWindowStart = 2;
  localparam int KevOldNoTimer = 3;    // older epoch verified after the newer slot's retire
  localparam int KevMissRetired = 4;   // miss on a slot the host retired
  localparam int KevZeroGrace = 5;     // window started with GRACE of 0
  localparam int KevMaybe = 6;         // copy on an edge, either outcome allowed
  localparam int KevMissReset = 7;     // miss on a slot cleared by a block reset
  localparam int KeyEvents = 8;
  int unsigned key_events[KeyEvents];

  class tb_key_life;
    int slot;
    int epoch;
    longint unsigned from_lo;
    longint unsigned from_hi;
    longint unsigned until_lo = Never;
    longint unsigned until_hi = Never;
    bit retired;
    bit cleared;                       // ended by a block reset
    bit in_grace;                      // until comes from a grace window
    bit stopped;                       // window stopped by the newer slot's retire
    longint unsigned stopped_at;
    longint unsigned start_lo;         // window start, when in_grace
    longint unsigned start_hi;
    longint unsigned grace;
  endclass

  class tb_key_model;
    bit enabled;
    longint unsigned grace = 100000;
    tb_key_life lives[32][$];
    tb_key_life slot_life[32][2];
    int newer[32];
    bit armed[32];
    bit started[32];
    longint unsigned maybe_lo[32];
    int misses;
    int maybes;
    int status_checks;
    int status_running;

    function new();
      reset(0);
    endfunction

    function void reset(longint unsigned t);
      for (int c = 0; c < 32; c++) begin
        for (int s = 0; s < 2; s++) begin
          if (slot_life[c][s] != null) begin
            end_life(slot_life[c][s], t, t);
            slot_life[c][s].cleared = 1;
          end
          slot_life[c][s] = null;
        end
        newer[c] = -1;
        armed[c] = 0;
        started[c] = 0;
        maybe_lo[c] = Never;
      end
      grace = 100000;
    endfunction

    function void end_life(tb_key_life l, longint unsigned lo, longint unsigned hi);
      if (lo < l.until_lo) l.until_lo = lo;
      if (hi < l.until_hi) l.until_hi = hi;
    endfunction

    // HOST COMMANDS
    function void commit(int ch, int slot, int epoch, longint unsigned lo,
                         longint unsigned hi);
      tb_key_life l = new();
      l.slot = slot;
      l.epoch = epoch;
      l.from_lo = lo;
      l.from_hi = hi;
      lives[ch].push_back(l);
      slot_life[ch][slot] = l;
      newer[ch] = slot;
      started[ch] = 0;
      maybe_lo[ch] = Never;
      armed[ch] = slot_life[ch][1-slot] != null && slot_life[ch][1-slot].until_lo > lo;
    endfunction

    function void retire(int ch, int slot, longint unsigned lo, longint unsigned hi);
      tb_key_life l = slot_life[ch][slot];
      tb_key_life older;
      if (l == null) return;
      l.retired = 1;
      end_life(l, lo, hi);
      slot_life[ch][slot] = null;
      if (slot != newer[ch]) return;
      // The newer slot's retire stops the window, and the older slot stays
      // valid with no timer, unless its expiry may already have come.
      armed[ch] = 0;
      older = slot_life[ch][1-slot];
      if (older != null && older.in_grace) begin
        if (hi < older.until_lo) begin
          older.until_lo = Never;
          older.until_hi = Never;
          older.in_grace = 0;
          older.stopped = 1;
          older.stopped_at = hi;
        end else if (lo < older.until_hi) begin
          older.until_hi = Never;
        end
      end
    endfunction

    function void set_grace(longint unsigned value);
      grace = value;
    endfunction

    // KEY READ OF ONE COPY
    function bit is_vlan(tb_frame f);
      return f.beats[0][103:96] == 8'h81 && f.beats[0][111:104] == 8'h00;
    endfunction

    function int frame_epoch(tb_frame f);
      int off = 44 + (is_vlan(f) ? 4 : 0);
      return f.beats[off/16][8*(off%16)+:8];
    endfunction

    // 1 when the copy surely read a valid key, 0 when it surely missed,
    // 2 when either can be. hit_life is the life a read may have hit.
    function int read_outcome(int ch, int epoch, longint unsigned r0, longint unsigned r1,
                              longint unsigned t, output tb_key_life hit_life);
      int outcome = 0;
      hit_life = null;
      foreach (lives[ch][i]) begin
        tb_key_life l = lives[ch][i];
        longint unsigned u_lo = l.until_lo;
        longint unsigned u_hi = l.until_hi;
        if (l.epoch != epoch) continue;
        // an older slot whose window has not started yet
        if (slot_life[ch][l.slot] == l && newer[ch] == 1 - l.slot && armed[ch] &&
            !started[ch] && !l.retired) begin
          longint unsigned s = maybe_lo[ch] < t ? maybe_lo[ch] : t;
          if (s + grace - 1 < u_lo) u_lo = s + grace - 1;
        end
        if (l.from_hi <= r0 && r1 < u_lo) begin
          hit_life = l;
          return 1;
        end
        if (l.from_lo <= r1 && r0 < u_hi) begin
          outcome = 2;
          hit_life = l;
        end
      end
      return outcome;
    endfunction

    function void start_window(int ch, longint unsigned lo, longint unsigned hi);
      tb_key_life older = slot_life[ch][1-newer[ch]];
      started[ch] = 1;
      if (older == null || older.retired) return;
      key_events[grace == 0 ? KevZeroGrace : KevWindowStart]++;
      older.in_grace = 1;
      older.start_lo = lo;
      older.start_hi = hi;
      older.grace = grace;
      end_life(older, lo + grace - 1, hi + grace + ExpirySlack);
    endfunction

    // Called when the last beat of a copy is taken. Sets the class of a copy
    // that the generator sent as good or as a key miss from the key slots at
    // its key read.
    function void classify(tb_frame f, longint unsigned t);
      int ch;
      int epoch;
      int outcome;
      tb_key_life l;
      bit sent_good = f.cls == ClsGood && f.lerr == -1;
      // A reply placed after the window by its schedule still reads the older
      // slot when the ports were held back at the switch, because the window
      // then starts late.
      bit sent_miss = f.cls == ClsAuthFail && f.lerr == LerrKeyMiss;
      if (!enabled || !(sent_good || sent_miss) || f.ch >= 32) return;
      ch = f.ch;
      epoch = frame_epoch(f);
      outcome = read_outcome(ch, epoch, f.t_hdr, f.t_hdr + KeyReadSlack, t, l);
      if (outcome == 0) begin
        f.cls = ClsAuthFail;
        f.lerr = LerrKeyMiss;
        misses++;
        if (l == null) begin
          foreach (lives[ch][i]) if (lives[ch][i].epoch == epoch) l = lives[ch][i];
          if (l != null && l.cleared) key_events[KevMissReset]++;
          else if (l != null && l.in_grace && !l.retired) key_events[KevMissAfterGrace]++;
          else if (l != null && l.retired) key_events[KevMissRetired]++;
        end
        return;
      end
      if (sent_miss) begin
        f.cls = ClsGood;
        f.lerr = -1;
      end
      if (outcome == 2) begin
        f.cls = ClsMaybe;
        f.lerr = LerrKeyMiss;
        maybes++;
        key_events[KevMaybe]++;
      end else if (l.in_grace && f.t_hdr >= l.start_hi) begin
        key_events[KevOldInGrace]++;
      end else if (l.stopped && f.t_hdr > l.stopped_at) begin
        key_events[KevOldNoTimer]++;
      end

      // the first verify under the newer slot starts the older slot's window
      if (l != slot_life[ch][l.slot] || l.slot != newer[ch] || !armed[ch] || started[ch])
        return;
      if (outcome == 2) begin
        if (t < maybe_lo[ch]) maybe_lo[ch] = t;
      end else begin
        start_window(ch, maybe_lo[ch] < t ? maybe_lo[ch] : t, t + VerdictSlack);
      end
    endfunction

    function void report();
      if (!enabled) return;
      $display("NOTE key model: %0d key misses, %0d copies on an edge, %0d status reads (%0d in a window), events %p",
               misses, maybes, status_checks, status_running, key_events);
    endfunction

    // EXPECTED KEY_SLOTc AND KEY_GRACEc
    // Only the fields that stay settled over the whole read, from lo to hi, are
    // compared. why lists the differences.
    function string check_status(int ch, longint unsigned lo, longint unsigned hi,
                                 logic [31:0] slots, logic [31:0] expiry);
      string why = "";
      bit may_run = 0;
      tb_key_life running = null;
      tb_key_life older = newer[ch] >= 0 ? slot_life[ch][1-newer[ch]] : null;
      for (int s = 0; s < 2; s++) begin
        tb_key_life l = null;
        logic [15:0] half = s ? slots[31:16] : slots[15:0];
        foreach (lives[ch][i]) if (lives[ch][i].slot == s) l = lives[ch][i];
        if (l == null || hi < l.from_lo || lo >= l.until_hi) begin
          // An invalid slot shows the epoch it last held, and 0 after a reset.
          int last_epoch = (l == null || l.cleared) ? 0 : l.epoch;
          if (l != null && hi < l.from_lo) last_epoch = -1;
          if (half[1:0] !== 2'b00) why = {why, $sformatf(" slot %0d should be empty", s)};
          if (last_epoch >= 0 && half[15:8] !== 8'(last_epoch))
            why = {why, $sformatf(" empty slot %0d should show epoch %0d", s, last_epoch)};
        end else if (l.from_hi <= lo && hi < l.until_lo) begin
          if (half[0] !== 1'b1 || half[15:8] !== 8'(l.epoch))
            why = {why, $sformatf(" slot %0d should hold epoch %0d", s, l.epoch)};
          if (l.in_grace && lo >= l.start_hi) begin
            running = l;
            if (half[1] !== 1'b1) why = {why, $sformatf(" slot %0d should be in grace", s)};
          end else if (!l.in_grace && !(l == older && armed[ch] && !started[ch] &&
                                        maybe_lo[ch] <= hi)) begin
            if (half[1] !== 1'b0) why = {why, $sformatf(" slot %0d should not be in grace", s)};
          end
        end
      end

      // The expiry register, when a window surely runs or surely none does
      foreach (lives[ch][i]) begin
        tb_key_life l = lives[ch][i];
        if (l.in_grace && hi >= l.start_lo && lo < l.until_hi && l != running) may_run = 1;
      end
      if (older != null && armed[ch] && !started[ch] && maybe_lo[ch] <= hi) may_run = 1;
      status_checks++;
      if (running != null) begin
        longint unsigned e_lo = running.start_lo + running.grace - 1;
        longint unsigned e_hi = running.start_hi + running.grace;
        status_running++;
        if (expiry < 32'(e_lo) || expiry > 32'(e_hi))
          why = {why, $sformatf(" KEY_GRACE should lie in %0d to %0d", 32'(e_lo), 32'(e_hi))};
      end else if (!may_run && expiry !== 32'd0) begin
        why = {why, " KEY_GRACE should read 0"};
      end
      return why;
    endfunction
  endclass

// Key store against keys and hash powers from the cryptography package.
module tb_key_store;

  import bfh_pkg::*;

  localparam int unsigned Lines = 2;
  localparam int unsigned Keys = 12;
  localparam int unsigned Channels = BfhCfgEnc.Channels;
  localparam int unsigned Slots = 2;
  localparam int unsigned ReadGap = 5;
  localparam int unsigned LoadTimeout = 3000;

  typedef struct {
    longint   due;
    key_rsp_t rsp;
  } expect_t;

  // slot a read used, as the model saw it
  typedef struct {
    int channel;
    int slot;        // -1 for a miss
    bit generation;
  } use_t;

  typedef struct {
    longint due;
    bit     pass;
  } verdict_t;

  typedef struct {
    int          channel;
    bit          generation;
    logic [31:0] expiry;
  } start_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic        [   Lines-1:0]            req_valid;
  key_req_t    [   Lines-1:0]            req;
  logic        [   Lines-1:0]            rsp_valid;
  key_rsp_t    [   Lines-1:0]            rsp;
  logic                                  cmd_valid;
  key_cmd_t                              cmd;
  key_status_t                           status;
  key_slot_t   [Channels-1:0][Slots-1:0] slots;
  logic        [Channels-1:0][DeadlineW-1:0] expiry;
  logic        [   Lines-1:0]            verdict_valid;
  logic        [   Lines-1:0]            verdict_pass;
  logic        [DeadlineW-1:0]           grace;
  longint                                cycle = 0;

  // DESIGN UNDER TEST
  bfh_key_store dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .time_i         (64'(cycle)),
      .grace_i        (grace),
      .req_valid_i    (req_valid),
      .req_i          (req),
      .rsp_valid_o    (rsp_valid),
      .rsp_o          (rsp),
      .verdict_valid_i(verdict_valid),
      .verdict_pass_i (verdict_pass),
      .cmd_valid_i    (cmd_valid),
      .cmd_i          (cmd),
      .status_o       (status),
      .slots_o        (slots),
      .expiry_o       (expiry)
  );

  // VECTORS
  bit           key_aes256[Keys];
  logic [255:0] key_raw   [Keys];
  logic [ 31:0] key_salt  [Keys];
  logic [127:0] key_power [Keys] [4];

  task automatic read_keys(input string path);
    int fd;
    int count;
    int flag;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    for (int k = 0; k < Keys; k++) begin
      count = $fscanf(
          fd,
          "%d %h %h %h %h %h %h",
          flag,
          key_raw[k],
          key_salt[k],
          key_power[k][0],
          key_power[k][1],
          key_power[k][2],
          key_power[k][3]
      );
      if (count != 7) $fatal(1, "bad key line %0d", k);
      key_aes256[k] = flag[0];
    end
    $fclose(fd);
  endtask

  function automatic key_rsp_t expected_rsp(int k);
    key_rsp_t r;
    r = '0;
    r.hit = 1'b1;
    r.aes256 = key_aes256[k];
    r.key = key_raw[k];
    r.salt = key_salt[k];
    r.h1 = key_power[k][0];
    r.h2 = key_power[k][1];
    r.h3 = key_power[k][2];
    r.h4 = key_power[k][3];
    return r;
  endfunction

  // MODEL
  // Updated at each clock edge in the order the design applies them: a
  // finished load is visible to reads in the cycle of its done pulse, a
  // retire only to reads after its own cycle.
  bit                model_valid                                     [Channels] [Slots];
  logic        [7:0] model_epoch                                     [Channels] [Slots];
  int                model_key                                       [Channels] [Slots];
  bit                pending = 0;
  int                pending_channel;
  int                pending_slot;
  logic        [7:0] pending_epoch;
  int                pending_key;
  longint            pending_since;
  bit                retire_last = 0;
  bit                check_refused = 0;
  bit                expect_refused;
  expect_t           expected                                        [   Lines] [    $];
  int unsigned       errors = 0;
  int unsigned       hits = 0;
  int unsigned       misses = 0;
  int unsigned       hits_during_load = 0;
  int unsigned       refusals = 0;
  int unsigned       key_hits                                        [    Keys];
  longint            load_cycles                                     [    Keys];
  int                command_key;  // key of the command being driven

  // Grace model, one window per channel. The time input is the cycle count.
  // A verdict starts the window one cycle later with the verdict's time plus
  // GRACE, the compare against the previous cycle's time is registered, and
  // the older slot is cleared in the cycle after the compare fires.
  bit                model_newer                                     [Channels];
  bit                model_committed                                 [Channels];
  bit                model_generation                                [Channels];
  bit                model_armed                                     [Channels];
  bit                model_running                                   [Channels];
  logic       [31:0] model_expiry                                    [Channels];
  bit                model_expired                                   [Channels];
  use_t              uses                                            [   Lines] [$];
  verdict_t          verdicts                                        [   Lines] [$];
  longint            last_due                                        [   Lines];
  start_t            starts                                          [$];
  start_t            starts_next                                     [$];  // from this cycle
  int unsigned       verdict_passes = 0;
  int unsigned       windows_started = 0;
  int unsigned       windows_expired = 0;
  int unsigned       windows_stopped = 0;
  int unsigned       older_passes = 0;  // verdicts on an older slot
  int unsigned       grace_hits = 0;  // reads of a slot in grace
  int unsigned       pass_percent = 80;

  function automatic void model_reset();
    foreach (model_valid[c, s]) model_valid[c][s] = 1'b0;
    foreach (model_newer[c]) begin
      model_newer[c] = 0;
      model_committed[c] = 0;
      model_generation[c] = 0;
      model_armed[c] = 0;
      model_running[c] = 0;
      model_expired[c] = 0;
    end
    for (int l = 0; l < Lines; l++) begin
      uses[l].delete();
      verdicts[l].delete();
      expected[l].delete();
      last_due[l] = 0;
    end
    starts.delete();
    starts_next.delete();
    pending = 0;
    retire_last = 0;
    check_refused = 0;
  endfunction

  // one step of the grace model at the end of a cycle, before its commands
  function automatic void grace_step(bit retire_now, int retire_channel);
    start_t st;
    bit expire_now[Channels];
    logic [31:0] distance;
    for (int c = 0; c < Channels; c++) begin
      expire_now[c] = model_expired[c] && model_running[c];
      distance = 32'(cycle - 1) - model_expiry[c];
      model_expired[c] = model_running[c] && !expire_now[c]
          && !(retire_now && retire_channel == c) && !distance[31];
    end
    // starts from the previous cycle's verdicts
    while (starts.size() != 0) begin
      st = starts.pop_front();
      if (model_armed[st.channel] && model_generation[st.channel] == st.generation) begin
        model_armed[st.channel] = 0;
        if (model_valid[st.channel][0] && model_valid[st.channel][1]
            && !(retire_now && retire_channel == st.channel)) begin
          model_running[st.channel] = 1;
          model_expiry[st.channel] = st.expiry;
          windows_started++;
        end
      end
    end
    for (int c = 0; c < Channels; c++) begin
      if (expire_now[c]) begin
        model_valid[c][!model_newer[c]] = 1'b0;
        model_running[c] = 0;
        windows_expired++;
      end
    end
    starts = starts_next;
    starts_next.delete();
  endfunction

  always @(posedge clk) begin
    bit done_commit;
    expect_t e;
    cycle <= cycle + 1;
    if (rst_n) begin
      // Status of this cycle
      done_commit = status.done && pending && !retire_last;
      if (status.busy !== (pending && !done_commit)) begin
        $error("busy %b expected %b", status.busy, pending && !done_commit);
        errors++;
      end
      if (check_refused && status.refused !== expect_refused) begin
        $error("refused %b expected %b", status.refused, expect_refused);
        errors++;
      end
      check_refused = 0;
      if (done_commit) begin
        model_valid[pending_channel][pending_slot] = 1'b1;
        model_epoch[pending_channel][pending_slot] = pending_epoch;
        model_key[pending_channel][pending_slot] = pending_key;
        load_cycles[pending_key] = cycle - pending_since;
        pending = 0;
      end

      // Grace state seen by software
      for (int c = 0; c < Channels; c++) begin
        for (int s = 0; s < Slots; s++) begin
          if (slots[c][s].grace !== (model_running[c] && model_newer[c] != s)) begin
            $error("channel %0d slot %0d: grace %b expected %b", c, s, slots[c][s].grace,
                   model_running[c] && model_newer[c] != s);
            errors++;
          end
        end
        if (expiry[c] !== (model_running[c] ? model_expiry[c] : 32'h0)) begin
          $error("channel %0d: expiry %h expected %h", c, expiry[c],
                 model_running[c] ? model_expiry[c] : 32'h0);
          errors++;
        end
      end

      // Verdicts of this cycle against the slot each packet used
      for (int l = 0; l < Lines; l++) begin
        use_t u;
        start_t st;
        if (verdict_valid[l]) begin
          if (uses[l].size() == 0) begin
            $error("line %0d: verdict without a read", l);
            errors++;
          end else begin
            u = uses[l].pop_front();
            if (verdict_pass[l] && u.slot >= 0) begin
              verdict_passes++;
              if (model_armed[u.channel] && model_newer[u.channel] == u.slot
                  && model_generation[u.channel] == u.generation) begin
                st.channel = u.channel;
                st.generation = u.generation;
                st.expiry = 32'(cycle) + grace;
                starts_next.push_back(st);
              end else if (model_committed[u.channel] && model_newer[u.channel] != u.slot) begin
                older_passes++;
              end
            end
          end
        end
      end

      // Responses due now
      for (int l = 0; l < Lines; l++) begin
        if (expected[l].size() != 0 && expected[l][0].due == cycle) begin
          e = expected[l].pop_front();
          if (!rsp_valid[l]) begin
            $error("line %0d: response missing", l);
            errors++;
          end else if (rsp[l] !== e.rsp) begin
            $error("line %0d: response %h expected %h", l, rsp[l], e.rsp);
            errors++;
          end
        end else if (rsp_valid[l]) begin
          $error("line %0d: response without request", l);
          errors++;
        end
      end

      // Requests of this cycle against the model
      for (int l = 0; l < Lines; l++) begin
        if (req_valid[l]) begin
          use_t u;
          verdict_t v;
          e.due = cycle + KeyLatency;
          e.rsp = '0;
          u.channel = req[l].channel;
          u.slot = -1;
          u.generation = model_generation[req[l].channel];
          for (int s = Slots - 1; s >= 0; s--) begin
            if (model_valid[req[l].channel][s] && model_epoch[req[l].channel][s] == req[l].epoch) begin
              e.rsp = expected_rsp(model_key[req[l].channel][s]);
              key_hits[model_key[req[l].channel][s]]++;
              u.slot = s;
              if (model_running[req[l].channel] && model_newer[req[l].channel] != s) grace_hits++;
            end
          end
          uses[l].push_back(u);
          // verdicts in read order, 6 to 30 cycles after the read
          v.due = cycle + 6 + $urandom_range(24);
          if (v.due <= last_due[l]) v.due = last_due[l] + 1;
          last_due[l] = v.due;
          v.pass = (u.slot >= 0) && ($urandom_range(99) < pass_percent);
          verdicts[l].push_back(v);
          if (e.rsp.hit) begin
            hits++;
            if (pending) hits_during_load++;
          end else begin
            misses++;
          end
          expected[l].push_back(e);
        end
      end

      // Grace timers at the end of this cycle, then commands of this cycle
      grace_step(cmd_valid && cmd.cmd == KEY_CMD_RETIRE, cmd.channel);
      retire_last = 0;
      if (cmd_valid && cmd.cmd == KEY_CMD_COMMIT) begin
        expect_refused = pending || model_valid[cmd.channel][cmd.slot]
            || (model_valid[cmd.channel][!cmd.slot] && model_epoch[cmd.channel][!cmd.slot] == cmd.epoch);
        check_refused  = 1;
        if (expect_refused) begin
          refusals++;
        end else begin
          pending = 1;
          model_newer[cmd.channel] = cmd.slot;
          model_committed[cmd.channel] = 1;
          model_generation[cmd.channel] = !model_generation[cmd.channel];
          model_armed[cmd.channel] = 1;
          pending_channel = cmd.channel;
          pending_slot = cmd.slot;
          pending_epoch = cmd.epoch;
          pending_key = command_key;
          pending_since = cycle;
        end
      end
      if (cmd_valid && cmd.cmd == KEY_CMD_RETIRE) begin
        model_valid[cmd.channel][cmd.slot] = 1'b0;
        if (model_running[cmd.channel]) windows_stopped++;
        model_running[cmd.channel] = 0;
        expect_refused = 0;
        check_refused = 1;
        retire_last = 1;
        if (pending && pending_channel == cmd.channel && pending_slot == cmd.slot) pending = 0;
      end
    end
  end

  // READERS
  // Each line asks at most once every five cycles. Most requests name a
  // channel and epoch that the test has used, the rest are random.
  int unsigned       read_extra = 0;  // random cycles added to the gap
  bit                focus_on = 0;  // most reads go to one channel's two epochs
  int                focus_channel;
  logic        [7:0] focus_epoch                                       [2];
  int unsigned       read_phase = 2;  // line B's offset from line A
  int                used_channel                                      [$];
  logic        [7:0] used_epoch                                        [$];

  task automatic reader(int line);
    int wait_cycles;
    int pick;
    repeat (line * read_phase) @(posedge clk);
    forever begin
      @(posedge clk);
      #1;
      req_valid[line] = 1'b1;
      if (focus_on && $urandom_range(9) < 6) begin
        req[line].channel = ChanW'(focus_channel);
        req[line].epoch = focus_epoch[$urandom_range(1)];
      end else if (used_channel.size() != 0 && $urandom_range(9) < 7) begin
        pick = $urandom_range(used_channel.size() - 1);
        req[line].channel = ChanW'(used_channel[pick]);
        req[line].epoch = used_epoch[pick];
        // the focus channel is read only under its focus epochs
        if (focus_on && used_channel[pick] == focus_channel) begin
          req[line].epoch = focus_epoch[$urandom_range(1)];
        end
      end else begin
        req[line].channel = ChanW'($urandom);
        req[line].epoch   = 8'($urandom);
      end
      @(posedge clk);
      #1;
      req_valid[line] = 1'b0;
      req[line] = '0;
      wait_cycles = ReadGap - 2 + $urandom_range(read_extra, 0);
      repeat (wait_cycles) @(posedge clk);
    end
  endtask

  // VERDICTS
  task automatic verdict_driver(int line);
    forever begin
      @(posedge clk);
      #1;
      verdict_valid[line] = 1'b0;
      verdict_pass[line]  = 1'b0;
      if (rst_n && verdicts[line].size() != 0 && verdicts[line][0].due == cycle) begin
        verdict_valid[line] = 1'b1;
        verdict_pass[line]  = verdicts[line].pop_front().pass;
      end
    end
  endtask

  // COMMANDS
  task automatic command(key_cmd_e kind, int channel, int slot, int epoch, int k);
    @(posedge clk);
    #1;
    cmd_valid = 1'b1;
    cmd = '0;
    cmd.cmd = kind;
    cmd.channel = ChanW'(channel);
    cmd.slot = slot[0];
    cmd.epoch = 8'(epoch);
    if (kind == KEY_CMD_COMMIT) begin
      cmd.aes256 = key_aes256[k];
      cmd.key = key_raw[k];
      cmd.salt = key_salt[k];
      used_channel.push_back(channel);
      used_epoch.push_back(8'(epoch));
    end
    command_key = k;
    @(posedge clk);
    #1;
    cmd_valid = 1'b0;
    cmd = '0;
  endtask

  task automatic wait_idle();
    int waited = 0;
    while (pending && waited < LoadTimeout) begin
      @(posedge clk);
      waited++;
    end
    if (pending) begin
      $error("load did not finish");
      errors++;
    end
    repeat (3) @(posedge clk);
  endtask

  task automatic check_table();
    for (int c = 0; c < Channels; c++) begin
      for (int s = 0; s < Slots; s++) begin
        if (slots[c][s].valid !== model_valid[c][s]
            || (model_valid[c][s] && slots[c][s].epoch !== model_epoch[c][s])) begin
          $error("slot table channel %0d slot %0d: %b/%h expected %b/%h", c, s, slots[c][s].valid,
                 slots[c][s].epoch, model_valid[c][s], model_epoch[c][s]);
          errors++;
        end
      end
    end
  endtask

  task automatic wait_window(int channel, bit running, int limit);
    int waited = 0;
    while (model_running[channel] != running && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (model_running[channel] != running) begin
      $error("channel %0d: grace window %s within %0d cycles", channel,
             running ? "did not start" : "did not end", limit);
      errors++;
    end
  endtask

  task automatic expect_window(int channel, bit running);
    if (model_running[channel] != running || slots[channel][!model_newer[channel]].grace !== running) begin
      $error("channel %0d: grace window %0s expected", channel, running ? "running" : "stopped");
      errors++;
    end
  endtask

  task automatic focus(int channel, int epoch0, int epoch1);
    focus_on = 1;
    focus_channel = channel;
    focus_epoch[0] = 8'(epoch0);
    focus_epoch[1] = 8'(epoch1);
  endtask

  // GRACE SCENARIOS
  task automatic grace_scenarios();
    int started;

    // First commit of a channel starts nothing, verdicts on the older slot
    // start nothing, the first on the newer slot starts the window, and the
    // older slot goes at its expiry. AES-128 to AES-256 and back.
    grace = 32'd300;
    focus(3, 1, 1);
    command(KEY_CMD_COMMIT, 3, 0, 1, 0);
    wait_idle();
    repeat (200) @(posedge clk);
    expect_window(3, 0);
    command(KEY_CMD_COMMIT, 3, 1, 2, 4);
    wait_idle();
    started = windows_started;
    repeat (300) @(posedge clk);
    expect_window(3, 0);
    if (windows_started != started) begin
      $error("a verdict on the older slot started a window");
      errors++;
    end
    focus(3, 1, 2);
    wait_window(3, 1, 400);
    expect_window(3, 1);
    wait_window(3, 0, 400);
    check_table();
    command(KEY_CMD_COMMIT, 3, 0, 3, 6);
    wait_idle();
    focus(3, 2, 3);
    wait_window(3, 1, 400);
    wait_window(3, 0, 400);
    check_table();

    // GRACE of 0
    grace = 32'd0;
    focus(4, 10, 11);
    command(KEY_CMD_COMMIT, 4, 0, 10, 3);
    wait_idle();
    command(KEY_CMD_COMMIT, 4, 1, 11, 5);
    wait_idle();
    wait_window(4, 1, 400);
    wait_window(4, 0, 10);
    check_table();

    // Commit into the older slot during the window is refused, a retire of
    // it ends the window, and a commit then makes it the newer slot
    grace = 32'd5000;
    focus(6, 20, 21);
    command(KEY_CMD_COMMIT, 6, 0, 20, 7);
    wait_idle();
    command(KEY_CMD_COMMIT, 6, 1, 21, 8);
    wait_idle();
    wait_window(6, 1, 400);
    command(KEY_CMD_COMMIT, 6, 0, 22, 9);
    repeat (3) @(posedge clk);
    expect_window(6, 1);
    command(KEY_CMD_RETIRE, 6, 0, 0, 0);
    repeat (3) @(posedge clk);
    expect_window(6, 0);
    command(KEY_CMD_COMMIT, 6, 0, 22, 9);
    wait_idle();
    focus(6, 21, 22);
    wait_window(6, 1, 400);

    // Second rotation before the window ended: refused while both slots are
    // valid, accepted after a retire of the older slot
    command(KEY_CMD_COMMIT, 6, 1, 23, 10);
    repeat (3) @(posedge clk);
    expect_window(6, 1);
    command(KEY_CMD_RETIRE, 6, 1, 0, 0);
    command(KEY_CMD_COMMIT, 6, 1, 23, 10);
    wait_idle();
    focus(6, 22, 23);
    wait_window(6, 1, 400);

    // Retire of the newer slot stops the window and the older slot stays
    command(KEY_CMD_RETIRE, 6, 1, 0, 0);
    repeat (3) @(posedge clk);
    expect_window(6, 0);
    repeat (6000) @(posedge clk);
    check_table();
    command(KEY_CMD_COMMIT, 6, 1, 24, 11);
    wait_idle();
    focus(6, 22, 24);
    wait_window(6, 1, 400);
    wait_window(6, 0, 5400);
    check_table();

    // A newer epoch that never verifies starts nothing, and retire plus
    // commit recovers
    grace = 32'd500;
    focus(7, 30, 31);
    command(KEY_CMD_COMMIT, 7, 0, 30, 0);
    wait_idle();
    pass_percent = 0;
    command(KEY_CMD_COMMIT, 7, 1, 31, 1);
    wait_idle();
    repeat (500) @(posedge clk);
    expect_window(7, 0);
    command(KEY_CMD_RETIRE, 7, 1, 0, 0);
    command(KEY_CMD_COMMIT, 7, 1, 31, 2);
    wait_idle();
    repeat (100) @(posedge clk);
    expect_window(7, 0);
    pass_percent = 80;
    wait_window(7, 1, 400);
    wait_window(7, 0, 600);
    check_table();

    // Reset during the window clears every slot, mark and timer
    grace = 32'd100000;
    focus(8, 40, 41);
    command(KEY_CMD_COMMIT, 8, 0, 40, 4);
    wait_idle();
    command(KEY_CMD_COMMIT, 8, 1, 41, 6);
    wait_idle();
    wait_window(8, 1, 400);
    @(posedge clk);
    #1;
    rst_n = 1'b0;
    model_reset();
    #1;
    for (int c = 0; c < Channels; c++) begin
      if (slots[c] !== '0 || expiry[c] !== '0) begin
        $error("channel %0d: key state left in reset", c);
        errors++;
      end
    end
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    focus_on = 0;
    repeat (20) @(posedge clk);
    check_table();
    command(KEY_CMD_COMMIT, 8, 0, 40, 4);
    wait_idle();
    check_table();
  endtask

  initial begin
    string outdir;
    if (!$value$plusargs("outdir=%s", outdir)) $fatal(1, "no +outdir");
    read_keys({outdir, "/keys.txt"});
    foreach (key_hits[k]) key_hits[k] = 0;
    req_valid = '0;
    req = '0;
    cmd_valid = 1'b0;
    cmd = '0;
    verdict_valid = '0;
    verdict_pass = '0;
    grace = 32'd100000;
    model_reset();
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    fork
      reader(0);
      reader(1);
      verdict_driver(0);
      verdict_driver(1);
    join_none
    repeat (10) @(posedge clk);
    check_table();

    // Loads of both key sizes
    command(KEY_CMD_COMMIT, 5, 0, 7, 0);
    wait_idle();
    command(KEY_CMD_COMMIT, 5, 1, 8, 1);
    wait_idle();
    check_table();

    // Refused: slot valid, then loader busy
    command(KEY_CMD_COMMIT, 5, 0, 9, 2);
    repeat (3) @(posedge clk);
    command(KEY_CMD_COMMIT, 9, 0, 3, 2);
    command(KEY_CMD_COMMIT, 10, 0, 4, 3);
    wait_idle();

    // Refused: the other slot already holds the epoch
    command(KEY_CMD_RETIRE, 5, 0, 0, 0);
    repeat (3) @(posedge clk);
    command(KEY_CMD_COMMIT, 5, 0, 8, 2);
    wait_idle();
    check_table();

    // Retire, then the slot takes a new key
    command(KEY_CMD_RETIRE, 5, 0, 0, 0);
    repeat (20) @(posedge clk);
    command(KEY_CMD_COMMIT, 5, 0, 9, 4);
    wait_idle();
    check_table();

    // Retire of the slot under load stops the load
    command(KEY_CMD_COMMIT, 12, 1, 200, 5);
    repeat (30) @(posedge clk);
    command(KEY_CMD_RETIRE, 12, 1, 0, 0);
    repeat (5) @(posedge clk);
    command(KEY_CMD_COMMIT, 12, 1, 201, 6);
    wait_idle();

    // Both lines in the same phase, then random pacing
    read_phase = 0;
    command(KEY_CMD_COMMIT, 0, 0, 0, 7);
    wait_idle();
    command(KEY_CMD_COMMIT, 31, 1, 255, 8);
    wait_idle();
    read_extra = 6;
    command(KEY_CMD_COMMIT, 31, 0, 254, 9);
    wait_idle();
    command(KEY_CMD_COMMIT, 17, 1, 17, 10);
    wait_idle();
    command(KEY_CMD_COMMIT, 17, 0, 18, 11);
    wait_idle();
    // Retires swept across the end of a load, so one lands in the write
    // cycle and others just before and after it
    for (int delay = load_cycles[0] - 12; delay < load_cycles[0] + 12; delay++) begin
      command(KEY_CMD_COMMIT, 20, 0, delay, 0);
      repeat (delay - 1) @(posedge clk);
      command(KEY_CMD_RETIRE, 20, 0, 0, 0);
      wait_idle();
      check_table();
    end
    repeat (400) @(posedge clk);
    check_table();

    grace_scenarios();
    repeat (100) @(posedge clk);
    check_table();

    if (windows_started < 8 || windows_expired < 5 || windows_stopped < 3 || older_passes == 0
        || grace_hits == 0) begin
      $error("grace coverage: %0d started, %0d expired, %0d stopped, %0d older passes, %0d grace hits",
             windows_started, windows_expired, windows_stopped, older_passes, grace_hits);
      errors++;
    end
    if (misses == 0 || hits_during_load == 0 || refusals < 3) begin
      $error("coverage: %0d misses, %0d hits during loads, %0d refusals", misses, hits_during_load,
             refusals);
      errors++;
    end
    for (int k = 0; k < Keys; k++) begin
      if (k != 2 && k != 3 && k != 5 && key_hits[k] == 0) begin
        $error("key %0d never read", k);
        errors++;
      end
    end
    $display("MEASURE key_store load_cycles aes128=%0d aes256=%0d", load_cycles[0], load_cycles[1]);
    if (errors == 0) begin
      $display("PASS tb_key_store hits %0d (%0d during loads) misses %0d refusals %0d", hits,
               hits_during_load, misses, refusals);
      $display("PASS tb_key_store grace windows %0d started %0d expired %0d stopped, %0d reads in grace",
               windows_started, windows_expired, windows_stopped, grace_hits);
    end else begin
      $display("FAIL tb_key_store errors %0d", errors);
    end
    $finish;
  end

endmodule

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

  // DESIGN UNDER TEST
  bfh_key_store dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .req_valid_i(req_valid),
      .req_i      (req),
      .rsp_valid_o(rsp_valid),
      .rsp_o      (rsp),
      .cmd_valid_i(cmd_valid),
      .cmd_i      (cmd),
      .status_o   (status),
      .slots_o    (slots)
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
  longint            cycle = 0;
  longint            load_cycles                                     [    Keys];
  int                command_key;  // key of the command being driven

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
          e.due = cycle + KeyLatency;
          e.rsp = '0;
          for (int s = Slots - 1; s >= 0; s--) begin
            if (model_valid[req[l].channel][s] && model_epoch[req[l].channel][s] == req[l].epoch) begin
              e.rsp = expected_rsp(model_key[req[l].channel][s]);
              key_hits[model_key[req[l].channel][s]]++;
            end
          end
          if (e.rsp.hit) begin
            hits++;
            if (pending) hits_during_load++;
          end else begin
            misses++;
          end
          expected[l].push_back(e);
        end
      end

      // Commands of this cycle
      retire_last = 0;
      if (cmd_valid && cmd.cmd == KEY_CMD_COMMIT) begin
        expect_refused = pending || model_valid[cmd.channel][cmd.slot]
            || (model_valid[cmd.channel][!cmd.slot] && model_epoch[cmd.channel][!cmd.slot] == cmd.epoch);
        check_refused  = 1;
        if (expect_refused) begin
          refusals++;
        end else begin
          pending = 1;
          pending_channel = cmd.channel;
          pending_slot = cmd.slot;
          pending_epoch = cmd.epoch;
          pending_key = command_key;
          pending_since = cycle;
        end
      end
      if (cmd_valid && cmd.cmd == KEY_CMD_RETIRE) begin
        model_valid[cmd.channel][cmd.slot] = 1'b0;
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
      if (used_channel.size() != 0 && $urandom_range(9) < 7) begin
        pick = $urandom_range(used_channel.size() - 1);
        req[line].channel = ChanW'(used_channel[pick]);
        req[line].epoch = used_epoch[pick];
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

  initial begin
    string outdir;
    if (!$value$plusargs("outdir=%s", outdir)) $fatal(1, "no +outdir");
    read_keys({outdir, "/keys.txt"});
    foreach (key_hits[k]) key_hits[k] = 0;
    req_valid = '0;
    req = '0;
    cmd_valid = 1'b0;
    cmd = '0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    fork
      reader(0);
      reader(1);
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
    end else begin
      $display("FAIL tb_key_store errors %0d", errors);
    end
    $finish;
  end

endmodule

// Key slots per channel, key snapshots for both lines and the key loader.
module bfh_key_store #(
    parameter bfh_pkg::bfh_cfg_t Cfg = bfh_pkg::BfhCfgEnc,
    parameter type key_req_t = bfh_pkg::key_req_t,
    parameter type key_rsp_t = bfh_pkg::key_rsp_t,
    parameter type key_cmd_t = bfh_pkg::key_cmd_t,
    parameter type key_status_t = bfh_pkg::key_status_t,
    parameter type key_slot_t = bfh_pkg::key_slot_t,
    parameter type key_expiry_t = bfh_pkg::key_expiry_t,
    parameter int unsigned Lines = 2
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic        [bfh_pkg::DeadlineW-1:0]      time_i,           // low bits
    input  logic        [bfh_pkg::DeadlineW-1:0]      grace_i,
    input  logic        [             Lines-1:0]      req_valid_i,
    input  key_req_t    [             Lines-1:0]      req_i,
    output logic        [             Lines-1:0]      rsp_valid_o,
    output key_rsp_t    [             Lines-1:0]      rsp_o,
    input  logic        [             Lines-1:0]      verdict_valid_i,
    input  logic        [             Lines-1:0]      verdict_pass_i,
    input  logic                                      cmd_valid_i,
    input  key_cmd_t                                  cmd_i,
    output key_status_t                               status_o,
    output key_slot_t   [      Cfg.Channels-1:0][1:0] slots_o,
    output key_expiry_t [      Cfg.Channels-1:0]      expiry_o
);

  import bfh_pkg::*;

  localparam int unsigned Channels = Cfg.Channels;
  localparam int unsigned ChanBits = $clog2(Channels);
  localparam int unsigned Slots = 2;
  localparam int unsigned Entries = Channels * Slots;
  localparam int unsigned AddrW = $clog2(Entries);
  localparam int unsigned ReadGap = KeyReadGap;  // cycles between two reads of one line, at least
  // Key reads of one line path waiting for their verdicts. A read comes at
  // most every ReadGap cycles and its verdict about 20 cycles later.
  localparam int unsigned UseDepth = 8;

  typedef struct packed {
    logic [255:0]     key;
    logic [31:0]      salt;
    logic [BeatW-1:0] h1;
    logic [BeatW-1:0] h2;
    logic [BeatW-1:0] h3;
    logic [BeatW-1:0] h4;
  } entry_t;

  localparam int unsigned EntryW = $bits(entry_t);

  // slot read by a packet, held until its verdict
  typedef struct packed {
    logic [ChanBits-1:0] channel;
    logic                slot;
    logic                generation;  // channel's commit generation at the read
  } slot_use_t;

  typedef enum logic [1:0] {
    LOAD_IDLE   = 2'd0,
    LOAD_CIPHER = 2'd1,
    LOAD_POWER  = 2'd2,
    LOAD_WRITE  = 2'd3
  } load_state_e;

  // SLOT STATE
  logic                        slot_valid                            [Channels] [Slots];
  logic        [   EpochW-1:0] slot_epoch                            [Channels] [Slots];
  logic                        slot_aes256                           [Channels] [Slots];
  logic        [  Entries-1:0] slot_clear;

  // GRACE WINDOW, one timer per channel
  logic        [ Channels-1:0] newer;  // slot of the last commit
  logic        [ Channels-1:0] generation;  // toggles at each commit
  logic        [ Channels-1:0] armed;  // newer slot not yet verified
  logic        [ Channels-1:0] running;
  logic        [DeadlineW-1:0] expiry                                [Channels];
  logic        [ Channels-1:0] expired_q;
  logic        [ Channels-1:0] expire;
  logic        [ Channels-1:0] reached;  // time at or past expiry
  logic        [ Channels-1:0] retired;  // retire of either slot
  logic        [ Channels-1:0] start;
  logic        [DeadlineW-1:0] time_q;
  logic        [DeadlineW-1:0] start_expiry_q;  // time plus GRACE
  logic        [    Lines-1:0] verified_q;
  slot_use_t   [    Lines-1:0] verified_use_q;

  // COMMANDS AND LOADER
  logic                        is_commit;
  logic                        is_retire;
  logic                        commit_refused;
  logic                        commit_accept;
  logic                        cancel;
  load_state_e                 load_state;
  logic        [ ChanBits-1:0] load_channel;
  logic                        load_slot;
  logic        [   EpochW-1:0] load_epoch;
  logic                        load_aes256;
  entry_t                      load_entry;
  logic        [          2:0] load_power;  // power of H being made
  logic                        write;
  logic        [    AddrW-1:0] write_addr;
  logic                        cipher_busy;
  logic                        cipher_done;
  logic        [    BeatW-1:0] cipher_block;
  logic                        mult_start;
  logic                        mult_busy;
  logic                        mult_done;
  logic        [    BeatW-1:0] mult_product;
  logic                        refused_q;
  logic                        done_q;

  // READS
  logic        [    Lines-1:0] read;

  assign is_commit = cmd_valid_i && (cmd_i.cmd == KEY_CMD_COMMIT);
  assign is_retire = cmd_valid_i && (cmd_i.cmd == KEY_CMD_RETIRE);
  assign commit_refused = is_commit
      && ((load_state != LOAD_IDLE) || slot_valid[cmd_i.channel][cmd_i.slot]
          || (slot_valid[cmd_i.channel][!cmd_i.slot]
              && (slot_epoch[cmd_i.channel][!cmd_i.slot] == cmd_i.epoch)));
  assign commit_accept = is_commit && !commit_refused;

  // A retire of the slot being loaded stops the load, so the slot stays
  // invalid as the host asked.
  assign cancel = is_retire && (load_state != LOAD_IDLE) && (cmd_i.channel == load_channel)
      && (cmd_i.slot == load_slot);

  // SLOT INVALIDATION
  always_comb begin
    slot_clear = '0;
    if (is_retire) begin
      slot_clear[{cmd_i.channel, cmd_i.slot}] = 1'b1;
    end
    for (int c = 0; c < Channels; c++) begin
      if (expire[c]) begin
        slot_clear[c*Slots+int'(!newer[c])] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < Channels; c++) begin
        for (int s = 0; s < Slots; s++) begin
          slot_valid[c][s]  <= 1'b0;
          slot_epoch[c][s]  <= '0;
          slot_aes256[c][s] <= 1'b0;
        end
      end
    end else begin
      for (int c = 0; c < Channels; c++) begin
        for (int s = 0; s < Slots; s++) begin
          if (slot_clear[c*Slots+s]) begin
            slot_valid[c][s] <= 1'b0;
          end else if (write && write_addr == AddrW'(c * Slots + s)) begin
            slot_valid[c][s]  <= 1'b1;
            slot_epoch[c][s]  <= load_epoch;
            slot_aes256[c][s] <= load_aes256;
          end
        end
      end
    end
  end

  for (genvar c = 0; c < Channels; c++) begin : gen_slots
    for (genvar s = 0; s < Slots; s++) begin : gen_slot
      assign slots_o[c][s] = '{
              valid: slot_valid[c][s],
              grace: running[c] && (newer[c] != 1'(s)),
              epoch: slot_epoch[c][s]
          };
    end
  end

  // VERDICTS AGAINST THE SLOT USED
  // Every key read belongs to one START record and every START gets one
  // GHASH verdict in order, so the slot a packet used is queued at its read
  // and popped by its verdict.
  for (genvar l = 0; l < Lines; l++) begin : gen_use
    slot_use_t                          use_push;
    slot_use_t                          use_head;
    logic                               use_ready;
    logic                               use_valid;
    logic                               use_pass;
    logic                               use_newer;
    logic      [$clog2(UseDepth+1)-1:0] use_count;

    assign use_push = '{
            channel: req_i[l].channel,
            slot:
            !(
            slot_valid[req_i[l].channel][0] && (slot_epoch[req_i[l].channel][0] == req_i[l].epoch)
            ),
            generation: generation[req_i[l].channel]
        };

    bfh_fifo #(
        .T    (slot_use_t),
        .Depth(UseDepth)
    ) use_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_valid_i (req_valid_i[l]),
        .in_ready_o (use_ready),
        .in_data_i  (use_push),
        .out_valid_o(use_valid),
        .out_ready_i(verdict_valid_i[l]),
        .out_data_o (use_head),
        .count_o    (use_count)
    );

    // A verdict that fails or that used a slot other than the armed newer
    // one of its commit generation starts nothing.
    assign use_pass = verdict_valid_i[l] && verdict_pass_i[l] && use_valid;
    assign use_newer = armed[use_head.channel] && (newer[use_head.channel] == use_head.slot)
        && (generation[use_head.channel] == use_head.generation);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        verified_q[l] <= 1'b0;
      end else begin
        verified_q[l] <= use_pass && use_newer;
      end
    end

    always_ff @(posedge clk_i) begin
      verified_use_q[l] <= use_head;
    end

`ifndef SYNTHESIS
    assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid_i[l] |-> use_ready)
    else $error("bfh_key_store: line %0d slot use queue overflow", l);

    assert property (@(posedge clk_i) disable iff (!rst_ni) verdict_valid_i[l] |-> use_count != '0)
    else $error("bfh_key_store: line %0d verdict without a key read", l);
`endif
  end

  // GRACE TIMERS
  // The expiry sum and the 32 compares each take a register stage, so a
  // window starts one cycle after its verdict with the verdict's time and an
  // expired slot is cleared two cycles after time reaches the expiry.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      time_q         <= '0;
      start_expiry_q <= '0;
    end else begin
      time_q         <= time_i;
      start_expiry_q <= time_i + grace_i;
    end
  end

  always_comb begin
    for (int c = 0; c < Channels; c++) begin
      retired[c] = is_retire && (cmd_i.channel == ChanBits'(c));
      start[c]   = 1'b0;
      for (int l = 0; l < Lines; l++) begin
        if (verified_q[l] && (verified_use_q[l].channel == ChanBits'(c))
            && (verified_use_q[l].generation == generation[c])) begin
          start[c] = armed[c];
        end
      end
      expire[c] = expired_q[c] && running[c];
    end
  end

  // Expiries are compared as signed distances, so GRACE stays below 2^31.
  for (genvar c = 0; c < Channels; c++) begin : gen_reach
    logic [DeadlineW-1:0] distance;
    assign distance   = time_q - expiry[c];
    assign reached[c] = !distance[DeadlineW-1];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      newer      <= '0;
      generation <= '0;
      armed      <= '0;
      running    <= '0;
      expired_q  <= '0;
      for (int c = 0; c < Channels; c++) begin
        expiry[c] <= '0;
      end
    end else begin
      for (int c = 0; c < Channels; c++) begin
        expired_q[c] <= running[c] && !expire[c] && !retired[c] && reached[c];

        if (commit_accept && (cmd_i.channel == ChanBits'(c))) begin
          newer[c]      <= cmd_i.slot;
          generation[c] <= !generation[c];
          armed[c]      <= 1'b1;
        end else if (start[c]) begin
          armed[c] <= 1'b0;
        end

        // A retire of either slot ends the window, and one in the cycle of
        // the starting verdict keeps it from starting.
        if (retired[c] || expire[c]) begin
          running[c] <= 1'b0;
        end else if (start[c] && slot_valid[c][0] && slot_valid[c][1]) begin
          running[c] <= 1'b1;
          expiry[c]  <= start_expiry_q;
        end
      end
    end
  end

  for (genvar c = 0; c < Channels; c++) begin : gen_expiry
    assign expiry_o[c] = running[c] ? expiry[c] : '0;
  end

  // LOADER
  // H = E_K(0) from the iterative AES core, then H^2, H^3 and H^4 by
  // repeated multiplies with H. The entry waits for a cycle in which neither
  // line reads and then goes into both RAM copies at once.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_state <= LOAD_IDLE;
      load_power <= '0;
    end else if (cancel) begin
      load_state <= LOAD_IDLE;
    end else begin
      unique case (load_state)
        LOAD_IDLE: begin
          if (commit_accept) begin
            load_state <= LOAD_CIPHER;
          end
        end
        LOAD_CIPHER: begin
          if (cipher_done) begin
            load_state <= LOAD_POWER;
            load_power <= 3'd2;
          end
        end
        LOAD_POWER: begin
          if (mult_done) begin
            load_power <= load_power + 1'b1;
            if (load_power == 3'd4) begin
              load_state <= LOAD_WRITE;
            end
          end
        end
        LOAD_WRITE: begin
          if (write) begin
            load_state <= LOAD_IDLE;
          end
        end
        default: load_state <= LOAD_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (commit_accept) begin
      load_channel    <= cmd_i.channel;
      load_slot       <= cmd_i.slot;
      load_epoch      <= cmd_i.epoch;
      load_aes256     <= cmd_i.aes256;
      load_entry.key  <= cmd_i.aes256 ? cmd_i.key : {cmd_i.key[255:128], 128'h0};
      load_entry.salt <= cmd_i.salt;
    end
    if (load_state == LOAD_CIPHER && cipher_done) begin
      load_entry.h1 <= cipher_block;
    end
    if (load_state == LOAD_POWER && mult_done) begin
      unique case (load_power)
        3'd2: load_entry.h2 <= mult_product;
        3'd3: load_entry.h3 <= mult_product;
        default: load_entry.h4 <= mult_product;
      endcase
    end
  end

  bfh_key_aes cipher (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .start_i (commit_accept),
      .stop_i  (cancel),
      .aes256_i(cmd_i.aes256),
      .key_i   (cmd_i.key),
      .block_i ('0),
      .busy_o  (cipher_busy),
      .done_o  (cipher_done),
      .block_o (cipher_block)
  );

  assign mult_start = !cancel && ((load_state == LOAD_CIPHER && cipher_done)
      || (load_state == LOAD_POWER && mult_done && load_power != 3'd4));

  bfh_gf_serial #(
      .DigitW(4)
  ) mult (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .start_i  (mult_start),
      .stop_i   (cancel),
      .a_i      ((load_state == LOAD_CIPHER) ? cipher_block : mult_product),
      .b_i      ((load_state == LOAD_CIPHER) ? cipher_block : load_entry.h1),
      .busy_o   (mult_busy),
      .done_o   (mult_done),
      .product_o(mult_product)
  );

  assign write = (load_state == LOAD_WRITE) && (req_valid_i == '0) && !cancel;
  assign write_addr = {load_channel, load_slot};

  // LINE READS
  // The slot whose epoch matches is read in the request cycle, the RAM
  // answers one cycle later and the response register holds it for the
  // line. A miss reads nothing and answers all zeros.
  for (genvar l = 0; l < Lines; l++) begin : gen_line
    logic   [ChanBits-1:0] channel;
    logic                  match0;
    logic                  match1;
    logic                  hit;
    logic                  slot;
    logic                  read_valid;
    logic                  read_hit;
    logic                  read_aes256;
    entry_t                rdata;

    assign channel = req_i[l].channel;
    assign match0 = slot_valid[channel][0] && (slot_epoch[channel][0] == req_i[l].epoch);
    assign match1 = slot_valid[channel][1] && (slot_epoch[channel][1] == req_i[l].epoch);
    assign hit = match0 || match1;
    assign slot = !match0;
    assign read[l] = req_valid_i[l] && hit;

    bfh_ram_sp #(
        .Words(Entries),
        .Width(EntryW)
    ) ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .en_i   (read[l] || write),
        .we_i   (write),
        .addr_i (write ? write_addr : {channel, slot}),
        .wdata_i(load_entry),
        .rdata_o(rdata)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_valid     <= 1'b0;
        read_hit       <= 1'b0;
        rsp_valid_o[l] <= 1'b0;
      end else begin
        read_valid     <= req_valid_i[l];
        read_hit       <= read[l];
        rsp_valid_o[l] <= read_valid;
      end
    end

    always_ff @(posedge clk_i) begin
      if (read[l]) begin
        read_aes256 <= slot_aes256[channel][slot];
      end
      if (read_valid) begin
        rsp_o[l] <= '0;
        if (read_hit) begin
          rsp_o[l].hit    <= 1'b1;
          rsp_o[l].aes256 <= read_aes256;
          rsp_o[l].key    <= rdata.key;
          rsp_o[l].salt   <= rdata.salt;
          rsp_o[l].h1     <= rdata.h1;
          rsp_o[l].h2     <= rdata.h2;
          rsp_o[l].h3     <= rdata.h3;
          rsp_o[l].h4     <= rdata.h4;
        end
      end
    end
  end

  // STATUS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refused_q <= 1'b0;
      done_q    <= 1'b0;
    end else begin
      if (is_commit || is_retire) begin
        refused_q <= commit_refused;
      end
      done_q <= write || is_retire;
    end
  end

  assign status_o = '{busy: load_state != LOAD_IDLE, refused: refused_q, done: done_q};

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar l = 0; l < Lines; l++) begin : gen_line_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(req_valid_i[l]))
    else $error("bfh_key_store: unknown request valid");
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     req_valid_i[l] |=> !req_valid_i[l] [* (ReadGap - 1)])
    else $error("bfh_key_store: line %0d reads more often than once in %0d cycles", l, ReadGap);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     req_valid_i[l] |-> ##(KeyLatency) rsp_valid_o[l])
    else $error("bfh_key_store: response latency");
    assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_o[l] |-> $past(
        req_valid_i[l], KeyLatency
    ))
    else $error("bfh_key_store: response without request");
    assert property (@(posedge clk_i) disable iff (!rst_ni) write |-> !read[l])
    else $error("bfh_key_store: loader write in a read cycle");
    assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_o[l] |-> !$isunknown(
        rsp_o[l]
    ))
    else $error("bfh_key_store: unknown response");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(cmd_valid_i))
  else $error("bfh_key_store: unknown command valid");
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_valid_i |-> !$isunknown(
      {cmd_i.cmd, cmd_i.channel, cmd_i.slot}
  ))
  else $error("bfh_key_store: unknown command");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   write |-> !slot_valid[load_channel][load_slot])
  else $error("bfh_key_store: loader writes a valid slot");
  assert property (@(posedge clk_i) disable iff (!rst_ni) write |-> !$isunknown(load_entry))
  else $error("bfh_key_store: unknown key material written");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   load_state == LOAD_CIPHER |-> cipher_busy || cipher_done)
  else $error("bfh_key_store: waiting for a cipher that is not running");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   load_state == LOAD_POWER |-> mult_busy || mult_done)
  else $error("bfh_key_store: waiting for a multiply that is not running");
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit_accept |=> status_o.busy)
  else $error("bfh_key_store: commit accepted without starting the loader");
  for (genvar c = 0; c < Channels; c++) begin : gen_grace_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     running[c] |-> slot_valid[c][0] && slot_valid[c][1])
    else $error("bfh_key_store: channel %0d in grace without both slots", c);
    assert property (@(posedge clk_i) disable iff (!rst_ni) running[c] |-> !armed[c])
    else $error("bfh_key_store: channel %0d in grace and still armed", c);
    assert property (@(posedge clk_i) disable iff (!rst_ni) expire[c] |=> !slot_valid[c][!newer[c]])
    else $error("bfh_key_store: channel %0d expiry left the older slot valid", c);
  end
`endif

endmodule

// Key staging registers, key commands with their refusal, and key status reads.
module bfh_csr_keys #(
    parameter bfh_pkg::bfh_cfg_t Cfg          = bfh_pkg::BfhCfgEnc,
    parameter type               key_cmd_t    = bfh_pkg::key_cmd_t,
    parameter type               key_status_t = bfh_pkg::key_status_t,
    parameter type               key_slot_t   = bfh_pkg::key_slot_t,
    parameter type               key_expiry_t = bfh_pkg::key_expiry_t,
    parameter type               write_t      = bfh_csr_pkg::write_t,
    parameter type               target_t     = bfh_csr_pkg::target_t
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  write_t                              write_i,
    output logic                                refuse_o,         // with write_i
    input  target_t                             read_i,
    output logic        [            31:0]      read_word_o,
    output logic                                key_cmd_valid_o,
    output key_cmd_t                            key_cmd_o,
    // The loader's done pulse is not shown in a register.
    /* verilator lint_off UNUSEDSIGNAL */
    input  key_status_t                         key_status_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  key_slot_t   [Cfg.Channels-1:0][1:0] key_slots_i,
    input  key_expiry_t [Cfg.Channels-1:0]      key_expiry_i
);

  import bfh_pkg::*;
  import bfh_csr_pkg::*;

  localparam int unsigned Channels = Cfg.Channels;
  localparam int unsigned ChanBits = $clog2(Channels);
  localparam int unsigned KeyWords = 8;

  typedef struct packed {
    logic [ChanBits-1:0] channel;
    logic                slot;
    logic [EpochW-1:0]   epoch;
    logic                aes256;
  } key_ctrl_t;

  // KEY COMMAND
  // The commit is checked against the slot table and the loader here, so a
  // refusal is answered on the bus. A command sent in the previous cycle
  // counts as busy, because the loader shows busy one cycle after it.
  logic      [ 31:0] key_word_q      [KeyWords];
  logic      [ 31:0] key_salt_q;
  key_ctrl_t         key_ctrl_q;
  logic              key_cmd_valid_q;
  key_cmd_t          key_cmd_q;
  logic              key_refused_q;
  logic              key_sent_q;
  logic              key_cmd_write;
  logic              key_commit;
  logic              key_retire;
  logic              key_refuse;
  logic              key_same_epoch;
  logic              key_busy;
  logic      [255:0] key_staged;
  logic      [ 31:0] wdata;
  logic      [  3:0] wstrb;

  assign wdata = write_i.data;
  assign wstrb = write_i.strobe;

  assign key_busy = key_status_i.busy || key_cmd_valid_q;
  assign key_cmd_write = (write_i.name == REG_KEY_CMD) && wstrb[0];
  assign key_commit = key_cmd_write && (wdata[7:0] == 8'(KEY_CMD_COMMIT));
  assign key_retire = key_cmd_write && (wdata[7:0] == 8'(KEY_CMD_RETIRE));
  // A commit is also refused when the other slot already holds the epoch,
  // because a header epoch must select exactly one slot.
  assign key_same_epoch = key_slots_i[key_ctrl_q.channel][!key_ctrl_q.slot].valid &&
      (key_slots_i[key_ctrl_q.channel][!key_ctrl_q.slot].epoch == key_ctrl_q.epoch);
  assign key_refuse = key_cmd_write && !key_retire &&
      (!key_commit || key_busy || key_slots_i[key_ctrl_q.channel][key_ctrl_q.slot].valid ||
       key_same_epoch);

  always_comb begin
    for (int k = 0; k < KeyWords; k++) begin
      key_staged[255-32*k-:32] = key_word_q[k];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key_cmd_valid_q <= 1'b0;
      key_cmd_q       <= '0;
      key_refused_q   <= 1'b0;
      key_sent_q      <= 1'b0;
    end else begin
      key_cmd_valid_q <= 1'b0;
      if ((key_commit || key_retire) && !key_refuse) begin
        key_cmd_valid_q   <= 1'b1;
        key_cmd_q         <= '0;
        key_cmd_q.cmd     <= key_commit ? KEY_CMD_COMMIT : KEY_CMD_RETIRE;
        key_cmd_q.channel <= key_ctrl_q.channel;
        key_cmd_q.slot    <= key_ctrl_q.slot;
        key_cmd_q.epoch   <= key_ctrl_q.epoch;
        key_cmd_q.aes256  <= key_ctrl_q.aes256;
        key_cmd_q.key     <= key_staged;
        key_cmd_q.salt    <= key_salt_q;
        key_refused_q     <= 1'b0;
        key_sent_q        <= 1'b1;
      end else if (key_refuse) begin
        key_refused_q <= 1'b1;
        key_sent_q    <= 1'b0;
      end
    end
  end

  assign key_cmd_valid_o = key_cmd_valid_q;
  assign key_cmd_o       = key_cmd_q;
  assign refuse_o        = key_refuse;

  // KEY STAGING
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = 0; k < KeyWords; k++) begin
        key_word_q[k] <= '0;
      end
      key_salt_q <= '0;
      key_ctrl_q <= '0;
    end else begin
      if ((write_i.name == REG_KEY_WORD)) begin
        key_word_q[write_i.index[2:0]] <= merge(key_word_q[write_i.index[2:0]], wdata, wstrb);
      end
      if ((write_i.name == REG_KEY_SALT)) key_salt_q <= merge(key_salt_q, wdata, wstrb);
      if ((write_i.name == REG_KEY_CTRL)) begin
        key_ctrl_q.channel <= ChanBits'(merge(32'(key_ctrl_q.channel), wdata, wstrb));
        key_ctrl_q.slot    <= wstrb[1] ? wdata[8] : key_ctrl_q.slot;
        key_ctrl_q.epoch   <= wstrb[2] ? wdata[23:16] : key_ctrl_q.epoch;
        key_ctrl_q.aes256  <= wstrb[3] ? wdata[24] : key_ctrl_q.aes256;
      end
    end
  end

  // READS
  // Only the name and index of a read select a word here
  logic unused_read;
  assign unused_read = ^{read_i.counter, read_i.line, read_i.high};

  always_comb begin
    logic [ChanBits-1:0] channel;
    key_slot_t [1:0] slot_pair;
    channel = read_i.index[ChanBits-1:0];
    slot_pair = key_slots_i[channel];
    read_word_o = '0;
    unique case (read_i.name)
      REG_KEY_CTRL: begin
        read_word_o[ChanBits-1:0] = key_ctrl_q.channel;
        read_word_o[8]            = key_ctrl_q.slot;
        read_word_o[23:16]        = key_ctrl_q.epoch;
        read_word_o[24]           = key_ctrl_q.aes256;
      end
      REG_KEY_STATUS: begin
        read_word_o[0] = key_busy;
        read_word_o[1] = key_refused_q || (key_sent_q && key_status_i.refused);
      end
      REG_KEY_SLOT: begin
        read_word_o[0]     = slot_pair[0].valid;
        read_word_o[1]     = slot_pair[0].grace;
        read_word_o[15:8]  = slot_pair[0].epoch;
        read_word_o[16]    = slot_pair[1].valid;
        read_word_o[17]    = slot_pair[1].grace;
        read_word_o[31:24] = slot_pair[1].epoch;
      end
      REG_KEY_GRACE: read_word_o = key_expiry_i[channel];
      default: read_word_o = '0;
    endcase
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) key_cmd_valid_o |=> !key_cmd_valid_o)
  else $error("bfh_csr: key command longer than one cycle");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   key_cmd_valid_o && (key_cmd_o.cmd == KEY_CMD_COMMIT) |->
                   !key_slots_i[key_cmd_o.channel][key_cmd_o.slot].valid)
  else $error("bfh_csr: commit into a valid slot");
  if (Cfg.Encrypted == 0) begin : g_clear_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni) !key_cmd_valid_o)
    else $error("bfh_csr: key command in the clear build");
  end
`endif

endmodule

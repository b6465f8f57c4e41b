// Front stream of a verdict buffer, whose slots send the first message of each led pooled delivery.
module bfh_verdict_front #(
    parameter  bfh_pkg::bfh_cfg_t Cfg        = bfh_pkg::BfhCfgEnc,
    // Descriptor record of bfh_verdict_buf
    parameter  type               held_t     = logic,
    parameter  type               disp_t     = bfh_pkg::disp_t,
    parameter  type               src_beat_t = bfh_pkg::src_beat_t,
    localparam int unsigned       Fronts     = bfh_pkg::LineFronts,
    localparam int unsigned       PktAddrW   = $clog2(Cfg.HoldPackets),
    localparam int unsigned       PktPtrW    = PktAddrW + 1,
    localparam int unsigned       BeatAddrW  = $clog2(Cfg.HoldBeats),
    localparam int unsigned       BeatPtrW   = BeatAddrW + 2
) (
    input logic clk_i,
    input logic rst_ni,

    // Pool entries as they enter through the late slot
    input logic                 late_pool_i,
    input logic                 late_led_i,   // pooled with nothing of its channel ahead
    input logic  [PktAddrW-1:0] late_id_i,
    input disp_t                late_i,

    // Pool walk: the entry at the pointer, read by the owner of the pool
    output logic  [PktAddrW-1:0] ptr_o,
    output logic  [ PktPtrW-1:0] unseen_o,     // pool entries not yet seen
    input  disp_t                ptr_entry_i,
    input  logic  [PktAddrW-1:0] ptr_link_i,

    // Packets to load ahead while every stream is taken
    input logic                     streams_taken_i,
    input logic [1:0]               offer_valid_i,
    input logic [1:0][PktAddrW-1:0] offer_id_i,

    // Descriptor and plaintext reads
    output logic  [        Fronts-1:0]                     desc_want_o,
    output logic  [        Fronts-1:0][      PktAddrW-1:0] desc_addr_o,
    input  logic  [        Fronts-1:0]                     desc_grant_i,
    input  held_t                                          desc_i,
    output logic  [        Fronts-1:0]                     fetch_want_o,
    output logic  [        Fronts-1:0][     BeatAddrW-1:0] fetch_addr_o,
    input  logic  [        Fronts-1:0]                     fetch_grant_i,
    input  logic  [               1:0][bfh_pkg::BeatW-1:0] bank_data_i,
    input  logic                                           beat_in_i,
    input  logic  [bfh_pkg::BeatW-1:0]                     beat_data_i,
    input  logic  [      BeatPtrW-1:0]                     write_ptr_i,

    // Slots to deliver
    output logic      [Fronts-1:0] front_valid_o,
    input  logic      [Fronts-1:0] front_ready_i,
    output src_beat_t [Fronts-1:0] front_o,
    input  logic      [Fronts-1:0] front_go_i,     // the offered first beat's ticket is due
    input  logic      [Fronts-1:0] front_done_i,   // the slot's first message has left

    // Led state of the packets
    output logic                                   take_o,         // a led delivery is taken
    output logic [PktAddrW-1:0]                    take_id_o,
    output logic [  Fronts-1:0]                    decline_o,      // a slot gives its delivery up
    output logic [  Fronts-1:0]                    sent_o,         // a slot has sent its message
    output logic [  Fronts-1:0][     PktAddrW-1:0] slot_id_o,      // packet of the decline or send
    output logic [  Fronts-1:0][bfh_pkg::LenW-1:0] first_end_o,    // second message's text byte
    output logic [  Fronts-1:0][     PktAddrW-1:0] report_id_o,    // packet of the slot's report
    output logic [  Fronts-1:0]                    report_whole_o  // it was sent whole
);

  import bfh_pkg::*;

  localparam int unsigned FrontW = (Fronts > 1) ? $clog2(Fronts) : 1;

  // POOL WALK
  // The front stream sees the pool's entries in order. It takes a led
  // delivery into a free slot and passes any other. A slot is free from
  // deliver's report of its first message until its next take. A led
  // delivery that enters the pool while a slot is free and every entry has
  // been seen is taken from the late slot in that cycle.
  logic  [Cfg.HoldPackets-1:0]               led_ok_q;  // pooled with nothing of its channel ahead
  logic  [       PktAddrW-1:0]               ptr_q;
  logic  [        PktPtrW-1:0]               unseen_q;
  logic  [         Fronts-1:0]               slot_busy_q;  // the slot holds a led delivery
  logic  [         Fronts-1:0]               slot_sending_q;  // its engine still sends it
  disp_t [         Fronts-1:0]               slot_disp_q;
  logic  [         Fronts-1:0]               slot_whole_q;  // it is sent whole
  logic  [         Fronts-1:0]               slot_hand_valid;
  disp_t [         Fronts-1:0]               slot_hand;
  logic  [         Fronts-1:0]               slot_take;
  logic  [         Fronts-1:0]               slot_done;
  logic  [         Fronts-1:0]               slot_decline;
  logic  [         Fronts-1:0]               slot_whole;
  logic                                      slot_free;
  logic  [         FrontW-1:0]               slot_pick;  // slot of this cycle's take
  logic  [         Fronts-1:0]               slot_loaded;
  logic  [         Fronts-1:0][PktAddrW-1:0] slot_loaded_id;
  logic                                      visit;
  logic                                      ptr_take;
  logic                                      late_seen;
  logic                                      late_take;
  logic                                      ptr_led;  // the entry at the pointer is led
  logic  [                1:0]               ahead_load;  // packets loaded ahead into free slots
  logic  [                1:0][PktAddrW-1:0] ahead_load_id;
  logic  [                1:0]               ahead_slot_valid;
  logic  [                1:0][  FrontW-1:0] ahead_slot;
  logic  [       PktAddrW-1:0]               take_id;

  assign ptr_led   = (unseen_q != '0) && led_ok_q[ptr_q];
  assign visit     = (unseen_q != '0) && (!led_ok_q[ptr_q] || slot_free);
  assign ptr_take  = visit && ptr_led;
  assign late_seen = late_pool_i && (unseen_q == '0) && (!late_led_i || slot_free);
  assign late_take = late_seen && late_led_i;
  assign take_id   = (unseen_q != '0) ? ptr_q : late_id_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ptr_q    <= '0;
      unseen_q <= '0;
    end else begin
      if (visit) begin
        ptr_q <= (unseen_q == PktPtrW'(1)) ? late_id_i : ptr_link_i;
      end else if (late_pool_i && unseen_q == '0) begin
        ptr_q <= late_id_i;
      end
      unseen_q <= unseen_q + PktPtrW'(late_pool_i && !late_seen) - PktPtrW'(visit);
    end
  end

  always_ff @(posedge clk_i) begin
    if (late_pool_i) led_ok_q[late_id_i] <= late_led_i;
  end

  // SLOT CHOICE
  // The next led entry of the pool is loaded ahead, and with every stream
  // taken the oldest packets without a disposition, which are likely to be
  // pooled, two at most. A take and each load ahead go to a free slot that
  // has loaded their packet, otherwise to the lowest free slot left.
  assign ahead_load[0] = ptr_led || (streams_taken_i && offer_valid_i[0]);
  assign ahead_load_id[0] = ptr_led ? ptr_q : offer_id_i[0];
  assign ahead_load[1] = streams_taken_i && (ptr_led ? offer_valid_i[0] : offer_valid_i[1]);
  assign ahead_load_id[1] = ptr_led ? offer_id_i[0] : offer_id_i[1];

  always_comb begin
    logic                   take_found;
    logic [1:0]             held;
    logic [1:0][FrontW-1:0] held_slot;
    slot_free        = 1'b0;
    slot_pick        = '0;
    take_found       = 1'b0;
    held             = '0;
    held_slot        = '0;
    ahead_slot_valid = '0;
    ahead_slot       = '0;
    for (int k = Fronts - 1; k >= 0; k--) begin
      if (!slot_busy_q[k]) begin
        slot_free = 1'b1;
        if (!take_found) slot_pick = FrontW'(k);
        if (slot_loaded[k] && slot_loaded_id[k] == take_id) begin
          take_found = 1'b1;
          slot_pick  = FrontW'(k);
        end
        for (int j = 0; j < 2; j++) begin
          if (slot_loaded[k] && slot_loaded_id[k] == ahead_load_id[j]) begin
            held[j]      = 1'b1;
            held_slot[j] = FrontW'(k);
          end
        end
      end
    end
    for (int j = 0; j < 2; j++) begin
      if (held[j]) begin
        ahead_slot_valid[j] = 1'b1;
        ahead_slot[j]       = held_slot[j];
      end else begin
        for (int k = Fronts - 1; k >= 0; k--) begin
          if (!slot_busy_q[k] && !(held[1-j] && held_slot[1-j] == FrontW'(k)) &&
              !(j == 1 && ahead_slot_valid[0] && ahead_slot[0] == FrontW'(k))) begin
            ahead_slot_valid[j] = 1'b1;
            ahead_slot[j]       = FrontW'(k);
          end
        end
      end
    end
  end

  // SLOTS
  always_comb begin
    for (int k = 0; k < Fronts; k++) begin
      slot_take[k]       = (ptr_take || late_take) && (slot_pick == FrontW'(k));
      slot_hand_valid[k] = slot_sending_q[k] || (late_take && slot_pick == FrontW'(k));
      slot_hand[k]       = slot_sending_q[k] ? slot_disp_q[k] : late_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_busy_q    <= '0;
      slot_sending_q <= '0;
      slot_whole_q   <= '0;
    end else begin
      for (int k = 0; k < Fronts; k++) begin
        if (slot_take[k]) begin
          // A late take may end or be declined in its own cycle
          slot_busy_q[k]    <= !(late_take && slot_done[k] && slot_decline[k]);
          slot_sending_q[k] <= !(late_take && slot_done[k]);
        end else begin
          if (slot_done[k]) slot_sending_q[k] <= 1'b0;
          if ((slot_done[k] && slot_decline[k]) || front_done_i[k]) slot_busy_q[k] <= 1'b0;
        end
        if (slot_done[k] && !slot_decline[k]) slot_whole_q[k] <= slot_whole[k];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < Fronts; k++) begin
      if (slot_take[k]) slot_disp_q[k] <= ptr_take ? ptr_entry_i : late_i;
    end
  end

  for (genvar k = 0; k < Fronts; k++) begin : g_slot
    logic                slot_load_valid;
    logic [PktAddrW-1:0] slot_load_id;
    logic [         1:0] ahead_here;
    logic                empty;
    logic                take_beat;
    logic                held_done;
    logic [   ChanW-1:0] chan;

    for (genvar j = 0; j < 2; j++) begin : g_ahead
      assign ahead_here[j] = ahead_load[j] && ahead_slot_valid[j] && (ahead_slot[j] == FrontW'(k));
    end

    assign slot_load_valid = slot_hand_valid[k] || (ahead_here != '0);
    assign slot_load_id = slot_hand_valid[k] ? slot_hand[k].pkt_id[PktAddrW-1:0] :
        ahead_here[0] ? ahead_load_id[0] : ahead_load_id[1];

    bfh_verdict_engine #(
        .Cfg       (Cfg),
        .held_t    (held_t),
        .disp_t    (disp_t),
        .src_beat_t(src_beat_t),
        .FrontOnly (1'b1)
    ) u_engine (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .hand_valid_i (slot_hand_valid[k]),
        .hand_i       (slot_hand[k]),
        .load_valid_i (slot_load_valid),
        .load_id_i    (slot_load_id),
        .load_skip_i  ('0),
        .desc_want_o  (desc_want_o[k]),
        .desc_addr_o  (desc_addr_o[k]),
        .desc_grant_i (desc_grant_i[k]),
        .desc_i       (desc_i),
        .fetch_want_o (fetch_want_o[k]),
        .fetch_addr_o (fetch_addr_o[k]),
        .fetch_grant_i(fetch_grant_i[k]),
        .bank_data_i  (bank_data_i),
        .beat_in_i    (beat_in_i),
        .beat_data_i  (beat_data_i),
        .write_ptr_i  (write_ptr_i),
        .out_valid_o  (front_valid_o[k]),
        .out_ready_i  (front_ready_i[k]),
        .out_o        (front_o[k]),
        .out_empty_o  (empty),
        .take_o       (take_beat),
        .done_o       (slot_done[k]),
        .held_valid_i (slot_hand_valid[k]),
        .held_id_i    (slot_hand[k].pkt_id[PktAddrW-1:0]),
        .done_held_o  (held_done),
        .loaded_o     (slot_loaded[k]),
        .loaded_id_o  (slot_loaded_id[k]),
        .channel_o    (chan),
        .go_i         (front_go_i[k]),
        .decline_o    (slot_decline[k]),
        .whole_o      (slot_whole[k]),
        .first_end_o  (first_end_o[k])
    );

    // A slot frees no space and ends its packet by its own flags
    logic unused_slot;
    assign unused_slot = ^{empty, take_beat, held_done, chan};
  end

  // OUTPUTS
  assign ptr_o     = ptr_q;
  assign unseen_o  = unseen_q;
  assign take_o    = ptr_take || late_take;
  assign take_id_o = take_id;

  always_comb begin
    for (int k = 0; k < Fronts; k++) begin
      decline_o[k]      = slot_done[k] && slot_decline[k];
      sent_o[k]         = slot_done[k] && !slot_decline[k];
      slot_id_o[k]      = slot_hand[k].pkt_id[PktAddrW-1:0];
      report_id_o[k]    = slot_disp_q[k].pkt_id[PktAddrW-1:0];
      report_whole_o[k] = slot_whole_q[k];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) late_take |-> late_i.action == DISP_DELIVER)
  else $error("bfh_verdict_front: took a packet that is not a delivery");
  for (genvar k = 0; k < Fronts; k++) begin : g_slot_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     front_done_i[k] |-> slot_busy_q[k] && !slot_sending_q[k])
    else $error("bfh_verdict_front: report for a slot without a first message out");
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     slot_sending_q[k] |-> slot_busy_q[k] && slot_disp_q[k].action == DISP_DELIVER)
    else $error("bfh_verdict_front: slot holds a packet that is not a delivery");
    assert property (@(posedge clk_i) disable iff (!rst_ni) slot_done[k] |-> slot_hand_valid[k])
    else $error("bfh_verdict_front: slot ended a packet it did not hold");
    assert property (@(posedge clk_i) disable iff (!rst_ni) slot_busy_q[k] |-> !(slot_take[k]))
    else $error("bfh_verdict_front: take into a busy slot");
  end
`endif

endmodule

// Shared configuration, wire constants and the records passed between units.
package bfh_pkg;

  // CONFIGURATION
  typedef struct packed {
    int unsigned Channels;      // feed channels
    int unsigned SeqWidth;      // sequence number bits
    int unsigned GapEntries;    // gap table entries
    int unsigned ReqSlots;      // retransmission request slots
    int unsigned FlowEntries;   // flow table entries
    int unsigned Cells;         // reorder cells of 64 bytes
    int unsigned WindowMax;     // largest programmable window W
    int unsigned HoldBeats;     // verdict buffer plaintext beats per line
    int unsigned HoldPackets;   // verdict buffer descriptors per line
    int unsigned Encrypted;     // 1 for the AES-GCM build
  } bfh_cfg_t;

  localparam bfh_cfg_t BfhCfgEnc = '{
      Channels: 32,
      SeqWidth: 64,
      GapEntries: 64,
      ReqSlots: 16,
      FlowEntries: 64,
      Cells: 2048,
      WindowMax: 32768,
      HoldBeats: 256,
      HoldPackets: 64,
      Encrypted: 1
  };

  localparam bfh_cfg_t BfhCfgClear = '{
      Channels: 32,
      SeqWidth: 64,
      GapEntries: 64,
      ReqSlots: 16,
      FlowEntries: 64,
      Cells: 2048,
      WindowMax: 32768,
      HoldBeats: 256,
      HoldPackets: 64,
      Encrypted: 0
  };

  // Small build used by the formal proofs of the sequencing core
  localparam bfh_cfg_t BfhCfgFormal = '{
      Channels: 2,
      SeqWidth: 8,
      GapEntries: 4,
      ReqSlots: 2,
      FlowEntries: 4,
      Cells: 16,
      WindowMax: 64,
      HoldBeats: 16,
      HoldPackets: 4,
      Encrypted: 1
  };

  // WIDTHS OF THE SHIPPED BUILDS
  localparam int unsigned ChanW = $clog2(BfhCfgEnc.Channels);
  localparam int unsigned SeqW = BfhCfgEnc.SeqWidth;
  localparam int unsigned GapIdxW = $clog2(BfhCfgEnc.GapEntries);
  localparam int unsigned SlotW = $clog2(BfhCfgEnc.ReqSlots);
  localparam int unsigned FlowIdxW = $clog2(BfhCfgEnc.FlowEntries);
  localparam int unsigned CellW = $clog2(BfhCfgEnc.Cells);
  localparam int unsigned CellCntW = CellW + 1;
  localparam int unsigned GenW = 4;
  localparam int unsigned TicketW = 12;
  localparam int unsigned TimeW = 64;
  localparam int unsigned DeadlineW = 32;
  localparam int unsigned EpochW = 8;
  localparam int unsigned MsgCntW = 16;
  localparam int unsigned OffsetW = 16;       // window offsets in gap lookup
  localparam int unsigned BeatW = 128;
  localparam int unsigned KeepW = BeatW / 8;
  localparam int unsigned PktIdW = $clog2(BfhCfgEnc.HoldPackets);  // verdict buffer packet index
  localparam int unsigned LineStreams = 3;  // delivery streams of one verdict buffer
  localparam int unsigned LineFronts = 4;  // first-message slots of one verdict buffer

  // WIRE FORMAT
  // Internal 128-bit blocks hold wire byte 0 in bits 127:120, as AES and GHASH
  // number them. AXI4-Stream ports carry wire byte 0 in tdata[7:0].
  localparam int unsigned MaxTextBytes = 1440;   // plaintext bytes of one packet
  localparam int unsigned LenW = $clog2(MaxTextBytes + 1);
  localparam int unsigned MaxTextBlocks = (MaxTextBytes + 15) / 16;
  localparam int unsigned BlkCntW = $clog2(MaxTextBlocks + 1);
  localparam int unsigned ClearHdrBytes = 16;
  localparam int unsigned TagBytes = 16;
  localparam int unsigned CellBytes = 64;
  localparam int unsigned BeatsPerCell = CellBytes / KeepW;
  localparam int unsigned MaxPktCells = (MaxTextBytes + CellBytes - 1) / CellBytes;
  localparam logic [15:0] EtherTypeIpv4 = 16'h0800;
  localparam logic [15:0] EtherTypeVlan = 16'h8100;
  localparam logic [7:0] IpProtoUdp = 8'd17;
  localparam logic [7:0] HdrVersionEnc = 8'h01;
  localparam logic [7:0] HdrVersionClear = 8'h02;
  localparam logic [7:0] ReqVersion = 8'h01;
  localparam int unsigned ReqPayloadBytes = 16;

  // LINES AND RECORD KINDS
  typedef enum logic [1:0] {
    LINE_A = 2'd0,
    LINE_B = 2'd1,
    LINE_R = 2'd2
  } line_e;

  typedef enum logic [1:0] {
    KIND_DATA  = 2'd0,
    KIND_LOSS  = 2'd1,
    KIND_RESET = 2'd2
  } rec_kind_e;

  // FLOW TABLE ENTRY (bfh_csr storage, compared in each parser)
  typedef struct packed {
    logic               valid;
    logic [31:0]        group;
    logic [15:0]        port;
    logic [ChanW-1:0]   channel;
  } flow_entry_t;

  // LINE PATH
  // One record per cycle at most: START carries the AAD, TEXT one ciphertext
  // block (zero past the end of the text), TAG the received tag.
  typedef enum logic [1:0] {
    BLK_START = 2'd0,
    BLK_TEXT  = 2'd1,
    BLK_TAG   = 2'd2
  } blk_kind_e;

  typedef struct packed {
    blk_kind_e          kind;
    logic [BeatW-1:0]   data;
    logic               bad;      // TAG only: truncation, MAC error or padding
  } line_blk_t;

  typedef struct packed {
    line_e              line;
    logic [ChanW-1:0]   channel;
    logic [EpochW-1:0]  epoch;
    logic [SeqW-1:0]    seq;
    logic [MsgCntW-1:0] msg_count;
    logic [LenW-1:0]    text_bytes;
    logic [TimeW-1:0]   time_stamp;
  } pkt_desc_t;

  typedef struct packed {
    logic [ChanW-1:0]   channel;
    logic [EpochW-1:0]  epoch;
  } key_req_t;

  // Key snapshot, valid KeyLatency cycles after its request
  localparam int unsigned KeyLatency = 2;
  // Cycles between two key requests of one line, at least
  localparam int unsigned KeyReadGap = 5;

  typedef struct packed {
    logic               hit;
    logic               aes256;
    logic [255:0]       key;      // AES-128 keys sit in bits 255:128
    logic [31:0]        salt;
    logic [BeatW-1:0]   h1;
    logic [BeatW-1:0]   h2;
    logic [BeatW-1:0]   h3;
    logic [BeatW-1:0]   h4;
  } key_rsp_t;

  // Host key command, staged in bfh_csr
  typedef enum logic [1:0] {
    KEY_CMD_NONE   = 2'd0,
    KEY_CMD_COMMIT = 2'd1,
    KEY_CMD_RETIRE = 2'd2
  } key_cmd_e;

  typedef struct packed {
    key_cmd_e           cmd;
    logic [ChanW-1:0]   channel;
    logic               slot;
    logic [EpochW-1:0]  epoch;
    logic               aes256;
    logic [255:0]       key;
    logic [31:0]        salt;
  } key_cmd_t;

  typedef struct packed {
    logic               busy;
    logic               refused;  // last command was refused
    logic               done;     // pulse when a command completes
  } key_status_t;

  // Per-channel slot state exported for the status registers
  typedef struct packed {
    logic               valid;
    logic               grace;    // older slot with its grace timer running
    logic [EpochW-1:0]  epoch;
  } key_slot_t;

  // Expiry of a channel's grace window, zero while none runs
  typedef logic [DeadlineW-1:0] key_expiry_t;

  // VERDICT BUFFER TO SEQ_ARB
  typedef struct packed {
    logic [PktIdW-1:0]  pkt_id;   // packet's index in its verdict buffer
    line_e              line;
    logic               pass;
    logic               key_miss;
    logic [ChanW-1:0]   channel;
    logic [SeqW-1:0]    seq;
    logic [MsgCntW-1:0] msg_count;
    logic [LenW-1:0]    text_bytes;
  } arb_verdict_t;

  // SEQ_ARB TO VERDICT BUFFER (one per verdict, named by its packet index)
  typedef enum logic [1:0] {
    DISP_DROP    = 2'd0,
    DISP_DELIVER = 2'd1,
    DISP_STORE   = 2'd2
  } disp_e;

  typedef struct packed {
    logic [PktIdW-1:0]  pkt_id;   // as the verdict's
    disp_e              action;
    logic [TicketW-1:0] ticket;   // DELIVER
    logic [CellW-1:0]   handle;     // STORE: packet handle, its first cell
  } disp_t;

  // DELIVER SOURCES (verdict buffers and the reorder drain)
  // A record is one delivered item: a packet, a run of packets (drain only)
  // or a marker. Each beat carries its item header.
  typedef struct packed {
    rec_kind_e          kind;
    line_e              line;
    logic [ChanW-1:0]   channel;
    logic [SeqW-1:0]    seq;       // DATA: packet; LOSS: first lost; RESET: new
    logic [SeqW-1:0]    seq_aux;   // LOSS: last lost; RESET: old next expected
    logic [MsgCntW-1:0] msg_count;
    logic [LenW-1:0]    text_bytes;
    logic [TimeW-1:0]   time_stamp;
    logic [TicketW-1:0] ticket;
  } item_hdr_t;

  typedef struct packed {
    item_hdr_t          hdr;
    logic [BeatW-1:0]   data;      // plaintext, wire byte 0 in bits 127:120
    logic               first;     // first beat of the packet or marker
    logic               last;      // last beat of the packet or marker
    logic               rec_last;  // last beat of the ticketed record
    logic               skip_first;  // first message sent by the line's front stream
    logic               lead;      // drain: first packet of a record started at once
  } src_beat_t;

  // VERDICT BUFFER TO REORDER WRITER
  typedef struct packed {
    logic [CellW-1:0]   handle;      // packet handle
    logic [ChanW-1:0]   channel;
    item_hdr_t          hdr;
    logic [BeatW-1:0]   data;
    logic               first;
    logic               last;
    logic               empty;     // zero-length packet, no data beat
  } store_beat_t;

  // SEQ_ARB TO REORDER (one ordered list pipeline)
  typedef enum logic [2:0] {
    LIST_APPEND = 3'd0,   // link packet after the channel tail
    LIST_INSERT = 3'd1,   // link packet after cell 'after', or at the head
    LIST_DETACH = 3'd2,   // detach head .. 'last' as a drain run
    LIST_FLUSH  = 3'd3,   // detach the whole chain as a discard run
    LIST_MARKER = 3'd4    // queue a loss or reset marker
  } list_op_e;

  typedef struct packed {
    list_op_e           op;
    logic [ChanW-1:0]   channel;
    logic [CellW-1:0]   handle;        // APPEND, INSERT: packet handle
    logic [CellW-1:0]   after;       // INSERT: predecessor packet handle
    logic               at_head;     // INSERT: no predecessor
    logic [CellW-1:0]   last;        // DETACH: last packet handle of the run
    logic [CellCntW-1:0] cells;      // DETACH, FLUSH: cells of the run
    logic [TicketW-1:0] ticket;      // DETACH, MARKER
    rec_kind_e          marker;      // MARKER
    logic [SeqW-1:0]    seq;         // MARKER: as item_hdr_t.seq
    logic [SeqW-1:0]    seq_aux;     // MARKER: as item_hdr_t.seq_aux
  } list_op_t;

  // SEQ_ARB AND GAP_MGR
  typedef enum logic [1:0] {
    GAP_FREE      = 2'd0,
    GAP_WAIT_PEER = 2'd1,
    GAP_REQUESTED = 2'd2,
    GAP_LOST      = 2'd3
  } gap_state_e;

  typedef struct packed {
    logic               valid;
    logic [ChanW-1:0]   channel;
    logic [SeqW-1:0]    seq;
  } gap_lookup_t;

  typedef struct packed {
    logic               hit;
    logic [GapIdxW-1:0] index;
    gap_state_e         state;
    logic [SeqW-1:0]    lo;
    logic [SeqW-1:0]    hi;
    logic [CellW-1:0]   ins;         // insertion point, packet below the gap
    logic               ins_none;    // lowest gap of the channel
  } gap_hit_t;

  typedef enum logic [2:0] {
    GAP_OP_OPEN  = 3'd0,   // new entry above the channel's highest gap
    GAP_OP_LO    = 3'd1,   // fill at lo: lo += 1, ins = cell
    GAP_OP_HI    = 3'd2,   // fill at hi: hi -= 1
    GAP_OP_SPLIT = 3'd3,   // fill inside: [lo, seq-1] and [seq+1, hi]
    GAP_OP_CLOSE = 3'd4,   // last fill or release frees the entry
    GAP_OP_LOST  = 3'd5,   // declare LOST (session reset)
    GAP_OP_FLUSH = 3'd6    // free every entry of the channel
  } gap_op_e;

  typedef struct packed {
    gap_op_e            op;
    logic [GapIdxW-1:0] index;       // entry, or the new entry for OPEN/SPLIT
    logic [ChanW-1:0]   channel;
    logic [SeqW-1:0]    lo;          // OPEN
    logic [SeqW-1:0]    hi;          // OPEN
    logic [SeqW-1:0]    seq;         // SPLIT: filled sequence
    logic [CellW-1:0]   handle;        // OPEN, LO, SPLIT: new insertion point
    logic               cell_none;   // OPEN: channel holds nothing below
    line_e              line;        // OPEN: line that saw the jump
  } gap_op_t;

  typedef enum logic [1:0] {
    GAP_EVT_LOST  = 2'd0,   // retry limit reached, entry now LOST
    GAP_EVT_EVICT = 2'd1    // table full: declare this entry LOST
  } gap_evt_e;

  typedef struct packed {
    gap_evt_e           kind;
    logic [GapIdxW-1:0] index;
    logic [ChanW-1:0]   channel;
    logic [GenW-1:0]    gen;
  } gap_evt_t;

  // GAP_MGR AND RETX_IF
  typedef struct packed {
    logic [GapIdxW-1:0] index;
    logic [GenW-1:0]    gen;
    logic [ChanW-1:0]   channel;
    logic [SeqW-1:0]    lo;
    logic [15:0]        count;
  } retx_req_t;

  typedef struct packed {
    logic [GapIdxW-1:0] index;
    logic [GenW-1:0]    gen;
  } retx_cancel_t;

  typedef struct packed {
    logic [GapIdxW-1:0] index;
    logic [GenW-1:0]    gen;
  } retx_read_t;

  typedef struct packed {
    logic               hit;         // entry open under that generation, loss not declared
    logic               split;       // split since the request, frame runs to the request's end
    logic [SeqW-1:0]    lo;
    logic [15:0]        count;
  } retx_range_t;

  typedef struct packed {
    logic [ChanW-1:0]   channel;
    logic [SeqW-1:0]    seq;
  } reply_seen_t;

  // COUNTER EVENTS
  typedef enum int unsigned {
    CNT_WIN_A      = 0,
    CNT_WIN_B      = 1,
    CNT_WIN_R      = 2,
    CNT_AUTH_FAIL  = 3,
    CNT_DUPLICATE  = 4,
    CNT_GAP_OPEN   = 5,
    CNT_FILL_PEER  = 6,
    CNT_FILL_RETX  = 7,
    CNT_LOST       = 8
  } chan_cnt_e;
  localparam int unsigned ChanCounters = 9;

  typedef struct packed {
    logic [ChanW-1:0]        channel;
    logic [ChanCounters-1:0] inc;
  } chan_cnt_evt_t;

  typedef enum int unsigned {
    LERR_RUNT       = 0,
    LERR_CHECKSUM   = 1,
    LERR_IP_FORMAT  = 2,   // version, header length, fragment, protocol, length
    LERR_NO_FLOW    = 3,
    LERR_DISABLED   = 4,
    LERR_VERSION    = 5,
    LERR_TOO_LONG   = 6,
    LERR_TRUNCATED  = 7,
    LERR_MAC_ERROR  = 8,
    LERR_KEY_MISS   = 9,
    LERR_FRAMING    = 10,
    LERR_STALE      = 11,
    LERR_LATE_REPLY = 12,
    LERR_RESET      = 13,
    LERR_NOT_REPLY  = 14   // line R only
  } line_err_e;
  localparam int unsigned LineErrors = 15;

  // Parsers post RUNT to MAC_ERROR, seq_arb KEY_MISS to RESET, deliver FRAMING
  typedef struct packed {
    line_e                 line;
    logic [LineErrors-1:0] inc;
  } line_err_evt_t;

  typedef enum int unsigned {
    GERR_REQ_SENT      = 0,
    GERR_REPLY_MATCHED = 1,
    GERR_REPLY_PARTIAL = 2,
    GERR_REPLY_UNMATCH = 3,
    GERR_GAP_FULL      = 4,
    GERR_SLOTS_FULL    = 5,
    GERR_REORDER_FULL  = 6
  } glob_cnt_e;
  localparam int unsigned GlobCounters = 7;

  // OUTPUT SIDEBAND
  typedef struct packed {
    rec_kind_e          kind;
    line_e              line;
    logic [ChanW-1:0]   channel;
    logic [SeqW-1:0]    seq;
    logic [MsgCntW-1:0] msg_index;
    logic [TimeW-1:0]   time_stamp;
  } msg_user_t;

  // HOST CONFIGURATION (bfh_csr outputs)
  typedef struct packed {
    logic [47:0]        mac;
    logic               vlan_en;
    logic [15:0]        vlan_tci;
    logic [31:0]        ip;
    logic [15:0]        port;
  } endpoint_t;

  typedef struct packed {
    logic [BfhCfgEnc.Channels-1:0] chan_enable;
    endpoint_t                   local_ep;      // block's unicast address, replies
    endpoint_t                   server_ep;     // retransmission server
    logic [15:0]                 window;        // W
    logic [15:0]                 stale_dist;    // Wb
    logic [DeadlineW-1:0]        peer_wait;
    logic [DeadlineW-1:0]        retry_interval;
    logic [3:0]                  retry_limit;
    logic [DeadlineW-1:0]        req_pacing;
    logic [DeadlineW-1:0]        reply_timeout;
    logic [DeadlineW-1:0]        stale_timeout;
    logic [DeadlineW-1:0]        grace;
    logic [DeadlineW-1:0]        holdoff;
    logic [CellCntW-1:0]         low_water;
  } bfh_regs_t;

  // Round-robin index: an index below twice the ring size, taken into the ring
  // by one compare instead of a modulo
  function automatic int ring_index(input int index, input int size);
    return (index >= size) ? index - size : index;
  endfunction

endpackage

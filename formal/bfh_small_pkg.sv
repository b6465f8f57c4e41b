// Records of the sequencing core at the widths of the formal build (BfhCfgFormal).
package bfh_small_pkg;

  // WIDTHS
  localparam bfh_pkg::bfh_cfg_t Cfg = bfh_pkg::BfhCfgFormal;
  localparam int unsigned ChanW = $clog2(Cfg.Channels);
  localparam int unsigned SeqW = Cfg.SeqWidth;
  localparam int unsigned GapIdxW = $clog2(Cfg.GapEntries);
  localparam int unsigned CellW = $clog2(Cfg.Cells);
  localparam int unsigned CellCntW = CellW + 1;
  localparam int unsigned GenW = bfh_pkg::GenW;
  localparam int unsigned TicketW = bfh_pkg::TicketW;
  localparam int unsigned DeadlineW = bfh_pkg::DeadlineW;
  localparam int unsigned LenW = bfh_pkg::LenW;
  localparam int unsigned MsgCntW = bfh_pkg::MsgCntW;
  localparam int unsigned PktIdW = $clog2(Cfg.HoldPackets);

  // Enumerations are shared with the full build.
  typedef bfh_pkg::line_e line_e;
  typedef bfh_pkg::disp_e disp_e;
  typedef bfh_pkg::rec_kind_e rec_kind_e;
  typedef bfh_pkg::list_op_e list_op_e;
  typedef bfh_pkg::gap_state_e gap_state_e;
  typedef bfh_pkg::gap_op_e gap_op_e;
  typedef bfh_pkg::gap_evt_e gap_evt_e;

  // RECORDS
  typedef struct packed {
    logic [PktIdW-1:0]  pkt_id;
    line_e              line;
    logic               pass;
    logic               key_miss;
    logic [ChanW-1:0]   channel;
    logic [SeqW-1:0]    seq;
    logic [MsgCntW-1:0] msg_count;
    logic [LenW-1:0]    text_bytes;
  } arb_verdict_t;

  typedef struct packed {
    logic [PktIdW-1:0]  pkt_id;
    disp_e              action;
    logic [TicketW-1:0] ticket;
    logic [CellW-1:0]   handle;
  } disp_t;

  typedef struct packed {
    list_op_e           op;
    logic [ChanW-1:0]   channel;
    logic [CellW-1:0]   handle;
    logic [CellW-1:0]   after;
    logic               at_head;
    logic [CellW-1:0]   last;
    logic [CellCntW-1:0] cells;
    logic [TicketW-1:0] ticket;
    rec_kind_e          marker;
    logic [SeqW-1:0]    seq;
    logic [SeqW-1:0]    seq_aux;
  } list_op_t;

  typedef struct packed {
    logic             valid;
    logic [ChanW-1:0] channel;
    logic [SeqW-1:0]  seq;
  } gap_lookup_t;

  typedef struct packed {
    logic               hit;
    logic [GapIdxW-1:0] index;
    gap_state_e         state;
    logic [SeqW-1:0]    lo;
    logic [SeqW-1:0]    hi;
    logic [CellW-1:0]   ins;
    logic               ins_none;
  } gap_hit_t;

  typedef struct packed {
    gap_op_e            op;
    logic [GapIdxW-1:0] index;
    logic [ChanW-1:0]   channel;
    logic [SeqW-1:0]    lo;
    logic [SeqW-1:0]    hi;
    logic [SeqW-1:0]    seq;
    logic [CellW-1:0]   handle;
    logic               cell_none;
    line_e              line;
  } gap_op_t;

  typedef struct packed {
    gap_evt_e           kind;
    logic [GapIdxW-1:0] index;
    logic [ChanW-1:0]   channel;
    logic [GenW-1:0]    gen;
  } gap_evt_t;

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
    logic [ChanW-1:0]                 channel;
    logic [bfh_pkg::ChanCounters-1:0] inc;
  } chan_cnt_evt_t;

  typedef struct packed {
    line_e                          line;
    logic [bfh_pkg::LineErrors-1:0] inc;
  } line_err_evt_t;

  typedef struct packed {
    logic [Cfg.Channels-1:0] chan_enable;
    bfh_pkg::endpoint_t      local_ep;
    bfh_pkg::endpoint_t      server_ep;
    logic [15:0]             window;
    logic [15:0]             stale_dist;
    logic [DeadlineW-1:0]    peer_wait;
    logic [DeadlineW-1:0]    retry_interval;
    logic [3:0]              retry_limit;
    logic [DeadlineW-1:0]    req_pacing;
    logic [DeadlineW-1:0]    reply_timeout;
    logic [DeadlineW-1:0]    stale_timeout;
    logic [DeadlineW-1:0]    grace;
    logic [DeadlineW-1:0]    holdoff;
    logic [CellCntW-1:0]     low_water;
  } bfh_regs_t;

endpackage

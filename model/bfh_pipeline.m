const
  CHANNELS: 2;
  SEQS: 4;               -- sequences 0 .. SEQS-1 on channel 0
  SEQS_OTHER: 2;         -- sequences on channel 1, which line B never carries
  HEARTBEAT_CHANNEL: 1;  -- sequence 1 of this channel carries no message
  HEARTBEAT_SEQ: 1;
  ENTRIES: 2;            -- gap table entries
  GENS: 2;               -- gap entry generations
  CELLS: 3;              -- reorder cells, one per packet
  PACKETS: 2;            -- packet slots per verdict buffer
  STREAMS: 3;            -- release streams per line
  QUEUE: 7;              -- items a channel list can hold (markers and runs)
  MARKERS: 4;            -- marker pool
  MARKER_RESERVE: 3;     -- free markers below which no new event is taken
  SHORT_CELLS: 1;        -- a run of at most this many cells is short
  TICKETS: 9;            -- tickets outstanding per channel
  PENDING: 7;            -- drain records per channel
  PORT_WAIT: 16;         -- cycles a port's verdict may wait for its grant
  SHORT_WAIT: 48;        -- cycles a short step may wait for its grant
  FLUSHES: 1;            -- host flushes in the run, 0 or 1
  FLUSH_CHANNEL: 1;      -- the host flushes this channel once
  RESTARTS: 1;           -- session resets in the run, 0 or 1
  RESTART_CHANNEL: 0;    -- the publisher restarts this channel

type
  chan_t: 0..CHANNELS-1;
  chan_opt_t: -1..CHANNELS-1;
  seq_t: 0..SEQS-1;
  count_t: 0..SEQS;
  high_t: -1..SEQS-1;
  entry_t: 0..ENTRIES-1;
  entry_opt_t: -1..ENTRIES-1;
  gen_t: 0..GENS-1;
  cell_t: 0..CELLS-1;
  cell_opt_t: -1..CELLS-1;
  ticket_t: 0..TICKETS-1;  -- tickets count from the channel's next to deliver
  line_t: enum { LINE_A, LINE_B };
  slot_t: 0..PACKETS-1;
  slot_opt_t: -1..PACKETS-1;
  stream_t: 0..STREAMS-1;
  stream_opt_t: -1..STREAMS-1;
  order_t: 0..2 * PACKETS;

  -- Deliver's sources, with a line's streams and the long lane's channels
  -- taken as one source each
  source_t: enum { SRC_NONE, SRC_LINE_A, SRC_LINE_B, SRC_SHORT, SRC_LEAD, SRC_LONG };

  stage_t: enum { PKT_FREE, PKT_VERIFIED, PKT_PARKED, PKT_STORE, PKT_DELIVER, PKT_DONE };

  packet_t: record        -- packet slot of a verdict buffer
    stage: stage_t;
    channel: chan_t;
    seq: seq_t;
    restart: boolean;      -- first packet of a new session
    ticket: ticket_t;      -- PKT_DELIVER
    cell: cell_t;          -- PKT_STORE
  end;

  slot_queue_t: record
    count: 0..PACKETS;
    item: array [0..PACKETS-1] of slot_t;
  end;

  vbuf_t: record
    count: 0..PACKETS;
    pkt: array [slot_t] of packet_t;  -- oldest first
    store: slot_queue_t;   -- store engine, in decision order
    pool: slot_queue_t;    -- deliveries waiting for a stream
    stream: array [stream_t] of slot_queue_t;
    split: array [stream_t] of slot_opt_t;  -- packet in deliver's splitter
  end;

  park_ref_t: record
    line: line_t;
    slot: slot_t;
  end;

  park_list_t: record
    count: order_t;
    item: array [0..2 * PACKETS - 1] of park_ref_t;
  end;

  class_t: enum { CLS_HOLDOFF, CLS_STALE, CLS_RESET, CLS_IN_ORDER, CLS_INSIDE, CLS_AHEAD };
  outcome_t: enum { DEC_DONE, DEC_GAP, DEC_RELEASE, DEC_SHORT };

  follow_t: enum { FU_RUN, FU_DETACH, FU_LOSS, FU_RESET };

  release_t: record        -- the running release
    valid: boolean;
    wait: boolean;         -- the cycle between two steps
    channel: chan_t;
    kind: follow_t;
    gap: entry_opt_t;      -- DETACH up to this gap, -1 for the whole chain; LOSS of this gap
    last: cell_t;          -- RUN up to this cell
    reset: boolean;        -- steps of a session reset
    fresh: cell_t;         -- the new session's packet, until its marker
  end;

  short_t: record          -- the short register
    valid: boolean;
    wait: boolean;         -- its starter is in the decision stage
    fresh: boolean;        -- the cycle after its starter's decision
    channel: chan_t;
    kind: follow_t;        -- RUN or DETACH
    gap: entry_opt_t;      -- DETACH up to this gap, -1 for the whole chain
    last: cell_t;          -- RUN up to this cell
  end;

  starter_queue_t: record
    count: 0..CHANNELS;
    item: array [0..CHANNELS-1] of chan_t;
  end;

  gap_state_t: enum { GAP_FREE, GAP_WAIT, GAP_LOST };

  gap_entry_t: record
    state: gap_state_t;
    gen: gen_t;
    due: boolean;          -- deadline passed, loss pending in gap_mgr
    channel: chan_t;
    lo: seq_t;
    hi: seq_t;
    ins: cell_opt_t;       -- last cell below the gap, -1 for the lowest gap
  end;

  gap_evt_t: record
    valid: boolean;
    index: entry_t;
    channel: chan_t;
    gen: gen_t;
  end;

  cell_state_t: record
    owner: chan_opt_t;     -- -1 when free
    seq: seq_t;
    restart: boolean;      -- holds the new session's packet
    written: boolean;
    link: cell_opt_t;
  end;

  record_kind_t: enum { REC_RUN, REC_MARKER, REC_RESET, REC_DISCARD };

  drain_rec_t: record
    kind: record_kind_t;
    short: boolean;        -- read by the short lane
    channel: chan_t;
    cursor: cell_t;        -- RUN, DISCARD: next cell to read
    last: cell_t;
    ticket: ticket_t;      -- RUN, MARKER
    lo: seq_t;             -- MARKER
    hi: seq_t;
  end;

  item_queue_t: record   -- one channel's items, in release order
    count: 0..QUEUE;
    item: array [0..QUEUE - 1] of drain_rec_t;
  end;

  lead_queue_t: record   -- items waiting for the lead lane, one per channel
    count: 0..CHANNELS;
    item: array [0..CHANNELS - 1] of drain_rec_t;
  end;

  lane_slot_t: record    -- an item a lane has started
    valid: boolean;
    rec: drain_rec_t;
  end;

  channel_t: record
    next: count_t;
    highest: high_t;
    head: cell_opt_t;
    tail: cell_opt_t;
    pending: 0..PENDING;   -- drain records not yet output
    ticket: ticket_t;      -- tickets issued and not yet delivered
    restarted: boolean;    -- the old session has ended
  end;

var
  -- LINES AND VERDICT BUFFERS
  sent: array [line_t] of array [chan_t] of count_t;
  vbuf: array [line_t] of vbuf_t;
  vorder: record         -- lines of verified verdicts not yet taken, oldest first
    count: order_t;
    item: array [0..2 * PACKETS - 1] of line_t;
  end;

  -- SEQ_ARB
  chan: array [chan_t] of channel_t;
  rel: release_t;
  starters: starter_queue_t;
  deferred: array [chan_t] of boolean;      -- loss release waiting for the slot
  plist: array [chan_t] of park_list_t;     -- parked verdicts, in verification order
  wait_gap: array [chan_t] of boolean;      -- list head waits for a free gap entry
  wait_release: array [chan_t] of boolean;  -- list head waits for the release slot
  wait_short: array [chan_t] of boolean;    -- and is a one-step release, so the short register will do
  short_step: short_t;
  park_short: boolean;                      -- the park's source last granted a short step
  short_wait: 0..SHORT_WAIT;
  short_passed: boolean;                    -- a source other than a follow-up step took a cycle of the short step
  discard: array [chan_t] of order_t;       -- list heads a flush discards
  port_turn: line_t;                        -- port granted last
  port_wait: array [line_t] of 0..PORT_WAIT;
  flushed: boolean;
  restart_sent: boolean;
  idle_phase: boolean;   -- toggles only once everything is done

  -- GAP_MGR
  gap: array [entry_t] of gap_entry_t;
  event: gap_evt_t;

  -- REORDER
  cell: array [cell_t] of cell_state_t;
  items: array [chan_t] of item_queue_t;
  short_lane: lane_slot_t;                  -- the short lane reads one item
  long_slot: array [chan_t] of lane_slot_t; -- the long lane, one item a channel
  lead: lane_slot_t;                        -- the lead lane's item
  lead_queue: lead_queue_t;

  -- DELIVER AND CHECKER
  out_next: array [chan_t] of count_t;
  skipped: array [chan_t] of boolean;   -- a flush may skip sequences
  out_reset: array [chan_t] of boolean; -- reset marker output
  out_new: array [chan_t] of boolean;   -- new session's packet output
  verified: array [chan_t] of park_list_t;  -- undecided verdicts, in verification order

-- HELPERS

function length(c: chan_t): count_t;
begin
  if c = 0 then
    return SEQS;
  end;
  return SEQS_OTHER;
end;

function carried(l: line_t; c: chan_t): boolean;
begin
  return !(l = LINE_B & c = 1);
end;

function heartbeat(c: chan_t; s: seq_t): boolean;
begin
  return c = HEARTBEAT_CHANNEL & s = HEARTBEAT_SEQ;
end;

function free_cell(): cell_opt_t;
begin
  for x: cell_t do
    if cell[x].owner = -1 then
      return x;
    end;
  end;
  return -1;
end;

function free_entry(): entry_opt_t;
begin
  for g: entry_t do
    if gap[g].state = GAP_FREE then
      return g;
    end;
  end;
  return -1;
end;

function lookup(c: chan_t; s: seq_t): entry_opt_t;
begin
  for g: entry_t do
    if gap[g].state != GAP_FREE & gap[g].channel = c & gap[g].lo <= s & s <= gap[g].hi then
      return g;
    end;
  end;
  return -1;
end;

-- Lowest entry of the channel above sequence s
function above(c: chan_t; s: count_t): entry_opt_t;
var best: entry_opt_t;
begin
  best := -1;
  for g: entry_t do
    if gap[g].state != GAP_FREE & gap[g].channel = c & gap[g].lo > s then
      if best = -1 then
        best := g;
      elsif gap[g].lo < gap[best].lo then
        best := g;
      end;
    end;
  end;
  return best;
end;

function lowest(c: chan_t): entry_opt_t;
begin
  for g: entry_t do
    if gap[g].state != GAP_FREE & gap[g].channel = c & gap[g].lo = chan[c].next then
      return g;
    end;
  end;
  return -1;
end;

-- OUTPUT CHECK
procedure emit(c: chan_t; lo: seq_t; hi: seq_t);
begin
  if skipped[c] then
    assert lo >= out_next[c] "delivery repeated or out of order after a flush";
  else
    assert lo = out_next[c] "delivery out of order, repeated or skipped";
  end;
  out_next[c] := hi + 1;
end;

procedure emit_reset(c: chan_t);
begin
  assert chan[c].restarted & out_next[c] = chan[c].next & !out_reset[c]
    "reset marker before the old session has left, or repeated";
  out_reset[c] := true;
end;

procedure emit_new(c: chan_t);
begin
  assert out_reset[c] & !out_new[c] "new session's packet before the reset marker, or repeated";
  out_new[c] := true;
end;

-- TICKETS
-- Tickets are held relative to the channel's next ticket to deliver, so the
-- record whose ticket is 0 may go. Delivering a record moves every other
-- ticket of its channel down by one. This stands for the modular compare of
-- the RTL.
function issue(c: chan_t): ticket_t;
var t: ticket_t;
begin
  assert chan[c].ticket < TICKETS - 1 "ticket space exhausted";
  t := chan[c].ticket;
  chan[c].ticket := t + 1;
  return t;
end;

procedure advance_rec(var r: drain_rec_t; c: chan_t);
begin
  if r.kind != REC_DISCARD & r.channel = c then
    assert r.ticket > 0 "two records with one ticket";
    r.ticket := r.ticket - 1;
  end;
end;

procedure advance(c: chan_t);
begin
  chan[c].ticket := chan[c].ticket - 1;
  for l: line_t do
    for k: slot_t do
      if vbuf[l].pkt[k].stage = PKT_DELIVER & vbuf[l].pkt[k].channel = c then
        assert vbuf[l].pkt[k].ticket > 0 "two records with one ticket";
        vbuf[l].pkt[k].ticket := vbuf[l].pkt[k].ticket - 1;
      end;
    end;
  end;
  for i: 0..QUEUE - 1 do
    if i < items[c].count then
      advance_rec(items[c].item[i], c);
    end;
  end;
  for i: 0..CHANNELS - 1 do
    if i < lead_queue.count then
      advance_rec(lead_queue.item[i], c);
    end;
  end;
  if short_lane.valid then
    advance_rec(short_lane.rec, c);
  end;
  if lead.valid then
    advance_rec(lead.rec, c);
  end;
  if long_slot[c].valid then
    advance_rec(long_slot[c].rec, c);
  end;
end;

-- REORDER LIST OPERATIONS

procedure take_cell(x: cell_t; c: chan_t; s: seq_t);
begin
  assert cell[x].owner = -1 "cell given twice";
  cell[x].owner := c;
  cell[x].seq := s;
  cell[x].restart := false;
  cell[x].written := false;
  undefine cell[x].link;
end;

procedure give_back(x: cell_t);
begin
  cell[x].owner := -1;
  undefine cell[x].seq;
  undefine cell[x].restart;
  undefine cell[x].written;
  undefine cell[x].link;
end;

procedure link_after(c: chan_t; x: cell_t; after: cell_opt_t);
begin
  if after = -1 then
    if chan[c].head = -1 then
      cell[x].link := -1;
      chan[c].tail := x;
    else
      cell[x].link := chan[c].head;
    end;
    chan[c].head := x;
  else
    assert cell[after].owner = c "insert after a cell of another owner";
    cell[x].link := cell[after].link;
    cell[after].link := x;
    if chan[c].tail = after then
      chan[c].tail := x;
    end;
  end;
end;

-- DRAIN ITEMS
-- Runs sit at their first cell and need no entry. Markers take an entry of
-- the marker pool from their release until their item starts.
function markers_used(): 0..QUEUE * CHANNELS + CHANNELS;
var n: 0..QUEUE * CHANNELS + CHANNELS;
begin
  n := 0;
  for c: chan_t do
    for i: 0..QUEUE - 1 do
      if i < items[c].count then
        if items[c].item[i].kind = REC_MARKER | items[c].item[i].kind = REC_RESET then
          n := n + 1;
        end;
      end;
    end;
  end;
  for i: 0..CHANNELS - 1 do
    if i < lead_queue.count then
      if lead_queue.item[i].kind = REC_MARKER | lead_queue.item[i].kind = REC_RESET then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

-- The room flag: no new event is taken while fewer than MARKER_RESERVE
-- marker entries are free. The releases of an event taken come from the rest.
function room(): boolean;
begin
  return markers_used() + MARKER_RESERVE <= MARKERS;
end;

function lead_queued(c: chan_t): boolean;
begin
  for i: 0..CHANNELS - 1 do
    if i < lead_queue.count then
      if lead_queue.item[i].channel = c then
        return true;
      end;
    end;
  end;
  return false;
end;

-- A record of the channel is started in a lane and not yet output
function in_lanes(c: chan_t): boolean;
begin
  return long_slot[c].valid
       | (short_lane.valid & short_lane.rec.channel = c)
       | (lead.valid & lead.rec.channel = c)
       | lead_queued(c);
end;

function long_idle(): boolean;
begin
  return forall c: chan_t do !long_slot[c].valid end;
end;

-- A released item of a channel with nothing in the drain starts at once: in
-- the lead lane when it is idle and holds no earlier item, in the short lane
-- when the item is short and that lane is idle, in the long lane when no
-- long item is active, and otherwise it waits for the lead lane. A discard
-- run takes its long-lane slot. Any other item joins its channel's list.
procedure push(r: drain_rec_t);
var c: chan_t;
begin
  c := r.channel;
  if r.kind = REC_MARKER | r.kind = REC_RESET then
    assert markers_used() < MARKERS "marker pool overflow";
  end;
  if items[c].count = 0 & !in_lanes(c) then
    if r.kind = REC_DISCARD then
      long_slot[c].valid := true;
      long_slot[c].rec := r;
    elsif !lead.valid & lead_queue.count = 0 then
      lead.valid := true;
      lead.rec := r;
    elsif r.short & !short_lane.valid then
      short_lane.valid := true;
      short_lane.rec := r;
    elsif long_idle() then
      long_slot[c].valid := true;
      long_slot[c].rec := r;
    else
      lead_queue.item[lead_queue.count] := r;
      lead_queue.count := lead_queue.count + 1;
    end;
  else
    assert items[c].count < QUEUE "channel item list overflow";
    items[c].item[items[c].count] := r;
    items[c].count := items[c].count + 1;
  end;
end;

procedure unqueue(c: chan_t);
begin
  for i: 0..QUEUE - 1 do
    if i + 1 < items[c].count then
      items[c].item[i] := items[c].item[i + 1];
    end;
  end;
  undefine items[c].item[items[c].count - 1];
  items[c].count := items[c].count - 1;
end;

-- Cells of a chain piece from cell x up to cell last
function run_cells(x: cell_t; last: cell_t): 1..CELLS;
var n: 1..CELLS;
var y: cell_t;
begin
  n := 1;
  y := x;
  while y != last do
    y := cell[y].link;
    n := n + 1;
  end;
  return n;
end;

-- Detach the run from the chain head up to cell 'last' with a ticket. A gap
-- whose insertion point was that cell becomes the lowest.
procedure detach(c: chan_t; last: cell_t);
var r: drain_rec_t;
begin
  assert chan[c].head != -1 "detach from an empty chain";
  r.kind := REC_RUN;
  r.channel := c;
  r.cursor := chan[c].head;
  r.last := last;
  r.short := run_cells(chan[c].head, last) <= SHORT_CELLS;
  r.ticket := issue(c);
  undefine r.lo;
  undefine r.hi;
  chan[c].head := cell[last].link;
  if chan[c].head = -1 then
    chan[c].tail := -1;
  end;
  cell[last].link := -1;
  for g: entry_t do
    if gap[g].state != GAP_FREE & gap[g].ins = last then
      gap[g].ins := -1;
    end;
  end;
  push(r);
  chan[c].pending := chan[c].pending + 1;
end;

procedure marker(c: chan_t; lo: seq_t; hi: seq_t);
var r: drain_rec_t;
begin
  r.kind := REC_MARKER;
  r.short := true;
  r.channel := c;
  undefine r.cursor;
  undefine r.last;
  r.ticket := issue(c);
  r.lo := lo;
  r.hi := hi;
  push(r);
  chan[c].pending := chan[c].pending + 1;
end;

procedure reset_marker(c: chan_t);
var r: drain_rec_t;
begin
  r.kind := REC_RESET;
  r.short := true;
  r.channel := c;
  undefine r.cursor;
  undefine r.last;
  r.ticket := issue(c);
  undefine r.lo;
  undefine r.hi;
  push(r);
  chan[c].pending := chan[c].pending + 1;
end;

procedure free_gap(g: entry_t);
begin
  gap[g].state := GAP_FREE;
  undefine gap[g].due;
  undefine gap[g].channel;
  undefine gap[g].lo;
  undefine gap[g].hi;
  undefine gap[g].ins;
end;

procedure open_gap(n: entry_t; c: chan_t; lo: seq_t; hi: seq_t; ins: cell_opt_t; due: boolean);
begin
  assert gap[n].state = GAP_FREE "allocation of a busy entry";
  gap[n].state := GAP_WAIT;
  gap[n].gen := (gap[n].gen + 1) % GENS;
  gap[n].due := due;
  gap[n].channel := c;
  gap[n].lo := lo;
  gap[n].hi := hi;
  gap[n].ins := ins;
end;

-- RELEASE SLOT AND STARTERS
-- One release runs at a time. A starter that finds the slot taken waits in
-- the queue of starters, which gives the slot out in the order of the first
-- requests.

function short_of(c: chan_t): boolean;
begin
  return short_step.valid & short_step.channel = c;
end;

function releasing(c: chan_t): boolean;
begin
  return (rel.valid & rel.channel = c) | deferred[c] | short_of(c);
end;

-- The channel's state is in the decision stage between two release steps
function busy(c: chan_t): boolean;
begin
  return rel.valid & rel.wait & rel.channel = c;
end;

-- A waiting short step makes the slot taken for its own channel only.
function slot_free_for(c: chan_t): boolean;
begin
  if rel.valid | short_of(c) then
    return false;
  end;
  if starters.count = 0 then
    return true;
  end;
  return starters.item[0] = c & wait_release[c];
end;

-- The short step goes as a follow-up step when no release runs and no other
-- channel is queued ahead of it. Its own deferred start at the front waits
-- for it.
function short_as_follow(): boolean;
begin
  return !rel.valid & (starters.count = 0 | starters.item[0] = short_step.channel);
end;

function one_step_waiting(): boolean;
begin
  return exists d: chan_t do wait_short[d] end;
end;

function queued_starter(c: chan_t): boolean;
begin
  for i: 0..CHANNELS - 1 do
    if i < starters.count then
      if starters.item[i] = c then
        return true;
      end;
    end;
  end;
  return false;
end;

procedure join_starters(c: chan_t);
begin
  if !queued_starter(c) then
    starters.item[starters.count] := c;
    starters.count := starters.count + 1;
  end;
end;

procedure pop_starter();
begin
  for i: 0..CHANNELS - 1 do
    if i + 1 < starters.count then
      starters.item[i] := starters.item[i + 1];
    end;
  end;
  undefine starters.item[starters.count - 1];
  starters.count := starters.count - 1;
end;

procedure start_release(c: chan_t; kind: follow_t; g: entry_opt_t; last: cell_opt_t);
begin
  assert !rel.valid "two releases at once";
  rel.valid := true;
  rel.wait := true;
  rel.channel := c;
  rel.kind := kind;
  rel.gap := g;
  if last = -1 then
    undefine rel.last;
  else
    rel.last := last;
  end;
  rel.reset := false;
  undefine rel.fresh;
end;

procedure next_step(kind: follow_t; g: entry_opt_t);
begin
  rel.wait := true;
  rel.kind := kind;
  rel.gap := g;
end;

procedure end_release();
begin
  undefine rel;
  rel.valid := false;
end;

procedure take_short(c: chan_t; kind: follow_t; g: entry_opt_t; last: cell_opt_t);
begin
  assert !short_step.valid "short register taken twice";
  short_step.valid := true;
  short_step.wait := true;
  short_step.fresh := true;
  short_step.channel := c;
  short_step.kind := kind;
  short_step.gap := g;
  if last = -1 then
    undefine short_step.last;
  else
    short_step.last := last;
  end;
end;

procedure clear_short();
begin
  undefine short_step;
  short_step.valid := false;
end;

-- Loss step: the lowest gap's marker, the entry freed, then the run above it
procedure loss_step(c: chan_t);
var g: entry_opt_t;
var n: entry_opt_t;
begin
  g := lowest(c);
  assert g != -1 "loss release without a lowest gap";
  assert gap[g].state = GAP_LOST | rel.reset "loss release of an open gap";
  marker(c, gap[g].lo, gap[g].hi);
  chan[c].next := gap[g].hi + 1;
  free_gap(g);
  n := above(c, chan[c].next - 1);
  next_step(FU_DETACH, n);
end;

-- VERDICT BUFFER DISPOSITIONS

procedure queue_slot(var q: slot_queue_t; k: slot_t);
begin
  assert q.count < PACKETS "verdict buffer queue overflow";
  q.item[q.count] := k;
  q.count := q.count + 1;
end;

procedure unqueue_slot(var q: slot_queue_t);
begin
  for i: 0..PACKETS - 1 do
    if i + 1 < q.count then
      q.item[i] := q.item[i + 1];
    end;
  end;
  undefine q.item[q.count - 1];
  q.count := q.count - 1;
end;

-- Stream holding an unfinished delivery of the channel
function stream_of(l: line_t; c: chan_t): stream_opt_t;
begin
  for j: stream_t do
    for i: 0..PACKETS - 1 do
      if i < vbuf[l].stream[j].count then
        if vbuf[l].pkt[vbuf[l].stream[j].item[i]].channel = c then
          return j;
        end;
      end;
    end;
  end;
  return -1;
end;

function pooled(l: line_t; c: chan_t): boolean;
begin
  for i: 0..PACKETS - 1 do
    if i < vbuf[l].pool.count then
      if vbuf[l].pkt[vbuf[l].pool.item[i]].channel = c then
        return true;
      end;
    end;
  end;
  return false;
end;

-- A free stream has no unfinished delivery and an empty splitter
function free_stream(l: line_t): stream_opt_t;
begin
  for j: stream_t do
    if vbuf[l].stream[j].count = 0 & vbuf[l].split[j] = -1 then
      return j;
    end;
  end;
  return -1;
end;

-- A delivery goes behind its channel's unfinished delivery, or to the pool
-- while its channel or older deliveries wait there, or to a free stream.
procedure place_delivery(l: line_t; k: slot_t);
var c: chan_t;
var j: stream_opt_t;
begin
  c := vbuf[l].pkt[k].channel;
  j := stream_of(l, c);
  if j != -1 then
    queue_slot(vbuf[l].stream[j], k);
  elsif vbuf[l].pool.count > 0 then
    queue_slot(vbuf[l].pool, k);
  else
    j := free_stream(l);
    if j != -1 then
      queue_slot(vbuf[l].stream[j], k);
    else
      queue_slot(vbuf[l].pool, k);
    end;
  end;
end;

procedure dispose_drop(l: line_t; k: slot_t);
begin
  vbuf[l].pkt[k].stage := PKT_DONE;
  undefine vbuf[l].pkt[k].ticket;
  undefine vbuf[l].pkt[k].cell;
end;

procedure dispose_deliver(l: line_t; k: slot_t; c: chan_t);
begin
  vbuf[l].pkt[k].stage := PKT_DELIVER;
  vbuf[l].pkt[k].ticket := issue(c);
  place_delivery(l, k);
end;

procedure dispose_store(l: line_t; k: slot_t; x: cell_t);
begin
  vbuf[l].pkt[k].stage := PKT_STORE;
  vbuf[l].pkt[k].cell := x;
  queue_slot(vbuf[l].store, k);
end;

-- VERIFICATION ORDER

procedure unorder(l: line_t);
var found: boolean;
begin
  found := false;
  for i: 0..2 * PACKETS - 1 do
    if i < vorder.count then
      if !found & vorder.item[i] = l then
        found := true;
      end;
      if found & i + 1 < vorder.count then
        vorder.item[i] := vorder.item[i + 1];
      end;
    end;
  end;
  assert found "verdict taken that was never verified";
  undefine vorder.item[vorder.count - 1];
  vorder.count := vorder.count - 1;
end;

function list_has(var q: park_list_t; l: line_t; k: slot_t): boolean;
begin
  for i: 0..2 * PACKETS - 1 do
    if i < q.count then
      if q.item[i].line = l & q.item[i].slot = k then
        return true;
      end;
    end;
  end;
  return false;
end;

procedure list_remove(var q: park_list_t; l: line_t; k: slot_t);
var found: boolean;
begin
  found := false;
  for i: 0..2 * PACKETS - 1 do
    if i < q.count then
      if !found & q.item[i].line = l & q.item[i].slot = k then
        found := true;
      end;
      if found & i + 1 < q.count then
        q.item[i] := q.item[i + 1];
      end;
    end;
  end;
  assert found "list entry missing";
  undefine q.item[q.count - 1];
  q.count := q.count - 1;
end;

procedure list_append(var q: park_list_t; l: line_t; k: slot_t);
begin
  assert q.count < 2 * PACKETS "list overflow";
  q.item[q.count].line := l;
  q.item[q.count].slot := k;
  q.count := q.count + 1;
end;

-- The port shows the line's oldest verdict not yet taken
function port(l: line_t): slot_opt_t;
begin
  for i: 0..PACKETS - 1 do
    if i < vbuf[l].count then
      if vbuf[l].pkt[i].stage = PKT_VERIFIED then
        return i;
      end;
    end;
  end;
  return -1;
end;

function first_verified(l: line_t): boolean;
begin
  return vorder.count > 0 & vorder.item[0] = l;
end;

-- CLASSIFICATION
function classify(c: chan_t; s: seq_t; restart: boolean): class_t;
begin
  if restart then
    return CLS_RESET;
  elsif chan[c].restarted then
    return CLS_HOLDOFF;
  elsif s < chan[c].next then
    return CLS_STALE;
  elsif s = chan[c].next then
    return CLS_IN_ORDER;
  elsif s <= chan[c].highest then
    return CLS_INSIDE;
  end;
  return CLS_AHEAD;
end;

-- Drops that no release can turn into another outcome
function counter_only(cls: class_t): boolean;
begin
  return cls = CLS_HOLDOFF | cls = CLS_STALE;
end;

function slot_class(l: line_t; k: slot_t): class_t;
begin
  return classify(vbuf[l].pkt[k].channel, vbuf[l].pkt[k].seq, vbuf[l].pkt[k].restart);
end;

-- A channel's verdicts are decided in the order of their verification,
-- except those of a counter class.
procedure check_order(l: line_t; k: slot_t; cls: class_t);
var c: chan_t;
var ref: park_ref_t;
var ahead: boolean;
begin
  c := vbuf[l].pkt[k].channel;
  if !counter_only(cls) then
    ahead := true;
    for i: 0..2 * PACKETS - 1 do
      if i < verified[c].count then
        ref := verified[c].item[i];
        if ref.line = l & ref.slot = k then
          ahead := false;
        elsif ahead then
          assert counter_only(slot_class(ref.line, ref.slot))
            "verdict decided ahead of an earlier verdict of its channel";
        end;
      end;
    end;
  end;
end;

-- SEQ_ARB DECISION OF A VERDICT
-- A decision that needs a free gap entry while none is free, or that would
-- start a release while the slot is not free for its channel, does not go
-- ahead, and its verdict waits in the park.
function decide(l: line_t; k: slot_t; from_port: boolean): outcome_t;
var c: chan_t;
var s: seq_t;
var cls: class_t;
var g: entry_opt_t;
var n: entry_opt_t;
var x: cell_opt_t;
var kind: follow_t;
var step_gap: entry_opt_t;
begin
  c := vbuf[l].pkt[k].channel;
  s := vbuf[l].pkt[k].seq;
  cls := slot_class(l, k);
  x := free_cell();
  n := free_entry();

  switch cls
  case CLS_HOLDOFF, CLS_STALE:
    check_order(l, k, cls);
    dispose_drop(l, k);

  case CLS_RESET:
    -- The new packet waits in its cell until the steps have released every
    -- gap and run with its marker, and the reset marker.
    if x = -1 then
      check_order(l, k, cls);
      dispose_drop(l, k);
    elsif !slot_free_for(c) then
      return DEC_RELEASE;
    else
      check_order(l, k, cls);
      dispose_store(l, k, x);
      take_cell(x, c, 0);
      cell[x].restart := true;
      cell[x].link := -1;
      chan[c].restarted := true;
      g := lowest(c);
      if g = -1 then
        start_release(c, FU_RESET, -1, -1);
      else
        start_release(c, FU_LOSS, g, -1);
      end;
      rel.reset := true;
      rel.fresh := x;
    end;

  case CLS_IN_ORDER:
    g := lookup(c, s);
    if g != -1 then
      assert gap[g].state = GAP_WAIT & gap[g].lo = s & gap[g].ins = -1
        "in-order copy at a lost or displaced lowest gap";
    end;
    if chan[c].pending = 0 then
      check_order(l, k, cls);
      dispose_deliver(l, k, c);
      chan[c].next := s + 1;
      if g = -1 then
        chan[c].highest := s;
      elsif gap[g].hi = s then
        -- The run that the fill uncovers leaves in the same decision.
        free_gap(g);
        n := above(c, s);
        if n = -1 then
          detach(c, chan[c].tail);
          chan[c].next := chan[c].highest + 1;
        else
          detach(c, gap[n].ins);
          chan[c].next := gap[n].lo;
          if gap[n].state = GAP_LOST then
            if slot_free_for(c) then
              start_release(c, FU_LOSS, n, -1);
            else
              deferred[c] := true;
              join_starters(c);
            end;
          end;
        end;
      else
        gap[g].lo := s + 1;
      end;
    elsif x = -1 then
      check_order(l, k, cls);
      dispose_drop(l, k);
    elsif !slot_free_for(c) & (short_step.valid | (from_port & one_step_waiting())) then
      -- A port's verdict leaves the short register to a head that waits
      -- for it.
      return DEC_SHORT;
    else
      -- Behind a pending drain: the packet is stored at the chain head and
      -- leaves with the run behind the earlier records. Its one step takes
      -- the release slot when that is free for the channel, and the short
      -- register otherwise.
      check_order(l, k, cls);
      dispose_store(l, k, x);
      take_cell(x, c, s);
      link_after(c, x, -1);
      chan[c].next := s + 1;
      kind := FU_RUN;
      step_gap := -1;
      if g = -1 then
        chan[c].highest := s;
      elsif gap[g].hi = s then
        free_gap(g);
        kind := FU_DETACH;
        step_gap := above(c, s);
      else
        gap[g].lo := s + 1;
        gap[g].ins := x;
      end;
      if slot_free_for(c) then
        if kind = FU_RUN then
          start_release(c, FU_RUN, -1, x);
        else
          start_release(c, FU_DETACH, step_gap, -1);
        end;
      elsif kind = FU_RUN then
        take_short(c, FU_RUN, -1, x);
      else
        take_short(c, FU_DETACH, step_gap, -1);
      end;
    end;

  case CLS_INSIDE:
    g := lookup(c, s);
    if g = -1 then
      check_order(l, k, cls);
      dispose_drop(l, k);
    elsif gap[g].state = GAP_LOST then
      check_order(l, k, cls);
      dispose_drop(l, k);
    elsif x = -1 then
      check_order(l, k, cls);
      dispose_drop(l, k);
    elsif gap[g].lo < s & s < gap[g].hi & n = -1 then
      return DEC_GAP;
    else
      check_order(l, k, cls);
      dispose_store(l, k, x);
      take_cell(x, c, s);
      link_after(c, x, gap[g].ins);
      if gap[g].lo = gap[g].hi then
        free_gap(g);
      elsif s = gap[g].lo then
        gap[g].lo := s + 1;
        gap[g].ins := x;
      elsif s = gap[g].hi then
        gap[g].hi := s - 1;
      else
        open_gap(n, c, s + 1, gap[g].hi, x, gap[g].due);
        gap[g].hi := s - 1;
      end;
    end;

  case CLS_AHEAD:
    if x = -1 then
      check_order(l, k, cls);
      dispose_drop(l, k);
    elsif s > chan[c].highest + 1 & n = -1 then
      return DEC_GAP;
    else
      check_order(l, k, cls);
      dispose_store(l, k, x);
      take_cell(x, c, s);
      if s > chan[c].highest + 1 then
        open_gap(n, c, chan[c].highest + 1, s - 1, chan[c].tail, false);
      end;
      link_after(c, x, chan[c].tail);
      chan[c].highest := s;
    end;
  endswitch;

  list_remove(verified[c], l, k);
  return DEC_DONE;
end;

-- FOLLOW-UP STEPS
procedure follow_step();
var c: chan_t;
var g: entry_opt_t;
var x: cell_t;
begin
  c := rel.channel;
  switch rel.kind
  case FU_RUN:
    detach(c, rel.last);
    end_release();

  case FU_DETACH:
    g := rel.gap;
    if g = -1 then
      detach(c, chan[c].tail);
      chan[c].next := chan[c].highest + 1;
    else
      assert gap[g].state != GAP_FREE & gap[g].channel = c "detach up to a gap of another channel";
      detach(c, gap[g].ins);
      chan[c].next := gap[g].lo;
    end;
    if g != -1 & (rel.reset | gap[g].state = GAP_LOST) then
      next_step(FU_LOSS, g);
    elsif rel.reset then
      next_step(FU_RESET, -1);
    else
      end_release();
    end;

  case FU_LOSS:
    loss_step(c);

  case FU_RESET:
    assert chan[c].head = -1 "held packets left behind by a session reset";
    reset_marker(c);
    x := rel.fresh;
    link_after(c, x, -1);
    rel.reset := false;
    rel.last := x;
    undefine rel.fresh;
    next_step(FU_RUN, -1);
  endswitch;
end;

-- SHORT STEP
-- The step of a one-step release. A detach that reaches a lost gap goes on
-- with its loss step in the follow-up register, or defers it while the slot
-- is not free for the channel.
procedure short_go();
var c: chan_t;
var g: entry_opt_t;
var x: cell_t;
begin
  c := short_step.channel;
  if short_step.kind = FU_RUN then
    x := short_step.last;
    clear_short();
    detach(c, x);
  else
    g := short_step.gap;
    clear_short();
    if g = -1 then
      detach(c, chan[c].tail);
      chan[c].next := chan[c].highest + 1;
    else
      assert gap[g].state != GAP_FREE & gap[g].channel = c "short step's next gap taken by another channel";
      detach(c, gap[g].ins);
      chan[c].next := gap[g].lo;
      if gap[g].state = GAP_LOST then
        if slot_free_for(c) then
          start_release(c, FU_LOSS, g, -1);
        else
          deferred[c] := true;
          join_starters(c);
        end;
      end;
    end;
  end;
end;

-- LOSS EVENT
-- An event whose entry has been closed or reused since it was posted is
-- dropped. The decision declares the entry lost, and a lowest entry is
-- released at once or, while the slot is not free, deferred.
procedure take_event();
var g: entry_t;
var c: chan_t;
begin
  g := event.index;
  c := event.channel;
  if gap[g].state = GAP_WAIT & gap[g].channel = c & gap[g].gen = event.gen then
    gap[g].state := GAP_LOST;
    gap[g].due := false;
    if gap[g].ins = -1 then
      if slot_free_for(c) then
        start_release(c, FU_LOSS, g, -1);
        rel.wait := false;
        loss_step(c);
      else
        deferred[c] := true;
        join_starters(c);
      end;
    end;
  end;
  undefine event;
  event.valid := false;
end;

-- Host flush: the chain leaves as a discard run, every entry is freed, and
-- the parked verdicts of the channel are discarded.
procedure flush(c: chan_t);
var r: drain_rec_t;
begin
  if chan[c].head != -1 then
    r.kind := REC_DISCARD;
    r.channel := c;
    r.cursor := chan[c].head;
    r.last := chan[c].tail;
    r.short := run_cells(chan[c].head, chan[c].tail) <= SHORT_CELLS;
    undefine r.ticket;
    undefine r.lo;
    undefine r.hi;
    push(r);
    chan[c].head := -1;
    chan[c].tail := -1;
  end;
  for g: entry_t do
    if gap[g].state != GAP_FREE & gap[g].channel = c then
      free_gap(g);
    end;
  end;
  chan[c].next := chan[c].highest + 1;
  discard[c] := plist[c].count;
  wait_gap[c] := false;
  wait_release[c] := false;
  wait_short[c] := false;
  deferred[c] := false;
  -- A waiting short step leaves with the chain. Its packet stays counted.
  if short_of(c) then
    clear_short();
  end;
  skipped[c] := true;
  flushed := true;
end;

-- PARK
-- The list head of a channel that is not releasing may be decided once what
-- it waits for is free. A head that a flush discarded is dropped whatever
-- the channel is doing.
function candidate(c: chan_t): boolean;
begin
  if plist[c].count = 0 then
    return false;
  end;
  if discard[c] > 0 then
    return true;
  end;
  return !releasing(c) & !busy(c)
       & (!wait_gap[c] | free_entry() != -1)
       & (!wait_release[c] | slot_free_for(c) | (wait_short[c] & !short_step.valid));
end;

procedure park(l: line_t; k: slot_t);
var c: chan_t;
begin
  c := vbuf[l].pkt[k].channel;
  assert !counter_only(slot_class(l, k)) "verdict of a counter class parked";
  vbuf[l].pkt[k].stage := PKT_PARKED;
  list_append(plist[c], l, k);
end;

procedure hold_head(c: chan_t; outcome: outcome_t);
begin
  if outcome = DEC_GAP then
    wait_gap[c] := true;
  else
    wait_release[c] := true;
    wait_short[c] := outcome = DEC_SHORT;
    join_starters(c);
  end;
end;

procedure decide_head(c: chan_t);
var ref: park_ref_t;
var outcome: outcome_t;
begin
  ref := plist[c].item[0];
  if discard[c] > 0 then
    dispose_drop(ref.line, ref.slot);
    list_remove(verified[c], ref.line, ref.slot);
    list_remove(plist[c], ref.line, ref.slot);
    discard[c] := discard[c] - 1;
  else
    outcome := decide(ref.line, ref.slot, false);
    if outcome = DEC_DONE then
      list_remove(plist[c], ref.line, ref.slot);
      wait_gap[c] := false;
      wait_release[c] := false;
      wait_short[c] := false;
    else
      hold_head(c, outcome);
    end;
  end;
end;

-- LOW-PRIORITY SOURCES
-- A gap event goes ahead of the host flush. Neither is granted while its
-- channel is between two release steps, or while the marker room flag is
-- clear.
function low_priority(host_flush: boolean): boolean;
begin
  if !room() then
    return false;
  end;
  if event.valid then
    if !busy(event.channel) then
      take_event();
      return true;
    end;
  end;
  if host_flush then
    if !busy(FLUSH_CHANNEL) then
      flush(FLUSH_CHANNEL);
      return true;
    end;
  end;
  return false;
end;

-- PORTS
-- A port's verdict may be granted when it is of a counter class, or when it
-- was verified before the other line's verdicts not yet taken and its
-- channel is free. A verdict of a releasing or listed channel parks instead.
function port_grant(l: line_t): boolean;
var k: slot_opt_t;
var c: chan_t;
begin
  k := port(l);
  if k = -1 | !room() then
    return false;
  end;
  c := vbuf[l].pkt[k].channel;
  if counter_only(slot_class(l, k)) then
    return true;
  end;
  return first_verified(l) & !releasing(c) & plist[c].count = 0;
end;

function port_parks(l: line_t; decided: chan_opt_t): boolean;
var k: slot_opt_t;
var c: chan_t;
begin
  k := port(l);
  if k = -1 then
    return false;
  end;
  c := vbuf[l].pkt[k].channel;
  if counter_only(slot_class(l, k)) | decided = c then
    return false;
  end;
  return first_verified(l) & (releasing(c) | plist[c].count > 0);
end;

procedure decide_port(l: line_t);
var k: slot_t;
var c: chan_t;
var outcome: outcome_t;
begin
  k := port(l);
  c := vbuf[l].pkt[k].channel;
  unorder(l);
  outcome := decide(l, k, true);
  if outcome != DEC_DONE then
    park(l, k);
    hold_head(c, outcome);
  end;
end;

-- VERDICT BUFFER HEADS

-- The oldest packet's slot frees once it is finished. The model keeps the
-- oldest packet in slot 0, so freeing it moves the line's slots and every
-- reference to them down by one. This only names the slots differently.
procedure shift_ref(var k: slot_t);
begin
  assert k > 0 "reference to a freed packet slot";
  k := k - 1;
end;

procedure shift_queue(var q: slot_queue_t);
begin
  for i: 0..PACKETS - 1 do
    if i < q.count then
      shift_ref(q.item[i]);
    end;
  end;
end;

procedure shift_list(var q: park_list_t; l: line_t);
begin
  for i: 0..2 * PACKETS - 1 do
    if i < q.count then
      if q.item[i].line = l then
        shift_ref(q.item[i].slot);
      end;
    end;
  end;
end;

procedure free_slots(l: line_t);
begin
  if vbuf[l].count > 0 then
    if vbuf[l].pkt[0].stage = PKT_DONE then
      for i: 0..PACKETS - 1 do
        if i + 1 < vbuf[l].count then
          vbuf[l].pkt[i] := vbuf[l].pkt[i + 1];
        end;
      end;
      undefine vbuf[l].pkt[vbuf[l].count - 1];
      vbuf[l].pkt[vbuf[l].count - 1].stage := PKT_FREE;
      vbuf[l].count := vbuf[l].count - 1;
      shift_queue(vbuf[l].store);
      shift_queue(vbuf[l].pool);
      for j: stream_t do
        shift_queue(vbuf[l].stream[j]);
        if vbuf[l].split[j] != -1 then
          assert vbuf[l].split[j] > 0 "reference to a freed packet slot";
          vbuf[l].split[j] := vbuf[l].split[j] - 1;
        end;
      end;
      for c: chan_t do
        shift_list(plist[c], l);
        shift_list(verified[c], l);
      end;
    end;
  end;
end;

-- Writer of one line: the store engine's head lands in its cell.
procedure write(l: line_t);
var k: slot_t;
var x: cell_t;
begin
  k := vbuf[l].store.item[0];
  x := vbuf[l].pkt[k].cell;
  assert cell[x].owner = vbuf[l].pkt[k].channel
       & (cell[x].seq = vbuf[l].pkt[k].seq | cell[x].restart)
    "store writes a cell that another packet owns";
  assert !cell[x].written "cell written twice";
  cell[x].written := true;
  unqueue_slot(vbuf[l].store);
  dispose_drop(l, k);
end;

-- Each stream passes its next delivery to its splitter once the splitter is
-- empty. In a cycle without a disposition the pool's oldest delivery goes to
-- its channel's stream, or to the lowest stream that holds no delivery,
-- whatever its splitter holds.
procedure move_streams(l: line_t; disposed: boolean);
var k: slot_t;
var j: stream_opt_t;
begin
  for i: stream_t do
    if vbuf[l].split[i] = -1 & vbuf[l].stream[i].count > 0 then
      vbuf[l].split[i] := vbuf[l].stream[i].item[0];
      unqueue_slot(vbuf[l].stream[i]);
    end;
  end;
  if !disposed & vbuf[l].pool.count > 0 then
    k := vbuf[l].pool.item[0];
    j := stream_of(l, vbuf[l].pkt[k].channel);
    if j = -1 then
      for i: stream_t do
        if j = -1 & vbuf[l].stream[i].count = 0 then
          j := i;
        end;
      end;
    end;
    if j != -1 then
      unqueue_slot(vbuf[l].pool);
      queue_slot(vbuf[l].stream[j], k);
    end;
  end;
end;

-- DELIVER AND DRAIN LANES

-- A started item may output when its ticket is the channel's next, and a
-- run only once its next cell is written.
function item_ready(r: drain_rec_t): boolean;
begin
  if r.kind = REC_MARKER | r.kind = REC_RESET then
    return r.ticket = 0;
  elsif r.kind = REC_RUN then
    return r.ticket = 0 & cell[r.cursor].written;
  end;
  return false;
end;

-- A line's splitter whose packet carries its channel's next ticket goes.
procedure deliver_line(l: line_t);
var k: slot_opt_t;
var c: chan_t;
var done: boolean;
begin
  done := false;
  for j: stream_t do
    k := vbuf[l].split[j];
    if !done & k != -1 then
      if vbuf[l].pkt[k].ticket = 0 then
        c := vbuf[l].pkt[k].channel;
        if vbuf[l].pkt[k].restart then
          emit_new(c);
        else
          emit(c, vbuf[l].pkt[k].seq, vbuf[l].pkt[k].seq);
        end;
        vbuf[l].split[j] := -1;
        dispose_drop(l, k);
        advance(c);
        done := true;
      end;
    end;
  end;
end;

-- One step of a started item: a marker, or one cell (one packet) of a run.
-- Returns true when the item has ended.
function lane_step(var r: drain_rec_t): boolean;
var x: cell_t;
var c: chan_t;
begin
  c := r.channel;
  if r.kind = REC_MARKER then
    emit(c, r.lo, r.hi);
    chan[c].pending := chan[c].pending - 1;
    return true;
  end;
  if r.kind = REC_RESET then
    emit_reset(c);
    chan[c].pending := chan[c].pending - 1;
    return true;
  end;
  x := r.cursor;
  assert cell[x].owner = c "drain reads a cell of another owner";
  assert cell[x].written "drain outputs a cell before its write lands";
  if cell[x].restart then
    emit_new(c);
  else
    emit(c, cell[x].seq, cell[x].seq);
  end;
  if x = r.last then
    give_back(x);
    chan[c].pending := chan[c].pending - 1;
    return true;
  end;
  r.cursor := cell[x].link;
  give_back(x);
  return false;
end;

-- A discard run frees each cell once it is written, and outputs nothing.
function discard_step(var r: drain_rec_t): boolean;
var x: cell_t;
begin
  x := r.cursor;
  if cell[x].written then
    if x = r.last then
      give_back(x);
      return true;
    end;
    r.cursor := cell[x].link;
    give_back(x);
  end;
  return false;
end;

procedure end_short();
begin
  undefine short_lane.rec;
  short_lane.valid := false;
end;

procedure end_long(c: chan_t);
begin
  undefine long_slot[c].rec;
  long_slot[c].valid := false;
end;

procedure end_lead();
begin
  undefine lead.rec;
  lead.valid := false;
end;

-- The lead lane reads a marker or the first packet of a run. The rest of the
-- run takes its channel's long-lane slot and keeps the run's ticket.
procedure lead_step();
var c: chan_t;
begin
  c := lead.rec.channel;
  if lead.rec.kind = REC_RUN & lead.rec.cursor != lead.rec.last then
    assert !long_slot[c].valid "lead lane hands a run to a busy long-lane slot";
    if lane_step(lead.rec) then
      error "run ended in the lead lane before its last packet";
    end;
    long_slot[c].valid := true;
    long_slot[c].rec := lead.rec;
    long_slot[c].rec.short := false;
    end_lead();
  elsif lane_step(lead.rec) then
    end_lead();
    advance(c);
  end;
end;

-- A channel's head item may start in its lane when no lane holds an
-- unfinished record of the channel. The short lane reads one item at a time,
-- and the long lane holds one item per channel.
function can_start(c: chan_t): boolean;
begin
  if items[c].count = 0 then
    return false;
  end;
  if in_lanes(c) then
    return false;
  end;
  if items[c].item[0].short then
    return !short_lane.valid;
  end;
  return true;
end;

procedure start_item(c: chan_t);
begin
  if items[c].item[0].short then
    short_lane.valid := true;
    short_lane.rec := items[c].item[0];
  else
    long_slot[c].valid := true;
    long_slot[c].rec := items[c].item[0];
  end;
  unqueue(c);
end;

procedure take_lead();
begin
  if !lead.valid & lead_queue.count > 0 then
    lead.valid := true;
    lead.rec := lead_queue.item[0];
    for i: 0..CHANNELS - 1 do
      if i + 1 < lead_queue.count then
        lead_queue.item[i] := lead_queue.item[i + 1];
      end;
    end;
    undefine lead_queue.item[lead_queue.count - 1];
    lead_queue.count := lead_queue.count - 1;
  end;
end;

function source_ready(src: source_t): boolean;
begin
  switch src
  case SRC_LINE_A:
    return exists j: stream_t do vbuf[LINE_A].split[j] != -1 end;
  case SRC_LINE_B:
    return exists j: stream_t do vbuf[LINE_B].split[j] != -1 end;
  case SRC_SHORT:
    return short_lane.valid & short_lane.rec.kind != REC_DISCARD;
  case SRC_LEAD:
    return lead.valid;
  case SRC_LONG:
    return exists c: chan_t do long_slot[c].valid & long_slot[c].rec.kind != REC_DISCARD end;
  endswitch;
  return false;
end;

function any_source(): boolean;
begin
  return source_ready(SRC_LINE_A) | source_ready(SRC_LINE_B) | source_ready(SRC_SHORT)
       | source_ready(SRC_LEAD) | source_ready(SRC_LONG);
end;

function quiet(): boolean;
begin
  return (forall l: line_t do forall c: chan_t do carried(l, c) -> sent[l][c] = length(c) end end)
       & (forall l: line_t do vbuf[l].count = 0 end)
       & (forall c: chan_t do items[c].count = 0 & !long_slot[c].valid & plist[c].count = 0
                              & !deferred[c] end)
       & !short_lane.valid & !lead.valid & lead_queue.count = 0 & !event.valid & !rel.valid
       & starters.count = 0 & !short_step.valid
       & (forall g: entry_t do gap[g].state = GAP_FREE end)
       & (forall c: chan_t do chan[c].next = chan[c].highest + 1
                              & (skipped[c] | out_next[c] = chan[c].next)
                              & out_new[c] = chan[c].restarted end)
       & (forall x: cell_t do cell[x].owner = -1 end);
end;

-- START

startstate "start"
begin
  for l: line_t do
    for c: chan_t do
      sent[l][c] := 0;
    end;
    undefine vbuf[l];
    vbuf[l].count := 0;
    for k: slot_t do
      vbuf[l].pkt[k].stage := PKT_FREE;
    end;
    vbuf[l].store.count := 0;
    vbuf[l].pool.count := 0;
    for j: stream_t do
      vbuf[l].stream[j].count := 0;
      vbuf[l].split[j] := -1;
    end;
    port_wait[l] := 0;
  end;
  undefine vorder;
  vorder.count := 0;
  for c: chan_t do
    chan[c].next := 0;
    chan[c].highest := -1;
    chan[c].head := -1;
    chan[c].tail := -1;
    chan[c].pending := 0;
    chan[c].ticket := 0;
    chan[c].restarted := false;
    deferred[c] := false;
    undefine plist[c];
    plist[c].count := 0;
    undefine verified[c];
    verified[c].count := 0;
    wait_gap[c] := false;
    wait_release[c] := false;
    wait_short[c] := false;
    discard[c] := 0;
    out_next[c] := 0;
    skipped[c] := false;
    out_reset[c] := false;
    out_new[c] := false;
  end;
  undefine rel;
  rel.valid := false;
  undefine starters;
  starters.count := 0;
  undefine short_step;
  short_step.valid := false;
  park_short := false;
  short_wait := 0;
  short_passed := false;
  port_turn := LINE_B;
  for g: entry_t do
    gap[g].state := GAP_FREE;
    gap[g].gen := 0;
    undefine gap[g].due;
    undefine gap[g].channel;
    undefine gap[g].lo;
    undefine gap[g].hi;
    undefine gap[g].ins;
  end;
  undefine event;
  event.valid := false;
  flushed := false;
  restart_sent := false;
  idle_phase := false;
  for x: cell_t do
    cell[x].owner := -1;
    undefine cell[x].seq;
    undefine cell[x].restart;
    undefine cell[x].written;
    undefine cell[x].link;
  end;
  for c: chan_t do
    items[c].count := 0;
    undefine items[c].item;
    long_slot[c].valid := false;
    undefine long_slot[c].rec;
  end;
  short_lane.valid := false;
  undefine short_lane.rec;
  lead.valid := false;
  undefine lead.rec;
  lead_queue.count := 0;
  undefine lead_queue.item;
end;

-- LINES
-- A line verifies its next verdict for a channel, possibly after losing
-- some sequences, into a free packet slot. Both lines can verify in the same
-- cycle. Line B never carries channel 1, whose gaps close only by loss.

procedure verify(l: line_t; c: chan_t; s: seq_t; restart: boolean);
var k: slot_t;
begin
  k := vbuf[l].count;
  assert vbuf[l].pkt[k].stage = PKT_FREE "packet slot given twice";
  vbuf[l].pkt[k].stage := PKT_VERIFIED;
  vbuf[l].pkt[k].channel := c;
  vbuf[l].pkt[k].seq := s;
  vbuf[l].pkt[k].restart := restart;
  undefine vbuf[l].pkt[k].ticket;
  undefine vbuf[l].pkt[k].cell;
  vbuf[l].count := vbuf[l].count + 1;
  vorder.item[vorder.count] := l;
  vorder.count := vorder.count + 1;
  list_append(verified[c], l, k);
end;

ruleset l: line_t; c: chan_t; s: seq_t do
  rule "verdict"
    carried(l, c) & sent[l][c] <= s & s < length(c) & vbuf[l].count < PACKETS
  ==>
  begin
    verify(l, c, s, false);
    sent[l][c] := s + 1;
  end;
endruleset;

-- The publisher restarts one channel once. Its first new packet may come on
-- any line that carries the channel, after any part of the old session.
ruleset l: line_t do
  rule "restart"
    RESTARTS > 0 & !restart_sent & carried(l, RESTART_CHANNEL) & vbuf[l].count < PACKETS
  ==>
  begin
    verify(l, RESTART_CHANNEL, 0, true);
    restart_sent := true;
  end;
endruleset;

ruleset l: line_t; c: chan_t do
  rule "line ends"
    carried(l, c) & sent[l][c] < length(c)
  ==>
  begin
    sent[l][c] := length(c);
  end;
endruleset;

-- CLOCK
-- Order inside a cycle: deliver and the drain lanes act on the state left
-- by the previous cycle, then the items start, then the verdict buffers'
-- engines, then seq_arb with one grant, then the ports that park, then the
-- gap timers. seq_arb updates its state in the cycle of the decision, which
-- is the forwarding assumption for back-to-back events on one channel.

-- Deliver tries one source that holds a record and a lane starts an item
-- when one can start. A write may not land and no deadline may pass. The
-- low-priority sources may be ripe in any cycle, which covers every age.
ruleset write_a: boolean; write_b: boolean; pick: source_t; start: chan_opt_t;
        expire: entry_opt_t; host_flush: boolean; ripe: boolean do
  rule "cycle"
    (!ripe | event.valid | host_flush) &
    (!write_a | vbuf[LINE_A].store.count > 0)
    & (!write_b | vbuf[LINE_B].store.count > 0)
    & (!host_flush | (FLUSHES > 0 & !flushed))
    & (expire = -1 | gap[expire].state = GAP_WAIT & !gap[expire].due)
    & (pick = SRC_NONE & !any_source() | pick != SRC_NONE & source_ready(pick))
    & (start = -1 & !(exists d: chan_t do can_start(d) end) | start != -1 & can_start(start))
  ==>
  var granted: boolean;
  var decided: chan_opt_t;
  var disposed: array [line_t] of boolean;
  var waiting: array [line_t] of slot_opt_t;
  var between: boolean;
  var ripened: boolean;
  var c: chan_t;
  var l: line_t;
  var g: entry_opt_t;
  var pc: chan_opt_t;
  var short_ready: boolean;
  var short_follow: boolean;
  var kept: boolean;
  var held: boolean;
  var stepped: boolean;
  var owner: chan_t;
  begin
    -- DRAIN LANES AND DELIVER
    -- Discard runs read without the output. Deliver takes one source, which
    -- goes when its record carries the channel's next ticket.
    if short_lane.valid then
      if short_lane.rec.kind = REC_DISCARD then
        if discard_step(short_lane.rec) then
          end_short();
        end;
      end;
    end;
    for d: chan_t do
      if long_slot[d].valid then
        if long_slot[d].rec.kind = REC_DISCARD then
          if discard_step(long_slot[d].rec) then
            end_long(d);
          end;
        end;
      end;
    end;
    switch pick
    case SRC_LINE_A:
      deliver_line(LINE_A);
    case SRC_LINE_B:
      deliver_line(LINE_B);
    case SRC_SHORT:
      if item_ready(short_lane.rec) then
        c := short_lane.rec.channel;
        if lane_step(short_lane.rec) then
          end_short();
          advance(c);
        end;
      end;
    case SRC_LEAD:
      if item_ready(lead.rec) then
        lead_step();
      end;
    case SRC_LONG:
      pc := -1;
      for d: chan_t do
        if pc = -1 & long_slot[d].valid then
          if long_slot[d].rec.kind != REC_DISCARD & item_ready(long_slot[d].rec) then
            pc := d;
          end;
        end;
      end;
      if pc != -1 then
        if lane_step(long_slot[pc].rec) then
          end_long(pc);
          advance(pc);
        end;
      end;
    endswitch;

    -- ITEM START, ONE A CYCLE, AND THE LEAD LANE'S QUEUE
    if start != -1 then
      if can_start(start) then
        start_item(start);
      end;
    end;
    take_lead();

    -- VERDICT BUFFER ENGINES
    for m: line_t do
      if vbuf[m].store.count > 0 & ((m = LINE_A & write_a) | (m = LINE_B & write_b)) then
        write(m);
      end;
      free_slots(m);
    end;

    -- SEQ_ARB, ONE GRANT
    -- Follow-up steps go first, then a short step whose slot is free, ripe
    -- sources, a deferred start, the ports in turn, the park's source (a
    -- short step or the candidate), gap events and the host flush.
    for m: line_t do
      if port_grant(m) then
        waiting[m] := port(m);
      else
        waiting[m] := -1;
      end;
      disposed[m] := false;
    end;
    granted := false;
    ripened := false;
    decided := -1;
    between := rel.valid & rel.wait;

    -- The model grants and decides in one cycle, so a short step is offered
    -- two cycles after its starter, as a follow-up step is. That first
    -- offer must never fall on a step of the running release. The model
    -- has no busy cycles after a plain decision, so the step's channel is
    -- never busy while it waits.
    held := short_step.valid & short_step.wait;
    short_ready := short_step.valid & !short_step.wait
                 & (short_step.fresh | !busy(short_step.channel));
    short_follow := short_ready & short_as_follow();
    if short_ready & short_step.fresh then
      assert !(rel.valid & !rel.wait) "short step offered in a cycle of the running release";
    end;

    -- A short step offered in an earlier cycle that only follow-up steps
    -- took would be waiting for the release.
    stepped := rel.valid & !rel.wait;
    if stepped then
      owner := rel.channel;
      follow_step();
      granted := true;
      if !rel.valid & short_ready then
        assert short_step.channel = owner | short_passed
          "one-step release waits for another channel's release";
      end;
    end;
    if !granted & short_follow then
      short_go();
      granted := true;
    end;
    if !granted & ripe then
      granted := low_priority(host_flush);
      ripened := granted;
    end;
    if !granted & !rel.valid & starters.count > 0 then
      c := starters.item[0];
      if deferred[c] & !short_of(c) then
        deferred[c] := false;
        pop_starter();
        start_release(c, FU_LOSS, lowest(c), -1);
        rel.wait := false;
        loss_step(c);
        granted := true;
      end;
    end;
    if !granted then
      for i: 0..1 do
        if i = 0 then
          l := (port_turn = LINE_A) ? LINE_B : LINE_A;
        else
          l := port_turn;
        end;
        if !granted & port_grant(l) then
          decided := vbuf[l].pkt[port(l)].channel;
          disposed[l] := true;
          decide_port(l);
          port_turn := l;
          granted := true;
        end;
      end;
    end;

    -- PARK'S SOURCE
    -- The head that the slot is kept for goes first, then the lowest
    -- channel. A short step goes ahead of the candidate unless that head is
    -- kept or the source's previous grant was a short step.
    pc := -1;
    kept := false;
    if starters.count > 0 then
      if candidate(starters.item[0]) & wait_release[starters.item[0]]
         & slot_free_for(starters.item[0]) then
        pc := starters.item[0];
        kept := true;
      end;
    end;
    for d: chan_t do
      if pc = -1 & candidate(d) then
        pc := d;
      end;
    end;
    if pc != -1 & !room() then
      pc := -1;
    end;
    if !granted & short_ready & !short_follow & !(pc != -1 & (kept | park_short)) then
      short_go();
      park_short := true;
      granted := true;
    end;
    if !granted & pc != -1 then
      l := plist[pc].item[0].line;
      decided := pc;
      disposed[l] := true;
      decide_head(pc);
      park_short := false;
      granted := true;
    end;
    if !granted then
      granted := low_priority(host_flush);
    end;

    if between then
      rel.wait := false;
    end;

    -- A short step waits at most SHORT_WAIT cycles in which it can be
    -- granted. Cycles that go to a ripe source do not count, as for the
    -- ports.
    if held & short_step.valid then
      short_step.wait := false;
    elsif short_ready & short_step.valid then
      short_step.fresh := false;
      if granted & !stepped then
        short_passed := true;
      end;
      if !ripened then
        assert short_wait + 1 < SHORT_WAIT "short step held past its wait bound";
        short_wait := short_wait + 1;
      end;
    elsif !short_step.valid then
      short_wait := 0;
      short_passed := false;
    end;

    -- PORTS THAT PARK
    -- A verdict of a releasing or listed channel leaves its port for the
    -- park, but not in a cycle in which a verdict of its channel is decided.
    -- The older of two ports goes first.
    for i: 0..1 do
      if vorder.count > 0 then
        l := vorder.item[0];
        if port_parks(l, decided) then
          unorder(l);
          park(l, port(l));
        end;
      end;
    end;

    -- A port's verdict that could be granted waits at most PORT_WAIT such
    -- cycles, whatever other channels are releasing. Cycles that go to a
    -- ripe source do not count, because the model lets a source ripen in
    -- every cycle.
    for m: line_t do
      if waiting[m] != -1 & waiting[m] = port(m) & port_grant(m) then
        if !ripened then
          assert port_wait[m] + 1 < PORT_WAIT "port's verdict held past its wait bound";
          port_wait[m] := port_wait[m] + 1;
        end;
      else
        port_wait[m] := 0;
      end;
    end;

    -- STREAMS AND POOL
    for m: line_t do
      move_streams(m, disposed[m]);
    end;

    -- STARTERS
    -- An entry leaves the queue at the front once neither of its flags is set.
    for i: 0..CHANNELS - 1 do
      if starters.count > 0 then
        if !deferred[starters.item[0]] & !wait_release[starters.item[0]] then
          pop_starter();
        end;
      end;
    end;

    -- GAP TIMERS
    -- A deadline is held while the channel has parked verdicts. A pending
    -- loss enters the event register when it is empty.
    if expire != -1 then
      if gap[expire].state = GAP_WAIT & !gap[expire].due & plist[gap[expire].channel].count = 0 then
        gap[expire].due := true;
      end;
    end;
    if !event.valid then
      g := -1;
      for h: entry_t do
        if g = -1 & gap[h].state = GAP_WAIT & gap[h].due then
          g := h;
        end;
      end;
      if g != -1 then
        event.valid := true;
        event.index := g;
        event.channel := gap[g].channel;
        event.gen := gap[g].gen;
        gap[g].due := false;
      end;
    end;
  end;
endruleset;

-- PROPERTIES

invariant "cells of a chain belong to its channel"
  forall c: chan_t do
    (chan[c].head != -1 -> cell[chan[c].head].owner = c)
    & (chan[c].tail != -1 -> (cell[chan[c].tail].owner = c & cell[chan[c].tail].link = -1))
  end;

invariant "insertion points belong to the channel"
  forall g: entry_t do
    (gap[g].state != GAP_FREE & gap[g].ins != -1) -> cell[gap[g].ins].owner = gap[g].channel
  end;

invariant "lowest gap has no insertion point outside a release"
  forall g: entry_t do
    (gap[g].state != GAP_FREE & !releasing(gap[g].channel))
      -> ((gap[g].lo = chan[gap[g].channel].next) = (gap[g].ins = -1))
  end;

invariant "held cells are ordered and above next"
  forall x: cell_t do
    (cell[x].owner != -1 & cell[x].link != -1) -> (cell[cell[x].link].owner = cell[x].owner & cell[cell[x].link].seq > cell[x].seq)
  end;

invariant "output follows decisions"
  forall c: chan_t do out_next[c] <= chan[c].next end;

invariant "stores name cells of their channel"
  forall l: line_t do forall k: slot_t do
    vbuf[l].pkt[k].stage = PKT_STORE
      -> cell[vbuf[l].pkt[k].cell].owner = vbuf[l].pkt[k].channel & !cell[vbuf[l].pkt[k].cell].written
  end end;

invariant "streams never hold deliveries of one channel"
  forall l: line_t do forall i: stream_t do forall j: stream_t do
    i < j -> !(exists a: 0..PACKETS - 1 do exists b: 0..PACKETS - 1 do
      a < vbuf[l].stream[i].count & b < vbuf[l].stream[j].count
      & vbuf[l].pkt[vbuf[l].stream[i].item[a]].channel = vbuf[l].pkt[vbuf[l].stream[j].item[b]].channel
    end end)
  end end end;

invariant "park entries name parked packets of their channel"
  forall c: chan_t do forall i: 0..2 * PACKETS - 1 do
    i < plist[c].count -> (vbuf[plist[c].item[i].line].pkt[plist[c].item[i].slot].stage = PKT_PARKED
                            & vbuf[plist[c].item[i].line].pkt[plist[c].item[i].slot].channel = c)
  end end;

invariant "every parked packet is listed"
  forall l: line_t do forall k: slot_t do
    vbuf[l].pkt[k].stage = PKT_PARKED -> list_has(plist[vbuf[l].pkt[k].channel], l, k)
  end end;

-- Every step other than an idle cycle consumes an input, a decision, a write,
-- an event or an output, so the state graph has no cycle besides idle
-- self-loops. A state whose every step is idle must therefore be quiet, and the
-- stuttering check finds any that is not. Quiet states get a step of their own.
rule "done"
  quiet()
==>
begin
  idle_phase := !idle_phase;
end;

-- Covers. Each names the runs that must reach it, and make model drops the
-- covers of the other runs.
cover "held heartbeat written" exists x: cell_t do cell[x].owner = HEARTBEAT_CHANNEL & cell[x].seq = HEARTBEAT_SEQ & cell[x].written end; -- runs: plain park
cover "drain waits on an unwritten cell" short_lane.valid & short_lane.rec.kind = REC_RUN & !cell[short_lane.rec.cursor].written; -- runs: plain reset park
cover "lead lane waits on an unwritten cell" lead.valid & lead.rec.kind = REC_RUN & !cell[lead.rec.cursor].written; -- runs: plain reset park
cover "two channels draining at once" exists c: chan_t do (long_slot[c].valid | lead.valid & lead.rec.channel = c) & short_lane.valid & short_lane.rec.channel != c end; -- runs: plain reset park
cover "lane head waits for a direct delivery" (short_lane.valid & short_lane.rec.kind != REC_DISCARD & short_lane.rec.ticket > 0) | (lead.valid & lead.rec.ticket > 0); -- runs: plain reset park
cover "discard run waits on a decided store" exists c: chan_t do long_slot[c].valid & long_slot[c].rec.kind = REC_DISCARD & !cell[long_slot[c].rec.cursor].written end; -- runs: park
cover "LOST marker released" exists c: chan_t do (items[c].count > 0 & items[c].item[0].kind = REC_MARKER) | (lead.valid & lead.rec.kind = REC_MARKER & lead.rec.channel = c) end; -- runs: plain reset park
cover "marker room clear" !room(); -- runs: reset
cover "item waits for its channel in another lane" exists c: chan_t do items[c].count > 0 & in_lanes(c) end; -- runs: plain reset park
cover "lead lane hands a run to the long lane" exists c: chan_t do long_slot[c].valid & long_slot[c].rec.kind = REC_RUN & !long_slot[c].rec.short & lead.valid end; -- runs: plain park
cover "verdict parked behind a release" exists c: chan_t do plist[c].count > 0 & releasing(c) end; -- runs: plain reset park
cover "parked head waits for the release slot" exists c: chan_t do wait_release[c] end; -- runs: reset short
cover "loss release deferred" exists c: chan_t do deferred[c] end; -- runs: plain reset park
cover "two verdicts of one channel parked" exists c: chan_t do plist[c].count > 1 end; -- runs: plain reset park
cover "counter-class verdict at a port while its channel releases" exists l: line_t do port(l) != -1 & releasing(vbuf[l].pkt[port(l)].channel) & counter_only(slot_class(l, port(l))) end; -- runs: plain reset park
cover "dispositions out of line order" exists l: line_t do vbuf[l].count = 2 & vbuf[l].pkt[0].stage = PKT_PARKED & vbuf[l].pkt[1].stage != PKT_VERIFIED & vbuf[l].pkt[1].stage != PKT_PARKED end; -- runs: plain reset park
cover "delivery waits in the pool" exists l: line_t do vbuf[l].pool.count > 0 end; -- runs: reset park
cover "delivery behind a busy splitter" exists l: line_t do exists j: stream_t do vbuf[l].split[j] != -1 & vbuf[l].stream[j].count > 0 & vbuf[l].pkt[vbuf[l].split[j]].channel != vbuf[l].pkt[vbuf[l].stream[j].item[0]].channel end end; -- runs: reset park
cover "both lines verified with no verdict taken" vorder.count > 1 & vorder.item[0] != vorder.item[1]; -- runs: plain reset park
cover "restart behind held packets" rel.valid & rel.reset & rel.kind = FU_LOSS; -- runs: reset
cover "restart packet held behind its drain while the line moves on" exists x: cell_t do cell[x].owner != -1 & cell[x].restart & vbuf[LINE_A].count = 0 & vbuf[LINE_B].count = 0 & chan[cell[x].owner].pending > 1 end; -- runs: reset
cover "flush discards a parked verdict" exists c: chan_t do discard[c] > 0 end; -- runs: park
cover "two streams of a line hold two channels" exists l: line_t do exists i: stream_t do exists j: stream_t do i < j & vbuf[l].split[i] != -1 & vbuf[l].split[j] != -1 & vbuf[l].pkt[vbuf[l].split[i]].channel != vbuf[l].pkt[vbuf[l].split[j]].channel end end end; -- runs: plain
cover "delivery on another stream behind its channel's splitter" exists l: line_t do exists i: stream_t do exists j: stream_t do i != j & vbuf[l].split[i] != -1 & vbuf[l].split[j] != -1 & vbuf[l].pkt[vbuf[l].split[i]].channel = vbuf[l].pkt[vbuf[l].split[j]].channel end end end; -- runs: plain
cover "one-step release beside another channel's release" short_step.valid & rel.valid & rel.channel != short_step.channel; -- runs: park short
cover "short step waits past its first offer" short_step.valid & !short_step.wait & !short_step.fresh; -- runs: short
cover "short step on the park's source" short_step.valid & !short_step.wait & !short_as_follow(); -- runs: short
cover "short step goes as a follow-up step" short_step.valid & !short_step.wait & short_as_follow(); -- runs: park short
cover "short step waits while its channel's flush is pending" FLUSHES > 0 & !flushed & short_of(FLUSH_CHANNEL); -- runs: park

const
  CHANNELS: 2;
  SEQS: 4;               -- sequences 0 .. SEQS-1 on channel 0
  SEQS_OTHER: 2;         -- sequences on channel 1, which line B never carries
  HEARTBEAT_CHANNEL: 1;  -- sequence 1 of this channel carries no message
  HEARTBEAT_SEQ: 1;
  ENTRIES: 2;            -- gap table entries
  GENS: 2;               -- gap entry generations
  CELLS: 3;              -- reorder cells, one per packet
  HOLD: 2;               -- decided packets per verdict buffer
  QUEUE: 7;              -- items a channel list can hold (markers and runs)
  MARKERS: 4;            -- marker pool
  MARKER_RESERVE: 3;     -- free markers below which no new event is taken
  SHORT_CELLS: 1;        -- a run of at most this many cells is short
  TICKETS: 9;            -- tickets outstanding per channel
  PENDING: 7;            -- drain records per channel
  FLUSHES: 1;            -- host flushes in the run, 0 or 1
  FLUSH_CHANNEL: 1;      -- the host flushes this channel once
  RESTARTS: 1;           -- session resets in the run, 0 or 1
  RESTART_CHANNEL: 0;    -- the publisher restarts this channel
  DIRECT_RESET: false;   -- deliver the restart packet directly (old design)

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
  source_t: enum { SRC_A, SRC_B, SRC_SHORT, SRC_LONG };

  verdict_t: record
    valid: boolean;
    channel: chan_t;
    seq: seq_t;
    restart: boolean;      -- first packet of a new session
  end;

  action_t: enum { DISP_DROP, DISP_DELIVER, DISP_STORE };

  held_t: record          -- decided packet in a verdict buffer
    action: action_t;
    channel: chan_t;
    seq: seq_t;
    ticket: ticket_t;
    cell: cell_t;
    restart: boolean;
  end;

  buffer_t: record
    count: 0..HOLD;
    entry: array [0..HOLD-1] of held_t;
  end;

  gap_state_t: enum { GAP_FREE, GAP_WAIT, GAP_LOST };

  gap_entry_t: record
    state: gap_state_t;
    gen: gen_t;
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
  verdict: array [line_t] of verdict_t;
  buffer: array [line_t] of buffer_t;

  -- SEQ_ARB AND GAP_MGR
  chan: array [chan_t] of channel_t;
  gap: array [entry_t] of gap_entry_t;
  event: gap_evt_t;
  flushed: boolean;
  restart_sent: boolean;
  idle_phase: boolean;   -- toggles only once everything is done

  -- REORDER
  cell: array [cell_t] of cell_state_t;
  items: array [chan_t] of item_queue_t;
  short_lane: lane_slot_t;                  -- the short lane reads one item
  long_slot: array [chan_t] of lane_slot_t; -- the long lane, one item a channel

  -- DELIVER AND CHECKER
  out_next: array [chan_t] of count_t;
  skipped: array [chan_t] of boolean;   -- a flush may skip sequences
  out_reset: array [chan_t] of boolean; -- reset marker output
  out_new: array [chan_t] of boolean;   -- new session's packet output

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
function above(c: chan_t; s: seq_t): entry_opt_t;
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
-- item whose ticket is 0 may go. Delivering an item moves every other ticket
-- of its channel down by one. This stands for the modular compare of the RTL.
function issue(c: chan_t): ticket_t;
var t: ticket_t;
begin
  assert chan[c].ticket < TICKETS - 1 "ticket space exhausted";
  t := chan[c].ticket;
  chan[c].ticket := t + 1;
  return t;
end;

procedure advance(c: chan_t);
begin
  chan[c].ticket := chan[c].ticket - 1;
  for l: line_t do
    for i: 0..HOLD-1 do
      if i < buffer[l].count then
        if buffer[l].entry[i].action = DISP_DELIVER & buffer[l].entry[i].channel = c then
          assert buffer[l].entry[i].ticket > 0 "two items with one ticket";
          buffer[l].entry[i].ticket := buffer[l].entry[i].ticket - 1;
        end;
      end;
    end;
  end;
  for i: 0..QUEUE - 1 do
    if i < items[c].count then
      if items[c].item[i].kind != REC_DISCARD then
        assert items[c].item[i].ticket > 0 "two items with one ticket";
        items[c].item[i].ticket := items[c].item[i].ticket - 1;
      end;
    end;
  end;
  if short_lane.valid then
    if short_lane.rec.kind != REC_DISCARD & short_lane.rec.channel = c then
      assert short_lane.rec.ticket > 0 "two items with one ticket";
      short_lane.rec.ticket := short_lane.rec.ticket - 1;
    end;
  end;
  if long_slot[c].valid then
    if long_slot[c].rec.kind != REC_DISCARD then
      assert long_slot[c].rec.ticket > 0 "two items with one ticket";
      long_slot[c].rec.ticket := long_slot[c].rec.ticket - 1;
    end;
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

-- ITEM LISTS
-- Runs sit at their first cell and need no entry. Markers take an entry of
-- the marker pool from their release until their item starts.
function markers_used(): 0..QUEUE * CHANNELS;
var n: 0..QUEUE * CHANNELS;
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
  return n;
end;

-- The room flag: no new event is taken while fewer than MARKER_RESERVE
-- marker entries are free. The releases of an event taken come from the rest.
function room(): boolean;
begin
  return markers_used() + MARKER_RESERVE <= MARKERS;
end;

procedure queue(r: drain_rec_t);
var c: chan_t;
begin
  c := r.channel;
  assert items[c].count < QUEUE "channel item list overflow";
  if r.kind = REC_MARKER | r.kind = REC_RESET then
    assert markers_used() < MARKERS "marker pool overflow";
  end;
  items[c].item[items[c].count] := r;
  items[c].count := items[c].count + 1;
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

-- Detach the run from the chain head up to cell 'last' with a ticket
procedure detach(c: chan_t; last: cell_t);
var r: drain_rec_t;
begin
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
  queue(r);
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
  queue(r);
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
  queue(r);
  chan[c].pending := chan[c].pending + 1;
end;

procedure free_gap(g: entry_t);
begin
  gap[g].state := GAP_FREE;
  undefine gap[g].channel;
  undefine gap[g].lo;
  undefine gap[g].hi;
  undefine gap[g].ins;
end;

-- Release from next: the held packets below the next gap go as one run.
procedure release(c: chan_t);
var g: entry_opt_t;
begin
  if chan[c].next <= chan[c].highest then
    g := above(c, chan[c].next - 1);
    if g = -1 then
      detach(c, chan[c].tail);
      chan[c].next := chan[c].highest + 1;
    elsif gap[g].lo > chan[c].next then
      detach(c, gap[g].ins);
      chan[c].next := gap[g].lo;
      gap[g].ins := -1;
    end;
  end;
end;

-- SESSION RESET
-- Every gap is declared lost in place, the held packets leave with their
-- markers, then the reset marker, then the new packet. The new packet is
-- stored and released as a run of its own, or dropped when no cell is free,
-- in which case the session is not reset.
procedure decide_restart(line: line_t; c: chan_t);
var g: entry_opt_t;
var x: cell_opt_t;
var h: held_t;
begin
  h.channel := c;
  h.seq := 0;
  h.restart := true;
  h.action := DISP_DROP;
  undefine h.ticket;
  undefine h.cell;
  x := free_cell();
  if DIRECT_RESET | x != -1 then
    for i: 0..ENTRIES do
      if chan[c].next <= chan[c].highest then
        g := lookup(c, chan[c].next);
        if g != -1 then
          marker(c, gap[g].lo, gap[g].hi);
          chan[c].next := gap[g].hi + 1;
          free_gap(g);
        end;
        release(c);
      end;
    end;
    assert chan[c].head = -1 "held packets left behind by a session reset";
    reset_marker(c);
    chan[c].restarted := true;
    if DIRECT_RESET then
      h.action := DISP_DELIVER;
      h.ticket := issue(c);
    else
      h.action := DISP_STORE;
      h.cell := x;
      take_cell(x, c, 0);
      cell[x].restart := true;
      link_after(c, x, -1);
      detach(c, x);
    end;
  end;
  assert buffer[line].count < HOLD "verdict buffer overflow";
  buffer[line].entry[buffer[line].count] := h;
  buffer[line].count := buffer[line].count + 1;
end;

-- SEQ_ARB DECISION
procedure decide(line: line_t; c: chan_t; s: seq_t);
var g: entry_opt_t;
var n: entry_opt_t;
var x: cell_opt_t;
var h: held_t;
begin
  h.channel := c;
  h.seq := s;
  h.restart := false;
  h.action := DISP_DROP;
  undefine h.ticket;
  undefine h.cell;

  if chan[c].restarted then
    -- a copy of the old session, stale within the hold-off

  elsif s < chan[c].next then
    -- stale or duplicate

  elsif s = chan[c].next & lookup(c, s) != -1 & gap[lookup(c, s)].state = GAP_LOST then
    -- late copy of a LOST range

  elsif s = chan[c].next then
    g := lookup(c, s);
    if chan[c].pending = 0 then
      h.action := DISP_DELIVER;
      h.ticket := issue(c);
      chan[c].next := s + 1;
      if g = -1 then
        chan[c].highest := s;
      elsif gap[g].lo = gap[g].hi then
        free_gap(g);
        release(c);
      else
        gap[g].lo := s + 1;
      end;
    else
      -- A drain is pending, so the packet goes to the chain head and leaves
      -- with the run behind the earlier records.
      x := free_cell();
      if x != -1 then
        h.action := DISP_STORE;
        h.cell := x;
        take_cell(x, c, s);
        link_after(c, x, -1);
        if g = -1 then
          chan[c].highest := s;
          detach(c, x);
          chan[c].next := s + 1;
        elsif gap[g].lo = gap[g].hi then
          free_gap(g);
          chan[c].next := s + 1;
          chan[c].head := x;
          if chan[c].next <= chan[c].highest then
            n := above(c, s);
            if n = -1 then
              detach(c, chan[c].tail);
              chan[c].next := chan[c].highest + 1;
            else
              detach(c, gap[n].ins);
              chan[c].next := gap[n].lo;
              gap[n].ins := -1;
            end;
          else
            detach(c, x);
          end;
        else
          gap[g].lo := s + 1;
          detach(c, x);
          chan[c].next := s + 1;
        end;
      end;
    end;

  elsif s <= chan[c].highest then
    g := lookup(c, s);
    if g != -1 then
      if gap[g].state = GAP_WAIT then
        x := free_cell();
        n := free_entry();
        if x != -1 & !(gap[g].lo < s & s < gap[g].hi & n = -1) then
          h.action := DISP_STORE;
          h.cell := x;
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
            gap[n].state := GAP_WAIT;
            gap[n].gen := (gap[n].gen + 1) % GENS;
            gap[n].channel := c;
            gap[n].lo := s + 1;
            gap[n].hi := gap[g].hi;
            gap[n].ins := x;
            gap[g].hi := s - 1;
          end;
        end;
      end;
    end;

  else
    x := free_cell();
    n := free_entry();
    if x != -1 & !(s > chan[c].highest + 1 & n = -1) then
      h.action := DISP_STORE;
      h.cell := x;
      take_cell(x, c, s);
      if s > chan[c].highest + 1 then
        gap[n].state := GAP_WAIT;
        gap[n].gen := (gap[n].gen + 1) % GENS;
        gap[n].channel := c;
        gap[n].lo := chan[c].highest + 1;
        gap[n].hi := s - 1;
        gap[n].ins := chan[c].tail;
      end;
      link_after(c, x, chan[c].tail);
      chan[c].highest := s;
    end;
  end;

  assert buffer[line].count < HOLD "verdict buffer overflow";
  buffer[line].entry[buffer[line].count] := h;
  buffer[line].count := buffer[line].count + 1;
end;

-- LOST event: a LOST lowest entry emits its marker and releases what follows.
procedure take_event();
var g: entry_t;
var c: chan_t;
begin
  g := event.index;
  c := event.channel;
  if gap[g].state = GAP_LOST & gap[g].channel = c & gap[g].gen = event.gen then
    if gap[g].lo = chan[c].next then
      marker(c, gap[g].lo, gap[g].hi);
      chan[c].next := gap[g].hi + 1;
      free_gap(g);
      release(c);
    end;
  end;
  undefine event;
  event.valid := false;
end;

procedure post(g: entry_t);
begin
  event.valid := true;
  event.index := g;
  event.channel := gap[g].channel;
  event.gen := gap[g].gen;
end;

-- Host flush: the chain leaves as a discard run, and every entry is freed.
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
    queue(r);
    chan[c].head := -1;
    chan[c].tail := -1;
  end;
  for g: entry_t do
    if gap[g].state != GAP_FREE & gap[g].channel = c then
      free_gap(g);
    end;
  end;
  chan[c].next := chan[c].highest + 1;
  skipped[c] := true;
  flushed := true;
end;

-- VERDICT BUFFER HEAD
procedure pop(line: line_t);
begin
  for i: 0..HOLD-1 do
    if i + 1 < buffer[line].count then
      buffer[line].entry[i] := buffer[line].entry[i + 1];
    end;
  end;
  undefine buffer[line].entry[buffer[line].count - 1];
  buffer[line].count := buffer[line].count - 1;
end;

function line_ready(line: line_t): boolean;
begin
  if buffer[line].count = 0 then
    return false;
  end;
  return buffer[line].entry[0].action = DISP_DELIVER
       & buffer[line].entry[0].ticket = 0;
end;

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

procedure deliver_line(line: line_t);
var c: chan_t;
begin
  c := buffer[line].entry[0].channel;
  if buffer[line].entry[0].restart then
    emit_new(c);
  else
    emit(c, buffer[line].entry[0].seq, buffer[line].entry[0].seq);
  end;
  pop(line);
  advance(c);
end;

-- One step of a started item: a marker, or one cell (one packet) of a run.
-- Returns true when the item has ended, and the caller then frees the lane
-- and moves the channel's tickets on.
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
    give_back(x);
    if x = r.last then
      return true;
    end;
    r.cursor := cell[x].link;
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

-- A channel's head item may start in its lane when the other lane holds no
-- unfinished item of the channel. The short lane reads one item at a time,
-- and the long lane holds one item per channel.
function can_start(c: chan_t): boolean;
begin
  if items[c].count = 0 then
    return false;
  end;
  if items[c].item[0].short then
    return !short_lane.valid & !long_slot[c].valid;
  end;
  return !long_slot[c].valid & !(short_lane.valid & short_lane.rec.channel = c);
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

-- Writer of one line: the head STORE lands in its cell.
procedure write(line: line_t);
var h: held_t;
begin
  h := buffer[line].entry[0];
  assert cell[h.cell].owner = h.channel & cell[h.cell].seq = h.seq
    "store writes a cell that another packet owns";
  assert !cell[h.cell].written "cell written twice";
  cell[h.cell].written := true;
  pop(line);
end;

function quiet(): boolean;
begin
  return (forall l: line_t do forall c: chan_t do carried(l, c) -> sent[l][c] = length(c) end end)
       & (forall l: line_t do !verdict[l].valid & buffer[l].count = 0 end)
       & (forall c: chan_t do items[c].count = 0 & !long_slot[c].valid end)
       & !short_lane.valid & !event.valid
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
    undefine verdict[l];
    verdict[l].valid := false;
    undefine buffer[l];
    buffer[l].count := 0;
  end;
  for c: chan_t do
    chan[c].next := 0;
    chan[c].highest := -1;
    chan[c].head := -1;
    chan[c].tail := -1;
    chan[c].pending := 0;
    chan[c].ticket := 0;
    chan[c].restarted := false;
    out_next[c] := 0;
    skipped[c] := false;
    out_reset[c] := false;
    out_new[c] := false;
  end;
  for g: entry_t do
    gap[g].state := GAP_FREE;
    gap[g].gen := 0;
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
end;

-- LINES
-- A line presents its next verdict for a channel, possibly after losing
-- some sequences. Both lines can present in the same cycle. Line B never
-- carries channel 1, whose gaps close only by loss.

ruleset l: line_t; c: chan_t; s: seq_t do
  rule "verdict"
    carried(l, c) & !verdict[l].valid & sent[l][c] <= s & s < length(c) & buffer[l].count < HOLD
  ==>
  begin
    verdict[l].valid := true;
    verdict[l].channel := c;
    verdict[l].seq := s;
    verdict[l].restart := false;
    sent[l][c] := s + 1;
  end;
endruleset;

-- The publisher restarts one channel once. Its first new packet may come on
-- either line, after any part of the old session.
ruleset l: line_t do
  rule "restart"
    RESTARTS > 0 & !restart_sent & !verdict[l].valid & buffer[l].count < HOLD
  ==>
  begin
    verdict[l].valid := true;
    verdict[l].channel := RESTART_CHANNEL;
    verdict[l].seq := 0;
    verdict[l].restart := true;
    restart_sent := true;
  end;
endruleset;

ruleset l: line_t; c: chan_t do
  rule "line ends"
    carried(l, c) & sent[l][c] < length(c) & !verdict[l].valid
  ==>
  begin
    sent[l][c] := length(c);
  end;
endruleset;

-- CLOCK
-- Order inside a cycle: deliver and drain act on the state left by the
-- previous cycle, then the writers, then seq_arb, then the gap timers.
-- seq_arb updates its state in the cycle of the decision, which is the
-- forwarding assumption for back-to-back events on one channel.

ruleset write_a: boolean; write_b: boolean; pick: source_t; lc: chan_t; start: chan_opt_t;
        expire: entry_opt_t; host_flush: -1..1 do
  rule "cycle"
    (host_flush = -1 | (FLUSHES > 0 & host_flush = FLUSH_CHANNEL & !flushed)) & (expire = -1 | gap[expire].state = GAP_WAIT)
    & (long_slot[lc].valid | !(exists c: chan_t do long_slot[c].valid end) & lc = 0)
    & (pick != SRC_SHORT | short_lane.valid) & (pick != SRC_LONG | long_slot[lc].valid)
    & (start = -1 & !(exists c: chan_t do can_start(c) end) | start != -1 & can_start(start))
  ==>
  var took: boolean;
  var stall: boolean;
  var done_channel: chan_t;
  begin
    -- DRAIN LANES AND DELIVER ARBITER
    -- The short lane reads its item, and the long lane reads one packet of
    -- the channel whose turn it is. A discard run reads without the output.
    if short_lane.valid then
      if short_lane.rec.kind = REC_DISCARD then
        if discard_step(short_lane.rec) then
          end_short();
        end;
      end;
    end;
    if long_slot[lc].valid then
      if long_slot[lc].rec.kind = REC_DISCARD then
        if discard_step(long_slot[lc].rec) then
          end_long(lc);
        end;
      end;
    end;
    if pick = SRC_A & line_ready(LINE_A) then
      deliver_line(LINE_A);
    elsif pick = SRC_B & line_ready(LINE_B) then
      deliver_line(LINE_B);
    elsif pick = SRC_SHORT & short_lane.valid then
      if item_ready(short_lane.rec) then
        done_channel := short_lane.rec.channel;
        if lane_step(short_lane.rec) then
          end_short();
          advance(done_channel);
        end;
      end;
    elsif pick = SRC_LONG & long_slot[lc].valid then
      if item_ready(long_slot[lc].rec) then
        if lane_step(long_slot[lc].rec) then
          end_long(lc);
          advance(lc);
        end;
      end;
    end;

    -- ITEM START, ONE A CYCLE
    if start != -1 then
      if can_start(start) then
        start_item(start);
      end;
    end;

    -- VERDICT BUFFER HEADS
    for l: line_t do
      if buffer[l].count > 0 then
        if buffer[l].entry[0].action = DISP_DROP then
          pop(l);
        elsif buffer[l].entry[0].action = DISP_STORE & ((l = LINE_A & write_a) | (l = LINE_B & write_b)) then
          write(l);
        end;
      end;
    end;

    -- SEQ_ARB, ONE EVENT, LINE A FIRST
    -- Every event waits while the marker room flag is clear.
    took := false;
    for l: line_t do
      if !took & verdict[l].valid then
        stall := !room();
        if !stall & buffer[l].count < HOLD & verdict[l].restart then
          decide_restart(l, verdict[l].channel);
          undefine verdict[l];
          verdict[l].valid := false;
        elsif !stall & buffer[l].count < HOLD then
          decide(l, verdict[l].channel, verdict[l].seq);
          undefine verdict[l];
          verdict[l].valid := false;
        end;
        took := true;
      end;
    end;
    if !took & event.valid then
      if room() then
        take_event();
        took := true;
      end;
    end;
    if !took & host_flush != -1 then
      if room() then
        flush(host_flush);
      end;
    end;

    -- GAP TIMERS
    -- An expiry in the cycle that seq_arb closes the entry is ignored. A LOST
    -- entry that has become its channel's lowest posts its event again, which
    -- lets a release pass several LOST entries one event at a time.
    if expire != -1 & !event.valid then
      if gap[expire].state = GAP_WAIT then
        gap[expire].state := GAP_LOST;
        post(expire);
      end;
    end;
    for g: entry_t do
      if !event.valid & gap[g].state = GAP_LOST then
        if gap[g].ins = -1 then
          post(g);
        end;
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

invariant "lowest gap has no insertion point"
  forall g: entry_t do
    (gap[g].state != GAP_FREE) -> ((gap[g].lo = chan[gap[g].channel].next) = (gap[g].ins = -1))
  end;

invariant "held cells are ordered and above next"
  forall x: cell_t do
    (cell[x].owner != -1 & cell[x].link != -1) -> (cell[cell[x].link].owner = cell[x].owner & cell[cell[x].link].seq > cell[x].seq)
  end;

invariant "output follows decisions"
  forall c: chan_t do out_next[c] <= chan[c].next end;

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

-- Covers. A cover ending in "-- reset" belongs to the session-reset run and one
-- ending in "-- plain" to the run without it, and make model drops the other's.
cover "held heartbeat written" exists x: cell_t do cell[x].owner = HEARTBEAT_CHANNEL & cell[x].seq = HEARTBEAT_SEQ & cell[x].written end;
cover "drain waits on an unwritten cell" short_lane.valid & short_lane.rec.kind = REC_RUN & !cell[short_lane.rec.cursor].written;
cover "long lane waits on an unwritten cell" exists c: chan_t do long_slot[c].valid & long_slot[c].rec.kind = REC_RUN & !cell[long_slot[c].rec.cursor].written end;
cover "two channels draining at once" long_slot[0].valid & short_lane.valid & short_lane.rec.channel = 1;
cover "short lane head waits for a direct delivery" short_lane.valid & short_lane.rec.kind != REC_DISCARD & short_lane.rec.ticket > 0;
cover "discard run waits on a decided store" (short_lane.valid & short_lane.rec.kind = REC_DISCARD & !cell[short_lane.rec.cursor].written) | exists c: chan_t do long_slot[c].valid & long_slot[c].rec.kind = REC_DISCARD & !cell[long_slot[c].rec.cursor].written end; -- plain
cover "LOST marker released" exists c: chan_t do items[c].count > 0 & items[c].item[0].kind = REC_MARKER end;
cover "marker room clear" !room(); -- plain
cover "both lines in one cycle" verdict[LINE_A].valid & verdict[LINE_B].valid;
cover "item waits for its channel in the other lane" exists c: chan_t do items[c].count > 0 & !can_start(c) & (long_slot[c].valid | short_lane.valid & short_lane.rec.channel = c) end;
cover "restart behind held packets" exists c: chan_t do items[c].count > 2 & items[c].item[items[c].count-1].kind = REC_RUN & cell[items[c].item[items[c].count-1].cursor].restart end; -- reset
cover "restart packet held behind its drain while the line moves on" exists x: cell_t do cell[x].owner != -1 & cell[x].restart & buffer[LINE_A].count = 0 & buffer[LINE_B].count = 0 & chan[cell[x].owner].pending > 1 end; -- reset

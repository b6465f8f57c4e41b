const
  CHANNELS: 2;
  SEQS: 4;               -- sequences 0 .. SEQS-1 on channel 0
  SEQS_OTHER: 2;         -- sequences on the other channel
  ENTRIES: 2;            -- gap table entries
  SLOTS: 1;              -- retransmission request slots
  GENS: 2;               -- gap entry generations
  RETRIES: 1;            -- requests after the first before LOST
  SERVER_DEPTH: 1;       -- requests held by the server
  REPLY_DEPTH: 1;        -- replies in flight to the block
  KEY_CHANNEL: 1;        -- the channel whose keys rotate
  ROTATE_AT: 4;          -- first sequence under epoch 1
  HOST_COMMANDS: 0;      -- key commits and retires in one run
  SILENT_CHANNEL: 1;     -- channel that line B never carries

type
  chan_t: 0..CHANNELS-1;
  seq_t: 0..SEQS-1;
  count_t: 0..SEQS;
  high_t: -1..SEQS-1;
  entry_t: 0..ENTRIES-1;
  entry_opt_t: -1..ENTRIES-1;
  slot_t: 0..SLOTS-1;
  gen_t: 0..GENS-1;
  retry_t: 0..RETRIES;
  epoch_t: 0..1;
  key_slot_t: 0..1;
  line_t: enum { LINE_A, LINE_B, LINE_R };
  wire_line_t: enum { WIRE_A, WIRE_B };

  gap_state_t: enum { GAP_FREE, GAP_WAIT_PEER, GAP_REQUESTED, GAP_LOST };

  gap_entry_t: record
    state: gap_state_t;
    gen: gen_t;
    channel: chan_t;
    lo: seq_t;
    hi: seq_t;
    retries: retry_t;
    split: boolean;        -- split since its request was issued
    unasked: boolean;      -- a request of it or its parent went without a frame
  end;

  gap_evt_kind_t: enum { EVT_LOST, EVT_EVICT };

  gap_evt_t: record
    valid: boolean;
    kind: gap_evt_kind_t;
    index: entry_t;
    channel: chan_t;
    gen: gen_t;
    lo: seq_t;             -- ghost copy of the LOST range
    hi: seq_t;
  end;

  req_slot_t: record
    busy: boolean;
    framed: boolean;       -- its frame was built
    index: entry_t;
    gen: gen_t;
    hi: seq_t;             -- end of the request's range, until its frame
  end;

  server_req_t: record
    valid: boolean;
    channel: chan_t;
    lo: seq_t;
    hi: seq_t;
  end;

  packet_t: record
    channel: chan_t;
    seq: seq_t;
    epoch: epoch_t;
    bad: boolean;
  end;

  key_state_t: enum { KEY_EMPTY, KEY_LOADING, KEY_VALID };

  key_entry_t: record
    state: key_state_t;
    epoch: epoch_t;
    good: boolean;         -- the host wrote the right key
    grace: boolean;        -- grace timer running
  end;

var
  -- PUBLISHER AND LINES
  sent: array [wire_line_t] of array [chan_t] of count_t;

  -- SEQ_ARB
  next: array [chan_t] of count_t;
  highest: array [chan_t] of high_t;
  held: array [chan_t] of array [seq_t] of boolean;
  need_entry: boolean;
  offer: entry_opt_t;    -- free entry offered by gap_mgr, -1 outside a rule

  -- GAP_MGR
  gap: array [entry_t] of gap_entry_t;
  event: gap_evt_t;

  -- RETX_IF AND SERVER
  slot: array [slot_t] of req_slot_t;
  server: array [0..SERVER_DEPTH-1] of server_req_t;
  reply_count: 0..REPLY_DEPTH;
  reply: array [0..REPLY_DEPTH-1] of packet_t;

  -- KEY SLOTS OF KEY_CHANNEL
  key: array [key_slot_t] of key_entry_t;
  newest: key_slot_t;
  armed: boolean;        -- no copy verified on the newest slot since its commit
  host_commands: 0..HOST_COMMANDS;

  -- CHECKER
  out_next: array [chan_t] of count_t;
  asked: array [seq_t] of boolean;  -- a frame has asked for it, channel 0 only

-- HELPERS

function length(c: chan_t): count_t;
begin
  if c = 0 then
    return SEQS;
  end;
  return SEQS_OTHER;
end;

function epoch_of(c: chan_t; s: seq_t): epoch_t;
begin
  if c = KEY_CHANNEL & s >= ROTATE_AT then
    return 1;
  end;
  return 0;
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

function lowest(c: chan_t): entry_opt_t;
begin
  for g: entry_t do
    if gap[g].state != GAP_FREE & gap[g].channel = c & gap[g].lo = next[c] then
      return g;
    end;
  end;
  return -1;
end;

function free_entry(): entry_opt_t;
begin
  if offer != -1 then
    if gap[offer].state = GAP_FREE then
      return offer;
    end;
  end;
  for g: entry_t do
    if gap[g].state = GAP_FREE then
      return g;
    end;
  end;
  return -1;
end;

function entries_of(c: chan_t): 0..ENTRIES;
var n: 0..ENTRIES;
begin
  n := 0;
  for g: entry_t do
    if gap[g].state != GAP_FREE & gap[g].channel = c then
      n := n + 1;
    end;
  end;
  return n;
end;

function free_slot(): -1..SLOTS-1;
begin
  for k: slot_t do
    if !slot[k].busy then
      return k;
    end;
  end;
  return -1;
end;

-- Key lookup as the parser's snapshot: the slot whose epoch matches and that
-- holds a loaded key.
function key_match(e: epoch_t): -1..1;
begin
  for k: key_slot_t do
    if key[k].state = KEY_VALID & key[k].epoch = e then
      return k;
    end;
  end;
  return -1;
end;

-- OUTPUT CHECK
procedure emit(c: chan_t; lo: seq_t; hi: seq_t);
begin
  assert lo = out_next[c] "delivery out of order, repeated or skipped";
  assert lo <= hi "empty loss range";
  out_next[c] := hi + 1;
  if c = 0 then
    for s: seq_t do
      if lo <= s & s <= hi then
        asked[s] := false;
      end;
    end;
  end;
end;

-- RETX_IF
procedure free_request(k: slot_t);
begin
  undefine slot[k];
  slot[k].busy := false;
end;

procedure cancel(g: entry_t);
begin
  for k: slot_t do
    if slot[k].busy & slot[k].index = g & slot[k].gen = gap[g].gen then
      free_request(k);
    end;
  end;
end;

-- The request takes the entry's range when it is issued. Its frame is built
-- later and reads the range again (rule "frame built").
procedure send_request(g: entry_t);
var k: -1..SLOTS-1;
begin
  k := free_slot();
  if k != -1 then
    slot[k].busy := true;
    slot[k].framed := false;
    slot[k].index := g;
    slot[k].gen := gap[g].gen;
    slot[k].hi := gap[g].hi;
    gap[g].split := false;
  else
    gap[g].unasked := gap[g].channel = 0;
  end;
end;

function free_server(): -1..SERVER_DEPTH-1;
begin
  for i: 0..SERVER_DEPTH-1 do
    if !server[i].valid then
      return i;
    end;
  end;
  return -1;
end;

-- A request whose frame is not built yet and will cover the entry: its own,
-- or the request of the lower part of a split that keeps the request's end
function unframed(g: entry_t): boolean;
var h: entry_t;
begin
  for k: slot_t do
    if slot[k].busy & !slot[k].framed then
      h := slot[k].index;
      if gap[h].gen = slot[k].gen & gap[h].state = GAP_REQUESTED & gap[h].channel = gap[g].channel then
        if h = g then
          return true;
        elsif gap[h].split & gap[h].lo <= gap[g].lo & gap[g].hi <= slot[k].hi then
          return true;
        end;
      end;
    end;
  end;
  return false;
end;

-- A request of the entry that goes without a frame excuses every entry that
-- its frame would have covered.
procedure drop_unframed(g: entry_t);
var end_seq: seq_t;
begin
  for k: slot_t do
    if slot[k].busy & !slot[k].framed & slot[k].index = g & slot[k].gen = gap[g].gen then
      end_seq := gap[g].hi;
      if gap[g].split then
        end_seq := slot[k].hi;
      end;
      for e: entry_t do
        if gap[e].state != GAP_FREE & gap[e].channel = gap[g].channel
           & gap[g].lo <= gap[e].lo & gap[e].hi <= end_seq then
          gap[e].unasked := gap[e].channel = 0;
        end;
      end;
    end;
  end;
end;

function wire(l: wire_line_t): line_t;
begin
  if l = WIRE_A then
    return LINE_A;
  end;
  return LINE_B;
end;

procedure release_entry(g: entry_t);
begin
  cancel(g);
  gap[g].state := GAP_FREE;
  undefine gap[g].channel;
  undefine gap[g].lo;
  undefine gap[g].hi;
  undefine gap[g].retries;
  undefine gap[g].split;
  undefine gap[g].unasked;
end;

procedure allocate(g: entry_t; c: chan_t; lo: seq_t; hi: seq_t; state: gap_state_t; retries: retry_t);
begin
  assert gap[g].state = GAP_FREE "allocation of a busy entry";
  gap[g].state := state;
  gap[g].gen := (gap[g].gen + 1) % GENS;
  gap[g].channel := c;
  gap[g].lo := lo;
  gap[g].hi := hi;
  gap[g].retries := retries;
  gap[g].split := false;
  gap[g].unasked := false;
end;

-- RELEASE
-- Output the held packets from next upwards, and a loss marker for a LOST
-- lowest entry, until the next open gap.
procedure release(c: chan_t);
var g: entry_opt_t;
var running: boolean;
begin
  running := true;
  while running do
    if next[c] <= highest[c] then
      if held[c][next[c]] then
        emit(c, next[c], next[c]);
        held[c][next[c]] := false;
        next[c] := next[c] + 1;
      else
        g := lowest(c);
        assert g != -1 "sequence neither held nor in a gap";
        if gap[g].state = GAP_LOST then
          emit(c, gap[g].lo, gap[g].hi);
          next[c] := gap[g].hi + 1;
          release_entry(g);
        else
          running := false;
        end;
      end;
    else
      running := false;
    end;
  end;
end;

-- SEQ_ARB DECISION
-- A copy that needs a new gap entry while none is free waits at the head of
-- its line.
function needs_entry(c: chan_t; s: seq_t; line: line_t): boolean;
var g: entry_opt_t;
begin
  if s < next[c] then
    return false;
  elsif s <= highest[c] then
    g := lookup(c, s);
    if g = -1 then
      return false;
    end;
    return gap[g].state != GAP_LOST & gap[g].lo < s & s < gap[g].hi;
  elsif line = LINE_R then
    return false;
  else
    return s > highest[c] + 1;
  end;
end;

procedure decide(c: chan_t; s: seq_t; line: line_t);
var g: entry_opt_t;
var n: entry_opt_t;
var was_lowest: boolean;
begin
  if s < next[c] then
    -- stale or late, dropped

  elsif s <= highest[c] then
    g := lookup(c, s);
    if g = -1 then
      -- duplicate of a held packet
      assert held[c][s] "sequence neither held nor in a gap";
    elsif gap[g].state = GAP_LOST then
      -- late fill of a LOST range, dropped
    else
      assert !held[c][s] "fill of a held sequence";
      was_lowest := gap[g].lo = next[c];
      held[c][s] := true;
      if c = 0 then
        asked[s] := false;
      end;
      if gap[g].lo = gap[g].hi then
        release_entry(g);
      elsif s = gap[g].lo then
        gap[g].lo := s + 1;
      elsif s = gap[g].hi then
        gap[g].hi := s - 1;
      else
        n := free_entry();
        assert n != -1 "split without a free entry";
        allocate(n, c, s + 1, gap[g].hi, gap[g].state, gap[g].retries);
        gap[n].unasked := gap[g].unasked;
        gap[g].split := true;
        gap[g].hi := s - 1;
      end;
      if was_lowest & s = next[c] then
        release(c);
      end;
    end;

  elsif line = LINE_R then
    -- a reply never stores at the tail

  else
    if s > highest[c] + 1 then
      n := free_entry();
      assert n != -1 "open without a free entry";
      allocate(n, c, highest[c] + 1, s - 1, GAP_WAIT_PEER, 0);
    end;
    held[c][s] := true;
    highest[c] := s;
    release(c);
  end;
end;

-- Verification of one copy, with the key grace rule. The first copy that
-- verifies on the newest slot after its commit starts the other slot's grace
-- timer, from any line.
procedure arrive(p: packet_t; line: line_t);
var k: -1..1;
var pass: boolean;
begin
  pass := !p.bad;
  if p.channel = KEY_CHANNEL then
    k := key_match(p.epoch);
    if k = -1 then
      pass := false;
    elsif !key[k].good then
      pass := false;
    end;
    if pass & k = newest & armed then
      armed := false;
      if key[1 - k].state = KEY_VALID then
        key[1 - k].grace := true;
      end;
    end;
  end;
  if pass then
    decide(p.channel, p.seq, line);
  end;
end;

function make_packet(c: chan_t; s: seq_t; bad: boolean): packet_t;
var p: packet_t;
begin
  p.channel := c;
  p.seq := s;
  p.epoch := epoch_of(c, s);
  p.bad := bad;
  return p;
end;

function carried(l: wire_line_t; c: chan_t): boolean;
begin
  return !(l = WIRE_B & c = SILENT_CHANNEL);
end;

function drained(): boolean;
begin
  return (forall l: wire_line_t do forall c: chan_t do carried(l, c) -> sent[l][c] = length(c) end end)
       & (forall c: chan_t do next[c] = highest[c] + 1 end)
       & (forall g: entry_t do gap[g].state = GAP_FREE end)
       & !event.valid & reply_count = 0
       & (forall i: 0..SERVER_DEPTH-1 do !server[i].valid end);
end;

-- START

startstate "start"
begin
  for l: wire_line_t do
    for c: chan_t do
      sent[l][c] := 0;
    end;
  end;
  for s: seq_t do
    asked[s] := false;
  end;
  for c: chan_t do
    next[c] := 0;
    highest[c] := -1;
    out_next[c] := 0;
    for s: seq_t do
      held[c][s] := false;
    end;
  end;
  need_entry := false;
  offer := -1;
  for g: entry_t do
    gap[g].state := GAP_FREE;
    gap[g].gen := 0;
    undefine gap[g].channel;
    undefine gap[g].lo;
    undefine gap[g].hi;
    undefine gap[g].retries;
    undefine gap[g].split;
    undefine gap[g].unasked;
  end;
  undefine event;
  event.valid := false;
  for k: slot_t do
    undefine slot[k];
    slot[k].busy := false;
  end;
  for i: 0..SERVER_DEPTH-1 do
    undefine server[i];
    server[i].valid := false;
  end;
  reply_count := 0;
  undefine reply;
  key[0].state := KEY_VALID;
  key[0].epoch := 0;
  key[0].good := true;
  key[0].grace := false;
  undefine key[1];
  key[1].state := KEY_EMPTY;
  newest := 0;
  armed := false;
  host_commands := 0;
end;

-- LINES
-- Each line carries its channels in sequence order. A copy can be lost or
-- fail authentication, which seq_arb treats alike, or be repeated. Skew comes
-- from the lines advancing independently. Line B is silent on one channel.

ruleset l: wire_line_t; c: chan_t; bad: boolean; pick: entry_t do
  rule "line copy"
    carried(l, c) & sent[l][c] < length(c) & !(!bad & needs_entry(c, sent[l][c], wire(l)) & free_entry() = -1)
      & gap[pick].state = GAP_FREE
  ==>
  begin
    offer := pick;
    arrive(make_packet(c, sent[l][c], bad), wire(l));
    sent[l][c] := sent[l][c] + 1;
    offer := -1;
  end;
endruleset;

-- Copies that need no entry, while the table is full
ruleset l: wire_line_t; c: chan_t; bad: boolean do
  rule "line copy, table full"
    carried(l, c) & sent[l][c] < length(c) & !(!bad & needs_entry(c, sent[l][c], wire(l)))
      & free_entry() = -1
  ==>
  begin
    arrive(make_packet(c, sent[l][c], bad), wire(l));
    sent[l][c] := sent[l][c] + 1;
  end;
endruleset;

ruleset l: wire_line_t; c: chan_t do
  rule "line duplicate"
    carried(l, c) & sent[l][c] > 0 & !(needs_entry(c, sent[l][c] - 1, wire(l)) & free_entry() = -1)
  ==>
  begin
    arrive(make_packet(c, sent[l][c] - 1, false), wire(l));
  end;

  rule "line waits for an entry"
    carried(l, c) & sent[l][c] < length(c) & needs_entry(c, sent[l][c], wire(l))
      & free_entry() = -1 & !need_entry
  ==>
  begin
    need_entry := true;
  end;
endruleset;

-- GAP_MGR TIMERS

ruleset g: entry_t do
  rule "peer wait expires"
    gap[g].state = GAP_WAIT_PEER & free_slot() != -1
  ==>
  begin
    gap[g].state := GAP_REQUESTED;
    send_request(g);
  end;

  -- A retry with no free slot counts, so the entry still reaches LOST.
  rule "retry expires"
    gap[g].state = GAP_REQUESTED & gap[g].retries < RETRIES
  ==>
  begin
    drop_unframed(g);
    cancel(g);
    gap[g].retries := gap[g].retries + 1;
    send_request(g);
  end;

  rule "retry limit reached"
    gap[g].state = GAP_REQUESTED & gap[g].retries = RETRIES & !event.valid
  ==>
  begin
    if unframed(g) then
      gap[g].unasked := gap[g].channel = 0;
    end;
    drop_unframed(g);
    for s: seq_t do
      if gap[g].lo <= s & s <= gap[g].hi then
        if gap[g].channel = 0 then
          assert asked[s] | gap[g].unasked "gap declared lost with a sequence that no frame asked for";
          asked[s] := false;
        end;
      end;
    end;
    cancel(g);
    gap[g].state := GAP_LOST;
    event.valid := true;
    event.kind := EVT_LOST;
    event.index := g;
    event.channel := gap[g].channel;
    event.gen := gap[g].gen;
    event.lo := gap[g].lo;
    event.hi := gap[g].hi;
  end;

  -- Table full while a packet waits: evict the lowest entry of the channel
  -- holding the most entries.
  rule "table full"
    need_entry & !event.valid & free_entry() = -1 & gap[g].lo = next[gap[g].channel]
      & forall h: entry_t do entries_of(gap[h].channel) <= entries_of(gap[g].channel) end
  ==>
  begin
    need_entry := false;
    event.valid := true;
    event.kind := EVT_EVICT;
    event.index := g;
    event.channel := gap[g].channel;
    event.gen := gap[g].gen;
    undefine event.lo;
    undefine event.hi;
  end;
endruleset;

rule "waiting packet sees a free entry"
  need_entry & free_entry() != -1
==>
begin
  need_entry := false;
end;

-- SEQ_ARB TAKES A GAP EVENT
-- An event whose entry has been freed or reused since it was posted is
-- discarded on its channel, generation and state.
rule "gap event"
  event.valid
==>
var g: entry_t;
var c: chan_t;
begin
  g := event.index;
  c := event.channel;
  if gap[g].state != GAP_FREE & gap[g].channel = c & gap[g].gen = event.gen then
    if event.kind = EVT_LOST then
      assert gap[g].state = GAP_LOST "LOST event for an entry that is not LOST";
      assert gap[g].lo = event.lo & gap[g].hi = event.hi "LOST event for another range";
    else
      drop_unframed(g);
      cancel(g);
      gap[g].state := GAP_LOST;
    end;
    if gap[g].lo = next[c] then
      release(c);
    end;
  end;
  undefine event;
  event.valid := false;
end;

-- RETX_IF

-- The frame reads the entry again. It starts at the entry's lowest open
-- sequence and ends at its highest, or at the request's end when the entry
-- was split since the request was issued. An entry that is closed, reused or
-- lost gives a miss, and the slot frees without a frame.
ruleset k: slot_t do
  rule "frame built"
    slot[k].busy & !slot[k].framed & free_server() != -1
  ==>
  var g: entry_t;
  var c: chan_t;
  var lo: seq_t;
  var hi: seq_t;
  var i: 0..SERVER_DEPTH-1;
  begin
    g := slot[k].index;
    if gap[g].state = GAP_REQUESTED & gap[g].gen = slot[k].gen then
      c := gap[g].channel;
      lo := gap[g].lo;
      if gap[g].split then
        hi := slot[k].hi;
      else
        hi := gap[g].hi;
      end;
      assert lo <= hi & hi <= slot[k].hi "frame outside its request";
      assert next[c] <= lo & !held[c][lo] "frame starts below the gap's lowest open sequence";
      i := free_server();
      server[i].valid := true;
      server[i].channel := c;
      server[i].lo := lo;
      server[i].hi := hi;
      undefine slot[k].hi;
      slot[k].framed := true;
      if c = 0 then
        for s: seq_t do
          if lo <= s & s <= hi & !held[c][s] then
            asked[s] := true;
          end;
        end;
      end;
    else
      free_request(k);
    end;
  end;

  rule "reply timeout"
    slot[k].busy & slot[k].framed
  ==>
  begin
    free_request(k);
  end;
endruleset;

-- RETRANSMISSION SERVER
-- The server answers any subset of a request in any order, repeats answers,
-- stays silent or answers after the range was declared lost.

ruleset i: 0..SERVER_DEPTH-1; s: seq_t; bad: boolean do
  rule "server reply"
    server[i].valid & server[i].lo <= s & s <= server[i].hi & reply_count < REPLY_DEPTH
  ==>
  begin
    reply[reply_count] := make_packet(server[i].channel, s, bad);
    reply_count := reply_count + 1;
  end;
endruleset;

ruleset i: 0..SERVER_DEPTH-1 do
  rule "server done"
    server[i].valid
  ==>
  begin
    undefine server[i];
    server[i].valid := false;
  end;
endruleset;

rule "reply arrives"
  reply_count > 0 & !(!reply[0].bad & needs_entry(reply[0].channel, reply[0].seq, LINE_R) & free_entry() = -1)
==>
var p: packet_t;
begin
  p := reply[0];
  for i: 0..REPLY_DEPTH-1 do
    if i + 1 < reply_count then
      reply[i] := reply[i + 1];
    end;
  end;
  undefine reply[reply_count - 1];
  reply_count := reply_count - 1;
  arrive(p, LINE_R);
end;

-- HOST KEY COMMANDS
-- A commit into a slot that is not empty is refused, and so is a commit of
-- the epoch that the other slot holds.

ruleset k: key_slot_t; e: epoch_t; good: boolean do
  rule "host commit"
    host_commands < HOST_COMMANDS & key[k].state = KEY_EMPTY
      & !(key[1 - k].state != KEY_EMPTY & key[1 - k].epoch = e)
  ==>
  begin
    host_commands := host_commands + 1;
    key[k].state := KEY_LOADING;
    key[k].epoch := e;
    key[k].good := good;
    key[k].grace := false;
    newest := k;
    armed := true;
  end;
endruleset;

ruleset k: key_slot_t do
  rule "key loaded"
    key[k].state = KEY_LOADING
  ==>
  begin
    key[k].state := KEY_VALID;
  end;

  -- A retire of either slot ends a running grace window.
  rule "host retire"
    host_commands < HOST_COMMANDS & key[k].state != KEY_EMPTY
  ==>
  begin
    host_commands := host_commands + 1;
    undefine key[k];
    key[k].state := KEY_EMPTY;
    if key[1 - k].state = KEY_VALID then
      key[1 - k].grace := false;
    end;
  end;

  rule "grace expires"
    key[k].state = KEY_VALID & key[k].grace
  ==>
  begin
    undefine key[k];
    key[k].state := KEY_EMPTY;
  end;
endruleset;

rule "quiet"
  drained()
==>
begin
end;

-- PROPERTIES

invariant "gap entries of a channel are disjoint"
  forall g: entry_t do forall h: entry_t do
    (g != h & gap[g].state != GAP_FREE & gap[h].state != GAP_FREE & gap[g].channel = gap[h].channel)
      -> (gap[g].hi < gap[h].lo | gap[h].hi < gap[g].lo)
  end end;

invariant "every sequence between next and highest is held or in one gap"
  forall c: chan_t do forall s: seq_t do
    (next[c] <= s & s <= highest[c]) -> (held[c][s] != (lookup(c, s) != -1))
  end end;

invariant "nothing is held outside next and highest"
  forall c: chan_t do forall s: seq_t do
    held[c][s] -> (next[c] < s & s <= highest[c])
  end end;

invariant "gap entries lie between next and highest"
  forall g: entry_t do
    gap[g].state != GAP_FREE -> (next[gap[g].channel] <= gap[g].lo & gap[g].lo <= gap[g].hi & gap[g].hi < highest[gap[g].channel])
  end;

invariant "a request slot names a live requested entry"
  forall k: slot_t do
    slot[k].busy -> (gap[slot[k].index].gen = slot[k].gen -> gap[slot[k].index].state = GAP_REQUESTED)
  end;

invariant "output follows next"
  forall c: chan_t do out_next[c] = next[c] end;

invariant "at most one key slot per epoch"
  !(key[0].state != KEY_EMPTY & key[1].state != KEY_EMPTY & key[0].epoch = key[1].epoch);

invariant "only the older slot is in grace, and only while both are valid"
  forall k: key_slot_t do
    (key[k].state = KEY_VALID & key[k].grace)
      -> (k != newest & key[newest].state = KEY_VALID & !armed)
  end;

liveness "every sequence is delivered or declared lost"
  drained();

cover "table full evicts" SEQS < 4 | event.valid & event.kind = EVT_EVICT;
cover "split" SEQS < 4 | exists g: entry_t do exists h: entry_t do
    g != h & gap[g].state != GAP_FREE & gap[h].state != GAP_FREE & gap[g].channel = gap[h].channel
      & gap[g].hi + 2 = gap[h].lo & held[gap[g].channel][gap[g].hi + 1] end end;
cover "LOST event for a freed or reused entry" SEQS < 4 | event.valid & event.kind = EVT_LOST
    & (gap[event.index].state = GAP_FREE | gap[event.index].gen != event.gen);
cover "epoch 1 in use" HOST_COMMANDS = 0 | key_match(1) != -1 & key[1 - key_match(1)].state = KEY_VALID & key[1 - key_match(1)].grace;
cover "late reply arriving in the grace window" HOST_COMMANDS = 0 | reply_count > 0
    & reply[0].channel = KEY_CHANNEL & !reply[0].bad & key_match(reply[0].epoch) != -1
    & key[key_match(reply[0].epoch)].grace & key[key_match(reply[0].epoch)].good;
cover "late reply arriving after its epoch expired" HOST_COMMANDS = 0 | reply_count > 0
    & reply[0].channel = KEY_CHANNEL & !reply[0].bad & key_match(reply[0].epoch) = -1
    & key[newest].state = KEY_VALID & key[newest].epoch != reply[0].epoch;
cover "frame due above its split entry" SEQS < 4 | exists k: slot_t do slot[k].busy & !slot[k].framed
    & gap[slot[k].index].state = GAP_REQUESTED & gap[slot[k].index].gen = slot[k].gen
    & slot[k].hi > gap[slot[k].index].hi & gap[slot[k].index].split end;

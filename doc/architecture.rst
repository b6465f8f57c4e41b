Balsam-FH microarchitecture
===========================

Balsam-FH takes the A and B copies of an encrypted multicast feed from two
line MACs, decrypts and authenticates every packet, picks the first verified
copy of each sequence, fills gaps from the peer line or from a retransmission
server, and hands the order-book logic one message stream that is in order per
channel. The block runs on one 333 MHz clock with a 128-bit datapath and one
active-low asynchronous reset (``rst_ni``). There is no clock crossing inside
the block.

::

   line A MAC --> rx_parse A --> aes_ctr A / ghash A --> verdict_buf A --+--> deliver --> host
   line B MAC --+                                                         |      ^
   reply MAC ---+--> rx_parse B --> aes_ctr B / ghash B --> verdict_buf B +--> reorder
                        ^                                  | verdicts  ^ dispositions
                    key_store <-- csr (AXI4-Lite)      seq_arb <--> gap_mgr <--> retx_if --> request MAC

We keep bytes and decisions apart. Packet bytes travel only along the line
path, through the verdict buffers, and then into ``bfh_deliver`` or
``bfh_reorder``. Sequencing decisions travel as small records through
``bfh_seq_arb``, which is the only writer of sequencing state. Every other unit
acts on the handles, indices and counts that it is given, so no unit searches a
list or a RAM.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 18 8 74

   * - Unit
     - Count
     - Job
   * - ``bfh_rx_parse``
     - 2
     - Framing, VLAN, IPv4 checksum, flow lookup, header extraction, ciphertext
       realignment, tag split, runt and truncation detection. Line B also
       merges replies between packets.
   * - ``bfh_key_store``
     - 1
     - Two key slots per channel, background load with key expansion and H to
       H^4, one snapshot read per packet, grace window, retire command.
   * - ``bfh_aes_ctr``
     - 2
     - 14-stage AES keystream with an on-the-fly key schedule, one block per
       cycle.
   * - ``bfh_ghash``
     - 2
     - Four-lane aggregated GHASH, length block, tag compare, verdicts in
       packet order.
   * - ``bfh_verdict_buf``
     - 2
     - 4 KiB plaintext hold per line until verdict and disposition, then
       deliver on three release streams and a front stream, store or drop.
   * - ``bfh_seq_arb``
     - 1
     - Per-channel sequencing, the single event pipeline that changes
       sequencing state, tickets and cell reservation.
   * - ``bfh_gap_mgr``
     - 1
     - 64 gap entries with generations, range lookup, timers, request and loss
       decisions, eviction when full.
   * - ``bfh_retx_if``
     - 1
     - 16 request slots, pacing, request frames, reply matching.
   * - ``bfh_reorder``
     - 1
     - 2048 cells of 64 bytes, per-channel chains, allocator, written flags,
       drain.
   * - ``bfh_deliver``
     - 1
     - Twenty sources (three release streams and four front slots of
       each line, six drain lanes) with their own message splitters,
       ticket check per channel, output tagging.
   * - ``bfh_csr``
     - 1
     - AXI4-Lite registers, flow table, counters, interrupts, key staging.

``bfh_top_enc`` and ``bfh_top_clear`` wrap one shared core that takes the
configuration struct ``bfh_cfg_t``. The clear build leaves out the key store,
the AES and GHASH units and their registers.

Records
-------

All records are defined in ``rtl/bfh_pkg.sv`` and are passed as type
parameters. A handshake is valid/ready where the receiver can stall, and valid
only where the receiver always accepts.

.. list-table::
   :header-rows: 1
   :widths: 20 30 12 38

   * - Record
     - From, to
     - Handshake
     - Notes
   * - ``key_req_t``
     - rx_parse to key_store
     - valid
     - Sent when the clear header is complete (beat 3).
   * - ``key_rsp_t``
     - key_store to aes_ctr, ghash
     - fixed latency
     - Exactly ``KeyLatency`` (2) cycles after the request. ``hit`` low is a
       key miss, and the packet runs through and fails.
   * - ``line_blk_t``, ``pkt_desc_t``
     - rx_parse to aes_ctr, ghash, verdict_buf
     - valid
     - One START (AAD and descriptor), one TEXT per ciphertext block, one TAG.
       At most one record per cycle.
   * - ``arb_verdict_t``
     - verdict_buf to seq_arb
     - valid/ready
     - One per packet in line order, named by ``pkt_id``, the packet's slot
       in its verdict buffer. A failed packet has ``pass`` low.
   * - line verdict strobe
     - ghash (parser in the clear build) to verdict_buf and seq_arb
     - valid
     - One per packet in line order. seq_arb takes each line's verification
       cycle from it.
   * - ``parked_o``
     - seq_arb to verdict_buf
     - level
     - One bit per packet slot of each line, set while the slot's verdict is
       parked. The verdict buffers do not take it yet (README, Known issues).
   * - ``gap_hold_o``
     - seq_arb to gap_mgr
     - level
     - One bit per channel, set while the channel has parked verdicts. The
       gap table does not take it yet (README, Known issues).
   * - ``disp_t``
     - seq_arb to verdict_buf
     - valid
     - DROP, DELIVER with a ticket, or STORE with a packet handle, named by
       the verdict's ``pkt_id``. At most one per cycle and line, in any
       order within a line.
   * - ``src_beat_t``
     - the three streams of each verdict_buf, the drain lanes to deliver
     - valid/ready
     - Carries ``item_hdr_t`` on every beat. ``rec_last`` ends the ticketed
       record.
   * - ``src_idle``
     - deliver to verdict_buf, per line stream
     - level
     - Set while the stream's splitter holds nothing.
   * - ``store_beat_t``
     - verdict_buf to reorder writer
     - valid/ready
     - ``empty`` marks a zero-length packet, which still completes its cell.
   * - ``list_op_t``
     - seq_arb to reorder
     - valid
     - APPEND, INSERT, DETACH, FLUSH and MARKER through one ordered pipeline.
       DETACH and FLUSH carry the cells of the run, which set its drain lane.
   * - ``drain_room``
     - reorder to seq_arb
     - level
     - Set while at least ``MarkerReserve`` marker entries are free. Events
       other than follow-ups wait while it is clear.
   * - ``drain_done``
     - deliver to seq_arb, reorder
     - valid
     - Channel of a drain record whose last item has left, at most one per
       cycle.
   * - ``gap_lookup_t``, ``gap_hit_t``
     - seq_arb to gap_mgr
     - query, registered answer
     - All 64 entries compared at once on channel and 16-bit window offset.
       The hit comes from a register of gap_mgr in the next cycle. The read of
       a neighbour entry by index is answered in the same cycle.
   * - ``gap_op_t``
     - seq_arb to gap_mgr
     - valid
     - OPEN, LO, HI, SPLIT, CLOSE, LOST, FLUSH.
   * - ``gap_evt_t``
     - gap_mgr to seq_arb
     - valid/ready
     - LOST or EVICT with index, channel and generation.
   * - ``retx_req_t``, ``retx_cancel_t``
     - gap_mgr to retx_if
     - valid/ready, valid
     - A request names its entry by index and generation.
   * - ``retx_read_t``, ``retx_range_t``
     - retx_if to gap_mgr and back
     - query, registered answer
     - The range of a request's entry, read as its frame is built. The
       answer comes from a register of gap_mgr in the next cycle.
   * - ``reply_seen_t``
     - seq_arb to retx_if
     - valid
     - A verified reply, for slot accounting.
   * - ``chan_cnt_evt_t``, ``line_err_evt_t``
     - units to csr
     - valid
     - Counter events, never dropped. seq_arb registers a decision's events
       a cycle after its decision stage, and csr writes the counter a cycle
       later, with a forward for back-to-back events of one channel. No
       queue sits between, so a counter shows its event within three cycles
       of the decision.
   * - ``msg_user_t``
     - deliver to output
     - AXI4-Stream ``tuser``
     - Kind, line, channel, sequence, message index, arrival time.

Line path
---------

Each line moves one 128-bit beat per cycle, 42.7 Gb/s against 25 Gb/s of
traffic. AES and GHASH never stall. The verdict buffer grants the parser beat
credits (one per TEXT block) and packet credits (one per START), and the parser
sends a record only with the matching credit in hand. Backpressure therefore
reaches the MAC through the parser's ``tready`` alone, and a stream of
heartbeats cannot overflow the descriptor FIFO.

The parser waits for credits before a frame can end, because the port's skid
buffer takes two beats ahead of it. It takes a frame's second beat only with
the packet credit and four beat credits in hand, and the first beat that
carries one of the last four text blocks only with the credits of all of them.
Once the MAC has handed over a frame's last beat, its records leave without a
wait, and its verdict keeps the latency of a free line.

A packet that the parser has announced must deliver exactly the blocks and tag
that its descriptor promised, or AES, GHASH and the verdict buffer fall out of
step for every later packet. On an early end or a MAC error the parser holds
``tready`` low, pads with filler blocks and a dummy tag and marks the TAG
``bad``. A packet whose text would exceed 1440 bytes, or whose UDP length
disagrees with the IPv4 total length, is refused before its descriptor goes
out.

A MAC error is judged by where its frame ends. A frame that ends before its
clear header is complete has no sequence number yet, so the header check drops
it into ``MAC_ERROR`` alone. A frame that completes its header is announced,
padded and failed at its TAG like a truncated one, and the copy counts in its
channel's ``AUTH_FAIL`` on both builds. This matters for the clear build,
whose heartbeats and texts of up to six bytes (two with a VLAN tag) end in the
header beat itself.

Counter block k is issued in the cycle that ciphertext block k is accepted, so
keystream meets ciphertext exactly one AES depth later through a fixed delay
FIFO, whatever the MAC pacing. J0 is issued at the header. GHASH runs four lane
accumulators on one multiplier of at most three stages, multiplies the last four
blocks by H^4 down to H^1 and folds the lanes. The tag compare is one 128-bit
equality at a fixed latency. Because AES never stalls, E_K(J0) arrives exactly
15 cycles after its START, and GHASH counts STARTs to know a cycle ahead that it
comes. The verdict decision and ``verdict_soon`` are therefore registered, and
no combinational path runs from AES through GHASH into the verdict buffer.

Line B takes replies from the reply MAC between its own packets, line B first.
A reply is recognised by the block's unicast address and port and is tagged
line R. The merge marks each beat with its port, so a frame of the reply MAC
that is not a reply is dropped at the header decision (``NOT_REPLY``) and
never reaches the flow lookup.

Verdict buffer
~~~~~~~~~~~~~~

A packet takes the next of 64 descriptor slots at its START and the next beats
of a 256-beat plaintext ring as its text is written. The slot index is the
packet's ``pkt_id`` in its verdict report and in its disposition. Credits go
back to the parser as slots and beats are freed.

Dispositions can arrive in any order. A drop only marks its packet finished.
A store goes to the store engine, which writes stores to the line's port of the
reorder writer one at a time, in decision order. A delivery goes to one of
three release streams, and each stream reads its deliveries out one at a time,
in the order in which it was given them. Each stream is a source of its own at
``bfh_deliver``, and all four engines run side by side.

A delivery takes a stream when its disposition arrives:

* A delivery of a channel that has an unfinished delivery on one stream goes
  to that stream, behind it. It would wait for the earlier one's ticket on any
  stream, and on the same stream it holds no other.
* Any other delivery takes a free stream, one with no unfinished delivery
  whose deliver splitter is empty (``src_idle``). Among free streams the one
  that has the packet loaded wins (below), and otherwise the lowest.
* With no stream free, or while older deliveries wait, it waits in the line's
  pool, in decision order. A delivery of a channel that waits in the pool
  joins it there. The pool's oldest delivery goes to its channel's stream, or
  to the lowest stream that holds no delivery, without waiting for that
  stream's splitter to empty, in a cycle without a disposition.

The streams therefore never hold deliveries of one channel, and stores never
hold a delivery. A short packet right behind a long packet of another channel
takes a free stream, and so does a packet of a third channel behind a long
packet and a second packet of the long packet's channel, which queues behind
the long one. A delivery waits in the pool only while all three streams hold
deliveries of three other channels, or while older deliveries wait there. A
long message at the output is enough for that: while its 90 beats leave, a
line brings up to ten short packets. The pool keeps the line's deliveries in
decision order across the streams, so a record that another line's packets
wait for by their tickets is not passed by later ones.

Each line also has a front stream of four slots. A slot sends only the first
message of one pooled delivery, so that this message does not wait for the
later messages of the packets on the streams. A delivery is led when it
enters the pool while its channel holds no stream and has no delivery in the
pool, which is always the case for an in-order packet. The front stream sees
the pool's entries in order and takes each led delivery into a free slot. The
slot reads the first message's length from the first plaintext beat and sends
the beats of that message as a packet of their own, whose text is the first
message (its two length bytes and its body) and whose message count is one.
Each slot is a source of its own at deliver, so first messages of different
packets never queue behind each other in one splitter.

A slot sends the whole packet, record end included, in three cases:

* The first message fills the text. The header keeps its message count, and
  the slot's splitter counts ``FRAMING`` when the count is not one.
* The packet has no text (a heartbeat).
* The first message is malformed (a message count of zero, a length of zero,
  or a length past the text). The slot sends the first beat alone, with the
  packet's text but at most 16 bytes of it, and the splitter counts
  ``FRAMING`` and ends the record without a message.

A packet sent whole leaves its channel's pool count at deliver's report of
its end, so the channel's next packet can be led while the entry still waits
for the head of the pool, where it is dropped. Any other led delivery keeps
its place in the pool. When it leaves the pool, its stream reads the packet
from the beat that holds the second message, and a lead-in beat goes ahead of
that beat with ``skip_first`` set. The lead-in's length prefix spans the rest
of the lead-in and the bytes of that beat ahead of the second message, so the
deliver splitter parses it as the first message and sends none of it. No
plaintext is read twice.

A led delivery leaves the pool only after deliver has reported that its
first message has left (``front_done``), so the second message cannot pass
the first. A slot is free from that report until its next delivery. The
front stream declines a delivery, which then runs on a stream as before, only
when deliver refuses its first beat because the ticket is not the channel's
next. The ticket is next for every in-order packet, and it is not next only
while an older record of the channel has not left. A declined delivery has
sent nothing, so nothing needs to be undone.

The front stream loads ahead like a stream, into free slots. It loads the
next led entry of the pool, and while no stream is free the oldest packets
without a disposition, two at most. A take goes to the free slot that has its
packet loaded. A pooled packet that was loaded has its first beat out in the cycle
after its disposition, when it enters the pool, one cycle after a loaded free
stream would send it. A slot's reads never free plaintext, because a stream
reads the rest.

A fifth led delivery waits in the pool while the four slots hold first
messages that have not left, and when a slot frees its first message follows
the message that slot sent before. That wait is not among those that the
latency target allows. It takes a long message at the output while a line
brings five or more packets of other channels, with the three streams held.
The slot that frees first takes the fifth delivery a cycle after deliver's
report, and its first beat follows after the descriptor read, the first fetch
and the beat, as phase ``front_fifth`` of the verdict buffer's unit test
checks.

An idle store engine loads the oldest packet that has no disposition yet, and
the free streams load the oldest three, one each, a stream keeping its packet
while that packet waits. A packet whose verdict seq_arb holds in its park is
passed over (``parked_i``, one bit per slot), and an engine that loaded it
moves to the next packet. An engine reads the packet's descriptor
and fetches its plaintext beats into a four-beat queue as they are written, and
a beat written while the queue is empty goes straight to the output. A
disposition that finds its packet loaded on the engine it takes sends the
first beat in its arrival cycle. A disposition for a busy engine reaches it a
cycle later, which keeps the engine lists off the disposition path, and a packet
that is not loaded when it reaches the head of its engine has its first beat
out three cycles later: the descriptor read, the first fetch and the beat.

Slots and beats are freed in line order. A free pointer passes a finished
packet once its plaintext is fully written, one packet per cycle, and returns
its beat credits and its packet credit. The oldest packet's beats are freed as
they leave, as with a single stream, so that a long packet does not hold its
whole space to its end. A finished packet behind an unfinished one keeps its
space until the older one finishes. The oldest packet always
finishes without more space, because its verdict needed every block of it and
its disposition depends on no later packet of the line. A parked verdict keeps
the space behind its packet until its disposition arrives. With 128-byte
frames at 25 Gb/s a line brings one packet of four text beats every 15.8
cycles, so the 64 slots and 256 beats hold about 1,000 cycles of such traffic
before the parser holds the MAC back.

The plaintext sits in two banks by beat parity, each 128 x 128 with one read
port, so the four engines share two read ports. An engine asks for its next
beat in the bank that holds it, and each bank serves one engine a cycle, round
robin. An engine that sends at full rate reads the banks alternately, so two
engines can both run at full rate. That is all the line needs: the output takes
at most one beat a cycle from all line sources, the writer one beat a cycle,
and a stream whose message is not at the output stops reading once its queue
is full. A third hungry engine lowers each to two beats in three cycles until
one queue fills. The descriptor RAM has two copies: copy 0 serves the verdict
report and the store engine, the report first, and copy 1 serves the three
streams and the front stream round robin. The engines cost no plaintext RAM
beyond the 4 KiB and one more 64 x 172 descriptor RAM per line. The flops are
the disposition table (64 x 25 bits), the engine links (64 x 6), the
per-packet channel, blocks and flags (64 x 14), the per-channel owners (32 x
8) and four engines, each with a loaded descriptor and a four-beat queue
(about 770 each), and the pool.

The front stream adds four engines (about 770 flops each), the led state and
the second message's start of each packet (64 x 13 bits), the slot registers
and its place in the pool, about 4,000 flops per line, and no RAM port. Its
bank and descriptor reads share the round robins with the streams. A slot
stops reading once its four-beat queue is full, as a stream does, and the
rest of a led packet is read once, from its second message. At deliver it
adds a splitter per slot, eight in all, about 1,800 flops each. The new paths
are the ticket check of a slot's first beat, which runs from registers of
both units through deliver's per-channel ticket select, the first message's
length check in a slot, and the arbiter's eight more requests.

.. list-table::
   :header-rows: 1

   * - unit
     - registers without the front stream
     - registers with it
     - cells with it
   * - ``bfh_verdict_buf``
     - 6,940
     - 10,951
     - 53,407
   * - ``bfh_deliver``
     - 17,244
     - 31,879
     - 153,889

The figures come from ``make synth-bfh_verdict_buf`` and ``make
synth-bfh_deliver``. Deliver nearly doubles, because every slot has a full
splitter although a first message always starts at the third byte of the
text. The slots, their engines and the pool walk are the module
``bfh_verdict_front``.

Sequencing core
---------------

``bfh_seq_arb`` takes at most one event per cycle, from the follow-up steps of
its own releases, the verdicts of lines A and B, ``bfh_gap_mgr`` events, host
flushes and reorder exhaustion requests. The order between them is given
below (Event arbitration). Per-channel state sits in flops: synchronised flag,
next expected sequence, highest accepted sequence, chain head and tail handles,
held cells, pending drain records, next ticket and the hold-off state. A
verified packet is classified by d = s - next (signed, modulo 2^64) against the
window W (at most 2^15) and the stale distance Wb.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Condition
     - Action
   * - Channel not synchronised (line A or B)
     - Accept, deliver, next = s + 1. While drain records released before a
       flush are pending, store at the chain head and release it alone.
   * - d = 0, no drain pending
     - Deliver directly, advance next. If the fill closes the lowest gap,
       release the run up to the next gap.
   * - d = 0, drain pending
     - Store at the chain head and detach it at once as a run, together with
       whatever the closed gap uncovers.
   * - 0 < d and s at or below the highest accepted
     - Gap lookup. A fill of a WAIT_PEER or REQUESTED entry is stored at the
       entry's insertion point. A hit on a LOST entry, or no hit, is dropped.
   * - Highest accepted < s < next + W
     - Store at the tail, opening a gap first when s skips sequences.
   * - -Wb <= d < 0
     - Stale, dropped.
   * - Otherwise, line A or B, outside any hold-off
     - Session reset: open gaps become LOST, the held data drains in order
       with its markers, and a session-reset marker precedes the new packet.
       The new packet is appended to the chain and released alone after the
       marker. Without cells it is dropped, and the session is not reset.
   * - Otherwise
     - Dropped.

A line R packet may only fill an open gap. It never stores at the tail, opens a
gap or resets a session. After a session reset the channel keeps the old window
for the hold-off time (default the peer wait), and a line packet inside it is
dropped as stale, so the lagging line cannot reset the session a second time.

Space is reserved when the decision is made. seq_arb keeps a count of the
cells not yet promised to a store. A store's cells leave the count in its
decision cycle, and a freed cell joins it a cycle after the reorder reports it.
A store is accepted while the count covers its cells, and it takes its packet
handle from the reorder's handle register. The reorder keeps a handle there in
every cycle in which the count is at least one (Reorder buffer), so a store is
refused only when the buffer lacks its cells. A zero-message packet takes
exactly one cell. A store that cannot get its cells is dropped like a lost
copy, so a store never waits for space.

Two events of one channel in consecutive cycles must see each other's updates.
The models assume forwarding, which is what the architecture states. A bubble
implementation is equivalent as long as it never lets a second event of the
same channel decide on stale state.

``bfh_gap_mgr`` keeps 64 entries in flops: channel, lo, hi, state (WAIT_PEER,
REQUESTED or LOST), generation, deadline, retry count, request slot, insertion
point and neighbour links. A fill at either end shrinks an entry, a fill inside
splits it, and a last fill closes it. An entry waits the peer time, then asks
``bfh_retx_if`` for a request, retries at doubling intervals and becomes LOST at
the retry limit. The peer wait is added to the time of the cycle before the
open, with the ``PEER_WAIT`` value of that cycle, so it may end up to one
cycle's worth of time early, which the interface allows for every timer. The
generation is bumped at every allocation and travels with every event and
request, and ``bfh_seq_arb`` discards an event whose channel, generation or
state no longer matches. A LOST entry stays until it is the channel's lowest,
and the release then emits its loss marker and frees it. When a new gap finds
the table full, the lowest entry of the channel holding the most entries is
evicted (declared LOST and released at once).

Declarations and evictions leave gap_mgr through one event register. Entries
with a loss pending are taken round robin, from the entry after the one taken
last, with the same pick as the request service. The pick works on the pending
flags and the pointer, both registers, so the event's ready only enables the
load and the pointer step. An eviction takes the register ahead of a pending
loss and leaves the pointer alone. After an eviction is taken, a timer of five
cycles keeps the next eviction back until the evicted entry can be offered as
free. The timer runs in every cycle in which no eviction is held, so a loss that
is pending when the eviction is taken always loads next. While an entry waits
with its loss pending, the pointer passes every other entry at most once before
it reaches the waiting one, and at most one eviction loads before each loss,
its own included. A declaration therefore waits for at most 2E events: the one
in the register when it is declared, one of each other entry and E evictions.
That is 128 at E = 64, and the report bound is taken from it (Event
arbitration). An eviction in turn waits for at most the event in the register,
or for the rest of the timer and the loss loaded meanwhile.

seq_arb passes gap_mgr one hold bit per channel (``gap_hold_i``), from a
register. While a channel's bit is set, none of its entries is declared lost at
a deadline. The loss of an entry is gated by the bit of its channel, a 32-to-1
select on the entry's channel field, and nothing else changes. The entry stays
due, because its deadline stays reached, so the declaration is made in the
first cycle in which the bit is low. Retry steps, fills, splits, evictions, the
exhaustion request and the reports of entries already declared are not held.
Evictions must not be held, because a verdict that waits for a free entry can
be of the channel that the eviction picks, and its channel's bit then stays
set until the eviction frees an entry. The wait this adds to a declaration is
given in the specification (Gaps).

The loss bound proof takes the hold as a free input. A cycle in which the
watched gap's declaration is due and held does not count towards its late
cycles, so the bound of 2L + 3 cycles counts cycles without the hold. The
proof assumes that the gap is held for at most 16 cycles in all. Its time may
advance by up to 2^24 units a cycle, and the deadline compare is wrap-safe only
while the time is less than 2^31 units past the deadline, so a longer hold
would need a smaller time step in the proof. With fixed registers a gap is
held at most once, since the first cycle without the hold declares it.

``bfh_retx_if`` owns 16 request slots, the pacing interval and the frame
template. A slot frees when its range is fully answered, when its entry leaves
REQUESTED, or when its reply timeout expires.

A request carries the entry's range when the request service issues it, which
the slot uses to match replies until its frame is built. The frame itself asks
only for what is still open. When a slot's turn comes and the pacing interval
has passed, or passes in that cycle, retx_if sends the slot's index and
generation to gap_mgr, which answers in the next cycle from its entry
registers with the entry's current lo and count, or with a miss when the entry
is no longer open under that generation or has been declared lost. On a hit
the frame starts in that cycle, and the slot takes the frame's range for
matching and for its answer count. On a miss no frame starts and the slot frees
as it would on a cancel, and the next slot gets its turn in the cycle after.
With the read, a request's first beat is valid 3 cycles after retx_if accepts
it. Under pacing the read goes out in the cycle in which the interval passes, so
the read adds nothing to the spacing of frames.

A split leaves the upper part without a slot, so a frame that asked only for
the lower part would leave the upper part's sequences to its next deadline,
which can be the last. gap_mgr therefore keeps a flag per entry that a split
sets on the lower part and the issue of the entry's request clears, with the
split winning in a cycle that has both, because that request read the range
before the split. The read returns the flag, and retx_if then keeps the end of
the request's range and trims only from below: the count is the request's
count less the distance from the request's lo to the entry's current lo, both
within one window, so a 16-bit subtract is exact. A request still pending in
the table when the entry splits reads only the lower part at its issue, so the
split copies the pending flag into the upper part, which then asks for its own
range.

Line-stale tracking
~~~~~~~~~~~~~~~~~~~

``bfh_seq_stale`` keeps a time and a stale flag for each of the 64 line and
channel pairs. A channel is active while its ``CHAN_ENABLE`` bit is set and it
is synchronised. Every decided verdict of a verified line A or B packet writes
the time of its cycle into its pair and clears the pair's flag, whatever the
packet's class. Replies never count.

A sweep reads one pair a cycle into a register, so each pair is compared once
every 64 cycles. In the cycle after the read the pair becomes stale when its
channel is active, its flag is clear and ``now - seen >= STALE_TIMEOUT``. The
flag is then set, and the stale event goes to the register block, which sets
the pair's bit in ``STALE_A`` or ``STALE_B``. The compare is skipped for a pair
that a packet writes in the compare cycle or wrote in the read cycle, because
the read time is old then. The event reaches the register block at most 65
cycles after the timeout has passed, inside the 128 cycles that the
specification allows.

A channel's active period starts in the first cycle in which it is active
again: after the first packet synchronises it, after a packet resynchronises
it following a flush, or after the host sets its enable bit while it is
synchronised. A session reset keeps the channel synchronised and starts no
period. In the first cycle of a period both pairs of the channel take the
time of that cycle, as a packet would, and both flags are cleared. A line
that has carried no packet of the channel since then therefore counts from
there. The sweep's read in that cycle and its compare in the next can still
see the old time, so both compares of the channel are skipped, using
registered copies of the active flags and of the start flags. The count
starts one cycle after the synchronising decision, which can only make the
event later.

A flag outlives a disable and a flush. A disabled channel still decides the
packets that passed the header check before the disable, and a gap that one
of them opens does not wait for a line that is stale. A flushed channel has
no gaps until it is synchronised again, and its period then starts with the
flags clear. gap_mgr reads the flags when a gap opens, one cycle after the
decision, so a gap opened in a new period waits ``PEER_WAIT`` until the
timeout has passed with its peer line silent. A bit already set in
``STALE_A`` or ``STALE_B`` stays set until the host clears it, and
``IRQ_STATUS`` follows it. A line that is still silent when the timeout has
passed in the new period starts a new stale period and sets its bit again.

The times are 33 bits wide, the low 33 bits of ``time_i``, one bit more than
``STALE_TIMEOUT``. The difference is taken modulo 2^33, and a pair's flag
holds once it is set, so every timeout value is reached before the
difference can wrap, as long as ``time_i`` advances by less than 2^25 units
a cycle. A wrap of the 64-bit time is a wrap of the low bits too.

The start writes the same value as a packet, so each time register only
gains an OR term on its enable. The start adds 64 flops (the active and start
copies) and about 200 gates, and the 33rd time bit adds 66 flops (one per
pair, the read register and the time of the previous cycle in seq_arb), next
to the 2,112 flops of the times.

Parked verdicts
~~~~~~~~~~~~~~~

A verdict of a channel that is releasing held data must not decide on the
channel's state before the release has ended, and it must not hold its line
meanwhile. It leaves its port for its line's park, where it waits without a
decision slot. A channel is releasing from the decision that leaves its first
follow-up step until the decision of its last step, and while a loss release
of it is deferred (Event arbitration). The park replaces the one-entry park
register per line of the earlier design, which held its line while a verdict
waited for a free gap entry. Such a verdict now waits in the park as well.

Each line's park has an entry for every packet slot of its verdict buffer
(64), named by the verdict's ``pkt_id``. The verdict buffer keeps a slot
until its disposition, so every verdict has its entry and the park never
fills. A line waits for its park only as long as its parser waits for the
verdict buffer's credits. Every verdict that leaves a port is written into
its entry, in a RAM of 64 verdicts per line behind the RAM wrapper (two
register-file macros of 64 x 64 per line), and the pass bits, the links and
the lists are flops. The parked verdicts of
a channel form one list across both parks, in the order of their
verification cycles (below), with head, tail and count per channel. A
state-changing verdict joins its channel's list when the channel is releasing
or the list is not empty, so a channel's verdicts are decided in order, and a
parked verdict holds back only the later verdicts of its own channel. Every
cycle a round robin over the channels whose list is not empty and that are
not releasing picks one head, and the head's verdict is read into a candidate
register in the next cycle. The park therefore offers one candidate to the
select, from registers. The select checks again that the candidate is still
its channel's head and that the channel is still free.

A verdict of a free channel goes to a decision, in its first cycle at the
port or later, and does not enter the park. When its decision cannot go
ahead, it stays in its entry as the only one of its channel's list. That
happens to a store that needs a new gap entry while none is free, and to a
decision that would start a release while the release slot is not free for
its channel (One release at a time). A list head whose decision cannot go
ahead stays the head. The channel's flag for a gap entry or for the release
then keeps it out of the round robin until that resource is free, and the
flags for a gap entry form the eviction request to the gap table.

seq_arb reports two things from the park's registers. The verdict buffers
get the slots whose verdicts are parked, and they preload no such packet on
a release stream or the store engine, and drop one already preloaded. The
gap table gets the channels that have parked verdicts, and it declares none
of their gaps lost until those verdicts are decided, so a parked fill is not
overtaken by the deadline of the gap it fills. The entry keeps its deadline,
and the declaration follows once the channel's list is empty.

A slot's bit falls when its verdict, as its list's head, enters the decision
stage, which is a cycle before its disposition leaves. The verdict buffer can
then start loading the packet while the decision is made, and it checks that
no disposition arrives for a slot whose bit was set in the cycle before. A
head whose decision keeps it waiting is reported again from the next cycle,
so a load of it may start once and is then dropped.

Decisions that change only counters
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A verdict whose outcome changes only counters does not wait for the release.
The read stage classifies it against the channel's state at that time, as it
does every verdict. The classes FAIL, HOLDOFF, STALE and LATE drop the packet
and leave the channel's state, the gap table and the tickets as they are, and
none of them needs the gap lookup. A verdict of one of these classes is
granted whatever its channel is doing, it writes no channel state, and its
decision does not make its channel busy. Each class stays a drop whatever the
release still does:

* FAIL depends on no state.
* HOLDOFF depends only on the hold-off fields. The reset decision writes them
  before its release starts, and no release step changes them.
* STALE means that ``s`` lies below ``next``. A release moves ``next`` only up
  within a session, so the sequence stays delivered or covered by a marker. A
  session reset in flight starts a session in which the copy is a hold-off
  drop or far from the new ``next``, which is also a drop.
* LATE is a reply below ``next`` or above ``highest``, or one of a channel
  that is not synchronised. A release keeps ``highest`` and moves ``next`` up,
  and the session that a reset in flight starts has no gap yet.

A reply at ``next`` or inside (``next``, ``highest``] needs the gap lookup to
tell a fill from a duplicate. It counts as state-changing and parks while its
channel is releasing.

The classes are also safe ahead of earlier parked verdicts of the channel,
for the same reasons, because a parked verdict can only add held data, fill a
gap or reset the session. Only the counter that names a drop can differ from
a decision taken after the release. A copy that is stale against ``next``
before a release may lie more than ``Wb`` below it afterwards, and a copy
that is stale against the old session of a reset in flight may lie outside
its old window. We drop such a copy as stale, and the specification states
that these copies are classified against the channel's state at their
decision (Sequencing).

The class feeds the grant only from a register. The read stage classifies the
verdict at each port in every cycle, and a register keeps the class for the
next cycle. The class is dropped when the decision or the hold-off sweep of
that cycle wrote the channel's state, and for an early report, whose pass bit
was not known. A verdict granted for such a registered class is decided with
that class. In its first cycle at the port, a verdict of a channel that is
busy, releasing or listed therefore waits. From its second cycle, a verdict
of a counter class is granted as soon as it gets a slot, and a verdict of a
releasing or listed channel goes to the park. The grant itself never waits
for the 64-bit compares. A verdict of a channel that is being flushed in the
decision stage is not granted for its registered class, because the flush
may make it the first packet of the next session.

A flush discards the parked verdicts of its channel. It records the
channel's list count, and that many list heads are then decided as drops
without a counter when the round robin reaches them, whatever the channel is
doing. Verdicts that join the list after the flush are not discarded, and
the first of them synchronises the channel. The flush clears the channel's
flags for a gap entry and for the release.

Order of the lines' verdicts
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A verdict's verification cycle is the cycle in which its line's verdict is
known, the tag compare of the encrypted build or the end of the packet in the
clear build. seq_arb takes each line's verdict strobe beside the verdict
buffer, and keeps a queue of each line's verification cycles as 16-bit cycle
counts, one place for each packet slot. Reports follow the verdicts in line
order, so the head of a line's queue belongs to the verdict at its port, or
to the next one that the verdict buffer will report. An early report is
taken before its verification is seen, and the queue's count owes it until
then.

A state-changing verdict leaves its port, for a decision or for the park,
only while the other line has no verdict verified before it that is not yet
taken, whether that verdict is at the port or still in its verdict buffer.
Line A goes first when both are verified in the same cycle. seq_arb cannot
see the channels of verdicts that wait in a verdict buffer, so the rule holds
across channels. A verdict of a counter class is exempt. When both ports park
verdicts of one channel in the same cycle, the older enters the list first,
unless the older's line holds a further verdict verified before the younger.
A port's verdict does not enter the park in a cycle in which a verdict of its
channel is being decided, which keeps the list updates of one channel apart.
The lists keep the order in which verdicts enter them.

A channel's verdicts are therefore decided in the order of their
verification cycles, line A first in a tie, except for those of a counter
class, which are decided as soon as they get a slot. Two copies of one
sequence verified in the same cycle are decided line A first also when both
are parked. A copy that fails is dropped at once, and its peer copy, parked
or not, then wins. A session reset is a verdict like any other and is decided
in its place among its channel's parked verdicts, and the verdicts behind it
are then classified against the new session. Verdicts that wait in a verdict
buffer, for example after the marker room flag was clear, leave the two
ports in verification order too, so the line that was held longer at its
input does not win copies that the other line verified first.

A 16-bit count is enough, because a verified verdict is taken within the
verdict buffer's space of about 1,000 cycles of line traffic once the room
flag is set.

Depth of the park
^^^^^^^^^^^^^^^^^

The longest release is a publisher restart over a full gap table. The reset
releases the E entries at two steps each, then the reset marker and the new
packet's run, which is 2E + 2 steps of two cycles, 260 cycles at E = 64.
Only one release of several steps runs at a time and its steps are always
granted first (Event arbitration), so nothing stretches it. A line brings at most one line
verdict per minimum frame, a heartbeat of the clear build, 84 bytes with
preamble and gap, one every 8.96 cycles at 25 Gb/s. Line B also brings
replies between its frames. The park holds whatever the verdict buffer holds,
which is 64 packets and 256 text beats per line, and the verdict buffer's
space lasts about 1,000 cycles of 128-byte traffic, four times the longest
release (Verdict buffer). After the release the channel's parked verdicts
leave one every three to four cycles. A line copy whose peer copy is still
parked is not stale yet and parks as well, so both copies of each packet go
through the list and the list drains at about one packet per seven cycles
against one arriving every 8.96 cycles.

Event arbitration
~~~~~~~~~~~~~~~~~

An event is granted and read in one cycle and decided in the next. The read
includes the gap lookup. gap_mgr registers the hit, so its range lookup ends in
a register, and the decision stage takes the hit from there rather than from the
stage record. A decision that parks a verdict keeps it in the park entry that
its grant reserved, so the decision no longer feeds the grant, and the loop
from the hit register back into the lookup is cut at seq_arb's registers. The
neighbour read and the free-entry pick still pass through gap_mgr in the same
cycle. A release that needs more than one list operation (a run behind a pending
drain, a lost gap and the run above it, a session reset) continues as follow-up
steps, each decided two cycles after the one before. A channel is busy while a
decision that may change its state is in the decision stage and, when that
decision changes the gap table, for one cycle more. A decision of a counter
class (Parked verdicts) makes no channel busy. Every source other than the
follow-up steps waits while its channel is busy, and every source other than
the follow-up steps and the deferred-loss starts waits while the marker room
flag is clear.

A follow-up step reads from the gap table only the entry it names, which is
the next gap above the one whose close may still be in flight. That close
changes only the entry's first flag, which follow-up steps do not use.
Gap entries, cells and packet handles are allocated at the decision stage.
The free entry and the free handle offered there already exclude the ones
taken by the decision of the cycle before, and the cell reservation is
updated in the decision cycle, so two verdicts of different channels in
consecutive cycles never share an entry, a handle or a cell.

One release at a time
^^^^^^^^^^^^^^^^^^^^^

Only one release of more than one step runs at a time. Its follow-up steps
are always granted first, so the release keeps its channel busy from its
first step to its last, and the cycles between its steps go to the other
sources. Follow-up steps therefore take at most every other decision slot,
and two such releases never interleave. We call the follow-up register and
the queue below the release slot.

A release of one step can run beside it. Such a release starts with a store
at the chain head behind the channel's pending drain: an in-order packet, a
first packet after a flush with records pending, or a fill of the lowest
gap. Its one step is a run of the stored packet, or for a fill that closes
the gap, a detach up to the next gap. A second follow-up register, the short
register, holds that step when the release slot is not free for the
channel. A decision that would start a release while the slot is not free
for its channel therefore goes one of three ways:

* A one-step release takes the short register when it is empty. The verdict
  is decided, stored and counted at once, and its step follows from the
  short register (below).
* A session reset, and a one-step release that finds the short register
  taken, stays in its park entry, with its channel's release flag set, and is
  decided again once no release runs. A one-step release that waits this
  way is also picked again once the short register is empty, and takes
  whichever of the two is free at its decision. While such a head waits, a
  verdict at a port does not take the short register, so the head is not
  passed again.
* A loss release is deferred. That covers a gap event or an exhaustion
  request for the channel's lowest gap, and a peer fill whose next gap is
  already lost. The decision declares the gap lost in the table as it would
  for a gap above the lowest, with its count and report, and sets the
  channel's deferred-loss flag. A peer fill still delivers its packet and
  releases the run up to the lost gap in its own decision.

Both kinds of waiting starter, parked heads with the release flag and
deferred losses, take the slot in the order in which they first asked for
it, from one queue of channels with one place for each channel. The slot is
free for a channel when no release runs and the queue is empty, or when the
channel's parked head is at the front of the queue. It is then free for that
channel alone, so a starter waits for the releases of at most the channels
queued before it, and a verdict of another channel that would start a
release parks and joins the queue, or takes the short register. The park
picks the head that the slot is kept for ahead of its round robin, so the
slot idles only while that head is picked and granted. It picks that head
only while no follow-up step waits and the decision stage holds no step that
may leave one, so the head's decision finds the slot free. The pick may
still overlap the last step of a release when that step is a run. An entry
leaves the queue when its deferred loss starts, or when it reaches the front
with neither flag set, because a decision or a flush has cleared it. A
deferred start at the front is granted when no release runs or may start in
the decision stage and its channel is not busy and has no short step
waiting. Its decision is the loss step of a release: the lowest gap's marker,
the entry freed, and the follow-up steps above it. The gap was counted when
it was declared, so the start counts nothing. The channel counts as
releasing while its flag is set, so its state-changing verdicts park, but a
gap event, a flush or an exhaustion request of that channel can still be
granted, since none of them uses the lowest gap's release. A flush clears the
flag and frees the gap, and the deferred marker is then not delivered.

The short register holds one step of one channel, with what the step needs
from its starter's decision: for a run the stored packet's handle and cells,
and for a detach the entry of the next gap, whose insertion point and
segment give the run. The entry closed by the fill is not used. The next gap
stays the channel's while the step waits, because nothing of the channel that
could close or free it is decided meanwhile (below), and the step reads that
entry at its own decision, so a loss declared meanwhile is seen.

The step is offered in the cycle after its starter's decision, and it is
granted there when no port verdict takes that cycle:

* While the release slot is free for its channel, the step is offered as a
  follow-up step, ahead of everything but a follow-up step of the register.
  That happens once the release that held the slot has ended with no other
  starter queued, and when the channel's own deferred start reaches the
  front of the queue, which then waits for the step.
* Otherwise a release runs, and the step is offered on the park's source. A
  head that the release slot is kept for goes first there, and a candidate
  that has waited goes first when the source's previous grant was a short
  step. The cycle after the starter's decision is never one of the running
  release's, because the starter was granted in a cycle that the release
  left free.

In the cycle after its starter's decision the step does not wait for its
channel's busy flag, as a follow-up step does not, because that flag only
reflects its own starter. In later cycles it waits while its channel is busy,
so it sees any decision of its channel before it. It needs no room flag,
because it belongs to a release already decided. Its channel counts as
releasing while the step waits, so the channel's state-changing verdicts park
and its heads are not picked, and the release slot counts as taken for that
channel: a gap event or an exhaustion request of its lowest gap defers the
loss release, and a gap event of its next gap declares that gap lost in
place, which the step then continues from. A detach step that reaches a lost
gap goes on with the loss step in the follow-up register when the slot is
free for its channel, and defers it otherwise. A flush of the channel that is
taken while the step waits discards the step with the held data, and the
stored packet stays counted. The specification leaves the order of such a
flush and the packet's release free.

A one-step release therefore waits only for the port verdicts ahead of it on
the park's source, or for nothing when the ports leave the cycle, and a
verdict that must start a release waits for a release of another channel
only when it is a session reset, or when the short register holds a step of
another channel at its decision. A session reset's channel has its earlier records
still leaving, but a release of another channel can take longer than they
do. We have not removed that wait. It is listed in the README's known issues.

Source order
^^^^^^^^^^^^

The sources are granted in this order:

1. the follow-up step of the running release,
2. eligible ripe low-priority sources, as described below,
3. a deferred-loss start, which begins a release,
4. the park's source, when its turn is overdue,
5. the two ports, in turn, the port granted last going to the back,
6. the park's source: a short step while a release runs, or the park's
   candidate, as above,
7. the low-priority sources that are not ripe: gap events, host flushes and
   exhaustion requests, in that order.

The park's turn is overdue once the ports have been granted four times while
its source could have been granted. Whether a verdict source requests at
all is decided before the select, from registers and the port inputs: its
channel's state, release and list, and the order of the two lines' verdicts
by verification cycle. The turns are registers, so the select stays off the
64-bit compares. The choice between a short step and the candidate is made
from registers as well, and the select sees one request of the park's
source.

A verdict at a port whose channel is free waits for the follow-up or start
step that is due, for the other port's verdict if that was verified first,
and for the next step, so it is granted at most three cycles late. It is
then decided three cycles late, and its first beat leaves at cycle 24 of the
Budgets. A ripe low-priority source and an overdue turn of the park's source
each add up to two cycles, and so does a deferred start right behind a
release that ended with a run step. A short step never goes ahead of a port
otherwise, because it takes the park's turns. Each verdict source that can be
granted waits at most 16 cycles, counting cycles in which it can be granted
(``VerdictWait``). In any run of such cycles the follow-up and start steps
take at most one more than half, because a start is granted only when no
release runs, the ports take at most four grants before the park's overdue
turn, and each of the three low-priority sources takes at most one, because
it needs A more cycles to ripen again. That is k <= k/2 + 1 + 4 + 3, so k <=
16. The select asserts it in every simulation (``verdict_wait``).

A short step offered as a follow-up step is the step that is due for a port
verdict, since no release runs then. The park's source carries two kinds of
request, so the 16 cycles hold for each of its grants. A head that the
release slot is kept for is granted within 16 of them. Another parked
verdict waits for at most one short step first, 32 cycles. A short step
waits for at most a kept head and a waiting candidate, 48 cycles, counting
cycles in which its channel is not busy. seq_arb asserts the short step's
wait in every simulation.

Low-priority sources
^^^^^^^^^^^^^^^^^^^^

Each low-priority source has an age, the number of cycles it has requested
with the room flag set since it was last granted. At age A = 16 it is ripe. A
ripe source is eligible in a cycle when its channel is not busy and the room
flag is set. While a ripe source is eligible, only follow-up steps and
eligible ripe sources are granted, the ripe sources in the order in which
they ripened. Sources that ripen in the same cycle are ordered gap event,
flush, exhaustion, and a source that is granted goes behind the sources that
are ripe when it ripens again. The order is set a cycle before a source
ripens and does not depend on the grant, which keeps it off the grant path. A
ripe source that is not eligible holds nothing back, so verdicts keep the
slots that it cannot use, and each ripe source granted delays them by one
cycle. Every low-priority request keeps its channel until it is granted. Gap
events and flushes name theirs in the request, and an exhaustion request
keeps the fullest channel that it named first, whose decision checks again
that the lowest gap is open. An exhaustion request raised while no channel
holds cells above a gap is taken in the cycle it is raised and declares
nothing. It never reaches the select, because the fullest channel would then
be channel 0 (the argmax of all zeros), and holding that channel would
declare whatever gap channel 0 opens before the grant.

The bound on the wait of a low-priority request counts only cycles in which
the room flag is set. Once it is ripe, the request waits only for a release
of its own channel and for the other ripe sources. A release of another
channel delays it by nothing, because its steps leave every other cycle free
and the ripe request goes ahead of everything but those steps. A release of
its own channel that runs when it ripens, or that another ripe source starts
on it, runs to its end. Together these free at most the E entries of the
table at two steps each, and the longer one adds the reset marker and the new
packet's run. No verdict of the channel is granted meanwhile, because the
channel is busy or the ripe request is eligible. A deferred loss of its own
channel does not hold it. A short step ranks below the ripe request, so only
one of its own channel that is already in the decision stage when the
request ripens delays it, by the two busy cycles after it. The request is
granted before that channel's next head, so no second short step of its
channel comes first. A ripe source that is eligible is passed only by a
ripe source that ripened before it. That source ripens again at least A
cycles after its grant, behind the waiting one, so each of the two others
passes it at most once.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Wait of a low-priority request, to its grant
     - Cycles
   * - Until ripe
     - A = 16
   * - Releases of its own channel (2E + 2 steps of two cycles) and the two
       busy cycles after each of two releases
     - 4E + 8
   * - Busy cycles after the decisions of the two other ripe sources on its
       channel
     - 4
   * - Busy cycles after a short step of its own channel
     - 2
   * - Grants of the two other ripe sources and its own, each behind a
       follow-up step
     - 6
   * - Derived bound
     - A + 4E + 20, which is 292 at the shipped size (E = 64)
   * - Bound checked by the assertion and the proof, unchanged from the
       design without the park
     - A + 6E + 30, which is 430 at the shipped size and 52 at one gap
       entry

The checked figure stays at A + 6E + 30, so the loss report bound of the
specification and the reference model's allowance stay as they are. The
bound is checked as an assertion at the end of ``bfh_seq_select`` in every
simulation (``low_wait``), and written as one immediate assertion for the
proof (``low_wait_bound``). The gap table raises the event of a declaration
within two cycles, and the decision and the output registers take two more,
so a declaration whose event is raised first is reported within 440 cycles.
Each event ahead of it in the gap table adds the same 440 cycles, and at
most 2E = 128 go ahead (the gap manager's report order above), so a
declaration is reported within 129 x 440 = 56,760 cycles whatever else is
declared or evicted meanwhile.

The report order is proved at the formal size (E = 4) with the core's event
wait as a parameter W. The proof top counts, for every entry with a loss
pending, the cycles with marker room until its event is taken, and shows by
k-induction that they stay within (2E + 1)(W + 1) + 1. The strengthening
invariants give, for each waiting entry, the cycles that the events still
ahead of it can take: the rest of the one in the register, one event of each
entry between the pointer and the waiting one, and an eviction before each of
those and before its own unless an eviction is held. They also tie the pointer
to a held loss and keep the eviction timer running while an eviction is held.
The same task proves that an eviction the table asks for is loaded within
2(W + 1) + 5 cycles with marker room. The task runs with W = 70, the core's
low-priority wait at that size.

When a declared gap is its channel's lowest and its release is deferred, its
marker waits for the release that runs and for the starters queued before
it. The channels of those starters are releasing or have parked verdicts
while they wait, so none of them opens a gap, and together they hold at most
the E entries of the table when the gap is declared. Their steps therefore
number at most 2E + 2, two cycles each. A deferred start adds at most two
cycles, and four when its channel's short step is still waiting, which then
goes first as a follow-up step. A parked head adds up to 14, because the slot idles for about ten
cycles while the head is picked two cycles ahead, passed by at most three
ripe low-priority grants and four port verdicts, and decided, and its release
may take two steps more than the entries it frees. Short steps do not pass
it, and they hold no slot. There is one starter per channel (C). From the
request's ripening, the wait to its grant (A + 4E + 20), its decision and
these releases add up to A + 8E + 14C + 26 cycles, which is 1,002 at the
shipped size (C = 32). With the two cycles in which the gap table raises the
event and the two of the output registers, the marker is queued within 1,006
cycles of the declaration, and within the 440 cycles of the report when no
other channel's release runs or waits. Without parked heads in the queue the
figure is A + 8E + 2C + 30, which is 622 cycles. An assertion checks the
marker's part (below), and no proof does.

A declaration of a gap whose channel has parked verdicts waits in the gap
table until they are decided (Parked verdicts). That wait adds to both
figures, and it lasts while a channel's list is not empty, counting cycles
with the room flag set:

* the releases that start before the channel's own, the running one and the
  starters queued before it, at most 4E + 4 + 14C cycles as for a deferred
  marker above,
* the channel's own release, at most 4E + 6 cycles,
* the list's drain while no other release runs: for each of the channel's
  parked verdicts four cycles for its pick and decision, and up to 32
  cycles for the park's source, which the ports pass four times before its
  turn is overdue and a short step of another channel may take first, so
  36 cycles for each of at most 128, the packet slots of both lines. With
  idle ports a verdict takes about four.

That is 8E + 14C + 4,618 cycles, 5,578 at the shipped size. Releases of other
channels that start while the list drains do not hold up the decisions of its
verdicts that start no release. A further parked verdict of the channel that
must start a release of its own either takes the short register, which adds
at most the step's 48 cycles and its decision, or joins the queue of
starters again, as a session reset always does. It then adds at most the
releases queued before it and its own, 8E + 14C + 10 cycles (970 at the
shipped size). There are at most 128 such verdicts, so the hold is bounded.
Both figures are checked as assertions at the end of
``bfh_seq_arb`` in every simulation. The hold check counts, per channel, the
cycles with room while its list is not empty and the releases its heads
start meanwhile. The marker check counts from the first cycle in which the
gap event is offered, so its bound is the 1,006 cycles less the gap table's
two. The seq_arb unit test queues the resets of thirty channels behind one
release and measures both figures (queue phase), far below the bounds,
because its releases are short and nothing delays them.

The proof runs on ``bfh_seq_select`` alone, with free requests that hold
their channel until granted and a small model of the rest of the core. In the
model the decision stage holds the grant of the cycle before, and a decision
may leave a gap operation or a follow-up step of its channel, or be of a
counter class, which leaves neither and holds no channel. A release has at
most two steps more than the gap entries it frees after a verdict and one
more after any other event, a decision that leaves a follow-up step adds no
entry, only other verdicts add one, and the table holds E entries. The model
lets two releases interleave, which the core does only with a one-step
release beside the running one. The model has no short register, though. A
short step granted on the follow-up source without a decision of the cycle
before, or granted in its first cycle on the park's source as a request that
needs no free channel and then leaving a follow-up step, lies outside it.
The derivation above covers those cases, and the assertions check the
bounds in every simulation, but the proofs do not. The seq_arb unit test and
every top-level test check the model's rules on the core
(``bfh_select_props``), with a short step on the park's source taken as a
verdict. The proof shows that an eligible
ripe source is passed by at most two grants of other ripe sources
(``turn_passes``). It proves the bound with one gap entry (E = 1, 52
cycles): abc pdr proves it for each low-priority source on its own, the flush
and the exhaustion request once for each channel they hold (``wait_gap``,
``wait_flush_*``, ``wait_exhaust_*``), and ``low_wait_bound`` follows from
these. At the formal size (E = 4, 70 cycles) the bound was not decided on the
design without the park: abc pdr ran past 40 minutes on the whole bound and
past 16 minutes on a single source without a result.

The bound's proofs at one gap entry, the model's own invariants at one and
at four entries, and the pass count run in ``make formal``.

Reorder buffer
--------------

The cell data sits in one single-port RAM of 2048 x 512 bits. Each line writer
gathers four beats into a cell, and the drain reads a whole cell, so each
writer needs at most one access in four cycles. Writer A and writer B each own
one slot in four, the drain owns the other two, and the drain may take a slot
that a writer leaves unused. The first read of an item that starts straight
from the list pipeline may take a writer's slot, because each writer stages
two cells.

A link RAM chains the cells of each channel in sequence order, and a packet is
a run of cells named by its first cell (its handle). A written flag per cell is
cleared at allocation and set when the write lands, including the write that
completes an empty heartbeat cell. The drain waits on a cell that is not yet
written, because a run can be released in the cycle after its last store was
decided.

Cells come from a bump pointer until it reaches the end and from a free list
after that, so there is no initialisation sweep after reset. A detached run
becomes a drain item of its channel, and its cells are freed as they are read.
Loss and session-reset markers are drain items too. A flush detaches the whole
chain as a discard run, which frees each cell once it is written and outputs
nothing.

The free list has two banks, each a FIFO in a two-port RAM of 1024 entries
with a three-entry output stage. A freed cell goes to the bank that holds
fewer cells, and a single pop takes from the bank that holds more, so the
banks never differ by more than one cell. A freed cell that finds its bank's
RAM empty is written straight into the output stage, behind a read still in
flight. The output stage therefore holds a cell whenever its bank does, and a
freed cell can be handed out in the next cycle. The reorder reports a freed
cell to seq_arb in that cycle, a cycle after the drain frees it.

The allocator keeps three prefetch registers:

.. list-table::
   :header-rows: 1
   :widths: 25 45 30

   * - Register
     - Holds
     - Taken by
   * - handle
     - the packet handle of the next store
     - the decision of a store
   * - writer A, writer B
     - the next cell of the packet that the writer gathers
     - the writer, when a cell that does not end its packet moves to landing

Up to two registers are filled in a cycle, from the bump pointer and the cell
above it or from the output stages of both banks. The handle register goes
first, and the second cell goes to the first writer register that is open.
The handle register is therefore refilled in the cycle in which a store takes
its handle. A writer takes a cell at most once in four cycles and is refilled
in the cycle of its take, or in the next cycle when the other writer takes in
the same cycle, so stores in consecutive cycles do not hold the writers back.

Only one cell is in reach when the free list holds at most one cell, and it
goes to the handle register. The buffer is then full but for its prefetch
registers. A writer that needs a cell waits while stores take each freed cell
as it arrives, which can last as long as a run of stores in consecutive
cycles. Such a run is at most 256 cycles long, because at most 64 verdicts of
each line are undecided and a line verifies at most one packet in four
cycles. Its line's store engine holds the store meanwhile, and the verdict
buffer keeps the beats.

When no free cell is in reach, the three registers share what they hold:

- A writer that waits for a cell takes the other writer's cell, or failing
  that the handle register's (donation).
- An empty handle register takes a writer's cell that is not taken in that
  cycle, writer A's first, when the writers' registers hold more cells than
  the writers still have to take for decided stores (reclaim). The reorder
  counts the cells still to be taken. A store's cells, less its handle, join
  the count when its list op arrives, and every cell that a writer takes
  leaves it.

The handle register therefore holds a cell in every cycle in which seq_arb's
count is at least one, from the second cycle after reset. Every cell is free,
held in a register or taken, and the count is the free cells reported so far
plus the held cells, less the cells promised to decided stores and not yet
taken. When the handle register is empty, it was empty or taken in the cycle
before and nothing filled it. No cell was in reach then, so neither bank held
a reported cell. It reclaimed nothing, so the writers' registers held no more
cells than were promised to them, or its own cell had gone to a waiting
writer, which had been promised that cell. In each case the count is zero or
less. A store decided in the cycle of a reclaim may need the reclaimed cell
for its writer, and the writer then gets a cell back by donation.

The reorder keeps its own count of the cells not yet reserved. It starts at
2048, loses the cells of every store as its list op arrives (``bfh_seq_arb``
gives them in the op, the figure it takes from its own count), and gains each
freed cell when it is reported to seq_arb. It is therefore seq_arb's count
plus the cells of the store decided in the cycle before. When it falls below
the low-water mark, the reorder asks ``bfh_seq_arb`` to declare the lowest gap
of the channel holding the most cells LOST. The compare is registered, so a
request is raised in the second cycle after the store op that takes the count
below the mark.

The request is a valid and ready handshake. Once raised it stays up until
``bfh_seq_arb`` takes it, even if frees have brought the count back above the
mark meanwhile. The sequencer must therefore take it within the wait of its
low-priority sources, or the declaration no longer matches the count. After
it is taken, the next request is raised no sooner than 1024 cycles later
(``ExhaustInterval``), and only if the count is then below the mark, which
gives the released data time to drain.

Drain
~~~~~

Drain items queue per channel, and every channel keeps its head, tail and the
class of its head item in flops, so the drain picks a channel without reading
a RAM. A run or discard run is recorded at its first cell's handle in the item
RAM (2048 entries), since no two live runs share a first cell. Markers take an
entry of the marker pool (256 entries, from a bump pointer and then a free
FIFO). Each item holds a link to the next item of its channel. A backlog of
runs therefore never runs out of items, however many runs it holds.

An item is short when it is a marker, or a run or discard run of at most four
cells (``ShortCells``), and long otherwise. ``bfh_seq_arb`` gives the cells of
every run in its list op, from the cells it keeps per gap entry for the
segment above the gap, above the highest gap, or of the single packet. Six
lanes read the items out, each with its own walk engine, cell queue and
deliver source:

- The short lane takes head items that are short, round robin over the
  channels, and reads each item to its end.
- The long lane keeps one active long item per channel in flops, with its read
  position (next packet, last packet, ticket). It switches channels at packet
  boundaries. A channel whose item has not yet read its first packet is fresh.
  When fresh channels and others wait, the lane alternates between the two
  groups, round robin within each, one packet per turn.
- Four lead lanes (``LeadLanes``) take only items that start straight from
  the list pipeline (below), one item each, and read the first packet of a
  run, or a marker. The rest of the run moves to its channel's slot in the
  long lane.

A channel's records are read in one lane at a time. An item starts only when
no record of its channel that another lane started is still undelivered,
which the drain counts per channel from the start of the record until
``drain_done``. A run that a lead lane starts counts as one record, which
the long lane ends. Discard runs output nothing and are not counted. Every
lane therefore delivers a channel's records in ticket order. The one
exception is a lead-lane record of a single packet or marker: once deliver
has taken its last beat, the channel's next item may start in the short or
long lane, which holds the channel's cells until deliver reports that
packet's end (below).

A released item whose channel has nothing queued and no undelivered record in
any lane starts straight from the list pipeline, in the first of these that
fits:

1. the lowest lead lane that is idle and holds no cell, when no item waits
   in the lead lanes' queue,
2. the short lane, when the item is short and that lane holds no cell and has
   no pop in flight,
3. the long lane, when it holds no cell and has no turn in flight, as a turn
   that starts at once,
4. the lead lanes' queue, in release order. The queue's head starts in the
   lowest lead lane that is idle and holds no cell.

Its first read goes out in the cycle of the release decision, in any slot,
and a marker leaves a cycle after its start. The queue holds one item per
channel (32), which is as many as can ever wait, because a channel with an
item there has an undelivered record. A discard run outputs nothing and takes
its long-lane slot as a fresh item instead. Items pushed onto the lists are
written a cycle later, and the drain pops no channel in the cycle it pushes
onto it, which keeps the release decision off the list updates. A channel with
a pop in flight is not popped again until its popped item has reached its
lane. Each lane's round-robin pick is registered as a candidate a cycle ahead
of its pop, together with the head item reference of the picked channel, and
checked against its request again when it pops. The item RAMs are therefore
read at an address taken from registers, and the search stays off the list
reads. The pick ignores pushes, and a candidate is held through a push onto
its channel, so a release chain that pushes every second cycle does not drop
it. A queued item that finds its lane idle therefore leaves the lists a cycle
after its request appears, or two cycles while its channel's release chain is
still pushing, and a backlog keeps a candidate ready for the lane.

When a lead lane has read the first packet of a run that goes on, the rest
takes its channel's long-lane slot with the next packet's handle, the run's
last handle and its ticket, and is not fresh. The slot is free then, because
no other item of the channel can start while the run's record is undelivered.
Only one lane has a read result in a cycle, so at most one rest is handed on a
cycle. The slot's turns may start once the lead lane has handed that packet's
last beat to deliver. The long lane then reads ahead but shows the turn's
cells to deliver only after deliver has reported the end of the lead lane's
packet (``drain_part``), so two sources never hold messages of one record at
once. The short lane holds a channel's cells the same way, for the next record
after a lead-lane record of one packet. Deliver reports the end of every
packet and marker that it takes from a lead lane, a zero-message packet
included, one report a cycle. The next packet then reaches deliver in the
cycle after that report when its cell is already waiting. A held cell keeps
the cells behind it in its lane waiting as well, until deliver has passed the
rest of one lead-lane packet.

A cell read returns its data, its cell link and, for a packet's first cell,
its descriptor and packet link to the lane that issued it. The lanes share the
drain's two slots in four. The first read of an item that starts straight
from the list pipeline goes first and may take a writer's slot, then the lead
lanes read, the lowest first, then the short lane, then the long lane. Two
slots in four carry eight beats in four cycles against the one beat a cycle
of the output, so a granted lane's two-cell queue stays ahead of its output.
A lead lane reads one packet and stops while its queue is full, so the lower
lead lanes take no more reads than their share of the output. A writer that
lost its slot to a first read is served first in the next drain slot that no
other first read takes, and each writer stages two cells, so the write is
only delayed.

A record that starts at once in the short or long lane sets ``lead`` in the
beats of its first packet, and deliver queues the first message of that packet
with the first messages (Deliver and ordering). A fresh record therefore never
waits for the turn of the short and long lanes, which falls due only after two
line messages. The packet's later messages wait for that turn as before, so a
marked packet puts no more than its first message ahead of another packet's.

A released item of a channel that has nothing in the drain therefore never
waits for a record of another channel in the lists, and at the output its first
message ranks with the first messages. It starts at once unless the four lead
lanes hold first packets of other channels that have not yet passed to
deliver, and the short and long lanes are busy as well. It then waits in the
queue until a lead lane has passed its packet on. Each packet in a lead lane
waits at deliver for the message in progress, for the first messages ready
before it and for its own channel's earlier records, such as the direct fill
that released it, and then sends all of its messages. The peer-fill target
does not allow that wait (Budgets). Five releases of idle channels while one
long line message holds the output are enough when each first packet has
several messages (design review, Q24).

Four lead lanes and the empty short and long lanes let six records of idle
channels start at once. When the long message that holds the output comes from
one of them, as in case f of ``release_overlap``, five more start at once and
the next one waits. A lead lane for every channel would remove the queue at
the cost of 28 more lanes. Each lead lane beyond the first adds a walk engine
with a two-cell queue (a queued cell holds 758 bits), a written-flag lookup
and a link bank lookup in the reorder, and a splitter and an age request at
deliver. The ``lead`` bit adds one flop per beat register on the paths from
the lanes to deliver's requests. The three added lanes cost 42,738 cells and
5,778 registers in the reorder and 22,715 cells and 5,657 registers in deliver
(``make synth-bfh_reorder`` and ``make synth-bfh_deliver``, against the same
runs on the design with one lead lane).

Only markers need room. ``bfh_seq_arb`` takes no new event while fewer than 104
marker entries are free (``MarkerReserve``). The follow-up steps of the events
already taken release at most one loss marker per gap entry (64) and one reset
marker per session reset in flight, which is at most one per channel (32), and
up to 8 more markers are decided between the pool count and the grant.

Deliver and ordering
--------------------

``bfh_deliver`` has a source for each release stream of each line (six), one
for each slot of each line's front stream (eight) and one for each drain lane
(``DrainLanes``: short, long and the four lead lanes). Each source splits
packets into messages, and every message starts on a beat boundary and ends
with ``tlast``. A splitter holds two beats of its source in a window, and a
beat that finds the window full waits in an input register, so the ready to
the source is a register. Its items leave through a two-entry skid buffer, so
its own select sees a registered ready and not the arbiter's grant. A
zero-message packet produces no beat.

A message is never interrupted: the arbiter switches sources only at message
boundaries. Between messages it grants in this order:

1. First messages. A line source's head is a first message when it is the
   first message of a packet, or the end of a packet without messages. The
   heads of the front stream slots and of the lead lanes are always first
   messages, and so is the first message of a packet of the short or long
   lane that carries ``lead`` (Drain). The turn of the short and long
   lanes joins them once it is due, which is when those lanes have let two
   line messages pass while one of them had a message that could go. First
   messages are granted in the order in which they became ready. Those that
   became ready in the same cycle go by source: line A stream 0 first, then
   the other line streams, the front stream slots, the lead lanes, the
   marked first messages of the short and long lanes and the due turn.
2. Later messages of line packets, round robin over the six release
   streams.
   Once they have let two first messages pass while one of them could go,
   their turn falls due and queues with the first messages, so a backlog of
   short packets cannot hold a long packet back.
3. The short and long lanes, when no line message can go.

A source goes only when its head carries its channel's next ticket, and one
that cannot go holds nothing back. The turn of the short and long lanes goes
to the short lane, unless the long lane has let two short-lane messages pass.
The end of a record that has no beat takes a turn like a message, so
``drain_done`` carries at most one record per cycle. A packet end of a lead
lane is reported as ``drain_part`` (Drain), and a packet of those lanes
without messages takes a turn for it as well.

Deliver checks the ticket of a slot's first beat in the cycle in which it is
offered, and refuses the beat when the ticket is not its channel's next
(``front_go`` low), so that the verdict buffer declines the delivery before
anything of it has left. A slot's packet ends with its first message, and
deliver reports the grant of its last beat as ``front_done`` for that slot,
registered. One source is granted a cycle, so there is at most one report a
cycle. A stream whose packet carries ``skip_first`` parses the lead-in as the
first message and sends none of it.

A first message of a line packet therefore waits for the message in progress
at the output and then only for what became ready before it: the first
messages of at most thirteen other packets, one per other release stream and
front stream slot, one message of each lead lane, one of each of the short and
long lanes (a marked first message or the due turn) and one message of the due
turn of later line messages, twenty in all. The later messages of other
packets never hold it. A packet that took a free stream meets nothing else,
because a stream counts as free only once its splitter is empty, and a pooled
packet that is led has its first message sent by a slot of its own. A later
message of a line packet waits for the message in progress, for two first
messages until its turn falls due and then for the first messages ready before
that, and for at most one later message of each other release stream. The
throughput mix has messages of at most two beats, so there a first message
waits at most 2 + 20 x 2 = 42 beats, all of them among the waits that the
latency target allows. A lead lane message, a marked first message and a due
turn wait at most for the message in progress and the twenty first messages
ready before them.

Order is kept per channel only. ``bfh_seq_arb`` gives every delivered record (a
direct packet, a released run or a marker) a ticket from the channel's counter
in decision order, and the arbiter starts a record only when its ticket is the
channel's next. A run keeps its ticket until its last beat, also while the
long lane reads other channels between its packets. When a record from either
lane ends, deliver reports ``drain_done``, so that ``bfh_seq_arb`` decrements
the channel's pending count and the drain releases the channel's lane. The
streams of a line never hold deliveries of one channel (Verdict buffer), so a
delivery that waits for its ticket holds only its own stream. A led
delivery's first message and the rest of it carry the same ticket, and the
rest reaches a stream only after ``front_done``.

A channel with a pending drain record never gets a direct delivery. An
in-order packet is stored and released alone, and so are the first packet of a
new session after a session reset and the first packet after a flush while
released records of the old session are still pending. A session-reset packet
is appended to the chain, behind the held packets, and released as its own
run right after the reset marker. When it cannot get its cells, it is dropped
like a lost copy and the session is not reset, so the next packet of the new
session resets it. The verdict buffer therefore never waits for its own
channel's drain.

Flow control
------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Point
     - Rule
   * - MAC to parser
     - ``tready`` only. The line B MAC FIFO absorbs the wait while a reply
       runs.
   * - Parser to AES, GHASH, verdict buffer
     - Beat credit per TEXT record, packet credit per START, returned by the
       verdict buffer as it frees space.
   * - Verdict buffer to seq_arb
     - valid/ready. A verdict leaves its port for a decision, at most one
       event per cycle over all sources, or for its line's park, which has an
       entry for each of the line's packet slots.
   * - seq_arb to verdict buffer, reorder, gap_mgr
     - valid only, always accepted. Dispositions of one line may arrive out of
       line order.
   * - seq_arb events to the drain
     - An event other than a follow-up waits while the marker room flag is
       clear. Follow-ups never wait. Runs need no room.
   * - Verdict buffer streams and drain lanes to deliver
     - valid/ready per source, output ``tready`` from the host.
   * - Verdict buffer store engine to reorder writer
     - valid/ready, stores in decision order.
   * - Deliver to verdict buffer streams
     - ``src_idle`` level per stream, for the stream assignment.
   * - Deliver to verdict buffer front stream slots
     - ``front_go`` per slot in the cycle a first beat is offered, from the
       ticket check. ``front_done`` per slot at the last beat of its message
       granted, valid only, one a cycle over all slots.
   * - Drain items to a lane
     - An item waits while its channel has an undelivered record in another
       lane. The long lane holds one item per channel. Each lead lane reads one
       packet or marker at a time, and their queue holds one item per channel.
   * - Long lane to deliver, rest of a run that a lead lane started
     - The turn's cells wait in the lane until deliver reports the end of the
       lead lane's packet.
   * - Deliver to drain and seq_arb
     - ``drain_done`` at each record end from a drain lane and ``drain_part``
       at each packet or marker end from a lead lane, valid only, at most
       one of each a cycle.
   * - gap_mgr to retx_if to request MAC
     - valid/ready, paced.

Deadlock freedom
----------------

Each verdict buffer gives a delivery to a stream and a store to its store
engine when the disposition arrives, and each engine releases its packets in
that order, which is decision order. Tickets follow decision order too. A
direct delivery is given only while its channel has no drain record pending,
so it waits only for older direct deliveries of its own channel, on either
line, and for the deliveries ahead of it on its stream, which are all older.
The oldest unfinished direct delivery therefore has nothing ahead of it on its
stream and holds its channel's next ticket, so direct deliveries always make
progress. A led delivery waits in the pool until its first message has left
its slot, and that message waits only for the output, because its ticket was
its channel's next when deliver took its first beat. Every slot therefore
finishes and frees, and the pool head moves on. Stores finish
without help from ``bfh_deliver``, because each already holds its space and
the store engine waits for nothing else. Drops need no engine. The argument
uses decision order only, so it holds while parked verdicts make a line's
dispositions arrive out of line order. Freeing in line order can keep a
finished packet's space behind an unfinished one, but the oldest packet needs
no more space to finish.

A parked verdict waits for its channel's release, for the end of the running
release or for a free gap entry. The running release always has its steps
granted, a deferred loss starts once it ends, and a verdict waiting for a gap
entry raises the eviction request. Parked verdicts therefore always reach
their decisions. A park never fills, because it has an entry for each packet
slot of its verdict buffer.

A drain item waits for three things, each of which makes progress:

- its channel's older direct deliveries, which progress as above,
- a cell that is not yet written, whose store was decided before the run was
  released and waits only for older stores on its store engine and, with at
  most one cell in the free list, for its writer's next cell, which stores
  can take first only for as long as a run of store decisions lasts,
- before it starts, a record of its channel in another lane, which that
  lane finishes because a started item waits only for the first two,
- for the rest of a run in the long lane, the end of the run's first packet
  in its lead lane, which waits only for the first two.

An item that has not started holds nothing, so within a lane the head item
holds the items behind it only while it waits for the first two. A long-lane
turn that waits for the lead lane holds the long lane's output, and the lead
lane's packet does not wait for the long lane. The drain's turn falls due
after two line messages and then waits at most for the message in progress and
the first messages ready before it, a lead lane's head and a marked first
message of the short or long lane wait only for those, and the long lane gets
the drain's turn after two short-lane messages. A queued item waits for a lead
lane, and every lead lane frees once deliver has taken its packet. The
pipeline model checks this argument at its sizes, with the short and long
lanes and one lead lane, the release streams and their pool, the store
engine, dispositions in any order, the park and the session-reset store path,
but with no front stream, no lead queue and one lead lane rather than four.
Those rest on the argument above and on the unit tests of the reorder and the
verdict buffer.

This rule is the reason why the session-reset packet and a resynchronising
packet after a flush are stored rather than delivered directly. A direct
delivery behind its own channel's drain records could hold up a verdict
buffer stream whose later packet another lane's head waits for, while the
drain records sit behind that head.

Key rotation
------------

Each channel has two slots, and the header's epoch selects the valid slot whose
epoch matches. A packet with no such slot fails and is counted as a key miss.
The host loads the next epoch into an empty slot and commits it, and the loader
fills the slot in the background. The slot committed last is the newer one.
When the first packet verifies on the newer slot, the grace timer of the other
slot starts, and at expiry that slot is emptied. Late replies under the old
epoch therefore decrypt during the grace window. A commit into a slot that is
not empty is refused, and so is a commit of the epoch that the other slot holds.
A retire command empties a slot, so that a wrong key can be replaced.

Only the older slot of a channel can be in grace, so the key store keeps one
timer per channel: a newer-slot bit, an armed bit set by the commit, a running
bit and a 32-bit expiry. The 32 expiries are compared with the time in parallel,
one compare per channel, so nothing is searched.

The verdict and the slot that a packet used meet inside the key store. Each
key read pushes the channel, the slot and the channel's commit generation into
an 8-entry queue per line path, and the GHASH verdicts of that path pop it in
the same order, because every key read belongs to one START record and every
START gets one verdict. A passing verdict on the armed newer slot of the same
generation starts the timer one cycle later, with the verdict's time plus
``GRACE`` as its expiry. The generation keeps a packet that read a slot before
a retire and a new commit of it from starting the new key's window. The line B
path carries the replies, so a reply starts the window in the same way. No
record from the verdict buffer or seq_arb is needed.

The expiry compare is registered, and the older slot is cleared in the next
cycle through the same path as a retire, so the last key read that still hits
is two cycles after the time input reaches the expiry.

Reset
-----

``rst_ni`` clears all control state. While it is asserted every ``tready``,
``awready``, ``wready`` and ``arready`` is low, and every port accepts a
transfer in the first cycle after reset. No RAM content is trusted after reset,
because all valid state sits in flops. Channels start disabled and synchronise
on the first verified line packet after the host enables them.

RAMs
----

.. list-table::
   :header-rows: 1
   :widths: 30 22 22 26

   * - Memory
     - Unit
     - Size
     - Ports
   * - Plaintext hold, two banks by beat parity
     - verdict_buf (x2)
     - 2 x 128 x 128
     - 1R1W each
   * - Descriptors, two copies
     - verdict_buf (x2)
     - 2 x 64 x 172
     - 1R1W each
   * - Key slots
     - key_store (one copy per line)
     - 64 x about 830
     - single port
   * - Cell data
     - reorder
     - 2048 x 512
     - single port
   * - Cell links, written flags, descriptors
     - reorder
     - 2048 entries
     - chosen by the reorder design
   * - Free cells, two banks
     - reorder allocator
     - 2 x 1024 x 11
     - 1R1W each
   * - Run items and their item links
     - reorder drain
     - 2048 x 25 and 2048 x 13
     - 1R1W each
   * - Marker pool and its item links
     - reorder drain
     - 256 x 142 and 256 x 13
     - 1R1W each
   * - Parked verdicts, one per packet slot
     - seq_arb (one per line)
     - 64 x 106
     - 1R1W
   * - Gap table, channel state, flow table
     - gap_mgr, seq_arb, csr
     - 64, 32 and 64 entries
     - flops

A line's key read never waits, because the loader writes both copies only in
cycles when neither line reads, and a line reads at most once every five
cycles. Every RAM is reached through ``bfh_ram_sp`` or ``bfh_ram_1r1w``.

The parser keeps the five cycles itself (``KeyReadGap``), because the format
alone does not. A whole encrypted frame is at least five beats, but a frame cut
in the beat of its clear header has its START in its last beat, and the next
header can follow four cycles later. That happens when a waiting reply follows
a cut line B frame, or when a backlog in the MAC FIFO follows a cut frame on
either line. The parser counts the cycles since its last START and holds the
next header beat until the gap is out, which costs one cycle after such a
frame. An assertion at the parser's key request output checks the spacing in
the unit and top-level tests, and the key store checks it again at its port.

Budgets
-------

Latency is counted in cycles after the last input beat, for a 128-byte frame
in order with an idle output. The target is at most 24 cycles, not counting
the wait for the messages already at the output when the packet's first
message is ready: the message in progress and the first messages ready before
it (Deliver and ordering). The idle path must stay at 21 or below. A packet
behind longer packets of other channels on its line takes a free release
stream, or has its first message sent by the front stream when the three
streams are taken, so the later messages of those packets add nothing. The
front stream sends a loaded packet's first beat one cycle later than a free
stream, which the 3 cycles left above the idle path cover. The wait of a
fifth led packet for a slot (Verdict buffer) is outside this budget.

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - Point reached
     - Cycle
   * - GHASH folded (last block at 2, length block at 3, three multiplier
       stages, fold)
     - 8
   * - E_K(J0) ready (AES depth, header ends in beat 3)
     - 13
   * - Verdict (XOR with E_K(J0), compare)
     - 15
   * - Event in seq_arb and decision made
     - 17
   * - First output beat (command, source select, realign, output register)
     - 21

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Budget
     - Figure
   * - Peer fill
     - The copy that fills a channel's lowest gap has its first output beat
       within 8 cycles of its verdict. A fill of a channel with nothing
       pending in the drain leaves directly like an in-order packet, and the
       run that it uncovers follows it through the drain. For a zero-message
       fill the limit applies to the first released packet or marker, counted
       from the later of the verdict and the write of that packet's first
       cell, which can still be on its way from a verdict buffer. That record
       starts in the cycle of the release decision (Drain) unless the four
       lead lanes and the empty short and long lanes are all taken. Its first
       read goes out in that cycle, taking a writer's slot if needed, to leave
       a cycle for a same-cycle line A event, and its first beat reaches
       deliver two cycles after the list op. There its first message ranks
       with the first messages, in a lead lane or marked with ``lead`` in the
       short or long lane. Its own channel's earlier records, the message in
       progress at the output and the first messages of other sources ready
       before it add their time, as the target allows. In the drain one wait
       remains that the target does not allow: a record that finds all six lanes taken
       waits in the lead lanes' queue until a lead lane has passed its packet
       to deliver, and that packet's later messages and its own channel's
       earlier records are part of the wait (design review, Q24). In the sequencing core a fill
       behind its channel's pending drain is stored, and its release step is
       offered in the cycle after its decision, from the follow-up register
       or, when another channel's release holds the slot, from the short
       register (One release at a time). Such a fill can wait, against the
       target, for the port verdicts granted ahead of its step (up to 48 cycles), or for the
       slot when the short register holds another channel's step, and a fill
       granted in a cycle behind a step of the running release starts that
       much later.
       With at most one cell left in the free list, a stored fill of more
       than one cell can also wait for its writer's second cell while
       stores take the freed cells first (Reorder buffer).
   * - Low-priority wait
     - A gap event, flush or exhaustion request is taken within A + 6E + 30
       cycles, 430 at the shipped size, counting cycles with the marker room
       flag set (Event arbitration). A loss declaration is then reported
       within 440 cycles when no other event of the gap table is ahead of it,
       and within 56,760 cycles with the 128 that can be. Its loss marker
       can come 566 cycles later when it waits for releases of other
       channels. A ripe low-priority source costs a verdict up to two
       cycles. A verdict of a free channel at a port is granted at most
       three cycles late otherwise. A verdict at a port and a parked head
       that the release slot is kept for wait at most 16 cycles in which
       they can be granted (``VerdictWait``), another parked verdict 32,
       and a short step 48.
   * - Retransmission
     - The request's first beat reaches the request MAC within 32 cycles of
       the wait timer expiring, given a free slot, the pacing interval elapsed
       and the MAC ready. gap_mgr registers the due flag, steps the entry,
       picks the pending request and offers it, 4 cycles. retx_if takes it
       into a slot, reads the range and starts the frame, whose first beat is
       valid 3 cycles after acceptance. The path takes 7 cycles from the first
       cycle in which the time reaches the deadline. Sixteen slots over a 40 us round trip carry 0.4 M
       requests a second against 4.2 Mpps of replies at 5 Gb/s, so that load
       needs ranges of at least 11 sequences on average or a shorter server
       delay. The throughput test's loss model states which.
   * - Throughput
     - Both lines at 25 Gb/s of back-to-back 128-byte frames (21.1 Mpps, 8
       beats each) with replies at 5 Gb/s on line B, which then runs at 70 %.
       The output has 15.8 beats per unique packet, so no-drop holds for at
       most 15 output beats per 128-byte packet. AES and GHASH always need
       fewer blocks than the frame has beats.
   * - Storage
     - 40 us of 128-byte frames at 25 Gb/s is 845 packets of one cell each.
       While such a backlog drains, the busy channel's new packets also pass
       through the reorder, and the buffer peaks near 1000 of its 2048 cells.
       The backlog is one drain item. Each new in-order packet of the busy
       channel is stored and released alone until the backlog has left, which
       takes 845 x B / 15.8 packet times for B output beats a packet. At the
       no-drop limit of 15 beats that is about 800 more one-cell packets, and
       the buffer peaks near 1,650 cells. The items of these runs sit at their
       handles and take no marker entry.
   * - Timing
     - At the slow corner a 32-bit add takes 1.1 ns, so about 2.5 ns of logic
       fits a stage. One AES round, one GF multiplier stage, one 64-bit compare
       or one 64-entry compare with its priority encoder fits a stage. Wider
       work is pipelined.

Protocol models
---------------

We checked the sequencing protocol with two Murphi models before its RTL was
written, and the pipeline model has since taken on the park, the release
streams, the lead lane and the short register. The models sit in ``model/``
and run with ``make model``, which generates each verifier with rumur,
compiles it with ``-O2 -mcx16`` and fails on any error, uncovered scenario or
cut-short run. CI does not run them.

``bfh_protocol.m`` models the messages between the units. Two lines carry two
channels with loss, authentication failure, duplication and any skew, and line
B is silent on channel 1. seq_arb, gap_mgr, retx_if, the server and the key
slots of one channel act one message at a time, in any interleaving. A request
takes its entry's range when it is issued, and its frame is built in a later
step, which reads the entry again by index and generation. The frame starts at
the entry's lowest open sequence and ends at its highest, or at the end of the
request when the entry was split since the request was issued. A read that
misses frees the slot without a frame. The server answers any subset of a frame
in any order, repeats, stays silent or answers after the range was declared
lost.

``bfh_pipeline.m`` models seq_arb, gap_mgr, the verdict buffers, the reorder
and deliver cycle by cycle. It has:

- per line, the packet slots of the verdict buffer, freed in line order, the
  port that shows the oldest verdict not yet taken, the store engine in
  decision order, the release streams with deliver's splitters, and the pool,
- the order of the two lines' verdicts by verification, and the park with its
  per-channel lists across both lines, the flags for a gap entry and for the
  release slot, and the count of heads that a flush discards,
- the follow-up steps of a release two cycles apart, with the channel busy in
  the cycle between, one release at a time, the queue of starters, deferred
  losses, and the hold of a channel's deadlines while it has parked verdicts,
- the short register, whose step is offered in the cycle after its starter's
  decision, as a follow-up step while the release slot is free for its
  channel and on the park's source otherwise, with the kept head and the
  candidate that has waited ahead of it there,
- the cell chains with written flags, the drain's per-channel item lists, its
  short lane, long-lane slots, lead lane and lead queue with the hand-off to
  the long lane, the marker room flag, the per-channel tickets, one session
  reset and one host flush.

The source order of the core is modelled as the architecture states it (Source
order), except that a low-priority source may be ripe in any cycle and the
park's candidate is the head that the release slot is kept for, or else the
lowest channel that can be decided.

Both models check that every channel's output is in order with no repeat and
no skipped sequence (a flush is the only allowed skip), that every gap entry and
cell has one owner, and that the system cannot stop short of delivering or
declaring lost every sequence that was seen. The protocol model checks this as
a liveness property and a stuck-state check. It also checks that a frame starts
at or above ``next`` on a sequence that is not held and lies inside its request,
and that a gap declared lost at its retry limit holds no sequence that no frame
asked for, unless one of its requests found no free slot, or was replaced or
evicted before its frame was built.

The pipeline model has a clock that always ticks, so it checks that every state
where only idle steps remain is the finished state. That is sufficient there
because every other step consumes an input, a decision, a write, an event or an
output. It also checks:

- that no two streams of a line hold deliveries of one channel, and that every
  store names an unwritten cell of its channel,
- that every parked packet is on its channel's list and every list entry names
  a parked packet of that channel,
- that the verdicts of a channel are decided in verification order, except
  those of a counter class (a ghost list per channel in verification order,
  independent of the park's lists),
- that no verdict of a counter class parks, and that a port's verdict that may
  be granted (a counter class, or first in verification order with its channel
  free) is granted within 16 such cycles (``VerdictWait``), not counting
  cycles taken by a ripe low-priority source, so no line waits for another
  channel's release,
- that only one release runs and that a loss step finds its lost gap at
  ``next``,
- that a short step is first offered in a cycle that is not a step of the
  running release, that it still waits when another channel's release ends
  only if a source other than that release's steps took one of its cycles,
  and that it is granted within 48 cycles in which it can be granted, not
  counting cycles taken by a ripe low-priority source.

Runs
~~~~

The figures below are from one run of ``make model`` with two threads per run,
on an 8-core machine shared with other jobs at a load average between 2 and
15. Times are the verifiers' own. With the compiles of the generated C, the target
took 12 minutes of wall time.

.. list-table::
   :header-rows: 1
   :widths: 18 42 14 12 14

   * - Run
     - Size
     - States
     - Time
     - Result
   * - protocol
     - channel 0 with sequences 0 to 3 on both lines, channel 1 with 0 to 1
       on line A only, 2 gap entries, 2 generations, 1 request slot, one
       request per gap and no retry, 1 server request, 1 reply in flight, no
       key rotation
     - 812,696
     - 84 s
     - no error
   * - protocol_keys
     - as protocol, with one retry, channel 0 at sequences 0 to 1 and rotating
       from epoch 0 to epoch 1 at sequence 1, up to three host key commands,
       the grace window with its armed bit, and late replies under either
       epoch
     - 1,030,564
     - 78 s
     - no error
   * - pipeline
     - channel 0 with sequences 0 to 2 on both lines, channel 1 with 0 to 1
       on line A only and a heartbeat at 1, 2 gap entries, 2 generations, 2
       cells, 2 packet slots and 2 release streams per line, a marker pool of
       4 entries with a reserve of 3, no host flush and no session reset
     - 365,427
     - 45 s
     - no error
   * - pipeline_reset
     - as pipeline, with channel 0 at sequences 0 to 1, one release stream per
       line, a marker pool of 2 entries with a reserve of 2, and one session
       reset of channel 0 on either line at any point
     - 538,991
     - 63 s
     - no error
   * - pipeline_park
     - as pipeline, with 3 cells, one release stream per line and one host
       flush of channel 0
     - 1,171,400
     - 182 s
     - no error
   * - pipeline_short
     - as pipeline_park, with no host flush, channel 1 at sequence 0 only and
       one session reset of channel 1 on line A at any point
     - 1,075,913
     - 125 s
     - no error

Every scenario that a run must reach was reached. In the protocol runs these
are table-full eviction, a split, a LOST event whose entry was freed or reused
before it was taken, a frame due for a split entry that keeps its request's
end, and a late reply under the previous epoch arriving within the grace window
and one arriving after its epoch expired. In the pipeline runs they are:

- a held heartbeat completed by its writer (S3), a drain waiting on an
  unwritten cell in the short lane and in the lead lane, and a discard run
  waiting on a decided store,
- two channels draining at once, a lane head waiting for a direct delivery of
  its channel, an item waiting for its channel's record in another lane, and
  the lead lane handing a run to the long lane,
- a LOST marker released, and the marker room flag clear,
- a verdict parked behind its channel's release, two verdicts of one channel
  parked, a parked head waiting for the release slot, a deferred loss
  release, a counter-class verdict at a port while its channel releases, and
  a flush that discards a parked verdict,
- both lines verified with no verdict taken, and dispositions out of line
  order,
- a delivery waiting in the pool, a delivery behind a busy splitter, two
  streams of a line holding two channels, and a delivery on another stream
  behind its channel's splitter,
- a session reset behind held packets, and a session-reset packet held behind
  its channel's drain while both verdict buffers are empty,
- a one-step release of channel 0 beside a release of channel 1, its short
  step offered as a follow-up step and on the park's source, a short step
  that waits past its first offer, and one whose channel's flush is still to
  come.

A store behind its pending drain no longer waits for the release slot, so the
parked head that waits for the slot is now reached by the session resets of
the reset and short runs, and no longer in the park run.

A d = 0 fill at the chain head during a drain (second review case S1) needs
gaps at 0 and 2 with 1 and 3 held, which the cut sizes cannot reach. An earlier
full size with one drain queue reached it, and the seq_arb unit test and the
top-level ``drain_fill`` test cover it.

What the models leave out
~~~~~~~~~~~~~~~~~~~~~~~~~

The protocol model leaves out:

- session reset, the hold-off, the window and stale distance (sequences never
  jump),
- synchronisation on the first packet (channels start synchronised at 0),
- reorder exhaustion and cell counts (held packets are unbounded there),
- timer values and pacing (every timer may fire at any time, which covers any
  setting), so a retry may replace a request whose frame is not yet built,
- the pending flag of a request that waits in the table, because a peer wait
  ends only when a slot is free, and the reply matching of a slot (a slot frees
  at any time after its frame),
- the key loader's timing and a key read that precedes its verdict (the key is
  looked up when the copy arrives, and the snapshot rule makes the two equal),
- key rotation together with the longer channel, which is why key rotation runs
  at the shorter size,
- the grace timer's value and the cycle of its start (the window may expire at
  any step after it started, which covers any ``GRACE`` including 0), and the
  generation check of a packet that read its slot before a retire and a new
  commit (a copy reads its key and gets its verdict in one step),
- the park and the source order of the core, which the pipeline model has.

The pipeline model leaves out:

- retransmission and retries (a gap waits, then may become due at any cycle),
- packets of more than one cell, beats, messages and the RAM slot schedule
  (a write lands after any number of cycles, a stream passes a whole packet to
  its splitter, and a lane reads a whole packet when it is written and its
  ticket is next),
- the front stream of the verdict buffers, preloading and ``parked_i``, and
  the registered class of a port's verdict (a verdict may be granted in its
  first cycle at the port),
- table-full eviction and reorder exhaustion. A store without a free cell is
  dropped like a lost copy. A verdict that needs a free gap entry parks with
  the flag set, but at the cut sizes each channel holds at most one gap, so the
  table never fills,
- authentication failures (a failed copy is a lost copy, as in the protocol
  model),
- modular ticket compare (tickets are kept relative to the channel's next, and
  the model asserts that no channel ever has more than eight outstanding),
- synchronisation and key epochs, as in the protocol model, and the session
  reset beyond one restart of channel 0 with one packet of the new session
  (later copies of the old session are hold-off drops),
- the drain's cell queues, deliver's windows and ``drain_part`` (an item is
  finished when its last cell is out, where the RTL counts it until
  ``drain_done``), and more than one item start a cycle,
- the round robins of the lanes and of deliver (any startable item may start,
  deliver tries any source that holds a record, a line's streams go lowest
  first and the long lane serves the lowest channel whose packet can go), the
  ages of the low-priority sources and the park's overdue turn,
- the lead queue, which needs a third channel: with two channels a channel
  whose item finds the lead lane taken always finds the short or long lane
  free,
- three of the drain's four lead lanes (the model has one),
- a one-step release that finds the short register taken, and a port's
  verdict that leaves the register to such a head. Channel 1 never starts a
  one-step release at the cut sizes, so only channel 0 uses the register, and
  the case needs a third channel,
- the short step that detaches up to the next gap, which a fill of the
  lowest gap behind the pending drain starts, and with it a detach that
  reaches a lost gap and a deferred start that waits for its channel's short
  step. These need a fourth sequence on channel 0 and a fourth cell, a size
  we did not run. The model has the rules, but no run reaches them,
- busy cycles after a decision other than a release step, so a short step
  never waits for its channel's busy flag. Without the park's overdue turn,
  port verdicts may pass a short step on the park's source more often than
  the core allows, and the 48-cycle bound is checked against that looser
  order,
- the pool and a busy splitter with a delivery of another channel behind it
  at two streams, which need a third packet slot. The run with two streams
  reaches the assignment to a channel's stream and to the lowest free stream,
  and the runs with one stream reach the pool and the busy splitter,
- the full size of the file's constants (sequences 0 to 3, 3 cells, 3
  streams), which runs far past five minutes.

Decisions
~~~~~~~~~

Writing the models forced these decisions, and the RTL and the specification
follow them:

- gap_mgr posts a LOST event at the retry limit. In the protocol model it sets
  the entry LOST itself, so a copy that hits the entry afterwards is dropped.
  In the pipeline model the decision of the event declares the entry lost, as
  in the core, so a fill decided before it wins and the event is dropped.
  LOST is final in both.
- A release continues through lost gaps. Its step that detaches the run up to
  the next gap is followed by that gap's loss step when the gap is lost, so a
  LOST entry never waits for a second event. A peer fill whose next gap is
  lost starts that loss step, or defers it while the release slot is taken.
- An expiry in the cycle in which seq_arb closes the entry is ignored.
- A split gives the upper part the state and retry count of the original and no
  request slot. The slot stays with the lower part, whose index and generation
  it names, and the upper part asks for a slot at its next retry. Until the
  lower part's frame is built, that frame keeps the end of the original
  request, so it covers the upper part too.
- A retry that finds no free slot still counts toward the retry limit, so every
  entry reaches LOST in bounded time.
- A copy that needs a new entry while the table is full waits at the head of
  its line in the protocol model. gap_mgr then posts EVICT for the lowest entry
  of the channel holding the most entries, and a tie may go either way. The
  evicted entry can be the one that the waiting copy would split, in which
  case the copy turns stale.
- A store that cannot get a cell is dropped like a lost copy.
- A d = 0 copy while the channel has a drain pending is inserted at the chain
  head and detached as a run in the release's next step, with the run that the
  closed gap uncovers. The channel's lowest gap has no insertion point outside
  a release.
- Every event other than a follow-up step or a deferred start waits while the
  marker room flag is clear. Runs need no room.
- A drain item starts only when no lane holds an unfinished record of its
  channel. The model takes an item as finished when its last cell is out, and
  the RTL counts it until ``drain_done``. A released item of a channel with
  nothing in the drain goes to the long lane only when no long item is active,
  which is how the model reads "holds no cell".
- The session-reset packet is stored and released after the reset marker. Its
  cell is taken at the decision and linked into the chain at the reset
  marker's step, which gives the chain the same order as appending it at once.
  With the packet delivered directly, an earlier version of the model found a
  deadlock after 11,668 states: the direct packet waits for its channel's
  drain items, which sit behind another channel's run in the short lane, and
  that run waits for a cell whose store is queued behind the reset packet in
  the same verdict buffer.
- A discard run takes no ticket and does not count as a pending drain, because
  deliver never sees it.
- A flush skips the output from the channel's next expected sequence to its
  highest accepted, with no marker. The specification must state this as the
  visible result of a flush.
- A flush, a gap event or a port verdict of a channel is not granted in the
  cycle between two of its release steps, because the channel is busy then. A
  counter-class verdict is granted whatever its channel is doing.
- A stream passes a delivery to its splitter once the splitter is empty, and
  the delivery is then finished on the stream. A delivery of the same channel
  that comes later takes a free stream or the pool, and the tickets keep the
  two in order.
- The slot committed last is the newer one. The first packet that verifies on
  it after its commit, on any line including R, starts the grace timer of the
  other slot, and a packet on the older slot starts nothing. Later packets on
  the newer slot start nothing either, so a window is never restarted.
- A retire of either slot ends a running grace window. After a retire of the
  newer slot the older one stays valid with no timer.
- A key commit is refused when the slot is not empty, and also when the other
  slot holds the same epoch (loading or valid).
- seq_arb updates channel state in the cycle of its decision, so an event in
  the next cycle sees it. This is the forwarding case of the architecture. A
  bubble design must give the same result and has to be checked against this
  model once the choice is made.

The architecture leaves these choices of the short register open, and the
model makes them as follows. We have not checked them against the RTL.

- The short step is offered in the cycle after its starter's decision. The
  model grants and decides in one cycle, so it offers the step two cycles
  after its starter's grant, as it does a follow-up step, and checks that
  this first offer never falls on a step of the running release.
- In that first cycle the source order, and not only a port verdict, can
  take the cycle from a step on the park's source: a ripe low-priority source,
  and a deferred start of another channel at the front of the queue when no
  release runs. The model follows the source order.
- A candidate that has waited is taken to be any candidate of the park while
  its source's previous grant was a short step. The short step needs no room
  flag, and the kept head and the candidate still do.
- A flush of the step's channel discards the step also while its starter is
  still in the decision stage.

Counterexamples and tests
~~~~~~~~~~~~~~~~~~~~~~~~~

The final models pass. The counterexamples below came from separate runs, each
with one rule of the design removed, which are not part of ``make model``. The
last four rows come from the current models, the others from earlier ones.
Each becomes a test. The key store tests of the two rows on key slots exist
and pass in ``make unit-key_store``. We did not check here whether the tests
named in the other rows hold the stimulus.

.. list-table::
   :header-rows: 1
   :widths: 16 30 30 24

   * - Rule removed (run)
     - Counterexample, turned into a stimulus
     - Expected outcome
     - Planned test
   * - Drain waits on the written flag (pipeline)
     - Line A loses s and delivers s + 1, which is stored above a new gap.
       Line B's copy of s reaches seq_arb in the next cycle, and line A's
       writer is held off.
     - s, then s + 1 with its own bytes. The drain waits for the write.
     - reorder unit test, top-level skew test (R3)
   * - Discard run waits on the written flag (pipeline)
     - A channel stores s above a gap, and the host flushes the channel
       before the store's write lands. Another channel then stores.
     - The flushed cell returns to the free list only after its write, and
       the other channel's data is intact. Nothing of the flushed chain is
       output.
     - top-level flush test (R4)
   * - d = 0 copy at the chain head (pipeline)
     - Gaps at 0 and 2 with 1 and 3 held. Gap 0 is declared lost, and its
       marker and the run {1} wait under output backpressure. Then 2 arrives.
     - LOSS 0, 1, 2, 3 in that order, each once.
     - top-level drain-fill test (S1)
   * - Writer completes a heartbeat cell (pipeline)
     - A channel carried by one line loses 0, holds heartbeat 1 above the gap,
       and is then flushed (or its gap is declared lost).
     - The heartbeat cell is written with no data and freed. No beat for 1,
       and the free cell count returns to full.
     - top-level held-heartbeat test (S3)
   * - LOST entry posts again when it becomes lowest (pipeline)
     - Gaps at 0 and 2 with 1 and 3 held. Gap 2 reaches its retry limit while
       gap 0 still waits, and its event is taken and changes nothing. Gap 0 is
       then declared lost (or filled by the peer).
     - LOSS 0 (or 0), 1, LOSS 2, 3, with no stall. The model without the
       second event stopped after 1.
     - seq_arb and gap_mgr unit test, cascade of LOST entries
   * - Commit refused when the other slot holds the epoch (protocol_keys)
     - Slot 0 holds epoch 0. The host commits epoch 0 into the empty slot 1.
     - The commit is refused with an error status, slot 1 stays empty, and
       packets under epoch 0 still verify with slot 0's key.
     - key_store unit test
   * - A retire ends the grace window (protocol_keys)
     - Slot 0 holds epoch 0. The host commits epoch 1 into slot 1, a line B
       copy under epoch 1 verifies and starts slot 0's window, and the host
       then retires slot 1. The run without the rule left slot 0 in grace with
       no newer slot, and its expiry would have left the channel with no key.
     - Slot 0 stays valid with no timer, and epoch 0 copies keep verifying.
     - key_store unit test (retire of the newer slot during the window)
   * - Port order by verification cycle (pipeline)
     - Line A verifies 0 and 2 of a channel, then line B verifies 1. Line A's
       0 is delivered, and the next port turn goes to line B.
     - Line A's 2 is decided first (stored above a gap at 1), then line B's 1
       fills the gap. The run without the rule decided line B's 1 ahead of
       line A's 2 after 138 states.
     - seq_arb unit test, decisions checked against the verification cycles
       (K10)
   * - A channel is busy between its release steps (pipeline_park)
     - Line A delivers 0 and stores 2 of channel 0 above a gap at 1. The gap
       is declared lost, its marker is released, and the host flushes channel
       0 in the cycle before the step that detaches 2.
     - The flush waits for the step. LOSS 1, then 2, and the flush finds an
       empty chain. The run without the rule flushed the chain under the
       running release, whose next step then found no cell to detach, after
       5,275 states.
     - seq_arb unit test, a flush raised in every cycle of a loss release
   * - The frame keeps the request's end after a split (protocol)
     - Line A loses 0 to 2 and holds 3. Line B's 0 fails, the peer wait ends
       and the request for 0 to 2 is issued. Line B's 1 then splits the gap
       into 0 and 2 before the frame is built.
     - The frame asks for 0 to 2, so 2 is asked for before its part reaches
       its limit. The run without the rule asked for 0 only and declared 2
       lost unasked, after 35,975 states.
     - retx_if unit test, trim phase with the frame of a split gap (L3)
   * - A short step is offered on the park's source while a release runs
       (pipeline_short)
     - Channel 0 delivers 0 and releases the run {1}. Channel 1 restarts, and
       its reset starts a release of two steps. In the cycle between them,
       channel 0's 2 is stored behind the pending run and its step takes the
       short register. The ports are idle.
     - The short step is granted in the cycle between the reset marker's step
       and the new packet's run. The run without the rule kept the step until
       the reset had ended, after 151,172 states.
     - seq_arb unit test, short phase (K12)

One more case came from the first draft of the pipeline model, whose gap timer
read an entry that seq_arb had closed in the same cycle. The matching test puts
a peer-wait expiry in the cycle in which the peer copy closes the entry, and
expects no request frame, no LOST event and a normal delivery.

With the generation compare removed from the earlier protocol model's event
handling, the run reached exactly the same 1,621,366 states before its time
limit cut the liveness phase short, so that run is neither a pass nor a
counterexample. At this size the channel and state checks already discard every
stale event, because gap_mgr sets an entry LOST before it posts the event and
posts only into an empty event register. We keep the generation, because an
event path deeper than one entry needs it, and the request slots name their
entry by it.

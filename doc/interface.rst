Balsam-FH interface specification
=================================

Balsam-FH receives the A and B copies of an encrypted multicast market-data feed
from two line MACs, decrypts and authenticates every packet with AES-GCM, keeps the
first verified copy of each sequence for each of 32 channels, fills gaps from the
peer line or from a retransmission server, and delivers every channel's messages
exactly once and in order on one 128-bit message stream. This note states what is
seen at the ports and registers. It is the reference for the testbench and the
transaction-level reference model.

Two builds share one port list. ``bfh_top_enc`` is the encrypted build.
``bfh_top_clear`` serves the venue's unencrypted feed, has no AES-GCM logic and no
key registers, and uses the clear header and no tag.

Ports
-----

All ports are synchronous to ``clk_i`` (333 MHz). ``rst_ni`` is asynchronous when
asserted and must be released synchronously to ``clk_i``.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - description
   * - ``clk_i``
     - in
     - 1
     - core clock
   * - ``rst_ni``
     - in
     - 1
     - reset, active low
   * - ``time_i``
     - in
     - 64
     - time input, free running, in the units of every timer register
   * - ``rx_a_tvalid_i``, ``rx_a_tready_o``
     - in, out
     - 1, 1
     - line A receive handshake
   * - ``rx_a_tdata_i``, ``rx_a_tkeep_i``
     - in
     - 128, 16
     - line A receive data and byte enables
   * - ``rx_a_tlast_i``
     - in
     - 1
     - last beat of a frame
   * - ``rx_a_tuser_i``
     - in
     - 1
     - MAC error (bad FCS or PHY error), valid on the last beat
   * - ``rx_b_*``
     - as line A
     -
     - line B receive
   * - ``rx_r_*``
     - as line A
     -
     - receive from the MAC facing the retransmission server (replies)
   * - ``tx_r_tvalid_o``, ``tx_r_tready_i``
     - out, in
     - 1, 1
     - request transmit handshake
   * - ``tx_r_tdata_o``, ``tx_r_tkeep_o``, ``tx_r_tlast_o``
     - out
     - 128, 16, 1
     - request frames
   * - ``msg_tvalid_o``, ``msg_tready_i``
     - out, in
     - 1, 1
     - message output handshake
   * - ``msg_tdata_o``, ``msg_tkeep_o``, ``msg_tlast_o``
     - out
     - 128, 16, 1
     - message bytes, ``tlast`` on the last beat of each message
   * - ``msg_tuser_o``
     - out
     - 153
     - sideband of the message, see Message output
   * - ``s_axil_aw*``, ``s_axil_w*``, ``s_axil_b*``, ``s_axil_ar*``, ``s_axil_r*``
     -
     - addr 16, data 32
     - AXI4-Lite slave (``awaddr``, ``awvalid``, ``awready``, ``wdata``, ``wstrb``,
       ``wvalid``, ``wready``, ``bresp``, ``bvalid``, ``bready``, ``araddr``,
       ``arvalid``, ``arready``, ``rdata``, ``rresp``, ``rvalid``, ``rready``, each
       with the ``_i`` or ``_o`` suffix of its direction)
   * - ``irq_o``
     - out
     - 1
     - level interrupt

Every AXI4-Stream port carries wire byte ``i`` of a beat in ``tdata[8*i+7:8*i]`` and
its enable in ``tkeep[i]``. Receive beats other than the last must have all 16 bytes
valid, and the last beat has its valid bytes at the bottom. The receive ports
accept frames without FCS. A frame may be paced with idle cycles at any point.

Wire format
-----------

A feed packet is an Ethernet II frame, with at most one 802.1Q tag, carrying IPv4
and UDP. Byte offsets below count from the first byte of the frame. ``V`` is 4 when
the frame has a VLAN tag and 0 otherwise.

.. list-table::
   :header-rows: 1

   * - offset
     - bytes
     - field
     - rule
   * - 0
     - 6
     - destination MAC
     - not checked
   * - 6
     - 6
     - source MAC
     - not checked
   * - 12
     - 4
     - 802.1Q tag (0x8100 and TCI), when present
     - the TCI is not checked
   * - 12 + V
     - 2
     - EtherType
     - must be 0x0800
   * - 14 + V
     - 20
     - IPv4 header
     - version 4, IHL 5, protocol 17, no fragment (MF 0 and offset 0), valid header
       checksum, total length = UDP length + 20
   * - 30 + V
     - 4
     - IPv4 destination
     - flow lookup, or the block's unicast address for a reply
   * - 34 + V
     - 8
     - UDP header
     - the destination port takes part in the flow lookup, the UDP checksum is not
       checked, the UDP length sets the end of the packet
   * - 42 + V
     - 16
     - clear header
     - see below
   * - 58 + V
     - N
     - text (ciphertext), N = UDP length - 40
     - N at most 1440
   * - 58 + V + N
     - 16
     - GCM tag
     -

Bytes after the end that the UDP length gives (Ethernet padding) are ignored.

The clear header is 16 bytes. Multi-byte fields are big-endian.

.. list-table::
   :header-rows: 1

   * - byte
     - field
     - rule
   * - 0
     - version
     - 0x01 in the encrypted build, 0x02 in the clear build
   * - 1
     - channel
     - 0 to 31, and equal to the channel of the matched flow
   * - 2
     - key epoch
     - selects the key slot; reserved (ignored) in the clear build
   * - 3
     - reserved
     - ignored
   * - 4 to 5
     - message count
     - number of messages in the text
   * - 6 to 7
     - reserved
     - ignored
   * - 8 to 15
     - sequence number
     - 64 bits, counts packets of the channel

Encryption follows AES-GCM with a 96-bit IV. The IV is the channel's 32-bit salt
followed by the 8-byte sequence number. J0 is the IV followed by the 32-bit value 1,
and text block ``k`` (from 0) is encrypted with counter block IV followed by
``k + 2``. The AAD is the 16-byte clear header. The key is the AES-128 or AES-256 key
of the slot that the epoch selects. The tag is the full 16 bytes.

In the clear build the text follows the header directly, N = UDP length - 24, and
there is no tag.

The plaintext is a run of messages. Each message is a 2-byte big-endian length from
1 to 1438 followed by that many body bytes. The messages must fill the text exactly
and their number must equal the header's message count. A packet with a message
count of zero and no text is a heartbeat. It carries a sequence number like any
other packet.

Flows and replies
~~~~~~~~~~~~~~~~~

A frame on line A or B belongs to a flow when its IPv4 destination and UDP
destination port equal those of a valid flow table entry. The entry gives the
channel. A frame on the reply port (and on line B) whose IPv4 destination and UDP
destination port equal the block's own unicast address and port (``LOCAL_IP`` and
``LOCAL_PORT``) is a reply. A reply is the original feed packet, byte for byte apart
from its Ethernet, IPv4 and UDP headers. Its channel comes from the clear header,
and it is tagged line R. Replies are merged into line B's path between frames, line
B first, so a reply waits while line B carries traffic, and a reply that has started
runs to its end.

A frame on the reply port that is not a reply is dropped and counted in line R's
``NOT_REPLY`` counter (see Receive checks). It never goes through the flow lookup
and is never taken as line B data, so a stray multicast frame on the server's link
cannot open a gap, win a sequence or reset a session. Every receive error of a
frame from the reply port counts on line R.

Request frame
~~~~~~~~~~~~~

A retransmission request is a 58-byte frame (62 with a VLAN tag) sent on the request
transmit port.

.. list-table::
   :header-rows: 1

   * - field
     - value
   * - destination MAC, source MAC
     - ``SERVER_MAC``, ``LOCAL_MAC``
   * - 802.1Q tag
     - 0x8100 and ``REQ_VLAN.tci`` when ``REQ_VLAN.enable`` is set
   * - IPv4
     - version 4, IHL 5, TOS 0, total length 44, identification 0, flags DF
       (0x4000), TTL 64, protocol 17, header checksum, source ``LOCAL_IP``,
       destination ``SERVER_IP``
   * - UDP
     - source port ``LOCAL_PORT``, destination port ``SERVER_PORT``, length 24,
       checksum 0
   * - payload byte 0
     - request version 0x01
   * - payload byte 1
     - channel
   * - payload bytes 2 to 3
     - count of sequences requested, big-endian
   * - payload bytes 4 to 7
     - zero
   * - payload bytes 8 to 15
     - first sequence requested, big-endian

The server answers with the requested packets as replies, in any order, possibly
only some of them.

Receive checks
--------------

The checks below run in this order. A frame that fails one is dropped whole and
counted in the per-line error counter named, and nothing of it reaches the
sequencing logic. Replies and every frame of the reply port are counted on line R.

.. list-table::
   :header-rows: 1

   * - check
     - outcome
     - counter
   * - MAC error flagged on the last beat of a frame that ends before its clear header
       is complete
     - dropped
     - ``MAC_ERROR``
   * - frame ends before the clear header is complete, without a MAC error
     - dropped
     - ``RUNT``
   * - EtherType, IPv4 version, IHL, protocol, fragment, or total length disagreeing
       with the UDP length
     - dropped
     - ``IP_FORMAT``
   * - IPv4 header checksum
     - dropped
     - ``CHECKSUM``
   * - UDP length below 24 in the clear build, so the clear header does not fit in
       the UDP payload
     - dropped
     - ``RUNT``
   * - frame of the reply port that is not a reply
     - dropped
     - ``NOT_REPLY``
   * - no matching flow, or channel byte unequal to the flow's channel, or a reply
       whose channel is 32 or more
     - dropped
     - ``NO_FLOW``
   * - channel disabled in ``CHAN_ENABLE``
     - dropped
     - ``DISABLED``
   * - header version
     - dropped
     - ``VERSION``
   * - text longer than 1440 bytes, or UDP length below 40 in the encrypted build
     - dropped
     - ``TOO_LONG``

A frame that meets more than one row counts only in the first.

A frame that passes these checks is announced to the decrypt path, also when it
ends in the beat that completes its clear header. If it then ends before the end
that its UDP length gives, it is counted ``TRUNCATED``. If its last beat carries a
MAC error, whether or not it ended early, it is counted ``MAC_ERROR`` instead of
``TRUNCATED``. Either way the packet fails authentication, counts in its channel's
``AUTH_FAIL`` and is handled as a lost copy.
The rule is the same on both builds. A MAC error therefore counts in ``AUTH_FAIL``
whenever its frame completed the clear header and passed the checks above, and only
in ``MAC_ERROR`` when the frame ended before its clear header was complete (first
row). While such a frame is padded out internally the port's ``tready`` stays low
for at most as many cycles as the frame had missing 16-byte blocks plus two, and the
following frames on that line are not affected. The bound holds while the output
backpressure does not reach the line. When the host holds ``msg_tready_i`` low long
enough for the line's buffering to fill, the port is held back for a cut frame as for
any other frame (Message output), and the bound counts only from the first cycle in
which the line's buffering has room for the frame's missing blocks again, which is
not visible at the ports.

Authentication
--------------

Every announced packet gets a verdict. It passes when the computed tag equals the
received tag, the frame was complete and free of MAC errors, and a valid key slot
of the packet's channel holds the header's epoch. A packet whose epoch matches no
valid slot is a key miss and fails. A failed packet never changes sequencing state,
its sequence number is never used, none of its bytes is delivered, and it is counted
in the channel's ``AUTH_FAIL`` counter (and in the line's ``KEY_MISS`` counter for a
key miss). In the clear build every complete packet without a MAC error passes.

Sequencing
----------

Each channel has a next expected sequence ``next`` (the lowest sequence not yet
delivered or declared lost) and a highest accepted sequence ``highest``. Verified
packets of a channel are classified one at a time, in the order of their
verdicts, which is the order of their verification on both lines. When a line A
and a line B verdict are verified in the same cycle, line A is classified first. A reply (line R) verdict is classified in line B's
order. Channels are classified independently, and a verdict never waits for one
of another channel.

While a channel's held data is being released (after a fill of its lowest gap, a
loss declaration of its lowest gap or a session reset), its later verdicts wait
for the release, except those that the table below drops as failed, stale, inside
a hold-off or a late reply. These are dropped at once and classified against the
channel's state at that time, also ahead of earlier verdicts of the channel that
wait. A copy can then count in ``STALE`` where a classification after the release
would have counted it only in ``DUPLICATE``, or would have found it outside the
stale distance and reset the session. None of these outcomes delivers, holds or
skips a sequence.

For a verified packet with sequence ``s``, ``d = s - next`` taken modulo 2^64 as a
signed number, ``W`` is ``WINDOW`` and ``Wb`` is ``STALE_DIST``.

.. list-table::
   :header-rows: 1

   * - case
     - outcome
   * - channel not synchronised, line A or B
     - delivered, the channel synchronises with ``next = s + 1`` and ``highest = s``
   * - channel not synchronised, line R
     - dropped as a late reply
   * - ``d = 0``
     - delivered. If it closes the lowest gap, the held packets up to the next gap are
       delivered after it, and ``next`` moves past them
   * - ``0 < d`` and ``s <= highest``, ``s`` inside an open gap
     - held in its place (a fill). The gap shrinks, splits or closes
   * - ``0 < d`` and ``s <= highest``, not inside an open gap
     - dropped as a duplicate (already held, or inside a gap declared lost)
   * - ``highest < s`` and ``d < W``, line A or B
     - held. When ``s > highest + 1`` the range ``highest + 1`` to ``s - 1`` becomes
       a new gap. ``highest = s``
   * - ``-Wb <= d < 0``
     - dropped as stale (already delivered)
   * - any other ``d``, line A or B, no hold-off active
     - session reset, see below
   * - any other case
     - dropped

A reply only ever fills an open gap. It never synchronises a channel, extends it
above ``highest``, opens a gap or resets a session. Drops of verified packets count
in the channel's ``DUPLICATE`` counter. A dropped reply counts in line R's
``LATE_REPLY`` counter and never in ``STALE``, and a stale drop of line A or B
counts in that line's ``STALE`` counter.

Exactly once and in order
~~~~~~~~~~~~~~~~~~~~~~~~~

For every channel the output carries each sequence at most once, and the records of
a channel (packets, loss markers and reset markers) leave in strictly increasing
sequence order within a session. Every sequence between synchronisation and
``highest`` is delivered or covered by exactly one loss marker. Channels are
independent, and records of different channels may interleave at message
boundaries in any order.

Release order across channels
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Released records (runs of held packets, loss markers and reset markers) leave
through a drain that keeps every channel's records in their own order and
serves the channels independently. A record is short when it is a marker or a
run of at most four 64-byte cells, and long otherwise. The drain reads records
in a short lane, a long lane and four lead lanes, which share the message
output at message boundaries.

* Short records are read round robin over the channels, one whole record per
  turn.
* Long records are read one packet per turn. A channel whose record has not
  yet had its first packet read is fresh. When fresh channels and others wait,
  the turns alternate between the two groups, round robin within each.
* A lead lane reads the first packet of a record released while its
  channel has no record waiting in the drain, one record at a time, and the
  record's later packets continue as a long record.
* A channel's records leave in order. A record starts only after the
  channel's records in the other lanes have left.
* At the output each line has three release streams, so up to three packets of
  one line can leave at once, interleaved at message boundaries. A packet that
  finds the three streams taken by packets of other channels has its first
  message sent by one of the four slots of the line's front stream, and its
  later messages follow on a release stream. The first message of a line
  packet goes ahead of the later messages of packets already leaving. The lead
  lanes' messages queue with the first messages, and so does the first
  message of a record that started at once in the short or long lane, and the
  turn of the short and long lanes once it falls due, after they have let two
  line messages pass. First messages leave in the order in which they are
  ready. Later messages of line packets go next, and their turn queues with
  the first messages once they have let two first messages pass. The short
  and long lanes take the output when no line message can go. Their turn goes
  to the short lane, unless the long lane has let two short-lane messages pass.

A record released while its channel has no record waiting in the drain starts
reading at once in a lead lane that holds nothing when no earlier record waits
for one, otherwise in the short lane when the record is short and that lane
holds nothing, otherwise in the long lane when that lane holds nothing, and
otherwise it waits for a lead lane, in release order. A record without output
(the discard run of a flush) waits as a fresh long record instead. A first read waits at most for the following,
where a packet is at most 23 cells and a four-cell record at most 84
messages:

.. list-table::
   :header-rows: 1

   * - record
     - first read waits for
   * - first record of a channel with nothing waiting in the drain, when the
       four lead lanes and the empty short and long lanes are taken
     - k + 1 lead-lane packets passed to the output, where k records wait
       for a lead lane ahead of it, counting the packets in the four lead
       lanes when it is queued. Each of those packets can wait at the output
       for its own channel's earlier records.
   * - short, waiting in the drain
     - the record being read in the short lane and one short record of each
       other channel ahead of it in the round robin
   * - long, waiting in the drain
     - the rest of the packet being read in the long lane, and for each fresh
       channel ahead of it in the round robin, one packet of that channel and
       one packet of a channel that is not fresh

Each record ahead can itself wait for a cell whose write is still in its
verdict buffer, or for an older record of its channel that leaves directly.
A long backlog of one channel therefore delays a new record of another channel
by at most the packets and records named above, and the backlog itself gets
every other long-lane turn while fresh records wait.

Gaps
~~~~

A new gap waits ``PEER_WAIT`` time units for the other line to fill it. When the line
that did not open the gap is stale for the channel, it does not wait. It then asks
for a retransmission of its whole remaining range, and repeats the request after
``RETRY_INTERVAL``, ``2 * RETRY_INTERVAL``, ``4 * RETRY_INTERVAL`` and so on, as long
as it has made fewer than ``RETRY_LIMIT`` requests. A request counts at its deadline,
whether or not a frame leaves for it (Retransmission requests). When the last interval ends,
or right after the peer wait when ``RETRY_LIMIT`` is 0, the gap is declared lost.
A gap keeps the ``PEER_WAIT`` and ``RETRY_INTERVAL`` values that it takes when it
opens, and every open gap reads ``RETRY_LIMIT`` at each of its deadlines.

A lost gap is reported in place. When it becomes the channel's lowest gap, a loss
marker for its range is delivered, followed by the held packets above it, and
``next`` moves past them. Each declared range counts once in ``LOST`` and sets the
channel's bit in ``LOST_STATUS``.

A fill inside a gap splits it. Both parts keep the gap's state, deadline and retry
count, and the part above the fill asks for its own range at its next deadline. A
request that the gap has made already covers both parts (Retransmission requests).

The bound for a gap with peer wait ``P``, interval ``I`` and limit ``L`` is
``P + I * (2^L - 1)`` time units from its opening to its loss declaration,
when its channel is not held (below). The declaration is then reported: it
counts in ``LOST``, sets ``LOST_STATUS`` and, when the gap is the channel's
lowest, queues its loss marker behind the channel's earlier records.

The gap table issues reports and evictions one at a time, and a declaration with
``n`` reports or evictions issued ahead of it is reported within ``(n + 1) * 440``
cycles. Reports are issued round robin over the 64 table entries, starting after
the entry whose report was issued last, and an eviction does not move that point.
An eviction is issued ahead of pending reports, but after an eviction a pending
report is issued before the next eviction. While a declaration waits, every other
entry therefore issues at most one report ahead of it, and at most one eviction
goes ahead of each of those reports and of its own. With the report or eviction
that was already issued when it was declared, ``n`` is at most 128. Every
declaration is reported within 129 * 440 = 56,760 cycles, however often other
gaps are declared lost or evicted meanwhile, and within 440 cycles when no report
or eviction is issued ahead of it. When the held data of another channel is being
released at the declaration, or waits to be, the loss marker of a lowest gap is
queued up to 566 cycles after its report, within 1,006 cycles when nothing is
issued ahead of it,
while the count and the status keep their figures.
These figures count only cycles in which fewer than 153 loss and reset markers
of all channels wait to leave the block. A gap also ends early when the table or
the reorder buffer runs out, as below.

A declaration is held while verified copies of the gap's channel wait in the
sequencing core for a release of that channel, because one of them may fill the
gap. The gap keeps its deadline and retry count, and it is declared in the first
cycle after the hold ends. The report figures above then count from that cycle.
A hold lasts at most 5,578 cycles (8E + 14C + 4,618, with E = 64 table entries
and C = 32 channels), counted like those figures, when one of the channel's
waiting copies starts a release. Each further copy that starts a release adds
at most 970 cycles (8E + 14C + 10), and there are at most 128 waiting copies.
Retries, fills, splits,
evictions, the ends on a full table or reorder buffer and the reports of gaps
already declared are not held.

Every gap counts once in ``GAP_OPEN``. A copy at ``d = 0`` inside the lowest gap is
a fill. A fill from line A or B counts in ``FILL_PEER`` and a fill from a reply in
``FILL_RETX``. Each accepted packet counts in ``WIN_A``, ``WIN_B`` or ``WIN_R`` by
its line.

Session reset and hold-off
~~~~~~~~~~~~~~~~~~~~~~~~~~

A session reset ends the channel's current session. Every open gap is declared
lost, and the held packets are delivered in order with their loss markers in place.
A reset marker then follows, carrying the new sequence and the old ``next``, which
is the old ``highest`` + 1, and then the new packet. The channel continues with
``next = s + 1`` and ``highest = s``, and counts the reset in the line's ``RESET``
counter.

The new packet is held in the reorder buffer and released right after the reset
marker, like every later packet of the channel until the released data has
left. Its line therefore never waits for the channel's backlog. A reset packet
that cannot get its cells is dropped and counted in ``REORDER_FULL``, and the
session is not reset. The next packet of the new session then resets it, and
the reset marker carries that packet's sequence.

For ``HOLDOFF`` time units after a reset, a line A or B packet whose sequence lies
in the old window, from ``Wb`` below the reset marker's old ``next`` to ``W - 1``
above it, is dropped as stale.
This check comes before the classification above. It keeps the lagging line's
copies of the old session from resetting the session again. Restarts closer to the
old sequence than ``W + Wb`` cannot be told from old copies during the hold-off.

Flush
~~~~~

Writing a channel number to ``CHAN_FLUSH`` discards everything the channel holds,
frees its gaps and makes the channel unsynchronised. No marker covers the skipped
sequences. Packets of
the channel already decided for direct delivery before the flush, and records
released before it, are still delivered. Verified packets of the channel that
wait for a release when the flush is taken are discarded with the held data,
without a counter. The next verified line A or B packet
synchronises the channel again. While records released before the flush are
still to leave, that packet is held in the reorder buffer and released after
them, and if it cannot get its cells it is dropped, counted in
``REORDER_FULL``, and the channel stays unsynchronised.
A flush ends the exactly-once guarantee of the session before it, so a late copy of
a sequence delivered before the flush can synchronise the channel and be delivered
again.

Resources
~~~~~~~~~

The gap table has 64 entries shared by all channels. When a new gap finds it full,
the lowest gap of the channel holding the most entries is declared lost at once,
and the new gap takes an entry once that gap is released. The eviction waits for
the report or eviction already issued, or, in the 5 cycles after an earlier
eviction, for one report, so the new gap takes an entry within 2 * 440 + 5 = 885
cycles (Gaps). Each eviction counts in ``GAP_FULL``.

The reorder buffer holds 2048 cells of 64 bytes. A held packet takes one cell per
64 bytes of text, and a heartbeat takes one cell. A packet that cannot get its cells
is dropped and counted in ``REORDER_FULL`` only, and its sequence is then missing
like a lost copy. When the cells not yet promised to stored packets (the free cells
less those of packets decided for storage and not yet written) fall below
``LOW_WATER``, the lowest gap of the channel holding the most cells above its
gaps (released cells not counted) is declared lost, which releases that
channel's held data.

Retransmission requests
~~~~~~~~~~~~~~~~~~~~~~~

Up to 16 requests are outstanding, each in a request slot. A gap holds at most one
slot. Its next request takes that slot over when it is made, with its own range,
the slot's ``REPLY_TIMEOUT`` restarts from the new frame, and the replaced request
counts in no counter when it is replaced. A gap whose wait has ended while every
request slot is busy waits for a slot, counted once per wait in ``SLOTS_FULL``.
Waiting gaps queue for the slots one at a time, and a wait is counted when its gap
reaches the head of that queue and finds every slot busy. A request leaves when the
first beat of its frame is taken on the request port, and requests leave at least
``REQ_PACING`` time units apart.

A gap's request falls due at its deadline and is made when it reaches the head of
the queue for the slots, 3 cycles after the deadline when no other request
waits. It carries the gap's range at that moment. The range is read again when
the frame is built, 2 cycles before the frame's first beat is offered (``tvalid``
rises). The frame starts at the gap's lowest open sequence at that
moment. It ends at the gap's highest open sequence, or at the end of the
request's range when a fill inside the gap has split it since the request was
made, so that the part above the fill is asked for in the same frame. Sequences
filled while the request waited for a slot, for the pacing interval or behind
other requests are therefore not asked for, apart from those inside a split
range. A sequence whose copy has left the output before the first beat is
offered is never asked for.

When the gap splits after its deadline but before its request is made, each part
makes a request for its own range. A split after the frame is built leaves the
part above the fill to ask at its next deadline (Gaps).

A request whose gap has been filled completely, flushed or declared lost when its
range is read sends no frame and is not counted in ``REQ_SENT``. Its slot frees
as it does when the gap closes.

A slot's range is the range of its request until the frame is built, and the
range of the frame from then on. A slot frees when its whole range has been
answered, when its gap is filled, closed or declared lost, or ``REPLY_TIMEOUT``
after its frame left.

Message output
--------------

Each record of a channel leaves as one or more messages on the message port.
A message is never interrupted: no beat of another message leaves between its
first and its last beat, except that a reset abandons the message in progress.
Records interleave only at message boundaries (see Release order across
channels).

* A data packet leaves as its messages in order. Each message starts on a new beat,
  carries only its body bytes (the length prefix is removed) with ``tkeep`` set for
  them, and ends with ``tlast``. Every beat but the last of a message is full, and
  the last one holds its bytes at the bottom. A packet without messages produces no beat.
* A loss marker or a reset marker is one beat with ``tkeep`` all ones and ``tlast``.
  ``tdata[63:0]`` holds the first lost sequence (loss) or the new sequence (reset),
  and ``tdata[127:64]`` the last lost sequence (loss) or the old ``next`` (reset).

A data packet whose plaintext breaks the message framing (a length of zero, a
message running past the text, bytes left over, or a count that disagrees with the
messages) is delivered up to the last complete message that lies within both the
text and the header's count. The rest is discarded and counted in the line's
``FRAMING`` counter.

``msg_tuser_o`` is packed as below, most significant field first (bit 152 down to 0).

.. list-table::
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - 152:151
     - kind
     - 0 data, 1 loss marker, 2 reset marker
   * - 150:149
     - line
     - line of the winning copy: 0 A, 1 B, 2 R (markers: 0)
   * - 148:144
     - channel
     -
   * - 143:80
     - sequence
     - the packet's sequence (markers: as ``tdata[63:0]``)
   * - 79:64
     - message index
     - 0 for the first message of a packet (markers: 0)
   * - 63:0
     - arrival time
     - ``time_i`` in the cycle the winning copy's first beat was accepted (markers: 0)

``msg_tuser_o`` is constant over the beats of a message. The output follows
``msg_tready_i``, and backpressure holds the block's inputs back through their
``tready`` without loss.

Keys
----

Each channel has two key slots. A slot holds an AES-128 or AES-256 key, the salt, an
epoch number and a valid bit. A packet uses the valid slot whose epoch equals its
header's epoch, and the key is read once per packet, so a packet always uses one
consistent key. The key is read when the parser takes the input beat that completes
the clear header, which is within 8 cycles of that beat's acceptance while the port
is not held back, and a packet keeps that snapshot to its verdict. While the
parser holds the port back the read waits with it, so no bound is given then. A
line reads at most one key every five cycles, and line B counts its replies in
that. Only a frame that ends in the beat of its clear header (a cut frame) brings
the next header closer, and the next header beat then waits at the parser for the
rest of the five cycles.

To load a key, the host writes ``KEY_WORD0`` to ``KEY_WORD7``, ``KEY_SALT`` and
``KEY_CTRL`` and then writes 1 (commit) to ``KEY_CMD``. The commit is refused with
SLVERR when the target slot is valid, when the channel's other slot is valid with the
same epoch, or when a load is in progress. Any other ``KEY_CMD`` value is refused the
same way. An accepted commit
loads the slot in the background, and the slot becomes valid when ``KEY_STATUS.busy``
clears (within 200 cycles). Writing 2 (retire) to ``KEY_CMD`` invalidates the slot
that ``KEY_CTRL`` names at once. Packets that already read the key finish with it.
Packets that read it later are key misses. A wrong or unused key is replaced by a
retire followed by a commit.

Rotation and the grace window
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The host rotates a channel by committing the next epoch into its free slot before
the publisher switches. The slot of the last accepted commit is the channel's newer
slot, and the other slot is the older one. Both decrypt their own epochs while the
publisher switches over.

The first packet that verifies under the newer slot after its commit starts the
grace window of the older slot, when the older slot is valid. The packet may come
from line A, line B or the server (line R), and it starts the window even when the
sequencing logic then drops it as a duplicate. The window starts when that packet's
verdict is made, which is at most 24 cycles after its last input beat is accepted.
A packet that verifies under the older slot starts nothing, and a failed packet
starts nothing.

The window lasts ``GRACE`` time units. It ends when the low 32 bits of ``time_i``
reach the start time plus ``GRACE`` (modulo 2^32), judged as the other timers, and
the older slot is invalid for key reads at most 4 cycles later. The expiry
invalidates the older slot exactly as a retire does. A packet that read its key
before the expiry finishes with it and decrypts normally. A packet that reads its key
later is a key miss. ``GRACE`` must be below 2^31. With ``GRACE`` set to 0 the older
slot is invalidated within 4 cycles of the verdict that starts the window. A write to
``GRACE`` applies to windows that start after it.

While the window runs, ``KEY_SLOTc`` shows the older slot's grace bit, and
``KEY_GRACEc`` holds the expiry time. When the window ends, the grace bit clears
and ``KEY_GRACEc`` reads 0 in the same cycle in which the older slot becomes invalid
(at the expiry) or the retire takes effect. An invalid slot shows the epoch that it
last held, or 0 after reset.

.. list-table:: Key rotation cases
   :header-rows: 1

   * - case
     - outcome
   * - a packet under the older epoch during the window, from line A, line B or the
       server
     - decrypts normally and is sequenced like any other packet
   * - a packet under the older epoch whose key is read after the expiry
     - key miss. It fails authentication and counts in the channel's ``AUTH_FAIL``
       and its line's ``KEY_MISS`` (line R for a reply). Its sequence is missing like
       a lost copy, so the gap waits for the peer and then proceeds to
       retransmission, retry or loss as in Gaps
   * - a commit into the older slot while its window runs
     - refused with SLVERR, because the slot is valid
   * - a retire of the older slot while its window runs
     - the slot is invalid at once and the window ends. A commit into the slot is
       then accepted and makes it the newer slot
   * - a retire of the newer slot while the window runs
     - the newer slot is invalid at once and the window stops. The older slot stays
       valid with no timer, as the channel's only key, until a commit into the
       empty slot starts the next rotation
   * - a second rotation before the first window ended
     - the commit is refused, because both slots are valid. The host either waits
       for the expiry or retires the older slot, and then commits the next epoch
       into the freed slot
   * - a newer epoch that never verifies (wrong key, or a publisher that has not
       switched)
     - the window never starts and both slots stay valid. A retire of the newer
       slot and a commit of the right key recover, and the first packet that
       verifies under the new commit starts the window
   * - the first commit of a channel, or a rotation while the other slot is empty
     - no window starts, because there is no older key
   * - rotation from AES-128 to AES-256 and back
     - each slot keeps its own key size, so packets of both epochs decrypt during
       the window, each under its own key size
   * - ``GRACE`` of 0
     - the older slot is invalidated within 4 cycles of the starting verdict, and
       packets that read it before then decrypt
   * - reset during the window
     - every slot and window is cleared, and the host loads the keys again

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - case
     - outcome
   * - the same sequence verified on lines A and B in one cycle
     - line A's copy wins, line B's is a duplicate, also while both wait for a
       release of their channel
   * - the same sequence on lines A and B, one copy failing while the other waits
       for a release of its channel
     - the failing copy is counted at once, and the waiting copy wins when the
       release has ended
   * - a verified packet that waits for a release of its channel, and a session
       reset of that channel on the other line
     - they are classified in the order in which they reached the sequencing core.
       Packets classified after the reset meet the new session and its hold-off
   * - a write to ``CHAN_FLUSH`` while packets of that channel wait for a release
     - the waiting packets are discarded with the held data (Flush)
   * - a write to ``CHAN_FLUSH`` while a packet of that channel that was accepted
       and stored behind the channel's earlier records waits for its release
     - the order is free: the packet is released and delivered before the flush,
       or the flush discards it with the held data and it stays counted
   * - a write to ``CHAN_FLUSH`` after a loss declaration of the channel's lowest gap
       whose marker is not yet queued (Gaps)
     - the loss stays counted in ``LOST`` and ``LOST_STATUS``, and the flush discards
       the marker with the held data
   * - a commit or retire of a slot while packets read it
     - a packet uses the slot as it was when its key was read (at its clear header)
   * - a grace expiry while a packet reads the older slot's key
     - the packet that reads in the expiry cycle still gets the key, and later reads
       are key misses
   * - a commit into the older slot in the cycle its window expires
     - refused, because the commit sees the slot still valid. The host retries after
       ``KEY_SLOTc`` shows the slot empty
   * - the first verify under the newer slot in the cycle of a retire of the older
       slot
     - the retire wins and no window starts
   * - packets under the newer slot verified on both line paths in one cycle
     - one window starts
   * - a flush while stores of that channel are in flight
     - the stores complete into discarded cells, nothing of them is delivered, and no
       other channel's data is affected
   * - an AXI4-Lite write and a read of one register in one cycle
     - the read returns the value before the write
   * - a counter read while it increments
     - reading the low word latches the high word, so the two reads form one value of
       the counter, before or after the increment
   * - a gap's timer expiry in the cycle a fill closes the gap
     - the fill wins, and no request, retry or loss follows for that gap
   * - a reply for a range already declared lost
     - dropped, counted in ``DUPLICATE`` and line R's ``LATE_REPLY``
   * - a write to ``CHAN_FLUSH`` and a verified packet of that channel in one cycle
     - the order is free, both outcomes keep the exactly-once rule
   * - a write to ``CHAN_FLUSH`` and a loss declaration of a gap of that channel in
       one cycle
     - the order is free: the loss counts in ``LOST``, sets ``LOST_STATUS`` and its
       marker is delivered before the flush, or the flush frees the gap and none of
       these follows
   * - a write to ``PEER_WAIT`` or ``RETRY_INTERVAL`` while a gap opens
     - the order is free: the gap takes the old or the new value of each register.
       Gaps that open later take the new value, and open gaps keep theirs
   * - a write to ``RETRY_LIMIT`` while gaps are open
     - the new limit applies at once to every open gap. A gap that has already made
       as many requests as the new limit is declared lost at its next deadline
       instead of asking again
   * - a fill, flush or loss declaration of a gap in the 4 cycles before the first
       beat of its request's frame is offered
     - the order is free: the frame's range may or may not reflect it, and a
       frame that leaves counts in ``REQ_SENT``

Registers
---------

Registers are 32 bits, little-endian on the AXI4-Lite bus. Writes honour ``wstrb``.
Bits not named in a register read as zero and ignore writes.
An access to an unmapped address, a write to a read-only register and a refused
command answer SLVERR. Reads of write-only registers return 0. Time values are in
``time_i`` units, and the gap timers compare the low 32 bits of ``time_i``. Timers
may be judged against the time of the previous cycle, so a limit can act up to one
cycle's worth of time early.

.. list-table::
   :header-rows: 1

   * - address
     - name
     - access
     - reset
     - fields
   * - 0x0000
     - ``ID``
     - RO
     - 0x42464801
     - block identifier and version
   * - 0x000C
     - ``IRQ_STATUS``
     - RO
     - 0
     - bit 0 any ``LOST_STATUS`` bit, bit 1 any ``STALE_A`` or ``STALE_B`` bit
   * - 0x0010
     - ``IRQ_ENABLE``
     - RW
     - 0
     - bit 0 gap lost, bit 1 line stale
   * - 0x0014
     - ``CHAN_ENABLE``
     - RW
     - 0
     - bit per channel. A disabled channel keeps its sequencing state, and its gaps
       go on as in Gaps
   * - 0x0018
     - ``CHAN_FLUSH``
     - WO
     -
     - bits 4:0 channel to flush
   * - 0x001C
     - ``LOST_STATUS``
     - W1C
     - 0
     - bit per channel, set when a gap of the channel is declared lost
   * - 0x0020
     - ``STALE_A``
     - W1C
     - 0
     - bit per channel, set when line A becomes stale for the channel
   * - 0x0024
     - ``STALE_B``
     - W1C
     - 0
     - bit per channel, set when line B becomes stale for the channel
   * - 0x0040
     - ``WINDOW``
     - RW
     - 4096
     - W, bits 15:0, at most 32768
   * - 0x0044
     - ``STALE_DIST``
     - RW
     - 4096
     - Wb, bits 15:0
   * - 0x0048
     - ``PEER_WAIT``
     - RW
     - 1000
     - peer wait
   * - 0x004C
     - ``RETRY_INTERVAL``
     - RW
     - 4000
     - first retry interval
   * - 0x0050
     - ``RETRY_LIMIT``
     - RW
     - 3
     - bits 3:0, requests per gap
   * - 0x0054
     - ``REQ_PACING``
     - RW
     - 100
     - minimum time between request frames
   * - 0x0058
     - ``REPLY_TIMEOUT``
     - RW
     - 20000
     - request slot lifetime
   * - 0x005C
     - ``STALE_TIMEOUT``
     - RW
     - 1000000
     - line-stale timeout
   * - 0x0060
     - ``GRACE``
     - RW
     - 100000
     - key grace window, below 2^31, see Keys
   * - 0x0064
     - ``HOLDOFF``
     - RW
     - 1000
     - session-reset hold-off
   * - 0x0068
     - ``LOW_WATER``
     - RW
     - 64
     - bits 11:0, cells not yet promised to a stored packet below which the fullest channel gives up a gap (Resources)
   * - 0x0080
     - ``LOCAL_MAC_HI``
     - RW
     - 0
     - bits 15:0 MAC bytes 0 and 1 (byte 0 in bits 15:8)
   * - 0x0084
     - ``LOCAL_MAC_LO``
     - RW
     - 0
     - MAC bytes 2 to 5 (byte 2 in bits 31:24)
   * - 0x0088
     - ``LOCAL_IP``
     - RW
     - 0
     - IPv4 address, first octet in bits 31:24
   * - 0x008C
     - ``LOCAL_PORT``
     - RW
     - 0
     - bits 15:0
   * - 0x0090
     - ``SERVER_MAC_HI``
     - RW
     - 0
     - as ``LOCAL_MAC_HI``
   * - 0x0094
     - ``SERVER_MAC_LO``
     - RW
     - 0
     - as ``LOCAL_MAC_LO``
   * - 0x0098
     - ``SERVER_IP``
     - RW
     - 0
     - as ``LOCAL_IP``
   * - 0x009C
     - ``SERVER_PORT``
     - RW
     - 0
     - bits 15:0
   * - 0x00A0
     - ``REQ_VLAN``
     - RW
     - 0
     - bit 16 enable, bits 15:0 TCI
   * - 0x0100 + 4k
     - ``KEY_WORDk`` (k = 0 to 7)
     - WO
     -
     - key bytes 4k to 4k+3, byte 4k in bits 31:24. AES-128 uses words 0 to 3
   * - 0x0120
     - ``KEY_SALT``
     - WO
     -
     - salt, IV byte 0 in bits 31:24
   * - 0x0124
     - ``KEY_CTRL``
     - RW
     - 0
     - bits 4:0 channel, bit 8 slot, bits 23:16 epoch, bit 24 AES-256
   * - 0x0128
     - ``KEY_CMD``
     - WO
     -
     - 1 commit, 2 retire
   * - 0x012C
     - ``KEY_STATUS``
     - RO
     - 0
     - bit 0 busy, bit 1 last command refused
   * - 0x0140 + 4c
     - ``KEY_SLOTc`` (c = 0 to 31)
     - RO
     - 0
     - bit 0 slot 0 valid, bit 1 slot 0 in grace, bits 15:8 slot 0 epoch, bit 16
       slot 1 valid, bit 17 slot 1 in grace, bits 31:24 slot 1 epoch
   * - 0x0200 + 16e
     - ``FLOW_GROUPe`` (e = 0 to 63)
     - RW
     - 0
     - IPv4 destination, first octet in bits 31:24
   * - 0x0204 + 16e
     - ``FLOW_PORTe``
     - RW
     - 0
     - bits 15:0 UDP destination port
   * - 0x0208 + 16e
     - ``FLOW_CHANe``
     - RW
     - 0
     - bits 4:0 channel, bit 31 valid
   * - 0x0600 + 4c
     - ``KEY_GRACEc`` (c = 0 to 31)
     - RO
     - 0
     - expiry of the channel's running grace window (low 32 bits of ``time_i``),
       0 when no window runs
   * - 0x0800 + 0x80l + 4k
     - ``LINE_ERRl_k``
     - RO
     - 0
     - 32-bit per-line error counter k of line l (0 A, 1 B, 2 R)
   * - 0x0938
     - ``LINE_ERR2_14``
     - RO
     - 0
     - ``NOT_REPLY``, frames of the reply port that are not replies. Index 14 of
       lines A and B (0x0838 and 0x08B8) reads as zero
   * - 0x0A00 + 8k
     - ``GLOBAL_k``
     - RO
     - 0
     - 48-bit global counter k, low word then high word (bits 15:0)
   * - 0x1000 + 0x80c + 8k
     - ``CHAN_c_k``
     - RO
     - 0
     - 48-bit counter k of channel c, low word then high word (bits 15:0)

Reads of the low word of a 48-bit counter latch its upper 16 bits, which the next
read of the high word of the same counter returns. A high-word read that does not
follow a low-word read of the same counter returns the current upper bits. All counters wrap and are cleared only by reset. In
the clear build the key registers are unmapped.

The per-channel counters, ``GAP_FULL`` and ``REORDER_FULL`` count an event
within three cycles of the decision that causes it: the classification of a
packet, the report of a declaration, an eviction, or the drop of a packet that
cannot get its cells. A read whose address is taken after that returns the new
value.

.. list-table:: Counter indices
   :header-rows: 1

   * - k
     - per channel (``CHAN_c_k``)
     - per line (``LINE_ERRl_k``)
     - global (``GLOBAL_k``)
   * - 0
     - ``WIN_A``
     - ``RUNT``
     - ``REQ_SENT``
   * - 1
     - ``WIN_B``
     - ``CHECKSUM``
     - ``REPLY_MATCHED``
   * - 2
     - ``WIN_R``
     - ``IP_FORMAT``
     - ``REPLY_PARTIAL``
   * - 3
     - ``AUTH_FAIL``
     - ``NO_FLOW``
     - ``REPLY_UNMATCHED``
   * - 4
     - ``DUPLICATE``
     - ``DISABLED``
     - ``GAP_FULL``
   * - 5
     - ``GAP_OPEN``
     - ``VERSION``
     - ``SLOTS_FULL``
   * - 6
     - ``FILL_PEER``
     - ``TOO_LONG``
     - ``REORDER_FULL``
   * - 7
     - ``FILL_RETX``
     - ``TRUNCATED``
     -
   * - 8
     - ``LOST``
     - ``MAC_ERROR``
     -
   * - 9
     -
     - ``KEY_MISS``
     -
   * - 10
     -
     - ``FRAMING``
     -
   * - 11
     -
     - ``STALE``
     -
   * - 12
     -
     - ``LATE_REPLY``
     -
   * - 13
     -
     - ``RESET``
     -
   * - 14
     -
     - ``NOT_REPLY``
     -

``REPLY_MATCHED`` counts verified replies that fall in the range of a request slot,
``REPLY_PARTIAL`` counts slots that freed with some or all of their range unanswered
after a frame of theirs had left, and
``REPLY_UNMATCHED`` counts verified replies outside every outstanding request.

Interrupts
~~~~~~~~~~

``irq_o`` is high while ``IRQ_STATUS & IRQ_ENABLE`` is non-zero. A line and channel
pair becomes stale when no verified packet of the channel has arrived on that line
for ``STALE_TIMEOUT``, checked at least once every 128 cycles, and only for an enabled,
synchronised channel. On a line that has carried no verified packet of the channel
since the channel became enabled and synchronised, the timeout counts from that
moment. The stale bit is set once per stale period. A stale period ends when a
verified packet of the channel arrives on the line or when the channel becomes
enabled and synchronised again after a flush or a disable, so a line that is still
silent then becomes stale again, and sets its bit again, once ``STALE_TIMEOUT`` has
passed.

Reset
-----

There is one clock domain and one reset. Reset clears every register to its reset
value, every counter, every channel's state, every gap, request and held packet,
and every key slot. While ``rst_ni`` is low every ``tready``, ``awready``, ``wready``
and ``arready`` is low and no output is valid. Every port can accept a transfer in
the first cycle after reset, and a frame or register access that starts in that
cycle is handled normally. Reset in the middle of traffic abandons every frame and
record in flight. A frame that was partly accepted before reset is not resumed, so
the MAC models drop the rest of it.

Targets
-------

The figures below are the customer's targets. The top-level tests measure them.
A packet counts as in order for the latency target when every lower sequence of its
channel arrived before it and the channel's previous record had left the output by
the packet's last input beat.
The verdict is not visible at the ports, so the peer-fill figure is measured as the
fill's last input beat to its first released beat, less the latency of an in-order
packet of the same frame length over the same span.

.. list-table::
   :header-rows: 1

   * - target
     - limit
     - measured as
   * - throughput
     - both lines at 25 Gb/s of back-to-back 128-byte frames while replies arrive at
       5 Gb/s, nothing dropped, inputs behind a 2 KiB MAC FIFO model
     - MAC FIFO high-water mark and overflow count over the run
   * - latency
     - 24 cycles from the last input beat of an in-order packet to its first message
       beat, not counting the cycles in which the output carries messages of other
       records that were there before the packet's first message was ready: the
       message in progress, of any length, and first messages of other packets,
       lead lane messages and the due turns of the short and long lanes and of
       later line messages that were ready before it, at most one from each other
       source
     - minimum and maximum over the throughput run
   * - peer fill
     - 8 cycles from the fill's verdict to the first released beat, plus the time
       of the channel's own earlier records, of the message already in progress
       at the output, which is never interrupted, and of the messages that the
       latency limit lets go ahead of a first message. For a zero-message
       fill the first released beat is that of the next packet or marker, and
       the limit counts from the later of the fill's verdict and the write of
       that packet into the reorder buffer
     - from the last input beat of the fill, minus the verdict latency of a frame of
       that length
   * - retransmission
     - 32 cycles from the wait timer's expiry to the request's first beat
     - with a free slot, the pacing interval elapsed and the MAC ready

The no-drop target holds for at most 15 output beats per 128-byte packet, which is
at most 4 messages of up to 32 body bytes each in a 54-byte text. The
retransmission load of 5 Gb/s of replies is reached with ranges of at least 11
sequences on average, or with a server delay shorter than 40 us.

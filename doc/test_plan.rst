Test plan
=========

The top-level testbench drives ``bfh_top_enc`` and ``bfh_top_clear`` through models of the two line MACs, the retransmission MAC and server, a host on
the AXI4-Lite port and a message sink. A Python generator (``dv/gen``) builds
every frame before the run with the ``cryptography`` package and scapy, and writes
the expected plaintext of every packet. The transaction-level reference model in
``dv/top/tb_top_pkg.sv`` checks each message beat, each marker and each request
frame as it leaves the block, and reads every counter at the end of the run. Only
the specification was used to write the model and the tests.

We check these on every test:

* each channel's records leave at most once and in strictly increasing sequence
  order, and every sequence from synchronisation to ``highest`` is delivered or
  covered by one loss marker
* no byte of a packet that fails authentication leaves the block
* a gap is not declared lost while a good copy of its sequence could still have
  filled it in time
* a gap is filled or declared lost within its bound, as below
* the payload, ``tkeep``, ``tlast`` and ``msg_tuser_o`` of every beat, and the
  fields of every request frame
* output ports hold still while stalled, and nothing is accepted or offered
  during reset
* the per-channel, per-line and global counters at the end of the run, exactly
  where the test allows it

The model keeps each channel's key slots as a timeline of commits, retires,
grace windows and resets, built from the host commands and the copies it has
seen. A copy is expected to verify when its key read (the beat that ends the
clear header, plus 8 cycles) surely lies in the life of a slot with its epoch,
and to be a key miss when it surely lies outside every such life. Where the
specification gives an edge only as a bound (load done, window start within
24 cycles of the last beat, slot closed within 4 cycles of the expiry), a copy
on the edge may do either. ``KEY_SLOTc`` and ``KEY_GRACEc`` are read against
the same timeline.

Tests run with ``make top``. Every register of the block starts from a random
value drawn from the seed. Cover points sit in ``dv/top/tb_cover.sv``, which is
instantiated beside the block, and the coverage run counts them. A cover point
named ``c_cnt_X`` is hit when the host reads a non-zero value from counter ``X``
of any line or channel. The ``c_model_*`` points count events of the reference
model.

Loss bound
----------

The model takes the bound ``P + I * (2^L - 1)`` of section Gaps from the
programmed ``PEER_WAIT``, ``RETRY_INTERVAL`` and ``RETRY_LIMIT``. The gap that
holds a sequence opens no later than the verdict of the first good line A or B
copy of a higher sequence of the same session, and we allow 64 cycles from that
copy's last input beat to its classification. The gap's declaration is therefore
due at that beat plus 64 cycles plus the bound. The specification makes the
verdict within 24 cycles of the last input beat (Keys) but does not bound the wait
for the classification, so the 64 cycles are the model's own figure. Copies
accepted before a flush or a block reset are not counted. Early ends (table or
reorder buffer full, session reset) only make a gap due sooner, so the same due
time holds for them. When the peer line is stale the specification's bound is
shorter, and the model still uses the full bound.

Section Gaps reports a declaration within 440 cycles, and within ``(n + 1) * 440``
cycles when ``n`` reports or evictions were issued ahead of it. The model counts
as ahead every other declaration of the same life of the block that was due no
later than this one (plus the 64-cycle verdict margin), or that a session reset
declared early, and that lies within the reporting span reached so far. It assumes
fewer than 153 markers wait to leave the block, which holds in every test.

The report queues the marker behind the channel's earlier records. When the held
data of another channel is being released at the declaration, or waits to be,
section Gaps lets the marker be queued up to 566 cycles after its report (1,006
cycles after the declaration with nothing issued ahead of it). The ports do not
show releases, so the model allows the 566 cycles when a record of another
channel left as part of a release between the declaration's due time less 826
cycles and the marker's beat. Such a record is a marker, or a packet whose copy
arrived before that of an earlier record of its channel. The 826 cycles are the
566 and the longest release, 260 cycles (architecture, Depth of the park),
because a release that ran when the declaration could have been made may have
started that much earlier.

Section Gaps also holds a declaration while verified copies of the gap's channel
wait for a release of that channel, for up to 5,578 cycles and 970 more for each
further copy that starts a release. The model allows the hold when a record of
the gap's own channel left as part of a release, ahead of the marker, after the
declaration's due time less 5,838 cycles (the hold and the longest release).
A copy that fills the channel's lowest gap can start a further release, so the
model counts as starters the sequences from 1000 below the declared range to its
top that had a copy that could pass since then. A new session's first copy, which
can start a release too, is not counted. A copy that fills the gap within such a
hold is not taken as a late fill.

Once queued, the marker shares the message port with every other channel. From the
later of the time it was due to be queued and the last beat of the channel's
previous record, the model counts the cycles in which ``msg_tready_i`` was high
and the port offered nothing. The marker fails the check when more than 64 such
free cycles pass before its beat. Cycles in which the port was stalled or carried
a beat of any channel are the output's own wait and are not counted. The
specification gives no cycle figure for this last step (section Release order
across channels bounds it by the records ahead), so the 64 free cycles are the
model's own allowance.

The model reports a failure when:

* a loss marker leaves more than 64 free cycles after it was due to be queued
* a packet is delivered from a copy whose last beat came after its gap's
  declaration was due (the gap should have been lost by then)
* a gap is still open at a block reset or at the end of the test more than 64
  free cycles after its marker was due to be queued

Each test prints the bound, the number of markers checked and how many of them
were allowed the 566 cycles, how close the latest one came to the time it was
due to be queued and the most free cycles seen past it.

Latency and peer fill
---------------------

The model takes its latency figures from the records as they left. A packet is
in order when every lower sequence of its channel had a copy in before it and the
last beat of the channel's previous record had left by the packet's last input
beat. Its latency runs from that beat to its first message beat. A peer fill is
measured from the last input beat of the filling copy to the first released beat,
less the fastest in-order latency of a frame of the same length.

Each figure is also given net of the cycles that the limit does not count,
which is the figure the targets are checked on. The ready cycle of a packet's
first message is not seen at the ports, so the model takes it as the packet's
last input beat plus the fastest in-order latency of the run, less one (for a
fill, plus the in-order latency of its own frame length, less one). From that
cycle to the packet's first beat it leaves out the cycles of the message in
progress, of any length, and then of one message of each other channel, taken
from a packet that arrived no later, a marker or a released record (a record
that waited for an earlier record of its channel). That stands for the first
messages, lead-lane messages and due turns that may go first.
The sources of messages are not seen at the ports, so a channel stands in for a
source. Every in-order packet counts in the figures.

Specification
-------------

.. list-table::
   :header-rows: 1
   :widths: 16 44 20 20

   * - area
     - rule
     - test
     - cover point
   * - wire format
     - Ethernet II, IPv4, UDP, clear header, AES-GCM text and tag, on both lines
     - every test
     - ``c_msg_line_a``, ``c_msg_line_b``
   * - wire format
     - 802.1Q tag on the line ports
     - ``basic``, ``udp_length``, ``heartbeat_gap``
     - ``c_rx_a_vlan``, ``c_rx_b_vlan``
   * - wire format
     - Ethernet padding after the UDP length is ignored
     - ``basic``
     -
   * - wire format
     - frames paced with idle cycles
     - ``basic``
     - ``c_rx_a_idle_in_frame``
   * - wire format
     - longest text (1440 bytes) and longest message (1438 bytes)
     - ``udp_length``
     - ``c_rx_max_text``, ``c_msg_max_length``
   * - wire format
     - 64-bit sequence wraps through all ones
     - ``basic``
     - ``c_msg_sequence_wrap``
   * - wire format
     - heartbeat (no messages, no text)
     - ``heartbeat``, ``heartbeat_gap``, ``heartbeat_flood``
     - ``c_rx_a_heartbeat``, ``c_model_heartbeat``
   * - receive checks
     - MAC error before the clear header ends (``MAC_ERROR``)
     - ``truncation``
     - ``c_rx_a_mac_error``, ``c_cnt_mac_error``
   * - receive checks
     - runt (``RUNT``)
     - ``truncation``
     - ``c_cnt_runt``
   * - receive checks
     - clear build, every UDP length from 0 to 23 (``RUNT``), with and without a
       VLAN tag, and the same frames below 40 in the encrypted build
       (``TOO_LONG``)
     - rx_parse unit test
     -
   * - receive checks
     - EtherType, protocol, fragment, total length and UDP length (``IP_FORMAT``)
     - ``truncation``, ``udp_length``
     - ``c_cnt_ip_format``
   * - receive checks
     - IPv4 header checksum (``CHECKSUM``)
     - ``truncation``, ``clear``
     - ``c_cnt_checksum``
   * - receive checks
     - no flow and wrong channel byte (``NO_FLOW``)
     - ``truncation``
     - ``c_cnt_no_flow``
   * - receive checks
     - frames of the reply port that are not replies (``NOT_REPLY`` on line R) on
       both builds: a feed frame of a valid flow, ``LOCAL_IP`` with another
       port, another address with ``LOCAL_PORT``, and reply-port frames with
       earlier errors, which count on line R. Each is followed by a reply that
       must pass, and line B frames to a near-miss address count ``NO_FLOW`` on
       line B
     - rx_parse unit test
     -
   * - receive checks
     - the first of several failed checks decides (a short UDP length with no
       flow, a text over 1440 bytes on a disabled channel or with a wrong version)
     - rx_parse unit test
     -
   * - receive checks
     - disabled channel (``DISABLED``)
     - ``truncation``
     - ``c_cnt_disabled``
   * - receive checks
     - header version of the other build (``VERSION``)
     - ``truncation``, ``clear``
     - ``c_cnt_version``
   * - receive checks
     - text over 1440 bytes and UDP length below 40 (``TOO_LONG``)
     - ``truncation``, ``udp_length``
     - ``c_cnt_too_long``
   * - receive checks
     - a UDP length below the clear header in a frame padded past it: ``RUNT``
       on the clear build (8, 9, 16 and 23), ``TOO_LONG`` on the encrypted build
       (16 to 39), on both lines, and the lines carry on
     - ``udp_runt``, ``udp_runt_clear``
     - ``c_cnt_runt``, ``c_cnt_too_long``
   * - receive checks
     - frames of the reply port that are not replies: multicast copies of
       packets to a flow of line A or B (one with a VLAN tag) that would win a
       sequence, open a gap or reset a session, and a packet inside an open gap
       sent to ``LOCAL_IP`` on another port, to another address and to a group
       no flow has. Each is dropped and counted in line R's ``NOT_REPLY``, and
       receive errors of reply-port frames count on line R. A true reply still
       fills its gap. Every test checks ``NOT_REPLY`` of each line
     - ``reply_stray``
     -
   * - receive checks
     - truncated frame after its header (``TRUNCATED``), ``tready`` low within its
       bound, later frames on the line unaffected
     - ``truncation``, ``clear``
     - ``c_cnt_truncated``
   * - receive checks
     - a frame cut in the beat of its clear header, with and without a MAC
       error, with another frame right behind it on its port and, on line B,
       with a reply waiting behind a cut line frame and a line frame behind a
       cut reply: the key requests of a line stay at least five cycles apart
       (``KeyReadGap``), checked by the harness and by assertions at the
       parser's output and the key store's port
     - rx_parse unit test
     -
   * - receive checks
     - ``tready`` after the last beat of a failing frame (cut or MAC error)
       stays low at most its missing blocks plus two cycles, while credits come
       back at once: every cut of a long frame back to back with the next
       frame, a frame cut early in a long text with a frame cut near its header
       right behind, cuts in the header beat, and cut frames on both ports of
       line B
     - rx_parse unit test
     -
   * - receive checks
     - a whole frame's TAG record leaves at most 6 cycles after the port took
       its last beat, also while the verdict buffer withholds packet or beat
       credits
     - rx_parse unit test, ``random_clear`` on seed 3
     -
   * - authentication
     - tag, ciphertext or AAD corrupted, counted in ``AUTH_FAIL``, handled as a
       lost copy
     - ``auth``
     - ``c_cnt_auth_fail``
   * - authentication
     - both copies of a sequence fail
     - ``auth``
     - ``c_msg_loss_marker``
   * - authentication
     - no beat of a packet whose verdict failed leaves a verdict buffer, its
       report carries the failure and its only disposition is a drop
     - checks of ``bfh_vbuf_props`` in the verdict_buf unit test, bounded
       proofs ``formal-vbuf-bounded`` and ``formal-vbuf-small_bounded``
     - ``cover_reuse`` of ``formal-vbuf-small_cover``
   * - authentication
     - key miss (``KEY_MISS``), including a reply under a retired epoch
     - ``keys``
     - ``c_cnt_key_miss``
   * - sequencing
     - a line R verdict never synchronises a channel, late reply dropped
       (``LATE_REPLY``)
     - ``retx``, ``restart``
     - ``c_cnt_late_reply``
   * - sequencing
     - ``d = 0`` closes the lowest gap and releases the held packets
     - ``loss_peer``, ``drain_fill``, ``timing``
     - ``c_model_fill_release``
   * - sequencing
     - fill inside an open gap, which shrinks, splits or closes
     - ``drain_fill``, ``heartbeat_gap``
     - ``c_cnt_fill_peer``
   * - sequencing
     - duplicate of a held or delivered sequence (``DUPLICATE``)
     - ``basic``, ``heartbeat_gap``
     - ``c_cnt_duplicate``
   * - sequencing
     - packet above ``highest`` opens a gap (``GAP_OPEN``)
     - ``loss_peer``, ``drain_fill``
     - ``c_cnt_gap_open``
   * - sequencing
     - stale copy (``STALE``)
     - ``restart``
     - ``c_cnt_stale``
   * - sequencing
     - winning line recorded per packet (``WIN_A``, ``WIN_B``, ``WIN_R``)
     - every test
     - ``c_cnt_win_a``, ``c_cnt_win_b``, ``c_cnt_win_r``, ``c_msg_line_r``
   * - gaps
     - peer wait, then fill from the other line
     - ``loss_peer``, ``timing``
     - ``c_cnt_fill_peer``
   * - gaps
     - requests, retries with backoff, partial and silent server, fill from a reply
     - ``retx``, ``heartbeat``
     - ``c_tx_request``, ``c_tx_request_range``, ``c_cnt_fill_retx``,
       ``c_cnt_reply_partial``
   * - gaps
     - request frame with a VLAN tag, request port backpressure
     - ``retx``, ``heartbeat_gap``
     - ``c_tx_request_vlan``, ``c_tx_backpressure``
   * - gaps
     - loss declared, marker in place, held packets follow it (``LOST``)
     - ``retx``, ``auth``, ``gap_table``
     - ``c_msg_loss_marker``, ``c_model_held_after_loss``, ``c_cnt_lost``
   * - gaps
     - loss declared within its bound ``P + I * (2^L - 1)`` plus 64 cycles, for
       ``RETRY_LIMIT`` 0, 1, 3 and 5 with a silent server: the host polls
       ``LOST`` from before the bound and the model checks that no gap is
       declared early
     - ``loss_bound``
     - ``c_cnt_lost``
   * - gaps
     - loss report of one channel's gap, opened in the entry above two freed
       entries, while another channel's gaps are declared lost one after
       another in the free entries (``PEER_WAIT`` 2, ``RETRY_LIMIT`` 0, one
       sequence in two lost on both lines, a loss every 16 cycles for 64,000
       cycles): the host polls ``LOST`` from before the deadline, and the
       report must come within the report bound with 128 reports and
       evictions ahead of it (56,760 cycles). It passes, and it passed as well
       on the design that took reports from the lowest pending entry, whose
       starvation no storm that we drove from the ports could reach
     - ``loss_order``
     - ``c_cnt_lost``
   * - gaps
     - declarations held while the channel's copies wait for its own release:
       a channel's lowest gap is declared lost and releases 40 gaps declared
       lost in place above it (about 160 cycles) while its packets keep
       coming on both lines. A gap whose deadline falls 60 cycles into the
       release is reported within its ``PEER_WAIT`` plus the longest hold of
       Gaps (5,578 cycles) and the report of a declaration alone (440), the
       host polling ``LOST`` from before it. A gap whose fill is verified 40
       cycles before its deadline, and waits with the other copies, is filled
       (``FILL_PEER`` 1, ``LOST`` 42)
     - ``loss_hold``
     - ``c_cnt_lost``
   * - gaps
     - the peer line is stale and the gap does not wait
     - ``silent_line``, ``lost_uncovered``
     - ``c_irq_status_stale``
   * - session reset
     - restart forward and to 1, reset marker, ``RESET`` counted on the line
     - ``restart``
     - ``c_msg_reset_marker``, ``c_cnt_reset``
   * - session reset
     - reset forward and to 1 with two gaps open and packets held around them:
       both gaps declared lost and counted, the held packets leave between their
       markers, then the reset marker and the new packet, and line B's late copies
       of the lost sequences are stale during the hold-off
     - ``reset_gaps``
     - ``c_msg_reset_marker``, ``c_model_held_after_loss``
   * - session reset
     - the first packet of a new session finds every reorder cell taken, so it
       is dropped (``REORDER_FULL``) and the session is not reset. After
       ``LOW_WATER`` is raised and the old gap declared lost, the second packet
       resets the session while the old records still leave, and the reset
       marker carries its sequence
     - ``reset_full``
     - ``c_cnt_reorder_full``, ``c_msg_reset_marker``
   * - session reset
     - hold-off keeps the lagging line's old copies stale
     - ``restart``
     - ``c_cnt_stale``
   * - flush
     - held data discarded, channel synchronises again, other channel unaffected
     - ``flush``
     - ``c_flush``, ``c_model_flush_resync``
   * - resources
     - gap table full, lowest gap of the fullest channel declared lost (``GAP_FULL``)
     - ``gap_table``
     - ``c_cnt_gap_full``
   * - resources
     - free reorder cells below ``LOW_WATER``: of two channels holding gaps, the
       one holding more cells loses its lowest gap at once, its held packets
       follow the marker, its second gap and the other channel's gap stay open
       until line B fills them, ``REORDER_FULL`` stays 0, a third channel's
       in-order packets keep the 24-cycle latency target during the drain, and
       neither line's ``tready`` drops
     - ``reorder_low_water``
     - ``c_cnt_lost``, ``c_model_held_after_loss``
   * - resources
     - every reorder cell taken (``LOW_WATER`` 0): packets that find too few cells
       are dropped and counted in ``REORDER_FULL``, their sequences are missing as
       if lost on the line, raising ``LOW_WATER`` then declares the gap lost,
       another channel keeps its latency target, and neither line's ``tready``
       drops
     - ``reorder_full``
     - ``c_cnt_reorder_full``
   * - resources
     - every request slot busy (``SLOTS_FULL``)
     - ``gap_table``
     - ``c_cnt_slots_full``
   * - flush
     - a flush while the channel's released run waits behind a stalled output
       with every reorder cell taken: the run still leaves whole, the next packet
       finds too few cells, is dropped (``REORDER_FULL``) and leaves the channel
       unsynchronised, and the packets after it synchronise the channel behind
       the run
     - ``flush_full``
     - ``c_cnt_reorder_full``, ``c_model_flush_resync``
   * - resources
     - ``REPLY_TIMEOUT`` frees a slot: twenty gaps against sixteen slots and a
       silent server, ``REQ_SENT`` read as 16 before the first timeout and 20
       after it, long before any gap is declared lost, and ``SLOTS_FULL`` read as
       1 while the four gaps queue for a slot and 4 at the end
     - ``retx_timeout``
     - ``c_cnt_slots_full``, ``c_cnt_req_sent``
   * - gaps
     - a fill splits a gap after its first request, each part asks for its own
       range at the retry, both parts are declared lost with their markers around
       the fill, and late replies for sequences of both parts are dropped
       (``DUPLICATE``, ``LATE_REPLY``, ``REPLY_UNMATCHED``)
     - ``retx_split``
     - ``c_tx_request_range``, ``c_cnt_late_reply``
   * - receive checks
     - a reply whose channel field is 40 (``NO_FLOW`` on line R)
     - ``retx_split``
     - ``c_cnt_no_flow``
   * - resources
     - reply matching (``REPLY_MATCHED``, ``REPLY_UNMATCHED``), request pacing
     - ``retx``, ``drain_queue``
     - ``c_cnt_reply_matched``, ``c_cnt_reply_unmatched``, ``c_cnt_req_sent``
   * - resources
     - request pacing under request-port backpressure: 36 requests queued behind
       ``REQ_PACING`` 150 while the port is held low for 500, 149 and 1200 cycles
       and ready on half the cycles, first beats taken at least ``REQ_PACING``
       apart (the model times a request from its first beat taken)
     - ``req_pacing``
     - ``c_tx_backpressure``
   * - message output
     - messages split into beats, last beat partial
     - every test
     - ``c_msg_keep_partial``, ``c_msg_later_message``
   * - message output
     - one-byte messages
     - ``tiny``, ``udp_length``
     - ``c_msg_one_byte``
   * - message output
     - plaintext that breaks the message framing (a zero length, first or later, a
       message running past the text, one or two bytes left over, a count below or
       above the messages, a count of zero with text and a count without text),
       delivered from line A, line B, the reorder buffer and a reply, each counted
       in its line's ``FRAMING`` counter
     - ``framing``
     - ``c_cnt_framing``
   * - message output
     - output backpressure, short and long
     - ``basic``, ``flush``, ``heartbeat_flood``
     - ``c_msg_stall``, ``c_msg_long_stall``
   * - message output
     - input backpressure on each receive port, replies wait for line B
     - ``tiny``, ``heartbeat_flood``, ``retx``
     - ``c_rx_a_backpressure``, ``c_rx_b_backpressure``, ``c_rx_r_backpressure``,
       ``c_rx_r_waits_for_b``
   * - message output
     - line A's verdict buffer filled behind a stalled output while line B is
       idle, first by its plaintext beats and then by its packet count, so line
       A's ``tready`` drops, nothing overflows the MAC FIFO and every packet leaves
       intact
     - ``verdict_fill``
     - ``c_rx_a_backpressure``
   * - keys
     - commit, busy, ``KEY_SLOT`` readback, AES-256 keys
     - ``keys``, ``basic``
     - ``c_key_commit``, ``c_key_busy``, ``c_key_aes256``
   * - keys
     - commit refused (slot valid, same epoch, load in progress, undefined command)
     - ``keys``
     - ``c_key_commit_refused``
   * - keys
     - retire, and a wrong key replaced by retire and commit
     - ``keys``
     - ``c_key_retire``
   * - keys
     - grace window started by the first verdict on the newer slot and never by
       the older slot, expiry through the retire path with the snapshot rule,
       ``GRACE`` of 0, a commit into the older slot refused during the window, a
       retire of either slot during it, a second rotation, a newer epoch that
       never verifies, AES-128 to AES-256 and back, reset during the window
     - key_store unit test
     - the unit test's own counts: at least 8 windows started, 5 expired, 3
       stopped by a retire, verdicts on an older slot and reads of a slot in grace
   * - registers
     - ``KEY_SLOTc`` grace bits and ``KEY_GRACEc`` for every channel, ``KEY_GRACEc``
       read-only and unmapped in the clear build
     - csr unit test
     -
   * - keys
     - rotation under traffic on four channels, line B 500 cycles behind line A
       so that it still carries the older epoch after line A switched, gaps
       across the switch filled by the peer line and by the server under both
       epochs, AES-128 to AES-256 and back, and a write to ``GRACE`` while
       the windows run, which only the later window takes: nothing lost, no
       key miss, the grace bits and ``KEY_GRACE`` as the model expects
     - ``key_rotation``
     - ``c_model_key_window_start``, ``c_model_key_old_in_grace``,
       ``c_key_grace_bit``, ``c_key_grace_expiry``
   * - keys
     - a reply under the older epoch inside the window decrypts and fills its
       gap, and after the window it is a key miss on line R, so its gap is
       retried and declared lost within its bound (``LOST`` read 200 cycles
       before the bound and 300 cycles after it)
     - ``key_grace_reply``
     - ``c_model_key_miss_after_grace``, ``c_cnt_key_miss``
   * - keys
     - older epoch during the window from lines A and B, and after it from
       lines A and B as key misses whose gaps wait for the peer and are
       declared lost
     - ``key_grace_rules``
     - ``c_model_key_old_in_grace``, ``c_model_key_miss_after_grace``
   * - keys
     - a commit into the older or the newer slot while the window runs is
       refused, and the next rotation goes into the older slot after expiry
     - ``key_grace_rules``
     - ``c_key_commit_refused``
   * - keys
     - a retire of the older slot during the window ends it at once, later
       older-epoch copies miss, and a commit into that slot is accepted as the
       newer one
     - ``key_grace_rules``
     - ``c_model_key_miss_retired``
   * - keys
     - a retire of the newer slot during the window stops it, the older slot
       stays valid with no timer past the expiry, and a commit into the empty
       slot starts the next rotation
     - ``key_grace_rules``
     - ``c_model_key_old_no_timer``
   * - keys
     - a newer epoch that never verifies (publisher not switched for twice
       ``GRACE``, and a wrong key) starts no window and both slots stay valid;
       a retire and a commit of the right key recover, the failed sequences
       come back from the server and the first verify starts the window
     - ``key_grace_rules``
     - ``c_key_retire``, ``c_cnt_fill_retx``
   * - keys
     - the first commit, and a rotation while the other slot is empty, start
       no window; the first verify under the newer slot on both lines in one
       cycle starts one window
     - ``key_grace_rules``
     - ``c_model_key_window_start``
   * - keys
     - ``GRACE`` of 0: the older slot closes right after the first verify
       under the newer slot, and line B's older-epoch copies miss
     - ``key_grace_rules``
     - ``c_key_grace_zero``, ``c_model_key_zero_grace``
   * - keys
     - block reset during the window: both slots and the window are empty,
       the host loads the newer key alone, older-epoch copies miss and no
       window starts
     - ``key_grace_reset``
     - ``c_model_key_miss_reset``
   * - registers
     - a counter read across the carry into its high word, with one increment
       swept over the low-word read, and high-word reads that do not follow a
       low-word read (a carry needs 2^32 increments at the top level)
     - csr unit test
     -
   * - registers
     - ``NOT_REPLY`` of line R read back on both builds, the same events on lines
       A and B counted nowhere, and every line counter cleared by a reset
     - csr unit test
     -
   * - registers
     - reset values, SLVERR on unmapped, read-only and refused accesses, ``wstrb``
     - ``basic``, ``clear``
     - ``c_axi_write_slverr``, ``c_axi_read_slverr``, ``c_axi_write_strobe``
   * - meetings
     - the same sequence verified on lines A and B in one cycle, in order and as
       a fill: both lines carry every frame in the same cycles, and line A wins
       every sequence (``WIN_B`` 0)
     - ``meet_lines``
     - ``c_cnt_duplicate``
   * - meetings
     - a counter read while it increments: ``WIN_A`` read 400 times while the
       channel runs, never decreasing
     - ``meet_lines``
     - ``c_cnt_win_a``
   * - meetings
     - a flush written in the cycle of a verified packet of the channel: the
       write is swept from 4 cycles before the packet's last input beat to 39
       after it, one offset a round, and every packet is delivered whole once
       or discarded
     - ``meet_flush``
     - ``c_flush``, ``c_model_flush_resync``
   * - meetings
     - a gap's timer expiring in the cycle of its fill: with ``RETRY_LIMIT`` 0,
       line B's fill is swept from 6 cycles before ``PEER_WAIT`` ends to 6 after,
       and each gap is either filled or declared lost, never both
     - ``meet_timer``
     - ``c_cnt_fill_peer``, ``c_msg_loss_marker``
   * - meetings
     - a gap's timer acting in the exact cycle a fill closes the gap, at the end
       of the peer wait (with a request to follow, and with ``RETRY_LIMIT`` 0), of
       a retry interval and of the last interval: no request, retry or loss
       follows for that gap
     - gap manager unit test (``make unit-gap_mgr``)
     -
   * - meetings
     - a ``PEER_WAIT`` write in the cycle before, in and after the one that
       opens a gap gives the first request after the old or the new wait, and a
       ``RETRY_LIMIT`` lowered on an open gap declares it lost at its next
       deadline with no further request
     - gap manager unit test (``make unit-gap_mgr``)
     -
   * - registers
     - a write and a read of one register in one cycle
     - ``udp_length``, ``clear``
     - ``c_axi_same_register``
   * - interrupts
     - ``irq_o`` follows ``IRQ_STATUS & IRQ_ENABLE``, ``LOST_STATUS``, line stale
       bits and their clearing
     - ``silent_line``, ``retx``
     - ``c_irq``, ``c_irq_status_lost``, ``c_irq_status_stale``
   * - interrupts
     - a line that has carried no packet of its channel goes stale
       ``STALE_TIMEOUT`` after the channel synchronised, whatever the value of
       ``time_i``. The low word of ``time_i`` starts past 2^31, with
       ``STALE_TIMEOUT`` 100,000, ``IRQ_ENABLE`` 2 and ``PEER_WAIT`` 600. One
       channel comes on line A only, and the other 31 carry line B 0 to 24
       cycles behind line A, every lag at least once. ``STALE_A``, ``STALE_B``
       and ``IRQ_STATUS`` must read 0, and ``irq_o`` be low, 150 and 1500
       cycles after each synchronisation and 100 cycles before the lone
       channel's timeout. 278 cycles after the timeout only that channel's line
       B bit is set, with ``IRQ_STATUS`` 2 and ``irq_o`` high, and both fall
       when the bit is cleared. A gap that the lone channel opens 300 cycles
       after its first packet must not send its request within ``PEER_WAIT``
       of the opening copy's last beat, and the reply fills it
     - ``stale_start``
     - ``c_irq_status_stale``
   * - reset
     - reset in mid-traffic, nothing valid or ready during reset
     - ``reset``
     - ``c_reset_in_traffic``
   * - reset
     - a transfer on every port in the first cycle after reset
     - ``reset``
     - ``c_reset_first_access``
   * - targets
     - throughput, latency, peer fill and retransmission figures. In
       ``throughput`` and ``throughput_short`` both lines carry back-to-back
       128-byte frames with bursts of 11 sequences lost on both, and each test
       fails when less than 5 Gb/s of replies is offered on the wire up to the
       end of the line traffic
     - ``throughput``, ``throughput_short``, ``timing``, ``drain_queue``
     -
   * - targets
     - the throughput load with a 40 us server delay (13,333 cycles), retries
       later than the delay and a burst every 88 sequences, so about 850 one-cell
       packets are held per gap and no gap waits for a request slot, with the
       throughput, latency, peer-fill and retransmission figures
     - ``throughput_round_trip``
     -
   * - targets
     - latency of a short in-order packet right behind a 1400-byte in-order
       packet of another channel on the same line, 40 rounds on both lines
     - ``latency_mixed``
     -
   * - targets
     - latency of short in-order packets of three channels right behind one
       message of 1390 bytes of another channel on the same line, 40 rounds
       with the lines taking turns: within 24 cycles net of the long message
       and of the other short packets' first messages (section Latency and
       peer fill), over all 156 in-order packets
     - ``latency_message``
     -
   * - targets
     - as ``latency_message``, with short packets of four channels of 15 to
       20 one-beat messages each, so the fourth finds every release stream of
       its line taken: within 24 cycles net over all 195 in-order packets
     - ``latency_queue``
     -
   * - targets
     - latency of short in-order packets of two channels right behind two
       packets of one channel on the same line (a 1400-byte packet, then one
       of 1400, 300 or 40 bytes), 30 rounds: each channel in order, nothing
       lost, the short packets within 24 cycles net (section Latency and peer
       fill)
     - ``latency_streams``
     -
   * - targets
     - releases of held data on two channels that overlap, while a third
       channel carries in-order packets and peer fills on both lines: (a) two
       session resets in one cycle, each over 224 held packets and six gaps,
       (b) loss declarations of the lowest gaps of two channels holding 21
       gaps each, (c) fills behind pending drains on two channels in one
       cycle, (d) a session reset over eight gaps with the new session's
       packets on both lines in the same cycles and the third channel's
       packets right behind them, (e) fills of two channels into both drain
       lanes and a heartbeat fill of the third channel right behind them, (f)
       fills of five channels within 20 cycles, which take the lead lane with
       a 1390-byte message, the short and long lanes, and the lead lane's
       queue with two first packets of four to six messages, and then a
       heartbeat fill of the third channel whose released packet finds every
       lane taken. The third channel's latency within 24 cycles and its fills
       within 8, nothing dropped, no MAC FIFO overflow, figures per case
     - ``release_overlap`` (known failure)
     -
   * - targets
     - a peer fill behind its channel's leaving records while another
       channel's release runs: channel 10 holds 62 gaps and channel 3 two
       (table full). A late copy fills channel 3's first gap 100 cycles before
       channel 10's reset, releasing 31 packets, and a late copy of its second
       gap is verified right after the reset while that run still leaves. The
       second fill is measured from the later of its verdict and the last
       beat of the channel's earlier records, within 8 cycles net, and
       channel 3's in-order packets within 24 cycles
     - ``release_start``
     -
   * - targets
     - 40 us server delay (13,333 cycles) on a burst of 11 sequences lost on
       both lines of a channel that takes 15 of every 16 back-to-back 128-byte
       slots of both lines: nothing dropped, no MAC FIFO overflow, the other
       channels' in-order latency within 24 cycles and their peer fills (from
       both lines, denser while the backlog drains) within 8, and the
       backlog's peak in cells
     - ``drain_backlog``
     - ``c_cnt_fill_retx``, ``c_cnt_fill_peer``
   * - session reset
     - publisher failover under host backpressure: 20 channels, each holding
       four packets above three gaps (60 gap entries), restart within 100
       cycles while ``msg_tready_i`` is held low for 6000 cycles, and the new
       sessions send on both lines at full rate with every third sequence lost
       on both lines (``PEER_WAIT`` 300), so about 240 markers wait behind the
       output. Every sequence leaves once or under a loss marker, each old
       session's held packets leave before its reset marker, ``LOST`` and
       ``RESET`` match the markers, and the run ends within its cycle limit.
       The block may hold its inputs back, and frames that the MAC FIFOs drop
       then open further gaps. In a second case a channel holding 60 gaps
       restarts on line A alone, and its new session follows the reset packet
       back to back at 42 Gb/s (eight packets of 1400-byte texts, then 40 of
       one-byte messages), so its verdicts wait for the 244-cycle release,
       while line B carries another channel's in-order packets. The new
       session leaves in order after the reset marker, ``RESET`` of line A
       counts 11, ``LOST`` of the channel 60, and the other channel's latency
       stays within 24 cycles. Only two of the long packets arrive within the
       release, so line A's verdict buffer does not fill and its port is not
       held back
     - ``failover``
     - ``c_msg_reset_marker``, ``c_msg_loss_marker``
   * - session reset
     - a full park on one line: 30 channels each hold two gaps (60 entries)
       and restart within about 100 cycles, 15 on each line, so the resets
       queue for the release slot. Line A then carries 90 heartbeats of the
       six channels queued last back to back, which park behind their
       resets, while line B carries another channel's in-order packets every
       40 cycles. Line A must be held (a beat offered and not taken) for at
       least ten cycles in a row while its park is full, longer than the
       parser's own gaps between frames, and line B never. The other
       channel's latency stays within 24 cycles, ``RESET`` counts 15 on each
       line and ``LOST`` two per channel. Known failure on the encrypted build, where line A is not
       held and the other channel reaches 27 cycles (README, Known issues)
     - ``failover_park``
     - ``c_msg_reset_marker``, ``c_msg_loss_marker``
   * - session reset
     - session reset on a channel holding 400 one-cell packets above a gap
       while two other channels carry in-order packets on the same lines:
       their latency stays within 24 cycles, nothing overflows
     - ``drain_reset``
     - ``c_msg_reset_marker``
   * - clear build
     - version 0x02 header, no tag, no key registers, loss, peer and reply fills
     - ``clear`` and every ``NAME_clear`` test (section Clear build)
     -

Review findings
---------------

.. list-table::
   :header-rows: 1
   :widths: 8 52 20 20

   * - id
     - case
     - test
     - cover point
   * - R1
     - frame two blocks short, later packets on the line still verify
     - ``truncation``
     - ``c_cnt_truncated``
   * - R2
     - long frames with sparse pacing and output backpressure
     - ``basic``
     - ``c_rx_a_idle_in_frame``
   * - R3
     - fill decided right after the store of the packet above it
     - ``timing``, ``drain_fill``
     - ``c_model_fill_release``
   * - R4
     - flush under output backpressure while a second channel stores
     - ``flush``
     - ``c_flush``
   * - R5
     - long round trip on a line-rate channel, no MAC FIFO overflow
     - ``throughput`` (server delay of 1500 cycles)
     -
   * - R6
     - restart forward and to 1 with line skew and a late old-session reply
     - ``restart``
     - ``c_msg_reset_marker``
   * - R7
     - alternating winners and mixed lengths
     - ``basic``, ``loss_peer``
     - ``c_msg_line_b``
   * - R8
     - latency minimum and maximum at full load
     - ``throughput``
     -
   * - R9
     - loss event racing a reply and reuse of the entry
     - unit tests of the sequencing core and gap manager
     -
   * - R10
     - request slots exhausted, gaps still close or are declared lost
     - ``gap_table``
     - ``c_cnt_slots_full``
   * - R11
     - tiny messages, backpressure without loss or reordering
     - ``tiny``
     - ``c_msg_one_byte``
   * - R12
     - zero-message peer fill against a same-cycle line A verdict
     - ``timing``
     - ``c_model_fill_release``
   * - S1
     - gaps at ``next`` and ``next + 3`` with packets held above, each filled while
       a drain of the channel is pending (output stalled, or two 1400-byte packets
       draining), and a gap split by a fill in its middle
     - ``drain_fill``
     - ``c_model_fill_release``
   * - S2
     - bit 15 of the UDP length flipped (``IP_FORMAT``), and of both lengths with a
       valid checksum (``TOO_LONG``), on lines A and B, then packets that only the
       same line carries
     - ``udp_length``
     - ``c_cnt_ip_format``, ``c_cnt_too_long``
   * - S3
     - heartbeat held between gaps (``next`` = 5, with 5, 7 and 9 missing), fills in
       five orders and once from the server
     - ``heartbeat_gap``
     - ``c_model_heartbeat``
   * - S4
     - heartbeats of six channels at line rate on both lines while the output is
       stalled for 4000 cycles, line A must see ``tready`` low
     - ``heartbeat_flood``
     - ``c_msg_long_stall``, ``c_rx_a_backpressure``
   * - S5
     - 400 held one-cell packets of one channel released by a reply, then a peer
       fill of a second channel with three packets held above it. Besides the
       peer-fill and latency figures, the test charges the 8-cycle peer-fill
       budget with any idle stretch before a released packet beyond the beats of
       the record ahead of it
     - ``drain_queue``
     - ``c_cnt_reply_unmatched``
   * - S6
     - wrong key replaced by retire and commit
     - ``keys``
     - ``c_key_retire``
   * - D1, D3, D8
     - a 300-packet backlog released as one long run while other channels release
       a short run, a marker of the draining channel, two more long runs and
       hundreds of runs of one channel in the random phase. Short releases must
       reach the output within 4 cycles, long runs must share the long lane
     - reorder unit test
     -
   * - D2
     - markers pushed with the output held until the room flag clears (153 to 192
       markers, of which up to one per channel started at once and took no pool
       entry), then released
     - reorder unit test
     -
   * - D17
     - a chain of twelve markers of one channel released every second cycle, then
       two such chains on alternate cycles while a queued long run of a third
       channel waits for its slot. Consecutive beats of a chain channel come at
       most 8 cycles apart (16 with two chains), and so do those of the long run
     - reorder unit test
     -
   * - Q20, Q21
     - runs of four idle channels released within four cycles, which take the
       lead lane, the empty short lane, the empty long lane and the lead lane's
       queue in that order. The third shows its first beat as fast as a run on an
       idle drain, the fourth within 2 cycles of the first's last beat. A long run
       in the lead lane whose first packet deliver holds back: its rest waits in
       the long lane, unshown, until deliver reports the first packet's end. In a
       random phase with four backlogs, runs of idle channels, lead-lane
       backpressure and delayed end reports, no other lane shows a channel before
       its lead-lane packet is reported, and at least 200 runs go on from the lead
       lane to the long lane
     - reorder unit test
     -
   * - low-water mark
     - stores decided with both writers held, so their cells are not yet
       allocated, until the unreserved cells stand at the mark: no exhaustion
       request. One more cell: the request within 2 cycles. In every phase the
       request is checked each cycle against a model of the unreserved cells and
       of the request interval
     - reorder unit test
     -
   * - D4, D12
     - all seventeen deliver sources saturated with one-beat messages, and records
       without beats on the drain lanes. At most one short or long lane message
       passes a waiting line, at most two short-lane messages a waiting long
       lane, and every drain record and lead lane part ends exactly once
     - deliver unit test
     -
   * - V1
     - a 40-byte delivery right behind a 1400-byte delivery of another channel
       that leaves slowly, behind a second packet of the long packet's channel,
       behind two 1400-byte stores, and behind two 1400-byte deliveries of two
       other channels whose streams are held back: its first beat leaves within
       two cycles of its disposition. With three streams busy a fourth delivery
       waits in the pool and does not queue behind a long packet
     - verdict_buf unit test, ``latency_streams``
     -
   * - V2
     - a one-message packet on one line stream while a long packet of two-beat
       messages leaves from another: it waits only for the message in progress.
       No grant passes a first message that can go
     - deliver unit test, ``latency_mixed``, ``latency_message``
     -
   * - M1 to M4, front stream
     - three streams held by long deliveries of other channels: a fourth
       delivery's first message leaves on a front slot one cycle after its
       disposition, and so does a fifth on another slot. A channel whose
       packet went whole on a slot has its next packet led at once. In the
       random phases half of the texts have a well-formed first message, the
       rest of each led packet is checked beat by beat from its lead-in beat,
       after the slot's report, and the run must reach first messages, whole
       packets, rests and declines at the ticket check
     - verdict_buf unit test
     -
   * - M1, M3, M5, front slots at deliver
     - led packets on the eight slots, whole ones among them (filling, empty
       and damaged texts), with their rests on the release streams behind
       lead-in beats, held until the slot's report. Every message, record
       end and framing count is checked against the message model, and a
       slot's first message behind a long packet waits only for the message
       in progress
     - deliver unit test
     -
   * - session reset and resynchronisation behind a drain
     - reset packets and resynchronising packets decided while the channel's
       records are still leaving, with and without free cells
     - unit test of the sequencing core, ``restart``
     -
   * - model, lost gap
     - gaps G1 < G2 on one channel: G1 opens while line B is fresh and waits for it,
       G2 opens after line B went stale for the channel (8000-cycle lag, 1500
       ``STALE_TIMEOUT``, ``RETRY_LIMIT`` 0) and is declared lost at once.
       ``LOST_STATUS`` and ``LOST`` are read before line B's late copy fills G1,
       then G1, the held packets, G2's loss marker and the packets above it leave
       in order
     - ``lost_uncovered``
     - ``c_msg_loss_marker``, ``c_model_held_after_loss``
   * - T1 to T5, line-stale periods
     - a channel synchronised on one line only, with the low word of the time
       past 2^31, then flushed and resynchronised, disabled while a packet
       opens a gap beside its stale line, enabled again with its timeout
       across the wrap of the low word, and resynchronised with
       ``STALE_TIMEOUT`` 0xffffff00 and a time step of 2^21 units a cycle. A
       reference of every line and channel pair checks that no flag or event
       comes before the timeout of the period, that exactly one event comes
       within 128 cycles after it, and that every gap sees its peer line's
       expected state
     - seq_arb unit test, ``stale_start``
     -
   * - H1 to H5, packet handle and cell allocation
     - reorder unit test, allocation phase: a handle is offered in every
       cycle in which a cell is unreserved, and no store is refused with
       cells unreserved, in runs of stores with both writers busy, when the
       buffer is filled to its last cell, and after single cells and runs of
       eight are freed into a full buffer. No writer waits during 60 stores
       in consecutive cycles with the free list stocked. A bypass queue
       offers an entry in every cycle in which it holds one
     - reorder unit test, ``fill_interleave``, ``reset_fill``
     -

Random test
-----------

The ``random`` test turns everything on at once. The seed draws 5 to 8 channels
(one runs through the sequence wrap, some use AES-256), the timers, ``GRACE``,
``REPLY_TIMEOUT``, the request VLAN and the interrupt enables. Each line gets its
own delay, jitter, loss rate, loss bursts, tag, ciphertext and AAD corruption,
receive errors, VLAN tag and padding, and neighbouring frames are reordered. Both
copies of a sequence are lost or corrupted at a small rate. Each channel's server
mode (full, half, silent, answering from the second request, late) and the server
delay are drawn, as are the host's ready rate, short output stalls and idle
cycles inside frames. Texts run from heartbeats to 1440 bytes.

On top of the traffic, the test forces these events at times drawn from the seed.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - event
     - cover point
   * - a heartbeat lost on both lines and filled by its reply
     - ``c_rx_r_heartbeat``, ``c_model_heartbeat``
   * - two long output stalls that hold every receive port back while a reply
       waits
     - ``c_rx_a_backpressure``, ``c_rx_b_backpressure``, ``c_rx_r_backpressure``,
       ``c_msg_long_stall``
   * - a block reset in mid-traffic with a frame waiting on every port, a transfer
       on every port in the first cycle after it, and the host configuring the
       block again
     - ``c_reset_in_traffic``, ``c_reset_first_access``
   * - key rotation with the grace window: ``KEY_SLOT`` is read inside and after
       the window, a reply under the older epoch fills its gap inside it, and
       after the expiry a reply still under the older epoch is a key miss and its
       gap is declared lost
     - ``c_key_commit``, ``c_cnt_key_miss``, ``c_msg_loss_marker``
   * - a session reset to a far sequence, then a reply of the old session
     - ``c_msg_reset_marker``, ``c_cnt_late_reply``
   * - a flush while packets are held above a gap in its peer wait, which must
       never leave
     - ``c_flush``, ``c_model_flush_resync``
   * - the longest text with the longest message, and one-byte messages
     - ``c_rx_max_text``, ``c_msg_max_length``, ``c_msg_one_byte``
   * - a copy lost on the leading line and filled by the other line's late copy
     - ``c_cnt_fill_peer``, ``c_cnt_gap_open``
   * - every receive error once on a random line after the reset, and frames of a
       channel that has flows but is not enabled
     - ``c_cnt_runt``, ``c_cnt_mac_error``, ``c_cnt_checksum``,
       ``c_cnt_ip_format``, ``c_cnt_no_flow``, ``c_cnt_disabled``,
       ``c_cnt_version``, ``c_cnt_too_long``, ``c_cnt_truncated``
   * - refused register accesses, a strobed write, a read in the cycle of a write
       to the same register, a refused commit and a retire
     - ``c_axi_write_slverr``, ``c_axi_read_slverr``, ``c_axi_write_strobe``,
       ``c_axi_same_register``, ``c_key_commit_refused``, ``c_key_retire``

Frames that the MACs hold at the block reset reach the block before the host has
configured it, so the model allows each of them in ``NO_FLOW``, ``DISABLED`` or
its own receive error, and in its channel's counters, and checks every counter
exactly otherwise. The test also checks that no gap ended early for want of table
entries or cells (``GAP_FULL`` and ``REORDER_FULL`` are 0 before the reset and at
the end), because the loss checks assume it.

``make test`` runs seeds 1 to 3 (``random.1`` to ``random.3``), and seed 7, which
tripped the drain's own order assertions before the per-channel drain was fixed.
``make
random-seeds SEEDS="4 5 6"`` runs further seeds outside CI. Built for the
coverage run and run alone, seeds 1 to 3 hit 68, 61 and 68 of the 76 cover
points of the top-level testbench, 69 together. They leave out ``c_cnt_framing``,
``c_cnt_reply_partial``, ``c_cnt_gap_full``, ``c_cnt_slots_full``,
``c_cnt_reorder_full`` and ``c_tx_backpressure``, and ``c_rx_a_vlan`` when no seed
draws a VLAN tag on line A. The random test is not yet part of the coverage run.

Long mode
~~~~~~~~~

The ``random_long`` test runs the same impairments for at least 20,000
delivered packets, and the model fails a run that delivers fewer. The seed
draws 7 to 10 channels and their roles, and one of two timer sets: bounds of
the short mode, or long ones (``PEER_WAIT`` up to 6000, ``RETRY_INTERVAL`` up
to 5000, ``RETRY_LIMIT`` up to 3) under which held data piles up. It also
draws ``LOW_WATER`` (64, or 16 to 1200), ``HOLDOFF`` and ``GRACE``. After a
moderate round and the block reset of the short mode, the run is a sequence of
rounds of 800 to 3000 packets, each of one kind:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - round
     - traffic
   * - sparse
     - 3 % to 15 % of the line rate, at most 40,000 cycles
   * - moderate
     - 25 % to 55 % of the line rate
   * - high
     - 60 % to 95 % of the line rate
   * - line
     - back-to-back 128-byte frames on both lines at 25 Gb/s with at most four
       messages of 32 bytes, and both-line bursts of ten sequences at about one
       packet in 55, which keeps the server's replies near 5 Gb/s
   * - hot
     - high load with 70 % of the packets on one channel whose server is
       silent, half or late, so its gaps live their whole bound and its held
       data reaches ``LOW_WATER`` or fills the buffer
   * - tail
     - a clean sparse round as long as the bound plus 6000 cycles, so every gap
       ends before the run does

Each seed shuffles the first five kinds with three to seven more drawn from
them, runs them in turn until enough packets are published, and ends with the
tail. Across the rounds the seed places two to four key rotations on each of two
channels, each a commit into the slot that the last expiry freed, a publisher
switch, a reply under the older epoch inside the window and one after it; two to
four session resets of one channel, each followed by a reply of the old session;
two to four flushes of one channel, each while packets are held above a gap in
its peer wait; two to four heartbeats lost on both lines and filled by their
replies; two to four late peer fills; three to six output stalls of 1500 to 3000
cycles with a reply waiting; three to six spells in which the host takes only
15 % to 60 % of the output beats; and every receive error twice. The model's key
timeline classifies every copy of the rotating channels, as in the key tests,
the replies under the older epoch included. A reply sent after the window by its
schedule is a good copy when its key read came before a window that started
late, because the first copy under the newer epoch was held back at the ports.

A probe follows the tail. ``LOW_WATER`` is raised to 1800 over the drained
buffer, one gap of the heartbeat channel is opened with a single packet above
it, and line B's copy fills the gap 500 cycles later. At most 23 cells are
promised then, so no gap may give way, and the model's loss check fails the run
when the gap is declared lost. A reorder count that has lost cells during the
run shows up here.

Gaps can end early in the long mode, so the model bounds the reorder buffer's
use from the ports: the cells of every packet whose first good copy has arrived
and that has not left the output. While that bound is within 160 cells of
``LOW_WATER``, a gap may be declared lost early, and while it is within 160
cells of a full buffer, a copy may be dropped for want of cells. The host reads
``GAP_FULL`` and ``REORDER_FULL`` every 2000 cycles. A loss inside such a span,
or inside a span between two polls in which ``GAP_FULL`` grew, is left out of
the check that no good copy could still have filled the gap. A copy taken while
the buffer may be full may pass or be dropped, unless the polls show that
``REORDER_FULL`` did not grow around its decision, in which case it is checked
as a good copy after all. Every copy decided in a span in which
``REORDER_FULL`` grew may also have been dropped, because the bound missed a
full buffer in clear seed 1. The winner check of a long run is judged at the
end, once the polls are known. Each run prints these counts. The bound counts
packets that wait for a stalled output in the verdict buffers too, so it runs
well above the buffer's use during a stall, and the checks are looser then.
Each run also prints how many polls saw ``REORDER_FULL`` grow while the bound
stood below a full buffer less one packet (2025 cells).

A counter counts its event within three cycles of the decision that causes it
(Registers), so a growth of ``GAP_FULL`` or ``REORDER_FULL`` is placed in the
span from the previous poll's start less three cycles to the poll's end, and a
copy's drop in the span from its last input beat to 64 plus three cycles after
it. The 160-cell slack, the 200 cycles that a span lasts past its last
sighting and the poll period are the model's own figures. The specification
gives none for them: it does not say when the cells of a flushed channel are
free again, nor how long a copy may wait for its decision after its verdict.
Polls every 100 cycles were tried on seeds 1 and 2. Clear seed 2 then reported
ten winner inversions (a copy up to 1501 cycles earlier lost to the other line's
copy) and four sequences lost although a good copy had come, all outside the
spans in which ``REORDER_FULL`` grew. In the two traced, ``REORDER_FULL`` grew
about 550 and 1400 cycles after the last beat of the copy that lost, with the
reorder bound near 3000 cells. Either that copy was decided that late, which
the 64 cycles of verdict margin do not allow for and which the specification
bounds only by the releases in progress (Targets), or it was dropped without
being counted. The polls stay at 2000 cycles until the specification bounds the
wait of a decision.

``make random-long SEEDS="..."`` runs each seed on both builds, one simulation a
seed and build, and prints a table of the packets delivered, the run time and
the failures of each run (``dv/gen/long_table.py`` names each failure line by
its kind). ``make random-long-all`` runs seeds 1 to 20, the runs of the README's
table. ``make test`` runs seed 1 on each build (``random_long.1`` and
``random_long_clear.1``).

With ``PLUSARGS=+copies`` on the make command line the model writes
``copies.txt`` into the run's folder: every copy taken at the ports with its
first, header and last beat, every request frame, the host's polls and the
pressure spans, and at the end the records in output order and its state of
every sequence. The long runs were traced with it.

``make random-long-coverage SEEDS="..."`` runs the same seeds in the coverage
build and reports what they reach alone.

On its own, seed 1 on both builds reaches 95.7 % of the lines (3662 of 3826)
and 94.4 % of the branches (1150 of 1218) of rtl/, and 72 of the 87 cover
points. These figures come from the steps of ``make random-long-coverage
SEEDS=1`` run one by one, with the same stimulus, on coverage builds of the
testbench made before the model allowed for copies decided in
``REORDER_FULL`` spans (and, on the encrypted build, for copies leaving again
after a flush). The target itself has not been run end to end. The clear run
reported three winner errors under that model, all inside spans in which
``REORDER_FULL`` grew, which the model now allows, and its data is merged with
the encrypted run's. The long mode does not reach these cover points:

* ``c_cnt_fill_peer``, ``c_cnt_stale``, ``c_cnt_reply_partial`` and
  ``c_cnt_slots_full``, which need the host to read a counter that the long
  mode neither reads nor checks, and ``c_cnt_framing``, because it sends no
  framing fault
* ``c_cnt_gap_full``: seed 1 never filled the gap table, though the long timer
  sets of other seeds do (seed 3 saw 27 spans with evictions)
* ``c_rx_a_vlan`` and ``c_tx_request_vlan``, drawn per seed, and
  ``c_tx_backpressure``, because the request port is always ready
* ``c_key_grace_zero`` and ``c_model_key_zero_grace``, because ``GRACE`` is
  never 0, and ``c_model_key_miss_after_grace``, ``c_model_key_old_no_timer``
  and ``c_model_key_miss_retired``, because the late replies under the older
  epoch are marked failing by the generator and the newer slot is retired
  only at the end
* the source select's cover point in ``bfh_seq_select``

These top-level tests come from failures of the long runs:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - test
     - what it checks
   * - ``winner_stall_clear``
     - the shrunk stimulus of clear seed 4 (``dv/tests/cases``), run as it is:
       during an output stall a copy taken on line B must win over line A's
       copy, which is held mid-frame and taken 2223 cycles later. It fails.
   * - ``auth_edges``, ``auth_edges_clear``
     - copies failing for a MAC error on a heartbeat and on a one-byte text,
       and cut at the end of the clear header or one byte after it, each count
       once in ``AUTH_FAIL``. Both builds pass it. The clear build failed it
       while the header check dropped a MAC error in the header beat.
   * - ``retry_range``, ``retry_range_clear``
     - a retry held back by ``REQ_PACING`` while replies fill the lower half of
       its gap asks only for the rest. Two cases follow, in which the retry
       waits behind the requests of three other channels: replies fill the
       lower half of its six sequences while it waits, and its frame must ask
       for the upper three only, and replies fill all six, and it must send no
       frame. Any request for a sequence that had left the output fails, and
       ``REQ_SENT`` must equal the frames seen. All three pass. The first of
       the two failed on the design that took a request's range at its
       deadline, as the stale ranges of seeds 4, 12 and 15 did.
   * - ``pad_sweep``, ``pad_sweep_clear``
     - copies cut after every byte count near either end of the text and tag,
       and every 23rd byte count between, for texts of 0 to 1440 bytes, on
       both lines, with and without a VLAN tag. The channel's next packet
       follows each cut copy at once, and complete copies with a MAC error
       come in between. A stale reply is sent on the reply port at a moving
       offset to every line B case, and four cut and four MAC-error replies
       follow. Last come 50 rounds with the output stalled for 600 cycles, in
       which seven packets fill the verdict buffer ahead of a copy of a
       1000-byte text cut after 200 bytes, the seventh 8 bytes longer every
       round, so the buffer fills at every beat of the cut copy on each line.
       The port's ``tready`` must stay low for at most the missing 16-byte
       blocks plus two after every cut copy outside the stalled rounds, every
       following packet is delivered, and ``TRUNCATED`` and ``MAC_ERROR``
       count every copy of each line. The cut copies of the stalled rounds are
       not checked against the bound, because it counts from a point that the
       ports do not show while the stall reaches the line (they stay low until
       the stall ends, about 275 cycles). Both builds pass. Before the parser
       kept its key requests five cycles apart, key reads on line B came
       closer than the key store allows in the encrypted build's reply cases.
   * - ``low_water_drain``, ``low_water_drain_clear``
     - with the output held, a run of 880 cells released by a fill waits in
       the drain while no channel holds cells above a gap, and ``LOW_WATER``
       is raised to 1800 for 100 cycles and set back to 64. After the drain
       has emptied, another channel's gap is filled by line B 200 cycles
       after it opened and must not be declared lost (``LOST`` 0,
       ``FILL_PEER`` 1). It fails: the gap is declared lost about 20 cycles
       after it opened, as in encrypted seeds 8 and 14.
   * - ``reorder_cells``, ``reorder_cells_clear``
     - 80 held texts of 466 one-byte messages take one cell per 64 bytes of
       text, so none is dropped. It passes, so the drops of seeds 1 and 8 are
       not explained by texts of many short messages.
   * - ``low_water_race``, ``low_water_race_clear``
     - from encrypted seeds 8 and 14: 85 held packets of 22 cells take the
       cells below ``LOW_WATER`` 200 while line B's copy fills the gap under
       them, swept from 30 cycles before to 60 after, in 16 rounds. Either may
       win. 8000 cycles later a fresh gap over the drained buffer must be
       filled by line B after 500 cycles. It fails on both builds: in the five
       rounds where the fill came first, the fresh gap is declared lost.

These top-level tests bring stores of lines A and B to the decision within
two cycles of each other while the line writers are busy. Each round runs on
channels of its own, with ``PEER_WAIT`` 3000, ``RETRY_INTERVAL`` 50,000, a
silent server and both lines at 42 Gb/s, and no request frame may leave.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - test
     - what it checks
   * - ``fill_interleave``, ``fill_interleave_clear``
     - 16 rounds of two channels. Each channel holds one to three packets
       above each of three one-sequence gaps, one channel on line A and the
       other on line B. The held packets of the two channels pair up with
       equal frames whose last beats are 0 to 2 cycles apart, and half the
       pairs have frames of 1000 bytes or more. About 100 cycles later the
       other line sends the six fills in frames of 80 to 145 bytes, the
       channels in turn, each fill's last beat 0 to 23 cycles after the one
       before. Every packet must be delivered once and in order, and
       ``REORDER_FULL`` and ``LOST`` must stay 0, and no request frame may
       leave. Fewer than 600 cells are ever in use, counted from the ports.
   * - ``reset_fill``, ``reset_fill_clear``
     - 8 rounds. A late copy on line B fills a gap below one to three long
       packets of one channel, and while they leave, the channel stores two
       more long packets and then a short one on line A. The publisher of
       another channel restarts, and its first packet comes on line B in a
       frame of the short one's length, its last beat 0 or 1 cycle after the
       short one's, at four phases over the rounds. Line A's copy of it comes
       after the next packet. Each reset marker must carry the restart
       packet's sequence and the old ``next``, the restart packet must be
       delivered after it, line B must count 8 resets, and ``REORDER_FULL``
       must stay 0.

Netlists
--------

These checks run outside CI, beside the layout, on netlists rather than on the
RTL.

* ``make gates-top`` runs one top-level test on the synthesized netlist of
  ``bfh_top_enc`` (``make synth-bfh_top_enc`` first), with the platform's cell
  models and the RAM macro models, through the top-level testbench and the
  reference model. It passes only on the testbench's PASS line. The default test
  is ``timing``: traffic on both lines, seven copies lost on line A and filled
  from line B, and three sequences lost on both lines and filled by
  retransmission. ``GATES_TEST`` picks another test. The netlist runs with zero
  delays and starts from unknown values, not from random ones.
* ``make gates-reset`` starts the same netlist from unknown values with idle
  inputs, holds reset for 16 cycles and releases it. In the second half of reset
  every valid, ready and AXI4-Lite handshake output must be low (section Reset),
  and ``irq_o`` known. For 4,000 cycles after release all eleven of them must be
  known (``rx_a_tready_o``, ``rx_b_tready_o``, ``rx_r_tready_o``,
  ``tx_r_tvalid_o``, ``msg_tvalid_o``, ``s_axil_awready_o``, ``s_axil_wready_o``,
  ``s_axil_bvalid_o``, ``s_axil_arready_o``, ``s_axil_rvalid_o``, ``irq_o``). The
  run then reads ``ID``, which must return 0x42464801 with OKAY. The testbench
  (``dv/gates``) fails naming the first output that is unknown.
* ``make equiv`` proves the routed netlist of every layout run equal to its
  RTL, and ``make equiv-NAME`` one run. The layout runs are units, reduced
  units and the AES round stage, so the full top is proved only through them.
  Where the RTL of a run leaves a value open (a case without a default, a read
  past the end of an array), the proof takes it as don't care and its result
  line says so.

The gate-level runs drive the data inputs to zero while their valid is low, so
an unknown data input is not tried. They carry no delays of the layout.

RAM macro build
---------------

The RAM wrappers ``bfh_ram_1r1w`` and ``bfh_ram_sp`` model a RAM with flops
unless ``BFH_RAM_MACROS`` is defined, as synthesis defines it. With it, a RAM of
more than 4,096 bits is tiled onto the platform's macros, and a deep RAM is split
into banks. ``bfh_ram_1r1w`` also packs words of up to 32 bits two or four to a
64-bit row, written under the bit mask, and registers the bank and the word of
the row of each read. ``bfh_ram_sp`` registers the bank of each read, but every
``bfh_ram_sp`` of the block fits one bank at its size, so that register is not
exercised. These lines run only on this build. In the encrypted top, the
reorder buffer's four list RAMs, its two free lists and its run link RAM pack
four words to a row, and its run RAM two.

The test ``NAME_macros`` runs scenario ``NAME`` on seed 1 on the encrypted build
with the macro models of ``rtl/common/macros`` in place of the flop models, through
the same testbench, reference model and checks (file list
``dv/top/files_macros.f``). ``make test`` runs ``basic``, ``tiny``, ``retx``,
``keys``, ``throughput``, ``reorder_full`` and ``random`` this way. Any other
scenario runs with ``make top-NAME_macros TOP_MACRO_TESTS=NAME_macros``.
One run of each of the 64 scenarios of ``TOP_TESTS`` and of ``random`` this
way passed all but ``failover_park``, which fails there with the same two errors
as with the flop models (README, Known issues).

If the word register of a packed RAM took the address of an idle cycle instead
of that of the read, the reorder buffer would read the wrong word of a row.
``tiny_macros`` fails on that fault with packets delivered twice, out of order
and starting past their first message.

Clear build
-----------

The clear build runs the same testbench, reference model and checks as the
encrypted build, built from its own file list. Given ``--clear``, the generator
builds clear frames (header version 0x02, the text right after the header, no
tag) and loads no keys. The test ``NAME_clear`` runs scenario ``NAME`` that way on
seed 1, and ``random_clear.N`` runs the random test on seed N, for seeds 1, 2, 3
and 7 as in the encrypted build. Every scenario of
the encrypted build runs on the clear build except the six that need a tag or a
key: ``auth``, ``keys``, ``key_rotation``, ``key_grace_reply``,
``key_grace_rules`` and ``key_grace_reset``. The ``clear`` test is the clear
build's own scenario.

The scenarios differ from their encrypted runs as follows:

* ``throughput``, ``throughput_short``, ``throughput_round_trip`` and
  ``drain_backlog`` keep their back-to-back 128-byte frames, so the text grows
  from 54 to 70 bytes and a packet takes two reorder cells instead of one. The
  other scenarios keep their texts, so their frames are 16 bytes shorter and
  the lines carry a little less.
* ``basic`` and ``random`` check that every key register answers SLVERR
  (``KEY_CTRL``, ``KEY_STATUS``, ``KEY_CMD``, ``KEY_SALT``, a key word and
  ``KEY_SLOTc``) where the encrypted runs read or load them.
* ``random`` has no tag, text or AAD corruption. The channel that rotates its
  key in the encrypted run only changes the epoch byte of its headers, which the
  clear build ignores. The gap that a reply under the retired epoch leaves in
  the encrypted run gets no reply and is declared lost.
* ``truncation`` sends no frame with a UDP length below 24. Such a frame ends
  its UDP payload inside the clear header, and the specification does not say
  whether it is a runt or ``TOO_LONG``. A truncation drawn for a heartbeat sends
  the frame whole, because nothing follows its header.

Every feature of the requirements that does not need a key or a tag is run on
both builds at the top level:

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - feature
     - clear build tests
   * - framing, VLAN tag, padding, sequence wrap, longest text and message
     - ``basic_clear``, ``udp_length_clear``, ``clear``
   * - IPv4 and UDP checks, flow lookup, runts, truncation, MAC errors
     - ``truncation_clear``, ``udp_length_clear``, ``clear``, ``retx_split_clear``
   * - message framing checks
     - ``framing_clear``
   * - reply merging on line B, first copy wins, duplicate and stale drops
     - ``loss_peer_clear``, ``retx_clear``, ``meet_lines_clear``, ``restart_clear``
   * - window check and session reset on publisher restart, with hold-off
     - ``restart_clear``, ``reset_gaps_clear``, ``reset_full_clear``,
       ``drain_reset_clear``
   * - line-stale detection by heartbeat timeout
     - ``silent_line_clear``, ``lost_uncovered_clear``, ``stale_start_clear``
   * - zero-message heartbeat closing a gap
     - ``heartbeat_clear``, ``heartbeat_gap_clear``, ``heartbeat_flood_clear``
   * - peer wait, fills and gap splits, declarations held behind a release
     - ``loss_peer_clear``, ``drain_fill_clear``, ``meet_timer_clear``,
       ``loss_hold_clear``
   * - requests with retries, backoff, pacing, partial replies, reply timeout
     - ``retx_clear``, ``retx_split_clear``, ``retx_timeout_clear``,
       ``req_pacing_clear``, ``gap_table_clear``
   * - replies after loss, loss within its bound
     - ``retx_clear``, ``retx_split_clear``, ``loss_bound_clear``
   * - receive checks of the reply port and the UDP length
     - ``reply_stray_clear``, ``udp_runt_clear``
   * - publisher failover under host backpressure, a full park on one line
     - ``failover_clear``, ``failover_park_clear``
   * - reorder storage and exhaustion, flush
     - ``reorder_low_water_clear``, ``reorder_full_clear``, ``flush_clear``,
       ``flush_full_clear``, ``drain_backlog_clear``
   * - per-channel drain
     - ``drain_queue_clear``, ``drain_backlog_clear``, ``drain_reset_clear``
   * - delivery with arrival stamps, output and input backpressure
     - every test, ``tiny_clear``, ``verdict_fill_clear``, ``heartbeat_flood_clear``
   * - counters and interrupts
     - every test, ``silent_line_clear``, ``retx_clear``
   * - block reset in mid-traffic, a transfer on every port in the first cycle
       after it
     - ``reset_clear``, every ``random_clear`` run
   * - throughput, latency, peer-fill and retransmission targets
     - ``throughput_clear``, ``throughput_short_clear``, ``timing_clear``,
       ``throughput_round_trip_clear``, ``drain_queue_clear``,
       ``latency_message_clear``, ``latency_queue_clear``,
       ``latency_streams_clear``, ``release_overlap_clear``,
       ``release_start_clear``
   * - everything at once on fixed seeds
     - ``random_clear.1``, ``random_clear.2``, ``random_clear.3``, ``random_clear.7``

``release_overlap_clear`` fails as ``release_overlap`` does and is listed as a
known failure. ``failover_park_clear`` passes, and ``failover_park`` is a known
failure of the encrypted build only.

Not covered
-----------

These rules have no test yet:

* the exact meeting cycle of a flush and a verdict at the top level. The
  verdict is not visible at the ports and its latency varies with the frame, so
  ``meet_flush`` and ``meet_timer`` sweep the offset across the meeting rather
  than force it. The gap manager unit test forces the meeting of a gap's timer
  and its fill, and the seq_arb unit test forces a flush in the cycle of a line A
  verdict of its channel, for a direct delivery and for a gap fill.
* the meeting of lines A and B in the verdict cycle. ``meet_lines`` forces equal
  last input beats, and the verdicts meet only if both lines have the same
  verdict latency for the same frame, which the specification does not state.
  The seq_arb unit test offers the same sequence on lines A and B in one cycle,
  as a direct delivery, as the fill of the lowest gap and as a split.
* a grace expiry in the cycle of a key read, a commit in the cycle of an
  expiry, and a first verify under the newer slot in the cycle of a retire of
  the older one (not forced; the model accepts either outcome for a copy whose
  key read lies within the bounds of an edge, and the key_store unit test does
  not force them either)

The coverage run builds the testbench of each build and runs the top-level tests
of both builds on seed 1, without the runs on further seeds. The clear build's
top-level tests add no line or branch to the merge, because the rx_parse, csr
and verdict_buf unit tests already run the clear configuration of their units.

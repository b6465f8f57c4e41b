Design review
=============

The plan was reviewed before design work started, by reviewers who had only
the requirements and the plan. They worked concrete cases through it and
reported faults they could show. A second review of the sequencing and line
path added S1 to S6, a review of the per-channel drain added D1 to D14, a
review of the sequencing core's event arbitration added A1 to A7, a review of
the registered gap lookup added G1 and G2, and a review of the drain's timing
changes added D17 and D18. A proof of the select found A8 and A9, and a review
of its ripening-order grant added P1 and P2. A review of the line release
streams, which let a line release several packets at once and take
dispositions in any order, added V1 to V6, and a review of the drain's lead
lane added Q20 to Q23. A review of the round-robin order of loss reports and
of the range read when a request's frame is built added L1 to L9, a review of
the front stream, which sends the first message of a pooled delivery, added M1
to M5, and a review of the sequencing core's park, with the order of line A's
and line B's verdicts by their verification cycle, added K1 to K11. A review
of the drain's four lead lanes added Q24 to Q27, and a review of one-step
releases beside the running release (K3) added K12 to K16. A review of the
line-stale periods added T2 to T5 to the fault T1, and a review of the
reorder's cell allocation added H2 to H5 to the fault H1. Q24 is not fixed, and its
row says so. The architecture carries every fix listed here, except
where a row says otherwise.

The last column names the tests and runs that cover each finding. The protocol models
in ``model/`` have run, and their results are in the architecture, section
Protocol models.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 24

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A frame ends two blocks early. AES, GHASH and the verdict buffer still
       expect the announced blocks and take them from the next frame, and
       every later packet on that line fails.
     - high
     - The parser pads a short or MAC-errored packet to its announced length
       with filler blocks and a dummy tag, holds ``tready`` low meanwhile, and
       marks it failed.
     - top-level ``truncation`` (later frames on the line verify), rx_parse unit test (truncation at every beat, then a good frame)
   * - R2
     - Under MAC backpressure or sparse pacing, keystream issued from the
       header runs ahead of its ciphertext with nowhere to wait. The tag still
       verifies, so wrong plaintext is delivered as authentic.
     - high
     - J0 at the header, counter k when ciphertext block k is accepted, and a
       fixed delay FIFO of the AES depth.
     - aes_ghash unit test (sparse record pacing), top-level ``basic`` (long frames, MAC pacing, output backpressure)
   * - R3
     - A fill is decided one cycle after the store of the packet above it.
       The drain reads that packet's cell before the writer has written it and
       outputs the cell's previous contents.
     - high
     - Written flag per cell, cleared at allocation and set when the write
       lands. The drain waits on an unwritten cell.
     - pipeline model, reorder unit test (release in the cycle after the store), top-level ``drain_fill``
   * - R4
     - A flush returns a channel's cells to the free list while a decided
       store still waits in its verdict buffer. Another channel gets the cells,
       and the late write overwrites its data.
     - high
     - A flush detaches the chain as a discard run, which frees each cell only
       once it is written and outputs nothing.
     - pipeline model, reorder unit test, top-level ``flush`` (stores held behind output backpressure, a second channel storing)
   * - R5
     - A 40 us retransmission on a line-rate channel leaves about 845 packets
       held. With one deliver queue in decision order, every channel waits
       behind the drain and the MAC FIFOs overflow.
     - high
     - Deliver serves three sources and keeps order per channel. A channel
       with a pending drain stores its in-order packets and releases them as
       runs.
     - top-level ``throughput`` (no MAC FIFO overflow, server delay 1500 cycles, not the full 40 us) and ``drain_queue`` (400 held packets)
   * - R6
     - After a publisher restart, the lagging line's old copies fall outside
       the new window and reset the session again, so data is delivered twice.
       Old copies inside the new window open false gaps.
     - high
     - Hold-off after a reset, during which line packets in the old window
       are stale. Line R may only fill an open gap.
     - seq_arb unit test, top-level ``restart`` (forward jump and restart at 1, line skew, late old replies)
   * - R7
     - With independent sources, a channel's s on line A waits behind another
       channel's long packet while its s + 1 on line B is ready, and s + 1 goes
       first.
     - high
     - Per-channel tickets in decision order. A record starts only with the
       channel's next ticket.
     - pipeline model, deliver unit test (tickets across three sources), top-level ``loss_peer`` and every top-level test through the reference model
   * - R8
     - B's packet loses the shared key port to A's, slips a cycle and then
       waits behind all of A's beats, which makes 25 cycles.
     - high
     - One key RAM copy per line, message-level interleaving at the output,
       idle path of at most 21 cycles, messages of at most two beats in the
       throughput mix.
     - top-level ``throughput``: latency 16 to 21 cycles
   * - R9
     - A LOST event waits while its entry is closed by a reply and reused by
       another channel. The event then declares the new gap lost without a
       peer wait.
     - medium
     - Generation per entry, bumped at allocation and carried in every event.
       seq_arb discards an event whose channel, generation or state no longer
       matches.
     - models, seq_arb unit test (race forced), formal proof of the generation check
   * - R10
     - At 5 Gb/s of replies and a 40 us round trip, single-sequence gaps need
       169 outstanding requests against 16 slots.
     - medium
     - None in hardware. The budget states the operating point (ranges of at
       least 11 sequences on average, or a shorter server delay), and the
       32-cycle bound assumes a free slot.
     - top-level ``throughput`` (loss model stated) and ``gap_table`` (table and request slots full)
   * - R11
     - 16 one-byte messages in a 128-byte packet need 16 output beats, more
       than the output can carry at full line rate.
     - medium
     - The specification bounds the no-drop target at 15 output beats per
       128-byte packet.
     - top-level ``throughput`` message mix and ``tiny`` (18 one-byte messages per packet)
   * - R12
     - A zero-message peer fill with a same-cycle line A event reaches its
       first released beat in 9 cycles against 8.
     - medium
     - The drain issues its read in the cycle of the release decision and may
       take a writer's slot. The limit counts from the later of the verdict
       and the write of the released packet's first cell.
     - top-level ``timing`` and the latency probe: 4 to 5 cycles, 8 with a same-cycle line A event
   * - S1
     - A d = 0 copy arrives while the channel has a drain pending and packets
       held above its gap. Stored at the tail, it lands behind higher
       sequences.
     - high
     - Store it at the chain head and detach it at once with what the closed
       gap uncovers. The lowest gap keeps no insertion point.
     - pipeline model, seq_arb unit test, top-level ``drain_fill``
   * - S2
     - A corrupted UDP length announces more text than the verdict buffer
       can hold, and the line path falls out of step.
     - high
     - The parser refuses a packet over 1440 text bytes (``TOO_LONG``), or one
       whose UDP length disagrees with the IPv4 total length (``IP_FORMAT``),
       before the descriptor goes out.
     - rx_parse unit test, top-level ``udp_length``
   * - S3
     - A held heartbeat has no data, so without a cell it cannot be chained,
       and if its cell is never completed the drain waits on it forever.
     - high
     - A heartbeat reserves exactly one cell, its writer completes the cell
       with no data, and the drain frees it without output.
     - pipeline model, reorder unit test, top-level ``heartbeat_gap``
   * - S4
     - A burst of heartbeats needs no beat credits and overflows the
       descriptor FIFO.
     - high
     - A packet credit per descriptor, alongside the beat credits.
     - rx_parse unit test (credit exhaustion), top-level ``heartbeat_flood``
   * - S5
     - One drain queue serves every channel. A channel that closes a gap just
       after another channel released a long backlog waits behind the whole
       backlog, and its later in-order packets wait too.
     - medium
     - Per-channel drain queues, read by a short lane (whole records) and a
       long lane (one packet per turn), each with its own deliver source. A
       channel's records are in one lane at a time.
     - pipeline model, reorder unit test (three long runs sharing the long
       lane, short releases during a 300-packet backlog), top-level
       ``drain_queue`` (run gap 3 cycles against 8)
   * - S6
     - The host commits a wrong key. The slot stays valid, every packet of
       that epoch fails, and a commit into a valid slot is refused, so the key
       cannot be replaced.
     - medium
     - Retire command (``KEY_CMD_RETIRE``) empties a slot so that it can be
       committed again.
     - protocol model key run, key_store unit test, top-level ``keys``
   * - D1
     - A 40 us backlog of a line-rate channel ends thousands of cycles after
       its release. Every in-order packet of that channel behind it is one
       more drain item, and a 512-entry item pool runs out at the no-drop
       limit of 15 beats a packet. The channel's verdicts then stall both
       lines.
     - high
     - A run is recorded at its first cell's handle, so runs never run out
       of items. Only markers take pool entries.
     - reorder unit test (thousands of runs in the random phase, markers
       behind a 300-packet backlog)
   * - D2
     - The reserve of a shared item pool covers one follow-up chain. A
       second session reset with many gaps, while output backpressure holds
       the first chain's items, overflows the pool.
     - high
     - Markers alone need room. The room flag is global and clears while
       fewer than 80 marker entries are free, which covers one loss marker
       per gap entry, the reset markers and the ops in flight.
     - reorder unit test (markers with the output held until the room flag
       clears), pipeline model
   * - D3
     - The 8-cycle peer-fill figure held only for a short run with the short
       lane idle. A long run had no path from the list pipeline, and a second
       zero-message fill decided a cycle later waited for the first one's
       record.
     - high
     - A release of a channel with nothing waiting starts at once in either
       idle lane, long runs included. The specification states the conditions
       of the 8-cycle figure.
     - reorder unit test (release into an idle drain, short release during a
       backlog: 2 cycles to the first beat), top-level ``timing`` and
       ``drain_queue``
   * - D4
     - With a two-line-message counter per lane, an in-order line packet
       waited for a short-lane message and then a long-lane message, 25
       cycles against 24.
     - high
     - One counter for the drain as a whole. The drain's turn goes to one
       lane by the lane rule.
     - deliver unit test (all sources saturated: at most one drain message
       passes a waiting line), top-level ``throughput``
   * - D5
     - Masking each event source by its own channel's room flag blocks the
       single gap event register, the flush and the exhaust request, so a gap
       of another channel is not declared lost within its bound.
     - high
     - Runs need no room, and the marker room flag is global, as before.
     - seq_arb unit test, top-level ``gap_table``
   * - D6
     - The bound on a new record's first read counted cells at four beats
       each and left out turns given to channels further into their records.
     - medium
     - The bound is stated in records, packets and messages, with the turns
       of both groups and the waits of the records ahead.
     - specification, section Release order across channels
   * - D7
     - A packet that follows a loss marker by one cycle counts as in order for
       the latency target, but the marker's ``drain_done`` has not reached
       the sequencer, so the packet is stored and misses 24 cycles.
     - medium
     - A packet counts as in order only when the channel's previous record
       had left the output by its last input beat.
     - specification, section Targets
   * - D8
     - A marker released while its channel's long record is still in the long
       lane takes the fast path and blocks the short lane.
     - low
     - The fast path needs no undelivered record of the channel in either
       lane.
     - reorder unit test (a marker of the draining channel, then another
       channel's release, 2 cycles to its first beat), pipeline model
   * - D9
     - The cycle of the fast-path read was stated two ways.
     - low
     - In the cycle of the release decision, everywhere.
     - architecture, section Reorder buffer
   * - D10
     - The plan had no source for the cells of a run between two gaps.
     - low
     - seq_arb's cell count per gap entry for the segment above the gap, above
       the highest gap, or of the single packet.
     - reorder unit test (a record of more than four cells on the short lane
       is an error), seq_arb unit test
   * - D11
     - The link write of a list append needs a second write port.
     - low
     - Item entries and item links are separate 1R1W RAMs, listed in the RAMs
       table.
     - architecture, section RAMs
   * - D12
     - Two drain records ending in one cycle, one without beats, would need
       two ``drain_done`` in one cycle.
     - low
     - The end of a record without beats takes an arbiter turn.
     - deliver unit test (record ends counted per channel)
   * - D13
     - With released backlogs held for long, "the channel holding the most
       cells" could name a channel with no gap.
     - low
     - The count is of cells above gaps, not yet released.
     - specification, section Resources
   * - D14
     - The Sequencing core table still delivered the synchronising packet and
       the session-reset packet directly.
     - low
     - Both rows updated.
     - architecture, section Sequencing core
   * - A1
     - A low-priority source that became due while its own channel ran a long
       release held every verdict until that release ended, 33 cycles in the
       case shown, although it could not use the free cycles itself.
     - high
     - A ripe source holds the other sources back only in cycles in which it
       is eligible (channel not busy, marker room), so verdicts keep the
       cycles it cannot use. The wait bound is derived again for this rule.
     - seq_arb unit test (wait-bound assertion, directed release with a ripe
       gap event of the same channel and verdicts of other channels)
   * - A2
     - Two interleaved release chains take every decision cycle, so verdicts
       wait for the shorter chain, outside any low-priority wait. The plan
       stated that the latency and peer-fill budgets held there.
     - high
     - No change to the arbitration. The specification's Targets state that
       the latency and peer-fill limits hold while at most one channel's
       held data is being released, and how long an overlap delays packets.
     - specification, section Targets
   * - A3
     - The bound was stated per channel's drain room, but the drain's room
       flag is global, so a gap event of a channel with nothing queued waits
       whenever markers of other channels fill the reserve.
     - medium
     - The bound counts only cycles with the marker room flag set,
       cumulatively, as the age does, and the specification says so.
     - seq_arb unit test (wait-bound assertion)
   * - A4
     - The loss-report bound for k declarations in one cycle ignored the
       reports, re-posts and evictions already queued in the gap table's one
       event register.
     - low
     - The bound counts every report or eviction issued ahead of the gap's
       own, (n + 1) x 440 cycles.
     - specification, section Gaps
   * - A5
     - The plan did not say how two verdicts of different channels in
       consecutive cycles allocate the last free gap entry, handle or cells.
     - low
     - Allocation happens at the decision stage, and the offered entry and
       handle exclude those taken by the decision of the cycle before. The
       architecture states it.
     - gap_mgr assertion on the offered entry, seq_arb unit test (model check
       of an entry allocated twice, table-full phase)
   * - A6
     - A follow-up step is read in the cycle in which the close of the gap
       below it may still change the gap table.
     - low
     - A follow-up step reads only the next entry, whose first flag alone may
       lag and is not used. The architecture states it.
     - seq_decide assertion on the loss marker's sequence, seq_arb unit test
   * - A7
     - A flush and a loss declaration of one channel in one cycle now meet in
       an order that depends on the arbiter, with different counters and
       output.
     - low
     - Added to the specification's Where requests meet: the order is free,
       the loss is reported and delivered before the flush, or not at all.
     - specification, section Where requests meet (no directed test)
   * - D15
     - The sequencer reserves every cell. With the reservation at zero, the
       last free cell can sit in the handle register or in the idle writer's
       prefetch register while the other writer needs it for a store already
       accepted, and the drain waits for that store. Found by the reorder unit
       test, not by the review.
     - high
     - A waiting writer takes the cell held for another client when no free
       cell is left.
     - reorder unit test (seed 2 stopped before the fix), top-level
       ``reorder_full``
   * - D16
     - A pop of a channel's last item for the long lane met a push onto the
       same channel. In the next cycle, before the popped item reached its
       slot, the channel's new short head went to the short lane and left
       ahead of the older long record. Found by the random top-level test
       (seed 7), not by the review.
     - high
     - No pop of a channel in the cycle of a push onto it, and no pop of a
       channel while a pop of it is in flight.
     - random top-level test, seed 7, and the reorder's ticket-order assertion
   * - A8
     - An exhaustion request named the fullest channel anew in every cycle.
       Decisions of two channels in turn could keep the fullest one busy in
       every cycle, so the ripe request was never eligible and its wait passed
       the bound. Found by a proof of the select alone, not by the review.
     - medium
     - An exhaustion request keeps the channel it named first until it is
       granted, as gap events and flushes do.
     - held-channel assertion of the select and ``low_wait`` in every
       simulation, seq_arb unit test
   * - A9
     - Ripe sources were granted in turn after the one granted last. A grant
       made while a waiting ripe source was not eligible moved the turn back
       ahead of it, so it could be passed three times against the two that
       the wait bound allows. Found by a proof of the select alone, not by
       the review.
     - medium
     - Ripe sources are granted in the order in which they ripened, and a
       granted source goes behind the sources that are ripe when it ripens
       again.
     - proof of the select (``turn_passes`` in ``make formal``), ordering
       assertions of the select, seq_arb unit test
   * - G1
     - With the hit of the gap lookup registered in gap_mgr, the architecture
       said that no path ran through gap_mgr from port to port. The neighbour
       read and the free-entry pick still do, and the loop from the hit
       register through the park decision, the grant and the lookup is now cut
       at seq_arb's ports, so neither unit run times it whole.
     - low
     - The architecture names the remaining same-cycle paths and states that
       only the full-top synthesis run times the loop.
     - full-top synthesis (``make synth-bfh_top_enc``), unit synthesis of
       ``bfh_seq_arb`` and ``bfh_gap_mgr``
   * - G2
     - The specification did not say which ``PEER_WAIT`` and
       ``RETRY_INTERVAL`` a gap takes when a register write meets its opening,
       nor when a ``RETRY_LIMIT`` write acts on open gaps. The peer-wait
       deadline, formed from registers, takes the ``PEER_WAIT`` of the cycle
       before the open.
     - low
     - Added to the specification's Gaps and Where requests meet: a gap keeps
       the values it takes at its opening, the order is free for a gap that
       opens while the write lands, and ``RETRY_LIMIT`` acts at once on open
       gaps.
     - gap_mgr unit test (``PEER_WAIT`` written in the cycle before, in and
       after the open, and ``RETRY_LIMIT`` lowered during the peer wait and
       after the first request). Not tested at the top level.
   * - D17
     - The drain's pop picks were registered a cycle ahead of the pop and
       dropped whenever their channel's request fell. A release chain pushes
       onto its channel every second cycle, so the candidate fell in each push
       cycle and the chain's queued items waited until the chain ended. Two
       interleaved chains also held off every long-lane pop. Found by a review
       of the timing change, no data fault.
     - medium
     - The picks ignore pushes and a candidate is held through a push onto
       its channel, while the pop itself still waits for the full request.
     - reorder unit test, release chain phase (beat gaps of one chain, of two
       interleaved chains and of a queued long run)
   * - D18
     - Two drawn mutant rows were rewritten to new text when their lines
       changed, which made them new faults that no draw had chosen.
     - low
     - The rows keep their drawn text. Row 31's line stays in the splitter,
       and row 23, whose line is gone, leaves the table for a new draw.
     - mutant table
   * - P1
     - The architecture said that a ripe source is passed only by a source
       that ripened before it and that a granted source goes behind the others
       when it ripens again. A source that ripens in the same cycle with a
       lower index also goes first, and a source that ripens again goes ahead
       of sources that are not yet ripe. The wait bound is not affected.
     - low
     - The architecture states the order as the select keeps it.
     - proof of the select (``turn_passes`` in ``make formal``)
   * - P2
     - The proof of the pass count counted a pass only in a cycle in which
       some source was granted, so a select that granted nothing while three
       ripe sources were eligible, and so held the core, still passed it and
       the seq_arb unit test, which never has three ripe sources eligible at
       once. The committed select grants in that case.
     - medium
     - The pass counter of the proof counts every cycle in which a ripe source
       could have been taken and was not, whether or not another source is
       granted.
     - proof of the select (``turn_passes`` in ``make formal``); no test brings
       three ripe sources to eligibility in one cycle
   * - V1
     - With two release streams bound on arrival and sharing stores and
       deliveries, an in-order delivery queued behind a whole packet whenever
       both streams were busy: behind a 1400-byte store after two parked
       stores of a releasing channel (output idle, about 80 cycles over the
       limit), behind a 1400-byte delivery when the host held the output
       while both streams held long deliveries of two other channels, and
       behind a long packet just started because the work count took whole
       packets rather than what was left of them.
     - medium
     - Stores run on a store engine of their own, so they never hold a
       delivery. Deliveries have three streams, and a delivery takes a free
       stream, one with no unfinished delivery and an empty deliver splitter
       (``src_idle``). Only with all three holding deliveries of three other
       channels does it wait, in the line's pool in decision order, and the
       first stream to hold no delivery takes the oldest. The latency row
       names that case. The plaintext RAM is split into two banks by beat
       parity, so the four engines need no RAM copies.
     - verdict_buf unit test, phases behind stores, behind two long
       deliveries under backpressure and three streams busy; top-level
       ``latency_mixed``, ``latency_streams``
   * - V2
     - The draft latency row excused the rest of packets that arrived earlier,
       messages of released records and later messages while a packet waits
       for its ticket, none of them bounded. Under it the one-stream design
       passed ``latency_mixed``, because every remaining message of the long
       packet counted. The literal condition of the issue, only the message
       in progress, cannot hold when two first messages are ready in the same
       cycle behind a message that is still leaving.
     - medium
     - The row counts only the message in progress, of any length, and the
       first messages, lead lane messages and due turn that were ready before
       the packet's first message, at most one from each other source. The
       residual case of V1 is named. The bounded clause goes to the lead for
       the customer's confirmation.
     - top-level ``latency_mixed``, ``latency_message``, ``latency_streams``;
       deliver unit test (no grant passes a first message that could go)
   * - V3
     - A peer fill that leaves directly on a line stream also waits behind
       first messages that were ready before it, which neither peer-fill row
       allows. A fill ready 6 cycles after its verdict behind a two-beat
       message, a lead lane message and a due turn leaves 2 cycles late.
     - medium
     - The peer-fill row takes the same bounded clause as the latency row.
       The row belongs to the drain's part of the specification, and the
       lead sets both rows together.
     - top-level ``timing``, ``drain_queue`` (peer-fill figures)
   * - V4
     - The units table gave deliver six sources while Deliver and ordering
       had seven, and the worst-wait figure depended on the count.
     - low
     - The units table gives nine sources, three streams of each line and
       three drain lanes, as the design now has.
     - document only
   * - V5
     - The rule that a message is never interrupted had no exception for a
       reset, which abandons the message in progress without ``tlast``.
     - low
     - Message output states the reset exception.
     - top-level ``reset``, ``reset_clear`` (reset in mid-traffic)
   * - V6
     - The flop estimate of the second stream left out its four-beat queue
       and came to at least 3,400 flops, not about 3,000.
     - low
     - The architecture gives the flops of the revised verdict buffer item by
       item and the register count of its synthesis.
     - ``make synth-bfh_verdict_buf`` (register count)
   * - Q20
     - The lead lane took a released item only when it was idle, and a fourth
       release found the short, long and lead lanes busy. Fills on channels 1
       to 3 in quick succession kept all three lanes, and channel 4's
       zero-message fill queued its one-cell run for the short lane behind
       channel 1's four packets, at least 16 beats, against a limit of 8
       cycles.
     - medium
     - An item released for a channel with nothing in the drain takes the
       lead lane when it is free, otherwise an empty short or long lane, and
       otherwise waits in the lead lane's queue, in release order (one per
       channel at most). The lead lane reads only the first packet of each.
       The remaining wait, the first packets of items that entered the lead
       lane earlier, is stated in the peer-fill budget and listed as a known
       issue.
     - reorder unit test, lead phase (four runs released in quick
       succession, a long run handed to the long lane) and random traffic
   * - Q21
     - A fresh item in the short or long lane took deliver's turn of those
       lanes, which falls due only after two line messages, so the budget's
       allowance for deliver's turn order exceeded the 4 cycles of slack
       that the drain's idle path leaves.
     - medium
     - A fresh item takes the lead lane, whose messages count as first
       messages at the output, whenever that lane is free. Only while it is
       taken does a fresh item use an empty short or long lane, because
       queueing it behind the lead lane's packet would cost more. The waits
       that remain are stated in the budget and listed as a known issue.
     - reorder unit test, lead phase; the order of first messages at deliver
       is the line release work's
   * - Q22
     - A zero-message fill releases a packet stored one cycle earlier, whose
       cell is written only after its beats reach the writer and its slot
       comes round, about 12 cycles after the fill's verdict. The budget
       counted from that write, the Target row from the verdict.
     - medium
     - The Target row counts a zero-message fill from the later of its
       verdict and the write of the released packet.
     - reorder unit test (release in the cycle after the store); top-level
       ``drain_fill``
   * - Q23
     - The specification's order at the output still gave two drain lanes, so
       the place of lead-lane messages was not stated.
     - low
     - "Release order across channels" gives the output order with the lead
       lane's messages among the first messages.
     - specification text, no test of its own
   * - Q24
     - A lead lane holds a record's whole first packet. While one long line
       message holds the output, fills of four idle channels start runs
       whose first packets have six 4-beat messages each in the four lead
       lanes, and a fifth channel's record waits in the queue. The lanes'
       messages leave in the order in which they became ready, so the queued
       record starts only once a lane has passed its sixth message and then
       waits for the other lanes' heads as well. About 13 messages beyond
       the allowed one per source, 55 cycles net against 8.
     - high
     - Not fixed. The known issues and the architecture (Drain, Budgets)
       state the wait. A lead lane that carries only the first message of
       its record's first packet, with the rest read by the long lane behind
       a ``skip_first`` lead-in, and a queue that gives a lead lane only to
       a record whose channel's earlier records can go, would remove it.
     - reorder unit test, lead phase (a seventh run released while every
       lane is held starts only after deliver empties a lead lane); no
       top-level test builds the case
   * - Q25
     - The specification's row for the first read of a queued record named
       only the records queued ahead of it. The first record in the queue
       got no wait at all, although it waits until one of the packets in the
       lead lanes has passed to the output.
     - medium
     - The row counts k + 1 lead-lane packets for a record with k records
       queued ahead of it, the packets in the lead lanes at its queueing
       included, each of which can wait for its own channel's earlier
       records.
     - specification text; reorder unit test, lead phase
   * - Q26
     - Every message of a marked packet of the short or long lane ranked
       with the first messages. Its second message, ready before an
       in-order packet's first message, went ahead of it, and the latency
       target allows no later message of another packet.
     - medium
     - Deliver ranks only the first message of a marked packet with the
       first messages, and the packet's later messages wait for the lanes'
       turn. That first message is a first message of another packet, which
       the Targets allow, so they are unchanged.
     - deliver unit test (marked packets behind a long line packet, no
       grant passes a first message that could go, later messages of marked
       packets counted with the drain messages between line messages)
   * - Q27
     - The architecture said that six records of idle channels start at once
       while one long message holds the output. When that message comes
       from a lead lane, as in case f of ``release_overlap``, only five
       more start at once.
     - low
     - The architecture gives six records in all, five besides the one
       whose message holds the output.
     - document only; top-level ``release_overlap`` case f
   * - L1
     - After an eviction, a report was loaded at once and the next eviction
       waited for the register to stay empty for five cycles, which never
       happens while reports are pending. A second eviction, and the line
       parked behind it, waited for every pending report, up to about 28,000
       cycles.
     - medium
     - The eviction timer runs in every cycle in which no eviction is held.
       After an eviction a pending report loads next, and an eviction then
       waits for at most that report. A report waits for at most 128 events,
       and the specification states 56,760 cycles for a report and 885 for an
       eviction.
     - formal ``gap-report`` (``report_cost``, ``report_evict_wait``),
       bfh_gap_evt assertion on the events loaded ahead of a loss, top-level
       ``gap_table``
   * - L2
     - The upper part of a split got no request when the parent's request was
       still pending in the gap table, or when the split came in the cycle the
       request was issued.
     - medium
     - A pending request is copied into the upper part. A split in the cycle
       of the issue marks the lower part, because the request read the range
       before the split, so its frame keeps the request's end.
     - gap_mgr unit test (split under a pending request, split in the issue
       cycle)
   * - L3
     - With every slot busy, the upper part's own request found no slot, and
       the lower part's frame asked only for the lower part, so the upper
       part could be declared lost without having been asked for.
     - high
     - A split no longer makes a request. The lower part's frame keeps the
       end of the request's range and is trimmed from below only, so one
       frame covers both parts.
     - gap_mgr unit test (split flag of the range read), retx_if unit test
       (trim phase, frame of a split gap)
   * - L4
     - The fill tolerance counted from the verdict, which can wait for other
       events before its decision, and gave no rule for a flush or loss
       declaration near the read.
     - medium
     - The specification states at the ports that a sequence that has left
       the output is never asked for, and lists a fill, flush or loss
       declaration in the last 4 cycles before the first beat among the
       meetings whose order is free.
     - top-level ``retry_range`` (the reference model's check of each request
       against delivered sequences), gap_mgr unit test (read in the cycle of a
       fill)
   * - L5
     - The counters did not say how a request without a frame counts, so
       ``REPLY_PARTIAL`` could exceed ``REQ_SENT``.
     - medium
     - ``REPLY_PARTIAL`` counts only slots that had sent a frame, and a
       request without a frame counts in no counter.
     - retx_if unit test (trim phase counter checks)
   * - L6
     - The interface did not say that an eviction leaves the report pointer
       alone, and its 440-cycle case ignored an eviction issued after the
       declaration.
     - medium
     - The interface states both, and the 440 cycles hold when no report or
       eviction is issued ahead.
     - formal ``gap-report`` (``report_start``); specification text
   * - L7
     - The test plan's loss model counts as ahead only declarations due
       earlier, which round robin does not follow.
     - medium
     - The specification counts every report or eviction issued between the
       declaration and its report, at most 128. The model belongs to the test
       plan and is not changed by this revision.
     - specification, section Gaps; the model's count is open
   * - L8
     - A split in the cycle of the range read gave a frame for the whole
       range and a second frame for the upper part.
     - low
     - A split after the gap's request is made gives the upper part no
       request of its own, so only the frame of the whole range leaves.
     - gap_mgr unit test (no request of the upper part after a split under an
       issued request)
   * - L9
     - Gaps still counted the retry limit in requests sent, while a request
       without a frame also counts.
     - low
     - Gaps and the ``RETRY_LIMIT`` row of Where requests meet count requests
       made at the deadlines.
     - specification text; gap_mgr unit test (limit writes)
   * - K1
     - The select let a verdict that could be granted wait 12 cycles, and the
       park's candidate went ahead of the ports. With a release running, the
       park offering a candidate and a verdict at the other port, an in-order
       packet was decided five cycles late and its first beat left at cycle
       26, against 24. A peer fill in its place missed 8 cycles by 3.
     - high
     - Follow-up steps, eligible ripe sources and deferred-loss starts go
       first, then the two ports in turn. The park's candidate takes the
       slots that no port wants, and goes ahead of the ports after four port
       grants. A verdict of a free channel always goes to a decision. Such a
       verdict at a port is granted at most three cycles late, two more for
       each ripe source or overdue park turn, and any verdict within 16
       cycles (``VerdictWait``).
     - ``verdict_wait`` assertion of the select in every simulation; seq_arb
       unit test, overlap phase (wait of other channels' verdicts measured);
       top-level ``release_overlap`` latency figures
   * - K2
     - The verdict buffer preloads the oldest packets without a disposition.
       Parked packets keep their slots without one, so three parked packets
       of a line take all three release streams' preloads, and a peer fill
       of another channel leaves three cycles later than the budget.
     - high
     - seq_arb reports the slots whose verdicts are parked (``parked_o``),
       and the verdict buffers load none of them ahead. A list head's bit
       falls when the head enters the decision stage, a cycle before its
       disposition, as the verdict buffer checks. A head that waits again is
       reported again from the next cycle. The bits are connected in the
       core.
     - verdict buffer unit test (park bits driven freely); seq_arb unit test
       (a bit is set only for a verdict without disposition and is low in
       the cycle before the disposition); the verdict buffer's check in
       every top-level test
   * - K3
     - A store behind a pending drain starts a release, and only one release
       runs at a time. A peer fill of a channel whose previous records are
       still leaving waits for another channel's release, up to about 250
       cycles for a restart over 62 gap entries, against 8 cycles plus its
       own channel's records.
     - high
     - A one-step release (a store behind the pending drain, with one run or
       detach step) whose slot is taken puts its step in a second follow-up
       register, the short register, and the step is offered in the cycle
       after its decision (K12 to K16). The architecture (One release at a
       time, Source order, Low-priority sources) gives the rules and the
       bounds derived again. Only a session reset, or a one-step release
       that finds the short register taken, still waits for the slot.
     - seq_arb unit test, short phase (a restart over 20 gaps with the
       one-step releases of two other channels beside it, the short step's
       delay measured and checked with idle ports); short-step wait
       assertion in every simulation
   * - K4
     - A park of 32 entries per line could fill. A full park held its port's
       verdict of a free channel, and the port order rule then held the
       other line's copy of that channel and every verdict behind it, so
       both lines waited for one channel's release.
     - high
     - Each line's park has an entry for every packet slot of its verdict
       buffer, named by ``pkt_id``, so every verdict has its entry and the
       park never fills. A line waits only for its parser's credits.
     - park assertions; seq_arb unit test, whose stimulus hands out packet
       slots as a verdict buffer does; the failover case with a full line
       park on one line
   * - K5
     - A fill that parked behind its channel's deferred loss release lost to
       the later declaration of the gap it fills, and the sequence was
       reported lost although it was verified before the gap's deadline.
     - high
     - seq_arb reports the channels with parked verdicts (``gap_hold_o``),
       and the gap table declares none of their gaps lost until those
       verdicts are decided. The specification adds the wait to the
       declaration. Parked heads that wait for the release slot take it in
       the order of their requests with the deferred loss starts, so the
       wait is bounded.
     - seq_arb unit test (loss schedule less the held cycles, with the gap
       table's hold driven by the park, and the queue phase); hold-length
       assertion of seq_arb in every simulation; gap_mgr unit test and loss
       bound proof (hold driven freely)
   * - K6
     - The derived queueing of a deferred loss marker within 362 cycles, and
       the specification's 440, did not hold. Entries freed while the marker
       waited could be allocated and declared lost again by channels that
       the round robin served first, and the marker came after about 480
       cycles.
     - medium
     - Deferred starts are served in the order of their deferrals. A channel
       that waits for its start is releasing and opens no gap, so the
       releases ahead of a marker hold at most the E entries. The marker is
       queued within 620 cycles when another release runs, and within 1,004
       when parked heads also wait for the release slot. The specification
       states that figure beside the 440 cycles of the count.
     - assertions on the queue of deferred starts and on the deferred
       marker's wait in every simulation; seq_arb unit test, queue phase
       (thirty queued resets ahead of a deferred marker)
   * - K7
     - A flush after a deferred declaration cleared the deferred release, so
       the marker of a reported loss was never delivered, which the
       specification did not allow.
     - medium
     - The specification's Where requests meet states the outcome: the loss
       stays counted and the flush discards the marker.
     - seq_arb unit test, whose model keeps a deferred lost gap until its
       start and drops it at a flush
   * - K8
     - The plan did not say how a flush discards a channel's parked verdicts
       across both parks, what happens to the candidate and the flags, or to
       verdicts that arrive after the flush.
     - medium
     - The flush records the channel's list count. That many heads are then
       decided as drops without a counter through the normal pick, later
       verdicts are not discarded, and the flush clears the channel's flags.
     - park assertions; seq_arb unit test, overlap phase (flush of a
       channel with parked verdicts)
   * - K9
     - The park depth left out replies on line B and the copies that park
       behind their parked peer copies, so the stated drain did not hold, and
       the smallest heartbeat was given as 86 bytes.
     - medium
     - The park covers every packet its verdict buffer holds (K4). The depth
       section gives the 84-byte heartbeat, replies and the drain with both
       copies parked.
     - document
   * - K10
     - The verification cycle was taken at seq_arb's port. While a port was
       held, or while verdicts waited in a verdict buffer, a copy verified
       later on the other line could win.
     - medium
     - seq_arb takes each line's verdict strobe and keeps a queue of each
       line's verification cycles. A state-changing verdict leaves its port
       only while the other line holds no verdict verified before it, so the
       lines' verdicts leave in verification order.
     - seq_arb unit test (each channel's decisions checked against the
       verification cycles of every verdict verified, also those not yet
       offered); top-level ``failover_clear``, which an earlier state of the
       park failed with winner inversions
   * - K11
     - The counter classes were said to include replies that fill no gap,
       which needs a gap lookup that the ports do not have.
     - medium
     - LATE is a reply below ``next``, above ``highest`` or of a channel that
       is not synchronised, which needs no lookup. A reply that needs one is
       state-changing and parks while its channel releases.
     - classify assertions; seq_arb unit test (late replies during releases)
   * - K12
     - The short step took the park's turns and waited while its channel was
       busy after its own fill, so a fill behind its pending drain was
       released two cycles late with idle ports, and a third channel's
       fill that found the short register taken could be passed by port
       verdicts until it waited for the slot again.
     - high
     - The step is offered in the cycle after its starter's decision, free
       of that decision's busy flag as a follow-up step is, which is never a
       cycle of the running release. It goes as a follow-up step when the
       slot is free for its channel, and on the park's source otherwise,
       where only port verdicts can take the cycle. A port verdict does not
       take the short register while a parked head waits for it.
     - seq_arb unit test, short phase (a fill and an in-order packet behind
       their pending drains while another channel restarts, each released
       in the cycle after its decision, and a third channel's fill);
       short-step wait assertion in every simulation
   * - K13
     - The plan did not say what the short register holds. A closed gap's
       entry can be given to another channel before a waiting step reads
       it, and its segment count would then be wrong.
     - high
     - The register holds the run's handle and cells, or the entry of the
       next gap, which stays the channel's while the step waits. The closed
       entry is not used, and the step reads the next gap's state at its own
       decision.
     - seq_arb unit test (model check of every run's packets and cells,
       short phase with fills that close a gap, and a fill whose detach
       reaches a lost gap beside a restart and defers its loss)
   * - K14
     - A queued deferred start waited for its own channel's short step, up to
       about 50 cycles that the marker and hold figures did not count.
     - medium
     - The step of a channel whose deferred start is at the front of the
       queue goes as a follow-up step, since the slot is then free for its
       channel, so the start waits at most two cycles more.
     - marker and hold assertions in every simulation
   * - K15
     - The outcome of a flush that meets a stored packet whose short step
       waits depends on the select's cycles, which the ports do not show.
     - medium
     - The specification's Where requests meet leaves the order free: the
       packet is delivered before the flush, or discarded and counted.
     - specification text; seq_arb unit test model follows the design's
       order
   * - K16
     - The hold's drain term of four or five cycles per parked verdict left
       out the port verdicts that are granted ahead of the park's candidate.
     - low
     - Each parked verdict is bounded by its pick and decision and the park
       source's turns, 36 cycles, which gives a hold of 5,578 cycles at the
       shipped size. The hold assertion checks it.
     - hold assertion in every simulation; seq_arb unit test, queue phase
   * - M1
     - A single front stream per line sent the first messages of pooled
       deliveries one after the other. A 1390-byte first message that waited
       for a 1438-byte message of the other line held the next led packet's
       first message for about 87 more cycles, and the latency row allows
       only one message from each other source.
     - high
     - The front stream has four slots, each a source of its own at deliver,
       and a led delivery takes a free slot. A fifth led delivery waits for a
       slot, which the architecture and the known issues name.
     - verdict_buf unit test, phases ``front_first`` and ``front_whole`` (a
       second pooled packet starts on another slot one cycle after its
       disposition); deliver unit test (eight slot sources, no grant passes a
       first message that could go); top-level ``latency_message``
   * - M2
     - A delivery sent whole by the front stream kept its pool entry, and so
       its channel's pool count, until the entry reached the head of the pool.
       The channel's next in-order packet then joined the pool without being
       led and waited for the later messages of the packets on the streams.
     - high
     - The channel's pool count drops at deliver's report of the whole
       packet, and the entry only keeps its place for freeing.
     - verdict_buf unit test, phase ``front_again`` (the next packet of the
       channel starts on the front stream one cycle after its disposition)
   * - M3
     - The front stream declined a delivery without text and one whose first
       message was malformed, so a heartbeat and the channel's next packet
       waited for the later messages of the packets on the streams.
     - medium
     - A slot sends such a packet whole, as its first beat alone, and deliver
       sends its record end and counts ``FRAMING``. Only a ticket that is not
       due declines a delivery.
     - verdict_buf unit test (front stream header and beat checks over
       random texts, half with a well-formed first message); deliver unit
       test (whole packets on the slots, damaged ones among them)
   * - M4
     - A stream read a led packet again from its first beat and discarded the
       first message at deliver, a third full-rate reader of the two
       plaintext banks for the length of that message.
     - medium
     - The stream starts at the beat that holds the second message, behind
       a lead-in beat whose length prefix reaches that message, and deliver
       sends none of the lead-in. Nothing is read twice.
     - verdict_buf unit test (the rest of each led packet checked beat by
       beat, lead-in included); deliver unit test (rests with lead-in beats)
   * - M5
     - The rule for a first message that fills the text left open which
       splitter counts ``FRAMING`` when the message count is not one.
     - low
     - The slot sends such a packet whole with its message count, and its
       splitter counts the error.
     - deliver unit test (framing counts per line, with damaged counts)
   * - T1
     - Every line and channel pair's last-seen time reset to 0 and was
       compared as soon as the channel was enabled and synchronised. With
       ``time_i`` at 2^31 when reset ends, a line that had not yet carried the
       channel was stale within one sweep of the synchronisation, so its
       ``STALE_B`` bit and ``irq_o`` rose and the channel's next gap skipped
       its peer wait. A flush and resynchronisation or an enable did the same
       when the line's last packet was old.
     - high
     - The first cycle in which a channel is enabled and synchronised starts
       a period. Both pairs take that cycle's time and clear their flags, and
       the channel's compares are skipped in that cycle and the next, whose
       reads may be older than the write.
     - ``stale_start``, ``stale_start_clear``; seq_arb unit test, line-stale
       phase
   * - T2
     - Holding the flags clear while a channel is disabled lost a stale peer.
       A packet already past the header check is decided after the disable,
       opens a gap, and the gap waits ``PEER_WAIT`` although ``STALE_B`` still
       reads 1.
     - medium
     - The flags are cleared only when a period starts, so a flag outlives a
       disable.
     - seq_arb unit test, line-stale phase part 3
   * - T3
     - With a ``STALE_TIMEOUT`` near 2^32 and a time step of more than one unit
       a cycle, the 32-bit difference wraps before it reaches the timeout, and
       a silent line is never reported.
     - medium
     - The pair times hold the low 33 bits of the time. Every 32-bit timeout
       is reached before the difference wraps while the time advances less
       than 2^25 units a cycle.
     - seq_arb unit test, line-stale phase part 4
   * - T4
     - The plan had no top-level test of ``STALE_A``, ``STALE_B``,
       ``IRQ_STATUS`` and ``irq_o``, nor a case with both lines carrying the
       channel a few cycles apart.
     - low
     - A top-level test with both cases on both builds.
     - ``stale_start``, ``stale_start_clear``
   * - T5
     - The specification did not say whether a line that is still silent in a
       new period becomes stale and sets its bit again.
     - low
     - The specification's Interrupts paragraph says when a stale period ends
       and that the line then becomes stale again once the timeout has passed.
     - seq_arb unit test, line-stale phase parts 2 to 4
   * - H1
     - The allocator refilled the line writers' prefetch registers ahead of
       the packet-handle register. A store decided in the cycle or two after
       another store found the handle register empty and was dropped and
       counted in ``REORDER_FULL`` with about 2000 cells free, so a held copy
       or a fill was asked for and declared lost, and a session-reset packet
       moved the reset to the next packet. A freed cell also joined the
       reservation count three cycles before it could reach the handle
       register, and the last unreserved cells could sit in the writers'
       registers while the handle register was empty.
     - high
     - Up to two registers are filled a cycle, the handle register first,
       from the bump pointer or from a free list of two balanced banks. A
       freed cell that finds its bank's RAM empty goes straight into the
       output stage and is reported to seq_arb a cycle after it is freed. An
       empty handle register with no cell in reach reclaims a writer's cell
       that no decided store needs. The reorder asserts that a handle is
       offered in every cycle in which seq_arb's count is at least one.
     - reorder unit test, allocation phase and per-cycle handle check;
       ``fill_interleave``, ``reset_fill`` and their clear forms
   * - H2
     - With the straight write refused while a read is in flight, pops could
       empty the output stage while a counted cell was still in the RAM, and
       a store was dropped with one cell unreserved.
     - high
     - The straight write goes behind the read in flight whenever the bank's
       RAM is empty, and the banks assert that the output stage holds a cell
       whenever the bank does.
     - reorder unit test, queue check; free list bank assertion
   * - H3
     - With one fill a cycle and the handle first, writer B is refilled only
       in a cycle without a store in which writer A needs nothing, and its
       wait grows to about 513 cycles.
     - low
     - Two fills a cycle, so no writer waits while two cells are in reach.
     - reorder unit test, writer wait count
   * - H4
     - With one fill a cycle and the handle first, a stored fill of more than
       one cell inside a run of stores waits for its writer's second cell and
       misses the peer-fill target by up to the length of the run.
     - medium
     - Two fills a cycle. A writer waits only while the free list holds at
       most one cell, which the Budgets and the known issues state.
     - reorder unit test, writer wait count (1,166 cycles with one fill, none
       with two)
   * - H5
     - Deadlock freedom said that a cell not yet written waits only for
       older stores on its store engine, and left out its writer's wait for a
       cell.
     - low
     - The item names that wait and why it ends.
     - architecture, Deadlock freedom

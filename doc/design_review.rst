Design review
=============

The plan was reviewed before design work started, by reviewers who had only
the requirements and the plan. They worked concrete cases through it and
reported faults they could show. A second review of the sequencing and line
path added S1 to S6. The architecture carries every fix listed here.

None of the planned tests below has landed yet. The column names the test that
will cover each finding, and it is updated as tests land. The protocol models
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
     - planned: top-level truncation and MAC error test (later packets on the
       line must still verify)
   * - R2
     - Under MAC backpressure or sparse pacing, keystream issued from the
       header runs ahead of its ciphertext with nowhere to wait. The tag still
       verifies, so wrong plaintext is delivered as authentic.
     - high
     - J0 at the header, counter k when ciphertext block k is accepted, and a
       fixed delay FIFO of the AES depth.
     - planned: aes_ctr unit test, top-level long-frame test with sparse pacing
       and output backpressure
   * - R3
     - A fill is decided one cycle after the store of the packet above it.
       The drain reads that packet's cell before the writer has written it and
       outputs the cell's previous contents.
     - high
     - Written flag per cell, cleared at allocation and set when the write
       lands. The drain waits on an unwritten cell.
     - pipeline model (run); planned: reorder unit test, top-level skew test
       with back-to-back store and fill
   * - R4
     - A flush returns a channel's cells to the free list while a decided
       store still waits in its verdict buffer. Another channel gets the cells,
       and the late write overwrites its data.
     - high
     - A flush detaches the chain as a discard run, which frees each cell only
       once it is written and outputs nothing.
     - pipeline model (run); planned: top-level flush under output
       backpressure with a second channel storing
   * - R5
     - A 40 us retransmission on a line-rate channel leaves about 845 packets
       held. With one deliver queue in decision order, every channel waits
       behind the drain and the MAC FIFOs overflow.
     - high
     - Deliver serves three sources and keeps order per channel. A channel
       with a pending drain stores its in-order packets and releases them as
       runs.
     - planned: throughput test with a 40 us round trip on a line-rate
       channel, no MAC FIFO overflow
   * - R6
     - After a publisher restart, the lagging line's old copies fall outside
       the new window and reset the session again, so data is delivered twice.
       Old copies inside the new window open false gaps.
     - high
     - Hold-off after a reset, during which line packets in the old window
       are stale. Line R may only fill an open gap.
     - planned: top-level restart tests (forward jump and restart at 1) with
       line skew and a late old-session reply
   * - R7
     - With independent sources, a channel's s on line A waits behind another
       channel's long packet while its s + 1 on line B is ready, and s + 1 goes
       first.
     - high
     - Per-channel tickets in decision order. A record starts only with the
       channel's next ticket.
     - pipeline model (run); planned: deliver unit test, top-level test with
       alternating winners and mixed lengths
   * - R8
     - B's packet loses the shared key port to A's, slips a cycle and then
       waits behind all of A's beats, which makes 25 cycles.
     - high
     - One key RAM copy per line, message-level interleaving at the output,
       idle path of at most 21 cycles, messages of at most two beats in the
       throughput mix.
     - planned: latency measurement (minimum and maximum) in the throughput
       test
   * - R9
     - A LOST event waits while its entry is closed by a reply and reused by
       another channel. The event then declares the new gap lost without a
       peer wait.
     - medium
     - Generation per entry, bumped at allocation and carried in every event.
       seq_arb discards an event whose channel, generation or state no longer
       matches.
     - protocol model and pipeline model (run); planned: seq_arb and gap_mgr
       unit test with the race forced
   * - R10
     - At 5 Gb/s of replies and a 40 us round trip, single-sequence gaps need
       169 outstanding requests against 16 slots.
     - medium
     - None in hardware. The budget states the operating point (ranges of at
       least 11 sequences on average, or a shorter server delay), and the
       32-cycle bound assumes a free slot.
     - planned: throughput test loss model states burst length and server
       delay; slot-exhaustion test (gaps still close or are declared lost)
   * - R11
     - 16 one-byte messages in a 128-byte packet need 16 output beats, more
       than the output can carry at full line rate.
     - medium
     - The specification bounds the no-drop target at 15 output beats per
       128-byte packet.
     - planned: throughput message mix; directed tiny-message test (may
       backpressure, never loses or reorders)
   * - R12
     - A zero-message peer fill with a same-cycle line A event reaches its
       first released beat in 9 cycles against 8.
     - medium
     - The drain issues its read in the cycle of the release decision and may
       take a writer's slot. The limit counts from the later of the verdict
       and the write of the released packet's first cell.
     - planned: peer-fill measurement, zero-message and message-carrying,
       with and without a same-cycle line A event
   * - S1
     - A d = 0 copy arrives while the channel has a drain pending and packets
       held above its gap. Stored at the tail, it lands behind higher
       sequences.
     - high
     - Store it at the chain head and detach it at once with what the closed
       gap uncovers. The lowest gap keeps no insertion point.
     - pipeline model (run); planned: top-level test, fill of the lowest gap
       during a drain
   * - S2
     - A corrupted UDP length announces more text than the verdict buffer
       can hold, and the line path falls out of step.
     - high
     - The parser refuses a packet over 1440 text bytes, or one whose UDP
       length disagrees with the IPv4 total length, before the descriptor goes
       out (LERR_TOO_LONG).
     - planned: rx_parse unit test and top-level corrupted-length test
   * - S3
     - A held heartbeat has no data, so without a cell it cannot be chained,
       and if its cell is never completed the drain waits on it forever.
     - high
     - A heartbeat reserves exactly one cell, its writer completes the cell
       with no data, and the drain frees it without output.
     - pipeline model (run); planned: top-level test with a heartbeat held
       above a gap
   * - S4
     - A burst of heartbeats needs no beat credits and overflows the
       descriptor FIFO.
     - high
     - A packet credit per descriptor, alongside the beat credits.
     - planned: verdict_buf unit test and top-level heartbeat burst
   * - S5
     - One drain queue serves every channel, so a run waiting on an unwritten
       cell delays the records of other channels queued behind it.
     - low
     - None. The wait is bounded by one write of a decided store, and the
       pipeline model finds no deadlock with one queue. The delay counts
       against the peer-fill budget of the other channel.
     - pipeline model (run); planned: peer-fill measurement with two channels
       releasing in the same cycles
   * - S6
     - The host commits a wrong key. The slot stays valid, every packet of
       that epoch fails, and a commit into a valid slot is refused, so the key
       cannot be replaced.
     - medium
     - Retire command (``KEY_CMD_RETIRE``) empties a slot so that it can be
       committed again.
     - protocol model, key run (run); planned: key_store unit test and
       top-level rotation test with a wrong key replaced

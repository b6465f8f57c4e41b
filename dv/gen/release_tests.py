import feed
from feed import LERR, line_cycles
from gen import FULL, SILENT, both_lines, frame_len, make_channels
from scenario import RX_MUTATIONS
from rules_tests import cells_packet, msg


# LATENCY BEHIND LONG PACKETS
def t_latency_message(sc, shorts=(7, 9, 11), short_msgs=None):
    chans, keys = make_channels(sc, [5] + list(shorts))
    sc.configure(list(chans), keys, {'PEER_WAIT': 3000})
    sc.go()
    sc.knob('measure', 1)
    sc.knob('latency_target', 1)
    t = 100.0
    # Every round, channel 5 sends one message of 1390 bytes and the other
    # channels short packets right behind it on the same line. The other line
    # carries the same frames 400 cycles later, and the lines take turns.
    for k in range(40):
        lead, lag = ('a', 'b') if k % 2 == 0 else ('b', 'a')
        pkts = [chans[5].packet([msg(sc, 1390)])]
        for ch in shorts:
            if short_msgs:
                msgs = short_msgs(sc)
            else:
                msgs = feed.random_msgs(sc.rng, sc.rng.randint(20, 60), 64, 2)
            pkts.append(chans[ch].packet(msgs))
        for j, pkt in enumerate(pkts):
            sc.emit(lead, pkt, int(t + 2 * j))
            sc.emit(lag, pkt, int(t + 400 + 2 * j))
        t += 700
    for ch in chans:
        sc.chan_counter(ch, 'GAP_OPEN', 'eq', 0)
    sc.knob('end_cycle', int(t))


def t_latency_queue(sc):
    # Four channels' short packets of 15 to 20 one-beat messages each, so the
    # fourth finds every release stream of its line taken.
    t_latency_message(sc, (7, 9, 11, 13),
                      lambda sc: feed.random_msgs(sc.rng, sc.rng.randint(50, 60), 2, 20))


def t_latency_streams(sc):
    chans, keys = make_channels(sc, [5, 7, 9])
    sc.configure(list(chans), keys, {'PEER_WAIT': 3000})
    sc.go()
    sc.knob('measure', 1)
    sc.knob('latency_target', 1)
    t = 100.0
    # Every round, channel 5 sends a 1400-byte packet and a second packet right
    # behind it, so both release streams of the line hold channel 5 while its
    # second packet waits for the first. Channels 7 and 9 follow with short
    # packets, which are in order and must not wait for channel 5's packets.
    for k in range(30):
        lead, lag = ('a', 'b') if k % 2 == 0 else ('b', 'a')
        second = (1400, 300, 40)[k % 3]
        pkts = [cells_packet(sc, chans[5]), cells_packet(sc, chans[5], second)]
        for ch in (7, 9):
            pkts.append(chans[ch].packet(feed.random_msgs(sc.rng, sc.rng.randint(20, 60), 64, 2)))
        for j, pkt in enumerate(pkts):
            sc.emit(lead, pkt, int(t + 2 * j))
            sc.emit(lag, pkt, int(t + 500 + 2 * j))
        t += 1000
    for ch in chans:
        sc.chan_counter(ch, 'GAP_OPEN', 'eq', 0)
    sc.knob('end_cycle', int(t))


# RELEASES OF HELD DATA THAT OVERLAP
FAST = 42      # Gb/s on the wire, just below a line path's 128 bits a cycle
SMALL_TEXT = 22
PARK_BURST = 90     # heartbeats of the new sessions back to back on line A


def one_cell(sc, chan, text=40):
    return chan.packet(feed.random_msgs(sc.rng, text, 64, 2))


def fast_cycles(text):
    return line_cycles(frame_len(text), FAST)


class Measured:
    """In-order packets and peer fills of the channel whose figures are taken.
    The packets around a fill have its frame length, so the fill has in-order
    packets of its own length to be set against."""

    def __init__(self, sc, chan):
        self.sc = sc
        self.chan = chan
        self.events = []
        self.fills = 0
        self.spans = []

    def span(self, t):
        """Figures of the packets from time t on are also reported apart."""
        self.spans.append(t)

    def in_order(self, t, lines=None, text=SMALL_TEXT):
        self.events.append((t, 'in', (lines or {'a': 0, 'b': 10}, text)))

    def fill(self, t_open, t_fill, line='b', dup=True, text=SMALL_TEXT):
        # The sequence below the opener is lost on the other line and its
        # copy on this line comes after the opener, so it fills a gap.
        self.events.append((t_open, 'fill', (t_fill, line, dup, text)))
        self.fills += 1

    def stream(self, start, end, period=30, fills=(), text=SMALL_TEXT):
        busy = [(tf - 50, tf + 25) for tf in fills]
        for tf in fills:
            self.fill(tf - 40, tf)
        t = start
        while t < end:
            if not any(lo <= t < hi for lo, hi in busy):
                self.in_order(t, text=text)
            t += period

    def packet(self, text=SMALL_TEXT):
        return self.chan.packet(feed.random_msgs(self.sc.rng, text, 32, 3))

    def emit(self):
        seqs = {}
        for t, kind, arg in sorted(self.events, key=lambda e: e[0]):
            span = sum(1 for start in self.spans if start <= t) - 1
            if span >= 0:
                seqs.setdefault(span, [self.chan.seq])
                seqs[span][1:] = [self.chan.seq + (0 if kind == 'in' else 1)]
            if kind == 'in':
                lines, text = arg
                pkt = self.packet(text)
                for line, offset in lines.items():
                    self.sc.emit(line, pkt, int(t + offset))
                continue
            t_fill, line, dup, text = arg
            other = 'a' if line == 'b' else 'b'
            gap = self.packet(text)
            above = self.packet()
            self.sc.emit(other, above, int(t))
            self.sc.emit(line, gap, int(t_fill))
            if dup:
                self.sc.emit(line, above, int(t_fill) + 15)
        self.sc.knob('span_count', len(self.spans))
        for span, (first, last) in sorted(seqs.items()):
            self.sc.knob('span_%d_from' % span, first)
            self.sc.knob('span_%d_to' % span, last)


def held_run(sc, chans, t, count, lost=(), lag=20):
    """count sequences of each channel on both lines, interleaved, with the
    relative sequences in lost missing on both lines. Returns the end time."""
    step = fast_cycles(40) + 0.5
    for i in range(count):
        for c in chans:
            pkt = one_cell(sc, c)
            if i not in lost:
                both_lines(sc, pkt, t, lag=lag)
            t += step
    return t


def quiet_fast(sc, ids):
    """Channels whose server is silent, with far timers, on lines at full rate."""
    chans, keys = make_channels(sc, ids)
    timers = {'PEER_WAIT': 60000, 'RETRY_INTERVAL': 60000, 'RETRY_LIMIT': 0,
              'HOLDOFF': 3000}
    sc.configure(list(chans), keys, timers)
    sc.go()
    for ch in chans:
        sc.server_mode(ch, SILENT)
    sc.knob('mac_rate_a', feed.rate_eighths(FAST))
    sc.knob('mac_rate_b', feed.rate_eighths(FAST))
    return chans, keys, timers


def t_release_overlap(sc):
    ids = [1, 2, 3, 4, 5, 6, 8, 10, 11, 12]
    chans, keys, timers = quiet_fast(sc, ids)
    sc.knob('measure', 1)
    sc.knob('latency_target', 1)
    sc.knob('measure_ch', 3)
    sc.knob('loss_bound_low', 300)
    third = Measured(sc, chans[3])
    lost = {}
    t = 100.0
    for ch in ids:
        for _ in range(3):
            both_lines(sc, one_cell(sc, chans[ch]), t, lag=20)
            t += 20
    t += 200

    # (a) Channels 1 and 2 each hold 224 packets above six gaps, and both
    # publishers restart. The new sessions' first packets reach line A and
    # line B in the same cycle, so both resets release their backlogs at once.
    x, y = chans[1], chans[2]
    third.span(t)
    gaps = (3, 40, 80, 120, 160, 200)
    t = held_run(sc, (x, y), t, 230, gaps)
    lost[1] = lost[2] = len(gaps)
    start = t + 300
    third.stream(start - 400, start - 60)
    x.restart(x.seq + 1000000)
    y.restart(y.seq + 3000000)
    first_x, first_y = one_cell(sc, x), one_cell(sc, y)
    sc.emit('a', first_x, int(start))
    sc.emit('b', first_y, int(start))
    sc.emit('b', first_x, int(start) + 60)
    sc.emit('a', first_y, int(start) + 60)
    for j in range(1, 11):
        both_lines(sc, one_cell(sc, x), start + 60 + 40 * j, lag=15)
        both_lines(sc, one_cell(sc, y), start + 80 + 40 * j, lag=15)
    third.stream(start + 15, start + 700,
                 fills=(start + 60, start + 150, start + 240, start + 400, start + 600))

    # (b) Channels 4 and 5 open their lowest gaps close together with a
    # PEER_WAIT of 2500, then 20 more gaps each with a PEER_WAIT of 300, which
    # are declared lost in place. When the lowest gaps are declared lost, each
    # channel releases 21 loss markers and the packets between them.
    t = start + 2500
    third.span(t)
    x, y = chans[4], chans[5]
    sc.write(int(t), 'PEER_WAIT', 2500)
    t += 100
    x.packet(feed.random_msgs(sc.rng, 40, 64, 2))
    y.packet(feed.random_msgs(sc.rng, 40, 64, 2))
    opened = t
    above_x, above_y = one_cell(sc, x), one_cell(sc, y)
    sc.emit('a', above_x, int(opened))
    sc.emit('b', above_y, int(opened))
    sc.emit('b', above_x, int(opened) + 30)
    sc.emit('a', above_y, int(opened) + 30)
    t = opened + 150
    sc.write(int(t), 'PEER_WAIT', 300)
    t = held_run(sc, (x, y), t + 100, 41, range(1, 40, 2))
    sc.write(int(t) + 100, 'PEER_WAIT', 60000)
    lost[4] = lost[5] = 21
    due = opened + 2500
    third.stream(due - 300, due + 900, fills=range(int(due) - 50, int(due) + 800, 100))

    # (c) Channels 6 and 8 each hold 30 packets above a first gap and 5 above a
    # second. Late copies fill both first gaps in one cycle, and 30 cycles later,
    # while those runs drain, late copies fill both second gaps in one cycle.
    t = due + 2000
    third.span(t)
    x, y = chans[6], chans[8]
    g1x, g1y = one_cell(sc, x), one_cell(sc, y)
    t = held_run(sc, (x, y), t, 30)
    g2x, g2y = one_cell(sc, x), one_cell(sc, y)
    t = held_run(sc, (x, y), t, 5)
    first_fill = t + 300
    second_fill = first_fill + 30
    third.stream(first_fill - 400, first_fill - 60)
    sc.emit('b', g1x, int(first_fill))
    sc.emit('a', g1y, int(first_fill))
    sc.emit('a', g2x, int(second_fill))
    sc.emit('b', g2y, int(second_fill))
    third.in_order(second_fill + 1, {'a': 0, 'b': 0})
    third.fill(second_fill + 20, second_fill + 60)
    third.stream(second_fill + 90, second_fill + 600, fills=(second_fill + 150, second_fill + 300))

    # (d) Channel 10 holds 40 packets above eight gaps, both lines unskewed,
    # and restarts. Its new session sends on both lines in the same cycles
    # every 16 cycles, and right behind each of its packets comes one of
    # channel 3: lost on line A and carried by line B, the opener of a gap on
    # line A, or the fill of that gap on line B.
    t = second_fill + 1500
    third.span(t)
    x = chans[10]
    t = held_run(sc, (x,), t, 48, range(2, 48, 6), lag=0)
    lost[10] = 8
    restart = t + 300
    third.stream(restart - 400, restart - 60)
    x.restart(x.seq + 1000000)
    for j in range(12):
        tj = restart + 16 * j
        both_lines(sc, x.packet(feed.random_msgs(sc.rng, SMALL_TEXT, 32, 3)), tj, lag=0)
        if j % 3 == 0:
            third.in_order(tj + 8, {'b': 0})
        elif j % 3 == 1:
            third.fill(tj + 8, tj + 24, 'b', dup=False)
    third.stream(restart + 16 * 12 + 20, restart + 800, fills=(restart + 300, restart + 500))

    # (e) Fills of channels 11 and 12 in one cycle release a run of four cells
    # into the short lane and one of ten cells into the long lane. Right
    # behind them comes a fill of channel 3 by a heartbeat, which releases the
    # one-cell packet above it while both lanes are busy. The stream around it
    # has one-byte messages, whose frames have as many beats as the heartbeat's.
    t = restart + 1500
    third.span(t)
    x, y = chans[11], chans[12]
    gx = one_cell(sc, x)
    gy = one_cell(sc, y, 110)
    for i in range(8):
        if i < 3:
            both_lines(sc, one_cell(sc, x), t)
        both_lines(sc, one_cell(sc, y), t + 10)
        t += 20
    fill_at = t + 300
    third.stream(fill_at - 500, fill_at - 160, text=3)
    sc.emit('a', gx, int(fill_at))
    sc.emit('b', gy, int(fill_at))
    third.fill(fill_at - 100, fill_at + 1, 'a', text=0)
    third.stream(fill_at + 60, fill_at + 700, fills=(fill_at + 200, fill_at + 400), text=3)

    # (f) Late copies fill the lowest gaps of five channels within 20 cycles.
    # Channel 11 releases one packet of a single 1390-byte message into the
    # lead lane, and the runs of channels 12 (two cells) and 6 (eight cells)
    # take the short and long lanes behind it. Channels 8 and 10 release runs
    # whose first packets have four to six messages, and they queue for the
    # lead lane. Last comes a heartbeat fill of channel 3, so the packet it
    # releases finds the lead lane and both other lanes taken.
    t = fill_at + 1500
    third.span(t)
    due = t + 900
    third.stream(due - 500, due - 160, text=3)
    third.fill(due - 100, due + 26, 'a', text=0)
    third.stream(due + 200, due + 800, fills=(due + 350, due + 550), text=3)
    end = due + 900

    # The stimulus of the earlier cases draws on the generator's random
    # source in this order, so the runs of case (f) are built after it.
    third.emit()
    runs = ((11, [[msg(sc, 1390)]]),
            (12, [None, None]),
            (6, [None] * 8),
            (8, [feed.random_msgs(sc.rng, 120, 32, 6), None]),
            (10, [feed.random_msgs(sc.rng, 120, 32, 6), None]))
    late = []
    t += 50
    for ch, texts in runs:
        gap = chans[ch].packet(feed.random_msgs(sc.rng, 3, 32, 1))
        for msgs in texts:
            pkt = chans[ch].packet(msgs if msgs else feed.random_msgs(sc.rng, 40, 64, 2))
            both_lines(sc, pkt, t, lag=20)
            t += fast_cycles(sum(2 + len(m) for m in pkt.msgs)) + 0.5
        late.append(gap)
    for pkt, line, offset in zip(late, 'ababa', (0, 2, 9, 10, 18)):
        sc.emit(line, pkt, int(due + offset))
    for ch in ids:
        sc.chan_counter(ch, 'LOST', 'eq', lost.get(ch, 0))
    sc.chan_counter(3, 'FILL_PEER', 'ge', third.fills)
    sc.global_counter('REORDER_FULL', 'eq', 0)
    sc.global_counter('GAP_FULL', 'eq', 0)
    sc.global_counter('REQ_SENT', 'eq', 0)
    sc.knob('end_cycle', int(end))


# A RELEASE START BEHIND ANOTHER CHANNEL'S RELEASE
def t_release_start(sc):
    chans, keys, timers = quiet_fast(sc, [10, 3])
    sc.knob('measure', 1)
    sc.knob('latency_target', 1)
    sc.knob('measure_ch', 3)
    sc.knob('fill_behind_ch', 3)
    x, y = chans[10], chans[3]
    step = fast_cycles(SMALL_TEXT) + 0.5

    def small(chan):
        return chan.packet(feed.random_msgs(sc.rng, SMALL_TEXT, 32, 3))

    def in_order(t, count):
        for _ in range(count):
            both_lines(sc, small(y), t, lag=10)
            t += 30
        return t

    t = in_order(100.0, 20)
    both_lines(sc, one_cell(sc, x), t, lag=20)
    t += 100

    # Channel 3 holds 30 packets above a first gap and 5 above a second, and
    # channel 10 holds 62 gaps, so the table is full.
    first_gap = small(y)
    for _ in range(30):
        both_lines(sc, small(y), t, lag=10)
        t += step
    second_gap = small(y)
    for _ in range(5):
        both_lines(sc, small(y), t, lag=10)
        t += step
    t = held_run(sc, (x,), t + 100, 125, range(1, 124, 2))

    # A late copy on line B fills channel 3's first gap, and the 31 packets
    # of its run start to leave. Channel 10 then restarts, and its reset
    # releases the 62 gaps, about 250 cycles. The late copy that fills
    # channel 3's second gap is verified right after the reset, while the
    # first run still leaves, so its verdict starts a release behind the
    # pending drain. Its run must follow the first one at once and not wait
    # for channel 10's release.
    restart = t + 400
    sc.emit('b', first_gap, int(restart - 100))
    x.restart(x.seq + 1000000)
    both_lines(sc, one_cell(sc, x), restart, lag=20)
    sc.emit('b', second_gap, int(restart + 12))
    for j in range(1, 6):
        both_lines(sc, one_cell(sc, x), restart + 300 + 40 * j, lag=20)
    t = in_order(restart + 600, 20)

    sc.chan_counter(10, 'LOST', 'eq', 62)
    sc.chan_counter(3, 'LOST', 'eq', 0)
    sc.chan_counter(3, 'FILL_PEER', 'eq', 2)
    sc.line_counter('a', 'RESET', 'eq', 1)
    sc.global_counter('GAP_FULL', 'eq', 0)
    sc.global_counter('REORDER_FULL', 'eq', 0)
    sc.global_counter('REQ_SENT', 'eq', 0)
    sc.knob('end_cycle', int(t))


# PUBLISHER FAILOVER UNDER HOST BACKPRESSURE
def t_failover(sc):
    ids = list(range(20))
    chans, keys, timers = quiet_fast(sc, ids)
    t = 100.0
    for _ in range(2):
        for ch in ids:
            both_lines(sc, one_cell(sc, chans[ch]), t, lag=20)
            t += fast_cycles(40) + 0.5
    # Every channel holds four packets above three gaps, 60 gap entries in all.
    t = held_run(sc, [chans[ch] for ch in ids], t, 8, (1, 3, 5))
    # The publisher fails over: all 20 channels restart within 100 cycles,
    # ten first seen on line A and ten on line B, while the host holds
    # msg_tready low. The new sessions then send on both lines at full rate
    # until the host takes messages again, and every third sequence is lost
    # on both lines. Those gaps take a PEER_WAIT of 300 and are declared lost
    # during the stall, so about 240 loss and reset markers pile up behind the
    # stalled output. The block may then hold its inputs back, and frames the
    # MAC FIFOs drop open further gaps, which must be declared lost as well.
    restart = t + 300
    stall = 6000
    sc.write(int(restart) - 150, 'PEER_WAIT', 300)
    sc.at(int(restart) - 100, 'STALL', stall)
    step = fast_cycles(SMALL_TEXT) + 0.5
    for k, ch in enumerate(ids):
        c = chans[ch]
        c.restart(c.seq + 1000000 + 7919 * ch)
        first, other = ('a', 'b') if k < 10 else ('b', 'a')
        pkt = c.packet(feed.random_msgs(sc.rng, SMALL_TEXT, 32, 3))
        sc.emit(first, pkt, int(restart + (k % 10) * 9.5))
        sc.emit(other, pkt, int(restart + 110 + (k % 10) * 9.5))
    t = restart + 220
    rounds = int((stall - 370) // (len(ids) * step))
    for r in range(rounds):
        for ch in ids:
            pkt = chans[ch].packet(feed.random_msgs(sc.rng, SMALL_TEXT, 32, 3))
            if (r + ch) % 3 != 1 or r == rounds - 1:
                both_lines(sc, pkt, t, lag=5)
            t += step
    # LOST is checked against the loss markers by the model. Frames that the
    # MAC FIFOs drop can join a planned gap or leave the top of a session, so
    # the count is not known here.
    for ch in ids:
        sc.chan_counter(ch, 'LOST', 'ge', 3)
    sc.knob('expect_no_overflow', 0)

    # Parked verdicts on line A. Channel 21 holds 60 gaps, 60 of the 64 table
    # entries, and its publisher restarts on line A alone. The reset releases
    # every gap, and the new session's packets follow on line A at full rate,
    # so every verdict of channel 21 waits for the release. Meanwhile line B
    # carries channel 22's in-order packets, which must be decided at once
    # and meet the latency target.
    t += 9000
    more = [20, 21, 22]
    late, late_keys = make_channels(sc, more)
    sc.configure(ids + more, late_keys, dict(timers, PEER_WAIT=60000), cycle=int(t))
    t += 2000
    x, z = late[21], late[22]
    for _ in range(2):
        both_lines(sc, one_cell(sc, x), t, lag=20)
        both_lines(sc, one_cell(sc, z), t + 10, lag=20)
        t += 60
    t = held_run(sc, (x,), t, 121, range(1, 120, 2))
    restart = t + 300
    x.restart(x.seq + 2000000)
    # The reset packet is followed back to back by eight packets of 1400-byte
    # texts, whose waiting verdicts fill line A's verdict buffer within the
    # 244-cycle release, and then by 40 packets of one-byte messages.
    at = restart
    for j in range(48):
        pkt = x.packet(feed.random_msgs(sc.rng, 3)) if j == 0 or j > 8 else cells_packet(sc, x)
        sc.emit('a', pkt, int(at))
        at += fast_cycles(sum(2 + len(m) for m in pkt.msgs))
    for j in range(40):
        sc.emit('b', z.packet(feed.random_msgs(sc.rng, SMALL_TEXT, 32, 3)),
                int(restart - 300 + 30 * j))
    t = restart + 1500
    sc.knob('measure', 1)
    sc.knob('measure_ch', 22)
    sc.knob('latency_target', 1)
    sc.chan_counter(21, 'LOST', 'eq', 60)
    sc.chan_counter(22, 'GAP_OPEN', 'eq', 0)
    sc.line_counter('a', 'RESET', 'eq', 11)
    sc.line_counter('b', 'RESET', 'eq', 10)
    sc.global_counter('REORDER_FULL', 'eq', 0)
    sc.global_counter('GAP_FULL', 'eq', 0)
    sc.global_counter('REQ_SENT', 'eq', 0)
    sc.knob('max_cycles', int(t) + 30000)
    sc.knob('end_cycle', int(t))


# A FULL PARK ON ONE LINE
def t_failover_park(sc):
    ids = list(range(30))
    chans, keys, timers = quiet_fast(sc, ids + [31])
    z = chans[31]
    t = 100.0

    # Each of 30 channels holds two gaps with a packet above each, 60 of the
    # 64 table entries.
    for ch in ids:
        c = chans[ch]
        both_lines(sc, one_cell(sc, c), t, lag=10)
        for _ in range(2):
            c.packet([])
            both_lines(sc, one_cell(sc, c), t + 10, lag=10)
        t += 3 * fast_cycles(40) + 1

    # All 30 publishers restart within about 100 cycles, channels 0 to 14 on
    # line A and 15 to 29 on line B. The first reset runs, and the others
    # find the release slot taken, so they park and queue, each for the
    # releases queued before it, about 550 cycles in all. Behind them line A
    # carries heartbeats of the six channels queued last back to back, and
    # each lands behind its channel's parked reset. Line A's park fills and
    # its input is held by credits. Line B carries channel 31's in-order
    # packets, which must be decided at once and meet the latency target, and
    # line B must not be held.
    restart = t + 300
    at = {'a': restart, 'b': restart}
    for ch in ids:
        c = chans[ch]
        line = 'a' if ch < 15 else 'b'
        c.restart(c.seq + 1000000 + 7919 * ch)
        pkt = c.packet(feed.random_msgs(sc.rng, 3))
        sc.emit(line, pkt, int(at[line]))
        at[line] += line_cycles(sc.overhead() + 3, FAST)
    last = [12, 27, 13, 28, 14, 29]
    at = at['a']
    for j in range(PARK_BURST):
        sc.emit('a', chans[last[j % len(last)]].packet([]), int(at))
        at += line_cycles(sc.overhead(), FAST)
    for j in range(75):
        sc.emit('b', z.packet(feed.random_msgs(sc.rng, SMALL_TEXT, 32, 3)),
                int(restart - 300 + 40 * j))
    t = restart + 3000
    sc.knob('rx_hold_from', int(restart))
    sc.knob('rx_hold_to', int(at) + 300)
    # The parser alone holds a line for a cycle or two between frames, so
    # only a longer run shows that it waits for the verdict buffer's credits.
    sc.knob('rx_hold_run_a', 10)
    sc.knob('rx_hold_max_b', 0)
    sc.knob('measure', 1)
    sc.knob('measure_ch', 31)
    sc.knob('latency_target', 1)
    for ch in ids:
        sc.chan_counter(ch, 'LOST', 'eq', 2)
    sc.chan_counter(31, 'GAP_OPEN', 'eq', 0)
    sc.line_counter('a', 'RESET', 'eq', 15)
    sc.line_counter('b', 'RESET', 'eq', 15)
    sc.global_counter('REORDER_FULL', 'eq', 0)
    sc.global_counter('GAP_FULL', 'eq', 0)
    sc.global_counter('REQ_SENT', 'eq', 0)
    sc.knob('end_cycle', int(t))


# FRAMES ON THE REPLY PORT THAT ARE NOT REPLIES
def stray(sc, payload, t, dst_ip, dport, lerr='NOT_REPLY', ch=99, seq=0, vlan=None,
          mutate=None):
    dst_mac = feed.LOCAL_MAC if dst_ip == feed.LOCAL_IP else None
    data = feed.build_frame(payload, dst_ip, dport, vlan=vlan, dst_mac=dst_mac,
                            src_ip=feed.SERVER_IP, sport=feed.SERVER_PORT)
    if mutate:
        data, _ = RX_MUTATIONS[mutate](data, vlan is not None)
    sc.add_frame('r', feed.Frame(data, ch, seq, 0, feed.RX_DROP, LERR[lerr], int(t)))


def t_reply_stray(sc):
    chans, keys = make_channels(sc, [20, 21])
    timers = {'PEER_WAIT': 3000, 'RETRY_INTERVAL': 3000, 'RETRY_LIMIT': 1,
              'REQ_PACING': 20}
    sc.configure(list(chans), keys, timers)
    sc.go()
    sc.server_mode(20, FULL)
    sc.server_mode(21, SILENT)
    sc.knob('server_delay', 200)
    c, d = chans[20], chans[21]
    t = 100.0

    def run(k):
        nonlocal t
        for _ in range(k):
            both_lines(sc, c.packet(feed.random_msgs(sc.rng, sc.rng.randint(20, 90))), t)
            both_lines(sc, d.packet(feed.random_msgs(sc.rng, sc.rng.randint(20, 90))), t + 30)
            t += 70

    run(4)
    # A copy of channel 20's next packet sent to its line B group on the reply
    # port, 200 cycles ahead of the line copies, which would win the sequence
    # if it were taken as line B data.
    pkt = c.packet(feed.random_msgs(sc.rng, 40))
    stray(sc, pkt.payload, t, feed.group_ip('b', 20), feed.group_port('b', 20), ch=20,
          seq=pkt.seq)
    both_lines(sc, pkt, t + 200)
    t += 300
    run(2)

    # Channel 21's packet five ahead, sent to its line A group, would open a gap.
    ahead = [d.packet(feed.random_msgs(sc.rng, 40)) for _ in range(6)]
    stray(sc, ahead[5].payload, t, feed.group_ip('a', 21), feed.group_port('a', 21), ch=21,
          seq=ahead[5].seq, vlan=0x0042)
    t += 200
    for p in ahead:
        both_lines(sc, p, t)
        t += 40
    run(2)

    # A packet of channel 20 far outside its window would reset the session.
    far = feed.Packet(20, c.seq + 1000000, c.epoch, feed.random_msgs(sc.rng, 40), c.session)
    far.payload = sc.seal(far, c.keys[c.epoch])
    stray(sc, far.payload, t, feed.group_ip('a', 20), feed.group_port('a', 20), ch=20,
          seq=far.seq)
    t += 100
    run(2)

    # Channel 21 opens a gap that line B fills 600 cycles late. Meanwhile the
    # reply port carries its missing packet to LOCAL_IP on another port, which
    # would fill the gap if it were taken as a reply.
    gap = d.packet(feed.random_msgs(sc.rng, 40))
    sc.emit('b', gap, int(t + 600))
    for _ in range(3):
        both_lines(sc, d.packet(feed.random_msgs(sc.rng, 40)), t)
        t += 40
    stray(sc, gap.payload, t + 100, feed.LOCAL_IP, feed.LOCAL_PORT + 1, ch=21, seq=gap.seq)
    # the same packet to the server's address on the reply port, and to a
    # group no flow has
    stray(sc, gap.payload, t + 200, feed.SERVER_IP, feed.LOCAL_PORT, ch=21, seq=gap.seq)
    stray(sc, gap.payload, t + 300, '239.9.9.9', 30021, ch=21, seq=gap.seq)
    t += 700
    run(2)

    # Receive errors of reply-port frames count on line R: a reply and a
    # stray multicast frame with bad IPv4 checksums.
    old = c.seq - 3
    stray(sc, sc.replies[(20, old)].data[42:], t, feed.LOCAL_IP, feed.LOCAL_PORT, 'CHECKSUM',
          ch=20, seq=old, mutate='checksum')
    stray(sc, sc.replies[(20, old)].data[42:], t + 100, feed.group_ip('b', 20),
          feed.group_port('b', 20), 'CHECKSUM', ch=20, seq=old, mutate='checksum')
    t += 200
    run(2)

    # Channel 20 loses one packet on both lines, and the server's reply, a
    # true reply, fills the gap.
    c.packet(feed.random_msgs(sc.rng, 40))
    run(60)
    for ch in chans:
        sc.chan_counter(ch, 'GAP_OPEN', 'eq', 1)
        sc.chan_counter(ch, 'LOST', 'eq', 0)
    sc.chan_counter(20, 'WIN_R', 'eq', 1)
    sc.chan_counter(21, 'WIN_R', 'eq', 0)
    sc.chan_counter(21, 'FILL_PEER', 'eq', 1)
    sc.line_counter('r', 'NOT_REPLY', 'eq', 6)
    sc.line_counter('r', 'CHECKSUM', 'eq', 2)
    sc.line_counter('b', 'NO_FLOW', 'eq', 0)
    sc.global_counter('REQ_SENT', 'eq', 1)
    sc.knob('end_cycle', int(t))


# UDP LENGTH SHORTER THAN THE CLEAR HEADER
def t_udp_runt(sc):
    chans, keys = make_channels(sc, [14, 15])
    sc.vlan['b'] = 0x0077
    sc.configure(list(chans), keys, {'PEER_WAIT': 3000})
    sc.go()
    t = 100.0
    # Each frame is padded past its clear header, so only its UDP length is
    # short. In the clear build a UDP length below 24 leaves no room for the
    # clear header and is a runt. In the encrypted build every length below 40
    # is too short for the header and the tag.
    lengths = (8, 9, 16, 23) if sc.clear else (16, 23, 24, 32, 39)
    short = {'a': 0, 'b': 0}
    for k, udp_len in enumerate(lengths * 2):
        ch = 14 + k % 2
        line = 'ab'[(k // 2) % 2]
        c = chans[ch]
        for _ in range(3):
            both_lines(sc, c.packet(feed.random_msgs(sc.rng, sc.rng.randint(10, 80))), t)
            t += 70
        pkt = feed.Packet(ch, c.seq, c.epoch, feed.random_msgs(sc.rng, 40), c.session)
        payload = sc.seal(pkt, c.keys[c.epoch])[:udp_len - 8]
        vlan = sc.vlan[line]
        data = feed.build_frame(payload, feed.group_ip(line, ch), feed.group_port(line, ch),
                                vlan=vlan, pad=64 + k)
        lerr = 'RUNT' if sc.clear else 'TOO_LONG'
        sc.add_frame(line, feed.Frame(data, ch, pkt.seq, pkt.session, feed.RX_DROP, LERR[lerr],
                                      int(t)))
        short[line] += 1
        t += 70
    for _ in range(5):
        for ch in chans:
            both_lines(sc, chans[ch].packet(feed.random_msgs(sc.rng, 30)), t)
            t += 70
    for ch in chans:
        sc.chan_counter(ch, 'GAP_OPEN', 'eq', 0)
        sc.chan_counter(ch, 'LOST', 'eq', 0)
    for line in 'ab':
        sc.line_counter(line, 'RUNT' if sc.clear else 'TOO_LONG', 'eq', short[line])
    sc.knob('end_cycle', int(t))


# STORES DECIDED BACK TO BACK
FILL_ROUNDS = 16


def sized_packet(sc, chan, low, high):
    """A packet whose frame has low to high bytes."""
    text = sc.rng.randint(low, high) - sc.overhead()
    return chan.packet(feed.random_msgs(sc.rng, text))


def wire_cycles(pkt):
    return line_cycles(42 + len(pkt.payload), FAST)


def out_beats(pkts):
    return sum(-(-len(m) // 16) for pkt in pkts for m in pkt.msgs)


def held_runs(sc, x, y):
    """Three one-sequence gaps on each channel, with one to three packets
    above each gap. The two channels' packets pair up with equal frames, and
    half the pairs run up to the longest frame. Returns the gaps and held
    packets of each channel."""
    longest = sc.overhead() + feed.MAX_TEXT
    gaps = {x.ch: [], y.ch: []}
    held = {x.ch: [], y.ch: []}
    for _ in range(3):
        for c in (x, y):
            gaps[c.ch].append(sized_packet(sc, c, 80, 145))
        for _ in range(sc.rng.randint(1, 3)):
            length = sc.rng.choice((sc.rng.randint(80, 145), sc.rng.randint(1000, longest)))
            for c in (x, y):
                held[c.ch].append(sized_packet(sc, c, length, length))
    return gaps[x.ch], held[x.ch], gaps[y.ch], held[y.ch]


def interleaved_fills(sc, x, y, t):
    """Channel x holds packets above three gaps on line A and channel y on
    line B, each pair's last beats 0 to 2 cycles apart. About 100 cycles
    later the other lines send the six fills, y's and x's in turn, and each
    fill's last beat comes 0 to 23 cycles after the one before. Returns the
    time of the last fill and the round's packets."""
    gaps_x, held_x, gaps_y, held_y = held_runs(sc, x, y)
    # The verdicts of a pair come within two cycles, line A's first, and the
    # long pairs keep both line writers busy while the next pairs come.
    last = t
    for a, b in zip(held_x, held_y):
        offset = sc.rng.randint(0, 2)
        last += wire_cycles(a) + 1
        sc.emit('a', a, int(last - wire_cycles(a)))
        sc.emit('b', b, int(last + offset - wire_cycles(b)))
        last += offset
    fills = []
    for k in range(3):
        fills += [(gaps_y[k], 'a'), (gaps_x[k], 'b')]
    last += 100
    free = {'a': 0.0, 'b': 0.0}
    for k, (pkt, line) in enumerate(fills):
        if k:
            last += sc.rng.randint(0, 23)
        # A fill whose line is still busy starts when it is free, so its last
        # beat comes later than drawn.
        start = max(last - wire_cycles(pkt), free[line])
        sc.emit(line, pkt, int(start))
        free[line] = start + wire_cycles(pkt) + 0.5
        last = start + wire_cycles(pkt)
    return last, gaps_x + held_x + gaps_y + held_y


def silent_synced(sc, ids):
    """Channels with a silent server and a peer wait of 3000 on lines at
    full rate, each synchronised by two packets on both lines. Returns the
    channels and the time after them. No request may leave."""
    chans, keys = make_channels(sc, ids)
    sc.configure(list(chans), keys, {'PEER_WAIT': 3000, 'RETRY_INTERVAL': 50000})
    sc.go()
    for ch in ids:
        sc.server_mode(ch, SILENT)
    sc.knob('mac_rate_a', feed.rate_eighths(FAST))
    sc.knob('mac_rate_b', feed.rate_eighths(FAST))
    sc.knob('max_requests', 0)
    t = 100.0
    for _ in range(2):
        for ch in ids:
            both_lines(sc, sized_packet(sc, chans[ch], 80, 145), t, lag=20)
            t += 12
    return chans, t + 300


def t_fill_interleave(sc):
    ids = list(range(2 * FILL_ROUNDS))
    chans, t = silent_synced(sc, ids)

    # Each round has a channel pair of its own, so a packet dropped in one
    # round leaves the other rounds to be judged alone.
    first = {}
    for r in range(FILL_ROUNDS):
        x, y = chans[2 * r], chans[2 * r + 1]
        first.update({x.ch: x.seq, y.ch: y.seq})
        last, pkts = interleaved_fills(sc, x, y, t)
        t = last + out_beats(pkts) + 300
    t = max(t + 2 * out_beats(pkts), last + 3000)
    sc.read(int(t), feed.global_reg(feed.GLOBAL_CNT['REORDER_FULL']), 0)
    for ch in ids:
        sc.at(int(t), 'DELIVERED', ch, first[ch], chans[ch].seq - first[ch])
    for ch in ids:
        sc.chan_counter(ch, 'GAP_OPEN', 'eq', 3)
        sc.chan_counter(ch, 'FILL_PEER', 'eq', 3)
        sc.chan_counter(ch, 'LOST', 'eq', 0)
    sc.global_counter('REORDER_FULL', 'eq', 0)
    sc.global_counter('REQ_SENT', 'eq', 0)
    # The run goes on past the last round's peer wait, so that a gap left
    # open asks for its copy.
    sc.knob('end_cycle', int(t))


# A SESSION RESET WHILE ANOTHER CHANNEL'S FILL RELEASES
RESET_ROUNDS = 8


def t_reset_fill(sc):
    ids = list(range(2 * RESET_ROUNDS))
    chans, t = silent_synced(sc, ids)
    longest = sc.overhead() + feed.MAX_TEXT

    # Channel f holds one to three long packets above a gap on line A, and
    # line B's late copy fills the gap. While the run leaves, f's next
    # packets are stored behind it: two long ones of one length, on line A
    # and two cycles later on line B, then a short one on line A beside
    # channel r's restart packet on line B, a frame of the same length. The
    # restart packet's last beat comes 0 or 1 cycle after the short one's,
    # and the pair moves one cycle later every two rounds, so it meets the
    # long packets' writes at four phases. Line A carries the restart packet
    # only after r's next packet has come on line B, so its copy cannot stand
    # in for a dropped one.
    restarts = []
    filled = []
    for k in range(RESET_ROUNDS):
        f, r = chans[2 * k], chans[2 * k + 1]
        both_lines(sc, sized_packet(sc, r, 80, 145), t, lag=20)
        gap = sized_packet(sc, f, 80, 145)
        filled.append((f, gap.seq))
        last = t + 40
        for _ in range(sc.rng.randint(1, 3)):
            pkt = sized_packet(sc, f, 1000, longest)
            last += wire_cycles(pkt) + 1
            sc.emit('a', pkt, int(last - wire_cycles(pkt)))
        last += 100
        sc.emit('b', gap, int(last - wire_cycles(gap)))
        last += sc.rng.randint(0, 23)
        length = sc.rng.randint(1000, longest)
        long_a = sized_packet(sc, f, length, length)
        long_b = sized_packet(sc, f, length, length)
        sc.emit('a', long_a, int(last))
        sc.emit('b', long_b, int(last) + 2)
        last += wire_cycles(long_a) + 3 + k // 2
        length = sc.rng.randint(80, 145)
        short = sized_packet(sc, f, length, length)
        old_next = r.seq
        r.restart(r.seq + 1000000 + 7919 * k)
        first = sized_packet(sc, r, length, length)
        last += wire_cycles(short)
        sc.emit('a', short, int(last - wire_cycles(short)))
        sc.emit('b', first, int(last + k % 2 - wire_cycles(first)))
        restarts.append((r, first.seq, old_next))
        after = sized_packet(sc, r, 80, 145)
        sc.emit('b', after, int(last + 20))
        sc.emit('a', first, int(last + 40))
        sc.emit('a', after, int(last + 60))
        last += 100
        for _ in range(3):
            for c in (f, r):
                both_lines(sc, sized_packet(sc, c, 80, 145), last, lag=20)
                last += 12
        t = last + 3000
    sc.read(int(t), feed.global_reg(feed.GLOBAL_CNT['REORDER_FULL']), 0)
    for r, seq, old_next in restarts:
        sc.at(int(t), 'RESETSEEN', r.ch, seq, old_next)
        sc.at(int(t), 'DELIVERED', r.ch, seq, r.seq - seq)
    for f, seq in filled:
        sc.at(int(t), 'DELIVERED', f.ch, seq, f.seq - seq)
    for k in range(RESET_ROUNDS):
        sc.chan_counter(2 * k, 'GAP_OPEN', 'eq', 1)
        sc.chan_counter(2 * k, 'FILL_PEER', 'eq', 1)
        sc.chan_counter(2 * k + 1, 'GAP_OPEN', 'eq', 0)
    for ch in ids:
        sc.chan_counter(ch, 'LOST', 'eq', 0)
    sc.line_counter('a', 'RESET', 'eq', 0)
    sc.line_counter('b', 'RESET', 'eq', RESET_ROUNDS)
    sc.global_counter('REORDER_FULL', 'eq', 0)
    sc.global_counter('REQ_SENT', 'eq', 0)
    sc.knob('end_cycle', int(t))


TESTS = {
    'latency_message': t_latency_message,
    'latency_queue': t_latency_queue,
    'latency_streams': t_latency_streams,
    'release_overlap': t_release_overlap,
    'release_start': t_release_start,
    'failover': t_failover,
    'failover_park': t_failover_park,
    'fill_interleave': t_fill_interleave,
    'reset_fill': t_reset_fill,
    'reply_stray': t_reply_stray,
    'udp_runt': t_udp_runt,
}

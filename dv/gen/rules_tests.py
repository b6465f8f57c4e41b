import feed
import random_test
from feed import LERR, MAYBE, line_cycles
from gen import (FULL, LATE, SILENT, background, both_lines, frame_len, make_channels,
                 t_throughput)


def msg(sc, n):
    return bytes(sc.rng.getrandbits(8) for _ in range(n))


def prefixed(m, length=None):
    return (len(m) if length is None else length).to_bytes(2, 'big') + m


def broken_packet(sc, chan, text, count, delivered):
    """A packet whose plaintext and message count are given as they are on the
    wire, expected to deliver only the messages listed."""
    pkt = chan.packet(delivered)
    pkt.payload = sc.seal(pkt, chan.keys[chan.epoch], count=count, plaintext=text)
    sc.replies[(chan.ch, pkt.seq)] = sc.reply_frame(pkt)
    sc.replies[(chan.ch, pkt.seq)].lerr = LERR['FRAMING']
    return pkt


def framing_cases(sc):
    """Plaintext, message count and the messages that must leave."""
    a, b, c = msg(sc, 20), msg(sc, 45), msg(sc, 7)
    long_a, long_b = msg(sc, 40), msg(sc, 100)
    return [
        ('zero length', prefixed(a) + prefixed(b'') + prefixed(b), 3, [a]),
        ('zero length first', prefixed(b'') + prefixed(a), 2, []),
        ('runs past the text', prefixed(a) + prefixed(b[:20], 50), 2, [a]),
        ('runs past, long', prefixed(long_a) + prefixed(long_b)[:70], 2, [long_a]),
        ('one byte left over', prefixed(a) + prefixed(b) + b'\x5a', 2, [a, b]),
        ('length prefix left over', prefixed(a) + prefixed(b) + b'\x00\x05', 2, [a, b]),
        ('count below the messages', prefixed(a) + prefixed(b) + prefixed(c), 2, [a, b]),
        ('count above the messages', prefixed(a) + prefixed(b), 3, [a, b]),
        ('count zero with text', prefixed(c), 0, []),
        ('count without text', b'', 2, []),
        ('count one, runs past', prefixed(a, 300), 1, []),
    ]


# VERDICT BUFFER OF ONE LINE
def t_verdict_fill(sc):
    chans, keys = make_channels(sc, [8, 9])
    timers = {'PEER_WAIT': 3000, 'RETRY_INTERVAL': 3000, 'RETRY_LIMIT': 1}
    sc.configure(list(chans), keys, timers)
    sc.go()
    sc.knob('expect_rx_stall_a', 1)
    sc.knob('max_cycles', 60000)
    t = 100.0
    # Line B carries nothing at all, so its verdict buffer stays empty while
    # line A's fills behind the stalled output: first with long packets (beats),
    # then with one-byte packets (descriptors).
    rounds = ((200, 23, 2600), (1, 80, 2600))
    for text, count, stall in rounds:
        stall_at = int(t)
        sc.at(stall_at, 'STALL', stall)
        for i in range(count):
            ch = 8 + i % 2
            msgs = [bytes([sc.rng.getrandbits(8)])] if text == 1 else \
                feed.random_msgs(sc.rng, text, 64)
            pkt = chans[ch].packet(msgs)
            sc.emit('a', pkt, int(t))
            t += line_cycles(frame_len(len(pkt.payload) - 32), 25)
        t = stall_at + stall + 2000
    for ch in chans:
        sc.chan_counter(ch, 'GAP_OPEN', 'eq', 0)
        sc.chan_counter(ch, 'LOST', 'eq', 0)
        sc.chan_counter(ch, 'WIN_B', 'eq', 0)
    sc.global_counter('REQ_SENT', 'eq', 0)
    sc.knob('end_cycle', int(t))


# MESSAGE FRAMING
def t_framing(sc):
    chans, keys = make_channels(sc, [3, 4])
    timers = {'PEER_WAIT': 600, 'RETRY_INTERVAL': 2000, 'RETRY_LIMIT': 1,
              'REQ_PACING': 20}
    sc.configure(list(chans), keys, timers)
    sc.go()
    sc.server_mode(3, FULL)
    sc.knob('server_delay', 200)
    sc.knob('sink_ready_pct', 80)
    c = chans[3]
    t = 100.0
    lag = 40
    framing = {'a': 0, 'b': 0, 'r': 0}

    def good(k=1):
        nonlocal t
        for _ in range(k):
            both_lines(sc, c.packet(feed.random_msgs(sc.rng, sc.rng.randint(10, 90))), t, lag)
            t += 70

    # Each broken packet is carried by one line only, so its one copy is the
    # winner and counts in that line's FRAMING counter.
    good(4)
    for i, (_, text, count, delivered) in enumerate(framing_cases(sc)):
        line = 'ab'[i % 2]
        pkt = broken_packet(sc, c, text, count, delivered)
        fr = sc.emit(line, pkt, int(t + (lag if line == 'b' else 0)))
        fr.lerr = LERR['FRAMING']
        framing[line] += 1
        t += 70
        good(2)

    # A broken packet held above a gap and released by line B's late fill
    gap = c.packet(feed.random_msgs(sc.rng, 60))
    sc.emit('b', gap, int(t + 400))
    t += 70
    text, count, delivered = framing_cases(sc)[6][1:]
    fr = sc.emit('a', broken_packet(sc, c, text, count, delivered), int(t))
    fr.lerr = LERR['FRAMING']
    framing['a'] += 1
    t += 70
    good(3)
    t += 500

    # A broken packet that only the server delivers
    broken_packet(sc, c, *framing_cases(sc)[2][1:])
    framing['r'] += 1
    t += 70
    good(3)

    background(sc, chans[4], 100, t)
    for line, n in framing.items():
        sc.line_counter(line, 'FRAMING', 'eq', n)
    sc.chan_counter(3, 'LOST', 'eq', 0)
    sc.chan_counter(3, 'FILL_PEER', 'eq', 1)
    sc.chan_counter(3, 'FILL_RETX', 'eq', 1)
    sc.knob('drain_idle', 4000)
    sc.knob('end_cycle', int(t))


# REORDER BUFFER EXHAUSTION
def cells_packet(sc, chan, text=1400):
    """A packet of text // 64 cells or so, in two-beat messages."""
    return chan.packet(feed.random_msgs(sc.rng, text, 32, -(-text // 34)))


def t_reorder_low_water(sc):
    chans, keys = make_channels(sc, [5, 6, 7])
    timers = {'PEER_WAIT': 100000, 'RETRY_INTERVAL': 100000, 'RETRY_LIMIT': 1,
              'LOW_WATER': 200}
    sc.configure(list(chans), keys, timers)
    sc.go()
    sc.knob('measure', 1)
    sc.knob('latency_target', 1)
    sc.knob('measure_ch', 7)
    sc.knob('expect_no_rx_stall', 1)
    x, w, y = chans[5], chans[6], chans[7]
    period = 200
    t = 100.0
    for c in (x, w, y):
        both_lines(sc, c.packet(feed.random_msgs(sc.rng, 40)), t)
        t += 60

    # W holds 220 cells above its gap. X holds 880 cells above gap G1 and then
    # fills the buffer above gap G2 until fewer than LOW_WATER cells are free
    # (22 cells a packet: 220 + 880 + 35 * 22 = 1870 of 2048). X holds the most
    # cells, so G1 is declared lost and its 40 packets leave behind the marker,
    # while G2 and W's gap stay open until line B fills them late.
    # The held packets come on line A and Y's packets on line B only, so Y's
    # latency shows the shared reorder and output path rather than line A's
    # verdict order behind a long packet.
    start = t
    gap_w = w.packet(feed.random_msgs(sc.rng, 40))
    for _ in range(10):
        sc.emit('a', cells_packet(sc, w), int(t))
        t += period
    x.packet(feed.random_msgs(sc.rng, 40))
    for _ in range(40):
        sc.emit('a', cells_packet(sc, x), int(t))
        t += period
    gap2 = x.packet(feed.random_msgs(sc.rng, 40))
    for _ in range(35):
        sc.emit('a', cells_packet(sc, x), int(t))
        t += period
    full_at = t
    u = start
    while u < full_at + 4000:
        sc.emit('b', y.packet(feed.random_msgs(sc.rng, sc.rng.randint(20, 100))), int(u))
        u += 110

    check = int(full_at) + 4000
    sc.read(check, feed.chan_reg(5, feed.CHAN_CNT['LOST']), 1)
    sc.read(check, feed.chan_reg(5, feed.CHAN_CNT['GAP_OPEN']), 2)
    sc.read(check, feed.chan_reg(6, feed.CHAN_CNT['LOST']), 0)
    sc.read(check, feed.global_reg(feed.GLOBAL_CNT['REORDER_FULL']), 0)
    sc.read(check, 'LOST_STATUS', 1 << 5)
    t = check + 200
    sc.emit('b', gap2, int(t))
    sc.emit('b', gap_w, int(t + 100))
    t += 3000
    for _ in range(20):
        for c in (x, w, y):
            both_lines(sc, c.packet(feed.random_msgs(sc.rng, sc.rng.randint(20, 100))), t)
            t += 70
    sc.chan_counter(5, 'GAP_OPEN', 'eq', 2)
    sc.chan_counter(5, 'LOST', 'eq', 1)
    sc.chan_counter(5, 'FILL_PEER', 'eq', 1)
    sc.chan_counter(6, 'GAP_OPEN', 'eq', 1)
    sc.chan_counter(6, 'LOST', 'eq', 0)
    sc.chan_counter(6, 'FILL_PEER', 'eq', 1)
    sc.chan_counter(7, 'GAP_OPEN', 'eq', 0)
    sc.global_counter('REORDER_FULL', 'eq', 0)
    sc.global_counter('GAP_FULL', 'eq', 0)
    sc.global_counter('REQ_SENT', 'eq', 0)
    sc.knob('end_cycle', int(t))


def t_low_water_drain(sc):
    chans, keys = make_channels(sc, [1, 2])
    timers = {'PEER_WAIT': 10000, 'RETRY_INTERVAL': 100000, 'RETRY_LIMIT': 1,
              'LOW_WATER': 64}
    sc.configure(list(chans), keys, timers)
    sc.go()
    for c in chans:
        sc.server_mode(c, SILENT)
    for line in 'ab':
        sc.knob('mac_rate_' + line, feed.rate_eighths(42))
    x, y = chans[1], chans[2]
    t = 100.0
    for _ in range(3):
        for c in (x, y):
            both_lines(sc, c.packet(feed.random_msgs(sc.rng, 40)), t)
            t += 60

    # With the output held, channel 1 holds 40 packets of 22 cells above a gap
    # on line A, and line B's late copy fills it, so the run of 880 cells waits
    # in the drain and no channel holds cells above a gap. LOW_WATER then
    # rises above the cells not yet promised and falls back to 64 before the
    # output runs again, so no gap may be declared lost for want of cells.
    stall_at = t
    gap = x.packet(feed.random_msgs(sc.rng, 40))
    t += 20
    for _ in range(40):
        pkt = cells_packet(sc, x)
        sc.emit('a', pkt, int(t))
        t += line_cycles(frame_len(len(pkt.payload) - 32), 42) + 1
    sc.emit('b', gap, int(t) + 100)
    t += 400
    sc.write(int(t), 'LOW_WATER', 1800)
    sc.write(int(t) + 100, 'LOW_WATER', 64)
    t += 300
    sc.at(int(stall_at), 'STALL', int(t - stall_at))

    # Once the drain has emptied, channel 2 loses one sequence on both lines,
    # and line B's copy fills the gap 200 cycles after it opened.
    t += 5000
    late = y.packet(feed.random_msgs(sc.rng, 40))
    both_lines(sc, y.packet(feed.random_msgs(sc.rng, 40)), t, lag=10)
    sc.emit('b', late, int(t) + 200)
    t += 400
    for _ in range(10):
        for c in (x, y):
            both_lines(sc, c.packet(feed.random_msgs(sc.rng, 40)), t)
            t += 60
    sc.knob('low_water', 64)
    for c in (1, 2):
        sc.chan_counter(c, 'GAP_OPEN', 'eq', 1)
        sc.chan_counter(c, 'FILL_PEER', 'eq', 1)
        sc.chan_counter(c, 'LOST', 'eq', 0)
    sc.global_counter('REORDER_FULL', 'eq', 0)
    sc.global_counter('REQ_SENT', 'eq', 0)
    sc.knob('end_cycle', int(t))


def t_reorder_full(sc):
    chans, keys = make_channels(sc, [5, 7])
    timers = {'PEER_WAIT': 100000, 'RETRY_INTERVAL': 100000, 'RETRY_LIMIT': 1,
              'LOW_WATER': 0}
    sc.configure(list(chans), keys, timers)
    sc.go()
    sc.knob('measure', 1)
    sc.knob('latency_target', 1)
    sc.knob('measure_ch', 7)
    sc.knob('expect_no_rx_stall', 1)
    x, y = chans[5], chans[7]
    period = 200
    t = 100.0
    for c in (x, y):
        both_lines(sc, c.packet(feed.random_msgs(sc.rng, 40)), t)
        t += 60

    # With LOW_WATER at 0 no gap gives way, so X's packets above its gap take
    # all 2048 cells (93 of 22 cells, then one of 2) and the packets that find
    # too few cells are dropped. The model may take or ignore their line A
    # copies. LOW_WATER is then raised, which declares X's gap lost, and line B
    # sends the dropped sequences again.
    start = t
    x.packet(feed.random_msgs(sc.rng, 40))
    for _ in range(93):
        sc.emit('a', cells_packet(sc, x), int(t))
        t += period
    dropped = []
    for text, drop in ((1400, True), (100, False), (40, True), (0, True)):
        pkt = cells_packet(sc, x, text) if text else x.packet([])
        sc.emit('a', pkt, int(t), cls=MAYBE if drop else None)
        if drop:
            dropped.append(pkt)
        t += period
    raise_at = int(t) + 500
    u = start
    while u < raise_at + 4000:
        sc.emit('b', y.packet(feed.random_msgs(sc.rng, sc.rng.randint(20, 100))), int(u))
        u += 110
    sc.read(raise_at, feed.global_reg(feed.GLOBAL_CNT['REORDER_FULL']), len(dropped))
    sc.read(raise_at, feed.chan_reg(5, feed.CHAN_CNT['LOST']), 0)
    sc.write(raise_at, 'LOW_WATER', 100)
    check = raise_at + 4000
    sc.read(check, feed.chan_reg(5, feed.CHAN_CNT['LOST']), 1)
    t = check + 200
    for pkt in dropped:
        sc.emit('b', pkt, int(t))
        t += 100
    t += 2000
    for _ in range(20):
        for c in (x, y):
            both_lines(sc, c.packet(feed.random_msgs(sc.rng, sc.rng.randint(20, 100))), t)
            t += 70
    sc.chan_counter(5, 'LOST', 'eq', 1)
    # A dropped copy leaves its sequence as if it had never arrived: the
    # 2-cell packet opens a gap for the first dropped sequence, which line B
    # fills, and the last two lie above highest and are delivered in order.
    sc.chan_counter(5, 'GAP_OPEN', 'eq', 2)
    sc.chan_counter(5, 'FILL_PEER', 'eq', 1)
    sc.chan_counter(5, 'WIN_B', 'eq', len(dropped))
    sc.chan_counter(7, 'GAP_OPEN', 'eq', 0)
    sc.global_counter('REORDER_FULL', 'eq', len(dropped))
    sc.global_counter('REQ_SENT', 'eq', 0)
    sc.knob('end_cycle', int(t))


# SESSION RESET WITH GAPS OPEN
def t_reset_gaps(sc):
    chans, keys = make_channels(sc, [12, 13, 14], seq_of=lambda ch: 50000 + 1000 * ch)
    timers = {'PEER_WAIT': 60000, 'RETRY_INTERVAL': 60000, 'RETRY_LIMIT': 1,
              'HOLDOFF': 3000}
    sc.configure(list(chans), keys, timers)
    sc.go()
    t = 100.0
    # Channel 12 restarts forward and channel 13 back to 1, each with two gaps
    # open and packets held around them. The reset declares both gaps lost,
    # releases the held packets behind their markers, and then sends the reset
    # marker and the new packet. Line B's copies of the old session that come
    # during the hold-off are stale.
    late_b = []
    for ch, new_seq in ((12, 900000), (13, 1)):
        c = chans[ch]
        for _ in range(4):
            both_lines(sc, c.packet(feed.random_msgs(sc.rng, sc.rng.randint(20, 90))), t)
            t += 60
        for rel in range(7):
            pkt = c.packet(feed.random_msgs(sc.rng, sc.rng.randint(20, 90)))
            if rel in (0, 3, 4):
                late_b.append(pkt)
            else:
                both_lines(sc, pkt, t)
            t += 60
        c.restart(new_seq)
        t += 200
        for _ in range(6):
            both_lines(sc, c.packet(feed.random_msgs(sc.rng, sc.rng.randint(20, 90))), t)
            t += 60
        t += 300
    for k, pkt in enumerate(late_b):
        sc.emit('b', pkt, int(t + 40 * k))
    t += 600
    background(sc, chans[14], 100, t)
    for ch in (12, 13):
        sc.chan_counter(ch, 'GAP_OPEN', 'eq', 2)
        sc.chan_counter(ch, 'LOST', 'eq', 2)
    sc.line_counter('a', 'RESET', 'eq', 2)
    sc.line_counter('b', 'RESET', 'eq', 0)
    sc.line_counter('b', 'STALE', 'ge', len(late_b))
    sc.global_counter('REQ_SENT', 'eq', 0)
    sc.knob('end_cycle', int(t))


# REQUEST SLOTS AND SPLIT GAPS
def t_retx_timeout(sc):
    chans, keys = make_channels(sc, [20, 21, 22, 23])
    timers = {'PEER_WAIT': 300, 'RETRY_INTERVAL': 30000, 'RETRY_LIMIT': 1,
              'REQ_PACING': 20, 'REPLY_TIMEOUT': 3000}
    sc.configure(list(chans), keys, timers)
    sc.go()
    for ch in chans:
        sc.server_mode(ch, SILENT)
    sc.knob('slot_reuse', 16)
    order = sorted(chans)
    t = 100.0
    for ch in order:
        both_lines(sc, chans[ch].packet(feed.random_msgs(sc.rng, 20)), t, lag=10)
        t += 30
    # Every other sequence is lost on both lines, which opens five gaps on each
    # channel within 500 cycles. Sixteen take the request slots, and the other
    # four wait until REPLY_TIMEOUT frees the slots of the first requests.
    opened = t
    for rel in range(11):
        for ch in order:
            pkt = chans[ch].packet(feed.random_msgs(sc.rng, 20))
            if rel % 2 == 0:
                both_lines(sc, pkt, t, lag=10)
                t += line_cycles(frame_len(20), 25)
    sc.read(int(opened) + 2500, feed.global_reg(feed.GLOBAL_CNT['REQ_SENT']), 16)
    # waiting gaps queue for the slots one at a time, and only the gap at the
    # head of that queue has had its wait counted
    sc.read(int(opened) + 2500, feed.global_reg(feed.GLOBAL_CNT['SLOTS_FULL']), 1)
    sc.read(int(opened) + 4500, feed.global_reg(feed.GLOBAL_CNT['REQ_SENT']), 20)
    sc.global_counter('REQ_SENT', 'eq', 20)
    sc.global_counter('SLOTS_FULL', 'eq', 4)
    for ch in order:
        sc.chan_counter(ch, 'GAP_OPEN', 'eq', 5)
        sc.chan_counter(ch, 'LOST', 'eq', 5)
    sc.knob('end_cycle', int(t) + 30000 + 2000)


def reply_beyond_channels(sc, chan, ch):
    """A reply whose clear header names channel ch, which no channel has."""
    pkt = feed.Packet(ch, chan.seq, chan.epoch, feed.random_msgs(sc.rng, 30), 0)
    pkt.payload = sc.seal(pkt, chan.keys[chan.epoch])
    fr = sc.reply_frame(pkt)
    fr.cls, fr.lerr = feed.RX_DROP, LERR['NO_FLOW']
    sc.replies[(ch, pkt.seq)] = fr
    return pkt.seq


def t_retx_split(sc):
    chans, keys = make_channels(sc, [25, 26])
    timers = {'PEER_WAIT': 300, 'RETRY_INTERVAL': 1500, 'RETRY_LIMIT': 2,
              'REQ_PACING': 20}
    sc.configure(list(chans), keys, timers)
    sc.go()
    sc.server_mode(25, SILENT)
    c = chans[25]
    t = 100.0
    for _ in range(4):
        both_lines(sc, c.packet(feed.random_msgs(sc.rng, 40)), t)
        t += 60
    # Gap G of five sequences. Its first request asks for all five, line B then
    # fills the middle one, and the retry asks for each part on its own. Both
    # parts are declared lost, and late replies for one sequence of each part
    # are dropped, as is a reply for channel 40.
    gap = [c.packet(feed.random_msgs(sc.rng, 40)) for _ in range(5)]
    for _ in range(3):
        both_lines(sc, c.packet(feed.random_msgs(sc.rng, 40)), t)
        t += 60
    opened = t - 180
    sc.emit('b', gap[2], int(opened + 900))
    first = gap[0].seq
    sc.at(int(opened) + 600, 'REQSEEN', 25, first, 5)
    sc.at(int(opened) + 2400, 'REQSEEN', 25, first, 2)
    sc.at(int(opened) + 2400, 'REQSEEN', 25, first + 3, 2)
    sc.read(int(opened) + 2400, feed.global_reg(feed.GLOBAL_CNT['REQ_SENT']), 3)
    for _ in range(60):
        both_lines(sc, c.packet(feed.random_msgs(sc.rng, 40)), t)
        t += 100
    late = int(opened) + 300 + 1500 * 3 + 1500
    sc.read(late - 100, feed.chan_reg(25, feed.CHAN_CNT['LOST']), 2)
    sc.at(late, 'INJECT', 25, first + 1)
    sc.at(late + 100, 'INJECT', 25, first + 3)
    sc.at(late + 200, 'INJECT', 40, reply_beyond_channels(sc, c, 40))
    background(sc, chans[26], 100, t)
    sc.chan_counter(25, 'GAP_OPEN', 'eq', 1)
    sc.chan_counter(25, 'LOST', 'eq', 2)
    sc.chan_counter(25, 'FILL_PEER', 'eq', 1)
    sc.chan_counter(25, 'WIN_R', 'eq', 0)
    sc.line_counter('r', 'LATE_REPLY', 'eq', 2)
    sc.global_counter('REQ_SENT', 'eq', 3)
    sc.global_counter('REPLY_UNMATCHED', 'eq', 2)
    sc.knob('drain_idle', 3000)
    sc.knob('end_cycle', max(int(t), late + 1000))


# REQUEST PACING UNDER BACKPRESSURE
def t_req_pacing(sc):
    chans, keys = make_channels(sc, [0, 1, 2, 3])
    timers = {'PEER_WAIT': 200, 'RETRY_INTERVAL': 6000, 'RETRY_LIMIT': 2,
              'REQ_PACING': 150}
    sc.configure(list(chans), keys, timers)
    sc.go()
    for ch in chans:
        sc.server_mode(ch, FULL)
    sc.knob('server_delay', 300)
    sc.knob('tx_ready_pct', 50)
    sc.knob('measure_pacing', 1)
    order = sorted(chans)
    t = 100.0
    # Three rounds of twelve gaps opened within 300 cycles, so the requests
    # queue behind the pacing interval. In each round the request port stops
    # for a while as a request is due, so later requests are due while it
    # waits, and they must still leave REQ_PACING apart.
    for stall in (500, 149, 1200):
        for ch in order:
            both_lines(sc, chans[ch].packet(feed.random_msgs(sc.rng, 30)), t, lag=10)
            t += 25
        opened = t
        for rel in range(6):
            for ch in order:
                pkt = chans[ch].packet(feed.random_msgs(sc.rng, 30))
                if rel % 2 == 1:
                    both_lines(sc, pkt, t, lag=10)
                    t += line_cycles(frame_len(30), 25)
        sc.at(int(opened) + 200 + 2 * 150, 'TXSTALL', stall)
        t += 4000
    for ch in order:
        sc.chan_counter(ch, 'GAP_OPEN', 'eq', 9)
        sc.chan_counter(ch, 'LOST', 'eq', 0)
        sc.chan_counter(ch, 'FILL_RETX', 'eq', 9)
    sc.global_counter('REQ_SENT', 'eq', 36)
    sc.knob('end_cycle', int(t))


# REQUESTS MEETING IN ONE CYCLE
def t_meet_lines(sc):
    chans, keys = make_channels(sc, [15, 16])
    timers = {'PEER_WAIT': 3000, 'RETRY_INTERVAL': 3000, 'RETRY_LIMIT': 1}
    sc.configure(list(chans), keys, timers)
    sc.go()
    c = chans[15]
    t = 100.0
    # Both lines carry channel 15's frames in the same cycles, so the two
    # verdicts of every sequence are ready together and line A must win each
    # one. Every fifth sequence comes late on both lines, so the ties also
    # happen on fills. The host meanwhile reads WIN_A over and over.
    n = 0
    held = []
    for i in range(150):
        pkt = c.packet(feed.random_msgs(sc.rng, sc.rng.randint(10, 200)))
        n += 1
        if i % 5 == 1:
            held.append(pkt)
        else:
            both_lines(sc, pkt, t, lag=0)
        if held and i % 5 == 3:
            both_lines(sc, held.pop(), t + 40, lag=0)
        t += 110
    sc.at(200, 'RMONO', '%x' % feed.chan_reg(15, feed.CHAN_CNT['WIN_A']), 400)
    # the other channel's frames also come in the same cycles on both lines,
    # so neither line falls behind the other
    u = 150
    while u < t:
        both_lines(sc, chans[16].packet(feed.random_msgs(sc.rng, sc.rng.randint(20, 120))), u,
                   lag=0)
        u += 130
    sc.chan_counter(15, 'WIN_A', 'eq', n)
    sc.chan_counter(15, 'WIN_B', 'eq', 0)
    sc.chan_counter(15, 'DUPLICATE', 'eq', n)
    sc.chan_counter(15, 'FILL_PEER', 'eq', 30)
    sc.chan_counter(15, 'LOST', 'eq', 0)
    sc.chan_counter(16, 'WIN_B', 'eq', 0)
    sc.knob('end_cycle', int(t))


def t_meet_flush(sc):
    chans, keys = make_channels(sc, [17, 18])
    timers = {'PEER_WAIT': 3000, 'RETRY_INTERVAL': 3000, 'RETRY_LIMIT': 1}
    sc.configure(list(chans), keys, timers)
    sc.go()
    c = chans[17]
    t = 100.0
    # Each round ends with a flush written at a later offset from the last
    # input beat of the channel's last packet, from before that beat to well
    # past its verdict, so one of them meets the verdict. Line A alone carries
    # the channel, so no late copy can synchronise it again.
    for offset in range(-4, 40):
        for _ in range(3):
            pkt = c.packet(feed.random_msgs(sc.rng, sc.rng.randint(10, 120)))
            fr = sc.emit('a', pkt, int(t))
            t += 70
        last_beat = fr.not_before + line_cycles(len(fr.data), 25) - 20 * 8 / 25 / 3
        sc.at(int(last_beat) + offset, 'FLUSH', 17)
        t += 400
    background(sc, chans[18], 100, t, period=100)
    sc.chan_counter(17, 'GAP_OPEN', 'eq', 0)
    sc.chan_counter(18, 'LOST', 'eq', 0)
    sc.knob('end_cycle', int(t))


def t_meet_timer(sc):
    chans, keys = make_channels(sc, [19, 20])
    timers = {'PEER_WAIT': 500, 'RETRY_INTERVAL': 3000, 'RETRY_LIMIT': 0}
    sc.configure(list(chans), keys, timers)
    sc.go()
    c = chans[19]
    t = 100.0
    # Line A loses one sequence a round, and line B's copy of it, of the same
    # frame length as the copy above it that opened the gap, comes PEER_WAIT
    # later, shifted by -6 to +6 cycles. With RETRY_LIMIT 0 the expiry declares
    # the gap lost, so around the meeting each gap is either filled or lost,
    # never both.
    rounds = 0
    for offset in range(-6, 7):
        for _ in range(3):
            both_lines(sc, c.packet(feed.random_msgs(sc.rng, 60)), t, lag=20)
            t += 60
        gap = c.packet(feed.random_msgs(sc.rng, 60))
        above = c.packet(feed.random_msgs(sc.rng, 60))
        fr = sc.emit('a', above, int(t))
        t += 60
        sc.emit('b', gap, int(fr.not_before) + 500 + offset)
        for _ in range(3):
            sc.emit('a', c.packet(feed.random_msgs(sc.rng, 60)), int(t))
            t += 60
        # line B's own copies of the packets above the gap come after the fill
        t += 700
        rounds += 1
    background(sc, chans[20], 100, t, period=100)
    sc.chan_counter(19, 'GAP_OPEN', 'eq', rounds)
    sc.global_counter('REQ_SENT', 'eq', 0)
    sc.knob('end_cycle', int(t))


# LOSS DECLARATION BOUND
def last_beat(fr):
    """Cycle of a frame's last input beat when the line is idle before it."""
    return int(fr.not_before + line_cycles(len(fr.data), 25) - 20 * 8 / 25 / 3)


def t_loss_bound(sc):
    chans, keys = make_channels(sc, [27, 28])
    sc.configure(list(chans), keys, {'REQ_PACING': 20})
    sc.go()
    sc.server_mode(27, SILENT)
    c = chans[27]
    t = 100.0
    # One gap a phase, with the timers rewritten between phases. The host polls
    # LOST from before the bound, which the early-loss check of the model
    # covers from the other side.
    phases = ((400, 3000, 0), (300, 500, 1), (200, 150, 3), (100, 60, 5))
    for k, (wait, interval, limit) in enumerate(phases):
        sc.write(int(t), 'PEER_WAIT', wait)
        sc.write(int(t), 'RETRY_INTERVAL', interval)
        sc.write(int(t), 'RETRY_LIMIT', limit)
        t += 100
        for _ in range(3):
            both_lines(sc, c.packet(feed.random_msgs(sc.rng, 40)), t)
            t += 60
        c.packet(feed.random_msgs(sc.rng, 40))
        above = c.packet(feed.random_msgs(sc.rng, 40))
        fr = sc.emit('a', above, int(t))
        sc.emit('b', above, int(t) + 30)
        bound = wait + interval * ((1 << limit) - 1)
        sc.at(last_beat(fr) + bound - 150, 'LOSSPOLL', 27, last_beat(fr), bound)
        t += bound + 600
    sc.knob('loss_bound_low', min(w + i * ((1 << n) - 1) for w, i, n in phases))
    background(sc, chans[28], 100, t)
    sc.chan_counter(27, 'GAP_OPEN', 'eq', len(phases))
    sc.chan_counter(27, 'LOST', 'eq', len(phases))
    sc.global_counter('REQ_SENT', 'eq', sum(n for _, _, n in phases))
    sc.knob('end_cycle', int(t))


# LONG ROUND TRIP AT LINE RATE
def t_throughput_round_trip(sc):
    # The throughput load with a 40 us server delay (13,333 cycles), so about
    # 850 one-cell packets are held per gap. Retries wait longer than the delay.
    # A burst every 88 sequences keeps at most about 13 requests outstanding,
    # so no gap waits for a slot and every request counts for the target.
    # The first replies come about 15,600 cycles into a run of 21,300, so the
    # test leaves the 5 Gb/s reply load to the throughput test.
    t_throughput(sc, delay=13333, every=88, reply_load=False)
    sc.write(0, 'RETRY_INTERVAL', 20000)
    sc.knob('retry_interval', 20000)
    sc.knob('max_cycles', 120000)
    sc.global_counter('SLOTS_FULL', 'eq', 0)


# LATENCY BEHIND A LONG PACKET
def t_latency_mixed(sc):
    chans, keys = make_channels(sc, [5, 7])
    sc.configure(list(chans), keys, {'PEER_WAIT': 3000})
    sc.go()
    sc.knob('measure', 1)
    sc.knob('latency_target', 1)
    t = 100.0
    # Every round, channel 5 sends a 1400-byte text and channel 7 a 40-byte
    # text right behind it on the same line, both in order and on both lines.
    for _ in range(40):
        both_lines(sc, cells_packet(sc, chans[5]), t, lag=400)
        both_lines(sc, chans[7].packet(feed.random_msgs(sc.rng, 40)), t + 2, lag=400)
        t += 600
    sc.knob('end_cycle', int(t))


def t_reset_full(sc):
    chans, keys = make_channels(sc, [5, 7])
    timers = {'PEER_WAIT': 100000, 'RETRY_INTERVAL': 100000, 'RETRY_LIMIT': 1,
              'LOW_WATER': 0, 'HOLDOFF': 2000}
    sc.configure(list(chans), keys, timers)
    sc.go()
    x = chans[5]
    t = 100.0
    both_lines(sc, x.packet(feed.random_msgs(sc.rng, 40)), t)
    t += 60
    # X takes every cell above its gap (93 packets of 22 cells and one of 2),
    # then restarts. The first packet of the new session finds no cell, so it
    # is dropped and the session is not reset (the model may take or ignore
    # it). LOW_WATER is then raised, which declares the gap lost, and the
    # second packet of the new session resets the session while the old
    # records still leave, so the reset marker carries its sequence.
    start = t
    x.packet(feed.random_msgs(sc.rng, 40))
    for _ in range(93):
        sc.emit('a', cells_packet(sc, x), int(t))
        t += 200
    sc.emit('a', cells_packet(sc, x, 100), int(t))
    t += 200
    x.restart(x.seq + 1000000)
    sc.emit('a', x.packet(feed.random_msgs(sc.rng, 40)), int(t), cls=MAYBE)
    t += 300
    sc.read(int(t), feed.global_reg(feed.GLOBAL_CNT['REORDER_FULL']), 1)
    sc.read(int(t), feed.line_err_reg('a', LERR['RESET']), 0)
    sc.write(int(t), 'LOW_WATER', 100)
    t += 500
    for _ in range(20):
        sc.emit('a', x.packet(feed.random_msgs(sc.rng, sc.rng.randint(20, 100))), int(t))
        t += 80
    background(sc, chans[7], start, t, period=120)
    sc.chan_counter(5, 'LOST', 'eq', 1)
    sc.line_counter('a', 'RESET', 'eq', 1)
    sc.global_counter('REORDER_FULL', 'eq', 1)
    sc.knob('drain_idle', 4000)
    sc.knob('end_cycle', int(t))


def t_flush_full(sc):
    chans, keys = make_channels(sc, [5, 7])
    timers = {'PEER_WAIT': 100000, 'RETRY_INTERVAL': 100000, 'RETRY_LIMIT': 1,
              'LOW_WATER': 0}
    sc.configure(list(chans), keys, timers)
    sc.go()
    x = chans[5]
    t = 100.0
    both_lines(sc, x.packet(feed.random_msgs(sc.rng, 40)), t)
    t += 60
    # X takes every cell above its gap. With the output stalled, LOW_WATER is
    # raised, which declares the gap lost and releases X's run, and X is then
    # flushed. The run still leaves, and X's next packet, which must wait
    # behind it, finds too few cells (it needs 22, and only what the drain
    # has read ahead is free), so it is dropped and X stays unsynchronised
    # (the model may take or ignore that packet). The packets after the stall
    # synchronise X again behind the run.
    start = t
    x.packet(feed.random_msgs(sc.rng, 40))
    run = x.seq
    for _ in range(93):
        sc.emit('a', cells_packet(sc, x), int(t))
        t += 200
    sc.emit('a', cells_packet(sc, x, 100), int(t))
    t += 300
    stall_at = int(t)
    sc.at(stall_at + 14000, 'DELIVERED', 5, run, 94)
    sc.at(stall_at, 'STALL', 3000)
    sc.write(stall_at + 100, 'LOW_WATER', 100)
    sc.at(stall_at + 300, 'FLUSH', 5)
    sc.emit('a', cells_packet(sc, x), stall_at + 500, cls=MAYBE)
    sc.read(stall_at + 900, feed.global_reg(feed.GLOBAL_CNT['REORDER_FULL']), 1)
    sc.read(stall_at + 900, feed.chan_reg(5, feed.CHAN_CNT['LOST']), 1)
    t = stall_at + 3500
    for _ in range(20):
        both_lines(sc, x.packet(feed.random_msgs(sc.rng, sc.rng.randint(20, 100))), t)
        t += 80
    u = start
    while u < t:
        if not stall_at - 200 < u < stall_at + 3200:
            both_lines(sc, chans[7].packet(feed.random_msgs(sc.rng, 40)), u)
        u += 120
    sc.chan_counter(5, 'LOST', 'eq', 1)
    sc.global_counter('REORDER_FULL', 'eq', 1)
    sc.knob('drain_idle', 4000)
    sc.knob('end_cycle', max(int(t), stall_at + 14000))


# LOSS REPORTS BEHIND REPEATED LOSSES OF LOWER ENTRIES
REPORT_BOUND = 56760    # a loss report with 128 reports and evictions ahead of it


def t_loss_order(sc):
    chans, keys = make_channels(sc, [2, 9])
    timers = {'PEER_WAIT': 60000, 'RETRY_INTERVAL': 100, 'RETRY_LIMIT': 0}
    sc.configure(list(chans), keys, timers)
    sc.go()
    for ch in chans:
        sc.server_mode(ch, SILENT)
    for line in 'ab':
        sc.knob('mac_rate_' + line, feed.rate_eighths(42))
    x, y = chans[2], chans[9]
    t = 100.0
    for _ in range(3):
        both_lines(sc, x.packet(feed.random_msgs(sc.rng, 20)), t, lag=10)
        both_lines(sc, y.packet(feed.random_msgs(sc.rng, 20)), t + 20, lag=10)
        t += 60

    # Channel 2 opens two gaps that wait, so channel 9's gap takes the entry
    # above theirs. Late copies on line B then fill channel 2's gaps, and
    # their two entries are free again for the gaps below.
    missing = []
    for _ in range(2):
        missing.append(x.packet(feed.random_msgs(sc.rng, 20)))
        both_lines(sc, x.packet(feed.random_msgs(sc.rng, 20)), t, lag=10)
        t += 40
    sc.write(int(t), 'PEER_WAIT', 3000)
    t += 100
    y.packet(feed.random_msgs(sc.rng, 20))
    above = y.packet(feed.random_msgs(sc.rng, 20))
    fr = sc.emit('a', above, int(t))
    sc.emit('b', above, int(t) + 10)
    opened = last_beat(fr)
    t += 100
    for pkt in missing:
        sc.emit('b', pkt, int(t))
        t += 30
    t += 100

    # With a PEER_WAIT of 2 and a RETRY_LIMIT of 0, every other sequence of
    # channel 2 is lost on both lines, so its gaps are declared lost one after
    # another and take turns in the two free entries below channel 9's, which
    # is declared lost in the middle of this. The host polls channel 9's LOST from before its
    # deadline up to the report bound with every other entry ahead.
    sc.write(int(t), 'PEER_WAIT', 2)
    t += 100
    sc.at(opened + 2800, 'LOSSPOLL', 9, opened, 3000 + REPORT_BOUND)
    end = t + REPORT_BOUND + 7000
    while t < end:
        x.packet(feed.random_msgs(sc.rng, 3))
        both_lines(sc, x.packet(feed.random_msgs(sc.rng, 3)), t, lag=3)
        t += 16
    # The model takes one bound for every gap, so it gets the longest
    # PEER_WAIT for its late check and the shortest for its early one.
    sc.knob('loss_bound_low', 2)
    sc.chan_counter(9, 'LOST', 'eq', 1)
    sc.chan_counter(2, 'FILL_PEER', 'eq', 2)
    sc.global_counter('GAP_FULL', 'eq', 0)
    sc.knob('max_cycles', int(t) + 20000)
    sc.knob('end_cycle', int(t))


# DEADLINE DECLARATIONS HELD BEHIND A RELEASE OF THEIR CHANNEL
HOLD_BOUND = 5578       # longest hold of a declaration with one starter
REPORT_ALONE = 440      # report of a declaration with nothing issued ahead of it


def t_loss_hold(sc):
    chans, keys = make_channels(sc, [6, 7])
    timers = {'PEER_WAIT': 60000, 'RETRY_INTERVAL': 60000, 'RETRY_LIMIT': 0}
    sc.configure(list(chans), keys, timers)
    sc.go()
    for ch in chans:
        sc.server_mode(ch, SILENT)
    y = chans[6]
    t = 100.0
    for _ in range(3):
        both_lines(sc, y.packet(feed.random_msgs(sc.rng, 20)), t, lag=10)
        t += 40

    def gap(wait_of, t):
        missing = y.packet(feed.random_msgs(sc.rng, 20))
        pkt = y.packet(feed.random_msgs(sc.rng, 20))
        fr = sc.emit('a', pkt, int(t) + 40)
        sc.emit('b', pkt, int(t) + 50)
        sc.write(int(t), 'PEER_WAIT', wait_of(last_beat(fr)))
        return last_beat(fr), missing

    # Channel 6 opens a lowest gap with a PEER_WAIT of 4000, then 40 gaps
    # above it with a PEER_WAIT of 2, which are declared lost in place, and
    # then two gaps whose deadlines fall 60 and 80 cycles after the lowest
    # one's. The lowest gap's declaration releases it and the 40 lost gaps
    # above, about 160 cycles, and channel 6's packets that come meanwhile
    # wait for that release, so the two declarations are held until they are
    # decided. The first must then be declared and reported within the hold
    # bound and the report bound of a declaration alone. The second is filled
    # by a copy on line B verified before its deadline, which waits with the
    # others, so it must be a fill and not a loss.
    opened, _ = gap(lambda opened: 4000, t)
    lowest_due = opened + 4000
    t += 100
    for _ in range(40):
        gap(lambda opened: 2, t)
        t += 60
    t += 100
    opened, _ = gap(lambda opened: lowest_due + 60 - opened, t)
    wait = lowest_due + 60 - opened
    _, missing = gap(lambda opened: lowest_due + 80 - opened, t + 100)
    sc.write(int(t) + 200, 'PEER_WAIT', 60000)
    sc.emit('b', missing, int(lowest_due) + 20)
    sc.at(int(lowest_due) + 40, 'LOSSPOLL', 6, opened, wait + HOLD_BOUND + REPORT_ALONE)
    t = lowest_due - 40
    while t < lowest_due + 600:
        both_lines(sc, y.packet(feed.random_msgs(sc.rng, 20)), t, lag=10)
        t += 20
    background(sc, chans[7], 100, t + 500)
    sc.knob('loss_bound_low', 2)
    sc.chan_counter(6, 'LOST', 'eq', 42)
    sc.chan_counter(6, 'GAP_OPEN', 'eq', 43)
    sc.chan_counter(6, 'FILL_PEER', 'eq', 1)
    sc.global_counter('GAP_FULL', 'eq', 0)
    sc.global_counter('REQ_SENT', 'eq', 0)
    sc.knob('end_cycle', int(t) + 500)


# RETRY RANGES READ WHEN THE FRAME IS BUILT
def t_retry_range(sc):
    # The first case comes from long seed 4: a retry held back by the request
    # pacing alone. It runs as it was, and the cases below follow it.
    random_test.t_retry_range(sc)
    t = sc.knobs['end_cycle']
    ids = (20, 21, 22, 23, 24, 25, 26, 27)
    chans, keys = make_channels(sc, ids)
    timers = {'PEER_WAIT': 300, 'RETRY_INTERVAL': 1500, 'RETRY_LIMIT': 3, 'REQ_PACING': 800}
    sc.configure([3] + list(ids), keys, timers, cycle=t)
    # The model takes one value of each timer for the run: the shortest
    # REQ_PACING for its pacing check, and the first case's loss bound for
    # its early-loss check.
    sc.knob('req_pacing', 800)
    sc.knob('loss_bound_low', 300 + 300 * 7)
    sc.knob('server_delay', 100)
    t += 2000

    def lose(chan, count):
        return [chan.packet(feed.random_msgs(sc.rng, 40)) for _ in range(count)]

    def above(chan, at):
        both_lines(sc, chan.packet(feed.random_msgs(sc.rng, 40)), at, lag=10)

    # The target channel's gap of six sequences asks first, and its retry is
    # due 1500 cycles later. Three other channels' gaps fall due 50 cycles
    # before that retry. The first of them leaves at once, so with REQ_PACING
    # 800 the retry waits behind it and maybe the other two. Meanwhile
    # replies fill part of the target's range: its lower half (injected as the
    # server would send it) in case 0, so the retry asks for the upper half
    # only, and all of it (the server's late answer) in case 1, so the retry
    # sends no frame. The model fails any request for a sequence that had
    # left the output, and REQ_SENT must equal the frames seen.
    for case, (target, others) in enumerate(((20, (21, 22, 23)), (24, (25, 26, 27)))):
        c = chans[target]
        for ch in (target,) + others:
            above(chans[ch], t)
            t += 30
        gap = lose(c, 6)
        above(c, t)
        opened = t
        for k, ch in enumerate(others):
            lose(chans[ch], 2)
            above(chans[ch], opened + 1450 + 10 * k)
            sc.server_mode(ch, FULL)
        sc.at(int(opened) + 1000, 'REQSEEN', target, gap[0].seq, 6)
        if case == 0:
            sc.server_mode(target, SILENT)
            for j in range(3):
                sc.at(int(opened) + 2000 + 20 * j, 'INJECT', target, gap[j].seq)
            sc.at(int(opened) + 4400, 'REQSEEN', target, gap[3].seq, 3)
            for j in range(3, 6):
                sc.emit('b', gap[j], int(opened) + 4400 + 20 * j)
        else:
            sc.server_mode(target, LATE, 1600)
        for k in range(8):
            for ch in (target,) + others:
                above(chans[ch], opened + 2600 + 300 * k + 40 * (ch % 4))
        t = opened + 7000
    for ch in ids:
        sc.chan_counter(ch, 'LOST', 'eq', 0)
    sc.knob('end_cycle', int(t))


# PADDING OF TRUNCATED FRAMES
PAD_FAST = 42       # Gb/s on the wire, so the next frame is queued during padding


def pad_cuts(text, tail):
    """Byte counts kept after the clear header: the first and last 17 of the
    text and tag, which meet every beat alignment, and every 23rd between."""
    total = text + tail
    return [k for k in range(total) if k < 17 or k >= total - 17 or k % 23 == 0]


def t_pad_sweep(sc):
    chans, keys = make_channels(sc, [14, 15, 16])
    sc.configure(list(chans), keys, {'PEER_WAIT': 3000})
    sc.go()
    for line in 'ab':
        sc.knob('mac_rate_' + line, feed.rate_eighths(PAD_FAST))
    tag = 0 if sc.clear else feed.TAG
    t = 100.0

    # Channel 16 only sends its packets here. Their replies are injected on
    # the reply port later, so they are dropped as stale and take line B's
    # path between its frames.
    old = []
    for text in (30, 60, 120, 250, 500, 40, 90, 180) * 2:
        pkt = chans[16].packet(feed.random_msgs(sc.rng, text))
        both_lines(sc, pkt, t, lag=10)
        old.append(pkt)
        t += 120
    old, broken = old[:8], old[8:]
    t += 200

    # Each copy is cut on one line after k bytes past its clear header, and
    # the channel's next packet follows at once on the same line. The other
    # line carries both packets 60 cycles later. After every third cut comes
    # a complete copy of the same text length with a MAC error. Cases
    # alternate the lines and put a VLAN tag on every other pair, and each
    # case on line B gets a reply on the reply port at an offset that moves
    # across the frame.
    counts = {'a': {'TRUNCATED': 0, 'MAC_ERROR': 0}, 'b': {'TRUNCATED': 0, 'MAC_ERROR': 0}}
    texts = (0, 3, 15, 16, 17, 33, 64, 200, 1440)
    cases = []
    for text in texts:
        for j, k in enumerate(pad_cuts(text, tag)):
            cases.append((text, k))
            if j % 3 == 2:
                cases.append((text, None))
    replies = 0
    for n, (text, k) in enumerate(cases):
        line = 'ab'[n % 2]
        other = 'ba'[n % 2]
        ch = 14 if line == 'a' else 15
        vlan = 0x0123 if (n // 2) % 2 else None
        c = chans[ch]
        pkt = c.packet(feed.random_msgs(sc.rng, text))
        after = c.packet(feed.random_msgs(sc.rng, 30))
        if k is None:
            sc.emit(line, pkt, t, 'macerr', vlan=vlan)
            counts[line]['MAC_ERROR'] += 1
        else:
            fr = sc.emit(line, pkt, t, vlan=vlan)
            cut = 58 + (4 if vlan else 0) + k
            fr.pad_budget = feed.missing_blocks(text, vlan is not None, cut, tag)
            fr.data = fr.data[:cut]
            fr.cls, fr.lerr = feed.AUTH_FAIL, LERR['TRUNCATED']
            counts[line]['TRUNCATED'] += 1
        sc.emit(line, after, t + 1, vlan=vlan)
        span = line_cycles(frame_len(text, True), PAD_FAST)
        if line == 'b':
            offset = int(span * ((n // 2) % 5) / 4) - 12
            sc.at(int(t) + offset, 'INJECT', 16, old[replies % len(old)].seq)
            replies += 1
        sc.emit(other, pkt, t + 60)
        sc.emit(other, after, t + 61)
        t += 2 * span + 70

    # Replies cut on the reply port itself, and complete ones with a MAC error
    for j, pkt in enumerate(broken):
        fr = sc.replies[(16, pkt.seq)]
        text = len(pkt.payload) - 16 - tag
        if j % 2 == 0:
            cut = 58 + (7 * j + 3) % (text + tag)
            fr.pad_budget = feed.missing_blocks(text, False, cut, tag)
            fr.data = fr.data[:cut]
            fr.cls, fr.lerr = feed.AUTH_FAIL, LERR['TRUNCATED']
        else:
            fr.tuser = 1
            fr.cls, fr.lerr = feed.AUTH_FAIL, LERR['MAC_ERROR']
    for pkt in broken:
        sc.at(int(t), 'INJECT', 16, pkt.seq)
        t += 150

    # Cut copies that reach the port while the verdict buffer runs out of
    # space. The output is stalled, and six packets of 600 bytes and one of a
    # length that grows by 8 bytes every round fill the buffer ahead of a copy
    # of a 1000-byte text cut after 200 bytes, so the buffer fills at a point
    # that moves beat by beat across the cut copy on each line. The padding
    # bound counts from a point that the ports do not show while the stall
    # reaches the line, so these copies carry no bound and are checked by the
    # model and the counters only.
    t += 500
    for r in range(50):
        line, other = ('a', 'b') if r % 2 == 0 else ('b', 'a')
        c = chans[14 if line == 'a' else 15]
        sc.at(int(t), 'STALL', 600)
        at = t + 20
        for text in (600,) * 6 + (200 + 8 * r,):
            pkt = c.packet(feed.random_msgs(sc.rng, text))
            sc.emit(line, pkt, int(at))
            sc.emit(other, pkt, int(at) + 800)
            at += line_cycles(frame_len(text), PAD_FAST) + 1
        pkt = c.packet(feed.random_msgs(sc.rng, 1000))
        fr = sc.emit(line, pkt, int(at))
        cut = 58 + 200
        fr.data = fr.data[:cut]
        fr.cls, fr.lerr = feed.AUTH_FAIL, LERR['TRUNCATED']
        counts[line]['TRUNCATED'] += 1
        sc.emit(other, pkt, int(at) + 800)
        t += 2400

    for line in 'ab':
        for name, value in counts[line].items():
            sc.line_counter(line, name, 'eq', value)
    for ch in chans:
        sc.chan_counter(ch, 'LOST', 'eq', 0)
    sc.line_counter('r', 'TRUNCATED', 'eq', 4)
    sc.line_counter('r', 'MAC_ERROR', 'eq', 4)
    sc.knob('end_cycle', int(t) + 500)


TESTS = {
    'low_water_drain': t_low_water_drain,
    'retry_range': t_retry_range,
    'loss_order': t_loss_order,
    'loss_hold': t_loss_hold,
    'pad_sweep': t_pad_sweep,
    'flush_full': t_flush_full,
    'reset_full': t_reset_full,
    'latency_mixed': t_latency_mixed,
    'throughput_round_trip': t_throughput_round_trip,
    'loss_bound': t_loss_bound,
    'meet_lines': t_meet_lines,
    'meet_flush': t_meet_flush,
    'meet_timer': t_meet_timer,
    'req_pacing': t_req_pacing,
    'retx_timeout': t_retx_timeout,
    'retx_split': t_retx_split,
    'reset_gaps': t_reset_gaps,
    'reorder_full': t_reorder_full,
    'reorder_low_water': t_reorder_low_water,
    'framing': t_framing,
    'verdict_fill': t_verdict_fill,
}

import feed
from feed import AUTH_FAIL, GOOD, LERR, line_cycles
from scenario import Channel

# SERVER MODES, as the testbench reads them
FULL, HALF, SILENT, SKIP_FIRST, LATE = 0, 1, 2, 3, 4

CORRUPTIONS = ('tag', 'ct', 'aad')
RX_ERRORS = ('trunc', 'macerr', 'runt', 'checksum', 'no_flow', 'protocol', 'version')
EVERY_RX_ERROR = ('trunc', 'macerr', 'runt', 'runt_macerr', 'checksum', 'ethertype', 'protocol',
                  'fragment', 'total_length', 'no_flow', 'channel', 'version', 'udp_length',
                  'udp_ip_length')
LOST = ('lose', 'lose')
CLEAN = (None, None)


class Line:
    """Delay, jitter, loss and corruption of one line, drawn from the seed."""

    def __init__(self, rng, clear=False):
        self.rng = rng
        self.clear = clear
        self.delay = rng.randint(0, 250)
        self.jitter = rng.randint(0, 30)
        self.loss = rng.uniform(0.002, 0.025)
        self.burst = rng.uniform(0.0, 0.006)
        self.burst_len = rng.randint(2, 10)
        self.bad = rng.uniform(0.002, 0.02)
        self.rx_error = rng.uniform(0.0, 0.006)
        self.vlan = rng.choice((None, rng.randrange(1 << 16)))
        self.burst_left = 0

    def impair(self):
        rng = self.rng
        if self.burst_left:
            self.burst_left -= 1
            return 'lose'
        if rng.random() < self.burst:
            self.burst_left = rng.randint(1, self.burst_len) - 1
            return 'lose'
        roll = rng.random()
        if roll < self.loss:
            return 'lose'
        if roll < self.loss + self.bad:
            # the clear build has no tag to fail
            return None if self.clear else rng.choice(CORRUPTIONS)
        if roll < self.loss + self.bad + self.rx_error:
            return rng.choice(RX_ERRORS)
        return None

    def arrival(self, t):
        return int(t + self.delay + self.rng.randint(0, self.jitter))


def text_size(rng):
    roll = rng.random()
    if roll < 0.08:
        return 0
    if roll < 0.6:
        return rng.randint(3, 120)
    if roll < 0.92:
        return rng.randint(120, 600)
    return rng.randint(600, feed.MAX_TEXT)


def message_mix(rng, text):
    roll = rng.random()
    if roll < 0.7:
        return feed.random_msgs(rng, text)
    if roll < 0.85:
        return feed.random_msgs(rng, text, 200)
    return feed.random_msgs(rng, text, 16)


def frame_cycles(text):
    return line_cycles(78 + text, 25)


def disabled_frames(sc, rng, lines, channel, key, count, first, last):
    """Frames of a channel that has flows but is not enabled, dropped as DISABLED."""
    for _ in range(count):
        t = rng.randint(first, last)
        pkt = feed.Packet(channel, rng.randint(1, 1 << 40), key.epoch,
                          feed.random_msgs(rng, rng.randint(10, 200)), 0)
        pkt.payload = sc.seal(pkt, key)
        name = rng.choice('ab')
        data = feed.build_frame(pkt.payload, feed.group_ip(name, channel),
                                feed.group_port(name, channel), vlan=lines[name].vlan)
        sc.add_frame(name, feed.Frame(data, channel, pkt.seq, 0, feed.RX_DROP,
                                      LERR['DISABLED'], t))


def register_accesses(sc, at, pacing):
    """Refused accesses, a strobed write, and a read in its write's cycle."""
    sc.at(at, 'WE', '%x' % feed.REG['ID'], '0')
    sc.at(at, 'RE', '3000')
    sc.at(at, 'WS', '%x' % feed.REG['STALE_DIST'], '12340000', '1')
    sc.read(at, 'STALE_DIST', feed.REG_RESET['STALE_DIST'])
    sc.at(at, 'WRSAME', '%x' % feed.REG['REQ_PACING'], '%x' % pacing, '%x' % pacing)


def t_random(sc):
    rng = sc.rng

    # CHANNELS AND KEYS
    count = rng.randint(5, 8)
    order = rng.sample(range(32), count)
    wrap_ch, key_ch, restart_ch, flush_ch, beat_ch = order[:5]
    aes256 = set(rng.sample(order, rng.randint(1, count - 1)))
    chans = {}
    keys = []
    for ch in order:
        if ch == wrap_ch:
            seq = (1 << 64) - rng.randint(10, 40)
        else:
            seq = rng.randint(100000, 1 << 40)
        info = sc.new_key(rng.randint(0, 254), ch in aes256)
        chans[ch] = Channel(sc, ch, seq, {info.epoch: info}, info.epoch)
        keys.append((ch, 0, info))
    disabled_ch = rng.choice([ch for ch in range(32) if ch not in order])
    disabled_key = sc.new_key(rng.randint(0, 255))
    old_key = keys[order.index(key_ch)][2]
    new_key = sc.new_key(old_key.epoch + 1, rng.random() < 0.5)

    # TIMERS, LINES AND OUTSIDE DEVICES
    peer_wait = rng.randint(1200, 2500)
    interval = rng.randint(300, 1500)
    limit = rng.randint(0, 2)
    bound = peer_wait + interval * ((1 << limit) - 1)
    grace = rng.randint(2500, 5000)
    timers = {'PEER_WAIT': peer_wait, 'RETRY_INTERVAL': interval, 'RETRY_LIMIT': limit,
              'REQ_PACING': rng.randint(10, 80), 'REPLY_TIMEOUT': rng.randint(3000, 20000),
              'HOLDOFF': 20000, 'GRACE': grace}
    req_vlan = rng.choice((0, (1 << 16) | rng.randrange(1 << 16)))
    irq_enable = rng.randint(0, 3)
    lines = {'a': Line(rng, sc.clear), 'b': Line(rng, sc.clear)}
    for name, line in lines.items():
        sc.vlan[name] = line.vlan
    max_delay = max(line.delay + line.jitter for line in lines.values())
    for ch in order:
        mode = rng.choice((FULL, FULL, FULL, HALF, SILENT, SKIP_FIRST, LATE))
        sc.server_mode(ch, mode, 1 if mode == SKIP_FIRST else 2 * bound)
    sc.server_mode(key_ch, SILENT)
    sc.knob('server_delay', rng.randint(50, 1500))
    sc.knob('sink_ready_pct', rng.randint(70, 100))
    sc.knob('mac_idle_pct', rng.randint(0, 15))
    sc.knob('expect_no_overflow', 0)
    sc.knob('time_start', (rng.randint(1, 1000) << 32) - rng.randint(0, 60000))
    load = rng.uniform(0.25, 0.45)
    sc.configure(order + [disabled_ch], keys, timers, enable=order, req_vlan=req_vlan,
                 irq_enable=irq_enable)
    sc.go()

    # TIMELINE
    # Traffic pauses from the block reset until the host has configured the
    # block again, so only the frames the MACs held at the reset come between.
    beat_at = rng.randint(1500, 2500)
    early_stall = beat_at + 3000
    early_stall_len = rng.randint(1500, 3000)
    reset_at = early_stall + early_stall_len + rng.randint(500, 2000)
    config_at = reset_at + 1000
    live_at = config_at + 300 * count + 800
    key_commit = live_at + 800
    switch = key_commit + 1200
    inside = switch + 200 + max_delay + 450
    after = switch + 200 + max_delay + 250 + grace + 600
    restart_at = switch + 1500
    flush_at = after + bound + 1500
    stall_at = flush_at + 800
    stall_len = rng.randint(1500, 3000)
    end = stall_at + stall_len + bound + 3000

    peer_fill = live_at + 400

    # SCHEDULE of publish times and channels
    pins = sorted([(300, beat_ch), (beat_at, beat_ch), (live_at + 100, key_ch),
                   (live_at + 150, beat_ch),
                   (peer_fill, beat_ch), (peer_fill + 60, beat_ch),
                   (switch - 400, key_ch), (switch, key_ch), (after + 200, key_ch)])
    schedule = []
    t = 100.0
    while t < end:
        if reset_at - 600 <= t < reset_at - 80:
            t = reset_at - 80
            continue
        if reset_at - 80 <= t < reset_at + 150:
            gap = frame_cycles(100) + 1
        elif reset_at + 150 <= t < live_at:
            t = live_at
            continue
        else:
            gap = frame_cycles(230) / load * rng.uniform(0.5, 1.5)
        if pins and t >= pins[0][0]:
            ch = pins.pop(0)[1]
        elif flush_at - 1800 <= t < flush_at - 300 and rng.random() < 0.5:
            ch = flush_ch
        else:
            ch = rng.choice(order)
        schedule.append((t, ch))
        t += gap

    def first_at(ch, t0):
        return next(i for i, (t, c) in enumerate(schedule) if c == ch and t >= t0)

    def last_before(ch, t0):
        return max(i for i, (t, c) in enumerate(schedule) if c == ch and t < t0)

    # FORCED EVENTS by schedule index: impairments on lines A and B
    forced = {}
    # Frames arrive on both lines without delay around the reset and after a
    # quiet wire, so that every MAC holds a whole frame when the reset ends.
    burst = {i for i, (t, c) in enumerate(schedule) if reset_at - 80 <= t < reset_at + 150}
    text_of = {i: 100 for i in burst}
    # Each forced gap's channel is synchronised by a clean packet before it.
    forced[first_at(beat_ch, 300)] = CLEAN
    forced[first_at(key_ch, live_at + 100)] = CLEAN
    forced[first_at(beat_ch, live_at + 150)] = CLEAN
    # a heartbeat lost on both lines and filled by its reply
    beat = first_at(beat_ch, beat_at)
    beat_next = first_at(beat_ch, schedule[beat][0] + 1)
    forced[beat], forced[beat_next] = LOST, CLEAN
    text_of[beat] = 0
    beat_inject = int(schedule[beat_next][0]) + max_delay + 250
    # the old epoch lost just before the switch, and its reply inside the window
    old_lost = last_before(key_ch, switch)
    new_first = first_at(key_ch, switch)
    assert schedule[new_first][0] < switch + 200
    forced[old_lost], forced[new_first] = LOST, CLEAN
    # the new epoch lost after the expiry, with its reply still under the old epoch
    late_lost = first_at(key_ch, after + 200)
    late_next = first_at(key_ch, schedule[late_lost][0] + 1)
    forced[late_lost], forced[late_next] = LOST, CLEAN
    late_inject = int(schedule[late_next][0]) + max_delay + 250
    # the flush channel loses a sequence on both lines in its peer wait
    flush_gap = last_before(flush_ch, flush_at - peer_wait + 500)
    forced[flush_gap] = LOST
    # a copy lost on the leading line and filled late by the other one
    lead = min('ab', key=lambda name: lines[name].delay)
    lag = 'b' if lead == 'a' else 'a'
    peer_lost = first_at(beat_ch, peer_fill)
    forced[peer_lost] = ('lose', None) if lead == 'a' else (None, 'lose')
    forced[first_at(beat_ch, schedule[peer_lost][0] + 1)] = CLEAN
    # every receive error once, after the reset so the counters show them
    free = [i for i in range(len(schedule)) if i not in forced and i not in text_of and
            schedule[i][0] > live_at + 3000]
    for i, kind in zip(rng.sample(free, len(EVERY_RX_ERROR)), EVERY_RX_ERROR):
        forced[i] = (kind, None) if rng.random() < 0.5 else (None, kind)
    # the longest text with the longest message, and one-byte messages
    free = [i for i in range(len(schedule)) if i not in forced and i not in text_of]
    big, tiny = rng.sample(free, 2)
    msgs_of = {big: [bytes(rng.getrandbits(8) for _ in range(feed.MAX_MSG))],
               tiny: [bytes([rng.getrandbits(8)]) for _ in range(rng.randint(1, 40))]}

    protect = [(beat_at - 300, beat_inject + 500), (early_stall - 100, reset_at + 100),
               (key_commit - 300, late_inject + 500),
               (flush_at - 2500, stall_at + stall_len + 100)]

    # PACKETS
    sent = []
    restart_from = None
    both_lost = 0
    for i, (t, ch) in enumerate(schedule):
        c = chans[ch]
        if ch == key_ch and t >= switch and c.epoch == old_key.epoch:
            c.keys[new_key.epoch] = new_key
            c.epoch = new_key.epoch
        if ch == restart_ch and t >= restart_at and c.session == 0:
            restart_from = c.seq - 1
            c.restart(rng.choice((c.seq + 1000000, rng.randint(1, 1000))))
        if i in msgs_of:
            msgs = msgs_of[i]
        else:
            msgs = message_mix(rng, text_of[i] if i in text_of else text_size(rng))
        pkt = c.packet(msgs)
        sent.append(pkt)
        how = forced.get(i)
        if how is None and both_lost:
            both_lost -= 1
            how = LOST
        elif how is None:
            roll = rng.random()
            if roll < 0.004:
                both_lost = rng.randint(1, 5)
                how = LOST
            elif roll < 0.014:
                how = LOST
            elif roll < 0.018:
                how = CLEAN if sc.clear else (rng.choice(CORRUPTIONS), rng.choice(CORRUPTIONS))
            else:
                how = (lines['a'].impair(), lines['b'].impair())
        if i in burst:
            how = CLEAN
        for name, impair in zip('ab', how):
            at = int(t) if i in burst else lines[name].arrival(t)
            if i == peer_lost and name == lag:
                at += 400
            sc.emit(name, pkt, at, impair, pad=rng.choice((0, 0, 0, 5)))

    # reordering on each line, between neighbours close in time
    for name in 'ab':
        frames = sorted(sc.frames[name], key=lambda f: f.not_before)
        for _ in range(len(frames) // 50):
            j = rng.randrange(len(frames) - 1)
            if frames[j + 1].not_before - frames[j].not_before < 150:
                frames[j].not_before, frames[j + 1].not_before = (
                    frames[j + 1].not_before, frames[j].not_before)

    # REPLIES: the heartbeat, the old epoch in and after the window, an old session
    sc.at(beat_inject, 'INJECT', beat_ch, sent[beat].seq)
    sc.at(inside, 'INJECT', key_ch, sent[old_lost].seq)
    # In the clear build the epoch byte is ignored and no reply is sent, so
    # the gap is declared lost.
    if not sc.clear:
        stale = feed.Packet(key_ch, sent[late_lost].seq, old_key.epoch, sent[late_lost].msgs, 0)
        stale.payload = feed.seal(stale, old_key)
        fr = sc.reply_frame(stale)
        fr.cls, fr.lerr = AUTH_FAIL, LERR['KEY_MISS']
        sc.replies[(key_ch, stale.seq)] = fr
        sc.at(late_inject, 'INJECT', key_ch, stale.seq)
    assert restart_from is not None
    sc.at(restart_at + 1500, 'INJECT', restart_ch, restart_from)

    # KEY ROTATION with the grace window
    if not sc.clear:
        sc.load_key(key_commit, key_ch, 1, new_key)
        both = 1 | (old_key.epoch << 8) | (1 << 16) | (new_key.epoch << 24)
        sc.read(inside, feed.key_slot_reg(key_ch), both | 2)
        sc.read(after, feed.key_slot_reg(key_ch), (1 << 16) | (new_key.epoch << 24), 0xFFFF0003)

    # FLUSH: packets held above the flush gap never leave
    gap_seq = sent[flush_gap].seq
    sc.at(flush_at, 'FLUSH', flush_ch)
    for pkt in sent:
        if pkt.ch != flush_ch or not 0 < (pkt.seq - gap_seq) % (1 << 64) < 1000:
            continue
        frames = [f for name in 'ab' for f in sc.frames[name]
                  if f.ch == flush_ch and f.seq == pkt.seq and f.cls == GOOD]
        if frames and max(f.not_before for f in frames) < flush_at - 300:
            sc.at(0, 'NODELIVER', flush_ch, pkt.seq, len(frames))

    disabled_frames(sc, rng, lines, disabled_ch, disabled_key, 3, live_at + 3000, end - 3000)
    register_accesses(sc, live_at + 300, timers['REQ_PACING'])
    if sc.clear:
        sc.at(after + 300, 'RE', '%x' % feed.key_slot_reg(key_ch))
        sc.at(end + 500, 'WE', '%x' % feed.REG['KEY_CMD'], '2')
    else:
        sc.at(after + 300, 'KEYREF', sc.key_index(key_ch, 1, new_key))
        sc.at(end + 500, 'KEYCTRL', key_ch, 1)
        sc.at(end + 500, 'RETIRE')
        sc.read(end + 500, feed.key_slot_reg(key_ch), 0, 0x00030003)

    # OUTPUT STALLS: two long ones hold the inputs back while a reply waits
    sc.at(early_stall, 'STALL', early_stall_len)
    first = next(pkt for pkt in sent if pkt.ch != wrap_ch)
    sc.at(early_stall + 300, 'INJECT', first.ch, first.seq)
    sc.at(stall_at, 'STALL', stall_len)
    sc.at(stall_at + 300, 'INJECT', beat_ch, sent[beat_next].seq)
    for _ in range(rng.randint(3, 8)):
        at = rng.randint(200, end - 1000)
        length = rng.randint(20, 400)
        if all(at + length < lo or at > hi for lo, hi in protect):
            sc.at(at, 'STALL', length)

    # BLOCK RESET in mid-traffic, then the host configures the block again
    sc.read(reset_at, feed.global_reg(feed.GLOBAL_CNT['GAP_FULL']), 0)
    sc.read(reset_at, feed.global_reg(feed.GLOBAL_CNT['REORDER_FULL']), 0)
    sc.at(reset_at, 'RESET', rng.randint(12, 60))
    sc.read(reset_at, 'CHAN_ENABLE', 0)
    sc.read(reset_at, 'LOCAL_IP', 0)
    if not sc.clear:
        sc.read(reset_at, feed.key_slot_reg(key_ch), 0)
    sc.configure(order + [disabled_ch], keys, timers, enable=order, req_vlan=req_vlan,
                 irq_enable=irq_enable, cycle=config_at)
    sc.at(config_at, 'LIVE')
    sc.knob('reset_maybe', 1)

    # The loss checks assume no gap ended early for want of table entries or cells.
    sc.global_counter('GAP_FULL', 'eq', 0)
    sc.global_counter('REORDER_FULL', 'eq', 0)
    sc.chan_counter(key_ch, 'FILL_RETX', 'ge', 1)
    sc.chan_counter(key_ch, 'LOST', 'ge', 1)
    sc.chan_counter(key_ch, 'GAP_OPEN', 'ge', 2)
    sc.chan_counter(beat_ch, 'FILL_PEER', 'ge', 1)
    if not sc.clear:
        sc.line_counter('r', 'KEY_MISS', 'ge', 1)
    sc.line_counter('r', 'LATE_REPLY', 'ge', 1)
    if abs(lines['a'].delay - lines['b'].delay) > 100:
        sc.line_counter(lag, 'STALE', 'ge', 1)
    # counters only after the last packets' gaps have ended, as in the long mode
    sc.knob('drain_idle', max(4000, bound + 2000))
    sc.knob('max_cycles', end + 40000)
    sc.knob('end_cycle', end)


# LONG MODE
LONG_PACKETS = 20000
ROUND_KINDS = ('sparse', 'moderate', 'high', 'line', 'hot')


def long_timers(rng):
    """Short bounds like the short mode, or long ones that let held data pile up."""
    if rng.random() < 0.5:
        return rng.randint(1200, 2500), rng.randint(300, 1500), rng.randint(0, 2)
    return rng.randint(2500, 6000), rng.randint(1500, 5000), rng.randint(1, 3)


def far_restart(rng, seq, used):
    """A new session sequence far from every sequence of the channel's sessions
    so far (used holds their first and last), so no sequence is published twice."""
    while True:
        new = rng.choice((seq + rng.randint(10 ** 6, 10 ** 9), rng.randint(1, 1000)))
        new %= 1 << 64
        if all(not lo - 10 ** 5 <= new <= hi + 10 ** 5 for lo, hi in used):
            return new


class Rounds:
    """Publish times of the run, round by round, each round at its own load."""

    def __init__(self, rng):
        self.rng = rng
        self.times = []             # (t, kind)

    def add(self, kind, start, count, cap=None):
        rng = self.rng
        t = start
        if kind == 'line':
            period = line_cycles(128, 25)
        elif kind == 'sparse':
            load = rng.uniform(0.03, 0.15)
        elif kind == 'moderate':
            load = rng.uniform(0.25, 0.55)
        else:
            load = rng.uniform(0.6, 0.95)
        for _ in range(count):
            if cap is not None and t >= cap:
                break
            self.times.append((t, kind))
            if kind == 'line':
                t += period
            else:
                t += frame_cycles(230) / load * rng.uniform(0.5, 1.5)
        return t


def t_random_long(sc, packets=LONG_PACKETS):
    rng = sc.rng
    clear = sc.clear
    if not clear:
        sc.knob('key_model', 1)
    sc.knob('pressure', 1)
    sc.knob('min_delivered', packets)

    # CHANNELS AND KEYS
    count = rng.randint(7, 10)
    order = rng.sample(range(32), count)
    wrap_ch, beat_ch, restart_ch, flush_ch = order[:4]
    key_chs = order[4:6]
    hot_ch = rng.choice(order[6:])
    aes256 = set(rng.sample(order, rng.randint(1, count - 1)))
    chans = {}
    keys = []
    for ch in order:
        if ch == wrap_ch:
            seq = (1 << 64) - rng.randint(10, 40)
        else:
            seq = rng.randint(100000, 1 << 40)
        info = sc.new_key(rng.randint(0, 254), ch in aes256)
        chans[ch] = Channel(sc, ch, seq, {info.epoch: info}, info.epoch)
        keys.append((ch, 0, info))
    disabled_ch = rng.choice([ch for ch in range(32) if ch not in order])
    disabled_key = sc.new_key(rng.randint(0, 255))

    # TIMERS, LINES AND OUTSIDE DEVICES
    peer_wait, interval, limit = long_timers(rng)
    bound = peer_wait + interval * ((1 << limit) - 1)
    grace = rng.randint(2500, 6000)
    holdoff = rng.randint(4000, 20000)
    low_water = rng.choice((64, 64, rng.randint(16, 200), rng.randint(200, 1200)))
    timers = {'PEER_WAIT': peer_wait, 'RETRY_INTERVAL': interval, 'RETRY_LIMIT': limit,
              'REQ_PACING': rng.randint(10, 80), 'REPLY_TIMEOUT': rng.randint(3000, 20000),
              'HOLDOFF': holdoff, 'GRACE': grace, 'LOW_WATER': low_water}
    sc.knob('low_water', low_water)
    req_vlan = rng.choice((0, (1 << 16) | rng.randrange(1 << 16)))
    irq_enable = rng.randint(0, 3)
    lines = {'a': Line(rng, clear), 'b': Line(rng, clear)}
    for name, line in lines.items():
        sc.vlan[name] = line.vlan
    max_delay = max(line.delay + line.jitter for line in lines.values())
    for ch in order:
        mode = rng.choice((FULL, FULL, FULL, HALF, SILENT, SKIP_FIRST, LATE))
        sc.server_mode(ch, mode, 1 if mode == SKIP_FIRST else 2 * bound)
    # A reply would fill a flush gap before the flush when the host runs late.
    for ch in key_chs + [flush_ch]:
        sc.server_mode(ch, SILENT)
    # The hot channel's gaps live their whole bound, so its held data piles up.
    hot_mode = rng.choice((SILENT, HALF, LATE))
    sc.server_mode(hot_ch, hot_mode, 2 * bound)
    sink_pct = rng.randint(70, 100)
    sc.knob('server_delay', rng.randint(50, 1500))
    sc.knob('sink_ready_pct', sink_pct)
    sc.knob('mac_idle_pct', rng.randint(0, 15))
    sc.knob('expect_no_overflow', 0)
    sc.knob('time_start', (rng.randint(1, 1000) << 32) - rng.randint(0, 60000))
    sc.configure(order + [disabled_ch], keys, timers, enable=order, req_vlan=req_vlan,
                 irq_enable=irq_enable)
    sc.go()

    # TIMELINE
    # A moderate round, a block reset as in the short mode, then rounds of drawn
    # kinds until enough packets are published, and a clean sparse tail so
    # that every gap ends before the run does.
    rounds = Rounds(rng)
    beat_at = rng.randint(1500, 2500)
    early_stall = beat_at + 3000
    early_stall_len = rng.randint(1500, 3000)
    reset_at = early_stall + early_stall_len + rng.randint(500, 2000)
    config_at = reset_at + 1000
    live_at = config_at + 300 * count + 800
    rounds.add('moderate', 100.0, 10 ** 6, cap=reset_at - 600)
    t = reset_at - 80
    while t < reset_at + 150:
        rounds.times.append((t, 'reset'))
        t += frame_cycles(100) + 1
    target = int(packets * 1.15)
    kinds = list(ROUND_KINDS) + [rng.choice(ROUND_KINDS) for _ in range(rng.randint(3, 7))]
    rng.shuffle(kinds)
    kinds = ['moderate'] + kinds
    t = live_at
    k = 0
    while len(rounds.times) < target:
        kind = kinds[k % len(kinds)]
        k += 1
        size = rng.randint(800, 3000)
        cap = t + 40000 if kind == 'sparse' else None
        t = rounds.add(kind, t, min(size, target - len(rounds.times)), cap)
    tail_at = int(t)
    t = rounds.add('sparse', t, 10 ** 6, cap=t + bound + 6000)
    end = int(t)

    # EVENTS, placed after the live point and before the tail
    first_event = live_at + 3000
    last_event = tail_at - 2000
    span = last_event - first_event
    assert span > 100000, span

    def spaced(n, gap, lo=first_event, hi=last_event):
        """n times between lo and hi, at least gap apart."""
        room = hi - lo - gap * (n - 1)
        assert room > 0, (n, gap, lo, hi)
        picks = sorted(rng.uniform(0, room) for _ in range(n))
        return [int(lo + p + gap * i) for i, p in enumerate(picks)]

    after_of = lambda switch: switch + 200 + max_delay + 250 + grace + 600
    rotations = {}
    for ch in key_chs:
        n = rng.randint(2, 4)
        rotations[ch] = spaced(n, after_of(1200) + 6000)
    restarts = spaced(rng.randint(2, 4), holdoff + 4000)
    flushes = spaced(rng.randint(2, 4), bound + 8000, lo=first_event + peer_wait)
    beats = spaced(rng.randint(2, 4), 3000)
    fills = spaced(rng.randint(2, 4), 2000)
    stalls = spaced(rng.randint(3, 6), 6000)
    sinks = spaced(rng.randint(3, 6), 10000)
    flush_pre = [(f - 1800, f - 300) for f in flushes]

    # keep long stalls off the key switches, so the first new-epoch copy is taken
    switch_spans = [(c + 700, c + 2600) for ch in key_chs for c in rotations[ch]]
    stalls = [s for s in stalls if all(s + 3000 < lo or s > hi for lo, hi in switch_spans)]

    pins = [(300, beat_ch), (beat_at, beat_ch), (live_at + 100, beat_ch)]
    for ch in key_chs:
        pins.append((live_at + 100, ch))
        for c in rotations[ch]:
            switch = c + 1200
            pins += [(switch - 400, ch), (switch, ch), (after_of(switch) + 200, ch)]
    for b in beats:
        pins.append((b, beat_ch))
    for f in fills:
        pins.append((f, beat_ch))
    pins.sort()

    # SCHEDULE of publish times and channels
    schedule = []
    kind_of = []
    for t, kind in rounds.times:
        if pins and t >= pins[0][0]:
            ch = pins.pop(0)[1]
        elif any(lo <= t < hi for lo, hi in flush_pre) and rng.random() < 0.5:
            ch = flush_ch
        elif kind == 'hot' and rng.random() < 0.7:
            ch = hot_ch
        else:
            ch = rng.choice(order)
        schedule.append((t, ch))
        kind_of.append(kind)

    def first_at(ch, t0):
        return next(i for i, (t, c) in enumerate(schedule) if c == ch and t >= t0)

    def last_before(ch, t0):
        return max(i for i, (t, c) in enumerate(schedule) if c == ch and t < t0)

    # FORCED EVENTS by schedule index
    forced = {}
    text_of = {i: 100 for i, kind in enumerate(kind_of) if kind == 'reset'}
    injects = []                # (cycle, channel, schedule index)
    stale_injects = []          # (cycle, channel, schedule index, old key)
    for t0 in (300, live_at + 100):
        forced[first_at(beat_ch, t0)] = CLEAN
    for ch in key_chs:
        forced[first_at(ch, live_at + 100)] = CLEAN
    # heartbeats lost on both lines and filled by their replies
    for b in [beat_at] + beats:
        beat = first_at(beat_ch, b)
        beat_next = first_at(beat_ch, schedule[beat][0] + 1)
        forced[beat], forced[beat_next] = LOST, CLEAN
        text_of[beat] = 0
        injects.append((int(schedule[beat_next][0]) + max_delay + 250, beat_ch, beat))
    # key rotations: the old epoch lost just before each switch and its reply
    # inside the window, the new epoch lost after the expiry and its reply still
    # under the old epoch
    switches = {ch: [] for ch in key_chs}
    key_reads = []
    for ch in key_chs:
        for c in rotations[ch]:
            switch = c + 1200
            after = after_of(switch)
            old_lost = last_before(ch, switch)
            new_first = first_at(ch, switch)
            forced[old_lost], forced[new_first] = LOST, CLEAN
            inside = switch + 200 + max_delay + 450
            injects.append((inside, ch, old_lost))
            late_lost = first_at(ch, after + 200)
            late_next = first_at(ch, schedule[late_lost][0] + 1)
            forced[late_lost], forced[late_next] = LOST, CLEAN
            switches[ch].append((c, switch, late_lost))
            stale_injects.append((int(schedule[late_next][0]) + max_delay + 250, ch, late_lost))
            key_reads += [(ch, inside), (ch, after)]
    # flush gaps, each lost on both lines in its peer wait
    flush_gaps = []
    for f in flushes:
        gap = last_before(flush_ch, f - peer_wait + 500)
        forced[gap] = LOST
        flush_gaps.append((f, gap))
    # copies lost on the leading line and filled late by the other one
    lead = min('ab', key=lambda name: lines[name].delay)
    lag = 'b' if lead == 'a' else 'a'
    peer_lost = set()
    for f in fills:
        i = first_at(beat_ch, f)
        if i in forced:
            continue
        peer_lost.add(i)
        forced[i] = ('lose', None) if lead == 'a' else (None, 'lose')
        forced[first_at(beat_ch, schedule[i][0] + 1)] = CLEAN
    # every receive error twice, after the reset
    free = [i for i in range(len(schedule)) if i not in forced and i not in text_of and
            first_event <= schedule[i][0] < tail_at]
    picks = rng.sample(free, 2 * len(EVERY_RX_ERROR))
    for i, kind in zip(picks, EVERY_RX_ERROR + EVERY_RX_ERROR):
        forced[i] = (kind, None) if rng.random() < 0.5 else (None, kind)
    free = [i for i in range(len(schedule)) if i not in forced and i not in text_of]
    big, tiny = rng.sample(free, 2)
    msgs_of = {big: [bytes(rng.getrandbits(8) for _ in range(feed.MAX_MSG))],
               tiny: [bytes([rng.getrandbits(8)]) for _ in range(rng.randint(1, 40))]}

    # PACKETS
    line_text = 128 - sc.overhead()
    rotation_keys = {ch: [sc.new_key((chans[ch].epoch + 1 + j) % 256, rng.random() < 0.5)
                          for j in range(len(switches[ch]))] for ch in key_chs}
    pending = {ch: [(s[1], info) for s, info in zip(switches[ch], rotation_keys[ch])]
               for ch in key_chs}
    late_of = {s[2]: ch for ch in key_chs for s in switches[ch]}
    old_keys = {}               # key of the epoch before the last switch, and of each late loss
    restart_left = list(restarts)
    restart_from = []
    session_first = chans[restart_ch].seq
    used = []
    sent = []
    both_lost = 0
    for i, (t, ch) in enumerate(schedule):
        c = chans[ch]
        kind = kind_of[i]
        while ch in pending and pending[ch] and t >= pending[ch][0][0]:
            _, info = pending[ch].pop(0)
            old_keys[ch] = c.keys[c.epoch]
            c.keys[info.epoch] = info
            c.epoch = info.epoch
        if ch == restart_ch and restart_left and t >= restart_left[0]:
            restart_left.pop(0)
            restart_from.append((int(t), c.seq - 1))
            used.append((session_first, c.seq))
            c.restart(far_restart(rng, c.seq, used))
            session_first = c.seq
        if i in msgs_of:
            msgs = msgs_of[i]
        elif kind == 'line' and i not in text_of:
            msgs = feed.random_msgs(rng, line_text, 32, 4)
        else:
            msgs = message_mix(rng, text_of[i] if i in text_of else text_size(rng))
        pkt = c.packet(msgs)
        sent.append(pkt)
        if i in late_of:
            old_keys[('late', i)] = old_keys[ch]
        how = forced.get(i)
        if how is None and t >= tail_at:
            how = CLEAN
        elif how is None and both_lost:
            both_lost -= 1
            how = LOST
        elif how is None:
            roll = rng.random()
            if kind == 'line' and roll < 1 / 55:
                both_lost = 10
                how = LOST
            elif kind == 'hot' and ch == hot_ch and roll < 0.01:
                how = LOST
            elif roll < 0.004:
                both_lost = rng.randint(1, 5)
                how = LOST
            elif roll < 0.014:
                how = LOST
            elif roll < 0.018:
                how = CLEAN if clear else (rng.choice(CORRUPTIONS), rng.choice(CORRUPTIONS))
            else:
                how = (lines['a'].impair(), lines['b'].impair())
        if kind == 'reset':
            how = CLEAN
        for name, impair in zip('ab', how):
            at = int(t) if kind == 'reset' else lines[name].arrival(t)
            if i in peer_lost and name == lag:
                at += 400
            sc.emit(name, pkt, at, impair, pad=rng.choice((0, 0, 0, 5)))

    # reordering on each line, between neighbours close in time
    for name in 'ab':
        frames = sorted(sc.frames[name], key=lambda f: f.not_before)
        for _ in range(len(frames) // 50):
            j = rng.randrange(len(frames) - 1)
            if frames[j + 1].not_before - frames[j].not_before < 150:
                frames[j].not_before, frames[j + 1].not_before = (
                    frames[j + 1].not_before, frames[j].not_before)

    # REPLIES
    for at, ch, i in injects:
        sc.at(at, 'INJECT', ch, sent[i].seq)
    # In the clear build the epoch byte is ignored and no reply is sent, so
    # the gap is declared lost.
    if not clear:
        for at, ch, i in stale_injects:
            old = old_keys[('late', i)]
            stale = feed.Packet(ch, sent[i].seq, old.epoch, sent[i].msgs, 0)
            stale.payload = feed.seal(stale, old)
            fr = sc.reply_frame(stale)
            fr.cls, fr.lerr = AUTH_FAIL, LERR['KEY_MISS']
            sc.replies[(ch, stale.seq)] = fr
            sc.at(at, 'INJECT', ch, stale.seq)
    for at, seq in restart_from:
        sc.at(at + 1500, 'INJECT', restart_ch, seq)

    # KEY ROTATIONS, each into the slot that the last expiry freed
    if not clear:
        for ch in key_chs:
            for j, (commit, _, _) in enumerate(switches[ch]):
                sc.load_key(commit, ch, 1 - j % 2, rotation_keys[ch][j])
        for ch, at in key_reads:
            sc.at(at, 'KEYSTATE', ch)

    # FLUSHES: packets held above each flush gap never leave
    good_copies = {}
    for name in 'ab':
        for fr in sc.frames[name]:
            if fr.ch == flush_ch and fr.cls == GOOD:
                good_copies.setdefault(fr.seq, []).append(fr)
    for f, gap in flush_gaps:
        gap_seq = sent[gap].seq
        sc.at(f, 'FLUSH', flush_ch)
        for pkt in sent:
            if pkt.ch != flush_ch or not 0 < (pkt.seq - gap_seq) % (1 << 64) < 1000:
                continue
            frames = good_copies.get(pkt.seq, [])
            if frames and max(fr.not_before for fr in frames) < f - 300:
                sc.at(0, 'NODELIVER', flush_ch, pkt.seq, len(frames))

    disabled_frames(sc, rng, lines, disabled_ch, disabled_key, rng.randint(3, 8), first_event,
                    tail_at)
    register_accesses(sc, live_at + 300, timers['REQ_PACING'])
    key_ch = key_chs[0]
    last_commit = switches[key_ch][-1]
    if clear:
        sc.at(live_at + 600, 'RE', '%x' % feed.key_slot_reg(key_ch))
        sc.at(end + 500, 'WE', '%x' % feed.REG['KEY_CMD'], '2')
    else:
        # a commit into the newer slot is refused, and the newer slot is retired at the end
        newer = len(switches[key_ch]) % 2
        refused = rotation_keys[key_ch][-1]
        sc.at(after_of(last_commit[1]) + 300, 'KEYREF', sc.key_index(key_ch, newer, refused))
        sc.at(end + 500, 'KEYCTRL', key_ch, newer)
        sc.at(end + 500, 'RETIRE')
        sc.at(end + 600, 'KEYSTATE', key_ch)

    # OUTPUT STALLS AND SINK SPELLS
    sc.at(early_stall, 'STALL', early_stall_len)
    first = next(pkt for pkt in sent if pkt.ch != wrap_ch)
    sc.at(early_stall + 300, 'INJECT', first.ch, first.seq)
    live_sent = [i for i, (t, c) in enumerate(schedule) if live_at < t < tail_at and c != wrap_ch]
    for s in stalls:
        length = rng.randint(1500, 3000)
        sc.at(s, 'STALL', length)
        i = rng.choice([j for j in live_sent if schedule[j][0] < s] or live_sent[:1])
        sc.at(s + 300, 'INJECT', sent[i].ch, sent[i].seq)
    for s in sinks:
        sc.at(s, 'SINK', rng.randint(15, 60))
        sc.at(s + rng.randint(2000, 8000), 'SINK', sink_pct)
    quiet = [(early_stall - 100, reset_at + 100)]
    for _ in range(rng.randint(10, 30)):
        at = rng.randint(200, end - 1000)
        length = rng.randint(20, 400)
        if all(at + length < lo or at > hi for lo, hi in quiet):
            sc.at(at, 'STALL', length)
    for at in range(live_at + 1000, end, 2000):
        sc.at(at, 'POLL')

    # BLOCK RESET in mid-traffic, then the host configures the block again
    sc.at(reset_at, 'RESET', rng.randint(12, 60))
    sc.read(reset_at, 'CHAN_ENABLE', 0)
    sc.read(reset_at, 'LOCAL_IP', 0)
    if not clear:
        sc.read(reset_at, feed.key_slot_reg(key_chs[0]), 0)
    sc.configure(order + [disabled_ch], keys, timers, enable=order, req_vlan=req_vlan,
                 irq_enable=irq_enable, cycle=config_at)
    sc.knob('low_water', low_water)
    sc.at(config_at, 'LIVE')
    sc.knob('reset_maybe', 1)

    for ch in key_chs:
        sc.chan_counter(ch, 'GAP_OPEN', 'ge', 2)
        sc.chan_counter(ch, 'LOST', 'ge', 1)
    if not clear:
        sc.line_counter('r', 'KEY_MISS', 'ge', 1)
    sc.line_counter('r', 'LATE_REPLY', 'ge', 1)

    # LOW_WATER PROBE
    # Once every gap has ended and the buffer has drained, LOW_WATER is raised to
    # 1800 and one gap is opened with a single packet above it, which takes a few
    # cells. At least 2025 cells are then not promised, so no gap may give way,
    # and line B fills the gap 500 cycles after it opened. A reorder count that
    # has lost cells during the run declares the gap lost at once instead.
    probe_at = end + 2000
    sc.write(probe_at, 'LOW_WATER', 1800)
    c = chans[beat_ch]
    probe = [c.packet(message_mix(rng, text_size(rng))) for _ in range(4)]
    t = probe_at + 500
    for i, pkt in enumerate(probe):
        at = {0: t, 2: t + 300, 3: t + 1100}.get(i)
        if at is not None:
            sc.emit('a', pkt, at)
            sc.emit('b', pkt, at)
    sc.emit('b', probe[1], t + 800)
    sc.write(probe_at + 4000, 'LOW_WATER', low_water)
    end = probe_at + 4000

    # The counters are read only once a gap opened by the last packets has run
    # its whole bound and its marker and held packets have left. Clear seed 4
    # read them 700 cycles before such a gap ended, with its held packet
    # counted in WIN_A but not yet delivered.
    sc.knob('drain_idle', max(4000, bound + 2000))
    sc.knob('max_cycles', end + 2 * bound + 60000)
    sc.knob('end_cycle', end)


# DIRECTED TESTS FROM THE LONG RUNS
def t_retry_range(sc):
    # Long seed 4: a retry that waited for the request pacing left after
    # replies had filled the low part of its gap, and asked for the whole
    # range it had when its interval ended.
    info = sc.new_key(sc.rng.randint(0, 255))
    chan = Channel(sc, 3, sc.rng.randint(1, 1 << 40), {info.epoch: info}, info.epoch)
    timers = {'PEER_WAIT': 300, 'RETRY_INTERVAL': 300, 'RETRY_LIMIT': 3,
              'REQ_PACING': 2000}
    sc.configure([3], [(3, 0, info)], timers)
    sc.go()
    sc.server_mode(3, HALF)
    sc.knob('server_delay', 500)
    t = 100
    for _ in range(3):
        pkt = chan.packet(feed.random_msgs(sc.rng, 40))
        sc.emit('a', pkt, t)
        sc.emit('b', pkt, t + 10)
        t += 100

    # Each round loses `size` sequences on both lines. The first request
    # asks for all of them and the server answers the lower half 500 cycles
    # later. The retry is due 300 cycles after the first request but waits
    # for the 2000-cycle pacing, so it leaves after the replies have filled
    # the lower half, and must ask only for the rest.
    for size in (3, 4, 6, 2):
        gap = [chan.packet(feed.random_msgs(sc.rng, 40)) for _ in range(size)]
        for _ in range(3):
            pkt = chan.packet(feed.random_msgs(sc.rng, 40))
            sc.emit('a', pkt, t)
            sc.emit('b', pkt, t + 10)
            t += 60
        answered = (size + 1) // 2
        sc.at(t + 3500, 'REQSEEN', 3, gap[0].seq, size)
        sc.at(t + 3500, 'REQSEEN', 3, gap[answered].seq, size - answered)
        t += 12000
    sc.knob('drain_idle', 6000)
    sc.knob('end_cycle', t)


def t_auth_edges(sc):
    # Clear long seeds 2, 4 and 9: a channel's AUTH_FAIL came one below the
    # failing copies that the model counted. Each copy here fails at an edge
    # of the frame: a MAC error on a heartbeat or on a one-byte text, and a
    # cut at the end of the clear header or one byte after it.
    info = sc.new_key(sc.rng.randint(0, 255))
    chan = Channel(sc, 7, sc.rng.randint(1, 1 << 40), {info.epoch: info}, info.epoch)
    sc.configure([7], [(7, 0, info)], {'PEER_WAIT': 20000})
    sc.go()
    tag = 0 if sc.clear else feed.TAG
    t = 100
    failing = 0
    for k in range(24):
        kind = ('macerr', 'cut0', 'cut1', 'macerr1')[k % 4]
        if kind == 'macerr':
            msgs = []
        elif kind == 'macerr1':
            msgs = [bytes([sc.rng.getrandbits(8)])]
        else:
            msgs = feed.random_msgs(sc.rng, sc.rng.choice((3, 30, 200)))
        pkt = chan.packet(msgs)
        bad, good = ('a', 'b') if k % 8 < 4 else ('b', 'a')
        sc.emit(good, pkt, t + 40)
        if kind.startswith('macerr'):
            sc.emit(bad, pkt, t, 'macerr')
        else:
            fr = sc.emit(bad, pkt, t)
            vlan = sc.vlan[bad] is not None
            cut = 58 + (4 if vlan else 0) + (0 if kind == 'cut0' else 1)
            text_len = len(pkt.payload) - 16 - tag
            fr.pad_budget = feed.missing_blocks(text_len, vlan, cut, tag)
            fr.data = fr.data[:cut]
            fr.cls, fr.lerr = AUTH_FAIL, LERR['TRUNCATED']
        failing += 1
        t += 300
    sc.chan_counter(7, 'AUTH_FAIL', 'eq', failing)
    sc.knob('end_cycle', t)


def t_reorder_cells(sc):
    # Long seeds 1 and 8 dropped copies for want of cells while the model's
    # count of held cells, one per 64 bytes of text, stayed well below the
    # buffer. Texts of one-byte messages take five times their bytes in
    # output beats, so this checks that they are held by their text.
    info = sc.new_key(sc.rng.randint(0, 255))
    chan = Channel(sc, 5, sc.rng.randint(1, 1 << 40), {info.epoch: info}, info.epoch)
    timers = {'PEER_WAIT': 100000, 'RETRY_INTERVAL': 100000, 'RETRY_LIMIT': 1,
              'LOW_WATER': 0}
    sc.configure([5], [(5, 0, info)], timers)
    sc.go()
    t = 100
    pkt = chan.packet(feed.random_msgs(sc.rng, 40))
    sc.emit('a', pkt, t)
    sc.emit('b', pkt, t + 10)
    t += 200

    # One sequence is lost on line A and 80 packets of 466 one-byte messages
    # (a 1398-byte text, 22 cells) are held above it: 1760 of 2048 cells.
    # Line B then fills the gap, and every held packet must leave.
    gap = chan.packet(feed.random_msgs(sc.rng, 40))
    for _ in range(80):
        held = chan.packet([bytes([sc.rng.getrandbits(8)]) for _ in range(466)])
        sc.emit('a', held, t)
        t += 200
    sc.emit('b', gap, t + 500)
    t += 3000
    sc.read(t, feed.global_reg(feed.GLOBAL_CNT['REORDER_FULL']), 0)
    sc.global_counter('REORDER_FULL', 'eq', 0)
    sc.chan_counter(5, 'LOST', 'eq', 0)
    sc.knob('end_cycle', t + 1000)


def t_low_water_race(sc):
    # Long seeds 8 and 14 declared a fresh gap lost within about 20 cycles of
    # its opening while the reorder buffer was nearly empty, some time after
    # the buffer had last stood near LOW_WATER. Here channel 5's held data
    # takes the cells below LOW_WATER while line B's copy fills the gap under
    # it, swept across the exhaustion request from 30 cycles before to 60
    # after. Either may win. Once the buffer has drained, channel 5 opens a
    # gap with one packet above it, which line B fills 500 cycles later and
    # which no exhaustion may end.
    info = sc.new_key(sc.rng.randint(0, 255))
    chan = Channel(sc, 5, sc.rng.randint(1, 1 << 40), {info.epoch: info}, info.epoch)
    timers = {'PEER_WAIT': 100000, 'RETRY_INTERVAL': 100000, 'RETRY_LIMIT': 1,
              'LOW_WATER': 200}
    sc.configure([5], [(5, 0, info)], timers)
    sc.go()
    period = 200
    t = 100
    rounds = 0
    for offset in range(-30, 61, 6):
        first = chan.packet(feed.random_msgs(sc.rng, 40))
        sc.emit('a', first, t)
        sc.emit('b', first, t + 30)
        gap = chan.packet(feed.random_msgs(sc.rng, 40))
        t += period

        # 85 packets of 22 cells leave fewer than LOW_WATER cells unpromised
        for _ in range(85):
            text = 1400
            pkt = chan.packet(feed.random_msgs(sc.rng, text, 32, -(-text // 34)))
            sc.emit('a', pkt, t)
            t += period
        last_beat = t - period + frame_cycles(1400)
        sc.emit('b', gap, last_beat + offset - frame_cycles(40), cls=feed.MAYBE)
        t += 8000

        # a fresh gap over a drained buffer
        below = chan.packet(feed.random_msgs(sc.rng, 40))
        hole = chan.packet(feed.random_msgs(sc.rng, 40))
        above = chan.packet(feed.random_msgs(sc.rng, 40))
        sc.emit('a', below, t)
        sc.emit('b', below, t + 30)
        sc.emit('a', above, t + 200)
        sc.emit('b', above, t + 230)
        sc.emit('b', hole, t + 700)
        t += 3000
        rounds += 1
    sc.chan_counter(5, 'GAP_OPEN', 'eq', 2 * rounds)
    sc.chan_counter(5, 'FILL_PEER', 'ge', rounds)
    sc.global_counter('REORDER_FULL', 'eq', 0)
    sc.knob('end_cycle', t)
    sc.knob('max_cycles', t + 40000)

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

    # frames of a channel that has flows but is not enabled
    for k in range(3):
        t = rng.randint(live_at + 3000, end - 3000)
        pkt = feed.Packet(disabled_ch, rng.randint(1, 1 << 40), disabled_key.epoch,
                          feed.random_msgs(rng, rng.randint(10, 200)), 0)
        pkt.payload = sc.seal(pkt, disabled_key)
        name = rng.choice('ab')
        data = feed.build_frame(pkt.payload, feed.group_ip(name, disabled_ch),
                                feed.group_port(name, disabled_ch), vlan=lines[name].vlan)
        sc.add_frame(name, feed.Frame(data, disabled_ch, pkt.seq, 0, feed.RX_DROP,
                                      LERR['DISABLED'], t))

    # REGISTER ACCESSES: refused ones, a strobed write, and a read in its write's cycle
    at = live_at + 300
    sc.at(at, 'WE', '%x' % feed.REG['ID'], '0')
    sc.at(at, 'RE', '3000')
    sc.at(at, 'WS', '%x' % feed.REG['STALE_DIST'], '12340000', '1')
    sc.read(at, 'STALE_DIST', feed.REG_RESET['STALE_DIST'])
    pacing = timers['REQ_PACING']
    sc.at(at, 'WRSAME', '%x' % feed.REG['REQ_PACING'], '%x' % pacing, '%x' % pacing)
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
    sc.knob('drain_idle', 4000)
    sc.knob('max_cycles', end + 40000)
    sc.knob('end_cycle', end)

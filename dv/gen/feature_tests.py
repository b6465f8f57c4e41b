import feed
from feed import AUTH_FAIL, line_cycles
from gen import FULL, LATE, SILENT, both_lines, frame_len, make_channels


class Host:
    """Host commands in time order, spaced so that none waits for the one before."""

    COST = {'KEY': 400, 'KEYREF': 120, 'RETIRE': 20, 'KEYCTRL': 20, 'KEYSTATE': 30, 'R': 20,
            'W': 20, 'RESET': 60}

    def __init__(self, sc):
        self.sc = sc
        self.busy = []
        self.free = 0

    def at(self, t, *cmd):
        t = int(t)
        end = t + self.COST.get(cmd[0], 20)
        for lo, hi in self.busy:
            assert end <= lo or t >= hi, 'host command %s at %d overlaps %d to %d' % (
                cmd, t, lo, hi)
        self.busy.append((t, end))
        self.sc.at(t, *cmd)
        self.free = end
        return end

    def key(self, t, ch, slot, info, refused=False):
        return self.at(t, 'KEYREF' if refused else 'KEY', self.sc.key_index(ch, slot, info))

    def retire(self, t, ch, slot):
        self.at(t, 'KEYCTRL', ch, slot)
        return self.at(self.free, 'RETIRE')

    def state(self, t, ch):
        return self.at(t, 'KEYSTATE', ch)

    def read(self, t, reg, value):
        self.at(t, 'R', '%x' % reg, '%x' % value, 'ffffffff')

    def write(self, t, reg, value):
        self.sc.regs[reg] = value
        self.at(t, 'W', '%x' % feed.REG[reg], '%x' % value)


def small(sc):
    return feed.random_msgs(sc.rng, sc.rng.randint(20, 90))


def publish(sc, chan, start, end, period, lag, epochs, impair=None, quiet=()):
    """Packets of one channel on both lines, line B lag cycles behind line A.
    epochs maps a switch time to the epoch used from then on. impair(i, t)
    returns a dict with 'a' or 'b' set to 'lose', a time or a class, and the
    packets are listed by index. No packet is sent inside a quiet span."""
    sent = []
    t = start
    i = 0
    while t < end:
        if any(lo <= t < hi for lo, hi in quiet):
            t += period
            continue
        for when in sorted(epochs):
            if t >= when:
                chan.epoch = epochs[when]
        pkt = chan.packet(small(sc))
        how = impair(i, t) if impair else {}
        for line, offset in (('a', 0), ('b', lag)):
            what = how.get(line)
            if what == 'lose':
                continue
            when = t + offset
            cls = None
            if isinstance(what, tuple):
                when = what[0]
                cls = what[1]
            elif isinstance(what, (int, float)):
                when = what
            elif what is not None:
                cls = what
            sc.emit(line, pkt, int(when), cls=cls)
        sent.append((t, pkt))
        t += period
        i += 1
    return sent


def first_at(sent, when):
    return next(i for i, (t, _) in enumerate(sent) if t >= when)


def new_key(sc, chan, epoch, aes256=False):
    info = sc.new_key(epoch, aes256)
    chan.keys[epoch] = info
    return info


# KEY ROTATION UNDER TRAFFIC
def t_key_rotation(sc):
    chans, keys = make_channels(sc, [1, 2, 3, 4], aes256=(3, 4),
                                epoch_of=lambda ch: 10 * ch)
    grace = 6000
    timers = {'PEER_WAIT': 1000, 'RETRY_INTERVAL': 1500, 'RETRY_LIMIT': 2,
              'REQ_PACING': 20, 'GRACE': grace}
    sc.configure(list(chans), keys, timers)
    sc.go()
    sc.knob('key_model', 1)
    sc.knob('server_delay', 200)
    for ch in chans:
        sc.server_mode(ch, FULL)
    host = Host(sc)
    period, lag = 240, 500

    # Each channel commits its next epoch into slot 1 and the publisher
    # switches 700 cycles later. Channel 2 goes from AES-128 to AES-256 and,
    # once its window has ended, back to AES-128 in slot 0.
    switch = {}
    epochs = {}
    for k, ch in enumerate(sorted(chans)):
        c = chans[ch]
        commit = 1500 + 1000 * k
        switch[ch] = commit + 700
        info = new_key(sc, c, c.epoch + 1, aes256=ch in (2, 4))
        host.key(commit, ch, 1, info)
        epochs[ch] = {0: c.epoch, switch[ch]: c.epoch + 1}
        host.state(commit + 450, ch)
    back = switch[2] + grace + 2500
    info = new_key(sc, chans[2], 22, aes256=False)
    epochs[2][back + 700] = 22
    for k, ch in enumerate(sorted(chans)):
        host.state(switch[ch] + 2000 + 100 * k, ch)
    host.key(back, 2, 0, info)
    # GRACE drops to 4000 while every first window runs. Those keep 6000
    # (channel 4's is read 4500 cycles after its start), and channel 2's
    # second window takes 4000.
    host.write(6000, 'GRACE', 4000)
    host.state(switch[4] + 4500, 4)
    for k, ch in enumerate(sorted(chans)):
        host.state(switch[ch] + grace + 600 + 100 * k, ch)
    host.state(back + 2000, 2)
    end = back + 700 + grace + 1500
    host.state(end - 300, 2)

    # Gaps open across each switch: the last two old-epoch packets are lost
    # on line A and filled by line B, which still carries the old epoch. One
    # old-epoch packet and one new-epoch packet are lost on both lines and
    # come back from the server, the old one inside the window.
    def impairer(ch, start):
        k = -(-(switch[ch] - start) // period)

        def impair(i, t):
            if i in (k - 1, k - 2):
                return {'a': 'lose'}
            if i in (k - 4, k + 2):
                return {'a': 'lose', 'b': 'lose'}
            if i == k + 4:
                return {'b': 'lose'}
            return {}
        return impair

    for k, ch in enumerate(sorted(chans)):
        start = 100 + 60 * k
        publish(sc, chans[ch], start, end, period, lag, epochs[ch], impairer(ch, start))
    for ch in chans:
        sc.chan_counter(ch, 'LOST', 'eq', 0)
        sc.chan_counter(ch, 'AUTH_FAIL', 'eq', 0)
        sc.chan_counter(ch, 'FILL_RETX', 'eq', 2)
        sc.chan_counter(ch, 'FILL_PEER', 'eq', 2)
    sc.line_counter('a', 'KEY_MISS', 'eq', 0)
    sc.line_counter('b', 'KEY_MISS', 'eq', 0)
    sc.line_counter('r', 'KEY_MISS', 'eq', 0)
    sc.knob('max_cycles', end + 20000)
    sc.knob('end_cycle', end)


# A REPLY UNDER THE PREVIOUS EPOCH
def t_key_grace_reply(sc):
    chans, keys = make_channels(sc, [5, 6], epoch_of=lambda ch: 40 + ch)
    grace = 1500
    timers = {'PEER_WAIT': 300, 'RETRY_INTERVAL': 1500, 'RETRY_LIMIT': 2,
              'REQ_PACING': 20, 'GRACE': grace}
    sc.configure(list(chans), keys, timers)
    sc.go()
    sc.knob('key_model', 1)
    sc.knob('server_delay', 200)
    host = Host(sc)
    p, q = chans[5], chans[6]
    # The packet before each switch is lost on both lines, so its gap opens
    # with the first new-epoch packet, which also starts the window. Channel
    # 5's reply comes inside the window and fills the gap. Channel 6's replies
    # come 2500 cycles late, after the window, so they are key misses and the
    # gap is declared lost within its bound.
    sc.server_mode(5, FULL)
    sc.server_mode(6, LATE, 2500)
    period = 120
    commit = {5: 1000, 6: 4000}
    switch = {ch: commit[ch] + 700 for ch in chans}
    for ch, c in chans.items():
        host.key(commit[ch], ch, 1, new_key(sc, c, c.epoch + 1))
    end = switch[6] + 300 + 1500 * 3 + 2000
    sent = {}
    for k, ch in enumerate(sorted(chans)):
        c = chans[ch]

        def impair(i, t, ch=ch):
            if t < switch[ch] <= t + period:
                return {'a': 'lose', 'b': 'lose'}
            return {}
        sent[ch] = publish(sc, c, 100 + 50 * k, end, period, 30,
                           {0: c.epoch, switch[ch]: c.epoch + 1}, impair)
    opened = {ch: first_at(sent[ch], switch[ch]) for ch in chans}
    opened = {ch: sent[ch][opened[ch]][0] for ch in chans}
    host.state(opened[5] + 800, 5)
    host.state(opened[6] + 800, 6)
    host.state(opened[6] + grace + 300, 6)
    # Bound of channel 6's gap: peer wait and both intervals, then 300 cycles
    # to report, from the verdict of the copy that opened it.
    bound = 300 + 1500 * 3
    host.read(opened[6] + bound - 200, feed.chan_reg(6, feed.CHAN_CNT['LOST']), 0)
    host.read(opened[6] + 40 + 24 + bound + 300,
              feed.chan_reg(6, feed.CHAN_CNT['LOST']), 1)
    sc.chan_counter(5, 'LOST', 'eq', 0)
    sc.chan_counter(5, 'FILL_RETX', 'eq', 1)
    sc.chan_counter(6, 'LOST', 'eq', 1)
    sc.chan_counter(6, 'FILL_RETX', 'eq', 0)
    sc.chan_counter(6, 'AUTH_FAIL', 'eq', 2)
    sc.line_counter('r', 'KEY_MISS', 'eq', 2)
    sc.global_counter('REQ_SENT', 'eq', 3)
    sc.knob('end_cycle', end)



# EVERY RULE OF THE KEY ROTATION CASES
def t_key_grace_rules(sc):
    ids = [8, 9, 10, 11, 12, 13, 14, 16]
    chans, keys = make_channels(sc, ids, aes256=(9, 12), epoch_of=lambda ch: 3 * ch)
    grace = 2000
    timers = {'PEER_WAIT': 5000, 'RETRY_INTERVAL': 1000, 'RETRY_LIMIT': 1,
              'REQ_PACING': 20, 'GRACE': grace}
    sc.configure(list(chans), keys, timers)
    sc.go()
    sc.knob('key_model', 1)
    sc.knob('server_delay', 200)
    for ch in ids:
        sc.server_mode(ch, FULL)
    sc.server_mode(8, SILENT)
    host = Host(sc)
    period = 200
    end = 17000
    epochs = {ch: {0: chans[ch].epoch} for ch in ids}
    quiet = {ch: [] for ch in ids}
    lag = {ch: 40 for ch in ids}
    impair = {}

    def rotate(ch, t, slot, step, switch_at, aes256=False):
        c = chans[ch]
        info = new_key(sc, c, 3 * ch + step, aes256)
        host.key(t, ch, slot, info)
        if switch_at is not None:
            epochs[ch][switch_at] = 3 * ch + step

    # 8: the older epoch during the window from line A and line B, and after it
    # from line A and line B, whose gaps wait for the peer and are declared lost
    # (the server is silent). Line B lags 600 cycles.
    switch8 = 1700
    lag[8] = 600
    rotate(8, 1000, 1, 1, switch8)
    host.state(1500, 8)
    host.state(2500, 8)
    host.state(4200, 8)
    k = -(-(switch8 - 100) // period)
    expired = switch8 + grace + 800
    impair[8] = {k - 6: {'a': 'lose', 'b': expired},
                 k - 4: {'b': 'lose', 'a': switch8 + 600},
                 k - 2: {'a': 'lose'},
                 k - 1: {'b': 'lose', 'a': expired + 200}}

    # 9: commits into either slot while the window runs are refused, and the
    # next rotation goes into the older slot once its window has ended
    rotate(9, 1600, 1, 1, 2300, aes256=True)
    host.key(2700, 9, 0, sc.new_key(3 * 9 + 2), refused=True)
    host.key(2850, 9, 1, sc.new_key(3 * 9 + 2), refused=True)
    host.state(3000, 9)
    host.state(4800, 9)
    rotate(9, 5000, 0, 2, 5700)
    host.state(6350, 9)
    host.state(8300, 9)

    # 10: a retire of the older slot ends the window at once, so line B's late
    # old-epoch copies are key misses, and a commit into that slot is accepted
    # as the newer one
    lag[10] = 700
    rotate(10, 3100, 1, 1, 3800)
    host.retire(4300, 10, 0)
    host.state(4400, 10)
    rotate(10, 5400, 0, 2, 6100)
    host.state(6600, 10)

    # 11: a retire of the newer slot stops the window, and the older slot stays
    # valid with no timer until a commit into the empty slot starts the next one
    rotate(11, 5900, 1, 1, 6600)
    quiet[11].append((6900, 7400))
    epochs[11][7400] = 3 * 11
    host.retire(7100, 11, 1)
    host.state(7200, 11)
    host.state(9550, 11)
    rotate(11, 9900, 1, 2, 10600)
    host.state(11100, 11)

    # 12: a publisher that has not switched starts no window, and both slots
    # stay valid. Both lines carry each packet in the same cycle, so the first
    # packet under the newer slot verifies on both paths at once.
    lag[12] = 0
    rotate(12, 6700, 1, 1, 11700, aes256=True)
    host.state(9700, 12)
    host.state(12200, 12)

    # 13: a wrong key for the next epoch never verifies, so no window starts.
    # A retire and a commit of the right key recover, the failed sequences
    # come back from the server, and the first verify starts the window.
    c13 = chans[13]
    wrong = sc.new_key(3 * 13 + 1)
    host.key(7500, 13, 1, wrong)
    right = new_key(sc, c13, 3 * 13 + 1)
    epochs[13][8200] = 3 * 13 + 1
    failing = (8200, 8900)
    quiet[13].append((8900, 9800))
    host.state(8800, 13)
    host.retire(9000, 13, 1)
    host.key(9100, 13, 1, right)
    host.state(10300, 13)

    # 14: the first commit, and a rotation into slot 1 while slot 0 is empty,
    # start no window
    host.state(500, 14)
    quiet[14].append((12400, 13500))
    host.retire(12700, 14, 0)
    rotate(14, 12800, 1, 1, 13500)
    host.state(14000, 14)

    # 16: GRACE of 0. The older slot closes within a few cycles of the first
    # verify under the newer one, so line B's old-epoch copies miss.
    lag[16] = 300
    host.write(14500, 'GRACE', 0)
    rotate(16, 14600, 1, 1, 15300)
    host.state(15600, 16)
    host.state(16500, 8)

    fails = 0
    for n, ch in enumerate(ids):
        def how(i, t, ch=ch):
            if ch == 13 and failing[0] <= t < failing[1]:
                return {'a': AUTH_FAIL, 'b': AUTH_FAIL}
            return impair.get(ch, {}).get(i, {})
        sent = publish(sc, chans[ch], 100 + 20 * n, end, period, lag[ch], epochs[ch], how,
                       quiet[ch])
        if ch == 13:
            fails = sum(1 for t, _ in sent if failing[0] <= t < failing[1])
    for ch in ids:
        sc.chan_counter(ch, 'LOST', 'eq', 2 if ch == 8 else 0)
    sc.chan_counter(8, 'FILL_PEER', 'eq', 2)
    sc.chan_counter(13, 'FILL_RETX', 'eq', fails)
    sc.chan_counter(13, 'AUTH_FAIL', 'eq', 2 * fails)
    sc.line_counter('a', 'KEY_MISS', 'ge', 1)
    sc.line_counter('b', 'KEY_MISS', 'ge', 3)
    sc.knob('end_cycle', end)




def t_key_grace_reset(sc):
    chans, keys = make_channels(sc, [5, 6], epoch_of=lambda ch: 50 + ch)
    grace = 5000
    timers = {'PEER_WAIT': 600, 'RETRY_INTERVAL': 800, 'RETRY_LIMIT': 1, 'GRACE': grace}
    sc.configure(list(chans), keys, timers)
    sc.go()
    sc.knob('key_model', 1)
    sc.knob('exact_counters', 0)
    for ch in chans:
        sc.server_mode(ch, FULL)
    host = Host(sc)
    c = chans[5]
    # Channel 5 rotates and its window runs when the block is reset. Every
    # slot and window is then empty, and the host loads only the newer key,
    # so line B's old-epoch copies, which lag 2000 cycles, are key misses and
    # no window starts.
    newer = new_key(sc, c, 56)
    host.key(1000, 5, 1, newer)
    switch, reset_at = 1700, 3000
    host.state(2500, 5)
    host.at(reset_at, 'RESET', 12)
    host.state(reset_at + 60, 5)
    sc.configure(list(chans), [(5, 0, newer)] + [k for k in keys if k[0] == 6], timers,
                 cycle=reset_at + 100)
    sc.at(reset_at + 100, 'LIVE')
    host.state(reset_at + 1500, 5)
    host.state(reset_at + grace + 500, 5)
    end = reset_at + grace + 1500
    publish(sc, c, 100, end, 150, 2000, {0: 55, switch: 56})
    publish(sc, chans[6], 130, end, 150, 40, {0: 56})
    sc.line_counter('b', 'KEY_MISS', 'ge', 1)
    sc.knob('end_cycle', end + 2000)


# PER-CHANNEL DRAIN
def t_drain_backlog(sc):
    chans, keys = make_channels(sc, [24, 25, 26, 27], aes256=(25, 27))
    timers = {'PEER_WAIT': 1000, 'RETRY_INTERVAL': 30000, 'RETRY_LIMIT': 1,
              'REQ_PACING': 50}
    sc.configure(list(chans), keys, timers)
    sc.go()
    for ch in chans:
        sc.server_mode(ch, FULL)
    sc.knob('server_delay', 13333)
    sc.knob('measure', 1)
    sc.knob('latency_target', 1)
    sc.knob('measure_skip_ch', 24)
    sc.knob('backlog_ch', 24)
    sc.knob('run_gap_target', 1)
    x = chans[24]
    others = [25, 26, 27]

    # Both lines carry back-to-back 128-byte frames. Channel 24 takes 15 slots
    # of every 16 and the other channels share the rest, one packet each in
    # 48 slots. A burst of 11 of channel 24's sequences is lost on both lines,
    # and the server answers the request 40 us later, so the channel holds
    # everything it receives meanwhile, more than the 845 packets of 40 us at
    # full line rate. Every tenth packet of the other channels is lost on one
    # line and its copy on the other line comes 60 slots late, after the gap
    # opened, and every third one while the backlog drains (slots 1000 to 1800).
    period = line_cycles(128, 25)
    text = 128 - sc.overhead()
    slots = 2100
    burst_at, burst = 60, 11
    pending = {'a': {}, 'b': {}}
    slot_of = {'a': 0, 'b': 0}
    nth = 0
    x_count = 0
    for slot in range(slots):
        if slot % 16 == 15:
            ch = others[nth % 3]
            pkt = chans[ch].packet(feed.random_msgs(sc.rng, text, 32, 4))
            late = None
            if nth % 10 == 4 or (1000 <= slot < 1800 and nth % 4 == 1):
                late = 'b' if (nth // 4) % 2 == 0 else 'a'
            nth += 1
        else:
            pkt = x.packet(feed.random_msgs(sc.rng, text, 32, 4))
            late = 'lost' if burst_at <= x_count < burst_at + burst else None
            x_count += 1
        for line in 'ab':
            for fr_pkt in pending[line].pop(slot, []):
                sc.emit(line, fr_pkt, int(100 + slot * period))
            if late == 'lost':
                continue
            if late is not None and line != late:
                continue
            if late == line:
                pending[line].setdefault(slot + 60, []).append(pkt)
                continue
            sc.emit(line, pkt, int(100 + slot * period))
    end = int(100 + slots * period)
    sc.knob('drain_idle', 5000)
    sc.knob('max_cycles', end + 40000)
    sc.global_counter('REORDER_FULL', 'eq', 0)
    sc.global_counter('GAP_FULL', 'eq', 0)
    for ch in chans:
        sc.chan_counter(ch, 'LOST', 'eq', 0)
    sc.chan_counter(24, 'FILL_RETX', 'eq', burst)
    for ch in others:
        sc.chan_counter(ch, 'FILL_PEER', 'ge', 1)
    sc.knob('end_cycle', end)


def t_drain_reset(sc):
    chans, keys = make_channels(sc, [2, 3, 4])
    timers = {'PEER_WAIT': 60000, 'RETRY_INTERVAL': 60000, 'RETRY_LIMIT': 1,
              'HOLDOFF': 3000}
    sc.configure(list(chans), keys, timers)
    sc.go()
    sc.server_mode(2, SILENT)
    sc.knob('measure', 1)
    sc.knob('latency_target', 1)
    sc.knob('measure_skip_ch', 2)
    sc.knob('backlog_ch', 2)
    x, y, z = chans[2], chans[3], chans[4]

    def cell_packet(chan):
        return chan.packet(feed.random_msgs(sc.rng, 40, 64, 2))

    t = 100.0
    for _ in range(20):
        for c in (x, y, z):
            both_lines(sc, cell_packet(c), t)
            t += 30
    # Channel 2 loses one sequence on both lines and holds 400 one-cell
    # packets above it, while channels 3 and 4 carry in-order packets on the
    # same lines. The publisher of channel 2 then restarts far outside the
    # window, so the next packet resets the session and releases the backlog
    # behind the loss marker, while the other channels keep their latency.
    x.packet(feed.random_msgs(sc.rng, 40, 64, 2))
    step = line_cycles(frame_len(40), 25)
    for i in range(400):
        both_lines(sc, cell_packet(x), t, lag=20)
        t += step
        if i % 4 == 3:
            both_lines(sc, cell_packet(y if i % 8 == 3 else z), t, lag=20)
            t += step
    x.restart(x.seq + 1000000)
    for i in range(240):
        c = (x, y, z, y, z)[i % 5]
        both_lines(sc, cell_packet(c), t, lag=20)
        t += step
    for _ in range(20):
        for c in (x, y, z):
            both_lines(sc, cell_packet(c), t)
            t += 60
    sc.chan_counter(2, 'LOST', 'eq', 1)
    sc.chan_counter(2, 'GAP_OPEN', 'eq', 1)
    sc.chan_counter(3, 'LOST', 'eq', 0)
    sc.chan_counter(4, 'LOST', 'eq', 0)
    sc.line_counter('a', 'RESET', 'eq', 1)
    sc.line_counter('b', 'RESET', 'eq', 0)
    sc.global_counter('REORDER_FULL', 'eq', 0)
    sc.global_counter('REQ_SENT', 'eq', 0)
    sc.knob('end_cycle', int(t))


# LINE-STALE TIMER FROM SYNCHRONISATION
def t_stale_start(sc):
    ids = list(range(32))
    lone = sc.rng.choice(ids)
    others = [ch for ch in ids if ch != lone]
    chans, keys = make_channels(sc, ids)
    timeout, wait = 100000, 600
    sc.configure([lone], [k for k in keys if k[0] == lone],
                 {'STALE_TIMEOUT': timeout, 'PEER_WAIT': wait}, enable=ids, irq_enable=2)
    sc.at(0, 'CHECKIRQ', 0)
    sc.go()
    # The low word of time_i is past 2^31 from reset on and does not wrap.
    sc.knob('time_start', (sc.rng.randint(1, 1000) << 32) + (1 << 31) +
            sc.rng.randrange(1 << 30))
    sc.knob('req_delay_min', wait)
    sc.server_mode(lone, FULL)
    host = Host(sc)
    x = chans[lone]

    def line_a(t, lose=False):
        pkt = x.packet(small(sc))
        if not lose:
            sc.emit('a', pkt, int(t))
        return pkt

    def status_check(t, stale_b):
        for name, value in (('STALE_A', 0), ('STALE_B', stale_b),
                            ('IRQ_STATUS', 2 if stale_b else 0)):
            t = host.at(t, 'R', '%x' % feed.REG[name], '%x' % value, 'ffffffff')
        return host.at(t, 'CHECKIRQ', 1 if stale_b else 0)

    # The lone channel comes on line A only, and line B never carries it. Its
    # third packet is lost, so a gap opens 300 cycles after its first, and the
    # server answers the request.
    start = 300
    synced = start + 50
    for i in range(8):
        pkt = line_a(start + 100 * i, lose=i == 2)
        if i == 2:
            gap_seq = pkt.seq
    opened = start + 300
    status_check(synced + 150, 0)
    host.at(opened + wait + 300, 'REQSEEN', lone, gap_seq, 1)
    status_check(synced + 1500, 0)

    # The other channels' flows and keys
    t = synced + 1700
    for i, ch in enumerate(others, 1):
        for j, line in enumerate('ab'):
            group, port, chan = feed.flow_regs(2 * i + j)
            t = host.at(t, 'W', '%x' % group, '%x' % feed.ip_word(feed.group_ip(line, ch)))
            t = host.at(t, 'W', '%x' % port, '%x' % feed.group_port(line, ch))
            t = host.at(t, 'W', '%x' % chan, '%x' % ((1 << 31) | ch))
        if not sc.clear:
            t = host.key(t, ch, 0, chans[ch].keys[chans[ch].epoch])
    first = host.free + 200
    for t in range(start + 800, first, 1000):
        line_a(t)

    # Each of the others carries its line B copies 0 to 24 cycles behind line
    # A, every lag at least once, and all start within 1500 cycles. Every
    # channel then sends one packet each 3000 cycles until the end.
    lags = list(range(25)) + [sc.rng.randint(0, 24) for _ in range(len(others) - 25)]
    sc.rng.shuffle(lags)
    lag = dict(zip(others, lags))
    spacing, period = 48, 3000
    last_synced = first + spacing * (len(others) - 1) + 50
    end = start + timeout + 600
    r = first
    while r < end:
        for k, ch in enumerate(others):
            pkt = chans[ch].packet(small(sc))
            sc.emit('a', pkt, r + spacing * k)
            sc.emit('b', pkt, r + spacing * k + lag[ch])
        line_a(r + 2000)
        r += period
    status_check(first + 200, 0)
    status_check(last_synced + 150, 0)
    status_check(last_synced + 1500, 0)

    # Line B of the lone channel goes stale STALE_TIMEOUT after its
    # synchronisation, within the 128-cycle check period.
    status_check(start + timeout - 100, 0)
    t = status_check(synced + timeout + 128 + 100, 1 << lone)
    t = host.at(t, 'W', '%x' % feed.REG['STALE_B'], '%x' % (1 << lone))
    status_check(t, 0)

    sc.chan_counter(lone, 'GAP_OPEN', 'eq', 1)
    sc.chan_counter(lone, 'FILL_RETX', 'eq', 1)
    sc.chan_counter(lone, 'WIN_B', 'eq', 0)
    for ch in ids:
        sc.chan_counter(ch, 'LOST', 'eq', 0)
    for ch in others:
        sc.chan_counter(ch, 'GAP_OPEN', 'eq', 0)
    sc.global_counter('REQ_SENT', 'eq', 1)
    sc.knob('max_cycles', end + 20000)
    sc.knob('end_cycle', end)


TESTS = {
    'key_rotation': t_key_rotation,
    'key_grace_reply': t_key_grace_reply,
    'key_grace_rules': t_key_grace_rules,
    'key_grace_reset': t_key_grace_reset,
    'drain_backlog': t_drain_backlog,
    'drain_reset': t_drain_reset,
    'stale_start': t_stale_start,
}

#!/usr/bin/env python3
import argparse
import sys

sys.dont_write_bytecode = True

import feed  # noqa: E402
from feed import AUTH_FAIL, LERR, MAYBE, REG, line_cycles  # noqa: E402
from random_test import (t_auth_edges, t_low_water_race, t_random, t_random_long,  # noqa: E402
                         t_reorder_cells, t_retry_range)
from scenario import Channel, Scenario  # noqa: E402

# SERVER MODES, as the testbench reads them
FULL, HALF, SILENT, SKIP_FIRST, LATE = 0, 1, 2, 3, 4


def text_mix(rng):
    roll = rng.random()
    if roll < 0.08:
        return 0
    if roll < 0.6:
        return rng.randint(3, 120)
    if roll < 0.92:
        return rng.randint(120, 600)
    return rng.randint(600, feed.MAX_TEXT)


def frame_len(text, vlan=False):
    return 74 + text + (4 if vlan else 0)


def make_channels(sc, chans, seq_of=None, aes256=(), epoch_of=None):
    out = {}
    keys = []
    for ch in chans:
        epoch = epoch_of(ch) if epoch_of else sc.rng.randint(0, 255)
        info = sc.new_key(epoch, ch in aes256)
        seq = seq_of(ch) if seq_of else sc.rng.randint(1, 1 << 40)
        out[ch] = Channel(sc, ch, seq, {epoch: info}, epoch)
        keys.append((ch, 0, info))
    return out, keys


def stream(sc, chans, count, start, load=0.5, text=text_mix, skew=0,
           impair=None, pick=None, max_len=feed.MAX_MSG, max_msgs=None,
           pad=None):
    """Publish count packets round the channels, both lines, from cycle start."""
    t = start
    order = list(chans)
    sent = []
    for i in range(count):
        ch = pick(i) if pick else order[i % len(order)]
        n = text(sc.rng)
        pkt = chans[ch].packet(feed.random_msgs(sc.rng, n, max_len, max_msgs))
        sent.append(pkt)
        for line, offset in (('a', 0), ('b', skew)):
            how = impair(line, pkt, i) if impair else None
            sc.emit(line, pkt, t + offset, how, pad=pad(sc.rng) if pad else 0)
        t += line_cycles(frame_len(n, True), 25) / load
    return t, sent


def reorder(sc, line, swaps):
    frames = sorted(sc.frames[line], key=lambda f: f.not_before)
    for _ in range(swaps):
        i = sc.rng.randrange(len(frames) - 1)
        frames[i].not_before, frames[i + 1].not_before = (
            frames[i + 1].not_before, frames[i].not_before)


def reset_value_checks(sc):
    key_regs = ('KEY_CTRL', 'KEY_STATUS')
    for name, value in feed.REG_RESET.items():
        if not (sc.clear and name in key_regs):
            sc.read(0, name, value)
    if sc.clear:
        # the key registers are unmapped in the clear build
        for addr in [REG[name] for name in key_regs + ('KEY_CMD', 'KEY_SALT')] + \
                [feed.key_slot_reg(c) for c in (0, 17, 31)] + [feed.key_word(0)]:
            sc.at(0, 'RE', '%x' % addr)
    else:
        for c in (0, 17, 31):
            sc.read(0, feed.key_slot_reg(c), 0)
        sc.read(0, feed.key_word(0), 0)
    sc.read(0, 'CHAN_FLUSH', 0)
    if not sc.clear:
        sc.read(0, 'KEY_CMD', 0)
    sc.read(0, feed.chan_reg(3, 0), 0)
    sc.at(0, 'WE', '%x' % REG['ID'], '0')
    sc.at(0, 'WE', '%x' % REG['IRQ_STATUS'], '1')
    sc.at(0, 'WE', '%x' % REG['KEY_STATUS'], '1')
    sc.at(0, 'WE', '%x' % feed.line_err_reg('a', 0), '1')
    sc.at(0, 'WE', '4', '0')
    sc.at(0, 'RE', '4')
    sc.at(0, 'RE', '3000')
    sc.at(0, 'RE', 'ffc')
    sc.read(0, 'ID', 0x42464801)
    # byte strobes: only the low byte of PEER_WAIT changes
    sc.at(0, 'WS', '%x' % REG['PEER_WAIT'], '12345678', '1')
    sc.read(0, 'PEER_WAIT', (1000 & ~0xFF) | 0x78)
    sc.at(0, 'WS', '%x' % REG['REQ_VLAN'], 'ffffffff', '4')
    sc.read(0, 'REQ_VLAN', 0x00010000, 0x0001FFFF)


# TESTS
def t_basic(sc):
    # channel 13 runs through the wrap of the 64-bit sequence
    chans, keys = make_channels(sc, [0, 5, 13, 22, 31], aes256=(5, 22),
                                seq_of=lambda ch: (1 << 64) - 23 if ch == 13 else
                                sc.rng.randint(1, 1 << 40))
    sc.vlan['b'] = 0x2064
    reset_value_checks(sc)
    sc.configure(list(chans), keys, {'PEER_WAIT': 3000})
    for ch, slot, info in ([] if sc.clear else keys):
        sc.read(0, feed.key_slot_reg(ch), 1 | (info.epoch << 8), 0xFFFF)
    sc.go()
    sc.knob('sink_ready_pct', 70)
    sc.knob('mac_idle_pct', 10)
    # Ethernet padding past the UDP length on some frames
    t, _ = stream(sc, chans, 250, 50, load=0.5,
                  pad=lambda r: r.choice((0, 0, 0, 1, 6, 17)))
    for fr in sc.frames['b']:
        fr.not_before += sc.rng.randint(0, 60)
    sc.global_counter('REQ_SENT', 'eq', 0)
    for ch in chans:
        sc.chan_counter(ch, 'GAP_OPEN', 'eq', 0)
        sc.chan_counter(ch, 'LOST', 'eq', 0)
    sc.read(int(t) + 3000, 'LOST_STATUS', 0)
    sc.knob('end_cycle', int(t))


def t_loss_peer(sc):
    chans, keys = make_channels(sc, [1, 2, 3, 4], aes256=(2,))
    sc.configure(list(chans), keys, {'PEER_WAIT': 3000, 'RETRY_LIMIT': 1})
    sc.go()
    sc.knob('sink_ready_pct', 80)
    lost_a = set()

    def impair(line, pkt, i):
        if line == 'a' and sc.rng.random() < 0.07:
            lost_a.add(i)
            return 'lose'
        if line == 'b' and i not in lost_a and sc.rng.random() < 0.07:
            return 'lose'
        return None

    period = line_cycles(frame_len(300, True), 25) / 0.5
    t, _ = stream(sc, chans, 320, 50, load=0.5, skew=int(2 * period),
                  impair=impair)
    reorder(sc, 'a', 4)
    sc.global_counter('REQ_SENT', 'eq', 0)
    for ch in chans:
        sc.chan_counter(ch, 'LOST', 'eq', 0)
    sc.knob('end_cycle', int(t))


def t_retx(sc):
    chans, keys = make_channels(sc, [0, 1, 2, 3])
    timers = {'PEER_WAIT': 150, 'RETRY_INTERVAL': 700, 'RETRY_LIMIT': 2,
              'REQ_PACING': 40}
    sc.configure(list(chans), keys, timers, req_vlan=(1 << 16) | 0x0123)
    sc.go()
    # the low word of time_i wraps while gaps are open
    sc.knob('time_start', (1 << 40) - 6000)
    sc.knob('server_delay', 300)
    sc.knob('sink_ready_pct', 85)
    sc.server_mode(0, FULL)
    sc.server_mode(1, HALF)
    sc.server_mode(2, SILENT)
    sc.server_mode(3, LATE, 6000)
    both = {0: {10, 20, 21, 22, 40}, 1: {12, 13, 14, 15, 16, 30}, 2: {15, 33},
            3: {18, 19}}
    first = {ch: chans[ch].seq for ch in chans}

    def impair(line, pkt, i):
        if pkt.seq - first[pkt.ch] in both[pkt.ch]:
            return 'lose'
        return None

    t, _ = stream(sc, chans, 240, 50, load=0.4, impair=impair)
    sc.knob('drain_idle', 9000)
    sc.chan_counter(2, 'LOST', 'ge', 1)
    sc.chan_counter(3, 'LOST', 'ge', 1)
    sc.chan_counter(0, 'LOST', 'eq', 0)
    sc.chan_counter(0, 'FILL_RETX', 'eq', 5)
    sc.chan_counter(3, 'DUPLICATE', 'ge', 1)
    sc.line_counter('r', 'LATE_REPLY', 'ge', 1)
    sc.global_counter('REPLY_PARTIAL', 'ge', 1)
    sc.knob('end_cycle', int(t))


def t_auth(sc):
    chans, keys = make_channels(sc, [6, 7, 8, 9], aes256=(7, 9))
    timers = {'PEER_WAIT': 400, 'RETRY_INTERVAL': 600, 'RETRY_LIMIT': 2,
              'REQ_PACING': 40}
    sc.configure(list(chans), keys, timers)
    sc.go()
    sc.knob('server_delay', 200)
    sc.knob('sink_ready_pct', 75)
    sc.server_mode(6, FULL)
    sc.server_mode(7, SILENT)
    sc.server_mode(8, FULL)
    sc.server_mode(9, FULL)
    first = {ch: chans[ch].seq for ch in chans}
    kinds = ('tag', 'ct', 'aad')
    both_bad = {6: {8, 25}, 7: {11, 30}, 8: {14}, 9: set()}
    bad_a = set()

    def impair(line, pkt, i):
        rel = pkt.seq - first[pkt.ch]
        if rel in both_bad[pkt.ch]:
            return kinds[rel % 3]
        if pkt.ch == 9 and rel == 20:
            return 'tag' if line == 'a' else 'lose'
        if line == 'a' and sc.rng.random() < 0.08:
            bad_a.add(i)
            return sc.rng.choice(kinds)
        if line == 'b' and i not in bad_a and sc.rng.random() < 0.08:
            return sc.rng.choice(kinds)
        return None

    t, _ = stream(sc, chans, 240, 50, load=0.4, skew=150, impair=impair)
    sc.corrupt_reply(8, first[8] + 14)
    sc.knob('drain_idle', 6000)
    sc.chan_counter(7, 'LOST', 'ge', 2)
    sc.chan_counter(8, 'LOST', 'ge', 1)
    sc.knob('end_cycle', int(t))


def t_throughput(sc, delay=1500, every=54, reply_load=True):
    chans, keys = make_channels(sc, [24, 25, 26, 27], aes256=(25, 27))
    timers = {'PEER_WAIT': 300, 'RETRY_INTERVAL': 3000, 'RETRY_LIMIT': 3,
              'REQ_PACING': 50}
    sc.configure(list(chans), keys, timers)
    sc.go()
    burst = 11
    sc.knob('server_delay', delay)
    sc.knob('mac_rate_r', feed.rate_eighths(10))
    sc.knob('burst_len', burst)
    sc.knob('burst_every', every)
    sc.knob('measure', 1)
    sc.knob('latency_target', 1)
    if reply_load:
        sc.knob('reply_rate_min', 5)
    # Each burst loses 11 sequences of one channel on both lines, so each
    # request asks for 11. When every is 2 modulo 4, the bursts fall on
    # channels 24 and 26 in turn, and channels 25 and 27 stay in order for the
    # latency figures.
    order = sorted(chans)
    both = set()
    for k in range(1, 1000):
        start = every * k
        both.update(start + len(order) * m for m in range(burst))
    lost_a = set()

    def impair(line, pkt, i):
        if i in both:
            return 'lose'
        if line == 'a' and sc.rng.random() < 0.01:
            lost_a.add(i)
            return 'lose'
        if line == 'b' and i not in lost_a and sc.rng.random() < 0.01:
            return 'lose'
        return None

    # Each line sends its surviving frames back to back, so the lines stay
    # at 25 Gb/s and the replies come on top of them.
    period = line_cycles(128, 25)
    text = 128 - sc.overhead()
    count = 1540
    slot = {'a': 0, 'b': 1}
    for i in range(count):
        ch = order[i % len(order)]
        pkt = chans[ch].packet(feed.random_msgs(sc.rng, text, 32, 4))
        for line in 'ab':
            fr = sc.emit(line, pkt, int(100 + slot[line] * period), impair(line, pkt, i))
            if fr is not None:
                slot[line] += 1
    t = 100 + max(slot.values()) * period
    sc.knob('drain_idle', 5000)
    sc.global_counter('REORDER_FULL', 'eq', 0)
    sc.global_counter('GAP_FULL', 'eq', 0)
    for ch in chans:
        sc.chan_counter(ch, 'LOST', 'eq', 0)
    sc.knob('end_cycle', int(t))


def t_timing(sc):
    chans, keys = make_channels(sc, [3])
    timers = {'PEER_WAIT': 400, 'RETRY_INTERVAL': 3000, 'RETRY_LIMIT': 2,
              'REQ_PACING': 8}
    sc.configure(list(chans), keys, timers)
    sc.go()
    sc.knob('server_delay', 100)
    sc.knob('measure', 1)
    c = chans[3]
    t = 100.0
    period = 60
    lose_a = {20, 35, 50, 61, 75, 103, 117}
    lose_both = {90, 110, 130}
    # one-message packets as short as a heartbeat, to time fills of that length
    texts = []
    for i in range(160):
        if i % 7 == 3 or i in (35, 75):
            texts.append(0)
        elif i % 7 == 5:
            texts.append(3)
        else:
            texts.append(sc.rng.randint(10, 100))
    # B lags by exactly two packets, so these fills meet a line A verdict of
    # the same length in the same cycle
    for i in (103, 117):
        texts[i + 2] = texts[i]
    for i in range(160):
        pkt = c.packet(feed.random_msgs(sc.rng, texts[i], 64))
        how_a = 'lose' if i in lose_a or i in lose_both else None
        how_b = 'lose' if i in lose_both else None
        sc.emit('a', pkt, int(t), how_a)
        sc.emit('b', pkt, int(t + 2 * period), how_b)
        t += period
    sc.chan_counter(3, 'FILL_PEER', 'ge', len(lose_a))
    sc.chan_counter(3, 'LOST', 'eq', 0)
    sc.global_counter('REQ_SENT', 'eq', len(lose_both))
    sc.knob('end_cycle', int(t))


def t_restart(sc):
    chans, keys = make_channels(sc, [0, 1],
                                seq_of=lambda ch: 4990 if ch == 0 else 70000)
    timers = {'PEER_WAIT': 2000, 'HOLDOFF': 3000, 'RETRY_LIMIT': 1,
              'RETRY_INTERVAL': 500}
    sc.configure(list(chans), keys, timers)
    sc.go()
    sc.server_mode(0, FULL)
    sc.server_mode(1, FULL)
    t = 100.0
    period = 70
    lag = 3 * period
    restart_at = None
    for i in range(120):
        ch = i % 2
        if i == 60:
            chans[0].restart(900000)
        if i == 61:
            chans[1].restart(1)
            restart_at = t
        pkt = chans[ch].packet(feed.random_msgs(sc.rng, sc.rng.randint(5, 90)))
        sc.emit('a', pkt, int(t))
        sc.emit('b', pkt, int(t + lag))
        t += period
    # old session reply, long after the restart
    sc.at(int(restart_at) + 600, 'INJECT', 1, 70010)
    sc.at(int(restart_at) + 900, 'INJECT', 0, 5000)
    sc.line_counter('a', 'RESET', 'eq', 2)
    sc.line_counter('b', 'RESET', 'eq', 0)
    sc.line_counter('b', 'STALE', 'ge', 6)
    sc.line_counter('r', 'LATE_REPLY', 'eq', 2)
    sc.global_counter('REQ_SENT', 'eq', 0)
    sc.knob('end_cycle', int(t))


def t_heartbeat(sc):
    chans, keys = make_channels(sc, [10])
    timers = {'PEER_WAIT': 1500, 'RETRY_LIMIT': 2, 'RETRY_INTERVAL': 1000,
              'REQ_PACING': 20}
    sc.configure(list(chans), keys, timers)
    sc.go()
    sc.server_mode(10, FULL)
    sc.knob('server_delay', 150)
    sc.knob('tx_ready_pct', 60)
    c = chans[10]
    t = 100.0
    period = 50
    for i in range(150):
        beat = i % 5 == 2 or i == 149
        pkt = c.packet([] if beat else feed.random_msgs(sc.rng, sc.rng.randint(3, 70)))
        how_a = 'lose' if i in (12, 42, 77, 102, 149) else None
        how_b = 'lose' if i in (77, 102) else None
        sc.emit('a', pkt, int(t), how_a)
        sc.emit('b', pkt, int(t + 2 * period), how_b)
        t += period
    sc.chan_counter(10, 'LOST', 'eq', 0)
    sc.chan_counter(10, 'FILL_RETX', 'eq', 2)
    sc.knob('end_cycle', int(t))


def t_silent_line(sc):
    chans, keys = make_channels(sc, [11, 12])
    timers = {'PEER_WAIT': 20000, 'RETRY_INTERVAL': 30000, 'RETRY_LIMIT': 2,
              'REQ_PACING': 20, 'STALE_TIMEOUT': 1500}
    sc.configure(list(chans), keys, timers, irq_enable=2)
    sc.go()
    sc.server_mode(11, FULL)
    sc.server_mode(12, FULL)
    sc.knob('server_delay', 200)
    t = 100.0
    period = 60
    silent_from = 40
    last_b = 0
    for i in range(240):
        ch = 11 + i % 2
        pkt = chans[ch].packet(feed.random_msgs(sc.rng, sc.rng.randint(5, 120)))
        lose = i > silent_from + 60 and sc.rng.random() < 0.06
        sc.emit('a', pkt, int(t), 'lose' if lose else None)
        if i < silent_from:
            sc.emit('b', pkt, int(t + 30))
            last_b = t + 30
        t += period
    check = int(last_b) + 1500 + 600
    sc.knob('loss_bound_low', 30000 * 3)
    sc.knob('req_delay_from', check)
    sc.knob('req_delay_max', 1000)
    sc.at(0, 'CHECKIRQ', 0)
    sc.read(check, 'STALE_B', (1 << 11) | (1 << 12))
    sc.read(check, 'STALE_A', 0)
    sc.read(check, 'IRQ_STATUS', 2, 2)
    sc.at(check, 'CHECKIRQ', 1)
    sc.write(check, 'STALE_B', (1 << 11) | (1 << 12))
    sc.read(check, 'STALE_B', 0)
    sc.at(check, 'CHECKIRQ', 0)
    sc.chan_counter(11, 'LOST', 'eq', 0)
    sc.chan_counter(12, 'LOST', 'eq', 0)
    sc.knob('end_cycle', int(t))


def t_truncation(sc):
    chans, keys = make_channels(sc, [14, 15, 16])
    sc.configure(list(chans), keys, {'PEER_WAIT': 3000}, enable=[14, 15])
    sc.go()
    kinds = ['trunc', 'trunc', 'trunc', 'runt', 'runt_macerr', 'macerr',
             'macerr', 'checksum', 'ethertype', 'protocol', 'fragment',
             'total_length', 'no_flow', 'channel', 'version']
    plan = {}
    for i, kind in enumerate(kinds * 2):
        plan[6 + 5 * i + (i % 2)] = kind

    def pick(i):
        return 14 + i % 2

    def impair(line, pkt, i):
        if line == 'a':
            return plan.get(i)
        return None

    t, _ = stream(sc, chans, 200, 50, load=0.45, skew=40, impair=impair,
                  pick=pick)
    # Frames that fail the length checks or hit a disabled channel. They take
    # the sequence of the next packet, which then follows on both lines.
    tt = t + 100
    cases = [(16, 40, 'DISABLED'), (14, 1441, 'TOO_LONG'), (15, 0, 'SHORT')]
    if sc.clear:
        # A UDP length below 24 leaves the clear header outside the UDP
        # payload, and whether that is a runt or too short is not specified.
        cases.pop()
    for ch, text, how in cases:
        c = chans[ch]
        pkt = feed.Packet(ch, c.seq, c.epoch, feed.random_msgs(sc.rng, text), c.session)
        payload = sc.seal(pkt, c.keys[c.epoch])
        if how == 'SHORT':
            payload = payload[:24]
        lerr = LERR['DISABLED' if how == 'DISABLED' else 'TOO_LONG']
        data = feed.build_frame(payload, feed.group_ip('a', ch), feed.group_port('a', ch))
        sc.add_frame('a', feed.Frame(data, ch, pkt.seq, pkt.session, feed.RX_DROP, lerr, int(tt)))
        tt += 200
    # keep the channels running past the extra frames
    for i in range(10):
        for ch in (14, 15):
            pkt = chans[ch].packet(feed.random_msgs(sc.rng, 30))
            sc.emit('a', pkt, int(tt))
            sc.emit('b', pkt, int(tt + 40))
            tt += 60
    sc.knob('end_cycle', int(tt))


def t_flush(sc):
    chans, keys = make_channels(sc, [17, 18])
    timers = {'PEER_WAIT': 400, 'RETRY_INTERVAL': 20000, 'RETRY_LIMIT': 1}
    sc.configure(list(chans), keys, timers)
    sc.go()
    sc.server_mode(17, SILENT)
    sc.server_mode(18, FULL)
    sc.knob('server_delay', 1500)
    a, b = chans[17], chans[18]
    t = 100.0
    gap17 = None
    # channel 17 loses one sequence on both lines, 18 as well
    for i in range(40):
        for c in (a, b):
            pkt = c.packet(feed.random_msgs(sc.rng, sc.rng.randint(20, 200)))
            lost = i == 10
            if lost and c is a:
                gap17 = pkt.seq
            sc.emit('a', pkt, int(t), 'lose' if lost else None)
            sc.emit('b', pkt, int(t + 25), 'lose' if lost else None)
            t += 45
    stall_at = int(t)
    sc.knob('expect_no_overflow', 0)
    # channel 18 keeps the output busy while 17 stores behind it
    for i in range(12):
        c = b if i % 3 else a
        pkt = c.packet(feed.random_msgs(sc.rng, sc.rng.randint(60, 200)))
        sc.emit('a', pkt, int(t))
        sc.emit('b', pkt, int(t + 25))
        t += 45
    flush_at = int(t) + 60
    sc.at(stall_at, 'STALL', flush_at - stall_at + 100)
    sc.at(flush_at, 'FLUSH', 17)
    for s in range(gap17, a.seq):
        sc.at(0, 'NODELIVER', 17, s)
    t = flush_at + 800
    for i in range(40):
        for c in (a, b):
            pkt = c.packet(feed.random_msgs(sc.rng, sc.rng.randint(20, 200)))
            sc.emit('a', pkt, int(t))
            sc.emit('b', pkt, int(t + 25))
            t += 45
    sc.chan_counter(18, 'LOST', 'eq', 0)
    sc.knob('end_cycle', int(t))


def t_tiny(sc):
    chans, keys = make_channels(sc, [19, 20])
    timers = {'PEER_WAIT': 500, 'RETRY_INTERVAL': 3000, 'RETRY_LIMIT': 2}
    sc.configure(list(chans), keys, timers)
    sc.go()
    sc.server_mode(19, FULL)
    sc.server_mode(20, FULL)
    sc.knob('expect_no_overflow', 0)
    period = line_cycles(128, 25)
    t = 100.0
    sc.knob('sink_ready_pct', 90)
    for i in range(600):
        ch = 19 + i % 2
        pkt = chans[ch].packet([bytes([sc.rng.getrandbits(8)]) for _ in range(18)])
        sc.emit('a', pkt, int(t))
        sc.emit('b', pkt, int(t + period / 2))
        t += period
    sc.knob('end_cycle', int(t))


def t_reset(sc):
    chans, keys = make_channels(sc, [21, 22])
    timers = {'PEER_WAIT': 600, 'RETRY_LIMIT': 1, 'RETRY_INTERVAL': 800}
    sc.configure(list(chans), keys, timers)
    sc.go()
    sc.server_mode(21, FULL)
    sc.server_mode(22, FULL)
    sc.knob('sink_ready_pct', 80)
    sc.knob('exact_counters', 0)
    t, _ = stream(sc, chans, 200, 50, load=0.6, skew=30,
                  text=lambda r: r.randint(10, 300))
    reset_at = int(t / 2)
    sc.at(reset_at, 'RESET', 12)
    # the block has lost its configuration
    sc.read(reset_at, 'CHAN_ENABLE', 0)
    sc.read(reset_at, 'IRQ_ENABLE', 3)
    sc.read(reset_at, 'LOCAL_IP', 0)
    sc.configure(list(chans), [(c, s, i) for c, s, i in keys], timers,
                 irq_enable=3, cycle=reset_at)
    sc.at(reset_at, 'LIVE')
    sc.knob('end_cycle', int(t))


def t_keys(sc):
    chans, keys = make_channels(sc, [23, 24], epoch_of=lambda ch: 10 if ch == 23 else 3)
    timers = {'PEER_WAIT': 300, 'RETRY_INTERVAL': 400, 'RETRY_LIMIT': 1}
    sc.configure(list(chans), keys, timers)
    sc.go()
    sc.server_mode(23, FULL)
    sc.server_mode(24, SILENT)
    a, b = chans[23], chans[24]
    new = sc.new_key(11, aes256=True)
    a.keys[11] = new
    right = sc.new_key(4)
    wrong = sc.new_key(4)
    b.keys[4] = right
    t1, t2, t3, t4 = 2000, 4000, 6000, 5000

    # rotation on channel 23, with refused commands on the way
    idx = sc.key_index(23, 1, new)
    sc.at(t1, 'KEYNOWAIT', idx)
    sc.at(t1, 'CMDREF')
    sc.at(t1, 'KEYWAIT')
    sc.read(t1, feed.key_slot_reg(23), (1 << 16) | (11 << 24) | 1 | (10 << 8))
    sc.at(t1, 'KEYREF', sc.key_index(23, 1, new))
    sc.read(t1, 'KEY_STATUS', 2, 3)
    sc.at(t3, 'KEYCTRL', 23, 0)
    sc.at(t3, 'RETIRE')
    sc.read(t3, feed.key_slot_reg(23), (1 << 16) | (11 << 24), 0xFFFF0001)

    # the epoch the other slot holds, and an undefined command, are refused
    same = sc.new_key(3)
    sc.at(t1 + 300, 'KEYREF', sc.key_index(24, 1, same))
    sc.at(t1 + 300, 'WE', '%x' % REG['KEY_CMD'], '3')
    sc.read(t1 + 300, feed.key_slot_reg(24), 1 | (3 << 8))

    # channel 24 gets a wrong key for its next epoch, replaced by retire then commit
    sc.load_key(t1 + 500, 24, 1, wrong)
    sc.at(t4, 'KEYCTRL', 24, 1)
    sc.at(t4, 'RETIRE')
    sc.load_key(t4, 24, 1, right)

    t = 100.0
    period = 60
    lost_old_epoch = None
    for i in range(150):
        if t >= t2:
            a.epoch = 11
            b.epoch = 4
        for c in (a, b):
            pkt = c.packet(feed.random_msgs(sc.rng, sc.rng.randint(10, 150)))
            cls = None
            if c is b and t >= t2:
                cls = AUTH_FAIL if t < t4 - 100 else (MAYBE if t < t4 + 700 else None)
            if c is a and lost_old_epoch is None and t > t3 + 500:
                lost_old_epoch = pkt
                sc.emit('a', pkt, int(t), 'lose')
                sc.emit('b', pkt, int(t + 100), 'lose')
            else:
                sc.emit('a', pkt, int(t), cls=cls)
                sc.emit('b', pkt, int(t + 100), cls=cls)
            t += period / 2

    # the server still holds this reply under the retired epoch
    old = feed.Packet(23, lost_old_epoch.seq, 10, lost_old_epoch.msgs, 0)
    old.payload = feed.seal(old, a.keys[10])
    fr = sc.reply_frame(old)
    fr.cls, fr.lerr = AUTH_FAIL, LERR['KEY_MISS']
    sc.replies[(23, old.seq)] = fr
    sc.chan_counter(23, 'LOST', 'eq', 1)
    sc.chan_counter(24, 'LOST', 'ge', 1)
    sc.line_counter('r', 'KEY_MISS', 'eq', 1)
    sc.knob('end_cycle', int(t))


def both_lines(sc, pkt, t, lag=30):
    sc.emit('a', pkt, int(t))
    sc.emit('b', pkt, int(t + lag))


def background(sc, chan, start, end, period=90, text=(20, 120)):
    """In-order packets of one channel on both lines, to share the output."""
    t = start
    while t < end:
        both_lines(sc, chan.packet(feed.random_msgs(sc.rng, sc.rng.randint(*text))), t)
        t += period


def t_drain_fill(sc):
    chans, keys = make_channels(sc, [4, 9])
    timers = {'PEER_WAIT': 30000, 'RETRY_INTERVAL': 30000, 'RETRY_LIMIT': 1}
    sc.configure(list(chans), keys, timers)
    sc.go()
    c = chans[4]
    t = 100.0
    missing = (0, 3, 6, 7, 8)
    # Each round leaves gaps at next, next + 3 and next + 6 to next + 8 with
    # packets held above them, then fills them from line B while a drain of
    # the channel is pending: behind a stalled output, or behind two long
    # packets. The fill of next + 7 splits the top gap.
    rounds = (('stall', (0, 3, 7, 6, 8)), ('long', (0, 3, 7, 6, 8)),
              ('stall', (0, 7, 3, 8, 6)))
    for how, order in rounds:
        for _ in range(4):
            both_lines(sc, c.packet(feed.random_msgs(sc.rng, sc.rng.randint(20, 120))), t)
            t += 60
        pkts = []
        for rel in range(15):
            text = 1400 if how == 'long' and rel in (1, 2) else sc.rng.randint(20, 200)
            pkts.append(c.packet(feed.random_msgs(sc.rng, text)))
        for rel, pkt in enumerate(pkts):
            if rel not in missing:
                sc.emit('a', pkt, int(t))
                t += line_cycles(frame_len(len(pkt.payload) - 32), 25) + 10
        fill_at = t + 200
        spacing = 25 if how == 'long' else 120
        if how == 'stall':
            sc.at(int(fill_at) - 30, 'STALL', 5 * spacing + 300)
        for k, rel in enumerate(order):
            sc.emit('b', pkts[rel], int(fill_at + k * spacing))
        t = fill_at + 5 * spacing + 800
    background(sc, chans[9], 100, t - 200)
    sc.chan_counter(4, 'LOST', 'eq', 0)
    sc.chan_counter(4, 'GAP_OPEN', 'eq', 3 * len(rounds))
    sc.chan_counter(4, 'FILL_PEER', 'eq', len(missing) * len(rounds))
    sc.chan_counter(4, 'WIN_B', 'eq', len(missing) * len(rounds))
    sc.global_counter('REQ_SENT', 'eq', 0)
    sc.knob('end_cycle', int(t))


def t_udp_length(sc):
    chans, keys = make_channels(sc, [12, 13])
    sc.vlan['b'] = 0x0123
    sc.configure(list(chans), keys, {'PEER_WAIT': 3000, 'RETRY_LIMIT': 1})
    sc.at(0, 'WRSAME', '%x' % REG['GRACE'], '%x' % 5555, '%x' % feed.REG_RESET['GRACE'])
    sc.read(0, 'GRACE', 5555)
    sc.go()
    corrupt = {('a', 10): 'udp_length', ('a', 20): 'udp_ip_length', ('b', 30): 'udp_length',
               ('a', 40): 'udp_length', ('b', 50): 'udp_ip_length', ('a', 60): 'udp_ip_length',
               ('b', 70): 'udp_length', ('a', 80): 'udp_length'}
    other = {'a': 'b', 'b': 'a'}
    # After a corrupted frame the other line drops the next three packets,
    # so the line that saw the corruption must deliver them itself.
    lose = set()
    for (line, i) in corrupt:
        lose.update((other[line], i + k) for k in (1, 2, 3))
    t = 100.0
    for i in range(110):
        ch = 12 + i % 2
        if i == 41:
            msgs = [bytes(sc.rng.getrandbits(8) for _ in range(feed.MAX_MSG))]
        elif i == 43:
            msgs = [bytes([sc.rng.getrandbits(8)])]
        else:
            msgs = feed.random_msgs(sc.rng, sc.rng.randint(10, 300))
        pkt = chans[ch].packet(msgs)
        for line, offset in (('a', 0), ('b', 40)):
            how = corrupt.get((line, i))
            if (line, i) in lose:
                how = 'lose'
            sc.emit(line, pkt, int(t + offset), how)
        t += line_cycles(frame_len(len(pkt.payload) - 32, True), 25) / 0.5
    for ch in chans:
        sc.chan_counter(ch, 'LOST', 'eq', 0)
    sc.global_counter('REQ_SENT', 'eq', 0)
    sc.knob('end_cycle', int(t))


def t_heartbeat_gap(sc):
    chans, keys = make_channels(sc, [10, 11])
    sc.vlan['a'] = 0x2005
    timers = {'PEER_WAIT': 2500, 'RETRY_INTERVAL': 2000, 'RETRY_LIMIT': 2,
              'REQ_PACING': 20}
    sc.configure(list(chans), keys, timers)
    sc.go()
    sc.server_mode(10, FULL)
    sc.knob('server_delay', 150)
    c = chans[10]
    t = 100.0
    # next = 5, with 5, 7 and 9 missing, 6 and 10 held and heartbeat 8 held
    # between the gaps. The fills come from line B in each order, and in the
    # last round from the server.
    orders = ((9, 7, 5), (5, 9, 7), (7, 5, 9), (9, 5, 7), (5, 7, 9), None)
    for order in orders:
        pkts = [c.packet([] if rel == 8 else
                         feed.random_msgs(sc.rng, sc.rng.randint(10, 100)))
                for rel in range(12)]
        for rel in range(5):
            both_lines(sc, pkts[rel], t)
            t += 50
        for rel in (6, 8, 10, 11):
            sc.emit('a', pkts[rel], int(t))
            t += 50
        if order is None:
            t += 2500 + 3000
        else:
            for rel in order:
                t += 150
                sc.emit('b', pkts[rel], int(t))
            # the held packets' own line B copies, now duplicates
            for rel in (6, 8, 10, 11):
                t += 40
                sc.emit('b', pkts[rel], int(t))
            t += 600
    background(sc, chans[11], 100, t - 200, period=110)
    sc.chan_counter(10, 'LOST', 'eq', 0)
    sc.chan_counter(10, 'FILL_PEER', 'eq', 3 * (len(orders) - 1))
    sc.chan_counter(10, 'FILL_RETX', 'eq', 3)
    sc.knob('drain_idle', 4000)
    sc.knob('end_cycle', int(t))


def t_heartbeat_flood(sc):
    flood = [1, 2, 3, 5, 6, 7]
    chans, keys = make_channels(sc, [0] + flood)
    timers = {'PEER_WAIT': 600, 'RETRY_INTERVAL': 2500, 'RETRY_LIMIT': 3,
              'REQ_PACING': 20}
    sc.configure(list(chans), keys, timers)
    sc.go()
    for ch in chans:
        sc.server_mode(ch, FULL)
    sc.knob('server_delay', 200)
    sc.knob('expect_no_overflow', 0)
    sc.knob('expect_rx_stall_a', 1)
    data = chans[0]
    t = 100.0
    for ch in chans:
        both_lines(sc, chans[ch].packet(feed.random_msgs(sc.rng, 40)), t, lag=15)
        t += 30
    # The output stops while line A and line B carry heartbeats of six
    # channels back to back, with a data packet of channel 0 every sixth slot.
    stall_at, stall_len = 500, 4000
    sc.at(stall_at, 'STALL', stall_len)
    slot = 0
    beats = 0
    while t < stall_at + stall_len - 600:
        if slot % 6 == 0:
            pkt = data.packet(feed.random_msgs(sc.rng, 200, 64))
        else:
            pkt = chans[flood[beats % len(flood)]].packet([])
            beats += 1
        both_lines(sc, pkt, t, lag=15)
        t += line_cycles(frame_len(len(pkt.payload) - 32), 25)
        slot += 1
    t = stall_at + stall_len + 200
    for i in range(60):
        ch = ([0] + flood)[i % (len(flood) + 1)]
        both_lines(sc, chans[ch].packet(feed.random_msgs(sc.rng, sc.rng.choice((0, 40, 80)))), t,
                   lag=15)
        t += 40
    for ch in chans:
        sc.chan_counter(ch, 'LOST', 'eq', 0)
    sc.knob('drain_idle', 6000)
    sc.knob('end_cycle', int(t))


def t_drain_queue(sc):
    chans, keys = make_channels(sc, [2, 3])
    timers = {'PEER_WAIT': 60000, 'RETRY_INTERVAL': 60000, 'RETRY_LIMIT': 1}
    sc.configure(list(chans), keys, timers)
    sc.go()
    sc.server_mode(2, SILENT)
    sc.server_mode(3, SILENT)
    sc.knob('measure', 1)
    sc.knob('latency_target', 1)
    sc.knob('measure_ch', 3)
    sc.knob('run_gap_target', 1)
    x, y = chans[2], chans[3]

    def cell_packet(chan):
        return chan.packet(feed.random_msgs(sc.rng, 40, 64, 2))

    t = 100.0
    for _ in range(20):
        both_lines(sc, cell_packet(x), t)
        both_lines(sc, cell_packet(y), t + 30)
        t += 80
    # Channel 2 loses one sequence on both lines and holds 400 one-cell
    # packets above it until the reply arrives.
    gap_x = cell_packet(x)
    for _ in range(400):
        both_lines(sc, cell_packet(x), t, lag=20)
        t += line_cycles(frame_len(40), 25)
    # Channel 3 holds three packets above its own gap, which line B fills
    # right after the reply has released channel 2's backlog.
    gap_y = cell_packet(y)
    for _ in range(3):
        sc.emit('a', cell_packet(y), int(t))
        t += 60
    inject_at = int(t) + 200
    sc.at(inject_at, 'INJECT', 2, gap_x.seq)
    sc.emit('b', gap_y, inject_at + 60)
    t = inject_at + 120
    for i in range(60):
        both_lines(sc, cell_packet(y), t)
        if i % 4 == 0:
            both_lines(sc, cell_packet(x), t + 40)
        t += 80
    sc.chan_counter(2, 'LOST', 'eq', 0)
    sc.chan_counter(3, 'LOST', 'eq', 0)
    sc.chan_counter(2, 'FILL_RETX', 'eq', 1)
    sc.chan_counter(3, 'FILL_PEER', 'eq', 1)
    sc.knob('end_cycle', int(t))


def t_gap_table(sc):
    chans, keys = make_channels(sc, [20, 21, 22, 23])
    timers = {'PEER_WAIT': 8000, 'RETRY_INTERVAL': 3000, 'RETRY_LIMIT': 1,
              'REQ_PACING': 20}
    sc.configure(list(chans), keys, timers)
    sc.go()
    for ch in chans:
        sc.server_mode(ch, SILENT)
    order = sorted(chans)
    t = 100.0
    for ch in order:
        both_lines(sc, chans[ch].packet(feed.random_msgs(sc.rng, 20)), t, lag=10)
        t += 30
    # Every other sequence is lost on both lines, which opens 20 single
    # sequence gaps on each of four channels, 16 more than the table holds.
    for i in range(41):
        for ch in order:
            pkt = chans[ch].packet(feed.random_msgs(sc.rng, 20))
            if i % 2 == 0:
                both_lines(sc, pkt, t, lag=10)
                t += line_cycles(frame_len(20), 25)
    sc.global_counter('GAP_FULL', 'eq', 16)
    sc.global_counter('SLOTS_FULL', 'ge', 1)
    # A gap that waits for a slot past its last interval is declared lost
    # without a request, so at most one request per gap left in the table.
    sc.global_counter('REQ_SENT', 'ge', 16)
    sc.global_counter('REQ_SENT', 'le', 64)
    for ch in order:
        sc.chan_counter(ch, 'GAP_OPEN', 'eq', 20)
        sc.chan_counter(ch, 'LOST', 'eq', 20)
    sc.knob('drain_idle', 8000)
    sc.knob('end_cycle', int(t) + 8000 + 4 * 3000)


def t_lost_uncovered(sc):
    chans, keys = make_channels(sc, [7, 19])
    timers = {'PEER_WAIT': 200000, 'RETRY_INTERVAL': 4000, 'RETRY_LIMIT': 0,
              'STALE_TIMEOUT': 1500}
    sc.configure(list(chans), keys, timers)
    sc.go()
    c = chans[7]
    t = 100.0
    period = 60
    lag = 8000
    # Gaps G1 at i = 9 and G2 at i = 49. G1 opens while line B is fresh and
    # waits for it; G2 opens after line B went stale for the channel, so it
    # is declared lost at once. Line B's copy of G1 comes 8000 cycles late and
    # fills it, which releases G2's loss marker in place.
    g1, g2 = 9, 49
    last_b = 0
    for i in range(60):
        pkt = c.packet(feed.random_msgs(sc.rng, sc.rng.randint(20, 120)))
        if i == g1:
            g1_at = t
        if i == g2:
            g2_at = t
        sc.emit('a', pkt, int(t), 'lose' if i in (g1, g2) else None)
        if i < 6:
            sc.emit('b', pkt, int(t + 30))
            last_b = t + 30
        elif i != g2:
            sc.emit('b', pkt, int(t + lag))
        t += period
    fill_at = g1_at + lag
    # line B stale for channel 7 only, G1 still waiting
    stale_check = int(last_b) + 1500 + 400
    assert stale_check + 200 < g2_at
    sc.read(stale_check, 'STALE_B', 1 << 7)
    sc.read(stale_check, 'LOST_STATUS', 0)
    sc.read(stale_check, feed.chan_reg(7, feed.CHAN_CNT['GAP_OPEN']), 1)
    # G2 declared lost before the fill
    lost_check = int(g2_at) + 1000
    assert lost_check + 500 < fill_at
    sc.read(lost_check, 'LOST_STATUS', 1 << 7)
    sc.read(lost_check, feed.chan_reg(7, feed.CHAN_CNT['LOST']), 1)
    sc.read(lost_check, feed.chan_reg(7, feed.CHAN_CNT['GAP_OPEN']), 2)
    sc.read(lost_check, feed.chan_reg(7, feed.CHAN_CNT['FILL_PEER']), 0)
    end = int(t) + lag
    background(sc, chans[19], 100, end - 200, period=110)
    sc.chan_counter(7, 'GAP_OPEN', 'eq', 2)
    sc.chan_counter(7, 'LOST', 'eq', 1)
    sc.chan_counter(7, 'FILL_PEER', 'eq', 1)
    sc.chan_counter(7, 'WIN_B', 'eq', 1)
    sc.chan_counter(19, 'LOST', 'eq', 0)
    # line B copies of 6 to 8 arrive after their delivery
    sc.line_counter('b', 'STALE', 'ge', 3)
    sc.global_counter('REQ_SENT', 'eq', 0)
    sc.knob('end_cycle', end)


def t_clear(sc):
    sc.clear = True
    chans = {ch: Channel(sc, ch, sc.rng.randint(1, 1 << 40), {0: None}, 0)
             for ch in (0, 7, 30)}
    sc.vlan['b'] = 0x0345
    timers = {'PEER_WAIT': 800, 'RETRY_INTERVAL': 1500, 'RETRY_LIMIT': 2,
              'REQ_PACING': 30}
    sc.configure(list(chans), [], timers)
    # the clear build has no key registers
    for name in ('KEY_CTRL', 'KEY_STATUS'):
        sc.at(0, 'RE', '%x' % REG[name])
    sc.at(0, 'RE', '%x' % feed.key_slot_reg(7))
    sc.at(0, 'WE', '%x' % REG['KEY_CMD'], '1')
    sc.at(0, 'WE', '%x' % feed.key_word(0), '0')
    sc.at(0, 'WE', '%x' % REG['KEY_CTRL'], '7')
    sc.read(0, 'ID', 0x42464801)
    sc.at(0, 'WRSAME', '%x' % REG['GRACE'], '%x' % 777, '%x' % feed.REG_RESET['GRACE'])
    sc.go()
    for ch in chans:
        sc.server_mode(ch, FULL)
    sc.knob('server_delay', 200)
    sc.knob('sink_ready_pct', 85)
    special = {17: 'trunc', 45: 'macerr', 80: 'version', 121: 'trunc', 150: 'checksum'}
    both = {30, 31, 95, 140}
    lost_a = set()

    def impair(line, pkt, i):
        if i in both:
            return 'lose'
        if line == 'a':
            if i in special:
                return special[i]
            if sc.rng.random() < 0.06:
                lost_a.add(i)
                return 'lose'
        if line == 'b' and i not in lost_a and i not in special and sc.rng.random() < 0.06:
            return 'lose'
        return None

    t, _ = stream(sc, chans, 200, 50, load=0.5, skew=60, impair=impair)
    for ch in chans:
        sc.chan_counter(ch, 'LOST', 'eq', 0)
    sc.global_counter('REQ_SENT', 'ge', 1)
    sc.knob('drain_idle', 5000)
    sc.knob('end_cycle', int(t))


TESTS = {
    'basic': t_basic,
    'loss_peer': t_loss_peer,
    'retx': t_retx,
    'auth': t_auth,
    'throughput': t_throughput,
    'throughput_short': lambda sc: t_throughput(sc, delay=100),
    'timing': t_timing,
    'restart': t_restart,
    'heartbeat': t_heartbeat,
    'silent_line': t_silent_line,
    'truncation': t_truncation,
    'flush': t_flush,
    'tiny': t_tiny,
    'reset': t_reset,
    'keys': t_keys,
    'drain_fill': t_drain_fill,
    'udp_length': t_udp_length,
    'heartbeat_gap': t_heartbeat_gap,
    'heartbeat_flood': t_heartbeat_flood,
    'drain_queue': t_drain_queue,
    'gap_table': t_gap_table,
    'lost_uncovered': t_lost_uncovered,
    'clear': t_clear,
    'random': t_random,
    'random_long': t_random_long,
    'auth_edges': t_auth_edges,
    'reorder_cells': t_reorder_cells,
    'low_water_race': t_low_water_race,
}


def main():
    import feature_tests
    import release_tests
    import rules_tests
    TESTS.update(rules_tests.TESTS)
    TESTS.update(feature_tests.TESTS)
    TESTS.update(release_tests.TESTS)
    parser = argparse.ArgumentParser()
    parser.add_argument('--test', required=True, choices=sorted(TESTS))
    parser.add_argument('--seed', type=int, default=1)
    parser.add_argument('--out', required=True)
    parser.add_argument('--name', help='name printed by the testbench')
    parser.add_argument('--clear', action='store_true',
                        help='frames of the clear build, and no key registers')
    args = parser.parse_args()
    sc = Scenario(args.name or args.test, args.seed)
    sc.clear = args.clear
    TESTS[args.test](sc)
    sc.save(args.out)


if __name__ == '__main__':
    main()

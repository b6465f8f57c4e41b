import feed
from feed import line_cycles
from gen import FULL, SILENT, both_lines, frame_len, make_channels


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


TESTS = {
    'verdict_fill': t_verdict_fill,
}

import feed
from feed import LERR, line_cycles
from gen import SILENT, both_lines, frame_len, make_channels
from rules_tests import cells_packet, msg


# LATENCY BEHIND LONG PACKETS
def t_latency_message(sc):
    chans, keys = make_channels(sc, [5, 7, 9, 11])
    sc.configure(list(chans), keys, {'PEER_WAIT': 3000})
    sc.go()
    sc.knob('measure', 1)
    sc.knob('latency_target', 1)
    t = 100.0
    # Every round, channel 5 sends one message of 1390 bytes and channels 7,
    # 9 and 11 short packets right behind it on the same line. The other line
    # carries the same frames 400 cycles later, and the lines take turns.
    for k in range(40):
        lead, lag = ('a', 'b') if k % 2 == 0 else ('b', 'a')
        pkts = [chans[5].packet([msg(sc, 1390)])]
        for ch in (7, 9, 11):
            pkts.append(chans[ch].packet(feed.random_msgs(sc.rng, sc.rng.randint(20, 60), 64, 2)))
        for j, pkt in enumerate(pkts):
            sc.emit(lead, pkt, int(t + 2 * j))
            sc.emit(lag, pkt, int(t + 400 + 2 * j))
        t += 700
    for ch in chans:
        sc.chan_counter(ch, 'GAP_OPEN', 'eq', 0)
    sc.knob('end_cycle', int(t))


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


TESTS = {
    'latency_message': t_latency_message,
    'latency_streams': t_latency_streams,
}

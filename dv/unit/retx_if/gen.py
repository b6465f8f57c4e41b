#!/usr/bin/env python3

import os
import random
import sys

from scapy.layers.inet import IP, UDP
from scapy.layers.l2 import Dot1Q, Ether
from scapy.packet import Raw

SEED = 20240611
GAP_ENTRIES = 64
CHANNELS = 32
REQ_VERSION = 0x01
SEQ_MASK = (1 << 64) - 1


def mac_text(value):
    return ":".join("%02x" % ((value >> (40 - 8 * i)) & 0xFF) for i in range(6))


def ip_text(value):
    return ".".join(str((value >> (24 - 8 * i)) & 0xFF) for i in range(4))


class Template:
    def __init__(self, rng, vlan):
        self.local_mac = rng.getrandbits(48)
        self.server_mac = rng.getrandbits(48)
        self.local_ip = rng.getrandbits(32)
        self.server_ip = rng.getrandbits(32)
        self.local_port = rng.getrandbits(16)
        self.server_port = rng.getrandbits(16)
        self.vlan = vlan
        self.tci = rng.getrandbits(16) if vlan else 0

    def line(self):
        return "T %012x %012x %08x %08x %d %d %d %d" % (
            self.local_mac, self.server_mac, self.local_ip, self.server_ip,
            self.local_port, self.server_port, int(self.vlan), self.tci)

    def frame(self, channel, lo, count):
        payload = bytes([REQ_VERSION, channel]) + count.to_bytes(2, "big") + bytes(4) + \
            lo.to_bytes(8, "big")
        eth = Ether(dst=mac_text(self.server_mac), src=mac_text(self.local_mac))
        ip = IP(version=4, ihl=5, tos=0, len=44, id=0, flags="DF", frag=0, ttl=64, proto=17,
                src=ip_text(self.local_ip), dst=ip_text(self.server_ip))
        udp = UDP(sport=self.local_port, dport=self.server_port, len=24, chksum=0)
        if self.vlan:
            pkt = eth / Dot1Q(prio=self.tci >> 13, id=(self.tci >> 12) & 1,
                              vlan=self.tci & 0xFFF) / ip / udp / Raw(payload)
        else:
            pkt = eth / ip / udp / Raw(payload)
        data = bytes(pkt)
        assert len(data) == (62 if self.vlan else 58)
        return data


class Writer:
    def __init__(self, path):
        self.out = open(path, "w")

    def phase(self, name, template):
        self.template = template
        self.out.write("P %s\n" % name)
        self.out.write(template.line() + "\n")

    def request(self, index, gen, channel, lo, count):
        frame = self.template.frame(channel, lo & SEQ_MASK, count)
        self.out.write("R %d %d %d %016x %d %d %s\n" % (
            index, gen, channel, lo & SEQ_MASK, count, len(frame), frame.hex()))

    # A request made for a wider range at its deadline, whose gap holds only
    # lo to lo + count - 1 when its frame is built. A count of 0 means the gap
    # is closed by then, or reused by a newer gap, and no frame is expected.
    def trimmed(self, index, gen, channel, wide_lo, wide_count, lo, count, reused=False,
                split=None):
        self.out.write("W %016x %d\n" % (wide_lo & SEQ_MASK, wide_count))
        if split is not None:
            # the gap split after the request: its lower part holds split[0]
            # to split[0] + split[1] - 1, and the frame keeps the request's end
            self.out.write("S %016x %d\n" % (split[0] & SEQ_MASK, split[1]))
        if count == 0:
            self.out.write("R %d %d %d %016x 0 0 %s\n" % (index, gen, channel, lo & SEQ_MASK,
                                                          "+" if reused else "-"))
        else:
            self.request(index, gen, channel, lo, count)

    def close(self):
        self.out.write("E\n")
        self.out.close()


def random_range(rng):
    kind = rng.randrange(6)
    if kind == 0:
        lo = rng.choice([0, SEQ_MASK, SEQ_MASK - 3, 0xFFFF, 0x10000])
    elif kind == 1:
        lo = (rng.getrandbits(48) << 16) | (0x10000 - rng.randint(1, 8))
    else:
        lo = rng.getrandbits(64)
    count = rng.choice([1, 2, 3, 0xFFFF, rng.randint(1, 0xFFFF), rng.randint(1, 40)])
    return lo, count


def main():
    outdir = sys.argv[1]
    os.makedirs(outdir, exist_ok=True)
    rng = random.Random(SEED)
    w = Writer(os.path.join(outdir, "frames.txt"))

    # one at a time, replies or a cancel after each frame
    w.phase("basic", Template(rng, False))
    for i in range(48):
        lo, count = random_range(rng)
        w.request(i % GAP_ENTRIES, rng.randrange(16), rng.randrange(CHANNELS), lo, count)

    # tagged frames, issued back to back
    w.phase("vlan", Template(rng, True))
    for i in range(16):
        lo, count = random_range(rng)
        w.request(i + 20, rng.randrange(16), rng.randrange(CHANNELS), lo, count)

    w.phase("pacing", Template(rng, False))
    for i in range(12):
        lo, count = random_range(rng)
        w.request(i, 1, rng.randrange(CHANNELS), lo, count)

    # more requests than slots
    w.phase("exhaust", Template(rng, True))
    for i in range(24):
        lo, count = random_range(rng)
        w.request(40 + i, 3, rng.randrange(CHANNELS), lo, count)

    # partial answers, complete answers and unmatched replies
    w.phase("partial", Template(rng, False))
    base = rng.getrandbits(60) << 4
    w.request(1, 4, 3, base, 10)
    w.request(2, 4, 3, base + 100, 5)
    w.request(3, 4, 7, ((rng.getrandbits(48) << 16) | 0xFFFC), 8)
    w.request(4, 4, 7, SEQ_MASK - 2, 6)

    # addresses whose checksum sum carries twice when folded
    template = Template(rng, False)
    template.local_ip = 0xFFFFFFFF
    template.server_ip = 0xFFFF3AC5
    w.phase("cancel", template)
    base = rng.getrandbits(64)
    for i in range(3):
        w.request(10 + i, 6, 9 + i, base + 1000 * i, 30)

    # every slot times out in one cycle
    w.phase("timeout", Template(rng, True))
    for i in range(16):
        lo, count = random_range(rng)
        w.request(i, 7, rng.randrange(CHANNELS), lo, count)
    for i in range(4):
        lo, count = random_range(rng)
        w.request(16 + i, 7, rng.randrange(CHANNELS), lo, count)

    # a gap that split after its request, and one that shrank from above
    w.phase("retry", Template(rng, False))
    base = rng.getrandbits(64)
    w.request(9, 2, 5, base, 20)
    w.request(9, 2, 5, base + 3, 7)
    w.request(10, 0, 5, base + 11, 9)
    top = rng.getrandbits(64)
    w.request(11, 5, 6, top, 10)
    w.request(11, 5, 6, top, 4)

    # requests held by the pacing while their gaps shrink, split or close
    w.phase("trim", Template(rng, False))
    base = rng.getrandbits(64)
    w.request(30, 1, 4, base, 6)
    w.trimmed(31, 2, 4, base + 100, 12, base + 103, 9)
    w.trimmed(32, 3, 5, base + 200, 5, base + 200, 2)
    w.trimmed(33, 4, 6, base + 300, 7, base + 300, 0)
    w.trimmed(34, 5, 6, base + 400, 9, base + 404, 1)
    block = rng.getrandbits(40) << 16
    w.trimmed(35, 6, 7, block | 0xFFFD, 6, (block | 0xFFFD) + 4, 2)
    # a gap split after its request, its lower part also filled at lo
    w.trimmed(38, 9, 10, base + 500, 10, base + 502, 8, split=(base + 502, 2))
    # a retry after a frame that left, whose gap fills before the retry's frame
    w.request(36, 7, 8, base + 600, 4)
    w.trimmed(36, 7, 8, base + 601, 3, base + 601, 0)
    # a retry whose gap was freed and taken by a new gap of the same index
    w.trimmed(37, 8, 9, base + 700, 3, base + 700, 0, reused=True)

    w.close()


if __name__ == "__main__":
    main()

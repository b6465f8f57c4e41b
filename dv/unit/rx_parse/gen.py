#!/usr/bin/env python3
"""Frames and expected parser records for tb_rx_parse.

Frames are built with scapy and encrypted with the cryptography package.
The expected records come from a reference parser below that reads the
frame bytes as built, so nothing here is taken from the design.
"""

import os
import random
import struct
import sys

from cryptography.hazmat.primitives.ciphers.aead import AESGCM
from scapy.layers.inet import IP, UDP
from scapy.layers.l2 import Dot1Q, Ether
from scapy.packet import Padding, Raw

CHANNELS = 32
FLOW_ENTRIES = 64
MAX_TEXT = 1440
LINE_A, LINE_B, LINE_R = 0, 1, 2

LERR_RUNT = 0
LERR_CHECKSUM = 1
LERR_IP_FORMAT = 2
LERR_NO_FLOW = 3
LERR_DISABLED = 4
LERR_VERSION = 5
LERR_TOO_LONG = 6
LERR_TRUNCATED = 7
LERR_MAC_ERROR = 8
LERR_NOT_REPLY = 14

LOCAL_IP = "10.1.0.7"
LOCAL_PORT = 40000
DISABLED_CHANNELS = (29, 31)


def ip_int(text):
    return struct.unpack(">I", bytes(int(x) for x in text.split(".")))[0]


class Setup:
    """Flow table, channel enables and keys shared by the frames of one harness."""

    def __init__(self, rng):
        self.rng = rng
        self.flows = []
        for i in range(FLOW_ENTRIES):
            channel = i % CHANNELS
            group = "239.%d.%d.%d" % (1 + i // 200, (i * 7) % 250, i)
            self.flows.append([1, ip_int(group), 30000 + i, channel])
        # entry 40 repeats entry 3 with another channel: entry 3 must win
        self.flows[40][1:3] = self.flows[3][1:3]
        self.flows[40][3] = 17
        # entry 41 is invalid, its group and port must not match
        self.flows[41][0] = 0
        self.enable = 0
        for c in range(CHANNELS):
            if c not in DISABLED_CHANNELS:
                self.enable |= 1 << c
        self.keys = [bytes(rng.getrandbits(8) for _ in range(16)) for _ in range(CHANNELS)]
        self.salt = [bytes(rng.getrandbits(8) for _ in range(4)) for _ in range(CHANNELS)]

    def flow_for(self, channel):
        for i, flow in enumerate(self.flows):
            if flow[0] and flow[3] == channel and i not in (40, 41):
                return i
        raise ValueError(channel)


def messages(rng, text_len):
    """Plaintext of whole messages that fills text_len bytes exactly."""
    out = bytearray()
    count = 0
    left = text_len
    while left > 0:
        if left <= 6:
            body = left - 2
        else:
            body = rng.randint(1, min(left - 2, 200))
            if left - 2 - body in (1, 2):
                body = left - 2
        if body < 1:
            # two or fewer bytes left: stretch the previous message
            raise ValueError("bad split")
        out += struct.pack(">H", body) + bytes(rng.getrandbits(8) for _ in range(body))
        count += 1
        left -= body + 2
    return bytes(out), count


def text_of(rng, text_len):
    if text_len < 3:
        # too short for a message: the parser does not look inside the text
        return bytes(rng.getrandbits(8) for _ in range(text_len)), 1
    while True:
        try:
            return messages(rng, text_len)
        except ValueError:
            continue


class Frame:
    """One frame on a MAC port, with the bytes and the MAC error flag."""

    def __init__(self, data, mac_error=False, src=0):
        self.data = bytes(data)
        self.mac_error = mac_error
        self.src = src
        self.at = 0
        self.gap = 0
        self.missing = -1


def build(setup, enc, channel, seq, text_len=None, vlan=False, epoch=1, **over):
    """A feed frame. Keyword overrides spoil single fields for error tests."""
    rng = setup.rng
    if text_len is None:
        text_len = rng.choice([0, 1, 15, 16, 17, 31, 32, 33, 46, 100, 250, 600, 1000, 1440])
    plain, count = text_of(rng, text_len) if text_len else (b"", 0)
    count = over.get("count", count)
    version = over.get("version", 0x01 if enc else 0x02)
    chan_byte = over.get("chan_byte", channel)
    hdr = struct.pack(">BBBBHHQ", version, chan_byte, epoch if enc else 0, 0, count, 0, seq)
    if enc:
        iv = setup.salt[channel] + struct.pack(">Q", seq)
        body = AESGCM(setup.keys[channel]).encrypt(iv, plain, hdr)
    else:
        body = plain
    payload = hdr + body
    if "extra_text" in over:
        payload += bytes(over["extra_text"])
    flow = setup.flows[over.get("flow", setup.flow_for(channel))]
    group = over.get("group", flow[1])
    dport = over.get("dport", flow[2])
    dst_ip = "%d.%d.%d.%d" % tuple(struct.pack(">I", group))
    eth = Ether(dst="01:00:5e:01:02:03", src="02:11:22:33:44:55")
    if vlan:
        eth = eth / Dot1Q(vlan=over.get("vid", 100), prio=3)
    ip_args = dict(src="10.9.8.7", dst=dst_ip, ttl=32, id=rng.randint(0, 65535),
                   flags=rng.choice([0, "DF"]))
    for key in ("flags", "frag", "proto", "ihl", "version_ip", "len_ip"):
        if key in over:
            ip_args[{"version_ip": "version", "len_ip": "len"}.get(key, key)] = over[key]
    udp_args = dict(sport=5000, dport=dport, chksum=0)
    if "len_udp" in over:
        udp_args["len"] = over["len_udp"]
    pkt = eth / IP(**ip_args) / UDP(**udp_args) / Raw(payload)
    if "ethertype" in over:
        if vlan:
            pkt[Dot1Q].type = over["ethertype"]
        else:
            pkt[Ether].type = over["ethertype"]
    if "pad" in over:
        pkt = pkt / Padding(bytes(over["pad"]))
    data = bytearray(bytes(pkt))
    if over.get("bad_checksum"):
        ip_off = 18 if vlan else 14
        data[ip_off + 10] ^= 0x01
    if "cut" in over:
        data = data[: over["cut"]]
    return Frame(data, over.get("mac_error", False))


def reference(setup, frame, enc, merge, line):
    """Expected error cause or records of one frame, from its bytes."""
    fr = frame.data
    n = len(fr)
    beats = (n + 15) // 16
    vlan = fr[12:14] == b"\x81\x00"
    v = 4 if vlan else 0
    text_start = 58 + v
    # A frame's address is known once beat 2 is complete
    padded = fr + bytes(16 * beats - n)
    reply = False
    if merge and beats >= 4:
        dst = struct.unpack(">I", padded[30 + v : 34 + v])[0]
        dport = struct.unpack(">H", padded[36 + v : 38 + v])[0]
        reply = dst == ip_int(LOCAL_IP) and dport == LOCAL_PORT
    # every frame of the reply MAC counts on line R
    from_reply = merge and frame.src == 1
    fline = LINE_R if reply or from_reply else line
    if n < text_start:
        return ("err", LERR_MAC_ERROR if frame.mac_error else LERR_RUNT, fline)
    ip0 = 14 + v
    udp0 = ip0 + 20
    dst = struct.unpack(">I", fr[ip0 + 16 : ip0 + 20])[0]
    dport = struct.unpack(">H", fr[udp0 + 2 : udp0 + 4])[0]
    ethertype = fr[16:18] if vlan else fr[12:14]
    total_len = struct.unpack(">H", fr[ip0 + 2 : ip0 + 4])[0]
    udp_len = struct.unpack(">H", fr[udp0 + 4 : udp0 + 6])[0]
    if (
        ethertype != b"\x08\x00"
        or fr[ip0] != 0x45
        or (struct.unpack(">H", fr[ip0 + 6 : ip0 + 8])[0] & 0x3FFF) != 0
        or fr[ip0 + 9] != 17
        or udp_len != total_len - 20
    ):
        return ("err", LERR_IP_FORMAT, fline)
    total = 0
    for i in range(0, 20, 2):
        total += struct.unpack(">H", fr[ip0 + i : ip0 + i + 2])[0]
    while total > 0xFFFF:
        total = (total & 0xFFFF) + (total >> 16)
    if total != 0xFFFF:
        return ("err", LERR_CHECKSUM, fline)
    overhead = 8 + 16 + (16 if enc else 0)
    if not enc and udp_len < 8 + 16:
        return ("err", LERR_RUNT, fline)
    if from_reply and not reply:
        return ("err", LERR_NOT_REPLY, fline)
    hdr = fr[text_start - 16 : text_start]
    chan_byte = hdr[1]
    if chan_byte >= CHANNELS:
        return ("err", LERR_NO_FLOW, fline)
    if not reply:
        hit = None
        for flow in setup.flows:
            if flow[0] and flow[1] == dst and flow[2] == dport:
                hit = flow
                break
        if hit is None or hit[3] != chan_byte:
            return ("err", LERR_NO_FLOW, fline)
    if not (setup.enable >> chan_byte) & 1:
        return ("err", LERR_DISABLED, fline)
    if hdr[0] != (0x01 if enc else 0x02):
        return ("err", LERR_VERSION, fline)
    if udp_len < overhead or udp_len > overhead + MAX_TEXT:
        return ("err", LERR_TOO_LONG, fline)
    text_len = udp_len - overhead
    end = udp0 + udp_len
    blocks = (text_len + 15) // 16
    seq = struct.unpack(">Q", hdr[8:16])[0]
    count = struct.unpack(">H", hdr[4:6])[0]
    start = dict(aad=hdr, line=fline, chan=chan_byte, epoch=hdr[2], seq=seq, count=count,
                 tbytes=text_len)
    short = n < end
    recs = [("S", start)]
    if short or frame.mac_error:
        recs += [("T", None)] * blocks
        recs.append(("G", 1, None))
        cause = LERR_MAC_ERROR if frame.mac_error else LERR_TRUNCATED
        # blocks of text and tag that the frame did not complete
        ends = [min(16 * k + 16, text_len) for k in range(blocks)]
        if enc:
            ends.append(text_len + 16)
        frame.missing = sum(1 for e in ends if n - text_start < e)
        return ("rec", recs, (cause, fline))
    for k in range(blocks):
        block = fr[text_start + 16 * k : min(text_start + 16 * k + 16, text_start + text_len)]
        recs.append(("T", block + bytes(16 - len(block))))
    tag = fr[text_start + text_len : end] if enc else bytes(16)
    recs.append(("G", 0, tag))
    return ("rec", recs, None)


class Writer:
    def __init__(self, path, setup, enc, merge, line):
        self.out = open(path, "w")
        self.setup = setup
        self.enc = enc
        self.merge = merge
        self.line = line
        self.next_id = 0
        self.counts = {}
        self.out.write("CFG %d %d %d\n" % (enc, merge, line))
        for i, flow in enumerate(setup.flows):
            self.out.write("FLOW %d %d %08x %04x %d\n" % (i, flow[0], flow[1], flow[2], flow[3]))
        self.out.write("ENABLE %08x\n" % setup.enable)
        self.out.write("LOCAL %08x %04x\n" % (ip_int(LOCAL_IP), LOCAL_PORT))

    def section(self, name, jitter, credit_mode, measure, frames, order=None):
        self.out.write("SEC %s %d %d %d\n" % (name, jitter, credit_mode, measure))
        expect_order = order if order is not None else range(len(frames))
        results = {idx: reference(self.setup, frames[idx], self.enc, self.merge, self.line)
                   for idx in expect_order}
        ids = []
        for frame in frames:
            fid = self.next_id
            self.next_id += 1
            ids.append(fid)
            data = frame.data
            beats = (len(data) + 15) // 16
            self.out.write("F %d %d %d %d %d %d\n" % (fid, frame.src, frame.at, frame.gap, beats,
                                                     frame.missing))
            for b in range(beats):
                chunk = data[16 * b : 16 * b + 16]
                keep = (1 << len(chunk)) - 1
                last = int(b == beats - 1)
                user = int(last and frame.mac_error)
                word = int.from_bytes(chunk, "little")
                self.out.write("B %032x %04x %d %d\n" % (word, keep, last, user))
        for idx in expect_order:
            kind, *rest = results[idx]
            if kind == "err":
                cause, err_line = rest
                self.out.write("XE %d %d\n" % (cause, err_line))
                self.counts[cause] = self.counts.get(cause, 0) + 1
                continue
            recs, err = rest
            for rec in recs:
                if rec[0] == "S":
                    s = rec[1]
                    self.out.write("XS %d %s %d %d %d %016x %d %d\n" % (
                        ids[idx], s["aad"].hex(), s["line"], s["chan"], s["epoch"], s["seq"],
                        s["count"], s["tbytes"]))
                elif rec[0] == "T":
                    data = rec[1]
                    self.out.write("XT %d %s\n" % (int(data is not None),
                                                    (data or bytes(16)).hex()))
                else:
                    data = rec[2]
                    self.out.write("XG %d %d %s\n" % (rec[1], int(data is not None),
                                                       (data or bytes(16)).hex()))
            if err is not None:
                self.out.write("XE %d %d\n" % err)
                self.counts[err[0]] = self.counts.get(err[0], 0) + 1
        self.out.write("ENDSEC\n")

    def close(self):
        self.out.write("END\n")
        self.out.close()


def good(setup, enc, rng, seq, **kw):
    channel = kw.pop("channel", rng.choice([c for c in range(CHANNELS) if c not in DISABLED_CHANNELS]))
    vlan = kw.pop("vlan", rng.random() < 0.4)
    return build(setup, enc, channel, seq, vlan=vlan, epoch=rng.randint(0, 255), **kw)


def error_frames(setup, enc, rng, seq):
    """Every header error, with and without a VLAN tag."""
    out = []
    other_version = 0x02 if enc else 0x01
    overhead = 40 if enc else 24
    for vlan in (False, True):
        def g(**kw):
            nonlocal seq
            seq += 1
            return good(setup, enc, rng, seq, vlan=vlan, channel=kw.pop("channel", 5), **kw)
        out += [
            g(text_len=40, cut=20),                      # runt in beat 1
            g(text_len=40, cut=47),                      # runt in beat 2
            g(text_len=40, cut=50 + (4 if vlan else 0)),  # runt in beat 3
            g(text_len=40, cut=33, mac_error=True),      # MAC error before the header
            g(text_len=100, bad_checksum=True),
            g(text_len=100, ethertype=0x86DD),
            g(text_len=100, version_ip=6),
            g(text_len=100, ihl=6),
            g(text_len=100, flags="MF"),
            g(text_len=100, frag=3),
            g(text_len=100, proto=6),
            g(text_len=100, group=ip_int("239.9.9.9")),  # unknown group
            g(text_len=100, dport=31999),                # unknown port
            g(text_len=100, chan_byte=6),                # channel byte differs from the flow
            g(text_len=100, chan_byte=5 + 128, flow=5),  # upper bits of the channel byte
            g(text_len=100, channel=3, flow=40, chan_byte=17),  # duplicate entry loses
            g(text_len=100, channel=9, flow=41),         # invalid entry
            g(text_len=100, channel=29),                 # disabled channel
            g(text_len=100, channel=31),
            g(text_len=100, version=other_version),
            g(text_len=100, version=0x07),
            g(text_len=64, len_udp=8 + 16 + 64 + (16 if enc else 0) + 2),   # UDP longer than IP
            g(text_len=64, len_ip=20 + 8 + 16 + 64 + (16 if enc else 0) + 4),
            g(text_len=0, len_udp=overhead - 1, len_ip=20 + overhead - 1),  # shorter than header
            g(text_len=1440, extra_text=b"\x00"),        # 1441 text bytes
            # length errors meet later checks, which decide
            g(text_len=0, len_udp=overhead - 1, len_ip=20 + overhead - 1,
              group=ip_int("239.9.9.9")),
            g(text_len=1440, extra_text=b"\x00", channel=29),
            g(text_len=1440, extra_text=b"\x00", version=0x07),
            g(text_len=200),                             # a good frame between errors
        ]
    rng.shuffle(out)
    return out, seq


def short_udp_frames(setup, enc, rng, seq):
    """Every UDP length below the overhead, with lengths that agree and a valid checksum."""
    out = []
    overhead = 40 if enc else 24
    for vlan in (False, True):
        for udp_len in range(overhead):
            seq += 1
            out.append(good(setup, enc, rng, seq, text_len=0, vlan=vlan, channel=6,
                            len_udp=udp_len, len_ip=20 + udp_len))
            if udp_len % 8 == 3:
                seq += 1
                out.append(good(setup, enc, rng, seq, text_len=rng.choice([0, 20, 64]), vlan=vlan))
    return out, seq


def trunc_frames(setup, enc, rng, seq):
    """A long frame cut at every beat and inside beats, each followed by a good frame."""
    out = []
    for vlan in (False, True):
        full = good(setup, enc, rng, seq, text_len=170, vlan=vlan, channel=7).data
        beats = (len(full) + 15) // 16
        cuts = sorted(set([16 * b for b in range(1, beats)] +
                          [16 * b + rng.randint(1, 15) for b in range(0, beats)]))
        for cut in cuts:
            if cut >= len(full):
                continue
            seq += 1
            out.append(good(setup, enc, rng, seq, text_len=170, vlan=vlan, channel=7, cut=cut))
            seq += 1
            out.append(good(setup, enc, rng, seq, text_len=rng.choice([0, 20, 64, 130]), vlan=vlan))
        for cut in (40, 60, 64, 80, 100, 150, len(full)):
            seq += 1
            out.append(good(setup, enc, rng, seq, text_len=170, vlan=vlan, channel=8, cut=cut,
                            mac_error=True))
            seq += 1
            out.append(good(setup, enc, rng, seq, text_len=33, vlan=vlan))
    return out, seq


def pad_frames(setup, enc, rng, seq):
    out = []
    for i in range(40):
        seq += 1
        tl = rng.choice([0, 1, 2, 5, 6, 7, 16, 17, 33, 60])
        pad = bytes(rng.getrandbits(8) for _ in range(rng.randint(1, 40)))
        out.append(good(setup, enc, rng, seq, text_len=tl, pad=pad,
                        mac_error=(i % 7 == 3)))
    return out, seq


def spacing_frames(setup, enc, rng, seq):
    """Frames that end in the beat of their clear header, each with a good frame right behind."""
    out = []
    for vlan in (False, True):
        hdr_end = 58 + (4 if vlan else 0)
        for cut in range(hdr_end, 65):
            for mac_error in (False, True):
                seq += 1
                out.append(good(setup, enc, rng, seq, text_len=rng.choice([0, 1, 4, 6, 40]),
                                vlan=vlan, cut=cut, mac_error=mac_error))
                seq += 1
                out.append(good(setup, enc, rng, seq, text_len=rng.choice([0, 1, 20]),
                                vlan=rng.random() < 0.5))
    return out, seq


def pair_frames(setup, enc, rng, seq):
    """A frame cut early in a long text, with a frame cut near its header right behind."""
    out = []
    for k in range(24):
        vlan = k % 2 == 1
        hdr_end = 58 + (4 if vlan else 0)
        seq += 1
        out.append(good(setup, enc, rng, seq, text_len=rng.choice([300, 800, 1440]), vlan=vlan,
                        cut=rng.randint(hdr_end, 200), mac_error=k % 5 == 4))
        seq += 1
        out.append(good(setup, enc, rng, seq, text_len=rng.choice([0, 6, 40, 100]),
                        vlan=rng.random() < 0.5, cut=rng.randint(hdr_end + 4, 90)))
        seq += 1
        out.append(good(setup, enc, rng, seq, text_len=rng.choice([0, 20, 64])))
    return out, seq


def small_frames(setup, enc, rng, seq):
    """Short texts whose packet can end inside the header beat (clear build)."""
    out = []
    for tl in list(range(0, 40)) * 2:
        seq += 1
        out.append(good(setup, enc, rng, seq, text_len=tl))
    return out, seq


def write_harness(path, rng, enc, merge, line):
    setup = Setup(rng)
    w = Writer(path, setup, enc, merge, line)
    seq = 1000

    frames = []
    for _ in range(60):
        seq += 1
        frames.append(good(setup, enc, rng, seq))
    w.section("basic", 1, 1, 0, frames)

    frames, seq = error_frames(setup, enc, rng, seq)
    w.section("errors", 1, 1, 0, frames)

    frames, seq = short_udp_frames(setup, enc, rng, seq)
    w.section("short_udp", 1, 1, 0, frames)

    frames, seq = trunc_frames(setup, enc, rng, seq)
    w.section("truncation", 1, 1, 0, frames)

    # The same cuts back to back with every credit returned at once, where
    # the padding bound holds at the port
    frames, seq = trunc_frames(setup, enc, rng, seq)
    w.section("truncation_packed", 0, 0, 0, frames)

    frames, seq = pad_frames(setup, enc, rng, seq)
    w.section("padding", 1, 1, 0, frames)

    frames, seq = small_frames(setup, enc, rng, seq)
    w.section("small", 1, 0, 0, frames)

    frames, seq = spacing_frames(setup, enc, rng, seq)
    w.section("start_spacing", 0, 0, 0, frames)

    frames, seq = pair_frames(setup, enc, rng, seq)
    w.section("truncation_pairs", 0, 0, 0, frames)

    # Credit exhaustion: many packets, then many long packets, credits held back
    frames = []
    for _ in range(90):
        seq += 1
        frames.append(good(setup, enc, rng, seq, text_len=rng.choice([0, 10, 30])))
    w.section("packet_credits", 0, 2, 0, frames)
    frames = []
    for _ in range(8):
        seq += 1
        frames.append(good(setup, enc, rng, seq, text_len=1440))
    w.section("beat_credits", 0, 2, 0, frames)

    if merge:
        write_merge(w, setup, enc, rng, seq)
    else:
        # a frame to the block's unicast address is an unknown flow on line A
        seq += 1
        frames = [good(setup, enc, rng, seq, group=ip_int(LOCAL_IP), dport=LOCAL_PORT),
                  good(setup, enc, rng, seq + 1)]
        seq += 1
        w.section("unicast", 1, 1, 0, frames)

    # Back-to-back 128-byte frames
    frames = []
    for _ in range(240):
        seq += 1
        channel = rng.choice([c for c in range(CHANNELS) if c not in DISABLED_CHANNELS])
        tl = 128 - 42 - 16 - (16 if enc else 0)
        frames.append(build(setup, enc, channel, seq, text_len=tl, epoch=2))
    for f in frames:
        assert len(f.data) == 128
    w.section("throughput", 0, 0, 1, frames)
    w.close()
    return w.counts


def write_merge(w, setup, enc, rng, seq):
    def reply(channel, **kw):
        nonlocal seq
        seq += 1
        return good(setup, enc, rng, seq, channel=channel, group=ip_int(LOCAL_IP),
                    dport=LOCAL_PORT, **kw)

    # Recognition: replies on either MAC, feed frames on the reply MAC
    frames = []
    for i in range(40):
        choice = i % 5
        if choice == 0:
            f = reply(rng.randint(0, 28))
            f.src = 1
        elif choice == 1:
            f = reply(rng.randint(0, 28))
        elif choice == 2:
            seq += 1
            f = good(setup, enc, rng, seq)
            f.src = 1
        elif choice == 3:
            extra = {"chan_byte": 40} if i % 4 == 3 else {}
            f = reply(rng.choice([29, 31]) if i % 2 else 5, **extra)
            f.src = 1
        else:
            seq += 1
            f = good(setup, enc, rng, seq)
        frames.append(f)
    # Frames on the reply MAC that are not replies, each followed by a reply.
    # The feed frame matches a valid flow, so it would be taken as line B data
    # if the flow lookup saw it.
    def stray(**kw):
        nonlocal seq
        seq += 1
        f = good(setup, enc, rng, seq, **kw)
        f.src = 1
        return f

    local = ip_int(LOCAL_IP)
    strays = [
        stray(),
        stray(vlan=True),
        stray(group=local, dport=LOCAL_PORT + 1),
        stray(group=local, dport=LOCAL_PORT - 1, vlan=True),
        stray(group=local + 1, dport=LOCAL_PORT),
        stray(group=local, dport=setup.flows[5][2], channel=5),
        stray(flow=5, channel=5, chan_byte=40),
        stray(text_len=0, len_udp=20, len_ip=40),
        stray(text_len=100, bad_checksum=True),
        stray(text_len=100, proto=6),
        stray(text_len=40, cut=33),
        stray(text_len=40, cut=33, mac_error=True),
        stray(text_len=1440, extra_text=b"\x00"),
    ]
    for f in strays:
        frames.append(f)
        f = reply(rng.randint(0, 28))
        f.src = 1
        frames.append(f)
    # replies to the block's address on the line MAC, and near misses there
    seq += 1
    frames.append(good(setup, enc, rng, seq, group=local, dport=LOCAL_PORT + 1))
    frames.append(reply(rng.randint(0, 28)))
    seq += 1
    frames.append(good(setup, enc, rng, seq, group=local + 1, dport=LOCAL_PORT))
    # reply-port frames too short for the clear header, a reply and a stray
    f = reply(7, text_len=0, len_udp=16, len_ip=36)
    f.src = 1
    frames.append(f)
    frames.append(stray(text_len=0, len_udp=23, len_ip=43, vlan=True))
    # bad replies on the reply MAC: MAC error early and late, and truncation
    for extra in ({"mac_error": True, "text_len": 100},
                  {"mac_error": True, "text_len": 100, "cut": 40},
                  {"text_len": 100, "cut": 120}):
        f = reply(rng.randint(0, 28), **extra)
        f.src = 1
        frames.append(f)
        seq += 1
        f = good(setup, enc, rng, seq)
        f.src = 1
        frames.append(f)
    # one frame at a time, so that the output order is the list order
    at = 0
    for f in frames:
        f.at = at
        at += (len(f.data) + 15) // 16 + 8
    w.section("replies", 0, 0, 0, frames)

    # Merge order. Times are section cycles, far enough apart that the order
    # holds whatever the input register latency.
    def timed(f, src, at, gap=0):
        f.src, f.at, f.gap = src, at, gap
        return f

    order_frames = []
    r0 = timed(reply(3, text_len=46), 1, 0)
    b0 = timed(good(setup, enc, rng, seq + 1, text_len=46), 0, 3)
    b1 = timed(good(setup, enc, rng, seq + 2, text_len=46), 0, 0)
    r1 = timed(reply(4, text_len=46), 1, 0)
    r2 = timed(reply(5, text_len=46), 1, 60)
    b2 = timed(good(setup, enc, rng, seq + 3, text_len=46), 0, 100)
    r3 = timed(reply(6, text_len=46), 1, 200, 3)
    b3 = timed(good(setup, enc, rng, seq + 4, text_len=46), 0, 203)
    seq += 5
    order_frames = [r0, b0, b1, r1, r2, b2, r3, b3]
    w.section("merge_order", 0, 0, 0, order_frames, order=range(len(order_frames)))

    # Frames that end in their header beat, with a frame of the other port
    # waiting behind them. A line frame wins the boundary when both arrive
    # together, and a reply that arrives a cycle earlier goes first.
    frames = []
    at = 0
    for k in range(48):
        vlan = k % 2 == 1
        cut = rng.randint(58 + (4 if vlan else 0), 64)
        mac_error = k % 3 == 2
        tl = rng.choice([0, 1, 6, 40, 200])
        if k % 4 < 2:
            seq += 1
            first = timed(good(setup, enc, rng, seq, text_len=tl, vlan=vlan, cut=cut,
                               mac_error=mac_error), 0, at)
            second = timed(reply(rng.randint(0, 28), text_len=rng.choice([0, 1, 20])), 1, at)
        else:
            first = timed(reply(rng.randint(0, 28), text_len=tl, vlan=vlan, cut=cut,
                                mac_error=mac_error), 1, at)
            seq += 1
            second = timed(good(setup, enc, rng, seq, text_len=rng.choice([0, 1, 20])), 0,
                           at + 1)
        frames += [first, second]
        at += 40
    w.section("merge_spacing", 0, 0, 0, frames, order=range(len(frames)))


def main():
    outdir = sys.argv[1]
    os.makedirs(outdir, exist_ok=True)
    rng = random.Random(20260101)
    summary = []
    for name, enc, merge, line in (("enc_a", 1, 0, LINE_A), ("enc_b", 1, 1, LINE_B),
                                   ("clear_a", 0, 0, LINE_A), ("clear_b", 0, 1, LINE_B)):
        counts = write_harness(os.path.join(outdir, name + ".vec"), rng, enc, merge, line)
        summary.append("%s %s" % (name, " ".join("%d:%d" % kv for kv in sorted(counts.items()))))
    with open(os.path.join(outdir, "summary.txt"), "w") as f:
        f.write("\n".join(summary) + "\n")


if __name__ == "__main__":
    main()

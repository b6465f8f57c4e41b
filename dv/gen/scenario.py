import os
import random

import feed
from feed import AUTH_FAIL, GOOD, LERR, MAYBE, RX_DROP, Frame, KeyInfo, Packet


class Channel:
    """Publisher of one channel: sequence numbers, sessions and key epochs."""

    def __init__(self, scenario, ch, seq, keys, epoch, session=0):
        self.sc = scenario
        self.ch = ch
        self.seq = seq
        self.keys = keys            # epoch -> KeyInfo
        self.epoch = epoch
        self.session = session

    def packet(self, msgs):
        pkt = Packet(self.ch, self.seq, self.epoch, msgs, self.session)
        pkt.payload = self.sc.seal(pkt, self.keys[self.epoch])
        self.sc.expect[(self.ch, pkt.seq)] = pkt
        self.sc.replies[(self.ch, pkt.seq)] = self.sc.reply_frame(pkt)
        self.seq = (self.seq + 1) % (1 << 64)
        return pkt

    def restart(self, seq):
        self.seq = seq
        self.session += 1


class Scenario:
    def __init__(self, name, seed):
        self.name = name
        self.rng = random.Random(seed)
        self.knobs = {}
        self.host = []
        self.keys = []
        self.frames = {'a': [], 'b': [], 'r': []}   # 'r': frames on the reply port at set times
        self.replies = {}
        self.reply_variants = {}
        self.expect = {}
        self.server = {}
        self.counters = []
        self.next_id = 1
        self.regs = dict(feed.REG_RESET)
        self.vlan = {'a': None, 'b': None}
        self.clear = False
        self.knob('winner_tol', 12)
        self.knob('loss_check', 1)
        self.knob('sink_ready_pct', 100)
        self.knob('tx_ready_pct', 100)
        self.knob('mac_rate_a', feed.rate_eighths(25))
        self.knob('mac_rate_b', feed.rate_eighths(25))
        self.knob('mac_rate_r', feed.rate_eighths(25))
        self.knob('server_delay', 400)
        self.knob('drain_idle', 3000)
        self.knob('max_cycles', 200000)
        self.knob('expect_no_overflow', 1)
        self.knob('time_start', 1 << 36)

    # KNOBS AND HOST COMMANDS
    def knob(self, name, value):
        self.knobs[name] = value

    def at(self, cycle, *cmd):
        self.host.append((cycle, ' '.join(str(c) for c in cmd)))

    def write(self, cycle, reg, value):
        addr = feed.REG[reg] if isinstance(reg, str) else reg
        if isinstance(reg, str):
            self.regs[reg] = value
        self.at(cycle, 'W', '%x' % addr, '%x' % value)

    def read(self, cycle, reg, value, mask=0xFFFFFFFF):
        addr = feed.REG[reg] if isinstance(reg, str) else reg
        self.at(cycle, 'R', '%x' % addr, '%x' % value, '%x' % mask)

    def counter(self, addr, op, value, width=32):
        self.counters.append((addr, op, value, width))

    def chan_counter(self, ch, name, op, value):
        self.counter(feed.chan_reg(ch, feed.CHAN_CNT[name]), op, value, 48)

    def line_counter(self, line, name, op, value):
        self.counter(feed.line_err_reg(line, LERR[name]), op, value, 32)

    def global_counter(self, name, op, value):
        self.counter(feed.global_reg(feed.GLOBAL_CNT[name]), op, value, 48)

    # KEYS
    def new_key(self, epoch, aes256=False):
        key = bytes(self.rng.getrandbits(8) for _ in range(32 if aes256 else 16))
        salt = bytes(self.rng.getrandbits(8) for _ in range(4))
        return KeyInfo(key, salt, epoch)

    def key_index(self, ch, slot, info):
        self.keys.append((ch, slot, info))
        return len(self.keys) - 1

    def load_key(self, cycle, ch, slot, info, refused=False):
        idx = self.key_index(ch, slot, info)
        self.at(cycle, 'KEYREF' if refused else 'KEY', idx)

    # PAYLOADS of the build under test
    def seal(self, pkt, keyinfo, count=None, plaintext=None):
        if self.clear:
            return feed.seal_clear(pkt, count, plaintext)
        return feed.seal(pkt, keyinfo, count, plaintext=plaintext)

    def overhead(self):
        """Frame bytes around the text, without a VLAN tag."""
        return 58 if self.clear else 74

    # CONFIGURATION
    def configure(self, channels, keys, timers=None, enable=None,
                  req_vlan=0, irq_enable=0, cycle=0):
        local_hi, local_lo = feed.mac_words(feed.LOCAL_MAC)
        server_hi, server_lo = feed.mac_words(feed.SERVER_MAC)
        self.write(cycle, 'LOCAL_MAC_HI', local_hi)
        self.write(cycle, 'LOCAL_MAC_LO', local_lo)
        self.write(cycle, 'LOCAL_IP', feed.ip_word(feed.LOCAL_IP))
        self.write(cycle, 'LOCAL_PORT', feed.LOCAL_PORT)
        self.write(cycle, 'SERVER_MAC_HI', server_hi)
        self.write(cycle, 'SERVER_MAC_LO', server_lo)
        self.write(cycle, 'SERVER_IP', feed.ip_word(feed.SERVER_IP))
        self.write(cycle, 'SERVER_PORT', feed.SERVER_PORT)
        self.write(cycle, 'REQ_VLAN', req_vlan)
        for name, value in (timers or {}).items():
            self.write(cycle, name, value)
        for i, ch in enumerate(channels):
            for j, line in enumerate('ab'):
                group, port, chan = feed.flow_regs(2 * i + j)
                self.write(cycle, group, feed.ip_word(feed.group_ip(line, ch)))
                self.write(cycle, port, feed.group_port(line, ch))
                self.write(cycle, chan, (1 << 31) | ch)
        # the clear build has no key registers
        for ch, slot, info in ([] if self.clear else keys):
            self.load_key(cycle, ch, slot, info)
        mask = 0
        for ch in (channels if enable is None else enable):
            mask |= 1 << ch
        self.write(cycle, 'CHAN_ENABLE', mask)
        self.write(cycle, 'IRQ_ENABLE', irq_enable)
        for name in ('WINDOW', 'STALE_DIST', 'PEER_WAIT', 'RETRY_INTERVAL',
                     'RETRY_LIMIT', 'REQ_PACING', 'HOLDOFF', 'STALE_TIMEOUT',
                     'REPLY_TIMEOUT'):
            self.knob(name.lower(), self.regs[name])
        self.knob('req_vlan', req_vlan)
        self.knob('local_mac_hi', local_hi)
        self.knob('local_mac_lo', local_lo)
        self.knob('local_ip', feed.ip_word(feed.LOCAL_IP))
        self.knob('local_port', feed.LOCAL_PORT)
        self.knob('server_mac_hi', server_hi)
        self.knob('server_mac_lo', server_lo)
        self.knob('server_ip', feed.ip_word(feed.SERVER_IP))
        self.knob('server_port', feed.SERVER_PORT)

    def go(self):
        self.at(0, 'GO')

    # FRAMES
    def reply_frame(self, pkt, payload=None):
        data = feed.build_frame(payload or pkt.payload, feed.LOCAL_IP,
                                feed.LOCAL_PORT, dst_mac=feed.LOCAL_MAC,
                                src_ip=feed.SERVER_IP, sport=feed.SERVER_PORT)
        return Frame(data, pkt.ch, pkt.seq, pkt.session, GOOD)

    def corrupt_reply(self, ch, seq, where='tag'):
        fr = self.replies[(ch, seq)]
        data = bytearray(fr.data)
        pos = len(data) - 1 - self.rng.randrange(16) if where == 'tag' else 60
        data[pos] ^= 1 << self.rng.randrange(8)
        fr.data = bytes(data)
        fr.cls = AUTH_FAIL

    def emit(self, line, pkt, t, impair=None, vlan=None, pad=0, cls=None):
        """Send one copy of pkt on a line, with an optional impairment."""
        if impair == 'lose':
            return None
        if vlan is None:
            vlan = self.vlan[line]
        payload = bytearray(pkt.payload)
        fr = Frame(b'', pkt.ch, pkt.seq, pkt.session, GOOD, -1, int(t))
        tag = 0 if self.clear else feed.TAG
        text_len = len(payload) - 16 - tag
        assert not (self.clear and impair in ('tag', 'ct', 'aad')), impair
        if self.clear and impair == 'trunc' and text_len == 0:
            # a clear heartbeat ends with its header, so nothing can be cut
            impair = None
        if impair == 'tag':
            payload[-1 - self.rng.randrange(16)] ^= 1 << self.rng.randrange(8)
            fr.cls = AUTH_FAIL
        elif impair == 'ct':
            if text_len:
                payload[16 + self.rng.randrange(text_len)] ^= 1 << self.rng.randrange(8)
            else:
                payload[-1] ^= 0x80
            fr.cls = AUTH_FAIL
        elif impair == 'aad':
            payload[3] ^= 0x5A       # reserved byte: ignored, yet authenticated
            fr.cls = AUTH_FAIL
        data = feed.build_frame(bytes(payload), feed.group_ip(line, pkt.ch),
                                feed.group_port(line, pkt.ch), vlan=vlan,
                                df=self.rng.random() < 0.5, pad=pad)
        hdr_end = 58 + (4 if vlan is not None else 0)
        if impair == 'trunc':
            cut = self.rng.randrange(hdr_end, len(data) - pad)
            fr.pad_budget = feed.missing_blocks(text_len, vlan is not None, cut, tag)
            data = data[:cut]
            fr.cls, fr.lerr = AUTH_FAIL, LERR['TRUNCATED']
        elif impair == 'runt':
            data = data[:self.rng.randrange(20, hdr_end)]
            fr.cls, fr.lerr = RX_DROP, LERR['RUNT']
        elif impair == 'runt_macerr':
            data = data[:self.rng.randrange(20, hdr_end)]
            fr.tuser = 1
            fr.cls, fr.lerr = RX_DROP, LERR['MAC_ERROR']
        elif impair == 'macerr':
            fr.tuser = 1
            fr.cls, fr.lerr = AUTH_FAIL, LERR['MAC_ERROR']
        elif impair in RX_MUTATIONS:
            data, fr.lerr = RX_MUTATIONS[impair](data, vlan is not None)
            fr.cls = RX_DROP
        if cls is not None:
            fr.cls = cls
            if cls == MAYBE:
                fr.lerr = LERR['KEY_MISS']
        fr.data = data
        self.add_frame(line, fr)
        return fr

    def add_frame(self, line, fr):
        fr.fid = self.next_id
        self.next_id += 1
        self.frames[line].append(fr)

    def server_mode(self, ch, mode, param=0):
        self.server[ch] = (mode, param)

    # OUTPUT
    def save(self, outdir):
        os.makedirs(outdir, exist_ok=True)
        for line in 'abr':
            frames = sorted(self.frames[line], key=lambda f: f.not_before)
            feed.write_frames(os.path.join(outdir, 'frames_%s.txt' % line), frames)
        replies = []
        for key in sorted(self.replies):
            fr = self.replies[key]
            fr.fid = self.next_id
            self.next_id += 1
            replies.append(fr)
        feed.write_frames(os.path.join(outdir, 'replies.txt'), replies)
        with open(os.path.join(outdir, 'keys.txt'), 'w') as f:
            for ch, slot, info in self.keys:
                f.write('K %d %d %d %d %s %s\n' % (
                    ch, slot, info.epoch, int(info.aes256), info.salt.hex(),
                    info.key.ljust(32, b'\x00').hex()))
            f.write('E\n')
        with open(os.path.join(outdir, 'expect.txt'), 'w') as f:
            for (ch, seq), pkt in sorted(self.expect.items()):
                f.write('P %d %x %d %d\n' % (ch, seq, pkt.session, len(pkt.msgs)))
                for msg in pkt.msgs:
                    f.write('M %d\n' % len(msg))
                    for b in feed.beats(msg):
                        f.write('%032x\n' % b)
            f.write('E\n')
        with open(os.path.join(outdir, 'scenario.txt'), 'w') as f:
            f.write('test %s\n' % self.name)
            for name, value in self.knobs.items():
                f.write('set %s %d\n' % (name, value))
            for ch, (mode, param) in sorted(self.server.items()):
                f.write('server %d %d %d\n' % (ch, mode, param))
            for addr, op, value, width in self.counters:
                f.write('cnt %x %s %d %d\n' % (addr, op, value, width))
            for cycle, cmd in sorted(self.host, key=lambda h: h[0]):
                f.write('at %d %s\n' % (cycle, cmd))
            f.write('at 0 END\n')


# RECEIVE CHECK MUTATIONS, each returning the frame and the counter it hits
def _ip_off(vlan):
    return 14 + (4 if vlan else 0)


def _mut_checksum(data, vlan):
    off = _ip_off(vlan) + 10
    data = bytearray(data)
    data[off] ^= 0x21
    return bytes(data), LERR['CHECKSUM']


def _mut_ethertype(data, vlan):
    off = _ip_off(vlan) - 2
    data = bytearray(data)
    data[off:off + 2] = b'\x86\xdd'
    return bytes(data), LERR['IP_FORMAT']


def _mut_protocol(data, vlan):
    off = _ip_off(vlan)
    data = bytearray(data)
    data[off + 9] = 6
    return feed.fix_ip_checksum(bytes(data), vlan), LERR['IP_FORMAT']


def _mut_fragment(data, vlan):
    off = _ip_off(vlan)
    data = bytearray(data)
    data[off + 6] = 0x20            # MF
    return feed.fix_ip_checksum(bytes(data), vlan), LERR['IP_FORMAT']


def _mut_total_length(data, vlan):
    off = _ip_off(vlan)
    data = bytearray(data)
    total = int.from_bytes(data[off + 2:off + 4], 'big') + 4
    data[off + 2:off + 4] = total.to_bytes(2, 'big')
    return feed.fix_ip_checksum(bytes(data), vlan), LERR['IP_FORMAT']


def _mut_no_flow(data, vlan):
    off = _ip_off(vlan)
    data = bytearray(data)
    data[off + 19] ^= 0x40          # another group
    return feed.fix_ip_checksum(bytes(data), vlan), LERR['NO_FLOW']


def _mut_channel(data, vlan):
    off = _ip_off(vlan) + 28 + 1
    data = bytearray(data)
    data[off] ^= 0x01               # channel byte unequal to the flow's
    return bytes(data), LERR['NO_FLOW']


def _mut_version(data, vlan):
    # the version of the other build
    off = _ip_off(vlan) + 28
    data = bytearray(data)
    data[off] ^= 0x03
    return bytes(data), LERR['VERSION']


def _mut_udp_length(data, vlan):
    # bit 15 of the UDP length, so it no longer agrees with the total length
    off = _ip_off(vlan) + 24
    data = bytearray(data)
    data[off] ^= 0x80
    return bytes(data), LERR['IP_FORMAT']


def _mut_udp_ip_length(data, vlan):
    # bit 15 of both lengths, which still agree but announce too long a text
    off = _ip_off(vlan)
    data = bytearray(data)
    data[off + 2] ^= 0x80
    data[off + 24] ^= 0x80
    return feed.fix_ip_checksum(bytes(data), vlan), LERR['TOO_LONG']


RX_MUTATIONS = {
    'checksum': _mut_checksum,
    'ethertype': _mut_ethertype,
    'protocol': _mut_protocol,
    'fragment': _mut_fragment,
    'total_length': _mut_total_length,
    'no_flow': _mut_no_flow,
    'channel': _mut_channel,
    'version': _mut_version,
    'udp_length': _mut_udp_length,
    'udp_ip_length': _mut_udp_ip_length,
}

from dataclasses import dataclass

from cryptography.hazmat.primitives.ciphers.aead import AESGCM
from scapy.layers.inet import IP, UDP
from scapy.layers.l2 import Dot1Q, Ether
from scapy.packet import Raw

# WIRE CONSTANTS
HDR_VERSION = 0x01
HDR_VERSION_CLEAR = 0x02
MAX_TEXT = 1440
MAX_MSG = 1438
TAG = 16
WIRE_OVERHEAD = 20          # preamble and inter-frame gap, bytes
CYCLE_NS = 3.0

# FRAME CLASSES, as the testbench reads them
GOOD = 0
AUTH_FAIL = 1
MAYBE = 2
RX_DROP = 3

# Per-line error counter indices
LERR = {
    'RUNT': 0, 'CHECKSUM': 1, 'IP_FORMAT': 2, 'NO_FLOW': 3, 'DISABLED': 4,
    'VERSION': 5, 'TOO_LONG': 6, 'TRUNCATED': 7, 'MAC_ERROR': 8,
    'KEY_MISS': 9, 'FRAMING': 10, 'STALE': 11, 'LATE_REPLY': 12, 'RESET': 13,
    'NOT_REPLY': 14,
}
CHAN_CNT = {
    'WIN_A': 0, 'WIN_B': 1, 'WIN_R': 2, 'AUTH_FAIL': 3, 'DUPLICATE': 4,
    'GAP_OPEN': 5, 'FILL_PEER': 6, 'FILL_RETX': 7, 'LOST': 8,
}
GLOBAL_CNT = {
    'REQ_SENT': 0, 'REPLY_MATCHED': 1, 'REPLY_PARTIAL': 2,
    'REPLY_UNMATCHED': 3, 'GAP_FULL': 4, 'SLOTS_FULL': 5, 'REORDER_FULL': 6,
}
LINE_INDEX = {'a': 0, 'b': 1, 'r': 2}

# REGISTER MAP
REG = {
    'ID': 0x0000, 'IRQ_STATUS': 0x000C, 'IRQ_ENABLE': 0x0010,
    'CHAN_ENABLE': 0x0014, 'CHAN_FLUSH': 0x0018, 'LOST_STATUS': 0x001C,
    'STALE_A': 0x0020, 'STALE_B': 0x0024, 'WINDOW': 0x0040,
    'STALE_DIST': 0x0044, 'PEER_WAIT': 0x0048, 'RETRY_INTERVAL': 0x004C,
    'RETRY_LIMIT': 0x0050, 'REQ_PACING': 0x0054, 'REPLY_TIMEOUT': 0x0058,
    'STALE_TIMEOUT': 0x005C, 'GRACE': 0x0060, 'HOLDOFF': 0x0064,
    'LOW_WATER': 0x0068, 'LOCAL_MAC_HI': 0x0080, 'LOCAL_MAC_LO': 0x0084,
    'LOCAL_IP': 0x0088, 'LOCAL_PORT': 0x008C, 'SERVER_MAC_HI': 0x0090,
    'SERVER_MAC_LO': 0x0094, 'SERVER_IP': 0x0098, 'SERVER_PORT': 0x009C,
    'REQ_VLAN': 0x00A0, 'KEY_SALT': 0x0120, 'KEY_CTRL': 0x0124,
    'KEY_CMD': 0x0128, 'KEY_STATUS': 0x012C,
}
REG_RESET = {
    'ID': 0x42464801, 'IRQ_STATUS': 0, 'IRQ_ENABLE': 0, 'CHAN_ENABLE': 0,
    'LOST_STATUS': 0, 'STALE_A': 0, 'STALE_B': 0, 'WINDOW': 4096,
    'STALE_DIST': 4096, 'PEER_WAIT': 1000, 'RETRY_INTERVAL': 4000,
    'RETRY_LIMIT': 3, 'REQ_PACING': 100, 'REPLY_TIMEOUT': 20000,
    'STALE_TIMEOUT': 1000000, 'GRACE': 100000, 'HOLDOFF': 1000,
    'LOW_WATER': 64, 'LOCAL_MAC_HI': 0, 'LOCAL_MAC_LO': 0, 'LOCAL_IP': 0,
    'LOCAL_PORT': 0, 'SERVER_MAC_HI': 0, 'SERVER_MAC_LO': 0, 'SERVER_IP': 0,
    'SERVER_PORT': 0, 'REQ_VLAN': 0, 'KEY_CTRL': 0, 'KEY_STATUS': 0,
}


def key_word(k):
    return 0x0100 + 4 * k


def key_slot_reg(c):
    return 0x0140 + 4 * c


def flow_regs(e):
    return 0x0200 + 16 * e, 0x0204 + 16 * e, 0x0208 + 16 * e


def line_err_reg(line, k):
    return 0x0800 + 0x80 * LINE_INDEX[line] + 4 * k


def global_reg(k):
    return 0x0A00 + 8 * k


def chan_reg(c, k):
    return 0x1000 + 0x80 * c + 8 * k


# ENDPOINTS
PUB_MAC = '02:50:55:42:00:01'
LOCAL_MAC = '02:00:5e:10:00:01'
SERVER_MAC = '02:00:5e:20:00:02'
PUB_IP = '10.20.0.5'
LOCAL_IP = '10.1.0.1'
LOCAL_PORT = 40010
SERVER_IP = '10.1.0.2'
SERVER_PORT = 40020


def ip_word(text):
    a, b, c, d = (int(x) for x in text.split('.'))
    return (a << 24) | (b << 16) | (c << 8) | d


def mac_words(text):
    raw = bytes(int(x, 16) for x in text.split(':'))
    return (raw[0] << 8) | raw[1], int.from_bytes(raw[2:], 'big')


def group_ip(line, ch):
    return '239.%d.7.%d' % (1 if line == 'a' else 2, ch)


def group_port(line, ch):
    return (30000 if line == 'a' else 31000) + ch


def mcast_mac(ip):
    o = [int(x) for x in ip.split('.')]
    return '01:00:5e:%02x:%02x:%02x' % (o[1] & 0x7F, o[2], o[3])


# PACKETS
@dataclass
class KeyInfo:
    key: bytes
    salt: bytes
    epoch: int

    @property
    def aes256(self):
        return len(self.key) == 32


@dataclass
class Packet:
    ch: int
    seq: int
    epoch: int
    msgs: list
    session: int
    payload: bytes = b''       # UDP payload: clear header, text, tag

    def plaintext(self):
        return b''.join(len(m).to_bytes(2, 'big') + m for m in self.msgs)


def clear_header(ch, epoch, count, seq, version=HDR_VERSION):
    return (bytes([version, ch, epoch, 0]) + count.to_bytes(2, 'big') +
            b'\x00\x00' + (seq % (1 << 64)).to_bytes(8, 'big'))


def seal(pkt, keyinfo, count=None, version=HDR_VERSION, plaintext=None):
    text = pkt.plaintext() if plaintext is None else plaintext
    hdr = clear_header(pkt.ch, pkt.epoch,
                       len(pkt.msgs) if count is None else count,
                       pkt.seq, version)
    nonce = keyinfo.salt + (pkt.seq % (1 << 64)).to_bytes(8, 'big')
    return hdr + AESGCM(keyinfo.key).encrypt(nonce, text, hdr)


def seal_clear(pkt, count=None, plaintext=None):
    """UDP payload of the clear build: the header and the plaintext, no tag."""
    hdr = clear_header(pkt.ch, pkt.epoch,
                       len(pkt.msgs) if count is None else count,
                       pkt.seq, HDR_VERSION_CLEAR)
    return hdr + (pkt.plaintext() if plaintext is None else plaintext)


def build_frame(payload, dst_ip, dport, vlan=None, df=True, pad=0,
                dst_mac=None, src_ip=PUB_IP, sport=5000):
    # The layers are chained in place, because the / operator copies every
    # layer and took most of the generation time of the long random runs.
    eth = Ether(dst=dst_mac or mcast_mac(dst_ip), src=PUB_MAC)
    top = eth
    if vlan is not None:
        top = Dot1Q(vlan=vlan & 0xFFF, prio=(vlan >> 13) & 7)
        eth.add_payload(top)
    ip = IP(src=src_ip, dst=dst_ip, ttl=32, flags='DF' if df else 0)
    udp = UDP(sport=sport, dport=dport)
    top.add_payload(ip)
    ip.add_payload(udp)
    udp.add_payload(Raw(payload))
    return bytes(eth) + bytes(pad)


def random_msgs(rng, text_len, max_len=MAX_MSG, max_msgs=None):
    """Split text_len bytes into length-prefixed messages."""
    if text_len == 0:
        return []
    low = -(-text_len // (2 + max_len))
    high = text_len // 3
    if max_msgs is not None:
        high = min(high, max_msgs)
    assert low <= high, (text_len, max_len, max_msgs)
    count = rng.randint(low, high)
    body = text_len - 2 * count
    lens = [1] * count
    spare = body - count
    while spare:
        i = rng.randrange(count)
        room = min(max_len - lens[i], spare)
        if room:
            step = rng.randint(1, room)
            lens[i] += step
            spare -= step
    return [bytes(rng.getrandbits(8) for _ in range(n)) for n in lens]


def ipv4_checksum(header):
    total = 0
    for i in range(0, len(header), 2):
        total += (header[i] << 8) | header[i + 1]
    while total >> 16:
        total = (total & 0xFFFF) + (total >> 16)
    return (~total) & 0xFFFF


def fix_ip_checksum(frame, vlan):
    off = 14 + (4 if vlan else 0)
    hdr = bytearray(frame[off:off + 20])
    hdr[10:12] = b'\x00\x00'
    hdr[10:12] = ipv4_checksum(bytes(hdr)).to_bytes(2, 'big')
    return frame[:off] + bytes(hdr) + frame[off + 20:]


# FRAMES AS THE TESTBENCH READS THEM
@dataclass
class Frame:
    data: bytes
    ch: int = 99
    seq: int = 0
    session: int = 0
    cls: int = GOOD
    lerr: int = -1
    not_before: int = 0
    tuser: int = 0
    pad_budget: int = 0
    fid: int = 0


def missing_blocks(text_len, vlan, got_bytes, tag=TAG):
    """GCM blocks (text and tag) not complete in a frame cut to got_bytes."""
    start = 58 + (4 if vlan else 0)
    have = max(0, got_bytes - start)
    blocks = [min(16 * j + 16, text_len) for j in range(-(-text_len // 16))]
    if tag:
        blocks.append(text_len + tag)
    return sum(1 for end in blocks if have < end)


def beats(data):
    out = []
    for i in range(0, len(data), 16):
        chunk = data[i:i + 16]
        out.append(int.from_bytes(chunk, 'little'))
    return out


def write_frames(path, frames):
    with open(path, 'w') as f:
        for fr in frames:
            f.write('F %d %d %x %d %d %d %d %d %d %d\n' % (
                fr.fid, fr.ch, fr.seq % (1 << 64), fr.session, fr.cls,
                fr.lerr, fr.not_before, len(fr.data), fr.tuser,
                fr.pad_budget))
            for b in beats(fr.data):
                f.write('%032x\n' % b)
        f.write('E\n')


def line_cycles(nbytes, gbps):
    return (nbytes + WIRE_OVERHEAD) * 8 / gbps / CYCLE_NS


def rate_eighths(gbps):
    """Wire rate in eighths of a byte per clock cycle."""
    return round(gbps * CYCLE_NS)

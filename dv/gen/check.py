#!/usr/bin/env python3
import os
import sys

sys.dont_write_bytecode = True

from cryptography.exceptions import InvalidTag  # noqa: E402
from cryptography.hazmat.primitives.ciphers.aead import AESGCM  # noqa: E402

import feed  # noqa: E402


def read_frames(path):
    frames = []
    with open(path) as f:
        words = f.read().split()
    i = 0
    while words[i] != 'E':
        assert words[i] == 'F', words[i]
        fid, ch, seq, sess, cls, lerr, nb, nbytes, tuser, pad = (
            int(w, 16 if k == 2 else 10) for k, w in enumerate(words[i + 1:i + 11]))
        i += 11
        data = b''
        for _ in range((nbytes + 15) // 16):
            data += int(words[i], 16).to_bytes(16, 'little')
            i += 1
        frames.append(dict(id=fid, ch=ch, seq=seq, cls=cls, lerr=lerr, tuser=tuser,
                           data=data[:nbytes]))
    return frames


def read_keys(path):
    keys = {}
    with open(path) as f:
        for line in f:
            w = line.split()
            if w[0] != 'K':
                break
            ch, slot, epoch, aes256 = (int(x) for x in w[1:5])
            key = bytes.fromhex(w[6])[:32 if aes256 else 16]
            keys.setdefault((ch, epoch), []).append((key, bytes.fromhex(w[5])))
    return keys


def read_expect(path):
    out = {}
    with open(path) as f:
        words = f.read().split()
    i = 0
    while words[i] != 'E':
        ch, sess, nmsg = int(words[i + 1]), int(words[i + 3]), int(words[i + 4])
        seq = int(words[i + 2], 16)
        i += 5
        msgs = []
        for _ in range(nmsg):
            n = int(words[i + 1])
            i += 2
            body = b''
            for _ in range((n + 15) // 16):
                body += int(words[i], 16).to_bytes(16, 'little')
                i += 1
            msgs.append(body[:n])
        out[(ch, seq)] = msgs
    return out


def parse(data):
    """Returns (clear header, text, tag) of a feed frame, or raises."""
    off = 12
    if data[off:off + 2] == b'\x81\x00':
        off += 4
    assert data[off:off + 2] == b'\x08\x00', 'EtherType'
    ip = data[off + 2:off + 22]
    assert ip[0] == 0x45 and ip[9] == 17, 'IPv4 version, IHL or protocol'
    assert int.from_bytes(ip[6:8], 'big') & 0x3FFF == 0, 'fragment'
    assert feed.ipv4_checksum(ip) == 0, 'IPv4 checksum'
    udp = data[off + 22:off + 30]
    udp_len = int.from_bytes(udp[4:6], 'big')
    assert int.from_bytes(ip[2:4], 'big') == udp_len + 20, 'total length'
    payload = data[off + 30:off + 22 + udp_len]
    assert len(payload) == udp_len - 8, 'frame ends early'
    if payload[0] == feed.HDR_VERSION_CLEAR:
        return payload[:16], payload[16:], b''
    return payload[:16], payload[16:-16], payload[-16:]


def framing_prefix(plain, count):
    """Messages that lie within both the text and the count, and whether the
    framing is broken."""
    msgs = []
    pos = 0
    while len(msgs) < count and pos + 2 <= len(plain):
        n = int.from_bytes(plain[pos:pos + 2], 'big')
        if n == 0 or n > feed.MAX_MSG or pos + 2 + n > len(plain):
            break
        msgs.append(plain[pos + 2:pos + 2 + n])
        pos += 2 + n
    return msgs, len(msgs) != count or pos != len(plain)


def check_folder(folder):
    keys = read_keys(os.path.join(folder, 'keys.txt'))
    expect = read_expect(os.path.join(folder, 'expect.txt'))
    faults = 0
    counted = 0
    for name in ('frames_a.txt', 'frames_b.txt', 'frames_r.txt', 'replies.txt'):
        for fr in read_frames(os.path.join(folder, name)):
            if fr['cls'] not in (feed.GOOD, feed.AUTH_FAIL) or fr['tuser']:
                continue
            if fr['lerr'] == feed.LERR['TRUNCATED']:
                continue
            hdr, text, tag = parse(fr['data'])
            ch, epoch, seq = hdr[1], hdr[2], int.from_bytes(hdr[8:16], 'big')
            # a failing frame must fail under the first key loaded for its epoch
            candidates = keys.get((ch, epoch), [])
            if fr['cls'] != feed.GOOD:
                candidates = candidates[:1]
            good = None
            if hdr[0] == feed.HDR_VERSION_CLEAR:
                candidates = []
                good = text
            for key, salt in candidates:
                try:
                    good = AESGCM(key).decrypt(salt + hdr[8:16], text + tag, hdr)
                    break
                except InvalidTag:
                    pass
            if fr['cls'] == feed.GOOD:
                msgs = expect.get((ch, seq))
                if good is None or msgs is None:
                    print('frame %d (%s): good frame does not verify' % (fr['id'], name))
                    faults += 1
                    continue
                count = int.from_bytes(hdr[4:6], 'big')
                if fr['lerr'] == feed.LERR['FRAMING']:
                    prefix, broken = framing_prefix(good, count)
                    if prefix != msgs or not broken:
                        print('frame %d (%s): broken framing differs from expect.txt' %
                              (fr['id'], name))
                        faults += 1
                elif (b''.join(len(m).to_bytes(2, 'big') + m for m in msgs) != good or
                      count != len(msgs)):
                    print('frame %d (%s): plaintext differs from expect.txt' % (fr['id'], name))
                    faults += 1
            elif good is not None and fr['lerr'] != feed.LERR['KEY_MISS']:
                print('frame %d (%s): failing frame verifies' % (fr['id'], name))
                faults += 1
            counted += 1
    print('checked %d frames in %s, %d faults' % (counted, folder, faults))
    return faults


if __name__ == '__main__':
    sys.exit(1 if any(check_folder(d) for d in sys.argv[1:]) else 0)

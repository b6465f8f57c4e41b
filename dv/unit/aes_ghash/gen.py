#!/usr/bin/env python3
import os
import random
import sys

from cryptography.hazmat.primitives.ciphers import Cipher, algorithms, modes
from cryptography.hazmat.primitives.ciphers.aead import AESGCM

MAX_TEXT = 1440
SEED = 20250101

R_POLY = 0xE1 << 120


def gf_mult(x, y):
    """GCM multiply of two 128-bit blocks given as big-endian integers."""
    z = 0
    v = y
    for i in range(128):
        if (x >> (127 - i)) & 1:
            z ^= v
        v = (v >> 1) ^ (R_POLY if v & 1 else 0)
    return z


def ecb(key, block):
    enc = Cipher(algorithms.AES(key), modes.ECB()).encryptor()
    return enc.update(block) + enc.finalize()


def to_int(data):
    return int.from_bytes(data, "big")


def ghash(h, blocks):
    y = 0
    for b in blocks:
        y = gf_mult(y ^ b, h)
    return y


class Key:
    def __init__(self, index, aes256, raw, salt):
        self.index = index
        self.aes256 = aes256
        self.raw = raw
        self.salt = salt
        h = to_int(ecb(raw, bytes(16)))
        self.powers = [h]
        for _ in range(3):
            self.powers.append(gf_mult(self.powers[-1], h))

    def field(self):
        return self.raw.ljust(32, b"\0").hex()


def header(channel, epoch, count, seq):
    return bytes([0x01, channel, epoch, 0]) + count.to_bytes(2, "big") + bytes(2) + seq.to_bytes(8, "big")


def self_check(key, rng):
    """Our GHASH model against AESGCM, so the H powers are trusted."""
    for length in (0, 1, 16, 17, 100):
        seq = rng.getrandbits(64)
        aad = header(1, 2, 3, seq)
        pt = rng.randbytes(length)
        sealed = AESGCM(key.raw).encrypt(key.salt + seq.to_bytes(8, "big"), pt, aad)
        ct, tag = sealed[:-16], sealed[-16:]
        blocks = [to_int(aad)]
        for i in range(0, len(ct), 16):
            blocks.append(to_int(ct[i:i + 16].ljust(16, b"\0")))
        blocks.append((128 << 64) | (8 * length))
        j0 = key.salt + seq.to_bytes(8, "big") + (1).to_bytes(4, "big")
        model = ghash(key.powers[0], blocks) ^ to_int(ecb(key.raw, j0))
        assert model == to_int(tag), "GHASH model disagrees with AESGCM"


def main():
    outdir = sys.argv[1]
    os.makedirs(outdir, exist_ok=True)
    rng = random.Random(SEED)

    keys = []
    for index in range(8):
        aes256 = index % 2 == 1
        keys.append(Key(index, aes256, rng.randbytes(32 if aes256 else 16), rng.randbytes(4)))
    miss_key = Key(len(keys), False, bytes(16), bytes(4))
    for key in keys[:2]:
        self_check(key, rng)

    packets = []

    def packet(key, length, gap=0, corrupt=None, measure=0, lead=0, abort=-1):
        seq = rng.getrandbits(64)
        channel = rng.randrange(32)
        epoch = rng.randrange(256)
        aad = bytearray(header(channel, epoch, rng.randrange(1 << 16), seq))
        pt = rng.randbytes(length)
        hit = corrupt not in ("miss", "forged")
        sealed = AESGCM(key.raw).encrypt(key.salt + seq.to_bytes(8, "big"), pt, bytes(aad))
        ct, tag = bytearray(sealed[:-16]), bytearray(sealed[-16:])
        bad = 0
        if corrupt == "tag":
            tag[rng.randrange(16)] ^= 1 << rng.randrange(8)
        elif corrupt == "text":
            ct[rng.randrange(length)] ^= 1 << rng.randrange(8)
        elif corrupt == "aad":
            aad[rng.randrange(16)] ^= 1 << rng.randrange(8)
        elif corrupt == "bad":
            bad = 1
        # The design decrypts with what the key source gives: on a miss that
        # is the all-zero AES-128 key and salt.
        used = key if hit else miss_key
        nonce = used.salt + seq.to_bytes(8, "big")
        blocks = []
        for k in range(0, length, 16):
            chunk = bytes(ct[k:k + 16])
            stream = ecb(used.raw, nonce + (k // 16 + 2).to_bytes(4, "big"))
            plain = bytes(a ^ b for a, b in zip(chunk, stream))
            blocks.append((chunk.ljust(16, b"\0").hex(), plain.ljust(16, b"\0").hex()))
        ekj0 = ecb(used.raw, nonce + (1).to_bytes(4, "big"))
        if corrupt == "forged":
            # The key store answers a miss with all-zero material, H = 0
            # included, under which GHASH is 0 and E_K(J0) alone is the tag.
            tag = bytearray(ekj0)
        packets.append({
            "key": key.index if hit else miss_key.index,
            "hit": int(hit),
            "seq": seq,
            "length": length,
            "bad": bad,
            "expect": int(corrupt is None),
            "gap": gap,
            "lead": lead,
            "measure": measure,
            "abort": abort,
            "aad": bytes(aad).hex(),
            "tag": bytes(tag).hex(),
            "ekj0": ekj0.hex(),
            "blocks": blocks,
        })

    # Every length, key sizes alternating, back to back
    for length in range(MAX_TEXT + 1):
        packet(keys[length % len(keys)], length)
    # The other key size for the short and long ends
    for length in list(range(48)) + list(range(MAX_TEXT - 47, MAX_TEXT + 1)):
        packet(keys[(length + 1) % len(keys)], length)
    # Heartbeats back to back under changing keys
    for i in range(40):
        packet(keys[rng.randrange(len(keys))], 0)
    # Faults among good packets
    for i in range(300):
        key = keys[rng.randrange(len(keys))]
        kind = rng.choice([None, None, "tag", "text", "aad", "bad", "miss"])
        length = rng.choice([0, 1, 15, 16, 17, 54, 100, rng.randrange(MAX_TEXT + 1)])
        if kind == "text" and length == 0:
            length = 1
        packet(key, length, corrupt=kind)
    # Misses whose tag is right for the all-zero material of a miss, so only
    # the hit flag can fail them
    for i in range(20):
        packet(keys[rng.randrange(len(keys))], rng.randrange(100), corrupt="forged")
    # Sparse pacing
    for i in range(300):
        key = keys[rng.randrange(len(keys))]
        kind = rng.choice([None, None, None, "tag", "text", "aad", "bad", "miss"])
        length = rng.choice([0, 1, 16, 54, 200, rng.randrange(MAX_TEXT + 1), MAX_TEXT])
        if kind == "text" and length == 0:
            length = 1
        packet(key, length, gap=rng.choice([1, 2, 3, 5, 8]), corrupt=kind)
    # Latency of a 128-byte frame from an idle pipeline, both key sizes
    for key in keys[:2]:
        packet(key, 54, measure=1, lead=40)
    # Sustained rate: long packets back to back
    for i in range(20):
        packet(keys[i % len(keys)], MAX_TEXT, measure=2, lead=40 if i == 0 else 0)

    # Resets in the middle of traffic: after START, inside the text, and
    # after TAG with the verdict still pending. The packets after each reset
    # must pass through untouched.
    for records in (1, 3, 6):
        for i in range(3):
            packet(keys[rng.randrange(len(keys))], rng.randrange(200))
        packet(keys[rng.randrange(len(keys))], 64, abort=records)
        packet(keys[rng.randrange(len(keys))], rng.randrange(200), lead=4)

    with open(os.path.join(outdir, "vectors.txt"), "w") as out:
        for key in keys + [miss_key]:
            out.write("K %d %d %s %s %s\n" % (
                key.index, int(key.aes256), key.field(), key.salt.hex(),
                " ".join("%032x" % p for p in key.powers)))
        for p in packets:
            out.write("P %d %d %016x %d %d %d %d %d %d %d %s %s %s\n" % (
                p["key"], p["hit"], p["seq"], p["length"], p["bad"], p["expect"], p["gap"],
                p["lead"], p["measure"], p["abort"], p["aad"], p["tag"], p["ekj0"]))
            for ct, plain in p["blocks"]:
                out.write("B %s %s\n" % (ct, plain))
        out.write("E\n")


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
import os
import random
import sys

from cryptography.hazmat.primitives.ciphers import Cipher, algorithms, modes
from cryptography.hazmat.primitives.ciphers.aead import AESGCM

SEED = 20250102
KEYS = 12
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


def check_powers(raw, salt, powers, rng):
    """A GHASH over H^4..H^1 must give the tag that AESGCM gives."""
    aad = rng.randbytes(16)
    pt = rng.randbytes(32)
    nonce = salt + rng.randbytes(8)
    sealed = AESGCM(raw).encrypt(nonce, pt, aad)
    blocks = [aad, sealed[:16], sealed[16:32], (128).to_bytes(8, "big") + (256).to_bytes(8, "big")]
    digest = 0
    for block, power in zip(blocks, reversed(powers)):
        digest ^= gf_mult(int.from_bytes(block, "big"), power)
    digest ^= int.from_bytes(ecb(raw, nonce + (1).to_bytes(4, "big")), "big")
    assert digest == int.from_bytes(sealed[32:], "big"), "hash powers disagree with AESGCM"


def main():
    outdir = sys.argv[1]
    os.makedirs(outdir, exist_ok=True)
    rng = random.Random(SEED)
    with open(os.path.join(outdir, "keys.txt"), "w") as out:
        for index in range(KEYS):
            aes256 = index % 3 == 1
            raw = rng.randbytes(32 if aes256 else 16)
            salt = rng.randbytes(4)
            h = int.from_bytes(ecb(raw, bytes(16)), "big")
            powers = [h]
            for _ in range(3):
                powers.append(gf_mult(powers[-1], h))
            check_powers(raw, salt, powers, rng)
            out.write("%d %s %s %s\n" % (int(aes256), raw.ljust(32, b"\0").hex(), salt.hex(),
                                         " ".join("%032x" % p for p in powers)))


if __name__ == "__main__":
    main()

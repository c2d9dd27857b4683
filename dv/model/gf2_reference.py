#!/usr/bin/env python3
"""Systematic polar encoding over GF(2) with galois, as an independent reference.

gf2_reference.py cases FILE [SEED]   writes encode cases and their expected output bits
gf2_reference.py check FILE          checks lines of observed output bits against this reference

A line holds: n e puncture crc_len crc_poly crc_init frozen payload bits, where frozen,
payload and bits are strings of 0 and 1 and the numbers are decimal.
"""

import functools
import os
import sys

import galois
import numpy as np

GF2 = galois.GF(2)
KERNEL = np.array([[1, 0], [1, 1]], dtype=np.uint8)


@functools.lru_cache(maxsize=None)
def kron_power(n):
    g = np.ones((1, 1), dtype=np.uint8)
    for _ in range(n):
        g = np.kron(g, KERNEL)
    return GF2(g % 2)


def transform(u, n):
    if n <= 10:
        return u @ kron_power(n)
    a = n // 2
    b = n - a
    rows = u.reshape(1 << a, 1 << b)
    return (kron_power(a).T @ rows @ kron_power(b)).reshape(-1)


def crc_bits(payload, length, poly, init):
    if length == 0:
        return []
    g = galois.Poly.Degrees([length] + [d for d in range(length) if poly >> d & 1], field=GF2)
    message = galois.Poly(list(payload) + [0] * length, field=GF2) if payload else galois.Poly([0], field=GF2)
    preload = galois.Poly.Int(init & ((1 << length) - 1), field=GF2) * galois.Poly.Degrees([len(payload)], field=GF2)
    remainder = int((message + preload) % g)
    return [remainder >> (length - 1 - j) & 1 for j in range(length)]


def encode(n, e, puncture, crc_len, poly, init, frozen, payload):
    size = 1 << n
    info = list(payload) + crc_bits(payload, crc_len, poly, init)
    positions = [i for i in range(size) if not frozen[i]]
    u = GF2.Zeros(size)
    u[positions] = GF2(np.array(info, dtype=np.uint8))
    first = transform(u, n)
    first[[i for i in range(size) if frozen[i]]] = 0
    codeword = transform(first, n)
    plain = np.asarray(codeword, dtype=np.uint8)
    systematic = bool(np.array_equal(plain[positions], np.array(info, dtype=np.uint8)))
    back = np.asarray(transform(codeword, n), dtype=np.uint8)
    systematic = systematic and not np.any(back[np.array(frozen, dtype=bool)])
    sent = plain[size - e:] if puncture else plain[:e]
    return [int(x) for x in sent], systematic


def bhattacharyya_frozen(n, k, snr_db, removed=(), puncture=False):
    size = 1 << n
    z = np.array([-(k / size) * 10 ** (snr_db / 10)])
    for _ in range(n):
        nxt = np.empty(2 * z.size)
        nxt[0::2] = z + np.log1p(-np.expm1(z))
        nxt[1::2] = 2 * z
        z = nxt
    frozen = np.zeros(size, dtype=np.uint8)
    frozen[list(removed)] = 1
    order = sorted(range(size), key=lambda i: (-z[i], i))
    count = int(frozen.sum())
    for i in order:
        if count >= size - k:
            break
        if not frozen[i]:
            frozen[i] = 1
            count += 1
    return frozen


POLYS = {0: 0, 1: 1, 3: 0x3, 5: 0x15, 6: 0x21, 8: 0x07, 11: 0x621, 16: 0x1021, 17: 0x1685B, 24: 0x864CFB}


def cases(path, seed):
    rng = np.random.default_rng(seed)
    lines = []
    for n in range(3, 16):
        size = 1 << n
        for k in sorted({1, 2, size // 2, size - 1, size, int(rng.integers(1, size + 1))}):
            for shape in ("full", "short", "punct"):
                e = size if shape == "full" else max(k, int(rng.integers(size // 2, size)) | 1)
                e = min(e, size)
                removed = range(e, size) if shape == "short" else range(0, size - e)
                frozen = bhattacharyya_frozen(n, k, float(rng.uniform(-1.0, 4.0)), removed)
                crc_len = int(rng.choice([c for c in POLYS if c < k] or [0]))
                poly = POLYS[crc_len] | int(rng.integers(0, 1 << 8)) << 24
                init = int(rng.integers(0, 1 << 24))
                payload = [int(b) for b in rng.integers(0, 2, k - crc_len)]
                lines.append((n, e, shape == "punct", crc_len, poly, init, frozen, payload))
        if n <= 10:
            for _ in range(2):
                frozen = (rng.random(size) < rng.uniform(0.2, 0.8)).astype(np.uint8)
                frozen = np.array(frozen)
                frozen[size - 1] = 0
                k = size - int(frozen.sum())
                payload = [int(b) for b in rng.integers(0, 2, k)]
                lines.append((n, size, False, 0, 0, 0, frozen, payload))
    with open(path + ".part", "w") as out:
        for n, e, punct, crc_len, poly, init, frozen, payload in lines:
            bits, systematic = encode(n, e, punct, crc_len, poly, init, frozen, payload)
            index = np.arange(1 << n)
            contiguous = not any(np.any((frozen == 0) & (frozen[index | 1 << b] == 1)) for b in range(n))
            out.write("%d %d %d %d %d %d %s %s %s %d\n" % (
                n, e, int(punct), crc_len, poly, init, "".join(map(str, frozen)), "".join(map(str, payload)) or "-",
                "".join(map(str, bits)), int(systematic or not contiguous)))
    os.replace(path + ".part", path)
    print("gf2: %d cases written to %s" % (len(lines), path))


def check(path):
    passed = failed = 0
    with open(path) as lines:
        for line in lines:
            f = line.split()
            n, e, punct, crc_len, poly, init = (int(x) for x in f[:6])
            frozen = [int(c) for c in f[6]]
            payload = [] if f[7] == "-" else [int(c) for c in f[7]]
            expected, _ = encode(n, e, punct == 1, crc_len, poly, init, frozen, payload)
            if [int(c) for c in f[8]] == expected:
                passed += 1
            else:
                failed += 1
                first = next(i for i, (a, b) in enumerate(zip(f[8], expected)) if int(a) != b)
                print("FAIL n=%d e=%d puncture=%d crc_len=%d: first wrong bit %d" % (n, e, punct, crc_len, first))
    print("gf2: %d passed, %d failed" % (passed, failed))
    return failed == 0 and passed > 0


if __name__ == "__main__":
    if len(sys.argv) >= 3 and sys.argv[1] == "cases":
        cases(sys.argv[2], int(sys.argv[3]) if len(sys.argv) > 3 else 1)
    elif len(sys.argv) == 3 and sys.argv[1] == "check":
        sys.exit(0 if check(sys.argv[2]) else 1)
    else:
        sys.exit(__doc__)

#!/usr/bin/env python3
"""usage: accuracy.py MODEL_TOOL WORKDIR [FRAMES [ROWS]], ROWS one of all, plain and chase"""

import os
import subprocess
import sys

import numpy as np

# (n_log2, K, design Eb/N0 in dB, Eb/N0 points in dB)
CODES = [
    (10, 512, 2.5, np.arange(1.5, 4.01, 0.25)),
    (10, 860, 4.0, np.arange(3.0, 5.51, 0.25)),
    (11, 1723, 4.25, np.arange(3.25, 5.51, 0.25)),
]
# K includes the CRC, and Eb/N0 counts the payload bits only
LIST_CODES = [
    (10, 512, 2.5, np.arange(1.25, 4.01, 0.25)),
    (10, 860, 4.0, np.arange(3.25, 5.51, 0.25)),
    (11, 1723, 4.25, np.arange(3.0, 5.51, 0.25)),
]
# Chase rows at L = 1 and L = 4 with the same CRC
CHASE_CODES = [
    (10, 512, 2.5, np.arange(2.0, 3.51, 0.25), 1),
    (10, 860, 4.0, np.arange(3.75, 5.26, 0.25), 1),
    (11, 1723, 4.25, np.arange(3.5, 5.01, 0.25), 1),
    (10, 512, 2.5, np.arange(1.5, 3.01, 0.25), 4),
    (10, 860, 4.0, np.arange(3.25, 4.76, 0.25), 4),
    (11, 1723, 4.25, np.arange(3.25, 4.51, 0.25), 4),
]
CHASE_T = 4
CHASE_P = 16
# stands in for the certain value that a pattern gives its ranked positions
CHASE_MAGNITUDE = 1e6
LIST_SIZE = 4
CRC_LEN = 11
CRC_POLY = 0x621
SCALE = 8.0
SEED = 20240
TARGET_FER = 1e-2
MAX_GAP_DB = 0.2


# min-sum SC in floating point on the received values that the model tool dumps for its own frames
def sc_decode(alpha, frozen):
    length = alpha.shape[1]
    if frozen.all():
        return np.zeros(alpha.shape, dtype=np.uint8)
    if length == 1:
        return (alpha < 0).astype(np.uint8)
    half = length // 2
    a = alpha[:, :half]
    b = alpha[:, half:]
    sign = np.where(a < 0, -1.0, 1.0) * np.where(b < 0, -1.0, 1.0)
    left = sc_decode(sign * np.minimum(np.abs(a), np.abs(b)), frozen[:half])
    right = sc_decode(b + np.where(left == 1, -a, a), frozen[half:])
    return np.concatenate([left ^ right, right], axis=1)


class Stored:
    """an array of frames by path by value, read through a path map that follows every selection"""

    def __init__(self, data):
        self.data = data
        self.rows = np.arange(data.shape[0])[:, None]
        self.path = np.broadcast_to(np.arange(data.shape[1]), data.shape[:2]).copy()

    def read(self):
        return self.data[self.rows, self.path]


# bit-by-bit min-sum SCL with the path metric penalty max(0, -x) for a decision against the LLR x
class ListDecoder:

    def __init__(self, frames, list_size):
        self.list_size = list_size
        self.metric = np.full((frames, list_size), np.inf)
        self.metric[:, 0] = 0.0
        self.stored = []

    def keep(self, data):
        item = Stored(data)
        self.stored.append(item)
        return item

    def drop(self, *items):
        for item in items:
            self.stored.remove(item)

    def decide(self, llr):
        candidates = np.concatenate([self.metric + np.maximum(0.0, -llr), self.metric + np.maximum(0.0, llr)], axis=1)
        order = np.argsort(candidates, axis=1, kind="stable")[:, :self.list_size]
        parent = order % self.list_size
        self.metric = np.take_along_axis(candidates, order, axis=1)
        for item in self.stored:
            item.path = np.take_along_axis(item.path, parent, axis=1)
        return (order // self.list_size).astype(np.uint8)

    def node(self, alpha, frozen):
        length = alpha.shape[2]
        if frozen.all():
            self.metric = self.metric + np.maximum(0.0, -alpha).sum(axis=2)
            return np.zeros(alpha.shape, dtype=np.uint8)
        if length == 1:
            return self.decide(alpha[:, :, 0])[:, :, None]
        half = length // 2
        parent = self.keep(alpha)
        a = alpha[:, :, :half]
        b = alpha[:, :, half:]
        sign = np.where(a < 0, -1.0, 1.0) * np.where(b < 0, -1.0, 1.0)
        left = self.keep(self.node(sign * np.minimum(np.abs(a), np.abs(b)), frozen[:half]))
        alpha = parent.read()
        a = alpha[:, :, :half]
        b = alpha[:, :, half:]
        right = self.node(b + np.where(left.read() == 1, -a, a), frozen[half:])
        beta_left = left.read()
        self.drop(parent, left)
        return np.concatenate([beta_left ^ right, right], axis=2)


def crc_matrix(payload_len):
    """rows: the CRC bits, first bit first, of each unit payload (the CRC with init 0 is linear)"""
    matrix = np.zeros((payload_len, CRC_LEN), dtype=np.uint8)
    for row in range(payload_len):
        register = 0
        for bit in range(payload_len):
            feedback = (1 if bit == row else 0) ^ ((register >> (CRC_LEN - 1)) & 1)
            register = (register << 1) & ((1 << CRC_LEN) - 1)
            if feedback:
                register ^= CRC_POLY
        matrix[row] = [(register >> (CRC_LEN - 1 - j)) & 1 for j in range(CRC_LEN)]
    return matrix


def crc_passes(codewords, frozen, matrix):
    info = np.flatnonzero(~frozen)
    payload_len = matrix.shape[0]
    payload = codewords[..., info[:payload_len]].astype(np.int64)
    parity = codewords[..., info[payload_len:]]
    return np.all((payload @ matrix) % 2 == parity, axis=-1)


def scl_decode(received, frozen, matrix, list_size=LIST_SIZE):
    """the selected codeword of each frame and whether its CRC passes"""
    frames, length = received.shape
    decoder = ListDecoder(frames, list_size)
    alpha = np.repeat(received[:, None, :], list_size, axis=1)
    codewords = decoder.node(alpha, frozen)
    passes = crc_passes(codewords, frozen, matrix) & np.isfinite(decoder.metric)
    rank = np.argsort(decoder.metric, axis=1, kind="stable")
    passes_ranked = np.take_along_axis(passes, rank, axis=1)
    found = passes_ranked.any(axis=1)
    chosen = np.where(found, rank[np.arange(frames), passes_ranked.argmax(axis=1)], rank[:, 0])
    return codewords[np.arange(frames), chosen], found


def crc_decode(received, frozen, matrix, list_size):
    if list_size > 1:
        return scl_decode(received, frozen, matrix, list_size)
    decoded = sc_decode(received, frozen)
    return decoded, crc_passes(decoded, frozen, matrix)


def chase_decode(received, frozen, matrix, list_size):
    """the result with Chase, whether its CRC passes, and the result of the regular attempt"""
    decoded, passed = crc_decode(received, frozen, matrix, list_size)
    plain = decoded.copy()
    pending = np.flatnonzero(~passed)
    ranked = np.argsort(np.abs(received[pending]), axis=1, kind="stable")[:, :CHASE_T]
    hard = np.take_along_axis(received[pending], ranked, axis=1) < 0
    for pattern in range(CHASE_P):
        if pending.size == 0:
            break
        flips = ((pattern >> np.arange(CHASE_T)) & 1).astype(bool)
        trial = received[pending].copy()
        np.put_along_axis(trial, ranked, np.where(hard ^ flips, -CHASE_MAGNITUDE, CHASE_MAGNITUDE), axis=1)
        result, ok = crc_decode(trial, frozen, matrix, list_size)
        decoded[pending[ok]] = result[ok]
        passed[pending[ok]] = True
        pending, ranked, hard = pending[~ok], ranked[~ok], hard[~ok]
    return decoded, passed, plain


def float_errors(prefix, length, list_size, batch):
    frozen = np.fromfile(prefix + ".mask", dtype=np.uint8).astype(bool)
    received = np.fromfile(prefix + ".y", dtype=np.float32).reshape(-1, length)
    codewords = np.fromfile(prefix + ".cw", dtype=np.uint8).reshape(-1, length)
    matrix = crc_matrix(int((~frozen).sum()) - CRC_LEN) if list_size > 1 else None
    errors = 0
    for start in range(0, received.shape[0], batch):
        chunk = received[start:start + batch].astype(np.float64)
        if list_size > 1:
            decoded, _ = scl_decode(chunk, frozen, matrix)
        else:
            decoded = sc_decode(chunk, frozen)
        errors += int(np.any(decoded != codewords[start:start + batch], axis=1).sum())
    return errors, received.shape[0]


def float_chase_errors(prefix, length, list_size, batch):
    frozen = np.fromfile(prefix + ".mask", dtype=np.uint8).astype(bool)
    received = np.fromfile(prefix + ".y", dtype=np.float32).reshape(-1, length)
    codewords = np.fromfile(prefix + ".cw", dtype=np.uint8).reshape(-1, length)
    matrix = crc_matrix(int((~frozen).sum()) - CRC_LEN)
    errors = plain_errors = false_ok = 0
    for start in range(0, received.shape[0], batch):
        chunk = received[start:start + batch].astype(np.float64)
        sent = codewords[start:start + batch]
        decoded, passed, plain = chase_decode(chunk, frozen, matrix, list_size)
        wrong = np.any(decoded != sent, axis=1)
        errors += int(wrong.sum())
        false_ok += int((wrong & passed).sum())
        plain_errors += int(np.any(plain != sent, axis=1).sum())
    return errors, plain_errors, false_ok, received.shape[0]


def crossing(points, rates):
    for (x0, r0), (x1, r1) in zip(zip(points, rates), zip(points[1:], rates[1:])):
        if r0 >= TARGET_FER > r1 and r1 > 0:
            t = (np.log10(r0) - np.log10(TARGET_FER)) / (np.log10(r0) - np.log10(r1))
            return x0 + t * (x1 - x0)
    return None


def run_code(tool, workdir, frames, n, k, design, points, list_size):
    prefix = os.path.join(workdir, "frames_%d_%d_%d" % (n, k, list_size))
    fixed_rates, float_rates = [], []
    for ebn0 in points:
        command = ["fer", str(n), str(k), str(design), str(SCALE), str(frames), str(SEED + n * 7919 + k),
                   "%.3f" % ebn0]
        if list_size > 1:
            command = ["fer-list"] + command[1:] + [str(list_size), str(CRC_LEN), hex(CRC_POLY)]
        line = subprocess.run([tool] + command + [prefix], check=True, capture_output=True, text=True).stdout.split()
        fixed_rates.append(int(line[2]) / int(line[3]))
        errors, count = float_errors(prefix, 1 << n, list_size, 2000 if list_size == 1 else 1000)
        float_rates.append(errors / count)
        print("(%5d, %4d)  L = %d  %5.2f   %9.5f   %9.5f" % (1 << n, k, list_size, ebn0, fixed_rates[-1],
                                                             float_rates[-1]))
        sys.stdout.flush()
        if fixed_rates[-1] < TARGET_FER / 10 and float_rates[-1] < TARGET_FER / 10:
            break
    for suffix in (".y", ".cw", ".mask"):
        os.remove(prefix + suffix)
    fixed_at = crossing(points, fixed_rates)
    float_at = crossing(points, float_rates)
    if fixed_at is None or float_at is None:
        print("(%5d, %4d)  L = %d  FER 1e-2 not bracketed by the points" % (1 << n, k, list_size))
        return False
    gap = fixed_at - float_at
    good = gap <= MAX_GAP_DB
    print("(%5d, %4d)  L = %d  FER 1e-2 at %.2f dB fixed, %.2f dB float, gap %.2f dB: %s" % (
        1 << n, k, list_size, fixed_at, float_at, gap, "pass" if good else "FAIL"))
    return good


def run_chase(tool, workdir, frames, n, k, design, points, list_size):
    prefix = os.path.join(workdir, "chase_%d_%d_%d" % (n, k, list_size))
    fixed_rates, float_rates, plain_rates = [], [], []
    fixed_false = float_false = drawn = 0
    for ebn0 in points:
        command = ["fer-chase", str(n), str(k), str(design), str(SCALE), str(frames), str(SEED + n * 7919 + k),
                   "%.3f" % ebn0, str(list_size), str(CRC_LEN), hex(CRC_POLY), str(CHASE_T), str(CHASE_P), prefix]
        line = subprocess.run([tool] + command, check=True, capture_output=True, text=True).stdout.split()
        fixed_rates.append(int(line[2]) / int(line[3]))
        plain_rates.append(int(line[4]) / int(line[3]))
        fixed_false += int(line[5])
        errors, _, wrong_ok, count = float_chase_errors(prefix, 1 << n, list_size, 2000 if list_size == 1 else 1000)
        float_rates.append(errors / count)
        float_false += wrong_ok
        drawn += count
        print("(%5d, %4d)  L = %d  Chase  %5.2f   %9.5f   %9.5f   %9.5f   %3s %3s" % (
            1 << n, k, list_size, ebn0, fixed_rates[-1], float_rates[-1], plain_rates[-1], line[5], wrong_ok))
        sys.stdout.flush()
        if max(fixed_rates[-1], float_rates[-1], plain_rates[-1]) < TARGET_FER:
            break
    for suffix in (".y", ".cw", ".mask"):
        os.remove(prefix + suffix)
    fixed_at = crossing(points, fixed_rates)
    float_at = crossing(points, float_rates)
    plain_at = crossing(points, plain_rates)
    if fixed_at is None or float_at is None or plain_at is None:
        print("(%5d, %4d)  L = %d  Chase  FER 1e-2 not bracketed by the points" % (1 << n, k, list_size))
        return False
    gap = fixed_at - float_at
    good = gap <= MAX_GAP_DB
    print("(%5d, %4d)  L = %d  Chase  FER 1e-2 at %.2f dB fixed, %.2f dB float, gap %.2f dB, %.2f dB without "
          "Chase, gain %.2f dB, wrong with CRC_OK %d fixed and %d float of %d frames: %s" % (
              1 << n, k, list_size, fixed_at, float_at, gap, plain_at, plain_at - fixed_at, fixed_false, float_false,
              drawn, "pass" if good else "FAIL"))
    return good


def main():
    tool, workdir = sys.argv[1], sys.argv[2]
    frames = int(sys.argv[3]) if len(sys.argv) > 3 else 10000
    rows = sys.argv[4] if len(sys.argv) > 4 else "all"
    if rows not in ("all", "plain", "chase"):
        print(__doc__)
        return 2
    os.makedirs(workdir, exist_ok=True)
    passed = failed = 0
    runs = [code + (1,) for code in CODES] + [code + (LIST_SIZE,) for code in LIST_CODES]
    if rows != "chase":
        print("code          list   Eb/N0   FER fixed   FER float")
        for n, k, design, points, list_size in runs:
            good = run_code(tool, workdir, frames, n, k, design, points, list_size)
            passed += int(good)
            failed += int(not good)
    if rows != "plain":
        print("code          list         Eb/N0   FER fixed   FER float   without Chase   wrong with CRC_OK")
        for n, k, design, points, list_size in CHASE_CODES:
            good = run_chase(tool, workdir, frames, n, k, design, points, list_size)
            passed += int(good)
            failed += int(not good)
    print("accuracy: %d passed, %d failed" % (passed, failed))
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""usage: accuracy.py [--jobs JOBS] MODEL_TOOL WORKDIR [FRAMES [ROWS]]

ROWS is all or a comma-separated list of check, plain, chase and large."""

import argparse
import concurrent.futures
import multiprocessing
import os
import subprocess
import sys
import time
import traceback

# one core a row: the workers are the parallelism
for variable in ("OMP_NUM_THREADS", "OPENBLAS_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(variable, "1")

import numpy as np  # noqa: E402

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
# the large list sizes, same CRC, with the list size last
LARGE_CODES = [
    (11, 1723, 4.25, np.arange(3.0, 4.51, 0.25), 16),
    (10, 512, 2.5, np.arange(1.25, 2.76, 0.25), 32),
    (10, 860, 4.0, np.arange(3.0, 4.51, 0.25), 32),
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
GROUPS = ("check", "plain", "chase", "large")

# about 4,000 paths a batch keeps the arrays of the list decoder near the cache
BATCH_PATHS = 4000


def batch_frames(list_size):
    return 2000 if list_size == 1 else BATCH_PATHS // list_size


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


# bit-by-bit min-sum SCL with the path metric penalty max(0, -x) for a decision against the LLR x.
# Arrays are frames by paths by values. An array that every path shares keeps a path axis of one,
# which the channel values do for the whole decode and the upper nodes do until the first decision.
class ListDecoder:

    def __init__(self, frames, list_size, levels):
        self.list_size = list_size
        self.metric = np.full((frames, list_size), np.inf)
        self.metric[:, 0] = 0.0
        self.first = (np.arange(frames) * list_size)[:, None]
        self.identity = np.arange(frames * list_size)
        # each level keeps its alpha and its left beta, read through a row map that every decision updates
        self.maps = np.empty((2 * levels, frames * list_size), dtype=np.intp)
        self.stamps = [0] * (2 * levels)
        self.decisions = 0

    def keep(self, slot):
        self.maps[slot] = self.identity
        self.stamps[slot] = self.decisions

    def read(self, slot, data):
        if self.stamps[slot] == self.decisions or data.shape[1] == 1:
            return data
        frames, paths, length = data.shape
        return data.reshape(frames * paths, length).take(self.maps[slot], axis=0).reshape(data.shape)

    def decide(self, llr, level):
        candidates = np.concatenate([self.metric + np.maximum(0.0, -llr), self.metric + np.maximum(0.0, llr)], axis=1)
        order = np.argsort(candidates, axis=1, kind="stable")[:, :self.list_size]
        self.metric = np.take_along_axis(candidates, order, axis=1)
        rows = (order % self.list_size + self.first).reshape(-1)
        live = self.maps[:2 * level]
        live[...] = live.take(rows, axis=1)
        self.decisions += 1
        return (order >= self.list_size).astype(np.uint8)

    def node(self, alpha, frozen, level):
        frames, paths, length = alpha.shape
        if frozen.all():
            self.metric = self.metric + np.maximum(0.0, -alpha).sum(axis=2)
            return np.zeros((frames, 1, length), dtype=np.uint8)
        if length == 1:
            return self.decide(alpha[:, :, 0], level)[:, :, None]
        half = length // 2

        # f, min-sum
        self.keep(2 * level)
        a = alpha[:, :, :half]
        b = alpha[:, :, half:]
        f = np.abs(a)
        np.minimum(f, np.abs(b), out=f)
        np.copysign(f, a * b, out=f)
        left = self.node(f, frozen[:half], level + 1)

        # g on the paths that survived the left subtree
        self.keep(2 * level + 1)
        alpha = self.read(2 * level, alpha)
        a = alpha[:, :, :half]
        b = alpha[:, :, half:]
        g = np.empty((frames, max(alpha.shape[1], left.shape[1]), half))
        np.add(b, a, out=g)
        np.subtract(b, a, out=g, where=left.view(bool))
        right = self.node(g, frozen[half:], level + 1)

        # partial sums
        left = self.read(2 * level + 1, left)
        beta = np.empty((frames, max(left.shape[1], right.shape[1]), length), dtype=np.uint8)
        np.bitwise_xor(left, right, out=beta[:, :, :half])
        beta[:, :, half:] = right
        return beta


def crc_matrix(payload_len):
    """rows: the CRC bits, first bit first, of each unit payload (the CRC with init 0 is linear)"""
    matrix = np.zeros((payload_len, CRC_LEN), dtype=np.uint8)
    # a one at row i leaves POLY in the register, then shifts through payload_len - 1 - i zeros
    register = CRC_POLY
    for row in range(payload_len - 1, -1, -1):
        matrix[row] = [(register >> (CRC_LEN - 1 - j)) & 1 for j in range(CRC_LEN)]
        feedback = (register >> (CRC_LEN - 1)) & 1
        register = (register << 1) & ((1 << CRC_LEN) - 1)
        if feedback:
            register ^= CRC_POLY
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
    decoder = ListDecoder(frames, list_size, length.bit_length() - 1)
    codewords = decoder.node(received[:, None, :], frozen, 0)
    codewords = np.broadcast_to(codewords, (frames, list_size, length))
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


def load_frames(prefix, length):
    frozen = np.fromfile(prefix + ".mask", dtype=np.uint8).astype(bool)
    received = np.fromfile(prefix + ".y", dtype=np.float32).reshape(-1, length)
    codewords = np.fromfile(prefix + ".cw", dtype=np.uint8).reshape(-1, length)
    return frozen, received, codewords


def float_errors(prefix, length, list_size):
    frozen, received, codewords = load_frames(prefix, length)
    matrix = crc_matrix(int((~frozen).sum()) - CRC_LEN) if list_size > 1 else None
    batch = batch_frames(list_size)
    errors = 0
    for start in range(0, received.shape[0], batch):
        chunk = received[start:start + batch].astype(np.float64)
        if list_size > 1:
            decoded, _ = scl_decode(chunk, frozen, matrix, list_size)
        else:
            decoded = sc_decode(chunk, frozen)
        errors += int(np.any(decoded != codewords[start:start + batch], axis=1).sum())
    return errors, received.shape[0]


def float_chase_errors(prefix, length, list_size):
    frozen, received, codewords = load_frames(prefix, length)
    matrix = crc_matrix(int((~frozen).sum()) - CRC_LEN)
    batch = batch_frames(list_size)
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


def model_run(tool, command):
    result = subprocess.run([tool] + command, capture_output=True, text=True)
    if result.returncode != 0:
        raise RuntimeError("%s exited %d: %s" % (" ".join([os.path.basename(tool)] + command), result.returncode,
                                                  (result.stdout + result.stderr).strip().splitlines()[:3]))
    return result.stdout.split()


def remove_frames(prefix):
    for suffix in (".y", ".cw", ".mask"):
        if os.path.exists(prefix + suffix):
            os.remove(prefix + suffix)


def run_code(tool, workdir, frames, n, k, design, points, list_size, stop_fer):
    """a row without Chase; it ends at the first point where both rates are below stop_fer"""
    label = "(%5d, %4d)  L = %2d" % (1 << n, k, list_size)
    prefix = os.path.join(workdir, "frames_%d_%d_%d" % (n, k, list_size))
    fixed_rates, float_rates = [], []
    try:
        for ebn0 in points:
            command = ["fer", str(n), str(k), str(design), str(SCALE), str(frames), str(SEED + n * 7919 + k),
                       "%.3f" % ebn0]
            if list_size > 1:
                command = ["fer-list"] + command[1:] + [str(list_size), str(CRC_LEN), hex(CRC_POLY)]
            line = model_run(tool, command + [prefix])
            fixed_rates.append(int(line[2]) / int(line[3]))
            errors, count = float_errors(prefix, 1 << n, list_size)
            float_rates.append(errors / count)
            print("%s  %5.2f   %9.5f   %9.5f" % (label, ebn0, fixed_rates[-1], float_rates[-1]), flush=True)
            if fixed_rates[-1] < stop_fer and float_rates[-1] < stop_fer:
                break
    finally:
        remove_frames(prefix)
    fixed_at = crossing(points, fixed_rates)
    float_at = crossing(points, float_rates)
    if fixed_at is None or float_at is None:
        return False, "%s  FER 1e-2 not bracketed by the points" % label
    gap = fixed_at - float_at
    good = gap <= MAX_GAP_DB
    return good, "%s  FER 1e-2 at %.2f dB fixed, %.2f dB float, gap %.2f dB: %s" % (
        label, fixed_at, float_at, gap, "pass" if good else "FAIL")


def run_chase(tool, workdir, frames, n, k, design, points, list_size):
    label = "(%5d, %4d)  L = %2d  Chase" % (1 << n, k, list_size)
    prefix = os.path.join(workdir, "chase_%d_%d_%d" % (n, k, list_size))
    fixed_rates, float_rates, plain_rates = [], [], []
    fixed_false = float_false = drawn = 0
    try:
        for ebn0 in points:
            command = ["fer-chase", str(n), str(k), str(design), str(SCALE), str(frames), str(SEED + n * 7919 + k),
                       "%.3f" % ebn0, str(list_size), str(CRC_LEN), hex(CRC_POLY), str(CHASE_T), str(CHASE_P), prefix]
            line = model_run(tool, command)
            fixed_rates.append(int(line[2]) / int(line[3]))
            plain_rates.append(int(line[4]) / int(line[3]))
            fixed_false += int(line[5])
            errors, _, wrong_ok, count = float_chase_errors(prefix, 1 << n, list_size)
            float_rates.append(errors / count)
            float_false += wrong_ok
            drawn += count
            print("%s  %5.2f   %9.5f   %9.5f   %9.5f   %3s %3s" % (
                label, ebn0, fixed_rates[-1], float_rates[-1], plain_rates[-1], line[5], wrong_ok), flush=True)
            if max(fixed_rates[-1], float_rates[-1], plain_rates[-1]) < TARGET_FER:
                break
    finally:
        remove_frames(prefix)
    fixed_at = crossing(points, fixed_rates)
    float_at = crossing(points, float_rates)
    plain_at = crossing(points, plain_rates)
    if fixed_at is None or float_at is None or plain_at is None:
        return False, "%s  FER 1e-2 not bracketed by the points" % label
    gap = fixed_at - float_at
    good = gap <= MAX_GAP_DB
    return good, ("%s  FER 1e-2 at %.2f dB fixed, %.2f dB float, gap %.2f dB, %.2f dB without Chase, gain %.2f dB, "
                  "wrong with CRC_OK %d fixed and %d float of %d frames: %s" % (
                      label, fixed_at, float_at, gap, plain_at, plain_at - fixed_at, fixed_false, float_false, drawn,
                      "pass" if good else "FAIL"))


# plain per-frame SCL for the check: every path holds its own u bits and takes each LLR from the
# channel values afresh, frozen bits one at a time, and the CRC by its shift register
def transform(u):
    if len(u) == 1:
        return u.copy()
    half = len(u) // 2
    left = transform(u[:half])
    right = transform(u[half:])
    return np.concatenate([left ^ right, right])


def bit_llr(y, u, index):
    if len(y) == 1:
        return y[0]
    half = len(y) // 2
    a = y[:half]
    b = y[half:]
    if index < half:
        return bit_llr(np.sign(a) * np.sign(b) * np.minimum(np.abs(a), np.abs(b)), u, index)
    left = transform(u[:half])
    return bit_llr(b + np.where(left == 1, -a, a), u[half:], index - half)


def crc_register(bits):
    register = 0
    for bit in bits:
        feedback = int(bit) ^ ((register >> (CRC_LEN - 1)) & 1)
        register = (register << 1) & ((1 << CRC_LEN) - 1)
        if feedback:
            register ^= CRC_POLY
    return register


def reference_scl(y, frozen, list_size):
    length = len(y)
    info = np.flatnonzero(~frozen)
    paths = [(0.0, np.zeros(length, dtype=np.uint8))]
    for index in range(length):
        grown = []
        for metric, u in paths:
            llr = bit_llr(y, u, index)
            for bit in ((0,) if frozen[index] else (0, 1)):
                child = u.copy()
                child[index] = bit
                grown.append((metric + max(0.0, -llr if bit == 0 else llr), child))
        grown.sort(key=lambda path: path[0])
        paths = grown[:list_size]
    chosen = transform(paths[0][1])
    for _, u in paths:
        codeword = transform(u)
        payload = codeword[info[:len(info) - CRC_LEN]]
        parity = codeword[info[len(info) - CRC_LEN:]]
        if crc_register(payload) == int("".join(str(int(bit)) for bit in parity), 2):
            return codeword, True
    return chosen, False


def run_check(tool, workdir, _):
    """the floating-point decoders on their own: a plain per-frame SCL, noiseless frames, and FER against L"""
    prefix = os.path.join(workdir, "check")
    sizes = (1, 2, 4, 8, 16, 32)
    good = True
    lines = []
    try:
        # against the per-frame decoder on a short code
        model_run(tool, ["fer-list", "6", "40", "2.0", str(SCALE), "24", str(SEED), "2.0", "4", str(CRC_LEN),
                         hex(CRC_POLY), prefix])
        frozen, received, _ = load_frames(prefix, 64)
        received = received.astype(np.float64)
        matrix = crc_matrix(int((~frozen).sum()) - CRC_LEN)
        for list_size in sizes:
            expected = [reference_scl(frame, frozen, list_size) for frame in received]
            if list_size == 1:
                decoded = sc_decode(received, frozen)
                found = crc_passes(decoded, frozen, matrix)
            else:
                decoded, found = scl_decode(received, frozen, matrix, list_size)
            same = sum(int(np.array_equal(decoded[i], expected[i][0]) and found[i] == expected[i][1])
                       for i in range(len(expected)))
            good &= same == len(expected)
            lines.append("check  (   64,   40)  L = %2d  %d of %d frames as the per-frame decoder, %d pass the CRC" % (
                list_size, same, len(expected), sum(int(item[1]) for item in expected)))

        # noiseless frames of the row codes decode exactly, and the FER falls with L
        for n, k, design, ebn0 in ((11, 1723, 4.25, 3.0), (10, 512, 2.5, 1.25)):
            model_run(tool, ["fer-list", str(n), str(k), str(design), str(SCALE), str(CHECK_FRAMES),
                             str(SEED + 1), "%.3f" % ebn0, "4", str(CRC_LEN), hex(CRC_POLY), prefix])
            frozen, received, codewords = load_frames(prefix, 1 << n)
            matrix = crc_matrix(int((~frozen).sum()) - CRC_LEN)
            clean = 1.0 - 2.0 * codewords[:64].astype(np.float64)
            errors = []
            for list_size in sizes:
                decoded, found = crc_decode(clean, frozen, matrix, list_size)
                exact = int(np.all(decoded == codewords[:64], axis=1).sum())
                good &= exact == len(clean) and bool(found.all())
                count = 0
                batch = batch_frames(list_size)
                for start in range(0, received.shape[0], batch):
                    decoded, _ = crc_decode(received[start:start + batch].astype(np.float64), frozen, matrix,
                                            list_size)
                    count += int(np.any(decoded != codewords[start:start + batch], axis=1).sum())
                errors.append(count)
                lines.append("check  (%5d, %4d)  L = %2d  noiseless %d of %d exact, %d of %d frames wrong at %.2f dB"
                             % (1 << n, k, list_size, exact, len(clean), count, received.shape[0], ebn0))
            falls = all(later <= earlier for earlier, later in zip(errors, errors[1:])) and errors[-1] < errors[2]
            good &= falls
            lines.append("check  (%5d, %4d)  frame errors against L %s: %s" % (
                1 << n, k, " ".join(str(count) for count in errors), "fall" if falls else "do not fall"))
    finally:
        remove_frames(prefix)
    for line in lines:
        print(line, flush=True)
    return good, "check  floating-point decoders: %s" % ("pass" if good else "FAIL")


# rough seconds of one core a frame and unit of N log2 N, only to start the longest rows first
FRAME_SECONDS = 1.4e-7
LIST_WEIGHT = {1: 1.0, 4: 5.0, 16: 10.0, 32: 24.0}
CHASE_WEIGHT = 2.5
CHECK_FRAMES = 1000
CHECK_SECONDS = 90.0


def estimate(frames, n, points, list_size, chase=False):
    return FRAME_SECONDS * frames * len(points) * (n << n) * LIST_WEIGHT[list_size] * (CHASE_WEIGHT if chase else 1.0)


def make_rows(groups, frames):
    """(group, label, seconds estimate, function, arguments), in the order of the summary"""
    rows = []
    if "check" in groups:
        rows.append(("check", "floating-point decoders", CHECK_SECONDS, run_check, ()))
    if "plain" in groups:
        for n, k, design, points in CODES:
            rows.append(("plain", "(%d, %d) L = 1" % (1 << n, k), estimate(frames, n, points, 1), run_code,
                         (n, k, design, points, 1, TARGET_FER / 10)))
        for n, k, design, points in LIST_CODES:
            rows.append(("plain", "(%d, %d) L = %d" % (1 << n, k, LIST_SIZE), estimate(frames, n, points, LIST_SIZE),
                         run_code, (n, k, design, points, LIST_SIZE, TARGET_FER / 10)))
    if "chase" in groups:
        for n, k, design, points, list_size in CHASE_CODES:
            rows.append(("chase", "(%d, %d) L = %d Chase" % (1 << n, k, list_size),
                         estimate(frames, n, points, list_size, chase=True), run_chase,
                         (n, k, design, points, list_size)))
    if "large" in groups:
        for n, k, design, points, list_size in LARGE_CODES:
            rows.append(("large", "(%d, %d) L = %d" % (1 << n, k, list_size), estimate(frames, n, points, list_size),
                         run_code, (n, k, design, points, list_size, TARGET_FER)))
    return rows


def run_row(tool, workdir, frames, row):
    group, label, _, function, arguments = row
    start = time.monotonic()
    try:
        good, summary = function(tool, workdir, frames, *arguments)
    except Exception:  # a row that cannot run fails and says why
        good, summary = False, "%s  %s: FAIL, %s" % (group, label, traceback.format_exc().strip().splitlines()[-1])
    seconds = time.monotonic() - start
    print("%s  (%.0f s)" % (summary, seconds), flush=True)
    return good, summary, seconds


def main():
    parser = argparse.ArgumentParser(usage=__doc__)
    parser.add_argument("tool")
    parser.add_argument("workdir")
    parser.add_argument("frames", nargs="?", type=int, default=10000)
    parser.add_argument("rows", nargs="?", default="all")
    parser.add_argument("--jobs", type=int, default=0)
    args = parser.parse_args()
    groups = GROUPS if args.rows == "all" else tuple(args.rows.split(","))
    if not groups or any(group not in GROUPS for group in groups) or args.jobs < 0:
        print(__doc__)
        return 2
    os.makedirs(args.workdir, exist_ok=True)
    tool = os.path.abspath(args.tool)

    rows = make_rows(groups, args.frames)
    cores = len(os.sched_getaffinity(0))
    workers = min(args.jobs or cores, len(rows))
    print("accuracy: %d rows of %d frames a point in %d worker processes, %d cores" % (
        len(rows), args.frames, workers, cores))
    print("code                 Eb/N0   FER fixed   FER float   [without Chase   wrong with CRC_OK fixed, float]",
          flush=True)

    # the longest rows start first, so the run takes about as long as its longest row
    start = time.monotonic()
    results = [None] * len(rows)
    order = sorted(range(len(rows)), key=lambda index: -rows[index][2])
    context = multiprocessing.get_context("fork")
    with concurrent.futures.ProcessPoolExecutor(max_workers=workers, mp_context=context) as pool:
        futures = {pool.submit(run_row, tool, args.workdir, args.frames, rows[index]): index for index in order}
        for future in concurrent.futures.as_completed(futures):
            index = futures[future]
            try:
                results[index] = future.result()
            except Exception as error:  # a worker that died
                results[index] = (False, "%s  %s: FAIL, worker lost (%s)" % (rows[index][0], rows[index][1], error),
                                  0.0)
    wall = time.monotonic() - start

    print()
    print("row                                 time   result")
    for row, (good, summary, seconds) in zip(rows, results):
        print("%-8s %-26s %6.0f s  %s" % (row[0], row[1], seconds, "pass" if good else "FAIL"))
    passed = sum(int(result[0]) for result in results)
    print("accuracy: %.0f s in all, longest row %.0f s, %.0f s of rows on %d workers and %d cores" % (
        wall, max(result[2] for result in results), sum(result[2] for result in results), workers, cores))
    print("accuracy: %d passed, %d failed" % (passed, len(rows) - passed))
    return 0 if passed == len(rows) else 1


if __name__ == "__main__":
    sys.exit(main())

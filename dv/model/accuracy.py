#!/usr/bin/env python3
"""usage: accuracy.py MODEL_TOOL WORKDIR [FRAMES]"""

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


def float_errors(prefix, length, batch=2000):
    frozen = np.fromfile(prefix + ".mask", dtype=np.uint8).astype(bool)
    received = np.fromfile(prefix + ".y", dtype=np.float32).reshape(-1, length)
    codewords = np.fromfile(prefix + ".cw", dtype=np.uint8).reshape(-1, length)
    errors = 0
    for start in range(0, received.shape[0], batch):
        decoded = sc_decode(received[start:start + batch].astype(np.float64), frozen)
        errors += int(np.any(decoded != codewords[start:start + batch], axis=1).sum())
    return errors, received.shape[0]


def crossing(points, rates):
    for (x0, r0), (x1, r1) in zip(zip(points, rates), zip(points[1:], rates[1:])):
        if r0 >= TARGET_FER > r1 and r1 > 0:
            t = (np.log10(r0) - np.log10(TARGET_FER)) / (np.log10(r0) - np.log10(r1))
            return x0 + t * (x1 - x0)
    return None


def main():
    tool, workdir = sys.argv[1], sys.argv[2]
    frames = int(sys.argv[3]) if len(sys.argv) > 3 else 10000
    os.makedirs(workdir, exist_ok=True)
    passed = failed = 0
    print("code          Eb/N0   FER fixed   FER float")
    for n, k, design, points in CODES:
        fixed_rates, float_rates = [], []
        for ebn0 in points:
            prefix = os.path.join(workdir, "frames_%d_%d" % (n, k))
            line = subprocess.run([tool, "fer", str(n), str(k), str(design), str(SCALE), str(frames),
                                   str(SEED + n * 7919 + k), "%.3f" % ebn0, prefix],
                                  check=True, capture_output=True, text=True).stdout.split()
            fixed_rates.append(int(line[2]) / int(line[3]))
            errors, count = float_errors(prefix, 1 << n)
            float_rates.append(errors / count)
            print("(%5d, %4d)  %5.2f   %9.5f   %9.5f" % (1 << n, k, ebn0, fixed_rates[-1], float_rates[-1]))
            sys.stdout.flush()
            if fixed_rates[-1] < TARGET_FER / 10 and float_rates[-1] < TARGET_FER / 10:
                break
        for suffix in (".y", ".cw", ".mask"):
            os.remove(prefix + suffix)
        fixed_at = crossing(points, fixed_rates)
        float_at = crossing(points, float_rates)
        if fixed_at is None or float_at is None:
            print("(%5d, %4d)  FER 1e-2 not bracketed by the points" % (1 << n, k))
            failed += 1
            continue
        gap = fixed_at - float_at
        good = gap <= MAX_GAP_DB
        passed += int(good)
        failed += int(not good)
        print("(%5d, %4d)  FER 1e-2 at %.2f dB fixed, %.2f dB float, gap %.2f dB: %s" % (
            1 << n, k, fixed_at, float_at, gap, "pass" if good else "FAIL"))
    print("accuracy: %d passed, %d failed" % (passed, failed))
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Corrected-energy accuracy against a float64 evaluation of the quantized network."""

import argparse
import csv
import sys

import numpy as np

TOLERANCE_LSB = 2
PASS_PERCENT = 99
MAX_MISSES_PRINTED = 200

NUM_FEAT = 24
L1_N, L1_IN = 32, 24
L2_N, L2_IN = 16, 32
HEAD_N, HEAD_IN = 2, 16
OFS_L1W, OFS_L1R = 0x0300, 0x0600
OFS_L2W, OFS_L2R = 0x0700, 0x0900
OFS_HW, OFS_HR = 0x0980, 0x09A0


def signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


def load_bank(path):
    """Constants by offset of their first byte, as stored bits."""
    constants = {}
    with open(path, encoding="ascii") as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            fields = text.split()
            if len(fields) != 2:
                raise ValueError(f"{path}:{number}: expected OFFSET VALUE, got {text!r}")
            constants[int(fields[0], 16)] = int(fields[1], 16)
    return constants


class Network:
    """Weights and requantization constants of one bank."""

    def __init__(self, constants):
        def get(offset):
            if offset not in constants:
                raise ValueError(f"bank file has no constant at offset {offset:04X}")
            return constants[offset]

        def weights(base, rows, cols):
            return np.array([[signed(get(base + cols * j + i), 8) for i in range(cols)]
                             for j in range(rows)], dtype=np.int64)

        def requant(base, rows):
            return np.array([(signed(get(base + 5 * j), 16), get(base + 5 * j + 2), get(base + 5 * j + 4))
                             for j in range(rows)], dtype=np.int64)

        self.w1, self.r1 = weights(OFS_L1W, L1_N, L1_IN), requant(OFS_L1R, L1_N)
        self.w2, self.r2 = weights(OFS_L2W, L2_N, L2_IN), requant(OFS_L2R, L2_N)
        self.wh, self.rh = weights(OFS_HW, HEAD_N, HEAD_IN), requant(OFS_HR, HEAD_N)

    def log_correction(self, features):
        """z of every row, signed Q15, with the integer rules of the network."""
        act1 = np.maximum(requantize(features, self.w1, self.r1, -512, 511), 0)
        act2 = np.maximum(requantize(act1, self.w2, self.r2, -512, 511), 0)
        return requantize(act2, self.wh[0:1], self.rh[0:1], -32768, 32767)[:, 0]


def rhe(p, shift):
    """p / 2^shift rounded half to even, elementwise on int64."""
    p = np.asarray(p, dtype=np.int64)
    shift = np.broadcast_to(np.asarray(shift, dtype=np.int64), p.shape)
    q = p >> shift
    r = p - (q << shift)
    half = np.where(shift > 0, np.int64(1) << np.maximum(shift - 1, 0), 0)
    up = (shift > 0) & ((r > half) | ((r == half) & ((q & 1) == 1)))
    return np.where(shift > 0, q + up, p)


def requantize(inputs, weights, table, lo, hi):
    acc = inputs @ weights.T + table[:, 0]
    if np.abs(acc).max(initial=0) >= 1 << 23:
        raise ValueError("an accumulator leaves the signed 24-bit range")
    return np.clip(rhe(acc * table[:, 1], table[:, 2]), lo, hi)


def reference(network, features, raw_energy, eshift, linear):
    """Corrected energy in float64, rounded once half to even, saturated."""
    z = network.log_correction(features).astype(np.float64) / 32768.0
    factor = 1.0 + z if linear else np.exp(z)
    exact = raw_energy.astype(np.float64) * factor / np.exp2(eshift.astype(np.float64))
    return np.clip(np.rint(exact), 0, 65535).astype(np.int64), z


def read_csv(path):
    columns = ["rtl_eout", "raw_energy", "eshift"] + [f"f{i}" for i in range(NUM_FEAT)]
    rows = []
    with open(path, encoding="ascii", newline="") as handle:
        reader = csv.reader(handle)
        header = next(reader, None)
        if header is None or [name.strip() for name in header] != columns:
            raise ValueError(f"{path}: header must be {','.join(columns)}")
        for number, row in enumerate(reader, 2):
            if len(row) != len(columns):
                raise ValueError(f"{path}:{number}: expected {len(columns)} fields, got {len(row)}")
            try:
                rows.append([int(field) for field in row])
            except ValueError as error:
                raise ValueError(f"{path}:{number}: {error}") from error
    if not rows:
        raise ValueError(f"{path}: no clusters")
    data = np.array(rows, dtype=np.int64)
    return data[:, 0], data[:, 1], data[:, 2], data[:, 3:]


def compare(rtl, expected, raw_energy, z, quiet=False):
    """Print the result; returns True when the target is met."""
    miss = np.abs(rtl - expected)
    bad = np.nonzero(miss > TOLERANCE_LSB)[0]
    total = len(rtl)
    within = total - len(bad)
    fraction = within / total
    passed = within * 100 >= PASS_PERCENT * total
    if quiet:
        return passed
    print(f"accuracy: {total} clusters, {within} within {TOLERANCE_LSB} LSB ({100.0 * fraction:.3f}%)")
    print(f"accuracy: worst miss {int(miss.max())} LSB")
    for index in bad[:MAX_MISSES_PRINTED]:
        print(f"  miss row {index}: rtl {rtl[index]} reference {expected[index]} "
              f"E {raw_energy[index]} z {z[index]:+.6f}")
    if len(bad) > MAX_MISSES_PRINTED:
        print(f"  ... {len(bad) - MAX_MISSES_PRINTED} more misses, {len(bad)} in all")
    print(f"{'PASS' if passed else 'FAIL'} accuracy: target {PASS_PERCENT}% "
          f"within {TOLERANCE_LSB} LSB")
    return passed


def selftest():
    """Hand-worked values and a planted miss, without a CSV."""
    failures = 0

    def check(what, got, want):
        nonlocal failures
        ok = np.array_equal(np.asarray(got), np.asarray(want))
        print(f"  {'ok  ' if ok else 'FAIL'} {what}: {got}")
        failures += 0 if ok else 1

    print("accuracy self-test")
    check("rhe ties", rhe([5, 7, -5, -7, 6, 10, -6, 9, 11], [1, 1, 1, 1, 2, 2, 2, 2, 2]).tolist(),
          [2, 4, -2, -4, 2, 2, -2, 2, 3])
    check("rhe shift 0", rhe([-3], [0]).tolist(), [-3])

    constants = {}
    for j in range(L1_N):
        for i in range(L1_IN):
            constants[OFS_L1W + 24 * j + i] = 0
        constants[OFS_L1R + 5 * j], constants[OFS_L1R + 5 * j + 2], constants[OFS_L1R + 5 * j + 4] = 0, 0, 0
    for j in range(L2_N):
        for i in range(L2_IN):
            constants[OFS_L2W + 32 * j + i] = 0
        constants[OFS_L2R + 5 * j], constants[OFS_L2R + 5 * j + 2], constants[OFS_L2R + 5 * j + 4] = 0, 0, 0
    for o in range(HEAD_N):
        for i in range(HEAD_IN):
            constants[OFS_HW + 16 * o + i] = 0
        constants[OFS_HR + 5 * o], constants[OFS_HR + 5 * o + 2], constants[OFS_HR + 5 * o + 4] = 0, 0, 0
    network = Network(constants)
    features = np.zeros((5, NUM_FEAT), dtype=np.int64)
    energy = np.array([1000, 5, 7, 70000, 123457], dtype=np.int64)
    eshift = np.array([0, 1, 1, 0, 2], dtype=np.int64)
    expected, _ = reference(network, features, energy, eshift, False)
    check("zero weights give exp(0)", expected.tolist(), [1000, 2, 4, 65535, 30864])

    # Head bias 16384 with M = 1, S = 0 makes z = 0.5
    constants[OFS_HR] = 16384
    constants[OFS_HR + 2] = 1
    network = Network(constants)
    expected, z = reference(network, features, energy, eshift, False)
    check("z from the head bias", z.tolist(), [0.5] * 5)
    check("E exp(0.5) / 2^k", expected.tolist(),
          np.clip(np.rint(energy * np.exp(0.5) / 2.0**eshift), 0, 65535).astype(int).tolist())
    linear, _ = reference(network, features, energy, eshift, True)
    check("linear factor", linear.tolist(), [1500, 4, 5, 65535, 46296])

    # A miss of 3 LSB on one row of 100 still passes, on two of 100 it fails
    rtl = np.full(100, 500, dtype=np.int64)
    ref = rtl.copy()
    ref[3] += 3
    check("one miss in 100 passes", compare(rtl, ref, rtl, np.zeros(100), quiet=True), True)
    ref[4] -= 3
    check("two misses in 100 fail", compare(rtl, ref, rtl, np.zeros(100), quiet=True), False)

    print(f"{'PASS' if failures == 0 else 'FAIL'} accuracy self-test")
    return failures == 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("csv", nargs="?", help="clusters from the accuracy test")
    parser.add_argument("bank", nargs="?", help="bank image in use (.bank)")
    parser.add_argument("--no-exp", action="store_true", help="linear correction of the AA_NO_EXP build")
    parser.add_argument("--selftest", action="store_true", help="run the self-check without a CSV")
    args = parser.parse_args()

    if args.selftest:
        return 0 if selftest() else 1
    if not args.csv or not args.bank:
        parser.error("a CSV and a bank file are needed")

    try:
        print(f"accuracy: reading {args.bank}")
        network = Network(load_bank(args.bank))
        print(f"accuracy: reading {args.csv}")
        rtl, raw_energy, eshift, features = read_csv(args.csv)
        if features.min() < -512 or features.max() > 511:
            raise ValueError("a feature lies outside -512 to 511")
        print("accuracy: evaluating the network")
        expected, z = reference(network, features, raw_energy, eshift, args.no_exp)
    except (OSError, ValueError) as error:
        print(f"FAIL accuracy: {error}")
        return 1
    return 0 if compare(rtl, expected, raw_energy, z) else 1


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Corrected-energy accuracy and exact U and V against a float64 evaluation of the quantized network."""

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
HEAD_N, HEAD_IN = 4, 16
HEAD_PAIR = 2
HEAD_CORR, HEAD_QUAL, HEAD_DU, HEAD_DV = 0, 1, 2, 3
OFS_L1W, OFS_L1R = 0x0300, 0x0600
OFS_L2W, OFS_L2R = 0x0700, 0x0900
OFS_HW, OFS_HR = 0x0980, 0x09A0
OFS_HWP, OFS_HRP = 0x09C0, 0x09E0
REQ_STRIDE = 5

POS_MIN, POS_MAX = -512, 511
MEAN_MAX = (1 << 9) - 1
CENTROID_MAX = 63

ENERGY_COLUMNS = ["rtl_eout", "raw_energy", "eshift"] + [f"f{i}" for i in range(NUM_FEAT)]
POSITION_COLUMNS = ["rtl_u", "rtl_v", "ubar", "vbar"]


def signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


def head_row(output):
    """Offset of WH[output][0]; the position outputs sit above OUT."""
    if output < HEAD_PAIR:
        return OFS_HW + HEAD_IN * output
    return OFS_HWP + HEAD_IN * (output - HEAD_PAIR)


def head_group(output):
    """Offset of BH[output], followed by MH and SH."""
    if output < HEAD_PAIR:
        return OFS_HR + REQ_STRIDE * output
    return OFS_HRP + REQ_STRIDE * (output - HEAD_PAIR)


def position_offsets():
    """First offsets of every constant of the position rows and entries."""
    offsets = []
    for output in range(HEAD_PAIR, HEAD_N):
        offsets += [head_row(output) + i for i in range(HEAD_IN)]
        group = head_group(output)
        offsets += [group, group + 2, group + 4]
    return offsets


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
        # A bank file of an older revision has no position constants. It is read
        # as the image padded with zeros, which is what the block holds after
        # such an image is written whole.
        present = [offset in constants for offset in position_offsets()]
        if any(present) and not all(present):
            missing = [f"{offset:04X}" for offset, found in zip(position_offsets(), present) if not found]
            raise ValueError(f"bank file lists only part of the position constants, missing {', '.join(missing[:8])}")
        self.padded = not any(present)
        constants = dict(constants)
        if self.padded:
            for offset in position_offsets():
                constants[offset] = 0

        def get(offset):
            if offset not in constants:
                raise ValueError(f"bank file has no constant at offset {offset:04X}")
            return constants[offset]

        def weights(base, rows, cols):
            return np.array([[signed(get(base + cols * j + i), 8) for i in range(cols)]
                             for j in range(rows)], dtype=np.int64)

        def requant(base, rows):
            return np.array([(signed(get(base + REQ_STRIDE * j), 16), get(base + REQ_STRIDE * j + 2) & 0xFFF,
                              get(base + REQ_STRIDE * j + 4) & 0x1F)
                             for j in range(rows)], dtype=np.int64)

        self.w1, self.r1 = weights(OFS_L1W, L1_N, L1_IN), requant(OFS_L1R, L1_N)
        self.w2, self.r2 = weights(OFS_L2W, L2_N, L2_IN), requant(OFS_L2R, L2_N)
        self.wh = np.vstack([weights(head_row(output), 1, HEAD_IN) for output in range(HEAD_N)])
        self.rh = np.vstack([requant(head_group(output), 1) for output in range(HEAD_N)])

    def head(self, features):
        """z, q, du and dv of every row, and the clips of du and dv."""
        act1 = np.maximum(requantize(features, self.w1, self.r1, -512, 511), 0)
        act2 = np.maximum(requantize(act1, self.w2, self.r2, -512, 511), 0)
        z = requantize(act2, self.wh[HEAD_CORR:HEAD_CORR + 1], self.rh[HEAD_CORR:HEAD_CORR + 1], -32768, 32767)
        q = requantize(act2, self.wh[HEAD_QUAL:HEAD_QUAL + 1], self.rh[HEAD_QUAL:HEAD_QUAL + 1], -512, 511)
        pos = requantize(act2, self.wh[HEAD_DU:HEAD_DV + 1], self.rh[HEAD_DU:HEAD_DV + 1], None, None)
        clip = (pos < POS_MIN) | (pos > POS_MAX)
        pos = np.clip(pos, POS_MIN, POS_MAX)
        return {"z": z[:, 0], "q": q[:, 0], "du": pos[:, 0], "dv": pos[:, 1],
                "du_clip": clip[:, 0], "dv_clip": clip[:, 1]}

    def log_correction(self, features):
        """z of every row, signed Q15, with the integer rules of the network."""
        return self.head(features)["z"]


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
    """Rounded outputs, saturated unless lo and hi are None."""
    acc = inputs @ weights.T + table[:, 0]
    if np.abs(acc).max(initial=0) >= 1 << 23:
        raise ValueError("an accumulator leaves the signed 24-bit range")
    rounded = rhe(acc * table[:, 1], table[:, 2])
    if lo is None:
        return rounded
    return np.clip(rounded, lo, hi)


def centroid(mean, delta):
    """sat(floor((mean + delta) / 8), 0, 63); >> on int64 is the floor."""
    total = np.asarray(mean, dtype=np.int64) + np.asarray(delta, dtype=np.int64)
    return np.clip(total >> 3, 0, CENTROID_MAX)


def reference(network, features, raw_energy, eshift, linear):
    """Corrected energy in float64, rounded once half to even, saturated."""
    z = network.log_correction(features).astype(np.float64) / 32768.0
    factor = 1.0 + z if linear else np.exp(z)
    exact = raw_energy.astype(np.float64) * factor / np.exp2(eshift.astype(np.float64))
    return np.clip(np.rint(exact), 0, 65535).astype(np.int64), z


def read_csv(path):
    """Columns by name; the position columns follow the features, all four in any order, or none."""
    with open(path, encoding="ascii", newline="") as handle:
        reader = csv.reader(handle)
        header = next(reader, None)
        columns = [name.strip() for name in header] if header is not None else None
        if (columns is None or columns[:len(ENERGY_COLUMNS)] != ENERGY_COLUMNS
                or sorted(columns[len(ENERGY_COLUMNS):]) not in ([], sorted(POSITION_COLUMNS))):
            raise ValueError(f"{path}: header must be {','.join(ENERGY_COLUMNS)}, "
                             f"optionally followed by {','.join(POSITION_COLUMNS)} in any order")
        rows = []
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
    table = {name: data[:, index] for index, name in enumerate(columns) if not name.startswith("f")}
    table["features"] = data[:, 3:3 + NUM_FEAT]
    return table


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


def compare_position(table, head, quiet=False):
    """U and V of every row exactly; returns True when all match."""
    want_u = centroid(table["ubar"], head["du"])
    want_v = centroid(table["vbar"], head["dv"])
    bad = np.nonzero((table["rtl_u"] != want_u) | (table["rtl_v"] != want_v))[0]
    if quiet:
        return len(bad) == 0
    total = len(want_u)
    du, dv = head["du"], head["dv"]
    print(f"position: du from {int(du.min())} to {int(du.max())}, dv from {int(dv.min())} to {int(dv.max())}")
    print(f"position: du at -512 / 511 on {int((du == POS_MIN).sum())} / {int((du == POS_MAX).sum())} clusters, "
          f"dv on {int((dv == POS_MIN).sum())} / {int((dv == POS_MAX).sum())}, "
          f"POS_SAT on {int((head['du_clip'] | head['dv_clip']).sum())}")
    print(f"position: U at 0 / 63 on {int((want_u == 0).sum())} / {int((want_u == CENTROID_MAX).sum())} clusters, "
          f"V on {int((want_v == 0).sum())} / {int((want_v == CENTROID_MAX).sum())}, "
          f"U differs from ubar >> 3 on {int((want_u != table['ubar'] >> 3).sum())}, "
          f"V from vbar >> 3 on {int((want_v != table['vbar'] >> 3).sum())}")
    print(f"position: {total} clusters, {total - len(bad)} with U and V exact")
    for index in bad[:MAX_MISSES_PRINTED]:
        print(f"  mismatch row {index}: rtl U {table['rtl_u'][index]} V {table['rtl_v'][index]}, "
              f"reference U {want_u[index]} V {want_v[index]} "
              f"(ubar {table['ubar'][index]} du {du[index]}, vbar {table['vbar'][index]} dv {dv[index]})")
    if len(bad) > MAX_MISSES_PRINTED:
        print(f"  ... {len(bad) - MAX_MISSES_PRINTED} more mismatches, {len(bad)} in all")
    print(f"{'PASS' if len(bad) == 0 else 'FAIL'} position: U and V exact on every cluster")
    return len(bad) == 0


def empty_constants():
    """Every constant of the network at zero, position rows included."""
    constants = {}
    for j in range(L1_N):
        for i in range(L1_IN):
            constants[OFS_L1W + L1_IN * j + i] = 0
        for k in (0, 2, 4):
            constants[OFS_L1R + REQ_STRIDE * j + k] = 0
    for j in range(L2_N):
        for i in range(L2_IN):
            constants[OFS_L2W + L2_IN * j + i] = 0
        for k in (0, 2, 4):
            constants[OFS_L2R + REQ_STRIDE * j + k] = 0
    for output in range(HEAD_N):
        for i in range(HEAD_IN):
            constants[head_row(output) + i] = 0
        for k in (0, 2, 4):
            constants[head_group(output) + k] = 0
    return constants


def selftest():
    """Hand-worked values and planted misses, without a CSV."""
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

    constants = empty_constants()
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

    # Position rule, the carry of the low three bits and the clips at 0 and 63
    check("U rule", centroid([7, 7, 8, 0, 7, 448, 504, 511, 100, 100, 0],
                             [1, 0, -1, -1, -8, 511, 7, 0, -5, -101, -512]).tolist(),
          [1, 0, 0, 0, 0, 63, 63, 63, 11, 0, 0])

    # du and dv from the biases of outputs 2 and 3: limits, clips and ties
    cases = [(511, 1, 0), (512, 1, 0), (-512, 1, 0), (-513, 1, 0), (1023, 1, 1), (-1025, 1, 1),
             (-1027, 1, 1), (5, 1, 1), (-3, 1, 1), (6, 1, 2)]
    want = [511, 511, -512, -512, 511, -512, -512, 2, -2, 2]
    clips = [False, True, False, True, True, False, True, False, False, False]
    for output, key in ((HEAD_DU, "du"), (HEAD_DV, "dv")):
        other = "dv" if key == "du" else "du"
        got, got_clip, leaks = [], [], 0
        for bias, mult, shift in cases:
            constants = empty_constants()
            group = head_group(output)
            constants[group], constants[group + 2], constants[group + 4] = bias & 0xFFFF, mult, shift
            head = Network(constants).head(np.zeros((1, NUM_FEAT), dtype=np.int64))
            got.append(int(head[key][0]))
            got_clip.append(bool(head[key + "_clip"][0]))
            leaks += int(head[other][0] != 0 or head[other + "_clip"][0] or head["z"][0] != 0 or head["q"][0] != 0)
        check(f"{key} limits and ties", got, want)
        check(f"{key} clips", got_clip, clips)
        check(f"{key} bias reaches no other output", leaks, 0)

    # Row 2 and row 3 read at 0x09C0 and 0x09D0 on the activation of neuron 0
    constants = empty_constants()
    constants[OFS_L1W] = 1
    constants[OFS_L1R + 2] = 1
    constants[OFS_L2W] = 1
    constants[OFS_L2R + 2] = 1
    constants[0x09C0] = 2
    constants[0x09E0], constants[0x09E2], constants[0x09E4] = 3, 1, 2
    constants[0x09D0] = 0x81
    constants[0x09E5], constants[0x09E7], constants[0x09E9] = 0xFFFB, 1, 0
    head = Network(constants).head(np.array([[111] + [0] * (NUM_FEAT - 1), [3] + [0] * (NUM_FEAT - 1)]))
    check("du from row 2", head["du"].tolist(), [56, 2])
    check("dv from row 3", head["dv"].tolist(), [-512, -386])
    check("dv clip", head["dv_clip"].tolist(), [True, False])
    check("z and q untouched", (head["z"].tolist(), head["q"].tolist()), ([0, 0], [0, 0]))

    # A bank without position constants reads as padded, one with part of them fails
    constants = empty_constants()
    for offset in position_offsets():
        del constants[offset]
    network = Network(constants)
    check("older bank read as padded", network.padded, True)
    table = {"ubar": np.array([7, 448, 0]), "vbar": np.array([300, 9, 63]),
             "rtl_u": np.array([0, 56, 0]), "rtl_v": np.array([37, 1, 7])}
    head = network.head(np.zeros((3, NUM_FEAT), dtype=np.int64))
    check("zero rows give ubar >> 3", compare_position(table, head, quiet=True), True)
    table["rtl_u"] = np.array([1, 56, 0])
    check("a planted U mismatch fails", compare_position(table, head, quiet=True), False)
    constants[position_offsets()[0]] = 0
    try:
        Network(constants)
        check("part of the position constants fails", False, True)
    except ValueError:
        check("part of the position constants fails", True, True)

    print(f"{'PASS' if failures == 0 else 'FAIL'} accuracy self-test")
    return failures == 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("csv", nargs="?", help="clusters from the accuracy test")
    parser.add_argument("bank", nargs="?", help="bank image in use (.bank)")
    parser.add_argument("--no-exp", action="store_true", help="linear correction of the AA_NO_EXP build")
    parser.add_argument("--position", action="store_true",
                        help="require the position columns and check U and V")
    parser.add_argument("--selftest", action="store_true", help="run the self-check without a CSV")
    args = parser.parse_args()

    if args.selftest:
        return 0 if selftest() else 1
    if not args.csv or not args.bank:
        parser.error("a CSV and a bank file are needed")

    try:
        print(f"accuracy: reading {args.bank}")
        network = Network(load_bank(args.bank))
        if network.padded:
            print("accuracy: the bank file has no position constants, read as zero")
        print(f"accuracy: reading {args.csv}")
        table = read_csv(args.csv)
        features = table["features"]
        if features.min() < -512 or features.max() > 511:
            raise ValueError("a feature lies outside -512 to 511")
        has_position = "rtl_u" in table
        if args.position and not has_position:
            raise ValueError(f"{args.csv} has no position columns {','.join(POSITION_COLUMNS)}")
        if has_position:
            for name in ("ubar", "vbar"):
                if table[name].min() < 0 or table[name].max() > MEAN_MAX:
                    raise ValueError(f"{name} lies outside 0 to {MEAN_MAX}")
        print("accuracy: evaluating the network")
        expected, z = reference(network, features, table["raw_energy"], table["eshift"], args.no_exp)
        head = network.head(features) if has_position else None
    except (OSError, ValueError) as error:
        print(f"FAIL accuracy: {error}")
        return 1

    passed = compare(table["rtl_eout"], expected, table["raw_energy"], z)
    if has_position:
        passed = compare_position(table, head) and passed
    else:
        print("accuracy: the table has no position columns, so U and V are not checked in this run")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())

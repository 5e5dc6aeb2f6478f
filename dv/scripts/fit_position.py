#!/usr/bin/env python3
"""Position rows of the head fitted on generated showers, and their residual."""

import argparse
import io
import subprocess
import sys

import numpy as np

NUM_FEAT = 24
L1_N, L1_IN = 32, 24
L2_N, L2_IN = 16, 32
OFS_L1W, OFS_L1R = 0x0300, 0x0600
OFS_L2W, OFS_L2R = 0x0700, 0x0900
HEAD_IN = 16
POS_OUTPUTS = (2, 3)
OFS_HWP, OFS_HRP = 0x09C0, 0x09E0
POS_MIN, POS_MAX = -512, 511
FIELD_MAX = 63
WEIGHT_MAX = 127
BIAS_MAX = (1 << 15) - 1
MULT_MAX = (1 << 12) - 1
SHIFT_MAX = 31
ACC_LIMIT = 1 << 23

# Showers of the fit, kept apart from the seeds of the accuracy run (1 and 2)
FIT_SEED = 101
FIT_CLUSTERS = 100000
RESIDUAL_SEED = 1
RESIDUAL_CLUSTERS = 100000

# A cluster is matched to a shower whose centre lies within one step of its seed
MATCH_DISTANCE = 1


def showers(helper, bank, seed, clusters):
    """Clusters of the two generator modes, as the accuracy run draws them."""
    tables = []
    for mode, mode_seed in ((0, seed), (1, seed + 1)):
        print(f"position: {clusters // 2} clusters of mode {mode}, seed {mode_seed}")
        run = subprocess.run([helper, bank, str(mode_seed), str(mode), str(clusters // 2)],
                             capture_output=True, text=True, check=False)
        if run.returncode != 0:
            raise RuntimeError(f"{helper} failed: {run.stderr.strip()}")
        table = np.genfromtxt(io.StringIO(run.stdout), delimiter=",", names=True, dtype=np.int64)
        if table.size != clusters // 2:
            raise RuntimeError(f"{helper} wrote {table.size} clusters, expected {clusters // 2}")
        tables.append(table)
    table = np.concatenate(tables)
    matched = (table["distance"] >= 0) & (table["distance"] <= MATCH_DISTANCE)
    print(f"position: {int(matched.sum())} of {table.size} clusters lie within {MATCH_DISTANCE} step "
          "of a shower centre")
    return table, matched


def activations(table):
    return np.stack([table[f"a{i}"] for i in range(HEAD_IN)], axis=1)


def rhe(p, shift):
    """p / 2^shift rounded half to even, on int64."""
    p = np.asarray(p, dtype=np.int64)
    if shift == 0:
        return p
    q = p >> shift
    r = p - (q << shift)
    half = np.int64(1) << (shift - 1)
    return q + ((r > half) | ((r == half) & ((q & 1) == 1)))


def head_output(acts, row):
    """du or dv with the integer rule of the head, and its clip flag."""
    weights, bias, mult, shift = row
    acc = acts @ np.asarray(weights, dtype=np.int64) + bias
    if np.abs(acc).max(initial=0) >= ACC_LIMIT:
        raise ValueError("a position accumulator leaves the signed 24-bit range")
    value = rhe(acc * mult, shift)
    return np.clip(value, POS_MIN, POS_MAX), (value < POS_MIN) | (value > POS_MAX)


def field(mean, correction):
    """U or V: floor((mean + correction) / 8) held to the 6-bit field."""
    return np.clip((mean + correction) >> 3, 0, FIELD_MAX)


def quantize(weights, bias):
    """Signed 8-bit weights, 16-bit bias, 12-bit multiplier and a shift."""
    scale = max(np.abs(weights).max() / WEIGHT_MAX, abs(bias) / BIAS_MAX)
    shift = SHIFT_MAX
    while shift > 0 and np.ceil(scale * (1 << shift)) > MULT_MAX:
        shift -= 1
    mult = int(np.ceil(scale * (1 << shift)))
    if not 1 <= mult <= MULT_MAX:
        raise ValueError(f"no multiplier fits the scale {scale}")
    step = mult / (1 << shift)
    qweights = np.clip(np.rint(weights / step), -WEIGHT_MAX, WEIGHT_MAX).astype(np.int64)
    qbias = int(np.clip(np.rint(bias / step), -BIAS_MAX - 1, BIAS_MAX))
    return [qweights, qbias, mult, shift]


def fit_row(acts, target):
    """Least squares on the activations, then the bias refitted on the integer output."""
    design = np.hstack([acts.astype(np.float64), np.ones((len(acts), 1))])
    solution, *_ = np.linalg.lstsq(design, target.astype(np.float64), rcond=None)
    row = quantize(solution[:HEAD_IN], solution[HEAD_IN])

    # Shift the bias by the mean miss of the integer rule, twice
    for _ in range(2):
        output, _ = head_output(acts, row)
        step = row[2] / (1 << row[3])
        row[1] = int(np.clip(row[1] + np.rint(np.mean(target - output) / step), -BIAS_MAX - 1, BIAS_MAX))
    return row


def rms_cells(field_value, truth):
    """RMS distance in cells from the centre of the field's bin to the true position."""
    return float(np.sqrt(np.mean(((field_value + 0.5) / 8.0 - truth) ** 2)))


def read_constants(path):
    constants = {}
    with open(path, encoding="ascii") as handle:
        for line in handle:
            text = line.strip()
            if text and not text.startswith("#"):
                offset, value = text.split()
                constants[int(offset, 16)] = int(value, 16)
    return constants


def signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


def layer_two(constants, features):
    """Activations of layer two from the standardized features, with the integer rules."""
    def layer(inputs, weight_base, table_base, rows, cols):
        weights = np.array([[signed(constants.get(weight_base + cols * j + i, 0), 8) for i in range(cols)]
                            for j in range(rows)], dtype=np.int64)
        table = np.array([(signed(constants.get(table_base + 5 * j, 0), 16), constants.get(table_base + 5 * j + 2, 0),
                           constants.get(table_base + 5 * j + 4, 0)) for j in range(rows)], dtype=np.int64)
        acc = inputs @ weights.T + table[:, 0]
        if np.abs(acc).max(initial=0) >= ACC_LIMIT:
            raise ValueError("a hidden accumulator leaves the signed 24-bit range")
        out = np.empty_like(acc)
        for j in range(rows):
            out[:, j] = rhe(acc[:, j] * table[j, 1], int(table[j, 2]))
        return np.maximum(np.clip(out, POS_MIN, POS_MAX), 0)

    act1 = layer(features, OFS_L1W, OFS_L1R, L1_N, L1_IN)
    return layer(act1, OFS_L2W, OFS_L2R, L2_N, L2_IN)


def read_rows(path):
    constants = read_constants(path)
    rows = []
    for number in range(len(POS_OUTPUTS)):
        weights = np.array([signed(constants.get(OFS_HWP + HEAD_IN * number + i, 0), 8)
                            for i in range(HEAD_IN)], dtype=np.int64)
        base = OFS_HRP + 5 * number
        rows.append([weights, signed(constants.get(base, 0), 16), constants.get(base + 2, 0),
                     constants.get(base + 4, 0)])
    return rows


def command_fit(args):
    table, matched = showers(args.helper, args.base, FIT_SEED, FIT_CLUSTERS)
    acts = activations(table)[matched]
    rows = []
    for axis in ("u", "v"):
        target = 64 * table[f"true_{axis}"][matched] - table[f"{axis}bar"][matched]
        row = fit_row(acts, target)
        output, clipped = head_output(acts, row)
        print(f"position: d{axis} weights {row[0].tolist()} bias {row[1]} M {row[2]} S {row[3]}")
        print(f"position: d{axis} fit RMS miss {np.sqrt(np.mean((target - output) ** 2)) / 64:.4f} cell, "
              f"{int(clipped.sum())} clipped")
        rows.append(row)

    print(f"position: writing {args.out}")
    with open(args.base, encoding="ascii") as handle:
        base_lines = [line.rstrip("\n") for line in handle if not line.startswith("#")]
    with open(args.out, "w", encoding="ascii") as handle:
        handle.write(f"# Generated by dv/scripts/fit_position.py (make pos-fit) from {args.base_name}, position rows fitted on "
                     f"{FIT_CLUSTERS} clusters of generator seeds {FIT_SEED} and {FIT_SEED + 1}\n")
        for line in base_lines:
            handle.write(line + "\n")
        for number, row in enumerate(rows):
            for i, weight in enumerate(row[0]):
                handle.write(f"{OFS_HWP + HEAD_IN * number + i:04X} {int(weight) & 0xFF:X}\n")
        for number, row in enumerate(rows):
            base = OFS_HRP + 5 * number
            handle.write(f"{base:04X} {row[1] & 0xFFFF:X}\n")
            handle.write(f"{base + 2:04X} {row[2]:X}\n")
            handle.write(f"{base + 4:04X} {row[3]:X}\n")
    return 0


def command_residual(args):
    rows = read_rows(args.bank)
    table, matched = showers(args.helper, args.bank, RESIDUAL_SEED, RESIDUAL_CLUSTERS)
    acts = activations(table)
    failures = 0

    print(f"position: RMS residual against the true shower position, {int(matched.sum())} clusters "
          f"of seeds {RESIDUAL_SEED} and {RESIDUAL_SEED + 1}, the bin centre of U and V")
    print("position:   axis  plain centroid  with the head   (cells)")
    for axis, row in zip(("u", "v"), rows):
        mean = table[f"{axis}bar"]
        correction, clipped = head_output(acts, row)
        corrected = field(mean, correction)
        plain = mean >> 3

        # Hold the model to the same rule on every cluster
        differ = int(np.count_nonzero((table[f"model_d{axis}"] != correction) |
                                      (table[f"model_{axis}"] != corrected)))
        if differ:
            failures += 1
            print(f"FAIL position: the model's d{axis} or {axis.upper()} differs from the rule of the head "
                  f"on {differ} of {table.size} clusters")

        truth = table[f"true_{axis}"][matched]
        print(f"position:   {axis.upper()}     {rms_cells(plain[matched], truth):.4f}          "
              f"{rms_cells(corrected[matched], truth):.4f}          ({int(clipped.sum())} clipped)")
    print(f"{'PASS' if failures == 0 else 'FAIL'} position residual")
    return 0 if failures == 0 else 1


def command_table(args):
    """U and V that the RTL sent, against NumPy and against the true shower position."""
    rows = read_rows(args.bank)
    print(f"position: reading {args.table}")
    sent = np.genfromtxt(args.table, delimiter=",", names=True, dtype=np.int64)
    if sent.size == 0:
        raise ValueError(f"{args.table}: no clusters")
    sent = np.atleast_1d(sent)
    features = np.stack([sent[f"f{i}"] for i in range(NUM_FEAT)], axis=1)
    acts = layer_two(read_constants(args.bank), features)
    failures = 0

    # Check every sent U and V against the integer rule in NumPy
    corrected = {}
    for axis, row in zip(("u", "v"), rows):
        correction, _ = head_output(acts, row)
        corrected[axis] = field(sent[f"{axis}bar"], correction)
        differ = np.nonzero(corrected[axis] != sent[f"rtl_{axis}"])[0]
        print(f"position: {sent.size - differ.size} of {sent.size} sent {axis.upper()} equal NumPy")
        for index in differ[:10]:
            print(f"  miss row {index}: sent {sent[f'rtl_{axis}'][index]} NumPy {corrected[axis][index]} "
                  f"{axis}bar {sent[f'{axis}bar'][index]}")
        failures += differ.size != 0

    # Find each sent cluster among the model's clusters of the same showers
    table, _ = showers(args.helper, args.bank, args.seed, 2 * sent.size)
    columns = ["raw_energy", "ubar", "vbar"] + [f"f{i}" for i in range(NUM_FEAT)]
    truth = {}
    for number in range(table.size):
        key = tuple(int(table[name][number]) for name in columns)
        entry = (int(table["distance"][number]), int(table["true_u"][number]), int(table["true_v"][number]))
        truth[key] = entry if truth.get(key, entry) == entry else None
    found = [truth.get(tuple(int(sent[name][number]) for name in columns), False) for number in range(sent.size)]
    missing = sum(entry is False for entry in found)
    ambiguous = sum(entry is None for entry in found)
    if missing:
        failures += 1
        print(f"FAIL position: {missing} sent clusters are not among the model's clusters of seeds "
              f"{args.seed} and {args.seed + 1}")
    use = np.array([bool(entry) and 0 <= entry[0] <= MATCH_DISTANCE for entry in found])
    true_position = {"u": np.array([entry[1] if use[n] else 0 for n, entry in enumerate(found)]),
                     "v": np.array([entry[2] if use[n] else 0 for n, entry in enumerate(found)])}
    print(f"position: {int(use.sum())} of {sent.size} sent clusters lie within {MATCH_DISTANCE} step of a shower "
          f"centre, {ambiguous} left out as ambiguous")
    if not use.any():
        raise ValueError("no sent cluster has a true position")

    print("position: RMS residual of the sent words against the true shower position, the bin centre of U and V")
    print("position:   axis  plain centroid  with the head   (cells)")
    for axis in ("u", "v"):
        plain = sent[f"{axis}bar"][use] >> 3
        print(f"position:   {axis.upper()}     {rms_cells(plain, true_position[axis][use]):.4f}          "
              f"{rms_cells(sent[f'rtl_{axis}'][use], true_position[axis][use]):.4f}")
    print(f"{'PASS' if failures == 0 else 'FAIL'} position table")
    return 0 if failures == 0 else 1


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--helper", required=True, help="cluster table program (pos_showers)")
    commands = parser.add_subparsers(dest="command", required=True)
    fit = commands.add_parser("fit", help="fit the position rows and write a bank image")
    fit.add_argument("--base", required=True, help="bank of the rest of the network")
    fit.add_argument("--base-name", required=True, help="name of that bank in the header line")
    fit.add_argument("--out", required=True, help="bank image to write")
    residual = commands.add_parser("residual", help="RMS position residual of a bank")
    residual.add_argument("--bank", required=True, help="bank image with position rows")
    table = commands.add_parser("table", help="check and measure the position table of top_pos_accuracy")
    table.add_argument("--bank", required=True, help="bank image of the run")
    table.add_argument("--seed", type=int, required=True, help="seed of the run")
    table.add_argument("--table", required=True, help="position table of the run")
    args = parser.parse_args()
    commands_by_name = {"fit": command_fit, "residual": command_residual, "table": command_table}
    try:
        return commands_by_name[args.command](args)
    except (OSError, ValueError, RuntimeError) as error:
        print(f"FAIL position: {error}")
        return 1


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Weight sets for the testbench, written as bank images."""

import argparse
import os
import sys

import numpy as np

NUM_CELLS = 48
NUM_FEAT = 24
L1_N, L1_IN = 32, 24
L2_N, L2_IN = 16, 32
HEAD_N, HEAD_IN = 2, 16
POS_N = 2

OFS_GAIN = 0x0000
OFS_THR = 0x0060
OFS_SEED_THR = 0x00F0
OFS_NBR = 0x0100
OFS_FEAT = 0x0220
OFS_L1W = 0x0300
OFS_L1R = 0x0600
OFS_L2W = 0x0700
OFS_L2R = 0x0900
OFS_HW = 0x0980
OFS_HR = 0x09A0
OFS_QTHR = 0x09B0
OFS_ESHIFT = 0x09B2
OFS_HWP = 0x09C0
OFS_HRP = 0x09E0
OFS_LAST = 0x09E9

SEED_RANDOM_S1 = 20261
SEED_RANDOM_S2 = 40522
SEED_CALIBRATION = 7
SEED_POS_1 = 60783
SEED_POS_2 = 81044
SEED_POS_SMALL = 101305

# Centre and half-range of each raw feature, the 2nd to 98th percentile of
# physics-like showers from the project's shower generator
FEATURE_RANGES = [
    (185, 100), (172, 95), (131, 135), (121, 125),  # log energies
    (224, 224), (225, 224),  # centroid
    (37, 38), (37, 38), (23, 27),  # second moments
    (576, 470), (280, 300), (412, 430),  # ring fractions
    (10, 10), (3, 3.5), (6, 6.5),  # cell counts
    (4, 4), (4, 4), (1, 1.2), (2, 1.2),  # seed position, rank, seeds
    (0, 1), (0, 1),  # overflow, link error
    (206, 90), (117, 115), (0, 4),  # log total, log unclustered, saturated cells
]

FEATURE_TARGET = 400
HIDDEN_TARGET = 300

# Physics-like showers drive the head about half as hard as the synthetic
# calibration sample, so z is aimed wider than the wanted +-0.8.
HEAD_Z_TARGET = 1.6

# du and dv of the random position rows span about +-POS_TARGET on the
# calibration sample, so physics-like showers reach about half of it and a
# few clip at -512 or 511.
POS_TARGET = 700


def grid():
    """Coordinates (u, v) of every cell."""
    cells = []
    for v in range(8):
        for u in range(max(0, v - 4), min(7, v + 3) + 1):
            cells.append((u, v))
    return cells


def hex_row(cell, cells):
    u, v = cells[cell]
    row = 0
    for du, dv in ((1, 0), (-1, 0), (0, 1), (0, -1), (1, 1), (-1, -1)):
        if (u + du, v + dv) in cells:
            row |= 1 << cells.index((u + du, v + dv))
    return row


class Bank:
    """Every constant of one bank in layout order."""

    def __init__(self):
        cells = grid()
        self.gain = np.full(NUM_CELLS, 2048, dtype=np.int64)
        self.thr = np.zeros(NUM_CELLS, dtype=np.int64)
        self.seed_thr = 0
        self.nbr = [hex_row(i, cells) for i in range(NUM_CELLS)]
        self.feat_offset = np.zeros(NUM_FEAT, dtype=np.int64)
        self.feat_scale = np.zeros(NUM_FEAT, dtype=np.int64)
        self.feat_shift = np.zeros(NUM_FEAT, dtype=np.int64)
        self.w1 = np.zeros((L1_N, L1_IN), dtype=np.int64)
        self.r1 = np.zeros((L1_N, 3), dtype=np.int64)
        self.w2 = np.zeros((L2_N, L2_IN), dtype=np.int64)
        self.r2 = np.zeros((L2_N, 3), dtype=np.int64)
        self.wh = np.zeros((HEAD_N, HEAD_IN), dtype=np.int64)
        self.rh = np.zeros((HEAD_N, 3), dtype=np.int64)
        self.qthr = 0
        self.eshift = 0
        self.fill_above = False

        # Position rows (head outputs du and dv), written only for a set of
        # REVISION 0x03. A padded set writes them and the unused offsets below
        # them as zeros, so that an older image can be written whole.
        self.position = False
        self.padded = False
        self.whp = np.zeros((POS_N, HEAD_IN), dtype=np.int64)
        self.rhp = np.zeros((POS_N, 3), dtype=np.int64)
        self.act2_sample = None

    def constants(self):
        """(offset, bytes, value) for every constant, values as stored bits."""
        out = []

        def put(offset, size, width, value):
            stored = int(value) & ((1 << width) - 1)
            if self.fill_above:
                stored |= ((1 << (8 * size)) - 1) & ~((1 << width) - 1)
            out.append((offset, size, stored))

        def requant(base, table):
            for j, (bias, mult, shift) in enumerate(table):
                put(base + 5 * j, 2, 16, bias)
                put(base + 5 * j + 2, 2, 12, mult)
                put(base + 5 * j + 4, 1, 5, shift)

        for i in range(NUM_CELLS):
            put(OFS_GAIN + 2 * i, 2, 12, self.gain[i])
        for i in range(NUM_CELLS):
            put(OFS_THR + 3 * i, 3, 18, self.thr[i])
        put(OFS_SEED_THR, 3, 18, self.seed_thr)
        for i in range(NUM_CELLS):
            put(OFS_NBR + 6 * i, 6, 48, self.nbr[i])
        for k in range(NUM_FEAT):
            put(OFS_FEAT + 5 * k, 2, 16, self.feat_offset[k])
            put(OFS_FEAT + 5 * k + 2, 2, 12, self.feat_scale[k])
            put(OFS_FEAT + 5 * k + 4, 1, 5, self.feat_shift[k])
        for j in range(L1_N):
            for i in range(L1_IN):
                put(OFS_L1W + 24 * j + i, 1, 8, self.w1[j, i])
        requant(OFS_L1R, self.r1)
        for j in range(L2_N):
            for i in range(L2_IN):
                put(OFS_L2W + 32 * j + i, 1, 8, self.w2[j, i])
        requant(OFS_L2R, self.r2)
        for o in range(HEAD_N):
            for i in range(HEAD_IN):
                put(OFS_HW + 16 * o + i, 1, 8, self.wh[o, i])
        requant(OFS_HR, self.rh)
        put(OFS_QTHR, 2, 10, self.qthr)
        put(OFS_ESHIFT, 1, 4, self.eshift)
        if self.padded:
            for offset in range(OFS_ESHIFT + 1, OFS_HWP):
                out.append((offset, 1, 0))
        if self.position or self.padded:
            for o in range(POS_N):
                for i in range(HEAD_IN):
                    put(OFS_HWP + 16 * o + i, 1, 8, self.whp[o, i])
            requant(OFS_HRP, self.rhp)
            assert out[-1][0] == OFS_LAST
        return out

    def write(self, path, header):
        with open(path, "w", encoding="ascii") as handle:
            handle.write(f"# {header}\n")
            for offset, _size, value in self.constants():
                handle.write(f"{offset:04X} {value:X}\n")


def rhe(p, shift):
    """Round half to even of p / 2^shift, elementwise on int64."""
    p = np.asarray(p, dtype=np.int64)
    shift = np.asarray(shift, dtype=np.int64)
    q = p >> shift
    r = p - (q << shift)
    half = np.where(shift > 0, np.int64(1) << np.maximum(shift - 1, 0), 0)
    up = (shift > 0) & ((r > half) | ((r == half) & ((q & 1) == 1)))
    return np.where(shift > 0, q + up, p)


def multiplier_for(ratio):
    """M (2048 to 4095 where possible) and S with M / 2^S close to ratio."""
    shift = int(np.clip(np.floor(np.log2(4095.0 / ratio)), 0, 31))
    mult = int(np.clip(np.round(ratio * 2.0**shift), 1, 4095))
    return mult, shift


def layer(rng, inputs, neurons, centred):
    """Random weights, with the mean drive removed when inputs are not centred."""
    weights = np.clip(np.round(rng.normal(0.0, 45.0, (neurons, inputs.shape[1]))), -127, 127)
    if not centred:
        mean = inputs.mean(axis=0)
        for j in range(neurons):
            weights[j] -= np.round(weights[j] @ mean / (mean @ mean) * mean)
        weights = np.clip(weights, -127, 127)
    return weights.astype(np.int64)


def calibrate(inputs, weights, rng, target, centre_fraction):
    """Biases and requantization so that outputs span about +-target."""
    acc = inputs @ weights.T
    table = np.zeros((weights.shape[0], 3), dtype=np.int64)
    for j in range(weights.shape[0]):
        bias = int(np.clip(-np.median(acc[:, j]) + rng.normal(0.0, centre_fraction) * acc[:, j].std(),
                           -32768, 32767))
        spread = np.percentile(np.abs(acc[:, j] + bias), 98)
        mult, shift = multiplier_for(target / max(spread, 1.0))
        table[j] = (bias, mult, shift)
    return table


def requantize(inputs, weights, table, lo, hi):
    acc = inputs @ weights.T + table[:, 0]
    return np.clip(rhe(acc * table[:, 1], table[:, 2]), lo, hi)


def random_set(seed, eshift, seed_thr):
    rng = np.random.default_rng(seed)
    bank = Bank()
    bank.gain = rng.integers(1700, 2400, NUM_CELLS)
    bank.thr = rng.integers(0, 9, NUM_CELLS)
    bank.seed_thr = seed_thr

    # Standardization to about +-FEATURE_TARGET
    for k, (centre, half) in enumerate(FEATURE_RANGES):
        half *= rng.uniform(1.0, 1.15)
        mult, shift = multiplier_for(FEATURE_TARGET / half)
        bank.feat_offset[k] = int(round(centre * rng.uniform(0.95, 1.05)))
        bank.feat_scale[k] = mult
        bank.feat_shift[k] = shift

    # Network calibrated on synthetic standardized features
    sample = np.random.default_rng(SEED_CALIBRATION + seed).normal(0.0, FEATURE_TARGET / 2, (20000, L1_IN))
    sample = np.clip(np.round(sample), -512, 511).astype(np.int64)
    bank.w1 = layer(rng, sample, L1_N, True)
    bank.r1 = calibrate(sample, bank.w1, rng, HIDDEN_TARGET, 0.3)
    act1 = np.maximum(requantize(sample, bank.w1, bank.r1, -512, 511), 0)
    bank.w2 = layer(rng, act1, L2_N, False)
    bank.r2 = calibrate(act1, bank.w2, rng, HIDDEN_TARGET, 0.3)
    act2 = np.maximum(requantize(act1, bank.w2, bank.r2, -512, 511), 0)
    bank.wh = layer(rng, act2, HEAD_N, False)
    bank.rh[0] = calibrate(act2, bank.wh[0:1], rng, HEAD_Z_TARGET * 32768, 0.0)[0]
    quality = calibrate(act2, bank.wh[1:2], rng, 250.0, 0.0)[0]
    quality[0] = int(np.clip(quality[0] + 150 * (1 << int(quality[2])) // int(quality[1]), -32768, 32767))
    bank.rh[1] = quality
    q = requantize(act2, bank.wh[1:2], bank.rh[1:2], -512, 511)[:, 0]
    bank.qthr = int(np.percentile(q, 5))
    bank.eshift = eshift
    bank.act2_sample = act2
    return bank


def pm127_set():
    bank = Bank()

    # Every feature clips, even ones high and odd ones low
    for k in range(NUM_FEAT):
        bank.feat_offset[k] = -32768 if k % 2 == 0 else 32767
        bank.feat_scale[k] = 4095
        bank.feat_shift[k] = 0
    sign_f = np.array([1 if i % 2 == 0 else -1 for i in range(L1_IN)])

    def pattern(neurons, inputs, sign_in):
        weights = np.zeros((neurons, inputs), dtype=np.int64)
        for j in range(neurons):
            for i in range(inputs):
                if j % 4 == 0:
                    weights[j, i] = 127 * sign_in[i]
                elif j % 4 == 1:
                    weights[j, i] = -127 * sign_in[i]
                elif j % 4 == 2:
                    weights[j, i] = 127
                else:
                    weights[j, i] = 127 if (i * j) % 3 else -127
        return weights

    def requant_table(neurons):
        table = np.zeros((neurons, 3), dtype=np.int64)
        for j in range(neurons):
            bias = (32767, -32768, 1000, -1000)[j % 4]
            mult, shift = ((4095, 31), (4095, 0), (2048, 23))[j % 3]
            table[j] = (bias, mult, shift)
        return table

    bank.w1 = pattern(L1_N, L1_IN, sign_f)
    bank.r1 = requant_table(L1_N)
    bank.w2 = pattern(L2_N, L2_IN, np.ones(L2_IN, dtype=np.int64))
    bank.r2 = requant_table(L2_N)
    bank.wh = pattern(HEAD_N, HEAD_IN, np.ones(HEAD_IN, dtype=np.int64))
    bank.rh = np.array([(32767, 4095, 12), (-32768, 4095, 31)], dtype=np.int64)
    bank.qthr = -512
    bank.eshift = 0
    return bank


def pass_feature(bank, feature, scale):
    """Feature standardized as its raw value times scale, with no offset or shift."""
    bank.feat_offset[feature] = 0
    bank.feat_scale[feature] = scale
    bank.feat_shift[feature] = 0


def unit_requant(neurons):
    """Bias 0, multiplier 1 and shift 0, so a neuron passes its accumulator on."""
    table = np.zeros((neurons, 3), dtype=np.int64)
    table[:, 1] = 1
    return table


def exp_edges_set():
    bank = Bank()

    # z = -32769 + u + 10922 v from the seed position alone. Row 0 (cells 0 to 3)
    # gives -32769 (clipped), -32768, -32767 and -32766, and row 6 (cells 37 to 42)
    # gives 32765, 32766, 32767 and then 32768 to 32770 (clipped). Row 7 always clips.
    pass_feature(bank, 15, 1)
    pass_feature(bank, 16, 43)
    bank.w1[0, 15] = 1
    bank.w1[1, 16] = 1
    bank.r1 = unit_requant(L1_N)
    bank.w2[0, 0] = 1
    bank.w2[1, 1] = 1
    bank.w2[2, 1] = 1
    bank.r2 = unit_requant(L2_N)
    bank.r2[3, 0] = 258
    bank.wh[0, 0:4] = (1, 127, 127, -127)
    bank.rh = unit_requant(HEAD_N)
    bank.rh[0, 0] = -3
    bank.qthr = 0
    bank.eshift = 2
    return bank


def exp_round_set():
    bank = Bank()

    # The head works in half LSB (shift 1), so z = rhe(-65539 + u + 131070 s, 1)
    # with s = 1 for v >= 4 and 0 below. Rows 0 to 3 give -32769.5 to -32766.5 and
    # rows 4 to 7 give 32765.5 to 32769 in steps of one half, so every even u is
    # an exact tie. The step s is a difference of two ReLU neurons, which keeps
    # every layer inside its range.
    pass_feature(bank, 15, 1)
    pass_feature(bank, 16, 1)
    bank.w1[0, 15] = 1
    bank.w1[1, 16] = 1
    bank.w1[2, 16] = 1
    bank.r1 = unit_requant(L1_N)
    bank.r1[1, 0] = -3
    bank.r1[2, 0] = -4
    bank.w2[0, 0] = 1
    bank.r2 = unit_requant(L2_N)
    bank.r2[1, 0] = 511
    for neuron in (2, 3, 4):
        bank.w2[neuron, 1] = 1
        bank.w2[neuron, 2] = -1
        bank.r2[neuron, 1] = 510
    bank.wh[0, 0:5] = (1, -127, 127, 127, 3)
    bank.rh = unit_requant(HEAD_N)
    bank.rh[0] = (-642, 1, 1)
    bank.qthr = 0
    bank.eshift = 3
    return bank


def quality_alternate_set():
    bank = Bank()

    # The seed position decides both cases. Seeds with u >= 4 saturate layer one
    # (127 u + 4 > 511) and clip z (1000 + 8128 u > 32767), and seeds with v >= 4
    # have q = 33 + v at or above QTHR = 37.
    pass_feature(bank, 15, 1)
    pass_feature(bank, 16, 1)
    bank.w1[0, 16] = 1
    bank.w1[1, 15] = 127
    bank.w1[2, 15] = 64
    bank.r1 = unit_requant(L1_N)
    bank.r1[1, 0] = 4
    bank.w2[0, 0] = 1
    bank.w2[1, 2] = 1
    bank.r2 = unit_requant(L2_N)
    bank.wh[0, 1] = 127
    bank.wh[1, 0] = 1
    bank.rh = unit_requant(HEAD_N)
    bank.rh[0, 0] = 1000
    bank.rh[1, 0] = 33
    bank.qthr = 37
    bank.eshift = 3
    return bank


def wide_bits_set():
    # Set random_s1 with every bit between a constant's width and its last byte
    # set, as I2C may write them. The store drops those bits, so the bank reads
    # back and computes exactly as random_s1.
    bank = random_set(SEED_RANDOM_S1, 2, 16)
    bank.fill_above = True
    return bank


def position_rows(bank, seed, target):
    """Random du and dv rows calibrated on the hidden activations of a random set."""
    rng = np.random.default_rng(seed)
    act2 = bank.act2_sample
    bank.whp = layer(rng, act2, POS_N, False)
    for o in range(POS_N):
        bank.rhp[o] = calibrate(act2, bank.whp[o:o + 1], rng, target, 0.1)[0]
    bank.position = True
    return bank


def pos_random_set(seed, eshift, seed_thr, pos_seed, target=POS_TARGET):
    return position_rows(random_set(seed, eshift, seed_thr), pos_seed, target)


def pos_constant_set(du, dv):
    # du and dv from the biases alone, with multiplier 1 and shift 0
    bank = random_set(SEED_RANDOM_S1, 2, 16)
    bank.rhp = np.array([(du, 1, 0), (dv, 1, 0)], dtype=np.int64)
    bank.position = True
    return bank


def pos_zero_set():
    # Zero weights and biases with live multipliers and shifts, so du = dv = 0
    bank = random_set(SEED_RANDOM_S1, 2, 16)
    bank.rhp = np.array([(0, 4095, 0), (0, 4095, 31)], dtype=np.int64)
    bank.position = True
    return bank


def pos_pm127_set():
    # Every feature of pm127 clips, so every cluster reaches the head with the
    # same activations. Row 2 is +127 and row 3 -127 throughout, which clips
    # du at 511 and dv at -512.
    bank = pm127_set()
    bank.whp[0] = 127
    bank.whp[1] = -127
    bank.rhp = np.array([(-32768, 4095, 12), (32767, 2048, 10)], dtype=np.int64)
    bank.position = True
    return bank


def padded_set(bank):
    bank.padded = True
    return bank


def seed_position_set(du_slope, du_bias, dv_slope, dv_bias, qthr):
    """du = du_bias + du_slope u and dv = dv_bias + dv_slope v of the seed cell, q = v."""
    bank = Bank()

    # Seed u and v pass through layer one (neurons 0 and 1) and reach layer
    # two twice each (neurons 0 and 1 carry u, 2 and 3 carry v), so one head
    # row can weigh them with up to twice 127.
    pass_feature(bank, 15, 1)
    pass_feature(bank, 16, 1)
    bank.w1[0, 15] = 1
    bank.w1[1, 16] = 1
    bank.r1 = unit_requant(L1_N)
    bank.w2[0, 0] = 1
    bank.w2[1, 0] = 1
    bank.w2[2, 1] = 1
    bank.w2[3, 1] = 1
    bank.r2 = unit_requant(L2_N)
    bank.wh[1, 2] = 1
    bank.rh = unit_requant(HEAD_N)
    assert du_slope % 2 == 0 and dv_slope % 2 == 0
    bank.whp[0, 0:2] = du_slope // 2
    bank.whp[1, 2:4] = dv_slope // 2
    bank.rhp = np.array([(du_bias, 1, 0), (dv_bias, 1, 0)], dtype=np.int64)
    bank.position = True
    bank.qthr = qthr
    bank.eshift = 3
    return bank


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    default_out = os.path.normpath(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "cases"))
    parser.add_argument("--out", default=default_out, help="output folder")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)

    sets = [
        ("zero", Bank(), "reset values, no seed"),
        ("pm127", pm127_set(), "all weights +-127, no seed"),
        ("random_s1", random_set(SEED_RANDOM_S1, 2, 16), f"seed SEED_RANDOM_S1 = {SEED_RANDOM_S1}"),
        ("random_s2", random_set(SEED_RANDOM_S2, 3, 40), f"seed SEED_RANDOM_S2 = {SEED_RANDOM_S2}"),
        ("exp_edges", exp_edges_set(), "log correction at and beyond both clamp edges"),
        ("exp_round", exp_round_set(), "log correction rounding half to even onto both clamp edges"),
        ("quality_alternate", quality_alternate_set(), "quality cut and saturation from the seed position"),
        ("wide_bits", wide_bits_set(), "random_s1 with every bit above each constant's width set"),
        ("pos_random", pos_random_set(SEED_RANDOM_S1, 2, 16, SEED_POS_1),
         f"random_s1 with position rows of seed SEED_POS_1 = {SEED_POS_1}"),
        ("pos_random2", pos_random_set(SEED_RANDOM_S2, 3, 40, SEED_POS_2),
         f"random_s2 with position rows of seed SEED_POS_2 = {SEED_POS_2}"),
        ("pos_pm127", pos_pm127_set(), "pm127 with position rows at +-127"),
        ("pos_zero", pos_zero_set(), "random_s1 with zero position weights and biases"),
        ("pos_small", pos_random_set(SEED_RANDOM_S1, 2, 16, SEED_POS_SMALL, 12),
         f"random_s1 with position rows of seed SEED_POS_SMALL = {SEED_POS_SMALL} giving du and dv within about +-12"),
        ("pos_unit", pos_constant_set(1, -1), "random_s1 with du = 1 and dv = -1"),
        ("random_s2_padded", padded_set(random_set(SEED_RANDOM_S2, 3, 40)),
         "random_s2 padded with zeros to the last offset of REVISION 0x03"),
        ("pos_edges_a", seed_position_set(200, -700, -146, 510, 0),
         "du = 200 u - 700 clipping outward, dv = 510 - 146 v reaching -512 exactly"),
        ("pos_edges_b", seed_position_set(-200, 700, 146, -511, 0),
         "du = 700 - 200 u clipping inward, dv = 146 v - 511 reaching 511 exactly"),
        ("pos_edges_c", seed_position_set(146, -512, 200, -700, 0),
         "du = 146 u - 512 reaching -512 exactly, dv = 200 v - 700 clipping outward"),
        ("pos_edges_d", seed_position_set(-146, 511, -200, 700, 0),
         "du = 511 - 146 u reaching 511 exactly, dv = 700 - 200 v clipping inward"),
        ("pos_counter", seed_position_set(200, -700, 200, -700, 4),
         "du and dv clipping outward, q = v against QTHR 4"),
    ]
    for name, bank, note in sets:
        path = os.path.join(args.out, f"{name}.bank")
        print(f"gen_weights: writing {path}")
        bank.write(path, f"Generated by dv/scripts/gen_weights.py, set {name}, {note}")
    print("gen_weights: done")
    return 0


if __name__ == "__main__":
    sys.exit(main())

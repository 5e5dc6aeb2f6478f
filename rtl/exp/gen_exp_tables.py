#!/usr/bin/env python3
"""Exponential stage constant tables.

Writes rtl/exp/aa_exp_tables.vh from the formulas of the exponential stage
document and checks the chosen formats by running every 16-bit input through
the iteration sequence.
"""

import argparse
import math
import os
import sys

# Formats
SHIFTS = [1, 2, 3, 4, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 13, 14, 15, 16, 17]
MERGED = 5
CORR_FRAC = 15
Z_FRAC = 24
Z_W = 22
X_INT = 2
X_FRAC = 24
GAIN_FRAC = 21
GAIN_W = 22
E_W = 24
EG_W = 46
P_FRAC = X_FRAC + GAIN_FRAC
P_W = 71
ATANH_W = 24
THRESH_W = 17
ZC_W = 26
XC_W = 16

OUT = os.path.join(os.path.dirname(os.path.abspath(__file__)), "aa_exp_tables.vh")


def round_checked(value, what):
    """Round half up, refusing values too close to a tie for double precision."""
    floor = math.floor(value)
    if abs(value - floor - 0.5) < 1e-6:
        sys.exit(f"gen_exp_tables: {what} = {value!r} is too close to a tie")
    return int(math.floor(value + 0.5))


def ceil_div(num, den):
    return -((-num) // den)


def frac_bits():
    """Fraction bits of x after every iteration."""
    widths = []
    width = 0
    for shift in SHIFTS:
        width = min(X_FRAC, width + shift)
        widths.append(width)
    return widths


def iterate(z0, atanh):
    """Run the whole sequence on one Q15 input, returning x_n and every z."""
    z = z0 << (Z_FRAC - CORR_FRAC)
    x = 1
    width = 0
    zs = []
    xs = []
    for i, shift in enumerate(SHIFTS):
        d = 1 if z >= 0 else -1
        new_width = min(X_FRAC, width + shift)
        aligned = x << (new_width - width)
        x = aligned + d * (aligned >> shift)
        width = new_width
        z = z - d * atanh[i]
        zs.append(z)
        xs.append(x)
    return x, zs, xs


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--output", default=OUT, help="header to write")
    args = parser.parse_args()

    print("gen_exp_tables: computing constants")
    atanh = [round_checked(math.atanh(2.0**-s) * 2**Z_FRAC, f"atanh(2^-{s})") for s in SHIFTS]
    gain_k = 1.0
    for shift in SHIFTS:
        gain_k *= math.sqrt(1.0 - 2.0 ** (-2 * shift))
    gain = round_checked(2**GAIN_FRAC / gain_k, "gain")
    assert gain < 2**GAIN_W

    # Merged-stage thresholds, one per tree node in heap order
    thresholds = []
    for level in range(MERGED):
        for prefix in range(2**level):
            offset = 0
            for i in range(level):
                bit = (prefix >> (level - 1 - i)) & 1
                offset += atanh[i] if bit else -atanh[i]
            thresholds.append(ceil_div(offset, 2 ** (Z_FRAC - CORR_FRAC)))
    for value in thresholds:
        assert -(2 ** (THRESH_W - 1)) <= value < 2 ** (THRESH_W - 1)

    # Merged-stage x and z offset per direction pattern, d1 in the MSB
    x_table = []
    z_table = []
    for pattern in range(2**MERGED):
        x = 1
        offset = 0
        for i in range(MERGED):
            bit = (pattern >> (MERGED - 1 - i)) & 1
            x *= 2 ** SHIFTS[i] + (1 if bit else -1)
            offset += atanh[i] if bit else -atanh[i]
        assert sum(SHIFTS[:MERGED]) == frac_bits()[MERGED - 1]
        assert x < 2**XC_W
        assert -(2 ** (ZC_W - 1)) <= offset < 2 ** (ZC_W - 1)
        x_table.append(x)
        z_table.append(offset)

    # Energy times gain and the product with x, both exact
    e_max = 2**E_W - 1
    assert e_max * gain < 2**EG_W

    # Exhaustive check of the formats
    print("gen_exp_tables: sweeping all 65536 inputs")
    worst = 0.0
    worst_z = 0
    above = 0
    x_low = 2 ** (X_INT + X_FRAC)
    x_high = 0
    zeros_max = 0
    for z0 in range(-(2 ** (CORR_FRAC)), 2 ** (CORR_FRAC)):
        x, zs, xs = iterate(z0, atanh)
        for z in zs[MERGED - 1 : -1]:
            assert -(2 ** (Z_W - 1)) <= z < 2 ** (Z_W - 1), (z0, z)
        for value in xs:
            assert 0 < value < 2**X_INT * 2**X_FRAC, (z0, value)

        # Merged stage against the iterations it replaces
        pattern = 0
        for bit_index in range(MERGED):
            node = 2**bit_index - 1 + pattern
            pattern = (pattern << 1) | (1 if z0 >= thresholds[node] else 0)
        merged_z = (z0 << (Z_FRAC - CORR_FRAC)) - z_table[pattern]
        assert merged_z == zs[MERGED - 1], (z0, merged_z, zs[MERGED - 1])
        assert x_table[pattern] == xs[MERGED - 1], (z0, x_table[pattern])

        # Effective factor P / (E * 2^45), the same for every energy
        assert x * e_max * gain < 2**P_W
        x_low = min(x_low, x)
        x_high = max(x_high, x)
        zeros_max = max(zeros_max, (x & -x).bit_length() - 1)
        ref = math.exp(z0 / 2.0**CORR_FRAC)
        error = abs(x * gain / 2.0**P_FRAC - ref) / ref
        if error > 2.0**-14:
            above += 1
        if error > worst:
            worst = error
            worst_z = z0
    print(
        f"gen_exp_tables: K = {gain_k:.12f}, gain = {gain}, "
        f"max relative error 2^{math.log2(worst):.2f} at z = {worst_z}, {above} above 2^-14"
    )

    # A tie at P_FRAC + k needs P_FRAC - 1 + k trailing zeros in x * E * G. The
    # gain is odd and E has at most E_W - 1, so x must supply the rest.
    assert gain % 2 == 1
    assert zeros_max + E_W - 1 < P_FRAC - 1, zeros_max
    print(
        f"gen_exp_tables: x_19 from {x_low} to {x_high}, at most {zeros_max} trailing zeros, "
        "so no energy gives a tie"
    )

    def flat(name, values, width, signed):
        lines = [f"`define {name} {{ \\"]
        for index, value in enumerate(reversed(values)):
            sep = "," if index < len(values) - 1 else ""
            encoded = value & (2**width - 1)
            lines.append(f"    {width}'h{encoded:0{(width + 3) // 4}X}{sep} \\")
        lines.append("}")
        return "\n".join(lines)

    with open(args.output, "w", encoding="ascii") as handle:
        handle.write("// Exponential stage constants, generated by rtl/exp/gen_exp_tables.py, do not edit\n")
        handle.write("`ifndef AA_EXP_TABLES_VH\n`define AA_EXP_TABLES_VH\n\n")
        handle.write("// Formats\n")
        for name, value in [
            ("AA_EXP_ITERS", len(SHIFTS)),
            ("AA_EXP_MERGED", MERGED),
            ("AA_EXP_Z_FRAC", Z_FRAC),
            ("AA_EXP_Z_W", Z_W),
            ("AA_EXP_X_FRAC", X_FRAC),
            ("AA_EXP_X_W", X_INT + X_FRAC),
            ("AA_EXP_GAIN_FRAC", GAIN_FRAC),
            ("AA_EXP_GAIN_W", GAIN_W),
            ("AA_EXP_EG_W", EG_W),
            ("AA_EXP_P_FRAC", P_FRAC),
            ("AA_EXP_ATANH_W", ATANH_W),
            ("AA_EXP_THRESH_W", THRESH_W),
            ("AA_EXP_ZC_W", ZC_W),
            ("AA_EXP_XC_W", XC_W),
        ]:
            handle.write(f"`define {name:<18} {value}\n")
        handle.write(f"`define AA_EXP_GAIN        {GAIN_W}'d{gain}\n\n")
        handle.write("// Shift of iteration i in bits 5i+4:5i\n")
        handle.write(flat("AA_EXP_SHIFT_TABLE", SHIFTS, 5, False) + "\n\n")
        handle.write("// round(atanh(2^-s) * 2^24) of iteration i\n")
        handle.write(flat("AA_EXP_ATANH_TABLE", atanh, ATANH_W, False) + "\n\n")
        handle.write("// Merged-stage thresholds in Q15, tree node n = 2^j - 1 + prefix\n")
        handle.write(flat("AA_EXP_THRESH_TABLE", thresholds, THRESH_W, True) + "\n\n")
        handle.write("// x after the merged iterations, 14 fraction bits, by direction pattern\n")
        handle.write(flat("AA_EXP_X_TABLE", x_table, XC_W, False) + "\n\n")
        handle.write("// Sum of d * atanh over the merged iterations, by direction pattern\n")
        handle.write(flat("AA_EXP_Z_TABLE", z_table, ZC_W, True) + "\n\n")
        handle.write("`endif\n")
    print(f"gen_exp_tables: wrote {args.output}")


if __name__ == "__main__":
    main()

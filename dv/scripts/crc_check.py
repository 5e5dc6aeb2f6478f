#!/usr/bin/env python3
"""Bank CRC of weight sets from zlib, compared with the reference model's."""

import argparse
import random
import re
import subprocess
import sys
import zlib

IMAGE_BYTES = 0x09EA

# Byte masks, lowest byte first, as the specification's CRC readback table gives them
MASKS = {
    "GAIN": (0xFF, 0x0F),
    "THR": (0xFF, 0xFF, 0x03),
    "NBR": (0xFF,) * 6,
    "OFFSET": (0xFF, 0xFF),
    "SCALE": (0xFF, 0x0F),
    "SHIFT": (0x1F,),
    "BIAS": (0xFF, 0xFF),
    "MULT": (0xFF, 0x0F),
    "WEIGHT": (0xFF,),
    "QTHR": (0xFF, 0x03),
    "ESHIFT": (0x0F,),
}

# Bank map: (first offset, stride, count, constant kind)
SECTIONS = [
    (0x0000, 2, 48, "GAIN"),
    (0x0060, 3, 48, "THR"),
    (0x00F0, 3, 1, "THR"),
    (0x0100, 6, 48, "NBR"),
    (0x0220, 5, 24, "OFFSET"),
    (0x0222, 5, 24, "SCALE"),
    (0x0224, 5, 24, "SHIFT"),
    (0x0300, 1, 32 * 24, "WEIGHT"),
    (0x0600, 5, 32, "BIAS"),
    (0x0602, 5, 32, "MULT"),
    (0x0604, 5, 32, "SHIFT"),
    (0x0700, 1, 16 * 32, "WEIGHT"),
    (0x0900, 5, 16, "BIAS"),
    (0x0902, 5, 16, "MULT"),
    (0x0904, 5, 16, "SHIFT"),
    (0x0980, 1, 2 * 16, "WEIGHT"),
    (0x09A0, 5, 2, "BIAS"),
    (0x09A2, 5, 2, "MULT"),
    (0x09A4, 5, 2, "SHIFT"),
    (0x09B0, 2, 1, "QTHR"),
    (0x09B2, 1, 1, "ESHIFT"),
    (0x09C0, 1, 2 * 16, "WEIGHT"),
    (0x09E0, 5, 2, "BIAS"),
    (0x09E2, 5, 2, "MULT"),
    (0x09E4, 5, 2, "SHIFT"),
]

# Last offset of an image written for REVISION 0x02 or older, which is padded with zeros
OLDER_LAST = 0x09B2

LINE = re.compile(r"^([0-9A-Fa-f]{1,4})\s+([0-9A-Fa-f]{1,12})\s*$")


def constant_masks():
    """Byte masks of every constant by the offset of its first byte."""
    table = {}
    for first, stride, count, kind in SECTIONS:
        for index in range(count):
            table[first + stride * index] = MASKS[kind]
    return table


def masked_image(values, masks):
    """Readback image of a bank from the written values of its constants."""
    image = bytearray(IMAGE_BYTES)
    for offset, value in values.items():
        for position, mask in enumerate(masks[offset]):
            image[offset + position] = (value >> (8 * position)) & mask
    return bytes(image)


def read_bank(path, masks):
    """Constants of a bank file, or None with the reason printed."""
    values = {}
    try:
        with open(path, encoding="ascii") as handle:
            lines = handle.readlines()
    except OSError as error:
        print(f"crc_check: cannot read {path}: {error}")
        return None
    for number, line in enumerate(lines, 1):
        text = line.rstrip("\n")
        if text == "" or text.startswith("#"):
            continue
        match = LINE.match(text)
        if not match:
            print(f"crc_check: {path}:{number}: unparsed line '{text}'")
            return None
        offset = int(match.group(1), 16)
        value = int(match.group(2), 16)
        if offset not in masks:
            print(f"crc_check: {path}:{number}: offset {offset:04X} is not the first byte of a constant")
            return None
        if value >> (8 * len(masks[offset])):
            print(f"crc_check: {path}:{number}: value {value:X} is wider than its {len(masks[offset])} bytes")
            return None
        if offset in values:
            print(f"crc_check: {path}:{number}: offset {offset:04X} given twice")
            return None
        values[offset] = value
    # Take a file of the older bank map whole, padded with zeros to the last offset
    older = [offset for offset in masks if offset <= OLDER_LAST]
    if len(values) == len(masks):
        return values
    if sorted(values) == sorted(older):
        print(f"crc_check: {path}: older bank map of {len(older)} constants, padded with zeros")
        return values
    print(f"crc_check: {path}: {len(values)} constants, the bank map has {len(masks)} "
          f"and the older one {len(older)}")
    return None


def model_crcs(model, paths):
    """CRC of each file as the reference model computes it."""
    result = subprocess.run([model, "--crc", *paths], capture_output=True, text=True, check=False)
    crcs = {}
    for line in result.stdout.splitlines():
        fields = line.split()
        if len(fields) == 2 and fields[0] in paths and re.fullmatch(r"0x[0-9a-f]{8}", fields[1]):
            crcs[fields[0]] = int(fields[1], 16)
        else:
            print(f"crc_check: unparsed model output '{line}'")
            return None
    if result.returncode != 0 or set(crcs) != set(paths):
        print(f"crc_check: model exited with {result.returncode} and gave {len(crcs)} of {len(paths)} CRCs")
        return None
    return crcs


def self_check(masks):
    """The documented examples of the masks and of CRC-32 itself."""
    ok = True
    qthr = masked_image({0x09B0: 0xFFFB}, masks)[0x09B0:0x09B2]
    if qthr != bytes((0xFB, 0x03)):
        print(f"crc_check: QTHR written as FFFB reads back as {qthr.hex()}, expected fb03")
        ok = False
    if zlib.crc32(b"123456789") != 0xCBF43926:
        print("crc_check: zlib.crc32 does not give the CRC-32 check value")
        ok = False
    covered = sum(len(masks[offset]) for offset in masks)
    if max(offset + len(masks[offset]) for offset in masks) != IMAGE_BYTES:
        print("crc_check: the bank map does not end at the last byte of the image")
        ok = False
    mult = masked_image({0x09E7: 0xFFFF, 0x09E4: 0xFF}, masks)
    if mult[0x09E7:0x09E9] != bytes((0xFF, 0x0F)) or mult[0x09E4] != 0x1F:
        print("crc_check: MH[3] and SH[2] written with every bit set do not read back as ff0f and 1f")
        ok = False
    print(f"crc_check: bank map of {len(masks)} constants in {covered} of {IMAGE_BYTES} bytes")
    return ok


def write_full_bank(path, masks, seed):
    """Bank file of every constant of the map, position rows included, with random bytes."""
    draw = random.Random(seed)
    with open(path, "w", encoding="ascii") as handle:
        handle.write(f"# Written by dv/scripts/crc_check.py, every constant random, seed {seed}\n")
        for offset in sorted(masks):
            value = draw.getrandbits(8 * len(masks[offset]))
            handle.write(f"{offset:04X} {value:X}\n")
    print(f"crc_check: wrote {len(masks)} random constants to {path}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--model", required=True, help="model self-test binary that prints CRCs with --crc")
    parser.add_argument("--same", nargs=2, action="append", default=[], metavar=("FILE", "OTHER"),
                        help="two files whose images must be equal")
    parser.add_argument("--full", metavar="FILE", help="write a random bank of the whole map here and check it too")
    parser.add_argument("files", nargs="+", help="bank files")
    args = parser.parse_args()

    masks = constant_masks()
    failures = 0 if self_check(masks) else 1
    if args.full:
        write_full_bank(args.full, masks, 20263)
        args.files.append(args.full)

    # zlib over the masked image of every file
    expected = {}
    for path in args.files:
        values = read_bank(path, masks)
        if values is None:
            failures += 1
            continue
        expected[path] = zlib.crc32(masked_image(values, masks))

    # The model's CRC of the same files
    crcs = model_crcs(args.model, args.files) if expected else None
    if crcs is None:
        failures += 1
        crcs = {}
    for path, crc in expected.items():
        got = crcs.get(path)
        state = "ok" if got == crc else "MISMATCH"
        shown = "none" if got is None else f"0x{got:08x}"
        print(f"crc_check: {path}: zlib 0x{crc:08x}, model {shown} {state}")
        if got != crc:
            failures += 1

    for path, other in args.same:
        if path not in expected or other not in expected or expected[path] != expected[other]:
            print(f"crc_check: {path} and {other} should read back alike")
            failures += 1
        else:
            print(f"crc_check: {path} reads back as {other}")

    print("PASS crc_check" if failures == 0 else f"FAIL crc_check, {failures} failures")
    return 0 if failures == 0 else 1


if __name__ == "__main__":
    sys.exit(main())

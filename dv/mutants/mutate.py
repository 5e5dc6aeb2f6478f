#!/usr/bin/env python3
"""Mutant candidates, fault picking and application to a copy of the tree."""
import os
import re
import sys

# Fixed operator list, tried in order: the first that matches the code is used
OPERATORS = [
    (" == ", " != "),
    (" != ", " == "),
    (" && ", " || "),
    (" || ", " && "),
    (" + ", " - "),
    (" - ", " + "),
    (" & ", " | "),
    (" | ", " & "),
    (" < ", " <= "),
    (" > ", " >= "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    ("~", ""),
]

SKIP = re.compile(r"^\s*(//|input|output|inout|wire|reg|localparam|parameter|"
                  r"integer|genvar|module|always|for\s*\(|`|\*|/\*)")


def split_comment(text):
    """Return the code part and the trailing comment of a line."""
    index = text.find("//")
    return (text, "") if index < 0 else (text[:index], text[index:])


def pick(text):
    """Mutate the first matching operator in the code part of a line."""
    code, comment = split_comment(text)
    if SKIP.match(text):
        return None
    for old, new in OPERATORS:
        if old in code:
            return code.replace(old, new, 1) + comment
    return None


def candidates(paths):
    """Print file:line:text for every line that has a fault to pick."""
    for path in paths:
        with open(path) as source:
            for number, text in enumerate(source.read().split("\n"), 1):
                if pick(text) is not None:
                    print(f"{path}:{number}:{text}")


def apply(root, path, line, old, new):
    """Replace the drawn line, or the nearest identical one if it moved."""
    full = f"{root}/{path}"
    if not os.path.isfile(full):
        print(f"mutate.py: {full} is missing", file=sys.stderr)
        sys.exit(2)
    with open(full) as source:
        lines = source.read().split("\n")
    matches = [index for index, text in enumerate(lines) if text == old]
    if not matches:
        return False
    target = min(matches, key=lambda index: abs(index + 1 - int(line)))
    lines[target] = new
    with open(full, "w") as source:
        source.write("\n".join(lines))
    return True


if __name__ == "__main__":
    command = sys.argv[1]
    if command == "pick":
        mutated = pick(sys.argv[2])
        if mutated is None:
            sys.exit(1)
        print(mutated)
    elif command == "candidates":
        candidates(sys.argv[2:])
    elif command == "apply":
        sys.exit(0 if apply(*sys.argv[2:7]) else 1)
    else:
        sys.exit(f"mutate.py: unknown command {command}")

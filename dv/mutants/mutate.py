#!/usr/bin/env python3
"""Mutant candidates, fault picking, row location and application to a copy."""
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

COLUMNS = ["id", "pool", "file", "line", "old", "new", "test", "verdict", "anchor"]

# A moved line is looked for this far below its anchor
ANCHOR_REACH = 40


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


def read_lines(path):
    with open(path) as source:
        return source.read().split("\n")


def candidates(paths):
    """Print file:line:text for every line that has a fault to pick."""
    for path in paths:
        for number, text in enumerate(read_lines(path), 1):
            if pick(text) is not None:
                print(f"{path}:{number}:{text}")


def anchor(lines, line):
    """Return the nearest line above a drawn line whose text is unique in its file."""
    counts = {}
    for text in lines:
        counts[text] = counts.get(text, 0) + 1
    for index in range(int(line) - 2, -1, -1):
        text = lines[index]
        if counts[text] == 1 and re.search(r"[A-Za-z_]\w*", text) and text.strip() != "end":
            return text
    return ""


def locate(lines, line, old, anchor_text):
    """Find a row's line: its text where unique, else the first one below its anchor."""
    matches = [index + 1 for index, text in enumerate(lines) if text == old]
    if len(matches) == 1:
        return matches[0]
    if not matches or not anchor_text:
        return None
    anchors = [index + 1 for index, text in enumerate(lines) if text == anchor_text]
    if len(anchors) != 1:
        return None
    below = [number for number in matches if 0 < number - anchors[0] <= ANCHOR_REACH]
    return below[0] if below else None


def read_table(path):
    """Return the header and the rows of the table as dictionaries."""
    with open(path) as table:
        records = [text.rstrip("\n").split("\t") for text in table if text.strip()]
    rows = []
    for record in records[1:]:
        record += [""] * (len(COLUMNS) - len(record))
        rows.append(dict(zip(COLUMNS, record)))
    return rows


def write_table(path, rows):
    with open(path, "w") as table:
        table.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            table.write("\t".join(row[column] for column in COLUMNS) + "\n")


def live(row):
    return not row["verdict"].startswith("left")


def rows(table, root):
    """Print every live row with its line located in the tree under root."""
    out = []
    for row in read_table(table):
        if not live(row):
            continue
        path = os.path.join(root, row["file"])
        found = None
        if os.path.isfile(path):
            found = locate(read_lines(path), row["line"], row["old"], row["anchor"])
        fields = [row["id"], row["file"], str(found) if found else "gone", row["old"],
                  row["new"], row["test"], row["verdict"]]
        out.append("\0".join(fields) + "\0")
    sys.stdout.write("".join(out))


def relocate(table):
    """Record the line and anchor of every live row, and mark rows whose line is gone."""
    table_rows = read_table(table)
    for row in table_rows:
        if not live(row):
            continue
        found = None
        lines = []
        if os.path.isfile(row["file"]):
            lines = read_lines(row["file"])
            found = locate(lines, row["line"], row["old"], row["anchor"])
        if found is None:
            row["verdict"] = "left: line gone"
            print(f"mutate.py: {row['id']} line gone, the row leaves the table")
            continue
        if str(found) != row["line"]:
            print(f"mutate.py: {row['id']} moved from line {row['line']} to {found}")
            row["line"] = str(found)

        # Take a fresh anchor, because the old one may have changed or gone
        fresh = anchor(lines, found)
        if fresh and fresh != row["anchor"]:
            print(f"mutate.py: {row['id']} anchored to {fresh.strip()}")
            row["anchor"] = fresh
    write_table(table, table_rows)


def unused(table):
    """Pass on the candidate lines of stdin whose text no row of the table holds."""
    taken = {(row["file"], row["old"]) for row in read_table(table)}
    for hit in sys.stdin.read().splitlines():
        path, _, rest = hit.partition(":")
        text = rest.partition(":")[2]
        if (path, text) not in taken:
            print(hit)


def pools(table, sizes):
    """Check that every pool holds exactly its number of live rows."""
    with open(sizes) as listing:
        wanted = {}
        for record in listing.read().splitlines()[1:]:
            if record.strip():
                name, count = record.split("\t")[:2]
                wanted[name] = int(count)
    held = {}
    for row in read_table(table):
        if live(row):
            held[row["pool"]] = held.get(row["pool"], 0) + 1
    good = True
    for name in sorted(set(wanted) | set(held)):
        if name not in wanted:
            print(f"mutate.py: pool {name} holds {held[name]} live rows but has no size")
            good = False
        elif held.get(name, 0) != wanted[name]:
            print(f"mutate.py: pool {name} holds {held.get(name, 0)} live rows, "
                  f"it must hold {wanted[name]}")
            good = False
        else:
            print(f"mutate.py: pool {name} holds its {wanted[name]} live rows")
    return good


def apply(root, path, line, old, new):
    """Replace the located line of a copy, after checking that it holds the old text."""
    full = f"{root}/{path}"
    if not os.path.isfile(full):
        print(f"mutate.py: {full} is missing", file=sys.stderr)
        sys.exit(2)
    lines = read_lines(full)
    index = int(line) - 1
    if index >= len(lines) or lines[index] != old:
        return False
    lines[index] = new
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
    elif command == "anchor":
        print(anchor(read_lines(sys.argv[2]), sys.argv[3]))
    elif command == "rows":
        rows(sys.argv[2], sys.argv[3])
    elif command == "unused":
        unused(sys.argv[2])
    elif command == "relocate":
        relocate(sys.argv[2])
    elif command == "pools":
        sys.exit(0 if pools(sys.argv[2], sys.argv[3]) else 1)
    elif command == "apply":
        sys.exit(0 if apply(*sys.argv[2:7]) else 1)
    else:
        sys.exit(f"mutate.py: unknown command {command}")

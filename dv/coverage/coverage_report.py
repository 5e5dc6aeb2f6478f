#!/usr/bin/env python3
# Coverage report over the data files of one run

import argparse
import collections
import os
import re
import subprocess
import sys

RTL_PREFIX = "rtl/"


def fail(errors, message):
    print(f"coverage: ERROR {message}")
    errors.append(message)


# Split one data line into its fields and count
def parse_point(line):
    match = re.match(r"^C '(.*)' (\d+)\s*$", line)
    if not match:
        return None
    fields = {}
    for item in match.group(1).split("\x01"):
        if not item:
            continue
        key, _, value = item.partition("\x02")
        fields[key] = value
    return fields, int(match.group(2))


# Expand a Verilator line list such as 36-38,42 into line numbers
def expand_lines(text):
    lines = set()
    for part in text.split(","):
        if not part:
            continue
        if "-" in part:
            first, last = part.split("-", 1)
            lines.update(range(int(first), int(last) + 1))
        else:
            lines.add(int(part))
    return lines


def normalize(path, root):
    path = os.path.normpath(path)
    if os.path.isabs(path):
        path = os.path.relpath(path, root)
    return path


# Lines from a function header to its endfunction
def function_span(path, name):
    try:
        with open(path, encoding="utf-8", errors="replace") as handle:
            lines = handle.read().split("\n")
    except OSError:
        return None
    for index, text in enumerate(lines):
        if re.search(r"\bfunction\b.*\b" + re.escape(name) + r"\b", text):
            for end in range(index, len(lines)):
                if re.search(r"\bendfunction\b", lines[end]):
                    return (index + 1, end + 1)
    return None


# Read the exclusion list: PATH:FIRST[-LAST] reason, PATH "text" reason,
# or PATH function NAME reason
def read_exclusions(path, errors):
    entries = []
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.strip()
            if not line or line.startswith("#"):
                continue
            match = re.match(r'^(\S+?):(\d+)(?:-(\d+))?\s+(.*)$', line)
            text_match = re.match(r'^(\S+)\s+"([^"]+)"\s+(.*)$', line)
            function_match = re.match(r'^(\S+)\s+function\s+(\w+)\s+(.*)$', line)
            if function_match:
                span = function_span(function_match.group(1), function_match.group(2))
                if span is None:
                    fail(errors, f"{path}:{number}: no function {function_match.group(2)} in "
                         f"{function_match.group(1)}")
                    continue
                entry = {"file": function_match.group(1), "lines": span, "text": None,
                         "reason": function_match.group(3),
                         "label": f"function {function_match.group(2)}"}
            elif match:
                first = int(match.group(2))
                last = int(match.group(3) or first)
                entry = {"file": match.group(1), "lines": (first, last), "text": None,
                         "reason": match.group(4), "label": f"lines {first}-{last}"}
            elif text_match:
                entry = {"file": text_match.group(1), "lines": None, "text": text_match.group(2),
                         "reason": text_match.group(3), "label": f'"{text_match.group(2)}"'}
            else:
                fail(errors, f"{path}:{number}: unparsed exclusion '{line}'")
                continue
            if len(entry["reason"].split()) < 3:
                fail(errors, f"{path}:{number}: exclusion without a reason")
                continue
            entry["where"] = f"{path}:{number}"
            entry["points"] = 0
            entries.append(entry)
    return entries


def source_line(cache, path, number):
    if path not in cache:
        try:
            with open(path, encoding="utf-8", errors="replace") as handle:
                cache[path] = handle.read().split("\n")
        except OSError:
            cache[path] = []
    lines = cache[path]
    return lines[number - 1] if 0 < number <= len(lines) else ""


def excluded_by(entries, cache, path, point_lines):
    for entry in entries:
        if entry["file"] != path:
            continue
        if entry["lines"]:
            first, last = entry["lines"]
            if any(first <= number <= last for number in point_lines):
                return entry
        elif any(entry["text"] in source_line(cache, path, number) for number in point_lines):
            return entry
    return None


# Cover point names from the test plan's table rows, and whether a top-level test must hit them
def read_plan(path):
    names = []
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            match = re.match(r"^``(cov_[a-z0-9_]+)``\s+(\S+)\s+(any|top)\s", line)
            if match:
                names.append((match.group(1), match.group(3) == "top"))
            elif re.match(r"^``cov_[a-z0-9_]+``\s\s", line):
                names.append((line.split("``")[1], None))
    return names


def unit_of(path):
    parts = path.split("/")
    return parts[1] if len(parts) > 2 else "top"


# Newest file under the given files and folders
def newest(paths):
    best = ("", 0.0)
    for top in paths:
        candidates = [top]
        if os.path.isdir(top):
            candidates = [os.path.join(folder, name) for folder, _, names in os.walk(top)
                          for name in names]
        for path in candidates:
            if os.path.isfile(path) and os.path.getmtime(path) > best[1]:
                best = (path, os.path.getmtime(path))
    return best


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True)
    parser.add_argument("--tests", required=True)
    parser.add_argument("--known", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--plan", required=True)
    parser.add_argument("--min", type=float, required=True)
    parser.add_argument("--min-hits", type=int, default=1)
    parser.add_argument("--summary", required=True)
    parser.add_argument("--annotate")
    parser.add_argument("--sources")
    args = parser.parse_args()
    root = os.getcwd()
    errors = []

    # Find one data file per test, or a listed failure
    with open(args.known, encoding="utf-8") as handle:
        known = {line.split()[0] for line in handle if line.strip() and not line.startswith("#")}
    data_files = []
    without_data = []
    for test in args.tests.split():
        path = os.path.join(args.data, f"{test}.dat")
        if not os.path.isfile(path):
            path = os.path.join(args.data, f"run-{test}.dat")
        if os.path.isfile(path):
            data_files.append(path)
        elif test in known:
            without_data.append(test)
            print(f"coverage: {test} left no data file, it is listed as failing in {args.known}")
        else:
            fail(errors, f"{test} left no data file {path}")
    print(f"coverage: reading {len(data_files)} data files")

    # Refuse data older than the sources it measures
    if args.sources and data_files:
        newest_source, newest_time = newest(args.sources.split())
        for path in data_files:
            if os.path.getmtime(path) < newest_time:
                fail(errors, f"{path} is older than {newest_source}, run make coverage-clean "
                     f"and make coverage again")

    # Sum every point over tests, builds and instances
    counts = collections.Counter()
    lines_of = {}
    user = collections.Counter()
    user_top = collections.Counter()
    for path in data_files:
        top_level = os.path.basename(path).replace("run-", "").startswith("top_")
        with open(path, encoding="utf-8", errors="replace") as handle:
            for line in handle:
                if not line.startswith("C "):
                    continue
                parsed = parse_point(line)
                if parsed is None:
                    fail(errors, f"{path}: unparsed line '{line.strip()[:80]}'")
                    continue
                fields, count = parsed
                kind = fields.get("t", "")
                if kind == "user":
                    user[fields.get("o", "")] += count
                    if top_level:
                        user_top[fields.get("o", "")] += count
                    continue
                if kind not in ("line", "branch"):
                    fail(errors, f"{path}: unexpected point type '{kind}'")
                    continue
                source = normalize(fields.get("f", ""), root)
                if not source.startswith(RTL_PREFIX):
                    continue
                key = (source, int(fields.get("l", "0")), fields.get("n", ""), kind,
                       fields.get("o", ""))
                counts[key] += count
                if key not in lines_of:
                    lines_of[key] = expand_lines(fields.get("S", "")) if "S" in fields else set()
    if not counts:
        fail(errors, "no RTL line or branch points in the data")

    # Drop excluded points
    entries = read_exclusions(args.exclusions, errors)
    cache = {}
    kept = {}
    for key, count in counts.items():
        entry = excluded_by(entries, cache, key[0], lines_of[key] | {key[1]})
        if entry:
            entry["points"] += 1
            if count > 0:
                fail(errors, f"{key[0]}:{key[1]} in excluded {entry['label']} was reached at run time")
        else:
            kept[key] = count
    for entry in entries:
        if entry["points"] == 0:
            fail(errors, f"{entry['where']}: exclusion matches no point")

    # Lines: covered when every point naming the line was hit
    line_state = {}
    for key, count in kept.items():
        for number in lines_of[key]:
            where = (key[0], number)
            line_state[where] = line_state.get(where, True) and count > 0
    branches = {key: count for key, count in kept.items() if key[3] == "branch"}

    per_unit = collections.defaultdict(lambda: [0, 0, 0, 0])
    for (path, _), covered in line_state.items():
        per_unit[unit_of(path)][0] += covered
        per_unit[unit_of(path)][1] += 1
    for key, count in branches.items():
        per_unit[unit_of(key[0])][2] += count > 0
        per_unit[unit_of(key[0])][3] += 1
    line_hit = sum(value[0] for value in per_unit.values())
    line_total = sum(value[1] for value in per_unit.values())
    branch_hit = sum(value[2] for value in per_unit.values())
    branch_total = sum(value[3] for value in per_unit.values())

    report = []
    report.append(f"{'unit':8} {'lines':>16} {'branches':>16}")
    for unit in sorted(per_unit):
        value = per_unit[unit]
        report.append(f"{unit:8} {value[0]:6}/{value[1]:<6} {percent(value[0], value[1]):5.1f}% "
                      f"{value[2]:6}/{value[3]:<6} {percent(value[2], value[3]):5.1f}%")
    report.append(f"{'all':8} {line_hit:6}/{line_total:<6} {percent(line_hit, line_total):5.1f}% "
                  f"{branch_hit:6}/{branch_total:<6} {percent(branch_hit, branch_total):5.1f}%")
    report.append("")
    report.append("exclusions:")
    for entry in entries:
        report.append(f"  {entry['points']:4} points  {entry['file']} {entry['label']}: "
                      f"{entry['reason']}")
    if without_data:
        report.append(f"tests without data (listed as failing): {' '.join(without_data)}")

    # Cover points of the test plan
    plan = read_plan(args.plan)
    if not plan:
        fail(errors, f"{args.plan}: no cover points found")
    report.append("")
    report.append("cover points:")
    report.append(f"  {'all tests':>10}  {'top level':>10}  name")
    for name, need_top in plan:
        report.append(f"  {user.get(name, 0):10}  {user_top.get(name, 0):10}  {name}")
        if need_top is None:
            fail(errors, f"{args.plan}: cover point {name} has no level (any or top)")
        elif user.get(name, 0) == 0:
            fail(errors, f"cover point {name} was not hit")
        elif need_top and user_top.get(name, 0) == 0:
            fail(errors, f"cover point {name} was not hit by a top-level test")
        elif (user_top if need_top else user).get(name, 0) < args.min_hits:
            hits = (user_top if need_top else user).get(name, 0)
            level = "by top-level tests " if need_top else ""
            fail(errors, f"cover point {name} was hit {hits} times {level}"
                 f"and needs {args.min_hits}")
    for name in sorted(set(user) - {name for name, _ in plan}):
        fail(errors, f"cover point {name} is in the data but not in the test plan")

    if percent(line_hit, line_total) < args.min:
        fail(errors, f"line coverage {percent(line_hit, line_total):.1f}% is below {args.min}%")
    if percent(branch_hit, branch_total) < args.min:
        fail(errors,
             f"branch coverage {percent(branch_hit, branch_total):.1f}% is below {args.min}%")

    # List every missed point for the annotated review
    report.append("")
    report.append("missed points:")
    for key in sorted(kept):
        if kept[key] == 0:
            report.append(f"  {key[0]}:{key[1]} {key[3]} {key[4]}")

    os.makedirs(os.path.dirname(args.summary) or ".", exist_ok=True)
    with open(args.summary, "w", encoding="utf-8") as handle:
        handle.write("\n".join(report) + "\n")
    for line in report:
        if line == "missed points:":
            break
        print(f"coverage: {line}")
    print(f"coverage: missed points are listed in {args.summary}")

    # Annotated sources for reading the missed lines
    if args.annotate and data_files:
        merged = os.path.join(os.path.dirname(args.summary), "merged.dat")
        result = subprocess.run(["verilator_coverage", "--annotate", args.annotate,
                                 "--annotate-min", "1", "--write", merged] + data_files,
                                stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
        if result.returncode != 0:
            fail(errors, f"verilator_coverage failed: {result.stdout.strip()[-300:]}")
        else:
            print(f"coverage: annotated sources in {args.annotate}")

    if errors:
        print(f"coverage: FAIL, {len(errors)} errors")
        return 1
    print("coverage: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())

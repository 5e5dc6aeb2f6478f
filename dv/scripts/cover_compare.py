#!/usr/bin/env python3
"""Coverage point comparison of two runs of one test."""
import argparse
import re
import sys

POINT = re.compile(r"^C '(.*)' (\d+)\s*$")


def hit_points(path):
    points = {}
    with open(path, encoding="utf-8", errors="replace") as data:
        for line in data:
            match = POINT.match(line)
            if match:
                key = match.group(1)
                points[key] = points.get(key, 0) + int(match.group(2))
    if not points:
        sys.exit(f"cover_compare: no coverage point in {path}, FAIL")
    return points


def describe(key):
    fields = dict(part.split("\x02", 1) for part in key.split("\x01") if "\x02" in part)
    return f"{fields.get('f', '?')}:{fields.get('l', '?')} {fields.get('page', '')} {fields.get('o', '')} {fields.get('h', '')}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("before")
    parser.add_argument("after")
    args = parser.parse_args()
    before = hit_points(args.before)
    after = hit_points(args.after)

    # List every point the first run hit and the second did not
    lost = [key for key, count in before.items() if count > 0 and after.get(key, 0) == 0]
    gained = [key for key, count in after.items() if count > 0 and before.get(key, 0) == 0]
    for key in sorted(lost):
        print(f"lost   {describe(key)}")
    hit_before = sum(1 for count in before.values() if count > 0)
    hit_after = sum(1 for count in after.values() if count > 0)
    print(f"cover_compare: {hit_before} points hit before, {hit_after} after, {len(lost)} lost, {len(gained)} gained")
    sys.exit(1 if lost else 0)


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
# Placement and routing table of the units

import argparse
import os
import re
import sys

CORNERS = ("WC", "BC")
VIOLATIONS = re.compile(r"^\[INFO DRT-\d+\]\s+Number of violations = (\d+)\.?$")
NUMBER = re.compile(r"^-?[0-9]+(\.[0-9]+)?$")
COUNT = re.compile(r"^[0-9]+$")
COUNTS = ("signal_nets", "unrouted_nets", "cells", "flops")
FIGURES = ("area", "utilization")
COLUMNS = ("Unit", "Size used", "Cells", "Area (um2)", "Util.", "WC setup (ps)", "WC TNS (ps)",
           "BC setup (ps)", "BC hold (ps)", "WC hold (ps)", "Unrouted", "DRC", "RTL", "Result")


class UnitError(Exception):
    pass


def read_lines(path):
    try:
        with open(path) as handle:
            return handle.read().splitlines()
    except OSError as error:
        raise UnitError(f"cannot read {path}: {error.strerror}")
    except UnicodeDecodeError:
        raise UnitError(f"cannot read {path}: not text")


def parse_result(path):
    """Read the fixed-format file written after the final extraction."""
    result = {}
    for line in read_lines(path):
        fields = line.split()
        if fields and fields[0] == "size" and len(fields) > 1:
            key, value = "size", " ".join(fields[1:])
        elif len(fields) == 3 and fields[0] in ("setup_slack", "hold_slack", "setup_tns") \
                and fields[1] in CORNERS:
            if fields[2] == "none":
                raise UnitError(f"no {fields[0].split('_')[0]} path at corner {fields[1]}")
            if not NUMBER.match(fields[2]):
                raise UnitError(f"unparsed line {line!r}")
            key, value = (fields[0], fields[1]), float(fields[2])
        elif len(fields) == 2 and fields[0] in COUNTS and COUNT.match(fields[1]):
            key, value = fields[0], int(fields[1])
        elif len(fields) == 2 and fields[0] in FIGURES and NUMBER.match(fields[1]):
            key, value = fields[0], float(fields[1])
        else:
            raise UnitError(f"unparsed line {line!r}")

        # A second value for one key would leave the verdict to the order of the lines
        if key in result:
            raise UnitError(f"repeated line {line!r}")
        result[key] = value
    keys = [(check, corner) for check in ("setup_slack", "hold_slack", "setup_tns") for corner in CORNERS]
    for key in keys + list(COUNTS) + list(FIGURES) + ["size"]:
        if key not in result:
            name = " at ".join(key) if isinstance(key, tuple) else key
            raise UnitError(f"result gives no {name}")
    return result


def route_violations(path):
    """Violation count of the last detailed routing iteration."""
    found = [int(match.group(1)) for match in map(VIOLATIONS.match, read_lines(path)) if match]
    if not found:
        raise UnitError("route log gives no violation count")
    return found[-1]


def judge(work, unit):
    """Return the table row of one unit and the reasons it fails."""
    logs = os.path.join(work, "logs", "asap7", unit, "base")
    result_path = os.path.join(work, f"{unit}_pnr.txt")
    route_log = os.path.join(logs, "5_2_route.log")
    final_log = os.path.join(logs, "6_report.log")
    row = [unit] + ["-"] * (len(COLUMNS) - 2) + ["FAIL"]
    commit_path = os.path.join(work, f"{unit}_commit.txt")
    try:
        commit = read_lines(commit_path)[0].strip()
    except (UnitError, IndexError):
        commit = ""
    row[12] = commit or "-"
    try:
        if not os.path.exists(final_log):
            raise UnitError("the flow did not reach its final report")
        result = parse_result(result_path)
        if os.path.getmtime(result_path) < os.path.getmtime(route_log):
            raise UnitError("the result is older than the routing")

        # The commit file is written when a run starts. A flow log written since then with an
        # older result means that the last run stopped before its result, because the flow
        # keeps the logs of a failed step and the results of earlier runs.
        if not commit:
            raise UnitError(f"no source commit in {commit_path}")
        started = os.path.getmtime(commit_path)
        if os.path.getmtime(result_path) < started and \
                any(os.path.getmtime(os.path.join(logs, name)) > started for name in os.listdir(logs)):
            raise UnitError(f"the last run, started from {commit}, stopped before writing its result")
        violations = route_violations(route_log)

        # A layout of a tree with local changes has no commit to stand for it
        if commit.endswith("-modified"):
            raise UnitError(f"the layout was started from {commit}, a tree with local changes in rtl or syn")
    except (UnitError, OSError) as error:
        return row, [str(error)]

    row[1:12] = [
        result["size"], f"{result['cells']:,}", f"{result['area']:,.0f}", f"{result['utilization']:.0f}%",
        f"{result[('setup_slack', 'WC')]:+.1f}", f"{result[('setup_tns', 'WC')]:.1f}",
        f"{result[('setup_slack', 'BC')]:+.1f}", f"{result[('hold_slack', 'BC')]:+.1f}",
        f"{result[('hold_slack', 'WC')]:+.1f}", str(result["unrouted_nets"]), str(violations)]
    errors = []
    if result["unrouted_nets"]:
        errors.append(f"{result['unrouted_nets']} nets are not routed")
    if violations:
        errors.append(f"{violations} router DRC violations")
    for check in ("setup_slack", "hold_slack"):
        for corner in CORNERS:
            if result[(check, corner)] < 0:
                errors.append(f"negative {check.split('_')[0]} slack {result[(check, corner)]:.1f} ps "
                              f"at corner {corner}")
    row[13] = "FAIL" if errors else "pass"
    return row, errors


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--work", required=True)
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    # Judge every unit, then print one table
    rows = []
    failures = []
    for unit in args.units:
        print(f"pnr: reading the results of {unit}")
        row, errors = judge(args.work, unit)
        rows.append(row)
        failures += [f"{unit}: {error}" for error in errors]
    widths = [max(len(str(row[i])) for row in rows + [list(COLUMNS)]) for i in range(len(COLUMNS))]
    print()
    for row in [list(COLUMNS), ["-" * width for width in widths]] + rows:
        print("| " + " | ".join(str(cell).ljust(width) for cell, width in zip(row, widths)) + " |")
    print()

    # Judge against the sign-off rules
    for failure in failures:
        print(f"pnr: FAIL {failure}")
    passed = sum(row[-1] == "pass" for row in rows)
    print(f"pnr: {passed} of {len(rows)} units routed without DRC violations and met setup and hold "
          f"at both corners")
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
# Placement and routing summary of one unit

import argparse
import re
import sys

CORNERS = ("WC", "BC")
VIOLATIONS = re.compile(r"^\[INFO DRT-\d+\]\s+Number of violations = (\d+)\.?$")
NOT_RUN = (
    "the other units and the full design",
    "the gate-level top-level test of the routed netlist",
    "the Icarus run from unknown state through reset",
)


def fail(text):
    print(f"pnr: FAIL {text}")
    sys.exit(1)


def parse_result(path):
    """Read the fixed-format file written after the final extraction."""
    try:
        lines = open(path).read().splitlines()
    except OSError as error:
        fail(f"cannot read {path}: {error}")
    slacks = {}
    counts = {}
    for line in lines:
        fields = line.split()
        if len(fields) == 3 and fields[0] in ("setup_slack", "hold_slack") and fields[1] in CORNERS:
            if fields[2] == "none":
                fail(f"{path} has no {fields[0].split('_')[0]} path at corner {fields[1]}")
            slacks[(fields[0], fields[1])] = float(fields[2])
        elif len(fields) == 2 and fields[0] in ("signal_nets", "unrouted_nets", "instances", "flops") \
                and fields[1].isdigit():
            counts[fields[0]] = int(fields[1])
        else:
            fail(f"unparsed line in {path}: {line!r}")
    for check in ("setup_slack", "hold_slack"):
        for corner in CORNERS:
            if (check, corner) not in slacks:
                fail(f"{path} gives no {check} at corner {corner}")
    for key in ("signal_nets", "unrouted_nets", "instances", "flops"):
        if key not in counts:
            fail(f"{path} gives no {key}")
    return slacks, counts


def route_violations(path):
    """Violation count of the last detailed routing iteration."""
    try:
        lines = open(path).read().splitlines()
    except OSError as error:
        fail(f"cannot read {path}: {error}")
    found = [int(match.group(1)) for match in map(VIOLATIONS.match, lines) if match]
    if not found:
        fail(f"{path} gives no violation count")
    return found[-1]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", required=True)
    parser.add_argument("--result", required=True)
    parser.add_argument("--route-log", required=True)
    parser.add_argument("--drc", required=True)
    args = parser.parse_args()

    # Size and routing
    slacks, counts = parse_result(args.result)
    violations = route_violations(args.route_log)
    print(f"pnr: {args.unit} placed and routed, {counts['instances']} instances with fill and tap cells, "
          f"{counts['flops']} flops")
    print(f"pnr: {counts['signal_nets']} signal nets, {counts['unrouted_nets']} without a routed wire")
    print(f"pnr: {violations} router DRC violations after the last iteration (list in {args.drc})")

    # Slacks at both corners with extracted parasitics and a propagated clock
    for corner in CORNERS:
        print(f"pnr: corner {corner} setup slack {slacks[('setup_slack', corner)]:.1f} ps, "
              f"hold slack {slacks[('hold_slack', corner)]:.1f} ps")
    for item in NOT_RUN:
        print(f"pnr: not run: {item}")

    # Judge against the sign-off rules
    errors = []
    if counts["unrouted_nets"]:
        errors.append(f"{counts['unrouted_nets']} nets are not routed")
    if violations:
        errors.append(f"{violations} router DRC violations")
    for (check, corner), slack in sorted(slacks.items()):
        if slack < 0:
            errors.append(f"negative {check.split('_')[0]} slack {slack:.1f} ps at corner {corner}")
    if errors:
        fail(", ".join(errors))
    print(f"pnr: {args.unit} routed without DRC violations and meets setup and hold at both corners")


if __name__ == "__main__":
    main()

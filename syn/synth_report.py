#!/usr/bin/env python3
# Synthesis summary and copy count

import argparse
import re
import sys
from collections import defaultdict

FLOP = re.compile(r"^(DFF|SDF|ASYNC_DFF)\w*_ASAP7_75t_R$")
LATCH = re.compile(r"^(DHL|DLL)\w*_ASAP7_75t_R$")
COPY = re.compile(r"^aa_tmr_copy\$aa_top\.(.+)\.u_(?:(\w+)_)?copy([012])$")
COPY_CELL = "aa_tmr_copy$"
VOTE = re.compile(r"^aa_vote\$aa_top\.(.+)$")
RESET_CHAIN = re.compile(r"^aa_reset_chain\$aa_top\.g_reset\[(\d+)\]\.u_reset_sync\.g_chain\[(\d+)\]\.u_chain$")
RESET_VOTE = re.compile(r"^aa_vote\$aa_top\.g_reset\[(\d+)\]\.u_reset_vote$")
RESET_CHAINS = 2
RESET_STAGES = 2
BUFFERED = re.compile(r"^\[INFO RSZ-0038\] Inserted (\d+) buffers in (\d+) nets\.$")
SLACKS = ("unbuffered_slack", "worst_slack", "tns", "hold_slack", "reset_setup_slack", "reset_hold_slack")
COUNTS = ("setup_violations", "slew_violations", "cap_violations", "fanout_violations",
          "reset_slew_violations", "reset_cap_violations", "reset_fanout_violations")
RESET_TREES = 3
LIMIT_HEADER = re.compile(r"^Pin\s+Limit\s+(Cap|Fanout)\s+Slack$")
LIMIT_ROW = re.compile(r"^(\S+)\s+(-?[\d.]+)\s+(-?[\d.]+)\s+(-?[\d.]+) \(VIOLATED\)$")
UNITS = ["u_ctl", "u_wts", "u_rx", "u_cal", "u_seed", "u_clus", "u_feat", "u_l1", "u_l23", "u_exp", "u_out"]
UNIT_TABLE = ["rx", "cal", "seed", "clus", "feat", "l1", "l23", "exp", "wts", "out", "ctl"]
STAT_PREAMBLE = re.compile(r"^(\d+(\.\d+)*\. Printing statistics\.|"
                           r"Found gzip magic in file `[^']+', decompressing using zlib\.)$")
STAT_HEADER = re.compile(r"^\s+(\+-+(Local Count, excluding|Count including) submodules\.|"
                         r"\|\s+\+-(Local Area, excluding|Area including) submodules\.|\|(\s+\|)?)\s*$")
STAT_ROW = re.compile(r"^\s+(\d+|-)\s+([\d.]+(?:[eE][-+]?\d+)?|-) ( *)(\S+(?: \S+)*)$")
STAT_SEQUENTIAL = re.compile(r"^\s+of which used for sequential elements: ([\d.]+) \(([\d.]+|-?nan)%\)$")


def fail(text):
    print(f"synth: FAIL {text}")
    sys.exit(1)


def parse_modules(path, lines):
    """Read the module sections ahead of the design hierarchy, refusing any line they do not know."""
    section_title = re.compile(r"^=== (.+) ===$")
    module_area = re.compile(r"^\s+Chip area for module '\\?(.+)': ([\d.]+)$")
    modules = {}
    section = None
    group = None
    for number, line in enumerate(lines):
        if not line.strip():
            continue
        match = section_title.match(line)
        if match and match.group(1) == "design hierarchy":
            break
        if match:
            section = modules[match.group(1)] = {"cells": 0, "flops": 0, "children": {}}
            group = None
            continue
        if section is None:
            if STAT_PREAMBLE.match(line):
                continue
            fail(f"unparsed line in {path}: {line!r}")
        if STAT_HEADER.match(line) or STAT_SEQUENTIAL.match(line):
            continue
        match = module_area.match(line)
        if match:
            section["area"] = float(match.group(2))
            continue
        match = STAT_ROW.match(line)
        if not match:
            fail(f"unparsed line in {path}: {line!r}")
        count, _, indent, name = match.groups()
        if not indent:
            group = name
            if name == "cells":
                section["cells"] = int(count)
        elif indent == "  " and group == "cells":
            if FLOP.match(name):
                section["flops"] += int(count)
        elif indent == "  " and group == "submodules":
            section["children"][name] = int(count)
        else:
            fail(f"unparsed line in {path}: {line!r}")
    else:
        fail(f"{path} has no design hierarchy section")
    for name, section in modules.items():
        if "area" not in section:
            fail(f"{path} gives no area for module {name}")
    return modules, number


def parse_stat(path):
    """Read the module sections and the design hierarchy section, refusing any line they do not know."""
    try:
        lines = open(path).read().splitlines()
    except OSError as error:
        fail(f"cannot read {path}: {error}")
    modules, start = parse_modules(path, lines)
    area = re.compile(r"^\s+Chip area for top module '\\aa_top': ([\d.]+)$")
    blocks = 0
    stats = {"types": {}, "tree": {}, "modules": modules}
    for line in lines[start + 1:]:
        if not line.strip():
            continue
        if STAT_HEADER.match(line):
            if "Count including" in line:
                blocks += 1
            continue
        match = area.match(line)
        if match:
            stats["area"] = float(match.group(1))
            continue
        match = STAT_SEQUENTIAL.match(line)
        if match:
            stats["seq_area"] = float(match.group(1))
            continue
        match = STAT_ROW.match(line)
        if not match or blocks not in (1, 2):
            fail(f"unparsed line in {path}: {line!r}")
        count, size, _, name = match.groups()
        if blocks == 1:
            if count == "-" or size == "-":
                fail(f"module {name} has no cell count or area in the design hierarchy of {path}")
            stats["tree"][name] = (int(count), float(size))
        elif name == "cells":
            stats["cells"] = int(count)
        elif name.endswith("_ASAP7_75t_R") and count != "-":
            stats["types"][name] = int(count)
    for key in ("cells", "area"):
        if key not in stats:
            fail(f"{path} gives no {key}")
    return stats


def parse_timing(path):
    """Read the fixed-format timing summary written by the timing script."""
    result = {"paths": [], "reset_trees": []}
    try:
        lines = open(path).read().splitlines()
    except OSError as error:
        fail(f"cannot read {path}: {error}")
    for line in lines:
        fields = line.split()
        if len(fields) == 2 and fields[0] in SLACKS:
            result[fields[0]] = float(fields[1])
        elif len(fields) == 2 and fields[0] in COUNTS and fields[1].isdigit():
            result[fields[0]] = int(fields[1])
        elif len(fields) == 4 and fields[0] == "path":
            result["paths"].append((float(fields[1]), fields[2], fields[3]))
        elif len(fields) == 4 and fields[0] == "reset_tree" and fields[3].isdigit():
            result["reset_trees"].append((fields[1], fields[2], int(fields[3])))
        else:
            fail(f"unparsed line in {path}: {line!r}")
    for key in SLACKS + COUNTS:
        if key not in result:
            fail(f"{path} gives no {key}")
    if not result["paths"]:
        fail(f"{path} lists no paths")
    if len(result["reset_trees"]) != RESET_TREES:
        fail(f"{path} names {len(result['reset_trees'])} reset trees, not {RESET_TREES}")
    return result


def parse_limits(path):
    """Read the pins over their capacitance and fanout limits, refusing any line it does not know."""
    try:
        lines = open(path).read().splitlines()
    except OSError as error:
        fail(f"cannot read {path}: {error}")
    pins = {"max capacitance": [], "max fanout": []}
    section = None
    for line in lines:
        if not line.strip() or set(line.strip()) == {"-"}:
            continue
        if line.strip() in pins:
            section = line.strip()
            continue
        if LIMIT_HEADER.match(line.strip()):
            if section is None:
                fail(f"column header outside a section in {path}")
            continue
        match = LIMIT_ROW.match(line.strip())
        if not match or section is None:
            fail(f"unparsed line in {path}: {line!r}")
        pin, limit, value, slack = match.groups()
        pins[section].append((pin, float(limit), float(value), float(slack)))
    return pins


def check_sta_log(path):
    """Fail on errors and unlinked cells in the timing log."""
    try:
        lines = open(path).read().splitlines()
    except OSError as error:
        fail(f"cannot read {path}: {error}")
    warnings = 0
    buffered = []
    for line in lines:
        if line.startswith(("Error", "[ERROR")) or "not found" in line or "unknown" in line.lower():
            fail(f"timing log {path}: {line}")
        if line.startswith(("Warning", "[WARNING")):
            warnings += 1
        match = BUFFERED.match(line)
        if match:
            buffered.append((int(match.group(1)), int(match.group(2))))
    if len(buffered) != 2:
        fail(f"timing log {path} gives {len(buffered)} buffering results, not 2 (design, reset trees)")
    if not any(line.startswith("sta: done") for line in lines):
        fail(f"timing log {path} does not end with the done line")
    return warnings, buffered


def expected_copies(path, pattern=COPY, prefix=COPY_CELL):
    """Width of every kept register copy or voter from the elaborated design."""
    copies = {}
    module = None
    try:
        handle = open(path)
    except OSError as error:
        fail(f"cannot read {path}: {error}")
    with handle:
        for line in handle:
            if line.startswith("module "):
                name = line.split()[1].lstrip("\\")
                module = None
                if name.startswith(prefix):
                    if not pattern.match(name):
                        fail(f"{path} holds {name}, whose name gives no register and copy number")
                    module = name
                    copies[module] = None
            elif module and line.startswith("  wire ") and line.rstrip().endswith(" \\q"):
                fields = line.split()
                width = int(fields[fields.index("width") + 1]) if "width" in fields else 1
                copies[module] = width
            elif line.startswith("end"):
                module = None
    if not copies:
        fail(f"{path} holds no {'register copies' if pattern is COPY else 'kept voters'}")
    for module, width in copies.items():
        if width is None:
            fail(f"{path} gives no output q for {module}")
    return copies


def netlist_copies(path):
    """Flop and cell count of every module and how often each module is instantiated."""
    flops = defaultdict(int)
    cells = defaultdict(int)
    latches = 0
    uses = defaultdict(int)
    defined = set()
    module = None
    cell = re.compile(r"^  (\\\S+|\w+)\s+(\\\S+|\w+)\s*\($")
    try:
        handle = open(path)
    except OSError as error:
        fail(f"cannot read {path}: {error}")
    with handle:
        for line in handle:
            if line.startswith("module "):
                module = line.split()[1].split("(")[0].lstrip("\\")
                defined.add(module)
                continue
            match = cell.match(line)
            if not match or module is None:
                continue
            kind = match.group(1).lstrip("\\")
            if kind.endswith("_ASAP7_75t_R"):
                cells[module] += 1
            if FLOP.match(kind):
                flops[module] += 1
            elif LATCH.match(kind):
                latches += 1
            elif not kind.endswith("_ASAP7_75t_R"):
                uses[kind] += 1
    return flops, cells, uses, defined, latches


def unit_of(name):
    for unit in UNITS:
        if name.startswith(unit + ".") or name.startswith(unit + "/") or name.startswith(unit + "$"):
            return unit[2:]
    return "top"


def report_timing(args):
    """Print the timing summary, the pins over their limits and the worst paths."""
    warnings, [(buffers, nets), (reset_buffers, reset_nets)] = check_sta_log(args.sta_log)
    timing = parse_timing(args.timing)
    print(f"synth: timing log has {warnings} warnings")
    print(f"synth: worst setup slack before buffering {timing['unbuffered_slack']:.1f} ps")
    print(f"synth: {buffers} buffers inserted in {nets} nets, reset trees left out, no wire load")
    print(f"synth: worst setup slack {timing['worst_slack']:.1f} ps")
    print(f"synth: WNS {min(0.0, timing['worst_slack']):.1f} ps")
    print(f"synth: TNS {timing['tns']:.1f} ps")
    print(f"synth: worst hold slack (slow corner, ideal clock) {timing['hold_slack']:.1f} ps")
    print(f"synth: failing setup endpoints {timing['setup_violations']}")
    print(f"synth: nets over the slew, capacitance and fanout limits {timing['slew_violations']}, "
          f"{timing['cap_violations']}, {timing['fanout_violations']}")

    # Pins over their limits, with the reset trees named
    limits = parse_limits(args.limits)
    if len(limits["max capacitance"]) != timing["cap_violations"]:
        fail(f"{args.limits} lists {len(limits['max capacitance'])} pins over the capacitance limit, "
             f"the summary counts {timing['cap_violations']}")
    drivers = {driver: (net, loads) for net, driver, loads in timing["reset_trees"]}
    for net, driver, loads in timing["reset_trees"]:
        print(f"synth: reset tree {net} driven by {driver}, {loads} loads, left unbuffered")
    for section, rows in limits.items():
        for pin, limit, value, slack in rows:
            owner = f"reset tree {drivers[pin][0]}" if pin in drivers else "not a reset tree"
            print(f"synth: {section} {pin} limit {limit:g} value {value:g} ({owner})")
    print(f"synth: with the reset trees buffered too, {reset_buffers} more buffers in {reset_nets} nets")
    print(f"synth: reset tree setup slack {timing['reset_setup_slack']:.1f} ps, "
          f"hold slack {timing['reset_hold_slack']:.1f} ps")
    print(f"synth: nets over the slew, capacitance and fanout limits then {timing['reset_slew_violations']}, "
          f"{timing['reset_cap_violations']}, {timing['reset_fanout_violations']}")
    print(f"synth: worst {min(args.paths, len(timing['paths']))} setup paths")
    print(f"  {'slack ps':>9}  {'unit':<5} start -> end")
    for slack, start, end in timing["paths"][:args.paths]:
        print(f"  {slack:9.1f}  {unit_of(end):<5} {start} -> {end}")
    worst = {}
    for slack, start, end in timing["paths"]:
        unit = unit_of(end)
        if unit not in worst:
            worst[unit] = (slack, start, end)
    print("synth: worst listed setup slack by end unit")
    for unit, (slack, start, end) in sorted(worst.items(), key=lambda item: item[1][0]):
        print(f"  {unit:<5} {slack:9.1f}  {start} -> {end}")


def rolled_up(modules, name, path, totals, parents=()):
    """Cells, flops and area of a module with every module below it, each counted per instance."""
    if name in totals:
        return totals[name]
    if name not in modules:
        fail(f"{path} has no section for module {name}")
    if name in parents:
        fail(f"{path} nests module {name} in itself")
    module = modules[name]
    total = [module["cells"], module["flops"], module["area"]]
    for child, count in module["children"].items():
        cells, flops, area = rolled_up(modules, child, path, totals, parents + (name,))
        total[0] += count * cells
        total[1] += count * flops
        total[2] += count * area
    totals[name] = tuple(total)
    return totals[name]


def unit_table(stats, path):
    """Cells, flops and area of every unit with its submodules, summed from the module sections."""
    modules = stats["modules"]
    totals = {}
    cells, flops, area = rolled_up(modules, "aa_top", path, totals)
    if cells != stats["cells"] or stats["tree"].get("aa_top", (None,))[0] != cells:
        fail(f"the module sections of {path} add up to {cells} cells, its design hierarchy gives "
             f"{stats['tree'].get('aa_top', ('none',))[0]} for aa_top and {stats['cells']} in all")
    total_flops = sum(count for kind, count in stats["types"].items() if FLOP.match(kind))
    if flops != total_flops:
        fail(f"the module sections of {path} add up to {flops} flops, its design hierarchy gives {total_flops}")
    if abs(area - stats["area"]) > max(0.01, 1e-6 * stats["area"]):
        fail(f"the module sections of {path} add up to {area:.3f} um2, its design hierarchy gives "
             f"{stats['area']:.3f}")
    rows = []
    missing = []
    for unit in UNIT_TABLE:
        module = f"aa_{unit}$aa_top.u_{unit}"
        if module not in modules:
            missing.append(f"aa_{unit}")
            continue
        if module in stats["tree"] and stats["tree"][module][0] != modules[module]["cells"]:
            fail(f"{path} gives {module} {modules[module]['cells']} cells of its own in its section "
                 f"and {stats['tree'][module][0]} in the design hierarchy")
        rows.append((f"aa_{unit}", *rolled_up(modules, module, path, totals)))
    rows.append(("rest", cells - sum(row[1] for row in rows), flops - sum(row[2] for row in rows),
                 area - sum(row[3] for row in rows)))
    rows.append(("aa_top", cells, flops, area))
    lines = [f"{'unit':<8} {'cells':>9} {'flops':>8} {'area um2':>10}"]
    lines += [f"{name:<8} {count:9d} {flop_count:8d} {size:10.1f}" for name, count, flop_count, size in rows]
    return lines, missing


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--stat", required=True)
    parser.add_argument("--rtlil", required=True)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--copies", required=True)
    parser.add_argument("--units", required=True)
    parser.add_argument("--timing")
    parser.add_argument("--sta-log")
    parser.add_argument("--limits")
    parser.add_argument("--synthesis-only", action="store_true")
    parser.add_argument("--paths", type=int, default=15)
    args = parser.parse_args()
    if not args.synthesis_only and not (args.timing and args.sta_log and args.limits):
        fail("the timing summary, log and limit report are needed unless --synthesis-only is given")

    # Cells, flops and area
    stats = parse_stat(args.stat)
    flop_count = sum(count for kind, count in stats["types"].items() if FLOP.match(kind))
    latch_count = sum(count for kind, count in stats["types"].items() if LATCH.match(kind))
    print(f"synth: cells {stats['cells']}")
    print(f"synth: flops {flop_count}")
    print(f"synth: latches {latch_count}")
    print(f"synth: area {stats['area']:.1f} um2")

    # Sum the cells, flops and area of every unit
    units, missing = unit_table(stats, args.stat)
    with open(args.units, "w") as handle:
        handle.write("\n".join(units) + "\n")
    print(f"synth: cells, flops and area of every unit with its submodules, also in {args.units}")
    for line in units:
        print(f"  {line}")
    for unit in missing:
        print(f"synth: {unit} was not kept as a module, so its cells are counted in the rest")

    if args.synthesis_only:
        print("synth: timing not read, synthesis results only")
    else:
        report_timing(args)

    # Copy count of every protected register
    expected = expected_copies(args.rtlil)
    flops, cells, uses, defined, latches = netlist_copies(args.netlist)
    if latches or latch_count:
        fail(f"the netlist holds {max(latches, latch_count)} latches")
    groups = defaultdict(dict)
    for module, width in expected.items():
        path, name, copy = COPY.match(module).groups()
        if name:
            path = f"{path}.u_{name}"
        groups[path][int(copy)] = (module, width)
    errors = 0
    per_unit = defaultdict(lambda: [0, 0, 0])
    listing = []
    for path in sorted(groups):
        copies = groups[path]
        width = copies[0][1] if 0 in copies else 0
        found = 0
        for copy in range(3):
            if copy not in copies:
                print(f"synth: copy {copy} of {path} is missing from the elaborated design")
                errors += 1
                continue
            module, copy_width = copies[copy]
            if copy_width != width:
                print(f"synth: copy {copy} of {path} is {copy_width} bits wide, copy 0 is {width}")
                errors += 1
            if module not in defined or uses[module] != 1:
                print(f"synth: copy {copy} of {path} is not a kept cell of its own in the netlist")
                errors += 1
                continue
            found += flops[module]
            if flops[module] != width:
                print(f"synth: copy {copy} of {path} has {flops[module]} flops for {width} bits")
                errors += 1
        listing.append(f"{path} {width} {found}")
        unit = per_unit[unit_of(path)]
        unit[0] += 1
        unit[1] += width
        unit[2] += found
    with open(args.copies, "w") as handle:
        handle.write("register bits flops\n")
        handle.write("\n".join(listing) + "\n")
    print(f"synth: copy count of {len(groups)} protected registers, one line each in {args.copies}")
    print(f"  {'unit':<5} {'registers':>9} {'bits':>7} {'flops':>7} {'3 x bits':>8}")
    for name in sorted(per_unit):
        registers, bits, found = per_unit[name]
        print(f"  {name:<5} {registers:9d} {bits:7d} {found:7d} {3 * bits:8d}")
    total_bits = sum(unit[1] for unit in per_unit.values())
    total_found = sum(unit[2] for unit in per_unit.values())
    print(f"  {'all':<5} {len(groups):9d} {total_bits:7d} {total_found:7d} {3 * total_bits:8d}")

    # Kept voters, which synthesis would otherwise share between copies
    votes = expected_copies(args.rtlil, VOTE, "aa_vote$")
    for module, width in sorted(votes.items()):
        path = VOTE.match(module).group(1)
        if module not in defined or uses[module] != 1:
            print(f"synth: voter {path} is not a kept cell of its own in the netlist")
            errors += 1
        elif cells[module] < width:
            print(f"synth: voter {path} has {cells[module]} cells for {width} bits")
            errors += 1
    print(f"synth: {len(votes)} kept voters of {sum(votes.values())} bits")

    # Reset synchronizer chains and the voter of each tree, each a kept cell of its own
    chains = sorted(module for module in defined if RESET_CHAIN.match(module))
    tree_votes = sorted(module for module in votes if RESET_VOTE.match(module))
    chain_numbers = sorted(tuple(int(number) for number in RESET_CHAIN.match(module).groups())
                           for module in chains)
    vote_numbers = sorted(int(RESET_VOTE.match(module).group(1)) for module in tree_votes)
    expected_chains = [(tree, chain) for tree in range(RESET_TREES) for chain in range(RESET_CHAINS)]
    if chain_numbers != expected_chains:
        print(f"synth: reset synchronizer chains {chain_numbers} in the netlist, not {expected_chains}")
        errors += 1
    if vote_numbers != list(range(RESET_TREES)):
        print(f"synth: reset tree voters {vote_numbers} in the elaborated design, not 0 to {RESET_TREES - 1}")
        errors += 1
    for module in chains:
        if uses[module] != 1 or flops[module] != RESET_STAGES:
            print(f"synth: reset chain {module} is used {uses[module]} times with {flops[module]} flops, "
                  f"not once with {RESET_STAGES}")
            errors += 1
    for module in tree_votes:
        if votes[module] != 1:
            print(f"synth: reset tree voter {module} is {votes[module]} bits wide, not 1")
            errors += 1
    print(f"synth: {len(chains)} reset synchronizer chains and {len(tree_votes)} kept reset tree voters")
    if missing or errors:
        fail(f"{len(missing)} units not kept as modules, {errors} copy count errors")
    print("synth: every protected register keeps three copies of its width in flops, every voter its own cells")


if __name__ == "__main__":
    main()

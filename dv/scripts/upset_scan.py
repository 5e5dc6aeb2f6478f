#!/usr/bin/env python3
"""Upset scan: every flop of the design, split into data and control."""
import argparse
import os
import re
import subprocess
import sys
from collections import OrderedDict

UNITS = ["aa_top", "aa_rx", "aa_cal", "aa_seed", "aa_clus", "aa_feat", "aa_l1", "aa_l23", "aa_exp",
         "aa_wts", "aa_out", "aa_ctl"]

CELL_RE = re.compile(r"^\s*cell \$dff (\S+)$")
CONNECT_RE = re.compile(r"^\s*connect \\Q (.*)$")
WIRE_RE = re.compile(r"^\s*wire (?:width (\d+) )?.*?\\(\S+)$")
MEMORY_RE = re.compile(r"^\s*memory width (\d+) size (\d+) \\(\S+)$")
SRC_RE = re.compile(r'^\s*attribute \\src "([^"|:]+)')
PART_RE = re.compile(r"\\(\S+)(?: \[(\d+)(?::(\d+))?\])?")


def fail(message):
    print(f"upset scan: ERROR {message}")
    sys.exit(1)


def run_yosys(args, rtlil, live):
    # Elaborate, keep the processes' flops, then list the ones whose outputs are read
    script = (f"read_slang --std 1364-2005 -f {args.filelist} --top {args.top}; proc; "
              f"write_rtlil {rtlil}; opt_clean; tee -q -o {live} select -list t:$dff")
    print(f"upset scan: running yosys on {args.filelist}", flush=True)
    result = subprocess.run([args.yosys, "-q", "-p", script], stdout=subprocess.PIPE,
                            stderr=subprocess.STDOUT, text=True)
    if result.returncode != 0:
        print(result.stdout[-4000:])
        fail(f"yosys exited with status {result.returncode}")


def parse_q(text, cell):
    # Split a Q signal into register names and bit ranges
    text = text.strip()
    if text.startswith("{"):
        if not text.endswith("}"):
            fail(f"unparsed Q of {cell}: {text}")
        text = text[1:-1]
    parts = []
    position = 0
    for match in PART_RE.finditer(text):
        if text[position:match.start()].strip():
            fail(f"unparsed Q of {cell}: {text}")
        name, high, low = match.group(1), match.group(2), match.group(3)
        if high is None:
            parts.append((name, None, None))
        else:
            parts.append((name, int(high), int(low if low is not None else high)))
        position = match.end()
    if text[position:].strip() or not parts:
        fail(f"unparsed Q of {cell}: {text}")
    return parts


def read_flops(rtlil, live):
    # Gather live flops by register name, and every memory
    live_cells = set()
    with open(live) as handle:
        for line in handle:
            line = line.strip()
            if line:
                live_cells.add(line.split("/", 1)[1] if "/" in line else line)
    registers = OrderedDict()
    widths = {}
    dead = {}
    dead_cells = 0
    cell = None
    source = None
    cell_source = None
    with open(rtlil) as handle:
        for line in handle:
            match = SRC_RE.match(line)
            if match:
                source = match.group(1)
                continue
            match = CELL_RE.match(line)
            if match:
                cell = match.group(1)
                cell_source, source = source, None
                continue
            wire = WIRE_RE.match(line)
            if wire:
                widths[wire.group(2)] = int(wire.group(1) or 1)
                continue
            memory = MEMORY_RE.match(line)
            if memory:
                width, size, name = int(memory.group(1)), int(memory.group(2)), memory.group(3)
                registers[name] = {"bits": set(range(width)), "depth": size, "module": module_of(source)}
                source = None
                continue
            if not line.startswith("    "):
                source = None
            if cell is None:
                continue
            match = CONNECT_RE.match(line)
            if match:
                if cell not in live_cells:
                    # Count the unread flop cells and their bits by variable and module
                    dead_cells += 1
                    for name, high, low in parse_q(match.group(1), cell):
                        if high is None:
                            bits = widths.get(name, 1)
                        else:
                            bits = high - low + 1
                        key = (name.rsplit(".", 1)[-1], module_of(cell_source))
                        dead[key] = dead.get(key, 0) + bits
                else:
                    for name, high, low in parse_q(match.group(1), cell):
                        entry = registers.setdefault(name, {"bits": set(), "depth": 1,
                                                            "module": module_of(cell_source)})
                        if high is None:
                            if name not in widths:
                                fail(f"flop {cell} drives the undeclared wire {name}")
                            entry["bits"].update(range(widths[name]))
                        else:
                            entry["bits"].update(range(low, high + 1))
                cell = None
            elif line.strip() == "end":
                fail(f"flop {cell} has no Q connection")
    for name, entry in registers.items():
        entry["declared"] = widths.get(name)
    return registers, dead, dead_cells


def module_of(source):
    # One module per file, so the file names the module that declares the flop
    if source is None:
        fail("a flop has no source location")
    return os.path.splitext(os.path.basename(source))[0]


def read_patterns(path):
    # Class lines, each a class, a path pattern and a reason
    patterns = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            fields = line.split(None, 2)
            if len(fields) != 3 or fields[0] not in ("data", "event", "holds", "reaches"):
                fail(f"{path}:{number}: expected a class (data, event, holds or reaches), a pattern and a reason")
            if fields[0] == "reaches":
                if not fields[1].endswith(".*") or "*" in fields[1][:-2]:
                    fail(f"{path}:{number}: a reaches pattern is an instance path ending in .*")
                patterns.append((fields[0], fields[1], None))
                continue
            if fields[0] == "holds":
                if fields[1] not in UNITS:
                    fail(f"{path}:{number}: unknown unit {fields[1]}")
                patterns.append((fields[0], fields[1], None))
                continue
            regex = re.compile("^" + re.escape(fields[1]).replace(r"\*", ".*") + "$")
            patterns.append((fields[0], fields[1], regex))
    return patterns


def unit_of(name):
    head = name.split(".", 1)[0]
    if "." in name and head.startswith("u_") and "aa_" + head[2:] in UNITS:
        return "aa_" + head[2:]
    return "aa_top"


def recursive_modules(targets):
    # Modules with a target inside another target instance of the same module instantiate
    # themselves, and Verilator reaches their deeper instances by neither hierarchical
    # name nor bind
    scopes = {}
    for name, _, _, _, _, module in targets:
        scopes.setdefault(module, []).append(name.rsplit(".", 1)[0] if "." in name else "")
    return {module for module, found in scopes.items()
            if any(inner.startswith(outer + ".") for outer in found for inner in found)}


def write_flips(path, targets, registers, through_scope):
    # Give every target of the testbench a mask of its declared width and one nonblocking
    # write that applies it, so that Verilator evaluates the logic behind the target again
    # only when an upset lands. Targets of the modules in through_scope are flipped through
    # the scope table instead.
    written = []
    for index, (name, width, depth, _, _, module) in enumerate(targets):
        if module in through_scope:
            continue
        if depth != 1:
            fail(f"register {name} is a memory of {depth} words, which the testbench cannot flip")
        if registers[name]["declared"] is None:
            fail(f"register {name} has no declared width")
        written.append((index, name, width, registers[name]["declared"]))
    lines = ["// Upset writes, generated by dv/scripts/upset_scan.py from the control flops of the design",
             f"localparam int UPSET_WRITE_TARGETS = {len(targets)};", "event upset_write_request;", ""]
    lines += [f"logic [{declared - 1}:0] upset_mask_{index};" for index, _, _, declared in written]
    lines += ["", "initial begin"]
    lines += [f"  upset_mask_{index} = '0;" for index, _, _, _ in written]
    lines += ["end", "", "function automatic string upset_write_path(int index);", "  case (index)"]
    lines += [f'    {index}: return "{name}";' for index, (name, _, _, _, _, _) in enumerate(targets)]
    lines += ['    default: return "";', "  endcase", "endfunction", ""]
    lines += ["function automatic bit upset_write_through_scope(int index);", "  case (index)"]
    lines += [f"    {index}: return 1;" for index, target in enumerate(targets) if target[5] in through_scope]
    lines += ["    default: return 0;", "  endcase", "endfunction", ""]
    lines += ["function automatic bit upset_write_mark(int index, int bit_index);", "  case (index)"]
    for index, _, width, _ in written:
        lines.append(f"    {index}: if (bit_index >= 0 && bit_index < {width}) begin")
        lines.append(f"      upset_mask_{index}[bit_index] = !upset_mask_{index}[bit_index];")
        lines.append("      return 1;")
        lines.append("    end")
    lines += ["    default: ;", "  endcase", "  return 0;", "endfunction", ""]
    lines += ["always @(upset_write_request) begin"]
    for index, name, _, _ in written:
        lines.append(f"  if (upset_mask_{index} != '0) begin")
        lines.append(f"    dut.{name} <= dut.{name} ^ upset_mask_{index};")
        lines.append(f"    upset_mask_{index} = '0;")
        lines.append("  end")
    lines.append("end")
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--filelist", default="rtl/aa_top.f")
    parser.add_argument("--top", default="aa_top")
    parser.add_argument("--yosys", default="yosys")
    parser.add_argument("--classes", default="dv/top/aa_tb_data_regs.txt")
    parser.add_argument("--out", default="build/top/scan")
    parser.add_argument("--check", action="store_true", help="exit with an error when a unit has no control flop")
    parser.add_argument("--list", action="store_true", help="print every register with its class")
    parser.add_argument("--reuse", action="store_true", help="classify the flops of the last run again")
    args = parser.parse_args()

    os.makedirs(args.out, exist_ok=True)
    rtlil = os.path.join(args.out, "flops.il")
    live = os.path.join(args.out, "live.txt")
    if not (args.reuse and os.path.exists(rtlil) and os.path.exists(live)):
        run_yosys(args, rtlil, live)
    registers, dead, dead_cells = read_flops(rtlil, live)
    if not registers:
        fail("yosys reported no flops")
    patterns = read_patterns(args.classes)
    used = set()

    # Classify every register
    counts = {unit: {"data": 0, "control": 0, "event": 0} for unit in UNITS}
    targets = []
    for name, entry in registers.items():
        if not entry["bits"]:
            fail(f"register {name} has no bits")
        width = max(entry["bits"]) + 1
        flops = len(entry["bits"]) * entry["depth"]
        unit = unit_of(name)
        kind = "control"
        for pattern_kind, pattern, regex in patterns:
            if regex is not None and regex.match(name):
                kind = pattern_kind
                used.add(pattern)
                break
        counts[unit][kind] += flops
        if args.list:
            print(f"{kind:7s} {unit:7s} {flops:6d} {name}")
        if kind != "data":
            targets.append((name, width, entry["depth"], unit, kind, entry["module"]))
    holders = [unit for kind, unit, _ in patterns if kind == "holds"]
    for kind, pattern, _ in patterns:
        if kind not in ("holds", "reaches") and pattern not in used:
            print(f"upset scan: note, pattern {pattern} matches no register")

    # Report flops per unit; event flops are control on the disagreement path
    total = sum(len(entry["bits"]) * entry["depth"] for entry in registers.values())
    print(f"upset scan: {total} flops in {len(registers)} registers, "
          f"{dead_cells} flop cells never read left out ({sum(dead.values())} bits)")
    for (var, module), bits in sorted(dead.items(), key=lambda item: (item[0][1], item[0][0])):
        print(f"upset scan:   never read: {var} in {module}, {bits} bits")
    print(f"upset scan: {'unit':8s} {'data':>8s} {'control':>8s} {'of which':>9s}")
    print(f"upset scan: {'':8s} {'':>8s} {'':>8s} {'events':>9s}")
    missing = []
    for unit in UNITS:
        row = counts[unit]
        control = row["control"] + row["event"]
        print(f"upset scan: {unit:8s} {row['data']:8d} {control:8d} {row['event']:9d}")
        if row["control"] == 0 and unit in holders:
            missing.append(unit)
    status = "ok" if not missing else "no control flop in " + " ".join(missing)

    # Every instance that the campaign must reach holds injected copies
    reached = []
    for kind, pattern, _ in patterns:
        if kind != "reaches":
            continue
        prefix = pattern[:-1]
        found = [target for target in targets if target[0].startswith(prefix) and target[4] == "control"]
        bits = sum((target[1]) * target[2] for target in found)
        print(f"upset scan: reaches {pattern}: {len(found)} control registers, {bits} flops")
        reached.append((prefix, len(found)))
        if not found:
            missing.append(pattern)
    if missing:
        status = "no control flop in " + " ".join(missing)

    # Write the target list, the Verilator configuration that lets the testbench find the
    # targets, and the testbench task that flips them
    with open(os.path.join(args.out, "upset_targets.txt"), "w") as handle:
        handle.write(f"# generated by dv/scripts/upset_scan.py\n")
        handle.write(f"status {status}\n")
        for unit in UNITS:
            row = counts[unit]
            handle.write(f"unit {unit} {row['data']} {row['control'] + row['event']}\n")
        for prefix, found in reached:
            handle.write(f"reaches {prefix} {found}\n")
        for name, width, depth, unit, kind, _ in targets:
            scope, var = name.rsplit(".", 1) if "." in name else (".", name)
            handle.write(f"flop {unit} {kind} {scope} {var} {width} {depth}\n")
    through_scope = recursive_modules(targets)
    with open(os.path.join(args.out, "upset.vlt"), "w") as handle:
        handle.write("`verilator_config\n")
        handle.write("// Generated by dv/scripts/upset_scan.py from the control flops of the design\n")
        for module, var in sorted({(module, name.rsplit(".", 1)[-1]) for name, _, _, _, _, module in targets}):
            rule = "public_flat_rw" if module in through_scope else "public_flat_rd"
            handle.write(f'{rule} -module "{module}" -var "{var}"\n')
    write_flips(os.path.join(args.out, "upset_write.svh"), targets, registers, through_scope)
    if through_scope:
        print(f"upset scan: flops of {' '.join(sorted(through_scope))} are flipped through the scope table")
    print(f"upset scan: {len(targets)} control registers written to {args.out}")
    if missing:
        print(f"upset scan: ERROR {status}")
        if args.check:
            sys.exit(1)


if __name__ == "__main__":
    main()

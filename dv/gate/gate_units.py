#!/usr/bin/env python3
# RTL units in place of netlist modules

import argparse
import re
import sys

HEADER = re.compile(r"^module\s+(\\\S+|[A-Za-z_][\w$]*)\s*[(;]")
INSTANCE = re.compile(r"^\s*(\\\S+|[A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(")
PORT = re.compile(r"^\s*(input|output|inout)\b\s*(\[[^\]]*\])?\s*(\\\S+|[A-Za-z_][\w$]*)\s*;")
KEYWORDS = {"module", "input", "output", "inout", "wire", "reg", "assign", "endmodule"}


def read_modules(path):
    modules = {}
    order = []
    name = None
    lines = []
    with open(path) as netlist:
        for line in netlist:
            if name is None:
                match = HEADER.match(line)
                if match:
                    name = match.group(1)
                    lines = [line]
                continue
            lines.append(line)
            if line.startswith("endmodule"):
                modules[name] = lines
                order.append(name)
                name = None
    if name is not None:
        sys.exit(f"gate units: module {name} has no endmodule")
    return modules, order


def instances(lines):
    for line in lines[1:]:
        match = INSTANCE.match(line)
        if match and match.group(1) not in KEYWORDS:
            yield match.group(1)


def reachable(top, modules):
    seen = set()
    stack = [top]
    while stack:
        name = stack.pop()
        if name in seen:
            continue
        seen.add(name)
        stack.extend(child for child in instances(modules[name]) if child in modules)
    return seen


def cells(names, modules):
    return sum(1 for name in names for child in instances(modules[name]) if child not in modules)


def wrapper(name, unit, lines):
    header = []
    for line in lines:
        header.append(line)
        if line.rstrip().endswith(";"):
            break
    ports = []
    for line in lines:
        match = PORT.match(line)
        if match:
            ports.append((match.group(1), match.group(2) or "", match.group(3)))
    if not ports:
        sys.exit(f"gate units: no ports found in {name}")
    text = ["// RTL of the unit in place of its netlist\n"]
    text += header
    for direction, width, port in ports:
        text.append(f"  {direction} {width + ' ' if width else ''}{port};\n")
    text.append(f"  {unit} u_rtl (\n")
    text.append(",\n".join(f"      .{port.lstrip(chr(92))}({port} )" for _, _, port in ports))
    text.append("\n  );\nendmodule\n")
    return text


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--top-rtl", required=True, help="RTL top level, to refuse units it parameterizes")
    parser.add_argument("units", nargs="+", help="units to run as RTL, such as l1 for aa_l1")
    args = parser.parse_args()

    print(f"gate units: reading {args.netlist}", flush=True)
    modules, order = read_modules(args.netlist)
    if "aa_top" not in modules:
        sys.exit("gate units: the netlist has no module aa_top")
    with open(args.top_rtl) as rtl:
        top_text = rtl.read()

    # Find the units kept as modules of their own below aa_top
    kept = {}
    for child in set(instances(modules["aa_top"])):
        match = re.match(r"^\\(aa_\w+)\$aa_top\.u_(\w+)$", child)
        if match and child in modules:
            kept[match.group(1)] = child
    for unit in sorted(kept):
        print(f"gate units: {unit} is kept as {kept[unit]}, {cells(reachable(kept[unit], modules), modules)} cells",
              flush=True)

    # A unit left as a black box by its synthesis runs as RTL as it stands
    open_units = {child for child in instances(modules["aa_top"]) if child.startswith("aa_") and child not in modules}
    for unit in sorted(open_units):
        print(f"gate units: {unit} is not in the netlist", flush=True)

    # Replace each named unit by a wrapper around its RTL
    replaced = {}
    for short in args.units:
        unit = f"aa_{short}"
        if unit in open_units:
            continue
        if unit not in kept:
            sys.exit(f"gate units: {unit} is not kept as a module of its own; kept: {' '.join(sorted(kept))}")
        if re.search(rf"^\s*{unit}\s*#\(", top_text, re.MULTILINE):
            sys.exit(f"gate units: the RTL top level sets parameters of {unit}, so it cannot stand in")
        replaced[kept[unit]] = unit

    # Write every module still reached from aa_top
    netlist_modules = dict(modules)
    for name in replaced:
        netlist_modules[name] = [modules[name][0], "endmodule\n"]
    missing = open_units - {f"aa_{short}" for short in args.units}
    if missing:
        sys.exit(f"gate units: {' '.join(sorted(missing))} not in the netlist and not named to run as RTL")
    needed = reachable("aa_top", netlist_modules)
    gates = cells(needed - set(replaced), netlist_modules)
    with open(args.out, "w") as out:
        rtl_units = ' '.join(f"aa_{short}" for short in args.units)
        out.write(f"// {args.netlist} with RTL for {rtl_units}, by gate_units.py\n")
        for name in order:
            if name not in needed:
                continue
            if name in replaced:
                out.writelines(wrapper(name, replaced[name], modules[name]))
            else:
                out.writelines(modules[name])
    print(f"gate units: RTL for {rtl_units}; {gates} cells remain as gates", flush=True)


if __name__ == "__main__":
    main()

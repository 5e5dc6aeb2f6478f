#!/usr/bin/env python3
# RTL units in place of netlist modules

import argparse
import re
import sys

HEADER = re.compile(r"^module\s+(\\\S+|[A-Za-z_][\w$]*)\s*[(;]")
INSTANCE = re.compile(r"^\s*(\\\S+|[A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(")
PORT = re.compile(r"^\s*(input|output|inout)\b\s*(\[[^\]]*\])?\s*(\\\S+|[A-Za-z_][\w$]*)\s*;")
KEYWORDS = {"module", "input", "output", "inout", "wire", "reg", "assign", "endmodule"}


class Module:
    def __init__(self, header):
        self.header = [header]
        self.header_done = header.rstrip().endswith(";")
        self.ports = []
        self.children = set()
        self.cells = 0


def read_modules(path):
    modules = {}
    order = []
    module = None
    with open(path) as netlist:
        for line in netlist:
            if module is None:
                match = HEADER.match(line)
                if match:
                    name = match.group(1)
                    module = Module(line)
                continue
            if line.startswith("endmodule"):
                modules[name] = module
                order.append(name)
                module = None
                continue
            if not module.header_done:
                module.header.append(line)
                module.header_done = line.rstrip().endswith(";")
                continue
            match = PORT.match(line)
            if match:
                module.ports.append((match.group(1), match.group(2) or "", match.group(3)))
                continue
            match = INSTANCE.match(line)
            if match and match.group(1) not in KEYWORDS:
                module.children.add(match.group(1))
                module.cells += 1
    if module is not None:
        sys.exit(f"gate units: module {name} has no endmodule")
    for module in modules.values():
        module.cells -= sum(1 for child in module.children if child in modules)
    return modules, order


def reachable(top, modules, replaced=()):
    seen = set()
    stack = [top]
    while stack:
        name = stack.pop()
        if name in seen:
            continue
        seen.add(name)
        if name not in replaced:
            stack.extend(child for child in modules[name].children if child in modules)
    return seen


def cells(names, modules):
    return sum(modules[name].cells for name in names)


def wrapper(name, unit, module, params):
    if not module.ports:
        sys.exit(f"gate units: no ports found in {name}")
    text = ["// RTL of the unit in place of its netlist\n"]
    text += module.header
    for direction, width, port in module.ports:
        text.append(f"  {direction} {width + ' ' if width else ''}{port};\n")
    if params:
        text.append(f"  {unit} #(\n")
        text.append(",\n".join(f"      .{param}({value})" for param, value in params))
        text.append("\n  ) u_rtl (\n")
    else:
        text.append(f"  {unit} u_rtl (\n")
    text.append(",\n".join(f"      .{port.lstrip(chr(92))}({port} )" for _, _, port in module.ports))
    text.append("\n  );\nendmodule\n")
    return text


def top_defaults(top_text):
    """Default values of the parameters of the RTL top level."""
    header = re.search(r"^module\s+aa_top\s*#\((.*?)\)\s*\(", top_text, re.MULTILINE | re.DOTALL)
    if not header:
        return {}
    return dict(re.findall(r"parameter\s*(?:\[[^\]]*\])?\s*(\w+)\s*=\s*([^,\n]+?)\s*(?:,|$)", header.group(1),
                           re.MULTILINE))


def unit_params(unit, top_text):
    """Parameters that the RTL top level sets on a unit, at the top level's defaults.

    The netlist was synthesized with those defaults, so the RTL of the unit gets the
    same values. A parameter set from anything but a top-level parameter or a
    number stops the script.
    """
    instance = re.search(rf"^\s*{unit}\s*#\((.*?)\)\s*u_\w+\s*\(", top_text, re.MULTILINE | re.DOTALL)
    if not instance:
        return []
    defaults = top_defaults(top_text)
    params = []
    for param, value in re.findall(r"\.(\w+)\s*\(\s*([^()]*?)\s*\)", instance.group(1)):
        if value in defaults:
            value = defaults[value]
        elif not re.fullmatch(r"\d*'?[bdhoBDHO]?[0-9a-fA-F_]+", value):
            sys.exit(f"gate units: the RTL top level sets {param} of {unit} to {value}, which is no top-level "
                     "parameter or number")
        params.append((param, value))
    return params


def renamed(name, unit):
    """Module name of a unit netlist's submodule, apart from every RTL module."""
    return f"{name}$gate_{unit} " if name.startswith("\\") else f"\\{name}$gate_{unit} "


def splice(args, top_text):
    """Write unit netlists of their own syntheses for the RTL of those units."""
    with open(args.out, "w") as out:
        out.write("// Unit netlists for the RTL of their units, by gate_units.py\n")
        for item in args.unit_netlist:
            unit, _, path = item.partition("=")
            if not unit.startswith("aa_") or not path:
                sys.exit(f"gate units: give a unit netlist as aa_UNIT=PATH, not {item}")
            print(f"gate units: reading {path}", flush=True)
            modules, order = read_modules(path)
            if unit not in modules:
                sys.exit(f"gate units: {path} has no module {unit}")
            if re.search(rf"^\s*{unit}\s*#\(", top_text, re.MULTILINE):
                sys.exit(f"gate units: the RTL top level sets parameters of {unit}, so its netlist cannot stand in")
            needed = reachable(unit, modules)
            names = {name: renamed(name, unit) for name in needed if name != unit}
            print(f"gate units: {unit} from {path}, {cells(needed, modules)} cells in {len(needed)} modules",
                  flush=True)

            # Copy the modules reached from the unit, renaming its submodules at their headers and
            # instances so that none meets an RTL module of the same name
            out.write(f"// {path}\n")
            copying = False
            with open(path) as netlist:
                for line in netlist:
                    match = HEADER.match(line)
                    if match:
                        copying = match.group(1) in needed
                        if match.group(1) in names:
                            line = line[:match.start(1)] + names[match.group(1)] + line[match.end(1):].lstrip()
                    elif copying:
                        match = INSTANCE.match(line)
                        if match and match.group(1) in names:
                            line = line[:match.start(1)] + names[match.group(1)] + line[match.end(1):].lstrip()
                    if copying:
                        out.write(line)
                        if line.startswith("endmodule"):
                            copying = False
    print(f"gate units: wrote {args.out}", flush=True)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", help="netlist of the whole design")
    parser.add_argument("--unit-netlist", action="append", default=[], metavar="aa_UNIT=PATH",
                        help="netlist of one unit's own synthesis, to splice into the RTL top level")
    parser.add_argument("--out", required=True)
    parser.add_argument("--top-rtl", required=True, help="RTL top level, to refuse units it parameterizes")
    parser.add_argument("units", nargs="*", help="units of --netlist to run as RTL, such as l1 for aa_l1")
    args = parser.parse_args()
    with open(args.top_rtl) as rtl:
        top_text = rtl.read()

    # Unit netlists go into the RTL top level, and the whole netlist takes RTL units
    if args.unit_netlist:
        if args.netlist or args.units:
            sys.exit("gate units: give either unit netlists or a whole netlist with units to run as RTL")
        splice(args, top_text)
        return
    if not args.netlist or not args.units:
        sys.exit("gate units: give a whole netlist and the units to run as RTL, or unit netlists")

    print(f"gate units: reading {args.netlist}", flush=True)
    modules, order = read_modules(args.netlist)
    if "aa_top" not in modules:
        sys.exit("gate units: the netlist has no module aa_top")

    # Find the units kept as modules of their own below aa_top
    kept = {}
    for child in modules["aa_top"].children:
        match = re.match(r"^\\(aa_\w+)\$aa_top\.u_(\w+)$", child)
        if match and child in modules:
            kept[match.group(1)] = child
    for unit in sorted(kept):
        print(f"gate units: {unit} is kept as {kept[unit]}, {cells(reachable(kept[unit], modules), modules)} cells",
              flush=True)

    # A unit left as a black box by its synthesis runs as RTL as it stands
    open_units = {child for child in modules["aa_top"].children if child.startswith("aa_") and child not in modules}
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
        params = unit_params(unit, top_text)
        for param, value in params:
            print(f"gate units: {unit} takes {param} = {value}, the top level's default", flush=True)
        replaced[kept[unit]] = (unit, params)

    # Write every module still reached from aa_top, copying the netlist text
    missing = open_units - {f"aa_{short}" for short in args.units}
    if missing:
        sys.exit(f"gate units: {' '.join(sorted(missing))} not in the netlist and not named to run as RTL")
    needed = reachable("aa_top", modules, replaced)
    gates = cells(needed - set(replaced), modules)
    rtl_units = " ".join(f"aa_{short}" for short in args.units)
    with open(args.out, "w") as out, open(args.netlist) as netlist:
        out.write(f"// {args.netlist} with RTL for {rtl_units}, by gate_units.py\n")
        for name, (unit, params) in replaced.items():
            out.writelines(wrapper(name, unit, modules[name], params))
        copying = False
        for line in netlist:
            if not copying:
                match = HEADER.match(line)
                copying = bool(match) and match.group(1) in needed and match.group(1) not in replaced
            if copying:
                out.write(line)
                if line.startswith("endmodule"):
                    copying = False
    print(f"gate units: RTL for {rtl_units}; {gates} cells remain as gates", flush=True)


if __name__ == "__main__":
    main()

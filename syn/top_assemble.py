#!/usr/bin/env python3
# ============================================================================
# top_assemble.py : unit layouts and glue netlist for etm_top timing
# ============================================================================

import argparse
import os
import re
import sys

INSTANCE = re.compile(r"^\s*(etm_\w+)\s*(#\((?:[^()]|\([^()]*\))*\))?\s*(\\\S+|\w+)\s*\(\s*$")
CONNECTION = re.compile(r"^\s*\.(\w+)\((.*)\),?\s*$")
PORT = re.compile(r"^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?(\w+)\s*;")
CONSTANT = re.compile(r"^(\d+)'[bhdo][0-9a-fA-FxXzZ_]+$")
PARAMETER = re.compile(r"^\s*parameter\s+(?:integer\s+)?(\w+)\s*=\s*(\d+)\s*;")
VALUE = re.compile(r"\.(\w+)\((\d+)'s?([bhdo])([0-9a-fA-F_]+)\)")


def split_top(text):
    # Bits of a connection: a net, a bit select, a constant or a list in braces
    text = text.strip()
    if not text:
        return 0
    if text.startswith("{") and text.endswith("}"):
        return sum(split_top(part) for part in text[1:-1].split(","))
    match = CONSTANT.match(text)
    if match:
        return int(match.group(1))
    return 1


def read_glue(path):
    instances = []
    current = None
    with open(path) as handle:
        for line in handle:
            match = INSTANCE.match(line)
            if match:
                current = {
                    "module": match.group(1),
                    "parameters": (match.group(2) or "")[2:-1],
                    "name": match.group(3).lstrip("\\"),
                    "pins": {},
                }
                instances.append(current)
                continue
            if current is None:
                continue
            match = CONNECTION.match(line)
            if match:
                current["pins"][match.group(1)] = split_top(match.group(2))
            elif line.strip().startswith(");"):
                current = None
    return instances


def read_ports(path):
    ports = {}
    with open(path) as handle:
        for line in handle:
            match = PORT.match(line)
            if match:
                msb, lsb = match.group(2), match.group(3)
                width = 1 if msb is None else abs(int(msb) - int(lsb)) + 1
                ports[match.group(4)] = (match.group(1), width)
            elif line.startswith(" assign") or "ASAP7" in line:
                break
    return ports


def read_defaults(path):
    # Parameters of a module as written, with which its layout was made
    defaults = {}
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                match = PARAMETER.match(line)
                if match:
                    defaults[match.group(1)] = int(match.group(2))
    return defaults


def read_values(text):
    bases = {"b": 2, "o": 8, "d": 10, "h": 16}
    return {name: int(digits.replace("_", ""), bases[base])
            for name, _, base, digits in VALUE.findall(text)}


def rename_module(source_path, target_path, module, name):
    with open(source_path) as source, open(target_path, "w") as target:
        renamed = False
        for line in source:
            if not renamed and line.startswith(f"module {module} "):
                line = line.replace(f"module {module} ", f"module {name} ", 1)
                renamed = True
            target.write(line)


def read_result(path):
    if not os.path.exists(path):
        return None, "no result"
    with open(path) as handle:
        words = handle.read().split()
    if len(words) < 2:
        return None, "empty result"
    verdict = "clean" if "clean" in words else "failed"
    return words[1], verdict


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--glue", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--root", required=True,
                        help="folder of the unit layouts, one subfolder a unit")
    parser.add_argument("--unit-root", action="append", default=[],
                        help="UNIT=FOLDER, a layout folder of one unit")
    parser.add_argument("--build", action="append", default=[],
                        help="UNIT=BUILD, the build point that a unit is laid out at")
    parser.add_argument("--rtl", required=True, help="folder of the unit sources")
    opts = parser.parse_args()

    roots = dict(item.split("=", 1) for item in opts.unit_root)
    builds = dict(item.split("=", 1) for item in opts.build)
    os.makedirs(opts.out, exist_ok=True)

    faults = []
    netlists = []
    parasitics = []
    lines = []
    layouts = {}

    instances = read_glue(opts.glue)
    for instance in instances:
        module = instance["module"]

        # Other parameter values than the module's own have a layout of their
        # own, named by the values, whose module is renamed to match
        defaults = read_defaults(os.path.join(opts.rtl, module + ".v"))
        values = read_values(instance["parameters"])
        changed = [(name, value) for name, value in sorted(values.items())
                   if defaults.get(name) != value]
        layout = module + "".join(f"__{name}_{value}" for name, value in changed)
        instance["layout"] = layout

        unit_dir = roots.get(layout, os.path.join(opts.root, layout))
        results = os.path.join(unit_dir, "flow", "results", "asap7", module, "base")
        netlist = os.path.join(results, "6_final.v")
        spef = os.path.join(results, "6_final.spef")
        build, verdict = read_result(os.path.join(unit_dir, "result.txt"))
        state = []

        missing = [os.path.basename(path) for path in (netlist, spef) if not os.path.exists(path)]
        if missing:
            faults.append(f"{instance['name']}: no layout of {layout} ({', '.join(missing)})")
            state.append("missing")
        else:
            if layout not in layouts:
                layouts[layout] = read_ports(netlist)
                if changed:
                    renamed = os.path.join(opts.out, layout + ".v")
                    rename_module(netlist, renamed, module, layout)
                    netlists.append(os.path.abspath(renamed))
                else:
                    netlists.append(os.path.abspath(netlist))
            ports = layouts[layout]
            for pin, width in sorted(instance["pins"].items()):
                if pin not in ports:
                    faults.append(f"{instance['name']}: {layout} layout has no port {pin}")
                elif ports[pin][1] != width:
                    faults.append(f"{instance['name']}: {pin} is {width} bits, "
                                  f"{ports[pin][1]} in the {layout} layout")
            for port, (direction, _) in sorted(ports.items()):
                if direction != "output" and port not in instance["pins"]:
                    faults.append(f"{instance['name']}: input {port} of {layout} is not connected")
            expected = builds.get(module)
            if expected and build != expected:
                faults.append(f"{instance['name']}: {layout} laid out at {build}, expected {expected}")
            parasitics.append((instance["name"], os.path.abspath(spef)))
            state.append(verdict)

        lines.append(f"{instance['name']:16} {module:8} {layout:24} {build or '-':15} "
                     f"{' '.join(state):8}")

    found = {line.split()[1] for line in lines}
    for module in sorted(set(builds) - found):
        faults.append(f"no instance of {module} in the top's netlist")

    # The timer reads no parameters, so they are taken off the boxes, and a
    # box with a layout of its own values takes that layout's module
    layouts_by_name = {instance["name"]: instance["layout"] for instance in instances}
    with open(opts.glue) as source, open(os.path.join(opts.out, "glue.v"), "w") as target:
        for line in source:
            match = INSTANCE.match(line)
            if match:
                name = match.group(3).lstrip("\\")
                line = line.replace(match.group(0), match.group(0).replace(
                    match.group(1) + " ", layouts_by_name[name] + " ", 1), 1)
                if match.group(2):
                    line = line.replace(match.group(2), "", 1)
            target.write(line)

    with open(os.path.join(opts.out, "netlists.txt"), "w") as handle:
        handle.write("\n".join([os.path.abspath(os.path.join(opts.out, "glue.v"))] + netlists) + "\n")
    with open(os.path.join(opts.out, "parasitics.txt"), "w") as handle:
        for name, spef in parasitics:
            escaped = re.sub(r"([\[\]])", r"\\\1", name)
            handle.write(f"{{{escaped}}} {spef}\n")
    with open(os.path.join(opts.out, "units.txt"), "w") as handle:
        handle.write(f"{'instance':16} {'module':8} {'layout':24} {'build':15} state\n")
        handle.write("\n".join(lines) + "\n")
        for fault in faults:
            handle.write(f"FAULT {fault}\n")

    print("\n".join(lines))
    for fault in faults:
        print(f"FAULT {fault}")
    return 1 if faults else 0


if __name__ == "__main__":
    sys.exit(main())

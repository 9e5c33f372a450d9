#!/usr/bin/env python3
# ============================================================================
# equiv_parts.py : routed netlist cut into eqcheck jobs by instance
# ============================================================================

import argparse
import collections
import gzip
import os
import re
import subprocess
import sys
import time

# ----------------------------------------------------------------------------
# Liberty
# ----------------------------------------------------------------------------
CELL_RE = re.compile(r'^\s*cell\s*\(\s*"?([^"\s)]+)"?\s*\)')
PIN_RE = re.compile(r'^\s*(pin|bus)\s*\(\s*"?([^"\s)]+)"?\s*\)')
TYPE_RE = re.compile(r'^\s*type\s*\(\s*"?([^"\s)]+)"?\s*\)')
DIRECTION_RE = re.compile(r'^\s*direction\s*:\s*"?(\w+)"?')
BUS_TYPE_RE = re.compile(r'^\s*bus_type\s*:\s*"?(\w+)"?')
BIT_RE = re.compile(r'^\s*bit_(from|to)\s*:\s*(\d+)')
STATE_RE = re.compile(r'^\s*(ff|latch|ff_bank|latch_bank|statetable)\s*\(')
FUNCTION_RE = re.compile(r'^\s*function\s*:')


class Cell:
    def __init__(self, name):
        self.name = name
        self.pins = {}          # pin -> [direction, bus type or None]
        self.state = False
        self.function = False

    def kind(self):
        if self.state:
            return "register"
        if not self.function:
            return "box"
        return "logic"


def read_liberty(paths):
    cells = {}
    types = {}
    for path in paths:
        opener = gzip.open if path.endswith(".gz") else open
        cell = None
        pin = None
        type_name = None
        depth = 0
        bus_depth = None
        with opener(path, "rt") as handle:
            for line in handle:
                line_depth = depth
                depth += line.count("{") - line.count("}")
                if bus_depth is not None and depth <= bus_depth:
                    bus_depth = None
                match = CELL_RE.match(line)
                if match:
                    cell = cells.setdefault(match.group(1), Cell(match.group(1)))
                    pin = None
                    continue
                match = TYPE_RE.match(line)
                if match:
                    type_name = match.group(1)
                    types.setdefault(type_name, {})
                    continue
                match = BIT_RE.match(line)
                if match and type_name:
                    types[type_name][match.group(1)] = int(match.group(2))
                    continue
                if cell is None:
                    continue
                match = PIN_RE.match(line)
                if match:
                    # pins inside a bus name its bits, which the bus covers
                    if match.group(1) == "pin" and bus_depth is not None:
                        continue
                    if match.group(1) == "bus":
                        bus_depth = line_depth
                    pin = match.group(2)
                    cell.pins.setdefault(pin, [None, None])
                    continue
                match = DIRECTION_RE.match(line)
                if match and pin and cell.pins[pin][0] is None:
                    cell.pins[pin][0] = match.group(1)
                    continue
                match = BUS_TYPE_RE.match(line)
                if match and pin:
                    cell.pins[pin][1] = match.group(1)
                    continue
                if STATE_RE.match(line):
                    cell.state = True
                elif FUNCTION_RE.match(line):
                    cell.function = True
    for cell in cells.values():
        for pin, (direction, bus_type) in cell.pins.items():
            if bus_type:
                bits = types.get(bus_type, {})
                if "from" not in bits or "to" not in bits:
                    sys.exit(f"liberty: bus type {bus_type} of {cell.name}/{pin} has no range")
                cell.pins[pin][1] = (bits["from"], bits["to"])
    return cells


# ----------------------------------------------------------------------------
# Structural Verilog
# ----------------------------------------------------------------------------
TOKEN_RE = re.compile(r"\\\S+|[A-Za-z_][A-Za-z0-9_$]*|\d*'[sS]?[bBhHdDoO][0-9a-fA-FxXzZ_?]+|\d+|\S")
ATTRIBUTE_RE = re.compile(r"\(\*.*?\*\)", re.S)
COMMENT_RE = re.compile(r"//[^\n]*|/\*.*?\*/", re.S)


def constant_bits(token):
    size, _, rest = token.partition("'")
    rest = rest.lstrip("sS")
    base, digits = rest[0].lower(), rest[1:].replace("_", "").lower()
    width = int(size) if size else 32
    bits = []
    if base == "b":
        bits = list(digits)
    elif base == "h":
        for digit in digits:
            bits.extend(list(digit * 4) if digit in "xz?" else list(format(int(digit, 16), "04b")))
    elif base == "o":
        for digit in digits:
            bits.extend(list(digit * 3) if digit in "xz?" else list(format(int(digit, 8), "03b")))
    else:
        bits = list(format(int(digits), "b"))
    bits = ["x" if bit in "xz?" else bit for bit in bits]
    fill = bits[0] if bits and bits[0] == "x" else "0"
    bits = [fill] * max(0, width - len(bits)) + bits
    return ["=" + bit for bit in bits[-width:]]


class Netlist:
    def __init__(self, path):
        self.path = path
        self.ports = []            # (direction, name, range or None)
        self.ranges = {}           # net -> (msb, lsb)
        self.aliases = {}          # bit -> bit of an assign
        self.cells = []            # (cell type, instance, {pin: [bits]})
        self.top = None
        self.read()

    def read(self):
        opener = gzip.open if self.path.endswith(".gz") else open
        with opener(self.path, "rt") as handle:
            text = handle.read()
        text = COMMENT_RE.sub(" ", text)
        text = ATTRIBUTE_RE.sub(" ", text)
        tokens = TOKEN_RE.findall(text)
        del text
        self.tokens = tokens
        self.position = 0
        modules = 0
        while self.position < len(tokens):
            token = self.next()
            if token == "module":
                modules += 1
                if modules > 1:
                    sys.exit(f"{self.path}: more than one module, a flat netlist is needed")
                self.top = self.name(self.next())
                self.skip_to(";")
            elif token in ("input", "output", "inout"):
                self.declaration(token)
            elif token in ("wire", "tri", "supply0", "supply1"):
                self.declaration(None)
            elif token == "assign":
                self.assign()
            elif token == "endmodule":
                pass
            else:
                self.instance(token)
        del self.tokens

    def next(self):
        token = self.tokens[self.position]
        self.position += 1
        return token

    def peek(self):
        return self.tokens[self.position] if self.position < len(self.tokens) else None

    def skip_to(self, end):
        while self.next() != end:
            pass

    @staticmethod
    def name(token):
        return token[1:] if token.startswith("\\") else token

    def read_range(self):
        if self.peek() != "[":
            return None
        self.next()
        msb = int(self.next())
        if self.next() != ":":
            sys.exit(f"{self.path}: range without colon")
        lsb = int(self.next())
        self.next()
        return (msb, lsb)

    def declaration(self, direction):
        while self.peek() in ("wire", "reg", "signed"):
            self.next()
        bus = self.read_range()
        while True:
            name = self.name(self.next())
            if bus:
                self.ranges[name] = bus
            if direction:
                self.ports.append((direction, name, bus))
            token = self.next()
            if token == ";":
                return
            if token != ",":
                sys.exit(f"{self.path}: unexpected {token} in a declaration of {name}")

    def bits_of(self, name):
        bus = self.ranges.get(name)
        if bus is None:
            return [name]
        msb, lsb = bus
        step = -1 if msb >= lsb else 1
        return [f"{name}[{index}]" for index in range(msb, lsb + step, step)]

    def expression(self):
        token = self.next()
        if token == "{":
            bits = []
            while True:
                if self.peek() == "}":
                    self.next()
                    return bits
                bits.extend(self.expression())
                if self.peek() == ",":
                    self.next()
        if "'" in token:
            return constant_bits(token)
        name = self.name(token)
        if self.peek() == "[":
            self.next()
            first = int(self.next())
            token = self.next()
            if token == "]":
                return [f"{name}[{first}]"]
            second = int(self.next())
            self.next()
            step = -1 if first >= second else 1
            return [f"{name}[{index}]" for index in range(first, second + step, step)]
        return self.bits_of(name)

    def assign(self):
        left = self.expression()
        if self.next() != "=":
            sys.exit(f"{self.path}: assign without =")
        right = self.expression()
        self.skip_to(";")
        if len(left) != len(right):
            right = right[-len(left):] if len(right) > len(left) else \
                ["=0"] * (len(left) - len(right)) + right
        for target, source in zip(left, right):
            self.aliases[target] = source

    def instance(self, cell_type):
        instance = self.name(self.next())
        if self.next() != "(":
            sys.exit(f"{self.path}: instance {instance} without a pin list")
        pins = {}
        while True:
            token = self.next()
            if token == ")":
                break
            if token == ",":
                continue
            if token != ".":
                sys.exit(f"{self.path}: {instance} has a pin by position")
            pin = self.name(self.next())
            self.next()
            if self.peek() == ")":
                self.next()
                continue
            pins[pin] = self.expression()
            self.next()
        self.skip_to(";")
        self.cells.append((cell_type, instance, pins))


# ----------------------------------------------------------------------------
# Parts and their cones
# ----------------------------------------------------------------------------
SAFE_RE = re.compile(r"[^A-Za-z0-9_]")
WORD_RE = re.compile(r"(\[\d+\])*(\$[^.]*)?$")


def safe(text):
    return SAFE_RE.sub("_", text)


def part_of(instance, depth):
    # The instance path of a register is its name up to the last dot, where
    # generate scopes count as levels
    path = instance.split(".")[:-1]
    if not path:
        return "top"
    return ".".join(path[:depth])


class Design:
    def __init__(self, netlist, library, depth):
        self.netlist = netlist
        self.library = library
        self.depth = depth
        self.driver = {}
        self.cell_kind = []
        self.outputs_of = []
        self.inputs_of = []
        unknown = sorted({cell_type for cell_type, _, _ in netlist.cells if cell_type not in library})
        if unknown:
            sys.exit(f"{netlist.path}: cells missing from the libraries: {' '.join(unknown[:10])}")
        for index, (cell_type, instance, pins) in enumerate(netlist.cells):
            cell = library[cell_type]
            self.cell_kind.append(cell.kind())
            outputs = []
            inputs = []
            for pin, bits in pins.items():
                if pin not in cell.pins:
                    sys.exit(f"{netlist.path}: {instance} ({cell_type}) has no pin {pin}")
                direction, bus = cell.pins[pin]
                names = self.pin_bits(pin, bus, bits, instance)
                for name, bit in zip(names, bits):
                    if direction == "output":
                        if bit.startswith("="):
                            continue
                        if bit in self.driver:
                            sys.exit(f"{netlist.path}: net {bit} has two drivers")
                        self.driver[bit] = (index, name)
                        outputs.append((name, bit))
                    elif direction == "input":
                        inputs.append((name, bit))
                    else:
                        sys.exit(f"{netlist.path}: {instance} pin {pin} is {direction}")
            self.outputs_of.append(outputs)
            self.inputs_of.append(inputs)
        self.port_bits = {"input": [], "output": []}
        for direction, name, bus in netlist.ports:
            if direction == "inout":
                sys.exit(f"{netlist.path}: inout port {name}")
            for bit in netlist.bits_of(name):
                self.port_bits[direction].append(bit)
                if direction == "input":
                    self.driver[bit] = ("port", bit)

    @staticmethod
    def pin_bits(pin, bus, bits, instance):
        if bus is None:
            if len(bits) != 1:
                sys.exit(f"{instance}: pin {pin} takes one bit, {len(bits)} given")
            return [pin]
        msb, lsb = bus
        step = -1 if msb >= lsb else 1
        names = [f"{pin}[{index}]" for index in range(msb, lsb + step, step)]
        if len(names) != len(bits):
            sys.exit(f"{instance}: bus {pin} has {len(names)} bits, {len(bits)} given")
        return names

    def resolve(self, bit):
        seen = 0
        while bit in self.netlist.aliases and bit not in self.driver:
            bit = self.netlist.aliases[bit]
            seen += 1
            if seen > 1000:
                sys.exit(f"{self.netlist.path}: assign loop at {bit}")
        return bit

    def parts(self):
        members = collections.defaultdict(list)
        for index, (cell_type, instance, _) in enumerate(self.netlist.cells):
            if self.cell_kind[index] in ("register", "box"):
                members[part_of(instance, self.depth)].append(index)
        return members

    def cone(self, part, member_cells):
        # Returns the logic cells, the leaves (cut name -> source) and the
        # part's outputs (name -> net bit) of one part
        own = set(member_cells)
        logic = set()
        leaves = {}
        outputs = {}
        stack = []
        for index in member_cells:
            instance = self.netlist.cells[index][1]
            if self.cell_kind[index] == "box":
                for pin, bit in self.inputs_of[index]:
                    outputs[f"o_{safe(instance)}__{safe(pin)}"] = bit
                    stack.append(bit)
            else:
                # Each register is seen at its outputs, so that it is a point
                # of the comparison even where no output of the part reads it
                for pin, bit in self.outputs_of[index]:
                    outputs[f"q_{safe(instance)}__{safe(pin)}"] = bit
                for pin, bit in self.inputs_of[index]:
                    stack.append(bit)
        if part == "ports":
            for bit in self.port_bits["output"]:
                outputs[f"o_{safe(bit)}"] = bit
                stack.append(bit)
        visited = set()
        while stack:
            bit = stack.pop()
            if bit in visited:
                continue
            visited.add(bit)
            source = self.resolve(bit)
            if source.startswith("="):
                continue
            if source != bit:
                stack.append(source)
                continue
            driver = self.driver.get(bit)
            if driver is None:
                leaves[f"u_{safe(bit)}"] = ("undriven", bit)
                continue
            if driver[0] == "port":
                leaves[port_name(bit)] = ("port", bit)
                continue
            index, pin = driver
            kind = self.cell_kind[index]
            if index in own and kind == "register":
                continue
            if kind in ("register", "box"):
                instance = self.netlist.cells[index][1]
                leaves[f"c_{safe(instance)}__{safe(pin)}"] = ("cut", bit)
                continue
            if index not in logic:
                logic.add(index)
                for _, input_bit in self.inputs_of[index]:
                    stack.append(input_bit)
        return logic, leaves, outputs


def port_name(bit):
    return bit if re.fullmatch(r"[A-Za-z_][A-Za-z0-9_]*", bit) else "p_" + safe(bit)


def write_part(path, top, design, member_cells, logic, leaves, outputs, inputs):
    netlist = design.netlist
    net_names = {}

    def net(bit):
        source = design.resolve(bit)
        if source.startswith("="):
            return "1'b" + ("0" if source == "=x" else source[1])
        if source in leaf_nets:
            return leaf_nets[source]
        if source not in net_names:
            net_names[source] = f"n{len(net_names)}"
        return net_names[source]

    leaf_nets = {}
    for name, (kind, bit) in leaves.items():
        leaf_nets[design.resolve(bit)] = name

    lines = []
    body = []
    cells = sorted(member_cells) + sorted(logic)
    for index in cells:
        cell_type, instance, pins = netlist.cells[index]
        if design.cell_kind[index] == "box":
            continue
        name = "\\" + instance + " " if design.cell_kind[index] == "register" else f"g{index}"
        connections = []
        for pin, bits in pins.items():
            if len(bits) != 1:
                sys.exit(f"{instance}: bus pin {pin} on a cell of the cone")
            connections.append(f".{pin}({net(bits[0])})")
        body.append(f"  {cell_type} {name} ({', '.join(connections)});")
    for name in sorted(outputs):
        body.append(f"  assign {name} = {net(outputs[name])};")

    port_list = sorted(inputs) + sorted(outputs)
    lines.append(f"module {top} ({', '.join(port_list)});")
    for name in sorted(inputs):
        lines.append(f"  input {name};")
    for name in sorted(outputs):
        lines.append(f"  output {name};")
    for name in sorted(net_names.values(), key=lambda text: int(text[1:])):
        lines.append(f"  wire {name};")
    lines.extend(body)
    lines.append("endmodule")
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")


# ----------------------------------------------------------------------------
# Jobs
# ----------------------------------------------------------------------------
def write_job(folder, top, libraries, clocks, budget, threads):
    quoted = ", ".join(f"'{path}'" for path in libraries)
    with open(os.path.join(folder, "job.yaml"), "w") as handle:
        handle.write(
            "input_paths: ['in/golden.v', 'in/candidate.v']\n"
            f"verilog_design1_top: '{top}'\n"
            f"verilog_design2_top: '{top}'\n"
            f"liberty_files: [{quoted}]\n"
            "registers: paired\n"
            "mode: strict\n"
            f"clock: [{', '.join(repr(clock) for clock in clocks)}]\n"
            "report_json: 'equiv.json'\n"
            "log_file: 'equiv.log'\n"
            f"budget_wall_s: {budget}\n"
            f"threads: {threads}\n")


def verdict_of(path):
    verdict = ""
    if os.path.exists(path):
        with open(path, errors="replace") as handle:
            for line in handle:
                if "Verdict:" in line:
                    verdict = line.split("Verdict:", 1)[1].strip()
    return verdict


def run_jobs(folders, command, parallel, deadline):
    # Larger parts first, so that the last ones to finish are short
    pending = list(folders)
    running = {}
    results = {}
    while pending or running:
        while pending and len(running) < parallel:
            folder = pending.pop(0)
            handle = open(os.path.join(folder, "equiv.out"), "w")
            process = subprocess.Popen([command, "--config", "job.yaml"], cwd=folder,
                                       stdout=handle, stderr=subprocess.STDOUT)
            running[folder] = (process, handle, time.time())
        time.sleep(1)
        for folder, (process, handle, start) in list(running.items()):
            status = process.poll()
            if status is None and time.time() > deadline:
                process.kill()
                status = process.wait()
                results[folder] = ("killed", time.time() - start)
            elif status is not None:
                results[folder] = (status, time.time() - start)
            else:
                continue
            handle.close()
            del running[folder]
            print(f"{os.path.basename(folder)}: exit {results[folder][0]} "
                  f"after {results[folder][1]:.0f} s", flush=True)
    return results


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--golden", required=True, help="synthesized netlist")
    parser.add_argument("--candidate", required=True, help="routed netlist")
    parser.add_argument("--lib", action="append", required=True)
    parser.add_argument("--depth", type=int, default=2, help="instance levels that name a part")
    parser.add_argument("--max-gates", type=int, default=0,
                        help="gates of the synthesized netlist above which a part is cut")
    parser.add_argument("--out", required=True)
    parser.add_argument("--clock", action="append", default=[])
    parser.add_argument("--run", metavar="COMMAND", help="checker to run on every part")
    parser.add_argument("--parallel", type=int, default=1, help="parts checked at once")
    parser.add_argument("--threads", type=int, default=1, help="threads of each check")
    parser.add_argument("--budget", type=int, default=600, help="seconds for each part")
    parser.add_argument("--solo-gates", type=int, default=0,
                        help="routed gates above which a part is checked alone on all threads")
    parser.add_argument("--total", type=int, default=3600, help="seconds for all parts")
    opts = parser.parse_args()
    started = time.time()

    library = read_liberty(opts.lib)
    designs = {}
    for role, path in (("golden", opts.golden), ("candidate", opts.candidate)):
        print(f"reading {role} {path}", flush=True)
        designs[role] = Design(Netlist(path), library, opts.depth)

    golden, candidate = designs["golden"], designs["candidate"]
    faults = []
    if golden.netlist.top != candidate.netlist.top:
        faults.append(f"tops differ: {golden.netlist.top}, {candidate.netlist.top}")
    for direction in ("input", "output"):
        if sorted(golden.port_bits[direction]) != sorted(candidate.port_bits[direction]):
            faults.append(f"{direction} ports differ")

    # Registers and boxes pair by name, each in the part of its instance
    golden_parts = golden.parts()
    candidate_parts = candidate.parts()
    for role, design, parts in (("golden", golden, golden_parts), ("candidate", candidate, candidate_parts)):
        design.members = {}
        for part, cells in parts.items():
            design.members[part] = {design.netlist.cells[index][1]: index for index in cells}
    for part in sorted(set(golden_parts) | set(candidate_parts)):
        names_golden = set(golden.members.get(part, {}))
        names_candidate = set(candidate.members.get(part, {}))
        for name in sorted(names_golden & names_candidate):
            types = [design.netlist.cells[design.members[part][name]][0] for design in (golden, candidate)]
            kinds = [library[cell_type].kind() for cell_type in types]
            if kinds[0] != kinds[1] or (kinds[0] == "box" and types[0] != types[1]):
                faults.append(f"{part}: {name} is {types[0]} in the synthesized netlist, "
                              f"{types[1]} in the routed one")
        for name in sorted(names_golden - names_candidate)[:20]:
            faults.append(f"{part}: {name} is missing from the routed netlist")
        for name in sorted(names_candidate - names_golden)[:20]:
            faults.append(f"{part}: {name} is not in the synthesized netlist")
    if faults:
        for fault in faults:
            print("FAULT", fault)
        return 1

    # A part whose logic is past the limit is cut into runs of whole words,
    # in the order of their names, each below the limit where one word allows
    pieces = []
    for part in sorted(golden_parts):
        names = sorted(golden.members[part])
        if not opts.max_gates or len(golden.cone(part, list(golden.members[part].values()))[0]) \
                <= opts.max_gates:
            pieces.append((part, safe(part), names))
            continue
        words = collections.OrderedDict()
        for name in names:
            words.setdefault(WORD_RE.sub("", name), []).append(name)
        chunk = []
        count = 0
        for word in words.values():
            trial = chunk + word
            gates = len(golden.cone(part, [golden.members[part][name] for name in trial])[0])
            if chunk and gates > opts.max_gates:
                count += 1
                pieces.append((part, f"{safe(part)}__{count}", chunk))
                chunk = list(word)
            else:
                chunk = trial
        count += 1
        pieces.append((part, f"{safe(part)}__{count}", chunk))
    pieces.append(("ports", "ports", []))

    os.makedirs(opts.out, exist_ok=True)
    table = []
    for part, folder_name, names in pieces:
        folder = os.path.join(opts.out, folder_name)
        os.makedirs(os.path.join(folder, "in"), exist_ok=True)
        cones = {}
        for role, design in (("golden", golden), ("candidate", candidate)):
            members = [design.members[part][name] for name in names]
            cones[role] = (members,) + design.cone(part, members)
        for role in ("golden", "candidate"):
            undriven = [name for name, (kind, _) in cones[role][2].items() if kind == "undriven"]
            if undriven:
                faults.append(f"{part}: {role} reads undriven nets ({', '.join(undriven[:5])})")
        if sorted(cones["golden"][3]) != sorted(cones["candidate"][3]):
            faults.append(f"{part}: outputs differ")
        # Every part takes the clocks, which the jobs name
        inputs = set(cones["golden"][2]) | set(cones["candidate"][2])
        inputs |= {port_name(clock) for clock in opts.clock or ["clk"]
                   if clock in golden.port_bits["input"]}
        for role, design in (("golden", golden), ("candidate", candidate)):
            members, logic, leaves, outputs = cones[role]
            write_part(os.path.join(folder, "in", role + ".v"), golden.netlist.top, design,
                       members, logic, leaves, outputs, inputs)
        registers = sum(1 for index in cones["golden"][0] if golden.cell_kind[index] == "register")
        table.append((folder_name, part, registers, len(cones["golden"][1]), len(cones["candidate"][1]),
                      len(inputs), len(cones["golden"][3])))
        print(f"part {folder_name}: {registers} registers, {len(cones['golden'][1])} and "
              f"{len(cones['candidate'][1])} gates, {len(inputs)} inputs", flush=True)

    # Parts past the solo limit are checked one at a time on all threads,
    # then the rest side by side on one thread each. On etm_sch the port
    # select ended undecided at 900 s on one thread and took 733 s on four.
    results = {}
    if opts.run and not faults:
        solo = []
        shared = []
        for row in sorted(table, key=lambda row: -row[4]):
            folder = os.path.abspath(os.path.join(opts.out, row[0]))
            alone = opts.solo_gates and row[4] > opts.solo_gates
            write_job(folder, golden.netlist.top, opts.lib, opts.clock or ["clk"], opts.budget,
                      opts.parallel * opts.threads if alone else opts.threads)
            (solo if alone else shared).append(folder)
        deadline = started + opts.total
        results = run_jobs(solo, opts.run, 1, deadline)
        results.update(run_jobs(shared, opts.run, opts.parallel, deadline))

    with open(os.path.join(opts.out, "parts.txt"), "w") as handle:
        handle.write(f"{'folder':<40} {'registers':>9} {'golden':>8} {'routed':>8} {'inputs':>7} "
                     f"{'outputs':>7} {'exit':>6} {'seconds':>7}  instance\n")
        for folder, part, registers, gates_golden, gates_candidate, inputs, outputs in table:
            status, seconds = results.get(os.path.abspath(os.path.join(opts.out, folder)),
                                          ("-", None))
            handle.write(f"{folder:<40} {registers:>9} {gates_golden:>8} {gates_candidate:>8} "
                         f"{inputs:>7} {outputs:>7} {status:>6} "
                         f"{'-' if seconds is None else f'{seconds:.0f}':>7}  {part}\n")
            if opts.run and status != 0:
                verdict = verdict_of(os.path.join(opts.out, folder, "equiv.out"))
                faults.append(f"{part}: exit {status} {verdict}".rstrip())
    for fault in faults:
        print("FAULT", fault)
    if opts.run and not faults:
        print(f"all {len(table)} parts equal")
    return 1 if faults else 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
# ============================================================================
# seq_proof.py : sequential equivalence of a mutant from reset
# ============================================================================
"""Proves a reset-value mutant equal to the design from reset, on a miter of
two copies of one module built from the row at every run."""

import argparse
import json
import os
import re
import shutil
import signal
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
SPECS = os.path.join(ROOT, "dv", "mutants", "seq")
MITER = "etm_seq_miter"

# Cut wrappers: stub file, free outputs, and each input with its qualifier
CUTS = {
    "etm_ram": ("etm_ram_cut.v", ["rd_data"],
                [("rd_en", None), ("wr_en", None), ("rd_addr", "rd_en"),
                 ("wr_addr", "wr_en"), ("wr_data", "wr_en")]),
}

# Registers without an asynchronous reset. The copies of a register with one
# may differ in the reset cycle itself, where the proof sees the reset value.
PLAIN_FF_TYPES = ("$dff", "$dffe", "$sdff", "$sdffe", "$sdffce", "$ff", "$anyinit")
RESET_FF_TYPES = ("$adff", "$adffe", "$aldff", "$aldffe", "$dffsr", "$dffsre")

# Cycles out of reset that the cover run must reach
COVER_CYCLES = 8


class ProofError(Exception):
    pass


# ----------------------------------------------------------------------------
# Proof description
# ----------------------------------------------------------------------------
def read_spec(path):
    """Returns the [miter] settings and the remaining SymbiYosys sections.
    Settings: top, build, reset (one each), define, parameter, localparam,
    cut, qualify, environment, settle (any number) and strengthen."""
    settings = {"cut": [], "qualify": [], "environment": [], "define": [], "parameter": [],
                "localparam": [], "strengthen": False, "settle": []}
    rest = []
    section = None
    with open(path) as handle:
        for line in handle:
            text = line.split("#", 1)[0].strip()
            if text.startswith("["):
                section = text
                if section != "[miter]":
                    rest.append(line)
                continue
            if section != "[miter]":
                rest.append(line)
                continue
            if not text:
                continue
            key, _, value = text.partition(" ")
            value = value.strip()
            if key in ("cut", "environment", "define"):
                settings[key].append(value)
            elif key == "qualify":
                words = value.split()
                if len(words) != 2:
                    raise ProofError(f"{path}: qualify needs an output and its valid")
                settings["qualify"].append(tuple(words))
            elif key in ("parameter", "localparam"):
                words = value.split()
                if len(words) != (2 if key == "parameter" else 3):
                    raise ProofError(f"{path}: bad {key} line")
                settings[key].append(tuple(words))
            elif key == "strengthen":
                settings["strengthen"] = True
            elif key == "settle":
                settings["settle"] += value.split()
            elif key in ("top", "build", "reset"):
                settings[key] = value
            else:
                raise ProofError(f"{path}: unknown miter setting {key}")
    for key in ("top", "build", "reset"):
        if key not in settings:
            raise ProofError(f"{path}: miter setting {key} missing")
    for name in settings["cut"]:
        if name not in CUTS:
            raise ProofError(f"{path}: no cut stub for {name}")
    return settings, "".join(rest)


def read_build(root, build):
    defines, includes = [], []
    with open(os.path.join(root, "rtl", "build", build + ".f")) as handle:
        for line in handle:
            text = line.strip()
            if text.startswith("+define+"):
                defines.append(text[len("+define+"):])
    with open(os.path.join(root, "rtl", "etm.f")) as handle:
        lines = [line.strip() for line in handle]
    for text in lines:
        if text.startswith("+incdir+"):
            includes.append(os.path.join(root, text[len("+incdir+"):]))
    files = [os.path.join(root, text) for text in lines if text and not text.startswith(("+", "#", "//"))]
    return defines, includes, files


# ----------------------------------------------------------------------------
# Renamed copies
# ----------------------------------------------------------------------------
MODULE_RE = re.compile(r"^\s*module\s+(\w+)", re.M)


def renamed_copy(files, cuts, prefix, folder):
    """Writes the files of one copy with every module name prefixed. Files of
    a cut module are replaced by its stub."""
    os.makedirs(folder, exist_ok=True)
    sources = []
    for path in files:
        text = open(path).read()
        if set(MODULE_RE.findall(text)) & set(cuts):
            continue
        sources.append((os.path.basename(path), text))
    for name in cuts:
        stub = os.path.join(SPECS, CUTS[name][0])
        sources.append((os.path.basename(stub), open(stub).read()))
    names = set()
    for _, text in sources:
        names.update(MODULE_RE.findall(text))
    pattern = re.compile(r"\b(" + "|".join(sorted(names, key=len, reverse=True)) + r")\b")
    written = []
    for base, text in sources:
        path = os.path.join(folder, base)
        with open(path, "w") as handle:
            handle.write(pattern.sub(prefix + r"\1", text))
        written.append(path)
    return written


def small_includes(includes, changes, folder):
    """Copies the include folders with the proof's localparam values."""
    os.makedirs(folder, exist_ok=True)
    for include in includes:
        for base in os.listdir(include):
            shutil.copy(os.path.join(include, base), os.path.join(folder, base))
    for base, name, value in changes:
        path = os.path.join(folder, base)
        text = open(path).read() if os.path.exists(path) else ""
        text, count = re.subn(rf"(localparam\s+(?:integer\s+)?{name}\s*=\s*)[^;]+;",
                              rf"\g<1>{value};", text)
        if count != 1:
            raise ProofError(f"localparam {name} not found in {base}")
        with open(path, "w") as handle:
            handle.write(text)
    return [folder]


def slang_options(defines, includes):
    words = ["--unroll-limit", "1000000"]
    for item in defines:
        words += ["-D", item]
    for item in includes:
        words += ["-I", item]
    return words


# ----------------------------------------------------------------------------
# Netlist facts of one copy
# ----------------------------------------------------------------------------
def netlist_facts(top, sources, options, folder, parameters):
    """Returns the ports, the state names and the cut instances of the
    elaborated module."""
    json_path = os.path.join(folder, "facts.json")
    overrides = " ".join(f"-G {name}={value}" for name, value in parameters)
    script = f"read_slang {' '.join(options)} {overrides} --top {top} {' '.join(sources)}; write_json {json_path}"
    proc = subprocess.run(["yosys", "-q", "-p", script], cwd=folder, stdout=subprocess.PIPE,
                          stderr=subprocess.STDOUT, text=True)
    if proc.returncode != 0:
        raise ProofError("elaboration of " + top + " failed:\n" + proc.stdout[-3000:])
    module = json.load(open(json_path))["modules"][top]

    ports = []
    for name, port in module["ports"].items():
        ports.append((name, port["direction"], len(port["bits"])))

    # Public names of the state bits
    owner = {}
    for name, net in module["netnames"].items():
        if net.get("hide_name", 0):
            continue
        path = net.get("attributes", {}).get("hdlname", name).replace(" ", ".")
        for bit in net["bits"]:
            if isinstance(bit, int):
                owner.setdefault(bit, path)
    state = set()
    reset_state = set()
    for cell_name, cell in module["cells"].items():
        if cell["type"] in RESET_FF_TYPES:
            reset_state.update(owner[bit] for bit in cell["connections"]["Q"]
                               if isinstance(bit, int) and bit in owner)
            continue
        if cell["type"].startswith("$") and "ff" in cell["type"] and cell["type"] not in PLAIN_FF_TYPES:
            raise ProofError(f"register type {cell['type']} of {cell_name} is not handled")
        if cell["type"] not in PLAIN_FF_TYPES:
            continue
        for bit in cell["connections"]["Q"]:
            if not isinstance(bit, int) or bit not in owner:
                raise ProofError(f"state bit of {cell_name} has no public name")
            state.add(owner[bit])
    for name, memory in module.get("memories", {}).items():
        state.add(memory.get("attributes", {}).get("hdlname", name).replace(" ", "."))

    cut_paths = sorted({path[:-len(".cut_data")] for path in owner.values() if path.endswith(".cut_data")})
    return ports, sorted(state), sorted(reset_state - state), cut_paths


# ----------------------------------------------------------------------------
# Miter
# ----------------------------------------------------------------------------
def mutated_register(row, names):
    """Returns the path of the register that the row assigns."""
    match = re.match(r"\s*(\w+)\s*<=", row["new"])
    if not match:
        raise ProofError("the row assigns no register")
    found = [name for name in names if name.split(".")[-1] == match.group(1)]
    if len(found) != 1:
        raise ProofError(f"register {match.group(1)} found {len(found)} times")
    return found[0]


def write_miter(path, gold_top, gate_top, ports, state, cut_paths, cut_types, settings,
                reset_state=(), flop=None):
    reset = settings["reset"]
    outputs = [p for p in ports if p[1] == "output"]
    inputs = [p for p in ports if p[1] == "input"]
    if any(p[1] not in ("input", "output") for p in ports):
        raise ProofError("inout ports are not supported")
    if reset not in [p[0] for p in inputs]:
        raise ProofError(f"reset {reset} is not an input")
    qualified = dict(settings["qualify"])
    for name, valid in qualified.items():
        if name not in [p[0] for p in outputs] or valid not in [p[0] for p in outputs]:
            raise ProofError(f"qualify {name} {valid}: not an output pair")

    def vector(width):
        return f"[{width - 1}:0] " if width > 1 else ""

    lines = ["module " + MITER + " ("]
    lines.append(",\n".join(f"    input wire {vector(w)}{n}" for n, _, w in inputs))
    lines.append(");")
    lines.append("")
    for copy in ("gold", "gate"):
        for name, _, width in outputs:
            lines.append(f"  wire {vector(width)}{copy}_{name};")
    lines.append("")
    for copy, module in (("gold", gold_top), ("gate", gate_top)):
        connections = [f"      .{n}({n})" for n, _, _ in inputs]
        connections += [f"      .{n}({copy}_{n})" for n, _, _ in outputs]
        if settings["parameter"]:
            overrides = ", ".join(f".{n}({v})" for n, v in settings["parameter"])
            lines.append(f"  {module} #({overrides}) {copy} (")
        else:
            lines.append(f"  {module} {copy} (")
        lines.append(",\n".join(connections))
        lines.append("  );")
        lines.append("")

    # Reset in the first cycle, from one free state in both copies
    lines.append("  reg first_q = 1'b1;")
    lines.append("")
    lines.append("  always @(posedge clk) begin")
    lines.append("    first_q <= 1'b0;")
    lines.append("  end")
    lines.append("")
    lines.append("  always @(*) begin")
    lines.append("    if (first_q) begin")
    lines.append(f"      assume (!{reset});")
    for name in state:
        lines.append(f"      assume (gold.{name} == gate.{name});")
    lines.append("    end")
    lines.append("  end")
    lines.append("")

    # Cut wrappers
    if cut_paths:
        lines.append("  always @(*) begin")
        for cut in cut_paths:
            _, free, checked = CUTS[cut_types[cut]]
            for name in free:
                lines.append(f"    assume (gold.{cut}.{name} == gate.{cut}.{name});")
            for name, guard in checked:
                same = f"gold.{cut}.{name} == gate.{cut}.{name}"
                if guard:
                    lines.append(f"    assert (!gold.{cut}.{guard} || {same});")
                else:
                    lines.append(f"    assert ({same});")
        lines.append("  end")
        lines.append("")

    for item in settings["environment"]:
        with open(os.path.join(SPECS, item)) as handle:
            lines.append(handle.read().rstrip("\n"))
        lines.append("")

    # Non-vacuity: the assumptions leave a run of some cycles out of reset
    lines.append("`ifdef SEQ_COVER")
    lines.append("  reg [3:0] run_count = 4'd0;")
    lines.append("")
    lines.append("  always @(posedge clk) begin")
    lines.append(f"    if (!{reset}) begin")
    lines.append("      run_count <= 4'd0;")
    lines.append("    end else if (run_count != 4'd15) begin")
    lines.append("      run_count <= run_count + 4'd1;")
    lines.append("    end")
    lines.append("  end")
    lines.append("")
    lines.append("  always @(*) begin")
    lines.append(f"    cover (run_count == 4'd{COVER_CYCLES});")
    lines.append("  end")
    lines.append("`endif")
    lines.append("")

    # Induction strengthening: all state equal, the mutated register from the
    # cycle after reset, and a register named in a settle line one cycle later
    if flop:
        unknown = set(settings["settle"]) - set(state) - set(reset_state)
        if unknown:
            raise ProofError("settle names no register: " + " ".join(sorted(unknown)))
        lines.append("  reg reset_q = 1'b1;")
        lines.append("  reg reset_late_q = 1'b1;")
        lines.append("")
        lines.append("  always @(posedge clk) begin")
        lines.append(f"    reset_q      <= !{reset};")
        lines.append("    reset_late_q <= reset_q;")
        lines.append("  end")
        lines.append("")
        lines.append("  always @(*) begin")
        for name in sorted(set(state) | set(reset_state)):
            same = f"gold.{name} == gate.{name}"
            if name == flop:
                lines.append(f"    assert (!{reset} || reset_q || {same});")
            elif name in settings["settle"]:
                lines.append(f"    assert (!{reset} || reset_q || reset_late_q || {same});")
            else:
                lines.append(f"    assert ({same});")
        lines.append("  end")
        lines.append("")

    # Outputs
    lines.append("  always @(*) begin")
    for name, _, _ in outputs:
        same = f"gold_{name} == gate_{name}"
        if name in qualified:
            lines.append(f"    assert (!gold_{qualified[name]} || {same});")
        else:
            lines.append(f"    assert ({same});")
    lines.append("  end")
    lines.append("")
    lines.append("endmodule")
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")


# ----------------------------------------------------------------------------
# Proof
# ----------------------------------------------------------------------------
def prove(row, gold_root, gate_root, out, timeout, spec=None):
    """Returns the proof status (PASS, FAIL, UNKNOWN, ERROR or TIMEOUT), the
    seconds taken and the log path."""
    start = time.time()
    ident = row["id"]
    out = os.path.abspath(out)
    shutil.rmtree(out, ignore_errors=True)
    os.makedirs(out)
    log_path = os.path.join(out, "proof.log")
    try:
        settings, sby_text = read_spec(os.path.join(SPECS, (spec or ident) + ".sby"))
        defines, includes, files = read_build(gold_root, settings["build"])
        # A define of the proof replaces the build's own
        names = {item.split("=", 1)[0] for item in settings["define"]}
        defines = [item for item in defines if item.split("=", 1)[0] not in names] + settings["define"]
        _, _, gate_files = read_build(gate_root, settings["build"])
        gold_sources = renamed_copy(files, settings["cut"], "gold_", os.path.join(out, "gold"))
        gate_sources = renamed_copy(gate_files, settings["cut"], "gate_", os.path.join(out, "gate"))
        includes = small_includes(includes, settings["localparam"], os.path.join(out, "include"))
        options = slang_options(defines, includes)
        gold_top, gate_top = "gold_" + settings["top"], "gate_" + settings["top"]
        ports, state, reset_state, cut_paths = netlist_facts(
            gold_top, gold_sources, options, os.path.join(out, "gold"), settings["parameter"])
        if len(settings["cut"]) > 1:
            raise ProofError("one cut wrapper per proof")
        cut_types = {path: settings["cut"][0] for path in cut_paths}
        flop = None
        if settings["strengthen"]:
            flop = mutated_register(row, state + reset_state)
        miter = os.path.join(out, "miter.sv")
        write_miter(miter, gold_top, gate_top, ports, state, cut_paths, cut_types, settings,
                    reset_state, flop)
    except ProofError as error:
        with open(log_path, "w") as handle:
            handle.write(str(error) + "\n")
        return "ERROR", time.time() - start, log_path

    def script(extra):
        return "\n".join(["[script]",
                          "read_slang " + " ".join(options + extra) + f" --top {MITER} \\",
                          "  " + " \\\n  ".join(gold_sources + gate_sources + [miter]),
                          "setundef -undriven -anyseq",
                          f"prep -top {MITER}",
                          ""])

    cover_path = os.path.join(out, ident + "_cover.sby")
    with open(cover_path, "w") as handle:
        handle.write("[options]\nmode cover\ndepth " + str(COVER_CYCLES + 4) +
                     "\n\n[engines]\nsmtbmc yices\n\n" + script(["-D", "SEQ_COVER"]))
    sby_path = os.path.join(out, ident + ".sby")
    with open(sby_path, "w") as handle:
        handle.write(sby_text.rstrip("\n") + "\n\n" + script([]))

    # The cover run and the proof run side by side. The cover must pass too,
    # because a proof under contradicting assumptions passes.
    with open(log_path, "w") as handle:
        runs = [start_sby(path, os.path.join(out, name), handle)
                for path, name in ((cover_path, "cover"), (sby_path, "prove"))]
        states = [finish_sby(run, timeout - (time.time() - start)) for run in runs]
    if states[1] != "PASS":
        return states[1], time.time() - start, log_path
    if states[0] != "PASS":
        return "VACUOUS", time.time() - start, log_path
    return "PASS", time.time() - start, log_path


def start_sby(path, workdir, log):
    proc = subprocess.Popen(["sby", "-f", "-d", workdir, path], stdout=log,
                            stderr=subprocess.STDOUT, start_new_session=True)
    return proc, workdir


def finish_sby(run, timeout):
    proc, workdir = run
    try:
        proc.wait(timeout=max(timeout, 1))
    except subprocess.TimeoutExpired:
        # The solvers run under sby, so the whole group is stopped
        os.killpg(proc.pid, signal.SIGTERM)
        proc.wait()
        return "TIMEOUT"
    status_file = os.path.join(workdir, "status")
    if not os.path.exists(status_file):
        return "ERROR"
    words = open(status_file).read().split()
    return words[0] if words else "ERROR"


def main():
    sys.path.insert(0, os.path.join(ROOT, "dv", "mutants"))
    import run_mutants  # noqa: E402

    parser = argparse.ArgumentParser()
    parser.add_argument("rows", nargs="+", help="row identifiers with a proof in dv/mutants/seq")
    parser.add_argument("--out", default="build/mutants/seq")
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--spec", help="prove the rows with this row's proof description, "
                        "to check that the miter fails a killed row")
    opts = parser.parse_args()

    os.chdir(ROOT)
    rows = {row["id"]: row for row in run_mutants.read_rows(run_mutants.TABLE)}
    failed = 0
    for ident in opts.rows:
        work = os.path.abspath(os.path.join(opts.out, ident))
        tree = os.path.join(work, "tree")
        shutil.rmtree(work, ignore_errors=True)
        shutil.copytree("rtl", os.path.join(tree, "rtl"))
        if ident not in rows or not run_mutants.apply_row(rows[ident], tree):
            print(f"{ident:5s} line-gone")
            failed += 1
            continue
        status, seconds, log = prove(rows[ident], ROOT, tree, os.path.join(work, "proof"), opts.timeout,
                                    opts.spec)
        failed += status != "PASS"
        print(f"{ident:5s} {status:8s} {seconds:7.1f} s  {log}", flush=True)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
# ============================================================================
# run_gate.py : gate-level tests of the synthesized netlist
# ============================================================================

import argparse
import concurrent.futures
import os
import re
import shlex
import sys

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
import run_tests  # noqa: E402

FAIL_RE = re.compile(r"^TEST FAILED", re.M)
LOCKSTEP_RE = re.compile(r"^GATE LOCKSTEP compares=(\d+) mismatches=(\d+)", re.M)
MODULE_RE = re.compile(r"^\s*module\s+(\w+)", re.M)
NETLIST_TOP = "etm_top_netlist"


# ============================================================================
# Netlist copies
# ============================================================================
def read_netlist(path):
    with open(path) as handle:
        text = handle.read()
    modules = MODULE_RE.findall(text)
    if "etm_top" not in modules:
        sys.exit(f"{path}: no module etm_top")
    # Any other design module would clash with the RTL compiled beside it
    others = [name for name in modules if name.startswith("etm_") and name != "etm_top"]
    if others:
        sys.exit(f"{path}: netlist is not flat, it holds {', '.join(others)}")
    return re.sub(r"^(\s*module\s+)etm_top\b", r"\g<1>" + NETLIST_TOP, text, count=1, flags=re.M)


def plant_fault(text, register):
    """The flop of REGISTER loses its reset and holds its own value, as a
    register written only under an enable and never reset would."""
    match = re.search(r"^\s*(DFF\w+)\s+(\\%s\S*)\s*\((.*?)\);" % re.escape(register), text,
                      re.M | re.S)
    if not match:
        sys.exit(f"no flop of {register} in the netlist, so the fault cannot be planted")
    pins = dict(re.findall(r"\.(\w+)\s*\(\s*([^)\s]*)\s*\)", match.group(3)))
    if "D" not in pins or "QN" not in pins or "RESETN" not in pins:
        sys.exit(f"the flop of {register} is not a resettable flop with QN: {match.group(0)}")
    hold = NETLIST_TOP + "_fault_hold"
    cell = "  wire %s;\n  assign %s = ~%s;\n  %s %s  (\n    .QN(%s),\n    .CLK(%s),\n" \
           "    .D(%s),\n    .RESETN(1'b1),\n    .SETN(1'b1)\n  );" % (
               hold, hold, pins["QN"], match.group(1), match.group(2), pins["QN"],
               pins["CLK"], hold)
    print(f"fault: flop {match.group(2)} has no reset and holds its value")
    return text[:match.start()] + cell + text[match.end():]


# ============================================================================
# Test list and runs
# ============================================================================
def read_list(path):
    tests = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            words = line.split()
            if len(words) < 6 or words[4] not in ("clean", "fault") or \
                    not re.fullmatch(r"pass|fail:\w+", words[5]):
                sys.exit(f"{path}:{number}: expected name filelist top seed "
                         "clean|fault pass|fail:OUTPUT [options]")
            tests.append({"name": words[0], "filelist": words[1], "top": words[2],
                          "seed": words[3], "netlist": words[4], "expect": words[5],
                          "extra": words[6:]})
    return tests


def run(test, opts, netlists):
    sim = shlex.split(os.environ["SIM"])
    gate_opts = shlex.split(os.environ.get("GATE_SIM_OPTS", ""))
    args = sim + ["-f", f"rtl/build/{opts.build}.f", "-f", test["filelist"],
                  netlists[test["netlist"]]] + opts.cells + \
        ["--top", test["top"], os.environ["SIM_SEED_OPT"], test["seed"],
         os.environ.get("SIM_ASSERT_DEFINE", "+define+ETM_ASSERT")] + gate_opts + test["extra"]
    log = os.path.join(opts.out, test["name"] + ".log")

    # The runner opens the log afresh, so the command line follows the output
    code, wall, cpu = run_tests.run_child(args, log, opts.timeout)
    with open(log, "a") as handle:
        handle.write("command: " + " ".join(shlex.quote(word) for word in args) + "\n")
    with open(log, errors="replace") as handle:
        text = handle.read()

    match = run_tests.PASS_RE.search(text)
    passed = code == 0 and match is not None and int(match.group(1)) > 0
    if test["top"] == "tb_top":
        lockstep = LOCKSTEP_RE.search(text)
        passed = passed and lockstep is not None and int(lockstep.group(1)) > 0 and \
            int(lockstep.group(2)) == 0
    if test["expect"] == "pass":
        ok = passed
    else:
        # A planted fault counts as caught only by the bench's own verdict on
        # the output that it reaches
        name = test["expect"].split(":", 1)[1]
        ok = not passed and code != 0 and FAIL_RE.search(text) is not None and \
            re.search(r"^unknown %s [1-9]" % name, text, re.M) is not None
    return ok, wall, cpu, log


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", default="dv/gate/gate.list")
    parser.add_argument("--known", default="dv/known_failures.list")
    parser.add_argument("--build", required=True)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--fault-register", default="u_deq.out_valid_q")
    parser.add_argument("--out", default="build/gate")
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--only", default="")
    parser.add_argument("cells", nargs="+")
    opts = parser.parse_args()

    for path in opts.cells:
        if not os.path.isfile(path):
            sys.exit(f"cell model {path} not found")
    os.makedirs(opts.out, exist_ok=True)
    tests = read_list(opts.list)
    if opts.only:
        tests = [t for t in tests if re.search(opts.only, t["name"])]
    if not tests:
        sys.exit("no test selected")

    clean = read_netlist(opts.netlist)
    netlists = {"clean": os.path.join(opts.out, NETLIST_TOP + ".v"),
                "fault": os.path.join(opts.out, NETLIST_TOP + "_fault.v")}
    with open(netlists["clean"], "w") as handle:
        handle.write(clean)
    if any(t["netlist"] == "fault" for t in tests):
        with open(netlists["fault"], "w") as handle:
            handle.write(plant_fault(clean, opts.fault_register))

    # A known failure is marked as such and still fails the run
    known = run_tests.read_known(opts.known)
    failed = 0
    wall_sum = cpu_sum = 0.0
    with concurrent.futures.ThreadPoolExecutor(opts.jobs) as pool:
        results = list(pool.map(lambda t: run(t, opts, netlists), tests))
    for test, (ok, wall, cpu, log) in zip(tests, results):
        wall_sum += wall
        cpu_sum += cpu
        state = "PASS" if ok else ("KNOWN-FAIL" if test["name"] in known else "FAIL")
        what = "fault caught" if test["expect"] != "pass" and ok else ""
        print(f"{state:10s} {test['name']:24s} wall {wall:7.1f} s  cpu {cpu:7.1f} s  "
              f"{log} {what}", flush=True)
        failed += not ok
    print(f"{len(tests) - failed} passed, {failed} failed, wall {wall_sum:.1f} s, "
          f"cpu {cpu_sum:.1f} s")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

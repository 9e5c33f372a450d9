#!/usr/bin/env python3
# ============================================================================
# run_tests.py : runs the self-checking test lists
# ============================================================================
"""Run every test of the given lists with the simulator named in the
environment (SIM, SIM_SEED_OPT, SIM_RANDINIT_OPT). A test passes only when
the simulator exits 0 and the log holds a line 'TEST PASSED checks=N' with
N above zero. Tests named in the known-failures list are run and reported,
and do not fail the run."""

import argparse
import concurrent.futures
import os
import re
import shlex
import subprocess
import sys
import time

PASS_RE = re.compile(r"^TEST PASSED checks=(\d+)", re.M)
FIGURE_RE = re.compile(r"^FIGURE (.*)$", re.M)


def read_list(path):
    tests = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            words = line.split()
            if len(words) < 5:
                sys.exit(f"{path}:{number}: expected name build filelist top seed")
            tests.append({"name": words[0], "build": words[1], "filelist": words[2],
                          "top": words[3], "seed": words[4], "extra": words[5:]})
    return tests


def read_known(path):
    known = set()
    if path and os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                line = line.split("#", 1)[0].strip()
                if line:
                    known.add(line.split()[0])
    return known


def command(test, outdir):
    sim = shlex.split(os.environ["SIM"])
    args = sim + ["-f", f"rtl/build/{test['build']}.f", "-f", "rtl/etm.f",
                  "-f", test["filelist"], "--top", test["top"],
                  os.environ["SIM_SEED_OPT"], test["seed"],
                  os.environ.get("SIM_ASSERT_DEFINE", "+define+ETM_ASSERT")]
    for word in test["extra"]:
        if word.startswith("randinit="):
            # A module name: an instance path would be ignored without a word
            for module in word.split("=", 1)[1].split(","):
                if not re.fullmatch(r"[A-Za-z_]\w*", module):
                    raise ValueError(f"randinit takes module names, not {module}")
                template = os.environ["SIM_RANDINIT_OPT"]
                args += shlex.split(template.replace("%SEED%", test["seed"])
                                    .replace("%DUT%", module))
        else:
            args.append(word)
    return args


def run(test, outdir, timeout):
    log = os.path.join(outdir, test["name"] + ".log")
    start = time.time()
    try:
        args = command(test, outdir)
    except ValueError as exc:
        with open(log, "w") as handle:
            handle.write(f"test line error: {exc}\n")
        return test, False, 0.0, [], log
    try:
        proc = subprocess.run(args, stdout=subprocess.PIPE,
                              stderr=subprocess.STDOUT, timeout=timeout, text=True)
        text, code = proc.stdout, proc.returncode
    except subprocess.TimeoutExpired as exc:
        text = (exc.stdout or b"").decode(errors="replace") if isinstance(exc.stdout, bytes) else (exc.stdout or "")
        text += f"\nwall-clock time-out after {timeout} s\n"
        code = -1
    with open(log, "w") as handle:
        handle.write(text)
    match = PASS_RE.search(text)
    passed = code == 0 and match is not None and int(match.group(1)) > 0
    return test, passed, time.time() - start, FIGURE_RE.findall(text), log


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("lists", nargs="+")
    parser.add_argument("--known", default="dv/known_failures.list")
    parser.add_argument("--out", default="build/test")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--only", default="")
    opts = parser.parse_args()

    os.makedirs(opts.out, exist_ok=True)
    tests = [t for path in opts.lists for t in read_list(path)]
    if opts.only:
        tests = [t for t in tests if re.search(opts.only, t["name"])]
    if not tests:
        sys.exit("no test selected")
    known = read_known(opts.known)

    passed = failed = known_failed = 0
    figures = []
    with concurrent.futures.ThreadPoolExecutor(opts.jobs) as pool:
        for test, ok, seconds, figs, log in pool.map(lambda t: run(t, opts.out, opts.timeout), tests):
            is_known = test["name"] in known
            state = "PASS" if ok else ("KNOWN-FAIL" if is_known else "FAIL")
            print(f"{state:10s} {test['name']:40s} {seconds:7.1f} s  {log}", flush=True)
            figures += [f"{test['name']}: {f}" for f in figs]
            if ok:
                passed += 1
            elif is_known:
                known_failed += 1
            else:
                failed += 1
    for line in figures:
        print("FIGURE " + line)
    if known_failed:
        print(f"known: {known_failed} failed, listed as known issues")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

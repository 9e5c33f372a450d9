#!/usr/bin/env python3
# ============================================================================
# run_coverage.py : line and branch coverage over the test lists
# ============================================================================

import argparse
import concurrent.futures
import glob
import hashlib
import os
import re
import subprocess
import sys
import time

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))
import run_tests  # noqa: E402

TARGET = 90.0
# The tests are short, so the C++ is built without optimization to save time
VERILATOR = ["verilator", "--binary", "--coverage-line", "--assert", "--timing",
             "-Wno-fatal", "-Wno-lint", "-Wno-style", "-CFLAGS", "-O0",
             "--x-assign", "unique", "--x-initial", "unique"]


# ----------------------------------------------------------------------------
# Builds and runs
# ----------------------------------------------------------------------------
def split_extra(test):
    defines = [w for w in test["extra"] if w.startswith("+define+")]
    plusargs = [w for w in test["extra"]
                if not w.startswith("+define+") and not w.startswith("randinit=")]
    randinit = any(w.startswith("randinit=") for w in test["extra"])
    return defines, plusargs, randinit


def build_key(test):
    defines, _, _ = split_extra(test)
    text = " ".join([test["build"], test["filelist"], test["top"]] + defines)
    digest = hashlib.sha1(text.encode()).hexdigest()[:8]
    return f"{test['top']}_{test['build']}_{digest}", defines


def build(key, test, defines, outdir):
    mdir = os.path.join(outdir, "obj", key)
    log = os.path.join(outdir, "obj", key + ".log")
    args = VERILATOR + ["-j", "1", "--Mdir", mdir, "-o", "sim",
                        "-f", f"rtl/build/{test['build']}.f", "-f", "rtl/etm.f",
                        "-f", test["filelist"], "+define+ETM_ASSERT"] + defines + \
        ["--top-module", test["top"]]
    proc = subprocess.run(args, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    with open(log, "w") as handle:
        handle.write(" ".join(args) + "\n" + proc.stdout)
    binary = os.path.join(mdir, "sim")
    return key, proc.returncode == 0 and os.path.exists(binary), log


def run(test, binary, outdir, timeout):
    _, plusargs, randinit = split_extra(test)
    data = os.path.join(outdir, "data", test["name"] + ".dat")
    log = os.path.join(outdir, "log", test["name"] + ".log")
    args = [binary, f"+verilator+seed+{test['seed']}",
            f"+verilator+coverage+file+{data}"]
    # Every state element starts random, not only the one named by the test
    if randinit:
        args.append("+verilator+rand+reset+2")
    args += plusargs
    start = time.time()
    try:
        proc = subprocess.run(args, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                              text=True, timeout=timeout)
        text, code = proc.stdout, proc.returncode
    except subprocess.TimeoutExpired as exc:
        text = exc.stdout.decode(errors="replace") if isinstance(exc.stdout, bytes) else (exc.stdout or "")
        text += f"\nwall-clock time-out after {timeout} s\n"
        code = -1
    with open(log, "w") as handle:
        handle.write(" ".join(args) + "\n" + text)
    match = run_tests.PASS_RE.search(text)
    passed = code == 0 and match is not None and int(match.group(1)) > 0
    return test, passed, time.time() - start, data if os.path.exists(data) else None


# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------
def read_exclusions(path):
    excluded = {}
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            words = line.split(None, 2)
            if len(words) < 3:
                sys.exit(f"{path}:{number}: expected file, lines and a reason")
            first, _, last = words[1].partition("-")
            excluded.setdefault(words[0], set()).update(range(int(first), int(last or first) + 1))
    return excluded


def read_info(path):
    files = {}
    current = None
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            if line.startswith("SF:"):
                current = files.setdefault(os.path.relpath(line[3:]), {"lines": {}, "branches": {}})
            elif line.startswith("DA:") and current is not None:
                number, count = line[3:].split(",")[:2]
                lines = current["lines"]
                lines[int(number)] = lines.get(int(number), 0) + int(count)
            elif line.startswith("BRDA:") and current is not None:
                number, block, branch, count = line[5:].split(",")
                key = (int(number), block, branch)
                hits = 0 if count == "-" else int(count)
                current["branches"][key] = current["branches"].get(key, 0) + hits
    return files


def listed_sources(tests):
    sources = set()
    for test in tests:
        for filelist in ("rtl/etm.f", test["filelist"]):
            with open(filelist) as handle:
                sources.update(w for line in handle for w in line.split()
                               if w.startswith("rtl/") and w.endswith(".v"))
    return sources


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def report(files, excluded, rtl_files):
    print(f"{'file':28s} {'lines':>13s} {'%':>6s} {'branches':>13s} {'%':>6s}")
    totals = [0, 0, 0, 0]
    for name in rtl_files:
        data = files.get(name, {"lines": {}, "branches": {}})
        skip = excluded.get(name, set())
        lines = [c for n, c in data["lines"].items() if n not in skip]
        branches = [c for (n, _, _), c in data["branches"].items() if n not in skip]
        counts = [sum(1 for c in lines if c), len(lines),
                  sum(1 for c in branches if c), len(branches)]
        totals = [a + b for a, b in zip(totals, counts)]
        line_pct, branch_pct = percent(*counts[:2]), percent(*counts[2:])
        mark = "" if name in files else "  no coverage points"
        if name in files and min(line_pct, branch_pct) < TARGET:
            mark = "  below target"
        print(f"{name:28s} {counts[0]:6d}/{counts[1]:<6d} {line_pct:6.1f} "
              f"{counts[2]:6d}/{counts[3]:<6d} {branch_pct:6.1f}{mark}")
    line_pct, branch_pct = percent(*totals[:2]), percent(*totals[2:])
    print(f"{'total':28s} {totals[0]:6d}/{totals[1]:<6d} {line_pct:6.1f} "
          f"{totals[2]:6d}/{totals[3]:<6d} {branch_pct:6.1f}")
    return line_pct >= TARGET and branch_pct >= TARGET


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("lists", nargs="*")
    parser.add_argument("--out", default="build/fv/coverage")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--only", default="")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.list")
    opts = parser.parse_args()

    lists = opts.lists or sorted(glob.glob("dv/*/tests.list"))
    tests = [t for path in lists for t in run_tests.read_list(path)]
    if opts.only:
        tests = [t for t in tests if re.search(opts.only, t["name"])]
    if not tests:
        sys.exit("no test selected")
    for folder in ("obj", "data", "log"):
        os.makedirs(os.path.join(opts.out, folder), exist_ok=True)
    for old in glob.glob(os.path.join(opts.out, "data", "*.dat")):
        os.remove(old)

    # Build once per build point, file list, top and defines
    builds = {}
    for test in tests:
        key, defines = build_key(test)
        test["key"] = key
        builds.setdefault(key, (test, defines))

    failures = []
    with concurrent.futures.ThreadPoolExecutor(opts.jobs) as pool:
        built_ok = {}
        jobs = [pool.submit(build, key, t, d, opts.out) for key, (t, d) in builds.items()]
        for job in concurrent.futures.as_completed(jobs):
            key, ok, log = job.result()
            built_ok[key] = ok
            print(f"{'BUILT' if ok else 'NO-BUILD':10s} {key:40s} {log}", flush=True)

        runnable = []
        for test in tests:
            if built_ok[test["key"]]:
                runnable.append(test)
            else:
                failures.append(f"no build: {test['name']}")
        jobs = [pool.submit(run, t, os.path.join(opts.out, "obj", t["key"], "sim"),
                            opts.out, opts.timeout) for t in runnable]
        data_files = []
        for job in concurrent.futures.as_completed(jobs):
            test, ok, seconds, data = job.result()
            print(f"{'PASS' if ok else 'FAIL':10s} {test['name']:40s} {seconds:7.1f} s", flush=True)
            if not ok:
                failures.append(f"failed in coverage run: {test['name']}")
            if data:
                data_files.append(data)

    # Merge and report over the RTL
    if not data_files:
        sys.exit("no coverage data")
    merged = os.path.join(opts.out, "merged.dat")
    info = os.path.join(opts.out, "merged.info")
    subprocess.run(["verilator_coverage", "--write", merged] + sorted(data_files), check=True)
    subprocess.run(["verilator_coverage", "--write-info", info, merged], check=True)
    rtl_files = sorted(glob.glob("rtl/*.v"))
    measured = read_info(info)
    met = report(measured, read_exclusions(opts.exclusions), rtl_files)
    # A file of instances and assignments alone has no coverage points, but
    # one with procedural code and none was never instantiated
    sources = listed_sources([t for t in tests if built_ok.get(t["key"])])
    failures += [f"not built by any test: {name}" for name in rtl_files if name not in sources]
    for name in rtl_files:
        with open(name) as handle:
            procedural = re.search(r"\balways\b", handle.read()) is not None
        if name in sources and name not in measured and procedural:
            failures.append(f"not instantiated by any test: {name}")

    for line in sorted(failures):
        print("COVERAGE-FAIL " + line)
    if not met:
        print(f"COVERAGE-FAIL total below {TARGET:.0f}% of lines or branches")
    return 0 if met and not failures else 1


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
# ============================================================================
# run_coverage.py : line, branch and cover-point coverage of a test subset
# ============================================================================

import argparse
import concurrent.futures
import glob
import hashlib
import os
import re
import subprocess
import sys
import resource
import time

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))
import run_tests  # noqa: E402

TARGET = 90.0
DEFAULT_BUILD = "default"
SUBSET = "dv/coverage/subset.list"
# The design and testbench are generated here and compiled by make below, so
# that the optimization can differ per file (see compile_options)
VERILATOR = ["verilator", "--cc", "--exe", "--main", "--timing",
             "--coverage-line", "--coverage-user", "--assert",
             "-Wno-fatal", "-Wno-lint", "-Wno-style",
             "--x-assign", "unique", "--x-initial", "unique"]
COVER_FILES = ["dv/coverage/etm_top_cov.sv"]
# The design is compiled at -O1: at -O0 a test at the default build runs
# about five times slower. A generated file above this many lines (the
# testbench's initial block, which inlines every test task) is compiled at
# -O0 without the precompiled header, which -O1 would take over 10 minutes.
OPT = "-O1"
LARGE_FILE_LINES = 200000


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


def patch_assoc_writes(mdir):
    """Verilator 5.052 emits a write to an associative array that a fork
    shares (a member of a dynamic scope) as a write through the const at()
    accessor, which does not compile (test_ecc_scrub_pass of tb_top). The
    write accessor is atWrite(); each such line is rewritten and counted."""
    count = 0
    for path in glob.glob(os.path.join(mdir, "*.cpp")):
        with open(path) as handle:
            lines = handle.read().split("\n")
        changed = False
        for i in range(len(lines) - 1):
            if re.match(r"\s*= ", lines[i + 1]) and \
                    re.search(r"VDynScope.*\.at\([^;]*\)\s*$", lines[i]):
                j = lines[i].rfind(".at(")
                lines[i] = lines[i][:j] + ".atWrite(" + lines[i][j + 4:]
                changed = True
                count += 1
        if changed:
            with open(path, "w") as handle:
                handle.write("\n".join(lines))
    return count


def compile_options(mdir, prefix):
    """A make file that includes Verilator's and compiles the large files
    at -O0 without the precompiled header (whose flags must match)."""
    large = []
    for path in sorted(glob.glob(os.path.join(mdir, prefix + "*.cpp"))):
        with open(path) as handle:
            if sum(1 for _ in handle) > LARGE_FILE_LINES:
                large.append(os.path.basename(path)[:-4] + ".o")
    # Listed first so that make starts them first: they are the longest
    # compiles. The options are private, so the header that they share with
    # the other files (a prerequisite) is still compiled at the common level.
    wrap = os.path.join(mdir, "coverage.mk")
    with open(wrap, "w") as handle:
        handle.write(f"VM_CLASSES_FAST := {' '.join(o[:-2] for o in large)}\n")
        handle.write(f"include {prefix}.mk\n")
        for obj in large:
            handle.write(f"{obj}: private override OPT_FAST := -O0\n"
                         f"{obj}: private override VK_PCH_I_FAST :=\n")
    return large


def build(key, test, defines, outdir, jobs):
    mdir = os.path.join(outdir, "obj", key)
    log = os.path.join(outdir, "obj", key + ".log")
    prefix = "V" + test["top"]
    args = VERILATOR + ["--Mdir", mdir, "--prefix", prefix, "-o", "sim",
                        "-f", f"rtl/build/{test['build']}.f", "-f", "rtl/etm.f",
                        "-f", test["filelist"]] + COVER_FILES + \
        ["+define+ETM_ASSERT"] + defines + ["--top-module", test["top"]]
    start = time.time()
    with open(log, "w") as handle:
        handle.write(" ".join(args) + "\n")
        handle.flush()
        ok = subprocess.run(args, stdout=handle, stderr=subprocess.STDOUT).returncode == 0
        if ok:
            patched = patch_assoc_writes(mdir)
            large = compile_options(mdir, prefix)
            handle.write(f"patched associative-array writes: {patched}\n"
                         f"compiled at -O0: {' '.join(large) or 'none'}\n")
            handle.flush()
            margs = ["make", "-C", mdir, "-f", "coverage.mk", "-j", str(jobs),
                     f"OPT_FAST={OPT}", "OPT_SLOW=-O0", f"OPT_GLOBAL={OPT}", "sim"]
            handle.write(" ".join(margs) + "\n")
            handle.flush()
            ok = subprocess.run(margs, stdout=handle, stderr=subprocess.STDOUT).returncode == 0
    binary = os.path.join(mdir, "sim")
    return key, ok and os.path.exists(binary), log, time.time() - start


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
            if not os.path.exists(words[0]):
                sys.exit(f"{path}:{number}: no file {words[0]}")
            if words[1] == "*":
                excluded[words[0]] = ALL_LINES
                continue
            first, _, last = words[1].partition("-")
            excluded.setdefault(words[0], set()).update(range(int(first), int(last or first) + 1))
    return excluded


class AllLines:
    """Every line of a file excluded as a whole"""
    def __contains__(self, number):
        return True


ALL_LINES = AllLines()


def read_user_points(path):
    """Cover properties and covergroup bins (page v_user) of a coverage data
    file, as (hierarchy.name, file:line) -> hits"""
    points = {}
    with open(path, errors="replace") as handle:
        for line in handle:
            if not line.startswith("C '"):
                continue
            body, _, count = line.rstrip().rpartition("' ")
            fields = dict(f.split("\x02", 1) for f in body[3:].split("\x01") if "\x02" in f)
            if not fields.get("page", "").startswith("v_user"):
                continue
            name = f"{fields.get('h', '')}.{fields.get('o', '')}".strip(".")
            where = f"{fields.get('f', '')}:{fields.get('l', '')}"
            points[(name, where)] = points.get((name, where), 0) + int(count)
    return points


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


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def report(files, excluded, rtl_files):
    print(f"{'file':28s} {'lines':>13s} {'%':>6s} {'branches':>13s} {'%':>6s}")
    totals = [0, 0, 0, 0]
    for name in rtl_files:
        data = files.get(name, {"lines": {}, "branches": {}})
        skip = excluded.get(name, set())
        if skip is ALL_LINES:
            print(f"{name:28s} {'excluded':>13s}")
            continue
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
    if not totals[1] or not totals[3]:
        return None, None
    return line_pct, branch_pct


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------
def read_subset(path):
    """Test names of the coverage subset, each taken from the suite lists and
    run at the default build"""
    suite = {t["name"]: t for lst in sorted(glob.glob("dv/*/tests.list"))
             for t in run_tests.read_list(lst)}
    tests = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            name = line.split()[0]
            if name not in suite:
                sys.exit(f"{path}:{number}: {name} is in no test list of the suite")
            if suite[name]["build"] != DEFAULT_BUILD:
                sys.exit(f"{path}:{number}: {name} is not at the default build")
            tests.append(suite[name])
    return tests


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--subset", default=SUBSET)
    parser.add_argument("--out", default="build/fv/coverage")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--only", default="")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.list")
    opts = parser.parse_args()
    start = time.time()

    tests = read_subset(opts.subset)
    if opts.only:
        tests = [t for t in tests if re.search(opts.only, t["name"])]
    if not tests:
        sys.exit("COVERAGE-FAIL no test selected")
    excluded = read_exclusions(opts.exclusions)
    for folder in ("obj", "data", "log"):
        os.makedirs(os.path.join(opts.out, folder), exist_ok=True)
    for old in glob.glob(os.path.join(opts.out, "data", "*.dat")):
        os.remove(old)

    # Build once per file list, top and defines, at the default build
    builds = {}
    for test in tests:
        key, defines = build_key(test)
        test["key"] = key
        builds.setdefault(key, (test, defines))

    failures = []
    data_files = []
    # Each build compiles with make -j of all the jobs: the builds end at
    # different times, and the top-level one is the longest
    build_jobs = opts.jobs
    with concurrent.futures.ThreadPoolExecutor(opts.jobs) as pool:
        built_ok = {}
        jobs = [pool.submit(build, key, t, d, opts.out, build_jobs) for key, (t, d) in builds.items()]
        for job in concurrent.futures.as_completed(jobs):
            key, ok, log, seconds = job.result()
            built_ok[key] = ok
            print(f"{'BUILT' if ok else 'NO-BUILD':10s} {key:40s} {seconds:7.1f} s  {log}", flush=True)

        runnable = []
        for test in tests:
            if built_ok[test["key"]]:
                runnable.append(test)
            else:
                failures.append(f"no build: {test['name']}")
        jobs = [pool.submit(run, t, os.path.join(opts.out, "obj", t["key"], "sim"),
                            opts.out, opts.timeout) for t in runnable]
        for job in concurrent.futures.as_completed(jobs):
            test, ok, seconds, data = job.result()
            print(f"{'PASS' if ok else 'FAIL':10s} {test['name']:40s} {seconds:7.1f} s", flush=True)
            if not ok:
                failures.append(f"failed in coverage run: {test['name']}")
            if data:
                data_files.append(data)
            else:
                failures.append(f"no coverage data: {test['name']}")

    line_pct = branch_pct = None
    if data_files:
        # Merge and report over the RTL
        merged = os.path.join(opts.out, "merged.dat")
        info = os.path.join(opts.out, "merged.info")
        subprocess.run(["verilator_coverage", "--write", merged] + sorted(data_files), check=True)
        subprocess.run(["verilator_coverage", "--write-info", info, merged], check=True)
        rtl_files = sorted(glob.glob("rtl/*.v"))
        measured = read_info(info)
        line_pct, branch_pct = report(measured, excluded, rtl_files)
        # A file of instances and assignments alone has no coverage points,
        # but one with procedural code and none was never instantiated
        for name in rtl_files:
            if excluded.get(name) is ALL_LINES:
                continue
            with open(name) as handle:
                procedural = re.search(r"\balways\b", handle.read()) is not None
            if name not in measured and procedural:
                failures.append(f"not instantiated by any test: {name}")

        # Cover points of the test plan
        points = read_user_points(merged)
        unhit = sorted(name for (name, _), hits in points.items() if hits == 0)
        print(f"\ncover points (test plan): {len(points) - len(unhit)} of {len(points)} hit")
        for (name, where), hits in sorted(points.items()):
            print(f"COVER {name.rsplit('.', 1)[-1]:32s} {hits:10d}  {where}")
        for name in unhit:
            print(f"COVER-UNHIT {name.rsplit('.', 1)[-1]}")
        if not points:
            failures.append("no cover point in the coverage data")
    else:
        failures.append("no coverage data")

    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    cpu = usage.ru_utime + usage.ru_stime
    print(f"\ncoverage time: wall {time.time() - start:.0f} s, CPU {cpu:.0f} s "
          f"({len(builds)} builds, {len(tests)} tests, --jobs {opts.jobs})")
    met = False
    if line_pct is None or branch_pct is None:
        failures.append("no line or branch figure could be computed")
    else:
        print(f"COVERAGE lines {line_pct:.1f}% branches {branch_pct:.1f}% "
              f"(target {TARGET:.0f}%, default build, {len(tests)} tests)")
        met = line_pct >= TARGET and branch_pct >= TARGET
        if not met:
            failures.append(f"total below {TARGET:.0f}% of lines or branches")
    for line in sorted(failures):
        print("COVERAGE-FAIL " + line)
    return 0 if met and not failures else 1


if __name__ == "__main__":
    sys.exit(main())

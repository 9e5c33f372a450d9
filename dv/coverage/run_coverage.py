#!/usr/bin/env python3
# ============================================================================
# run_coverage.py : line and branch coverage, and test-plan cover points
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
# Testbench files carry no coverage counters (coverage.vlt)
VERILATOR = ["verilator", "--cc", "--exe", "--main", "--timing",
             "--coverage-line", "--assert",
             "-Wno-fatal", "-Wno-lint", "-Wno-style",
             "--x-assign", "unique", "--x-initial", "unique",
             "dv/coverage/coverage.vlt"]
# The top-level testbench is compiled at -O1, because its test runs about
# five times slower at -O0, all but one generated file of about 630,000
# lines (its initial block, with every test task inlined) above this size.
# The unit benches run short tests and are compiled at -O0.
LARGE_FILE_LINES = 200000
TOP_BENCH = "tb_top"
TOP_OPT = "-O1"
UNIT_OPT = "-O0"

# Cover properties of the test plan, counted in the top-level tests of
# make test
COVER_SOURCE = "dv/coverage/etm_top_cov.sv"
TOP_FILELIST = "dv/top/tb_top.f"
COVER_RE = re.compile(r"^COVER\b.*$", re.M)
COVER_LINE_RE = re.compile(r"^COVER (\w+) (\d+)$")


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


def build(key, test, defines, outdir, jobserver):
    mdir = os.path.join(outdir, "obj", key)
    log = os.path.join(outdir, "obj", key + ".log")
    prefix = "V" + test["top"]
    args = VERILATOR + ["--Mdir", mdir, "--prefix", prefix, "-o", "sim",
                        "-f", f"rtl/build/{test['build']}.f", "-f", "rtl/etm.f",
                        "-f", test["filelist"], "+define+ETM_ASSERT"] + defines + ["--top-module", test["top"]]
    start = time.time()
    with open(log, "w") as handle:
        handle.write(" ".join(args) + "\n")
        handle.flush()
        ok = subprocess.run(args, stdout=handle, stderr=subprocess.STDOUT).returncode == 0
        if ok:
            opt = TOP_OPT if test["top"] == TOP_BENCH else UNIT_OPT
            large = compile_options(mdir, prefix)
            handle.write(f"compiled at {opt}, and at -O0: {' '.join(large) or 'none'}\n")
            handle.flush()
            margs = ["make", "-C", mdir, "-f", "coverage.mk",
                     f"OPT_FAST={opt}", "OPT_SLOW=-O0", f"OPT_GLOBAL={opt}", "sim"]
            handle.write(" ".join(margs) + "\n")
            handle.flush()
            env = dict(os.environ, MAKEFLAGS=f"-j --jobserver-auth={jobserver[0]},{jobserver[1]}")
            ok = subprocess.run(margs, stdout=handle, stderr=subprocess.STDOUT, env=env,
                                pass_fds=jobserver).returncode == 0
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


def cover_names(path):
    """Cover property names of the bound module, in file order"""
    with open(path) as handle:
        text = handle.read()
    names = re.findall(r"^\s*`ETM_COVER\((\w+),", text, re.M)
    names += re.findall(r"^\s*(\w+): cover property[^\\\n]*$", text, re.M)
    return names


def read_cover_logs(tests, log_dir, names, failures):
    """Hits of each cover point, summed over the logs of the top-level tests,
    as name -> [total, {test: hits}]"""
    points = {name: [0, {}] for name in names}
    for test in tests:
        log = os.path.join(log_dir, test["name"] + ".log")
        if not os.path.exists(log):
            failures.append(f"no log of top-level test {test['name']} in {log_dir}")
            continue
        with open(log, errors="replace") as handle:
            lines = COVER_RE.findall(handle.read())
        seen = set()
        for line in lines:
            match = COVER_LINE_RE.match(line.rstrip())
            if not match:
                failures.append(f"unparsed cover line in {log}: {line.strip()}")
                continue
            name, hits = match.group(1), int(match.group(2))
            if name not in points or name in seen:
                failures.append(f"{'unknown' if name not in points else 'repeated'} "
                                f"cover point {name} in {log}")
                continue
            seen.add(name)
            points[name][0] += hits
            if hits:
                points[name][1][test["name"]] = hits
        for name in names:
            if name not in seen:
                failures.append(f"no count of {name} in {log}")
    return points


def cover_report(points, tests):
    unhit = [name for name, (total, _) in points.items() if total == 0]
    print(f"\ncover points (test plan), summed over the logs of {len(tests)} "
          f"top-level tests: {len(points) - len(unhit)} of {len(points)} hit")
    for name in sorted(points):
        total, by_test = points[name]
        print(f"COVER {name:32s} {total:10d}  {len(by_test):3d} tests  "
              f"{' '.join(sorted(by_test))}")
    for name in sorted(unhit):
        print(f"COVER-UNHIT {name}")
    return unhit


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
    parser.add_argument("--test-logs", default="build/test")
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
    # The compiles of every build share one job server of --jobs tokens, each
    # make holding one of its own. Two builds at a time: the top-level one is
    # the longest, and the unit benches follow one another beside it.
    jobserver = os.pipe()
    os.write(jobserver[1], b"+" * max(0, opts.jobs - 2))
    order = sorted(builds.items(), key=lambda item: item[1][0]["top"] != TOP_BENCH)
    built_ok = {}
    with concurrent.futures.ThreadPoolExecutor(2) as pool:
        jobs = [pool.submit(build, key, t, d, opts.out, jobserver) for key, (t, d) in order]
        for job in concurrent.futures.as_completed(jobs):
            key, ok, log, seconds = job.result()
            built_ok[key] = ok
            print(f"{'BUILT' if ok else 'NO-BUILD':10s} {key:40s} {seconds:7.1f} s  {log}", flush=True)

    with concurrent.futures.ThreadPoolExecutor(opts.jobs) as pool:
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

    else:
        failures.append("no coverage data")

    # Cover points of the test plan, from the logs of make test
    names = cover_names(COVER_SOURCE)
    top_tests = [t for lst in sorted(glob.glob("dv/*/tests.list"))
                 for t in run_tests.read_list(lst) if t["filelist"] == TOP_FILELIST]
    if not names:
        failures.append(f"no cover property found in {COVER_SOURCE}")
    elif not top_tests:
        failures.append(f"no top-level test uses {TOP_FILELIST}")
    else:
        cover_report(read_cover_logs(top_tests, opts.test_logs, names, failures), top_tests)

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

#!/usr/bin/env python3
# ============================================================================
# run_tests.py : runs the self-checking test lists
# ============================================================================
"""Run every test of the given lists with the simulator named in the
environment (SIM, SIM_SEED_OPT, SIM_RANDINIT_OPT). A test passes only when
the simulator exits 0 and the log holds a line 'TEST PASSED checks=N' with
N above zero. Tests named in the known-failures list are run and reported,
and do not fail the run. Each test reports its wall-clock and CPU time, and
the tests start longest first, by the CPU times of the estimate file.

Where SIM_CACHE_OPT is set, the tests of one testbench, build and set of
compile options share one compile kept in a folder of their own. The first
test of such a group runs alone to fill that folder and the others of the
group start after it has ended. The simulator adds to the compile as a run
reaches new code, so each run gets a folder of links to the group's files,
and the runner alone writes the group's folder. A run that ends with more
compiled than the group holds replaces the group's files."""

import argparse
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time

PASS_RE = re.compile(r"^TEST PASSED checks=(\d+)", re.M)
RUNTIME_PLUSARG_RE = re.compile(r"\+(?!define\+|incdir\+|libext\+)\w+(=.*)?")
FOREIGN_RE = re.compile(r"\.(c|cc|cpp|so)$")
FIGURE_RE = re.compile(r"^FIGURE (.*)$", re.M)
TIMES = "dv/test_times.list"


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


def run_child(args, log, timeout, cwd=None):
    """Runs the command with its output in the log. Returns the exit code, the
    wall-clock seconds and the CPU seconds of the child and its descendants."""
    start = time.time()
    with open(log, "w") as handle:
        try:
            proc = subprocess.Popen(args, stdout=handle, stderr=subprocess.STDOUT, cwd=cwd,
                                    start_new_session=True)
        except OSError as exc:
            handle.write(f"cannot start {args[0]}: {exc}\n")
            return 127, 0.0, 0.0
    expired = threading.Event()

    def expire():
        expired.set()
        try:
            os.killpg(proc.pid, signal.SIGKILL)
        except ProcessLookupError:
            pass

    timer = threading.Timer(timeout, expire)
    timer.start()
    try:
        _, status, usage = os.wait4(proc.pid, 0)
    finally:
        timer.cancel()
    proc.returncode = os.waitstatus_to_exitcode(status)
    if expired.is_set():
        with open(log, "a") as handle:
            handle.write(f"\nwall-clock time-out after {timeout} s\n")
        return -1, time.time() - start, usage.ru_utime + usage.ru_stime
    return proc.returncode, time.time() - start, usage.ru_utime + usage.ru_stime


def run(test, outdir, timeout, cache=None):
    """Returns the test, whether it passed, its wall-clock and CPU seconds,
    its figures and its log."""
    log = os.path.join(outdir, test["name"] + ".log")
    try:
        args = command(test, outdir)
        if cache:
            args += shlex.split(os.environ["SIM_CACHE_OPT"]) + [cache]
    except ValueError as exc:
        with open(log, "w") as handle:
            handle.write(f"test line error: {exc}\n")
        return test, False, 0.0, 0.0, [], log
    code, seconds, cpu = run_child(args, log, timeout)
    with open(log, errors="replace") as handle:
        text = handle.read()
    match = PASS_RE.search(text)
    passed = code == 0 and match is not None and int(match.group(1)) > 0
    return test, passed, seconds, cpu, FIGURE_RE.findall(text), log


def filelist_words(path, seen=None):
    """Every word of a file list and of the lists it includes."""
    seen = set() if seen is None else seen
    if path in seen or not os.path.exists(path):
        return []
    seen.add(path)
    words = []
    with open(path) as handle:
        for line in handle:
            line = line.split("//", 1)[0]
            parts = line.split()
            for index, word in enumerate(parts):
                if index > 0 and parts[index - 1] in ("-f", "-F"):
                    words += filelist_words(word, seen)
                elif word not in ("-f", "-F"):
                    words.append(word)
    return words


def compile_group(test):
    """The key of the compile a test can share, or None. Runs from a random
    initial state and testbenches with C sources keep no shared compile."""
    if any(word.startswith("randinit=") for word in test["extra"]):
        return None
    sources = filelist_words(f"rtl/build/{test['build']}.f") + filelist_words("rtl/etm.f") \
        + filelist_words(test["filelist"])
    if any(FOREIGN_RE.search(word) for word in sources):
        return None
    options = tuple(word for word in test["extra"] if not RUNTIME_PLUSARG_RE.fullmatch(word))
    return (test["build"], test["filelist"], test["top"], options)


class SharedCompile:
    """The group folders and the private folder of each run."""

    def __init__(self, root):
        self.root = root
        self.lock = threading.Lock()

    def files(self, folder):
        return {name: os.stat(os.path.join(folder, name))
                for name in os.listdir(folder) if not name.startswith(".")}

    def take(self, group_folder, name):
        private = os.path.join(self.root, "run", name)
        shutil.rmtree(private, ignore_errors=True)
        os.makedirs(private)
        with self.lock:
            for file in self.files(group_folder):
                os.link(os.path.join(group_folder, file), os.path.join(private, file))
            start = {file: stat.st_ino for file, stat in self.files(private).items()}
        return private, start

    def give_back(self, group_folder, private, start):
        with self.lock:
            ended = self.files(private)
            changed = any(start.get(file) != stat.st_ino for file, stat in ended.items())
            held = sum(stat.st_size for stat in self.files(group_folder).values())
            if changed and sum(stat.st_size for stat in ended.values()) > held:
                for file in self.files(group_folder):
                    os.unlink(os.path.join(group_folder, file))
                for file in ended:
                    os.link(os.path.join(private, file), os.path.join(group_folder, file))
        shutil.rmtree(private, ignore_errors=True)


class Scheduler:
    """Hands out tests in their order. A test of a compile group waits until
    the group's first test, which fills the shared compile, has ended."""

    def __init__(self, tests, groups):
        self.pending = list(tests)
        self.groups = groups
        self.state = {}
        self.lock = threading.Condition()

    def take(self):
        with self.lock:
            while self.pending:
                for index, test in enumerate(self.pending):
                    group = self.groups.get(test["name"])
                    if group is None or self.state.get(group) == "filled":
                        return self.pending.pop(index)
                    if group not in self.state:
                        self.state[group] = "filling"
                        return self.pending.pop(index)
                self.lock.wait()
            return None

    def done(self, test):
        with self.lock:
            group = self.groups.get(test["name"])
            if group is not None:
                self.state[group] = "filled"
            self.lock.notify_all()


def read_times(path):
    """CPU seconds of each test from the estimate file."""
    times = {}
    if path and os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                words = line.split("#", 1)[0].split()
                if len(words) >= 2:
                    times[words[0]] = float(words[1])
    return times


def write_times(path, results):
    """Writes the measured CPU seconds over the file's earlier estimates, so
    that a run of some tests keeps the others' times."""
    results = {**read_times(path), **results}
    with open(path, "w") as handle:
        handle.write("# CPU seconds of each test in its latest measured run, written by\n")
        handle.write("# run_tests.py --write-times and read to start the longest tests first\n")
        for name, cpu in sorted(results.items(), key=lambda item: (-item[1], item[0])):
            handle.write(f"{name:40s} {cpu:8.1f}\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("lists", nargs="+")
    parser.add_argument("--known", default="dv/known_failures.list")
    parser.add_argument("--out", default="build/test")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--only", default="")
    parser.add_argument("--times", default=TIMES, help="CPU seconds of each test, for the order")
    parser.add_argument("--write-times", default="", help="write the measured CPU seconds there")
    opts = parser.parse_args()

    os.makedirs(opts.out, exist_ok=True)
    tests = [t for path in opts.lists for t in read_list(path)]
    if opts.only:
        tests = [t for t in tests if re.search(opts.only, t["name"])]
    if not tests:
        sys.exit("no test selected")
    known = read_known(opts.known)

    # Longest first, so that no long test starts last; a test without an
    # estimate counts as long
    times = read_times(opts.times)
    default = max(times.values(), default=0.0)
    order = sorted(range(len(tests)), key=lambda i: (-times.get(tests[i]["name"], default), i))

    # Groups of two or more tests share a compile, in a folder cleared first
    groups = {}
    folders = {}
    cache_root = os.path.join(opts.out, "cache")
    if os.environ.get("SIM_CACHE_OPT"):
        shutil.rmtree(cache_root, ignore_errors=True)
        keys = {test["name"]: compile_group(test) for test in tests}
        counts = {}
        for key in keys.values():
            counts[key] = counts.get(key, 0) + 1
        for name, key in keys.items():
            if key is not None and counts[key] > 1:
                groups[name] = key
                if key not in folders:
                    folders[key] = os.path.join(cache_root, f"{key[2]}.{key[0]}.{len(folders)}")
        for folder in folders.values():
            os.makedirs(folder)
        os.makedirs(os.path.join(cache_root, "run"))

    passed = failed = known_failed = 0
    figures = {}
    measured = {}
    total_cpu = 0.0
    start = time.time()
    scheduler = Scheduler([tests[i] for i in order], groups)
    shared = SharedCompile(cache_root)
    results = []
    print_lock = threading.Lock()

    def worker():
        while True:
            test = scheduler.take()
            if test is None:
                return
            try:
                folder = folders.get(groups.get(test["name"]))
                if folder:
                    private, start = shared.take(folder, test["name"])
                    result = run(test, opts.out, opts.timeout, private)
                    shared.give_back(folder, private, start)
                else:
                    result = run(test, opts.out, opts.timeout)
            except Exception as exc:
                result = (test, False, 0.0, 0.0, [], f"runner error: {exc}")
            finally:
                scheduler.done(test)
            with print_lock:
                results.append(result)
                _, ok, seconds, cpu, _, log = result
                is_known = test["name"] in known
                state = "PASS" if ok else ("KNOWN-FAIL" if is_known else "FAIL")
                print(f"{state:10s} {test['name']:40s} {seconds:7.1f} s {cpu:7.1f} s cpu  {log}",
                      flush=True)

    workers = [threading.Thread(target=worker) for _ in range(max(1, opts.jobs))]
    for thread in workers:
        thread.start()
    for thread in workers:
        thread.join()
    shutil.rmtree(cache_root, ignore_errors=True)

    for test, ok, seconds, cpu, figs, log in results:
        is_known = test["name"] in known
        figures[test["name"]] = figs
        measured[test["name"]] = cpu
        total_cpu += cpu
        if ok:
            passed += 1
        elif is_known:
            known_failed += 1
        else:
            failed += 1
    if len(results) != len(tests):
        print(f"{len(tests) - len(results)} tests did not run")
        failed += len(tests) - len(results)
    for test in tests:
        for line in figures.get(test["name"], []):
            print(f"FIGURE {test['name']}: {line}")
    if opts.write_times:
        write_times(opts.write_times, measured)
    print(f"time: {time.time() - start:.0f} s wall, {total_cpu / 60:.1f} CPU-minutes "
          f"in {len(tests)} tests on {opts.jobs} jobs")
    if known_failed:
        print(f"known: {known_failed} failed, listed as known issues")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

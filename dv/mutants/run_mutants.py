#!/usr/bin/env python3
# ============================================================================
# run_mutants.py : applies each table row to a copy and runs its test
# ============================================================================
"""Every row of the mutant table whose unit is enabled is applied to a copy
of the tree and run against its test. A row whose line no longer holds its
old text, or whose copy does not build, is reported and counts as neither
killed nor survived. A wall-clock time-out is no kill. A survivor fails the
run unless it is waived with a reason, or listed as equivalent and its
equivalence proof passes again on the copy. The proof is the sequential one
of seq/ where the row has one, and the eqy proof otherwise. Rows start
longest first, by the CPU times of the test estimate file, and each reports
the wall-clock and CPU time of its tests."""

import argparse
import concurrent.futures
import os
import re
import resource
import shutil
import sys
import time

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import run_tests  # noqa: E402
import seq_proof  # noqa: E402

TABLE = "dv/mutants/mutants.tsv"
ENABLED = "dv/mutants/enabled_units.list"
WAIVED = "dv/mutants/waived.list"
EQUIVALENT = "dv/mutants/equivalent.list"
PROOFS = "dv/mutants/eqy"
SEQUENTIAL = "dv/mutants/seq"

# Units whose top module is not named after the unit
UNIT_TOPS = {"ram_ecc": "etm_ecc_ram"}


def read_rows(path):
    rows = []
    with open(path) as handle:
        for line in handle:
            if line.strip() and not line.startswith("#"):
                ident, unit, file, number, kind, old, new, test = line.rstrip("\n").split("\t")
                rows.append(dict(id=ident, unit=unit, file=file, line=int(number), kind=kind,
                                 old=old, new=new, test=test))
    return rows


def read_names(path):
    if not os.path.exists(path):
        return {}
    names = {}
    with open(path) as handle:
        for line in handle:
            text = line.split("#", 1)[0].strip()
            if text:
                words = text.split(None, 1)
                names[words[0]] = words[1] if len(words) > 1 else ""
    return names


def apply_row(row, tree):
    """Applies the row to the copy of the tree. Returns False if its line is gone."""
    target = os.path.join(tree, row["file"])
    if not os.path.exists(target):
        return False
    with open(target) as handle:
        lines = handle.readlines()
    # A line that moved is found again by its text, if that is unique
    index = row["line"] - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        matches = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return False
        index = matches[0]
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    with open(target, "w") as handle:
        handle.writelines(lines)
    return True


def run_row(row, root, timeout, every=False):
    """Returns the row, its state and the (test, state, seconds) of each test run.
    The tests run in table order and stop at the first kill, unless every is set."""
    work = os.path.join(root, row["id"])
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    for folder in ("rtl", "dv", "sw"):
        shutil.copytree(folder, os.path.join(work, folder))
    if not apply_row(row, work):
        return row, "line-gone", []
    lists = [os.path.join("dv", d, "tests.list") for d in os.listdir("dv")
             if os.path.exists(os.path.join("dv", d, "tests.list"))]
    # Tests run in the row's order, so the fastest killer is named first
    names = row["test"].split(",")
    tests = [t for path in lists for t in run_tests.read_list(path) if t["name"] in names]
    tests.sort(key=lambda t: names.index(t["name"]))
    if len(tests) != len(names):
        return row, "no-test", []

    # The copy must pass synthesis lint and elaborate before a failing test
    # counts as a kill: a fault that no synthesis accepts is not hardware
    lint = os.environ["ELAB_LINT"].split() + ["--top", UNIT_TOPS.get(row["unit"], "etm_" + row["unit"]), "-f",
                                             "rtl/build/s256_q4_d4k.f", "-f", "rtl/etm.f"]
    sim_words = len(os.environ["SIM"].split())
    elab = os.environ["SIM_ELAB"].split() + [w for w in run_tests.command(tests[0], None)[sim_words:]
                                            if w not in (os.environ["SIM_SEED_OPT"], tests[0]["seed"])]
    results = []
    for name, args in (("lint", lint), ("elab", elab)):
        code, seconds, cpu = run_tests.run_child(args, os.path.join(work, name + ".log"), 300, work)
        results.append((name, "built" if code == 0 else "failed", seconds, cpu))
        if code != 0:
            return row, "no-build", results

    for test in tests:
        command = [sys.executable, "dv/run_tests.py", *lists, "--only", "^" + test["name"] + "$",
                   "--out", "build/run", "--jobs", "1", "--timeout", str(timeout), "--known", "/dev/null",
                   "--times", ""]
        code, seconds, cpu = run_tests.run_child(command, os.path.join(work, test["name"] + ".out"),
                                                 timeout + 60, work)
        log_path = os.path.join(work, "build", "run", test["name"] + ".log")
        log = open(log_path).read() if os.path.exists(log_path) else ""
        if "wall-clock time-out" in log or code == -1:
            state = "timeout"
        elif code != 0:
            state = "killed"
        else:
            state = "survived"
        results.append((test["name"], state, seconds, cpu))
        if state != "survived" and not every:
            break
    states = [state for _, state, _, _ in results]
    for state in ("killed", "timeout"):
        if state in states:
            return row, state, results
    return row, "survived", results


def prove_equivalent(row, root, timeout):
    """Runs the row's equivalence proof, the unmutated tree against the copy.
    Returns whether it passed and a line for the report."""
    work = os.path.abspath(os.path.join(root, row["id"]))
    if os.path.exists(os.path.join(SEQUENTIAL, row["id"] + ".sby")):
        # Anything but a pass, an undecided proof included, fails the row
        status, seconds, log = seq_proof.prove(row, os.getcwd(), work, os.path.join(work, "seq"),
                                               timeout)
        return status == "PASS", f"sequential proof {status} {seconds:.1f} s  {log}"
    template = os.path.join(PROOFS, row["id"] + ".eqy")
    if not os.path.exists(template):
        return False, "no proof"
    start = time.time()
    text = open(template).read().replace("%GOLD%", os.getcwd()).replace("%GATE%", work)
    proof_dir = os.path.join(work, "proof")
    os.makedirs(proof_dir, exist_ok=True)
    with open(os.path.join(proof_dir, "equiv.eqy"), "w") as handle:
        handle.write(text)
    log = os.path.join(proof_dir, "equiv.log")
    code, seconds, cpu = run_tests.run_child(["eqy", "-f", "equiv.eqy"], log, timeout, proof_dir)
    if code == -1:
        return False, "eqy proof did not end"
    passed = code == 0 and "DONE (PASS" in open(log, errors="replace").read()
    return passed, f"eqy proof {'PASS' if passed else 'FAIL'} {seconds:.1f} s {cpu:.1f} s cpu"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--proof-timeout", type=int, default=1200)
    parser.add_argument("--out", default="build/mutants")
    parser.add_argument("--rows", default="", help="regular expression on the row id")
    parser.add_argument("--every-test", action="store_true",
                        help="run every test of a row and report each, to find the fastest kill")
    opts = parser.parse_args()

    rows = read_rows(TABLE)
    enabled = read_names(ENABLED)
    waived = read_names(WAIVED)
    equivalent = read_names(EQUIVALENT)
    if opts.rows:
        selected = [r for r in rows if re.fullmatch(opts.rows, r["id"])]
    else:
        selected = [r for r in rows if r["unit"] in enabled]
    if not selected:
        print("no mutant rows selected")
        return 1
    os.makedirs(opts.out, exist_ok=True)

    # Rows with a proof first, then by the CPU estimate of the tests each
    # will run: all of them for a survivor, else the first
    times = run_tests.read_times(run_tests.TIMES)

    def estimate(row):
        names = row["test"].split(",")
        proof = row["id"] in equivalent
        if not (proof or row["id"] in waived):
            names = names[:1]
        return (not proof, -sum(times.get(name, 60.0) for name in names))

    def work(row):
        row, state, results = run_row(row, opts.out, opts.timeout, opts.every_test)
        proof = ""
        if state == "survived" and row["id"] in waived:
            state = "waived"
        elif state == "survived" and row["id"] in equivalent:
            passed, proof = prove_equivalent(row, opts.out, opts.proof_timeout)
            state = "equivalent" if passed else "survived"
        return row, state, results, proof

    counts = {}
    start = time.time()
    with concurrent.futures.ThreadPoolExecutor(opts.jobs) as pool:
        futures = [pool.submit(work, row) for row in sorted(selected, key=estimate)]
        for future in concurrent.futures.as_completed(futures):
            row, state, results, proof = future.result()
            counts[state] = counts.get(state, 0) + 1
            print(f"{row['id']:5s} {row['unit']:4s} {state:10s} {row['file']}:{row['line']}  {row['old']}  ->  {row['new']}", flush=True)
            for name, test_state, seconds, cpu in results:
                print(f"      {name:32s} {test_state:10s} {seconds:7.1f} s {cpu:7.1f} s cpu", flush=True)
            if proof:
                print(f"      {proof}", flush=True)

    # Every child is waited for, so this holds the sequential proofs too
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    print(f"time: {time.time() - start:.0f} s wall, {(usage.ru_utime + usage.ru_stime) / 60:.1f} "
          f"CPU-minutes in {len(selected)} rows on {opts.jobs} jobs")
    bad = counts.get("no-test", 0) + counts.get("survived", 0) + counts.get("timeout", 0) + counts.get("no-build", 0) + counts.get("line-gone", 0)
    print("mutants: " + ", ".join(f"{v} {k}" for k, v in sorted(counts.items())))
    print(f"{counts.get('killed', 0) + counts.get('waived', 0) + counts.get('equivalent', 0)} passed, {bad} failed")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
# ============================================================================
# run_formal.py : runs the SymbiYosys proofs
# ============================================================================

import argparse
import concurrent.futures
import os
import re
import signal
import subprocess
import sys
import time

# ----------------------------------------------------------------------------
# Proofs
# ----------------------------------------------------------------------------
# Each takes well under a CPU-minute but the wheel's bounded check (about
# three), so a proof still running after its time-out has gone wrong, and
# the time-out fails it.
# name               sby file                    timeout (s)
PROOFS = [
    ("dsc_free_list",    "dv/formal/dsc.sby",        600),
    ("qtb_queue_order",  "dv/formal/qtb.sby",        600),
    ("whl_conservation", "dv/formal/whl.sby",        600),
    ("whl_timing",       "dv/formal/whl_timing.sby", 900),
]

# The wheel geometry and the time width are fixed in the include files. The
# wheel check reads copies with these values: a fine slot of 2 cycles, a
# coarse slot of one fine turn (8 cycles) and a coarse turn of 32 cycles.
WHEEL_GEOMETRY = {
    "etm_params.vh": {"TIME_W": 12, "HR_W": 4},
    "etm_defs.vh": {"FINE_SLOTS": 4, "FINE_SLOT_CYCLES": 2,
                    "COARSE_SLOTS": 4, "COARSE_SLOT_CYCLES": 8},
}


def small_wheel_include(out):
    folder = os.path.join(out, "include_whl")
    os.makedirs(folder, exist_ok=True)
    for include, values in WHEEL_GEOMETRY.items():
        with open(os.path.join("rtl/include", include)) as handle:
            text = handle.read()
        for name, value in values.items():
            text, count = re.subn(rf"(localparam integer {name}\s*=\s*)\d+;",
                                  rf"\g<1>{value};", text)
            if count != 1:
                sys.exit(f"wheel geometry: {name} not found in {include}")
        with open(os.path.join(folder, include), "w") as handle:
            handle.write(text)


def sby_options(path):
    found = {}
    section = None
    with open(path) as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if line.startswith("["):
                section = line
            elif line and section == "[options]":
                key, _, value = line.partition(" ")
                found[key] = value.strip()
            elif line and section == "[engines]":
                found["engine"] = line
    return found


def describe(options):
    mode = options.get("mode", "bmc")
    depth = options.get("depth", "20")
    if mode == "prove" and options.get("engine", "").startswith("abc pdr"):
        return "prove  unbounded (pdr)"
    if mode == "prove":
        return f"prove  k-induction depth {depth}"
    return f"{mode:6s} bounded depth {depth}"


def run(proof, out):
    name, sby, timeout = proof
    workdir = os.path.join(out, name)
    log = workdir + ".log"
    start = time.time()
    with open(log, "w") as handle:
        proc = subprocess.Popen(["sby", "-f", "-d", workdir, sby], stdout=handle,
                                stderr=subprocess.STDOUT, start_new_session=True)
        # wait4 gives the CPU time of sby and of the solvers it waited for
        code = None
        while code is None:
            pid, wait_status, usage = os.wait4(proc.pid, os.WNOHANG)
            if pid:
                code = os.waitstatus_to_exitcode(wait_status)
                cpu = usage.ru_utime + usage.ru_stime
            elif time.time() - start > timeout:
                # The solvers run under sby, so the whole group is stopped
                os.killpg(proc.pid, signal.SIGTERM)
                _, _, usage = os.wait4(proc.pid, 0)
                cpu = usage.ru_utime + usage.ru_stime
                code = -1
            else:
                time.sleep(0.2)
        proc.returncode = code
    status = "UNDECIDED"
    status_file = os.path.join(workdir, "status")
    if code != -1 and os.path.exists(status_file):
        with open(status_file) as handle:
            words = handle.read().split()
        status = words[0] if words else "UNDECIDED"
    return proof, status, time.time() - start, cpu, log


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default="build/fv/formal")
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--only", default="")
    opts = parser.parse_args()

    os.makedirs(opts.out, exist_ok=True)
    small_wheel_include("build/fv")
    proofs = [p for p in PROOFS if re.search(opts.only, p[0])]
    if not proofs:
        sys.exit("no proof selected")

    failed = 0
    total_cpu = 0.0
    begin = time.time()
    with concurrent.futures.ThreadPoolExecutor(opts.jobs) as pool:
        for proof, status, seconds, cpu, log in pool.map(lambda p: run(p, opts.out), proofs):
            name, sby, _ = proof
            # Anything but a pass, an undecided proof included, is a failure
            state = "PASS" if status == "PASS" else "FAIL"
            failed += state != "PASS"
            total_cpu += cpu
            kind = describe(sby_options(sby))
            print(f"{state:5s} {name:18s} {kind:26s} {status:9s} {seconds:7.1f} s wall "
                  f"{cpu:7.1f} s CPU  {log}", flush=True)
    print(f"formal: {len(proofs) - failed} passed, {failed} failed, "
          f"{time.time() - begin:.1f} s wall, {total_cpu:.1f} s CPU")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

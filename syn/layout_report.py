#!/usr/bin/env python3
# ============================================================================
# layout_report.py : result line of one unit's layout
# ============================================================================

import argparse
import json
import os
import sys

CORNERS = ("WC", "BC")


def read_metrics(path):
    if not os.path.exists(path):
        return None
    with open(path) as handle:
        return json.load(handle)


def read_final_checks(path):
    # "CORNER setup|hold SLACK" in ps as the libraries give them, "all unrouted N"
    slacks = {}
    unrouted = None
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                words = line.split()
                if len(words) == 3 and words[1] in ("setup", "hold"):
                    slacks[(words[1], words[0])] = float(words[2])
                elif len(words) == 3 and words[:2] == ["all", "unrouted"]:
                    unrouted = int(words[2])
                else:
                    sys.exit(f"{path}: unparsed line: {line.rstrip()}")
    return slacks, unrouted


def read_status(path):
    if not os.path.exists(path):
        return None
    with open(path) as handle:
        return handle.read().strip()


def read_top_checks(path, slacks, counts):
    # "CORNER setup|hold SLACK" in ps, "wires unit|top N", "unannotated N"
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                words = line.split()
                if len(words) == 3 and words[1] in ("setup", "hold"):
                    slacks[(words[1], words[0])] = float(words[2])
                elif len(words) == 3 and words[0] == "wires":
                    counts[words[1]] = int(words[2])
                elif len(words) == 2 and words[0] == "unannotated":
                    counts["unannotated"] = max(counts.get("unannotated", 0), int(words[1]))
                else:
                    sys.exit(f"{path}: unparsed line: {line.rstrip()}")


def judge_slacks(slacks, faults):
    for check in ("setup", "hold"):
        for corner in CORNERS:
            value = slacks.setdefault((check, corner), None)
            if value is None:
                faults.append(f"no {check} slack at {corner}")
            elif value < 0:
                faults.append(f"{check} slack {value:.1f} at {corner}")


def show(value):
    return "-" if value is None else f"{value:.1f}"


def top_report(opts):
    faults = []

    # Unit layouts and their ports
    units = []
    units_file = os.path.join(opts.assembly, "units.txt")
    if read_status(os.path.join(opts.assembly, "status")) is None or not os.path.exists(units_file):
        faults.append("assembly did not run")
    else:
        with open(units_file) as handle:
            for line in handle.readlines()[1:]:
                if line.startswith("FAULT "):
                    faults.append(line[len("FAULT "):].strip())
                else:
                    units.append(line.split()[0])

    # Timing of the assembled design at both corners
    slacks = {}
    counts = {}
    for corner in CORNERS:
        status = read_status(os.path.join(opts.reports, f"status_{corner}"))
        if status != "0":
            faults.append(f"timing at {corner} did not finish (exit {status or 'none'})")
        read_top_checks(os.path.join(opts.reports, f"top_checks_{corner}.txt"), slacks, counts)
    judge_slacks(slacks, faults)
    if not counts.get("unit"):
        faults.append("no wire between units found")
    if counts.get("unannotated", 1) != 0:
        faults.append(f"{counts.get('unannotated', 'no count of')} unit drivers with loads "
                      "have no parasitics")

    fields = [opts.top, opts.build, f"units={len(units)}",
              f"wires={counts.get('unit', '-')}+{counts.get('top', '-')}"]
    for check in ("setup", "hold"):
        for corner in CORNERS:
            fields.append(f"{check}_{corner}={show(slacks[(check, corner)])}")
    fields.append("clean" if not faults else "FAILED: " + "; ".join(faults))
    fields.append(f"({opts.target})")
    print(" ".join(fields))
    return 0 if not faults else 1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit")
    parser.add_argument("--top")
    parser.add_argument("--build", required=True)
    parser.add_argument("--logs")
    parser.add_argument("--reports", required=True)
    parser.add_argument("--equiv-status")
    parser.add_argument("--assembly")
    parser.add_argument("--target", required=True)
    opts = parser.parse_args()

    if opts.top:
        if not opts.assembly:
            parser.error("--top needs --assembly")
        return top_report(opts)
    if not (opts.unit and opts.logs and opts.equiv_status):
        parser.error("a unit needs --unit, --logs and --equiv-status")

    faults = []
    route = read_metrics(os.path.join(opts.logs, "5_2_route.json"))
    final = read_metrics(os.path.join(opts.logs, "6_report.json"))
    if route is None or final is None:
        faults.append("layout did not finish")
        route = route or {}
        final = final or {}

    # Routing
    drc = route.get("detailedroute__route__drc_errors")
    if drc is None:
        faults.append("no router DRC count")
    elif int(drc) != 0:
        faults.append(f"{int(drc)} router DRC violations")
    drc_report = os.path.join(opts.reports, "5_route_drc.rpt")
    if os.path.exists(drc_report) and os.path.getsize(drc_report) > 0 and drc == 0:
        faults.append("router DRC report not empty")

    # Unrouted nets and timing at both corners
    slacks, unrouted = read_final_checks(os.path.join(opts.reports, "6_final_checks.txt"))
    if unrouted is None:
        faults.append("no count of unrouted nets")
    elif unrouted != 0:
        faults.append(f"{unrouted} unrouted nets")
    judge_slacks(slacks, faults)

    # Equivalence of the routed netlist
    if os.path.exists(opts.equiv_status):
        with open(opts.equiv_status) as handle:
            status = handle.read().strip()
        equiv = "equal" if status == "0" else f"not proved (exit {status})"
    else:
        equiv = "not run"
    if equiv != "equal":
        faults.append(f"equivalence {equiv}")

    cells = final.get("finish__design__instance__count__stdcell",
                      final.get("finish__design__instance__count"))
    macros = final.get("finish__design__instance__count__macros")

    fields = [
        opts.unit, opts.build,
        f"cells={cells if cells is not None else '-'}",
        f"macros={macros if macros is not None else '-'}",
        f"drc={int(drc) if drc is not None else '-'}",
        f"unrouted={unrouted if unrouted is not None else '-'}",
    ]
    for check in ("setup", "hold"):
        for corner in CORNERS:
            fields.append(f"{check}_{corner}={show(slacks[(check, corner)])}")
    fields.append(f"equivalence={equiv}")
    fields.append("clean" if not faults else "FAILED: " + "; ".join(faults))
    fields.append(f"({opts.target})")
    print(" ".join(fields))
    return 0 if not faults else 1


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
# ============================================================================
# draw_mutants.py : draws one-line RTL faults into the mutant table
# ============================================================================
"""Draw lines of a unit's RTL with shuf and give each the first operator of
the fixed list that applies to it. Rows are appended to the table, never
rewritten. Half of each unit's rows are control lines (conditions, valids,
readys, states), half datapath lines."""

import argparse
import os
import re
import subprocess
import sys

TABLE = "dv/mutants/mutants.tsv"

# Fixed operator list, tried in this order
OPERATORS = [
    ("==", "!="), ("!=", "=="), ("&&", "||"), ("||", "&&"),
    (">=", ">"), (" < ", " <= "), (" > ", " >= "),
    (" + 1'b1", " + 1'b0"), (" - 1'b1", " - 1'b0"),
    (" + ", " - "), (" - ", " + "), ("1'b1", "1'b0"), ("1'b0", "1'b1"),
    (" & ", " | "), (" | ", " & "), ("!", ""), ("~", ""),
]

# Reset assignments of a replicated constant are left out: they survived as
# equivalent faults (registers rewritten before any read)
RESET_VALUE_RE = re.compile(r"<=\s*\{\w+\{1'b[01]\}\};")
CONTROL_RE = re.compile(r"\b(if|case|valid|ready|state|done|busy|empty|full|grant|pop|push|enable)\b|_(valid|ready|en|done)\b")
SKIP_RE = re.compile(r"(rst_n|^\s*(//|`|input|output|wire\s*\[?[^=]*;|reg\b|localparam|parameter|module|endmodule|\.|\)|genvar|integer|end|begin|else\s*begin\s*$))")


def candidates(path, first=1, last=None):
    rows = []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            if number < first or (last is not None and number > last):
                continue
            line = text.rstrip("\n")
            code = line.split("//", 1)[0]
            if not code.strip() or SKIP_RE.search(code) or RESET_VALUE_RE.search(code):
                continue
            for old, new in OPERATORS:
                index = code.find(old)
                if index < 0:
                    continue
                mutated = line[:index] + new + line[index + len(old):]
                kind = "control" if CONTROL_RE.search(code) else "data"
                rows.append((number, line, mutated, kind))
                break
    return rows


def shuf(items, count, seed):
    text = "\n".join(str(i) for i in range(len(items)))
    source = f"<(yes {seed})"
    out = subprocess.run(["bash", "-c", f"shuf -n {count} --random-source={source}"],
                         input=text, stdout=subprocess.PIPE, text=True, check=True).stdout
    return [items[int(x)] for x in out.split()]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", required=True)
    parser.add_argument("--files", nargs="+", required=True)
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--test", required=True, help="test that must catch the rows")
    parser.add_argument("--seed", default="electra")
    parser.add_argument("--lines", help="draw only from lines FIRST-LAST of one file, such as a new block")
    opts = parser.parse_args()

    existing = []
    if os.path.exists(TABLE):
        with open(TABLE) as handle:
            existing = [l.rstrip("\n").split("\t") for l in handle if l.strip() and not l.startswith("#")]
    taken = {(r[2], r[3]) for r in existing}
    next_id = max([int(r[0][1:]) for r in existing] + [0]) + 1

    first, last = 1, None
    if opts.lines:
        if len(opts.files) != 1:
            sys.exit("--lines takes one file")
        first, last = (int(x) for x in opts.lines.split("-"))

    pool = {"control": [], "data": []}
    for path in opts.files:
        for number, old, new, kind in candidates(path, first, last):
            if (path, str(number)) not in taken:
                pool[kind].append((path, number, old, new, kind))
    half = opts.count // 2
    picked = shuf(pool["control"], opts.count - half, opts.seed) + shuf(pool["data"], half, opts.seed)
    if len(picked) < opts.count:
        sys.exit("not enough candidate lines")

    new_file = not os.path.exists(TABLE)
    with open(TABLE, "a") as handle:
        if new_file:
            handle.write("# Deliberate test bugs: each row is applied to a copy of the RTL, never to the product.\n")
            handle.write("# id\tunit\tfile\tline\tkind\told\tnew\ttest\n")
        for path, number, old, new, kind in picked:
            handle.write(f"M{next_id:02d}\t{opts.unit}\t{path}\t{number}\t{kind}\t{old.strip()}\t{new.strip()}\t{opts.test}\n")
            next_id += 1


if __name__ == "__main__":
    main()

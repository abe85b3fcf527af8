#!/usr/bin/env python3
"""Elaboration report check"""

import re
import sys
from pathlib import Path

LATCH_ALLOWED = "rtl/common/trn_clk_gate.v"


def read_report(path):
    if not path.is_file():
        print(f"elab: missing report {path}")
        return None
    return path.read_text()


def check_latches(text):
    problems = []
    source = None
    cells = 0
    for line in text.splitlines():
        match = re.match(r'\s*attribute \\src "([^"]*)"', line)
        if match:
            source = match.group(1)
            continue
        match = re.match(r"\s*cell (\S+) (\S+)", line)
        if match:
            cells += 1
            if source is None or LATCH_ALLOWED not in source:
                problems.append(f"latch {match.group(2)} ({match.group(1)}) from {source or 'unknown source'}")
            source = None
        elif not line.startswith(" " * 4):
            source = None
    return cells, problems


def main():
    out = Path(sys.argv[1])
    failed = False

    latches = read_report(out / "latches.txt")
    check = read_report(out / "check.txt")
    scc = read_report(out / "scc.txt")
    if latches is None or check is None or scc is None:
        print("elab: FAIL, reports incomplete")
        return 1

    # Latches outside the clock gate
    count, problems = check_latches(latches)
    print(f"elab: {count} latch cells, {len(problems)} outside the clock gate")
    for problem in problems:
        print(f"  {problem}")
    failed |= bool(problems)

    # Undriven, multiply driven and loop warnings
    match = re.search(r"Found and reported (\d+) problems", check)
    if match is None:
        print("elab: check report has no summary line")
        failed = True
    else:
        found = int(match.group(1))
        print(f"elab: check found {found} problems")
        if found:
            print(check.rstrip())
            failed = True

    # Combinational loops
    match = re.search(r"^Found (\d+) SCCs\.$", scc, re.MULTILINE)
    if match is None:
        print("elab: scc report has no summary line")
        failed = True
    else:
        loops = int(match.group(1))
        print(f"elab: {loops} combinational loops")
        if loops:
            print(scc.rstrip())
            failed = True

    print("elab: FAIL" if failed else "elab: PASS")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

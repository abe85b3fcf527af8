#!/usr/bin/env python3
"""Test plan cover points from the coverage data of a case set."""

import argparse
import glob
import json
import os
import re
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
BUILD = os.environ.get("BUILD", os.path.join(ROOT, "build"))
SIM = os.environ.get("TRN_TB_SIM", os.path.join(BUILD, "tb", "obj", "Vtrn_tb"))
PLAN = os.path.join(ROOT, "doc", "verification.rst")
CASES = os.path.join(ROOT, "dv", "tests", "cases")


def plan_points():
    """Cover point names from the cover point table of the verification document."""
    with open(PLAN) as handle:
        text = handle.read()
    section = re.search(r"^Cover points\n-+\n(.*?)(?=^\S[^\n]*\n[-=]{3,}\n)", text, re.M | re.S)
    if not section:
        return []
    return re.findall(r"^\s+\* - ``(c_\w+)``", section.group(1), re.M)


def case_names(sets):
    names = []
    for path in sorted(glob.glob(os.path.join(CASES, "*.json"))):
        with open(path) as handle:
            case = json.load(handle)
        if case.get("set", "ci") in sets:
            names.append(case.get("name", os.path.splitext(os.path.basename(path))[0]))
    return names


def read_counts(path, owners=None):
    """Counts by cover point name from one Verilator coverage file, and the checkers that hold each name."""
    counts = {}
    with open(path, encoding="latin-1") as handle:
        for line in handle:
            match = re.match(r"^C '(.*)' (\d+)$", line.rstrip("\n"))
            if not match:
                continue
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if "\x02" in item)
            if fields.get("t") != "user" or "o" not in fields:
                continue
            counts[fields["o"]] = counts.get(fields["o"], 0) + int(match.group(2))
            if owners is not None:
                owners.setdefault(fields["o"], set()).add(fields.get("page", ""))
    return counts


def main():
    parser = argparse.ArgumentParser(description="Report the test plan cover points of a case set")
    parser.add_argument("--set", default="ci", help="case sets, separated by commas")
    args = parser.parse_args()

    points = plan_points()
    if not points:
        print("FAIL cover_points no cover point table in %s" % PLAN)
        return 1
    if not os.path.exists(SIM):
        print("FAIL cover_points testbench %s not built" % SIM)
        return 1
    built = os.path.getmtime(SIM)

    # Collect the data of every case of the set
    names = case_names(args.set.split(","))
    print("cover: %d plan points, reading the data of %d cases of set %s" % (len(points), len(names), args.set),
          flush=True)
    problems = []
    totals = {}
    hit_by = {}
    owners = {}
    for name in names:
        path = os.path.join(BUILD, "tb", "cases", name, "coverage.dat")
        if not os.path.exists(path):
            problems.append("case %s has no coverage data (%s)" % (name, path))
            continue
        if os.path.getmtime(path) < built:
            problems.append("coverage data of case %s is older than the testbench" % name)
            continue
        for point, count in read_counts(path, owners).items():
            totals[point] = totals.get(point, 0) + count
            if count:
                hit_by.setdefault(point, []).append(name)

    # Judge every plan point
    missed = 0
    for point in points:
        if point not in totals:
            print("    MISSING %-32s not found in the data" % point)
            missed += 1
        elif len(owners[point]) > 1:
            print("    AMBIGUOUS %-30s held by %s" % (point, ", ".join(sorted(owners[point]))))
            missed += 1
        elif totals[point] == 0:
            print("    MISSED  %-32s" % point)
            missed += 1
        else:
            cases = hit_by[point]
            print("    HIT     %-32s %6d  %s%s" % (point, totals[point], ", ".join(cases[:3]),
                                                   " and %d more" % (len(cases) - 3) if len(cases) > 3 else ""))
    for problem in problems:
        print("    " + problem)
    print("cover: %d of %d plan points hit" % (len(points) - missed, len(points)))
    if missed or problems:
        print("FAIL cover_points %d missed, %d cases without current data" % (missed, len(problems)))
        return 1
    print("PASS cover_points")
    return 0


if __name__ == "__main__":
    sys.exit(main())

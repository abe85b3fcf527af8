#!/usr/bin/env python3
"""Layout sign-off figures of one unit"""

import argparse
import json
import os
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
CORNERS = ("WC", "BC")
STA_TIMEOUT = 3600


class CheckError(Exception):
    pass


def read_metrics(path, keys):
    """Numeric values of the named keys of one flow metrics file"""
    if not path.is_file():
        raise CheckError(f"missing report {path}")
    try:
        metrics = json.loads(path.read_text())
    except json.JSONDecodeError as error:
        raise CheckError(f"unreadable metrics file {path}: {error}") from error
    values = {}
    for key in keys:
        value = metrics.get(key)
        if not isinstance(value, (int, float)) or isinstance(value, bool):
            raise CheckError(f"{path.name}: no numeric {key} (found {value!r})")
        values[key] = value
    return values


def corner_libraries(args):
    """Liberty files of each corner, as the flow sets them"""
    command = ["make", "--no-print-directory", "-f", f"{args.flow_home}/Makefile",
               f"FLOW_HOME={args.flow_home}", f"DESIGN_CONFIG={ROOT}/syn/config.mk",
               f"DESIGN_NAME={args.design}", f"WORK_HOME={args.work}"]
    command += [f"print-{corner}_LIB_FILES" for corner in CORNERS]
    result = subprocess.run(command, capture_output=True, text=True)
    libraries = {}
    for corner in CORNERS:
        match = re.search(rf"^{corner}_LIB_FILES: (.+)$", result.stdout, re.M)
        if result.returncode != 0 or not match:
            raise CheckError(f"no {corner} Liberty files from the flow: {result.stderr.strip()}")
        libraries[corner] = match.group(1).strip()
    return libraries


def run_corners(args, results, report):
    """Time the routed database at each corner and count unrouted nets"""
    environment = dict(os.environ, PNR_RESULTS=str(results), PNR_CORNERS_REPORT=str(report))
    for corner, files in corner_libraries(args).items():
        environment[f"{corner}_LIB_FILES"] = files
    report.unlink(missing_ok=True)
    log = report.with_suffix(".log")
    try:
        with log.open("w") as output:
            result = subprocess.run(["openroad", "-no_init", "-no_splash", "-exit",
                                     str(ROOT / "syn" / "corners.tcl")],
                                    stdout=output, stderr=subprocess.STDOUT,
                                    env=environment, timeout=STA_TIMEOUT)
    except subprocess.TimeoutExpired as error:
        raise CheckError(f"corner timing timed out after {STA_TIMEOUT} s, log {log}") from error
    if result.returncode != 0 or not report.is_file():
        raise CheckError(f"corner timing failed with status {result.returncode}, log {log}")

    # Take every figure exactly once
    patterns = {f"{corner} {check}": rf"^corner {corner} {check} (-?[0-9]+\.[0-9]+)$"
                for corner in CORNERS for check in ("setup", "hold")}
    patterns.update({
        "cells": r"^cells ([0-9]+)$",
        "macros": r"^macros ([0-9]+)$",
        "area": r"^area ([0-9]+\.[0-9]+)$",
        "unrouted": r"^unrouted ([0-9]+)$",
    })
    text = report.read_text()
    lines = text.splitlines()
    figures = {}
    for name, pattern in patterns.items():
        found = [m.group(1) for m in (re.match(pattern, line) for line in lines) if m]
        if len(found) != 1:
            raise CheckError(f"{report.name}: {len(found)} lines for {name}")
        figures[name] = float(found[0])
    if len(lines) != len(patterns):
        raise CheckError(f"{report.name}: {len(lines)} lines, expected {len(patterns)}")
    return figures


def check(args):
    base = Path("asap7") / args.design / "base"
    logs = args.work / "logs" / base
    results = args.work / "results" / base
    out = args.out or args.work / "reports" / base
    for name in ("6_final.odb", "6_final.sdc", "6_final.spef"):
        if not (results / name).is_file():
            raise CheckError(f"missing result {results / name}, the flow did not finish")

    # Read the flow's own figures
    print(f"pnr: {args.design}: reading the flow reports in {args.work}")
    route = read_metrics(logs / "5_2_route.json", ["detailedroute__route__drc_errors"])
    final = read_metrics(logs / "6_report.json",
                         ["finish__timing__setup__ws", "finish__timing__hold__ws"])

    # Time each corner on the final database
    print(f"pnr: {args.design}: timing WC and BC on the routed parasitics")
    out.mkdir(parents=True, exist_ok=True)
    figures = run_corners(args, results, out / "7_corners.rpt")

    rows = [
        ("cells", f"{figures['cells']:.0f}, with {figures['macros']:.0f} macros", True),
        ("area", f"{figures['area']:.1f} um^2", True),
    ]
    for corner in CORNERS:
        for kind in ("setup", "hold"):
            value = figures[f"{corner} {kind}"]
            rows.append((f"{corner} worst {kind} slack", f"{value:+.2f} ps", value >= 0))
    drc = route["detailedroute__route__drc_errors"]
    rows.append(("router DRC violations", f"{drc:.0f}", drc == 0))
    rows.append(("unrouted nets", f"{figures['unrouted']:.0f}", figures["unrouted"] == 0))

    # Compare with the flow's worst slack over both corners
    for kind in ("setup", "hold"):
        worst = min(figures[f"{corner} {kind}"] for corner in CORNERS)
        flow = final[f"finish__timing__{kind}__ws"]
        rows.append((f"flow {kind} slack, both", f"{flow:+.2f} ps", abs(worst - flow) <= 1.0))

    failed = False
    for label, value, passes in rows:
        failed |= not passes
        print(f"pnr: {args.design}: {label:24} {value}{'' if passes else '  FAIL'}")
    return not failed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("work", type=Path, help="WORK_HOME of the unit's flow run")
    parser.add_argument("design", help="design name, for example trn_seq")
    parser.add_argument("--out", type=Path, help="folder for the corner report, default the run's reports")
    parser.add_argument("--flow-home", default=os.environ.get("FLOW_HOME", "/opt/orfs/flow"))
    args = parser.parse_args()
    args.work = args.work.resolve()
    try:
        passed = check(args)
    except CheckError as error:
        print(f"pnr: {args.design}: {error}")
        passed = False
    print(f"pnr: {args.design}: {'PASS' if passed else 'FAIL'}")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())

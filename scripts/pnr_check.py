#!/usr/bin/env python3
"""Layout sign-off check on the OpenROAD flow metrics of one design"""

import json
import sys
from pathlib import Path

REQUIRED = {
    "detailedroute__route__drc_errors": ("router DRC violations", lambda value: value == 0),
    "finish__timing__setup__ws": ("worst setup slack over WC and BC, ps", lambda value: value >= 0),
    "finish__timing__hold__ws": ("worst hold slack over WC and BC, ps", lambda value: value >= 0),
}


def main():
    work, design = Path(sys.argv[1]), sys.argv[2]
    logs = work / "logs" / "asap7" / design / "base"
    metrics = {}
    for path in sorted(logs.glob("*.json")):
        try:
            metrics.update(json.loads(path.read_text()))
        except json.JSONDecodeError:
            print(f"pnr: {design}: unreadable metrics file {path}")
            return 1
    if not (work / "results" / "asap7" / design / "base" / "6_final.odb").exists():
        print(f"pnr: {design}: no final database, the flow did not finish")
        return 1

    failed = False
    for key, (label, passes) in REQUIRED.items():
        if key not in metrics:
            print(f"pnr: {design}: metric {key} missing")
            failed = True
            continue
        value = metrics[key]
        verdict = "ok" if passes(value) else "FAIL"
        failed |= verdict == "FAIL"
        print(f"pnr: {design}: {label}: {value} {verdict}")
    cells = metrics.get("finish__design__instance__count__stdcell", "unknown")
    print(f"pnr: {design}: {cells} standard cells")
    print(f"pnr: {design}: {'FAIL' if failed else 'PASS'}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

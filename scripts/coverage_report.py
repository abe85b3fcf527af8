#!/usr/bin/env python3
"""RTL coverage report"""

import collections
import glob
import os
import re
import subprocess
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), ".."))
BUILD = os.path.abspath(os.environ.get("BUILD", os.path.join(ROOT, "build")))
OUT = os.path.join(BUILD, "coverage")
WAIVERS = os.path.join(ROOT, "dv", "coverage_waivers.txt")
TARGET = 90.0
UNITS = ["fe", "acq", "pac", "sts", "fpt", "pld", "seq", "common", "top"]

# Simulators and the coverage files their runs write
BENCHES = [("tb/obj/Vtrn_tb", "tb/cases/*/coverage.dat"),
           ("tbdual/obj/Vtrn_tb_dual", "tbdual/cases/*/coverage.dat"),
           ("unit/secded/Vtb_secded", "unit/secded/coverage.dat"),
           ("unit/ram/Vtb_ram", "unit/ram/coverage.dat"),
           ("unittb/mf/Vtb_acq_mf", "unittb/mf/coverage_*.dat"),
           ("unittb/thr/Vtb_acq_thr", "unittb/thr/coverage.dat"),
           ("unittb/cirram/Vtb_pac_cirram", "unittb/cirram/coverage_*.dat"),
           ("unittb/aes/Vtb_sts_aes", "unittb/aes/coverage_*.dat"),
           ("unittb/vit/Vtb_pld_vit", "unittb/vit/coverage_*.dat"),
           ("unittb/nco/Vtb_fe_nco", "unittb/nco/coverage_*.dat")]


def fail(message):
    print("coverage: error, " + message, flush=True)
    sys.exit(1)


def data_files():
    """Coverage files written since each simulator was last built."""
    files = []
    stale = 0
    for binary, pattern in BENCHES:
        binary = os.path.join(BUILD, binary)
        if not os.path.exists(binary):
            fail("%s is missing, so its runs cannot be counted" % binary)
        found = [path for path in sorted(glob.glob(os.path.join(BUILD, pattern)))
                 if os.path.getmtime(path) >= os.path.getmtime(binary)]
        if not found:
            fail("no coverage file %s newer than its simulator, run make test first" % pattern)
        stale += len(glob.glob(os.path.join(BUILD, pattern))) - len(found)
        files += found
    print("coverage: %d data files from %d simulators, %d older files left out" % (len(files), len(BENCHES), stale),
          flush=True)
    return files


def unit_of(path):
    """Unit of an RTL file, None outside rtl/."""
    parts = path.split("/")
    if parts[0] != "rtl":
        return None
    if len(parts) == 2:
        return "top"
    if parts[1] == "include":
        match = re.match(r"trn_([a-z]+)_", parts[2])
        return match.group(1) if match and match.group(1) in UNITS else "top"
    return parts[1] if parts[1] in UNITS else None


def read_points(path):
    """Hit counts of the line and branch points, summed over instances."""
    points = collections.Counter()
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if number == 1 and text.startswith("# SystemC::Coverage"):
                continue
            match = re.fullmatch(r"C '((?:\x01[^\x01\x02]+\x02[^\x01\x02]*)+)' (\d+)", text)
            if not match:
                fail("%s line %d cannot be parsed: %r" % (path, number, text[:80]))
            fields = dict(item.split("\x02") for item in match.group(1).split("\x01")[1:])
            # Skip the cover properties of the checkers, which make cover-points reports
            if fields.get("t") == "user" and fields.get("page", "").startswith("v_user/"):
                continue
            if fields.get("t") not in ("line", "branch") or not all(k in fields for k in "fln"):
                fail("%s line %d is not a line or branch point: %r" % (path, number, text[:80]))
            source = os.path.relpath(fields["f"], ROOT) if os.path.isabs(fields["f"]) else fields["f"]
            key = (source, int(fields["l"]), fields["n"], fields["t"], fields.get("o", ""))
            points[key] += int(match.group(2))
    return points


def read_waivers():
    """Waived source lines as (file, text): reason, one per line "file  text  # reason"."""
    waivers = {}
    with open(WAIVERS) as handle:
        for number, text in enumerate(handle, 1):
            if not text.strip() or text.startswith("#"):
                continue
            match = re.fullmatch(r"(rtl/\S+)\s+(.+?)\s+#\s+(\S.*)", text.strip())
            if not match:
                fail("%s line %d needs a file, the source text and a reason" % (WAIVERS, number))
            waivers[(match.group(1), match.group(2))] = match.group(3)
    return waivers


def main():
    os.makedirs(OUT, exist_ok=True)
    merged = os.path.join(OUT, "merged.dat")
    annotate = os.path.join(OUT, "annotate")

    # Merge and annotate
    for command in (["verilator_coverage", "--write", merged] + data_files(),
                    ["verilator_coverage", "--annotate", annotate, "--annotate-points", merged]):
        result = subprocess.run(command, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
        if result.returncode != 0:
            fail("%s failed:\n%s" % (command[1], result.stdout))
    print("coverage: merged data in %s, annotated sources in %s" % (merged, annotate), flush=True)

    # Count the points of each unit, leaving out the waived lines
    points = read_points(merged)
    waivers = read_waivers()
    used = set()
    waived = 0
    sources = {}
    counts = collections.defaultdict(lambda: [0, 0, 0, 0])
    missed = []
    for (path, line, column, kind, comment), hits in sorted(points.items()):
        unit = unit_of(path)
        if unit is None:
            continue
        if path not in sources:
            with open(os.path.join(ROOT, path)) as handle:
                sources[path] = handle.read().split("\n")
        waiver = (path, sources[path][line - 1].strip())
        if waiver in waivers:
            used.add(waiver)
            waived += 1
            continue
        slot = 0 if kind == "line" else 2
        for name in (unit, "total"):
            counts[name][slot] += 1
            counts[name][slot + 1] += hits > 0
        if not hits:
            missed.append("%s:%d %s %s  %s" % (path, line, kind, comment, waiver[1]))
    # Check that every file with procedural code was counted and every waiver used
    for path in sorted(glob.glob(os.path.join(ROOT, "rtl", "**", "*.v"), recursive=True)):
        path = os.path.relpath(path, ROOT)
        with open(os.path.join(ROOT, path)) as handle:
            if re.search(r"^\s*always", handle.read(), re.M) and path not in sources:
                fail("%s has always blocks and no coverage point" % path)
    for waiver in sorted(set(waivers) - used):
        fail("waiver %s %r matches no coverage point" % waiver)

    # List the missed points
    with open(os.path.join(OUT, "missed.txt"), "w") as handle:
        handle.write("\n".join(missed) + "\n")
    print("coverage: %d points waived by %s, %d missed points listed in %s"
          % (waived, os.path.relpath(WAIVERS, ROOT), len(missed),
             os.path.join(OUT, "missed.txt")))

    # Report each unit against the target
    print("%-8s %20s %20s   target %.0f%%" % ("unit", "lines", "branches", TARGET))
    for unit in UNITS + ["total"]:
        lines, lines_hit, branches, branches_hit = counts[unit]
        if not lines and not branches:
            print("%-8s %20s %20s" % (unit, "-", "-"))
            print("PASS coverage_%s no line or branch point, instances and assignments only" % unit)
            continue
        line_rate = 100.0 * lines_hit / lines if lines else 100.0
        branch_rate = 100.0 * branches_hit / branches if branches else 100.0
        print("%-8s %6d/%-6d %6.1f%% %6d/%-6d %6.1f%%" % (unit, lines_hit, lines, line_rate,
                                                           branches_hit, branches, branch_rate))
        short = [("lines", line_rate), ("branches", branch_rate)]
        short = ["%s %.1f%%" % (name, rate) for name, rate in short if rate < TARGET]
        if short:
            print("FAIL coverage_%s %s under the %.0f%% target" % (unit, " and ".join(short), TARGET))
        else:
            print("PASS coverage_%s" % unit)


if __name__ == "__main__":
    main()

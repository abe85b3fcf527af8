#!/usr/bin/env python3
"""Draw one-line RTL mutants for a unit and append them to the mutant table"""

import argparse
import hashlib
import re
import subprocess
import sys
import tempfile
from pathlib import Path

TABLE = Path("dv/mutants/mutants.tsv")
HEADER = ["id", "unit", "file", "line", "kind", "operator", "test", "command", "old", "new"]

SKIP_START = re.compile(
    r"^\s*(module|endmodule|input|output|inout|wire|reg|integer|genvar|localparam|parameter|"
    r"function|endfunction|task|endtask|generate|endgenerate|for\s*\(|always|initial|case[zx]?\s*\(|"
    r"endcase|begin|end\b|else\s*$|`|\);|\)\s*;|//|\*)"
)
# Match control words at the start of a name part only, so that "threshold", "freq", "track"
# and "payload" are not taken for "hold", "req", "ack" and "load"
CONTROL_NAME = re.compile(
    r"(?<![A-Za-z0-9])(?:state|valid|ready|enable|en(?![A-Za-z0-9])|start|restart|done|busy|error|err|"
    r"count|cnt|timeout|flag|arm|abort|hold|commit|mode|pending|req|grant|ack|irq|sel|last|first|full|"
    r"empty|stall|clear|hit|found|stop|run|active|load|wait|phase|tvalid|tready|tlast|psel|penable|pready)"
)
SIMPLE_TERM = r"(?:~?[A-Za-z_][\w.]*#*|\d+'[sS]?[dDhHbB][\dA-Fa-f_]+|\d+)"


def random_source(seed_text, path):
    """Write a byte stream for shuf that depends only on the seed text"""
    digest = hashlib.sha256(seed_text.encode()).digest()
    with open(path, "wb") as handle:
        for block in range(4096):
            handle.write(hashlib.sha256(digest + block.to_bytes(4, "big")).digest())


def shuf_pick(items, count, seed_text, workdir):
    """Pick count items with shuf and a seeded random source"""
    if not items or count <= 0:
        return []
    source = Path(workdir) / "random.bin"
    random_source(seed_text, source)
    lines = "\n".join(str(index) for index in range(len(items))) + "\n"
    result = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source}"],
        input=lines, capture_output=True, text=True, check=True,
    )
    return [items[int(value)] for value in result.stdout.split()]


def mask_brackets(text):
    """Blank out selects and replication counts so that widths are left alone"""
    depth = 0
    masked = []
    for char in text:
        if char == "[":
            depth += 1
        masked.append("#" if depth else char)
        if char == "]":
            depth -= 1
    masked = "".join(masked)
    return re.sub(r"(?<=\{)[^{}]*(?=\{)", lambda match: "#" * len(match.group(0)), masked)


def split_statement(code):
    """Return (start, end) of the expression part of a statement"""
    match = re.match(r"^(\s*(?:end\s+)?(?:else\s+)?if\s*\()(.*)(\)\s*begin\s*)$", code)
    if match:
        return match.start(2), match.end(2), "condition"
    match = re.match(r"^(\s*assign\s+[^=]+?=\s*)(.*?)(;\s*)$", code)
    if match:
        return match.start(2), match.end(2), "assign"
    match = re.match(r"^(\s*[A-Za-z_][\w.]*(?:\[[^\]]*\])*\s*(?:<=|=)\s*)(.*?)(;\s*)$", code)
    if match:
        return match.start(2), match.end(2), "assign"
    match = re.match(r"^(\s*[\w']+\s*:\s*[A-Za-z_][\w.]*(?:\[[^\]]*\])*\s*(?:<=|=)\s*)(.*?)(;\s*)$", code)
    if match:
        return match.start(2), match.end(2), "assign"
    match = re.match(r"^(\s*\.\w+\s*\()(.*)(\)\s*,?\s*)$", code)
    if match:
        return match.start(2), match.end(2), "port"
    return None


def mutations(code, in_reset):
    """All single mutations of one line of code, as (operator, new code)"""
    span = split_statement(code)
    if span is None:
        return []
    start, end, form = span
    region = code[start:end]
    masked = mask_brackets(region)
    found = []

    def put(operator, position, length, text):
        new_region = region[:position] + text + region[position + length:]
        found.append((operator, code[:start] + new_region + code[end:]))

    if form == "condition":
        found.append(("invert_condition", code[:start] + "!(" + region + ")" + code[end:]))

    for match in re.finditer(r"(?<![=!<>])(==|!=)(?!=)", masked):
        put("swap_equality", match.start(), 2, "!=" if match.group(1) == "==" else "==")

    for match in re.finditer(r"(?<![<>=!-])(<=|>=|<|>)(?![<>=])", masked):
        operator = match.group(1)
        swapped = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}[operator]
        put("swap_relation", match.start(), len(operator), swapped)

    for match in re.finditer(r"(?<=[\w)\]}\s#])\s([+-])\s(?=[\w(~{])", masked):
        put("swap_add_sub", match.start(1), 1, "-" if match.group(1) == "+" else "+")

    for match in re.finditer(r"(&&|\|\|)", masked):
        put("swap_and_or", match.start(), 2, "||" if match.group(1) == "&&" else "&&")
    for match in re.finditer(r"(?<=[\w)\]}#])\s([&|])\s(?=[\w(~{!])", masked):
        put("swap_and_or", match.start(1), 1, "|" if match.group(1) == "&" else "&")

    for match in re.finditer(r"(?<![\w'#])(\d+)'([sS]?)([dDhHbB])([\dA-Fa-f_]+)(?![\w'])", masked):
        width, signed, base, digits = match.groups()
        radix = {"d": 10, "h": 16, "b": 2}[base.lower()]
        value = int(digits.replace("_", ""), radix)
        step = value - 1 if value + 1 >= (1 << int(width)) else value + 1
        text = f"{width}'{signed}{base}{format(step, {'d': 'd', 'h': 'X', 'b': 'b'}[base.lower()])}"
        put("reset_value" if in_reset else "change_constant", match.start(), len(match.group(0)), text)
    for match in re.finditer(r"(?<![\w'#.\[])(\d+)(?![\w'.])", masked):
        value = int(match.group(1))
        put("change_constant", match.start(), len(match.group(1)), str(value + 1))
    for match in re.finditer(r"(?<!\w)'([01])", masked):
        put("reset_value" if in_reset else "change_constant", match.start(), 2,
            "'1" if match.group(1) == "0" else "'0")

    for match in re.finditer(r"\s(\+|-|&&|\|\||&|\||\^)\s(" + SIMPLE_TERM + r")(?=\s*$)", masked):
        put("drop_term", match.start(), len(match.group(0)), "")

    unique = []
    for operator, new in found:
        if new != code and (operator, new) not in unique:
            unique.append((operator, new))
    return unique


def candidates(path):
    """Candidate lines of one RTL file with their kind and mutations"""
    result = []
    in_reset = False
    reset_indent = 0
    skip_depth = 0
    in_comment = False
    for number, line in enumerate(Path(path).read_text().splitlines(), start=1):
        stripped = line.strip()
        if in_comment:
            in_comment = "*/" not in stripped
            continue
        if stripped.startswith("/*"):
            in_comment = "*/" not in stripped
            continue
        if re.match(r"`ifndef\s+SYNTHESIS", stripped) or skip_depth and stripped.startswith("`if"):
            skip_depth += 1
            continue
        if skip_depth:
            if stripped.startswith("`endif"):
                skip_depth -= 1
            continue
        if re.match(r"if\s*\(\s*!\s*rst_n\s*\)", stripped):
            in_reset = True
            reset_indent = len(line) - len(line.lstrip())
            continue
        # Leave the reset branch at its own end, with or without an else
        if in_reset and re.match(r"end\b", stripped) and len(line) - len(line.lstrip()) <= reset_indent:
            in_reset = False
        if not stripped or SKIP_START.match(line):
            continue
        code, _, comment = line.partition("//")
        code = code.rstrip()
        found = mutations(code, in_reset)
        if not found:
            continue
        start, end, form = split_statement(code)
        region = mask_brackets(code[start:end])
        control = (
            in_reset
            or form == "condition"
            or re.fullmatch(r"\s*1'b[01]\s*", code[start:end])
            or re.search(r"==|!=|&&|\|\||(?<![<>=!])[<>](?![<>])|<=|>=|!", region)
            or CONTROL_NAME.search(code[:start])
        )
        suffix = line[len(code):]
        result.append({
            "number": number,
            "text": line,
            "kind": "control" if control else "data",
            "mutations": [(operator, new + suffix) for operator, new in found],
        })
    return result


def read_table():
    if not TABLE.exists():
        return []
    rows = []
    lines = TABLE.read_text().splitlines()
    if not lines or lines[0].split("\t") != HEADER:
        sys.exit(f"mutants_draw: {TABLE} does not start with the expected header")
    for line in lines[1:]:
        if line.strip():
            rows.append(dict(zip(HEADER, line.split("\t"))))
    return rows


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--unit", required=True, help="unit folder under rtl/, for example acq")
    parser.add_argument("--control", type=int, required=True, help="mutants on control lines")
    parser.add_argument("--data", type=int, required=True, help="mutants on data-path lines")
    parser.add_argument("--seed", required=True, help="seed of the draw")
    parser.add_argument("--test", required=True, help="name of the test that must catch them")
    parser.add_argument("--command", required=True, help="suite command that runs that test")
    parser.add_argument("--files", nargs="*", help="RTL files, default rtl/UNIT/*.v")
    parser.add_argument("--table", help="mutant table, default dv/mutants/mutants.tsv")
    args = parser.parse_args()

    global TABLE
    if args.table:
        TABLE = Path(args.table)
    if "\t" in args.command or "\t" in args.test:
        sys.exit("mutants_draw: tabs are not allowed in the test or command")

    files = args.files or sorted(str(path) for path in Path("rtl", args.unit).glob("*.v"))
    if not files:
        sys.exit(f"mutants_draw: no RTL files for unit {args.unit}")
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}

    pools = {"control": [], "data": []}
    for path in files:
        for entry in candidates(path):
            if (path, str(entry["number"])) not in taken:
                pools[entry["kind"]].append((path, entry))
    print(f"mutants_draw: {args.unit}: {len(pools['control'])} control and "
          f"{len(pools['data'])} data candidate lines in {len(files)} files")

    new_rows = []
    with tempfile.TemporaryDirectory() as workdir:
        for kind, count in (("control", args.control), ("data", args.data)):
            if count > len(pools[kind]):
                sys.exit(f"mutants_draw: only {len(pools[kind])} {kind} lines for {count} mutants")
            chosen = shuf_pick(pools[kind], count, f"{args.seed}:{args.unit}:{kind}", workdir)
            for path, entry in chosen:
                seed_text = f"{args.seed}:{path}:{entry['number']}"
                operator, new = shuf_pick(entry["mutations"], 1, seed_text, workdir)[0]
                new_rows.append({
                    "unit": args.unit, "file": path, "line": str(entry["number"]), "kind": kind,
                    "operator": operator, "test": args.test, "command": args.command,
                    "old": entry["text"].replace("\t", "    "), "new": new.replace("\t", "    "),
                })

    numbers = [int(row["id"][1:]) for row in rows if row["id"][1:].isdigit()]
    next_id = max(numbers, default=0) + 1
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    write_header = not TABLE.exists() or not TABLE.read_text().strip()
    with open(TABLE, "a") as handle:
        if write_header:
            handle.write("\t".join(HEADER) + "\n")
        for row in new_rows:
            row["id"] = f"M{next_id:03d}"
            next_id += 1
            handle.write("\t".join(row[field] for field in HEADER) + "\n")
            print(f"  {row['id']} {row['kind']:7} {row['file']}:{row['line']} {row['operator']}")
            print(f"       - {row['old'].strip()}")
            print(f"       + {row['new'].strip()}")
    print(f"mutants_draw: added {len(new_rows)} rows to {TABLE}")
    return 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Register table of the interface specification, and a check of the C register header against it."""

import argparse
import os
import re
import subprocess
import sys
import tempfile

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
ACCESS_TYPES = ("RO", "RW", "W1P", "W1C")
FIELD = re.compile(r"``(\w+)``\s*\[(\d+)(?::(\d+))?\]")
SAME_BITS = re.compile(r"^Same bits as ``(\w+)``$")
RANGE_NAME = re.compile(r"^``(\w+?)(\d+)``\s*-\s*``(\w+?)(\d+)``$")
SINGLE_NAME = re.compile(r"^``(\w+)``$")
HEX = re.compile(r"^0x[0-9A-Fa-f]+$")


class TableError(Exception):
    pass


class Register:
    def __init__(self, offset, name, access, reset, fields):
        self.offset = offset
        self.name = name
        self.access = access
        self.reset = reset
        self.fields = fields

    def field_mask(self, access=None):
        """Bits of the fields with the given access, or of every field; the whole word when it has none."""
        if not self.fields:
            return 0xFFFFFFFF if access in (None, self.access) else 0
        mask = 0
        for field in self.fields:
            if access is None or field["access"] == access:
                mask |= ((1 << field["width"]) - 1) << field["lsb"]
        return mask


def table_rows(text):
    """Rows of the list-table that follows the Registers heading, as lists of cell texts with line numbers."""
    lines = text.splitlines()
    try:
        start = next(n for n in range(len(lines) - 1) if lines[n] == "Registers" and set(lines[n + 1]) == {"-"})
    except StopIteration:
        raise TableError("no Registers section")
    table = next((n for n in range(start, len(lines)) if lines[n].startswith(".. list-table::")), None)
    if table is None:
        raise TableError("no list-table in the Registers section")
    rows = []
    row = None
    for number in range(table + 1, len(lines)):
        line = lines[number]
        if line.startswith("   * - "):
            row = {"line": number + 1, "cells": [line[7:].strip()]}
            rows.append(row)
        elif line.startswith("     - "):
            if row is None:
                raise TableError("line %d: cell outside a row" % (number + 1))
            row["cells"].append(line[7:].strip())
        elif line.startswith("   :") or not line.strip():
            continue
        elif line.startswith("      ") and row is not None:
            row["cells"][-1] += " " + line.strip()
        elif not line.startswith(" "):
            break
        else:
            raise TableError("line %d: cannot parse %r" % (number + 1, line))
    if not rows or rows[0]["cells"] != ["Offset", "Name", "Access", "Reset", "Fields"]:
        raise TableError("the register table header is not Offset, Name, Access, Reset, Fields")
    return rows[1:]


def parse_fields(text, access, line):
    fields = []
    for match in FIELD.finditer(text):
        high = int(match.group(2))
        low = int(match.group(3)) if match.group(3) is not None else high
        if low > high or high > 31:
            raise TableError("line %d: bad bit range in %r" % (line, match.group(0)))
        tail = text[match.end():].split(",")[0].strip()
        field_access = access
        if "/" in access:
            field_access = tail.split()[0] if tail else ""
            if field_access not in access.replace(" ", "").split("/"):
                raise TableError("line %d: field %s of a %s register has no access type" % (line, match.group(1),
                                                                                          access))
        fields.append({"name": match.group(1), "lsb": low, "width": high - low + 1, "access": field_access})
    used = 0
    for field in fields:
        mask = ((1 << field["width"]) - 1) << field["lsb"]
        if used & mask:
            raise TableError("line %d: field %s overlaps another field" % (line, field["name"]))
        used |= mask
    return fields


def windows(path=None):
    """Base address and word count of each read window from the Read windows section."""
    path = path or os.path.join(ROOT, "doc", "interface.rst")
    with open(path) as handle:
        text = handle.read()
    found = {}
    pattern = r"The (preamble|STS) CIR window at (0x[0-9A-Fa-f]+) holds ([\d,]+) words"
    for name, base, words in re.findall(pattern, text):
        found["PRE" if name == "preamble" else "STS"] = (int(base, 16), int(words.replace(",", "")))
    if sorted(found) != ["PRE", "STS"]:
        raise TableError("the Read windows section does not give the base and size of both windows")
    return found


def registers(path=None):
    """Every register of the table, ranges expanded, in offset order."""
    path = path or os.path.join(ROOT, "doc", "interface.rst")
    with open(path) as handle:
        rows = table_rows(handle.read())
    result = []
    by_name = {}
    for row in rows:
        cells = row["cells"]
        line = row["line"]
        if len(cells) != 5:
            raise TableError("line %d: %d cells, expected 5" % (line, len(cells)))
        offset_text, name_text, access, reset_text, fields_text = cells
        if access not in ACCESS_TYPES and access != "W1P / RW":
            raise TableError("line %d: unknown access type %r" % (line, access))
        if not HEX.match(reset_text):
            raise TableError("line %d: reset value %r is not hexadecimal" % (line, reset_text))
        reset = int(reset_text, 16)
        offsets = [part.strip() for part in offset_text.split(" - ")]
        if not all(HEX.match(part) for part in offsets) or len(offsets) > 2:
            raise TableError("line %d: offset %r" % (line, offset_text))
        same = SAME_BITS.match(fields_text)
        if same:
            if same.group(1) not in by_name:
                raise TableError("line %d: %s is not an earlier register" % (line, same.group(1)))
            fields = [dict(field, access=access) for field in by_name[same.group(1)].fields]
        else:
            fields = parse_fields(fields_text, access, line)
        if len(offsets) == 1:
            match = SINGLE_NAME.match(name_text)
            if not match:
                raise TableError("line %d: register name %r" % (line, name_text))
            names = [(match.group(1), int(offsets[0], 16))]
        else:
            match = RANGE_NAME.match(name_text)
            first, last = int(offsets[0], 16), int(offsets[1], 16)
            if not match or match.group(1) != match.group(3):
                raise TableError("line %d: register range name %r" % (line, name_text))
            low, high = int(match.group(2)), int(match.group(4))
            if last - first != 4 * (high - low):
                raise TableError("line %d: %d names for offsets %s" % (line, high - low + 1, offset_text))
            names = [("%s%d" % (match.group(1), n), first + 4 * (n - low)) for n in range(low, high + 1)]
        for name, offset in names:
            if offset % 4 or offset > 0xFC:
                raise TableError("line %d: offset 0x%03X outside the register block" % (line, offset))
            register = Register(offset, name, access, reset, fields)
            if name in by_name or any(r.offset == offset for r in result):
                raise TableError("line %d: %s or 0x%03X listed twice" % (line, name, offset))
            by_name[name] = register
            result.append(register)
    return sorted(result, key=lambda r: r.offset)


# Header check

def header_program(regs, header):
    lines = ["#include <stdio.h>", '#include "%s"' % header, "", "int main(void) {"]
    for name in ("PRE", "STS"):
        lines.append('  printf("WIN_%s %%lx %%lx\\n", (unsigned long)(TRN_RX_%s_WIN_BASE),' % (name, name))
        lines.append('         (unsigned long)(TRN_RX_%s_WIN_WORDS));' % name)
    for reg in regs:
        prefix = "TRN_RX_%s" % reg.name
        lines.append('  printf("%s %%lx %%lx\\n", (unsigned long)(%s_OFFSET), (unsigned long)(%s_RESET));'
                     % (reg.name, prefix, prefix))
        for field in reg.fields:
            name = "%s_%s" % (prefix, field["name"])
            lines.append('  printf("%s.%s %%lx %%lx\\n", (unsigned long)(%s_SHIFT), (unsigned long)(%s_MASK));'
                         % (reg.name, field["name"], name, name))
    lines += ["  return 0;", "}", ""]
    return "\n".join(lines)


def check_header(header, build):
    regs = registers()
    print("reg_header: %d registers and %d fields in the register table" % (len(regs),
                                                                          sum(len(r.fields) for r in regs)))
    if not os.path.exists(header):
        print("FAIL reg_header %s not found" % os.path.relpath(header, ROOT))
        return False
    os.makedirs(build, exist_ok=True)
    with tempfile.TemporaryDirectory(dir=build) as work:
        source = os.path.join(work, "check.c")
        binary = os.path.join(work, "check")
        with open(source, "w") as handle:
            handle.write(header_program(regs, os.path.abspath(header)))
        for standard in ("c99", "c++11"):
            compiler = "gcc" if standard == "c99" else "g++"
            command = [compiler, "-x", "c" if standard == "c99" else "c++", "-std=%s" % standard, "-Wall",
                       "-Wextra", "-Werror", "-pedantic", "-O1", source, "-o", binary]
            print("reg_header: compiling with %s -std=%s" % (compiler, standard))
            result = subprocess.run(command, capture_output=True, text=True)
            if result.returncode != 0:
                print(result.stderr.strip()[:3000])
                print("FAIL reg_header the header does not compile with %s, or lacks a name of the table" % standard)
                return False
        output = subprocess.run([binary], capture_output=True, text=True, check=True).stdout.split("\n")
    values = {}
    for line in output:
        if line:
            key, first, second = line.split()
            values[key] = (int(first, 16), int(second, 16))
    failures = []
    for name, (base, words) in sorted(windows().items()):
        if values["WIN_" + name] != (base, words):
            failures.append("%s window base 0x%X and %d words, specification 0x%X and %d words"
                            % (name, values["WIN_" + name][0], values["WIN_" + name][1], base, words))
    for reg in regs:
        offset, reset = values[reg.name]
        if offset != reg.offset:
            failures.append("%s offset 0x%03X, table 0x%03X" % (reg.name, offset, reg.offset))
        if reset != reg.reset:
            failures.append("%s reset 0x%08X, table 0x%08X" % (reg.name, reset, reg.reset))
        for field in reg.fields:
            shift, mask = values["%s.%s" % (reg.name, field["name"])]
            want = ((1 << field["width"]) - 1) << field["lsb"]
            if shift != field["lsb"] or mask != want:
                failures.append("%s.%s shift %d mask 0x%08X, table shift %d mask 0x%08X"
                                % (reg.name, field["name"], shift, mask, field["lsb"], want))
    with open(header) as handle:
        listed = set(re.findall(r"^\s*#\s*define\s+TRN_RX_(\w+)_OFFSET\b", handle.read(), re.M))
    for name in sorted(listed - set(reg.name for reg in regs)):
        failures.append("%s has an offset in the header but no row in the table" % name)
    for failure in failures:
        print("reg_header: " + failure)
    print("%s reg_header %d registers, %d mismatches" % ("FAIL" if failures else "PASS", len(regs), len(failures)))
    return not failures


def main():
    parser = argparse.ArgumentParser(description="Register table of the interface specification")
    parser.add_argument("--header", help="check this C header against the table")
    parser.add_argument("--list", action="store_true", help="print the parsed table")
    args = parser.parse_args()
    try:
        if args.list:
            for reg in registers():
                print("0x%03X %-14s %-8s 0x%08X %s" % (reg.offset, reg.name, reg.access, reg.reset,
                                                      " ".join("%s[%d+%d]%s" % (f["name"], f["lsb"], f["width"],
                                                                                f["access"]) for f in reg.fields)))
        if args.header:
            build = os.environ.get("BUILD", os.path.join(ROOT, "build"))
            check_header(args.header, os.path.join(build, "reg_header"))
    except TableError as error:
        print("FAIL reg_header register table of doc/interface.rst: %s" % error)
        return 0
    return 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Expand a Verilog file list into files, defines or include folders"""

import sys
from pathlib import Path


def expand(path, found):
    words = []
    for raw in Path(path).read_text().splitlines():
        words += raw.split("//")[0].split()
    index = 0
    while index < len(words):
        word = words[index]
        if word in ("-f", "-F"):
            index += 1
            nested = Path(words[index])
            expand(nested if word == "-f" else Path(path).parent / nested, found)
        elif word.startswith("+incdir+"):
            found["incdirs"] += [str(Path(part).resolve()) for part in word[8:].split("+") if part]
        elif word.startswith("+define+"):
            found["defines"] += [part for part in word[8:].split("+") if part]
        elif word.startswith(("-", "+")):
            sys.exit(f"flist.py: option {word} in {path} is not supported")
        else:
            found["files"].append(str(Path(word).resolve()))
        index += 1


def main():
    if len(sys.argv) != 3 or sys.argv[1] not in ("files", "defines", "incdirs"):
        sys.exit("usage: flist.py files|defines|incdirs LIST.f")
    found = {"files": [], "defines": [], "incdirs": []}
    expand(sys.argv[2], found)
    items = list(dict.fromkeys(found[sys.argv[1]]))
    if sys.argv[1] == "defines":
        items = [f"-D {item}" for item in items]
    print(" ".join(items))


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
"""Move mutant rows whose line has moved to where the same text now stands"""

import sys
from pathlib import Path

TABLE = Path("dv/mutants/mutants.tsv")


def main():
    lines = TABLE.read_text().splitlines()
    header = lines[0].split("\t")
    rows = [dict(zip(header, line.split("\t"))) for line in lines[1:] if line.strip()]
    gone = []

    for row in rows:
        # Keep rows that still match
        path = Path(row["file"])
        text = path.read_text().split("\n") if path.exists() else []
        number = int(row["line"])
        if 0 < number <= len(text) and text[number - 1] == row["old"]:
            continue

        # Look for the same line in the unit's files
        matches = []
        for candidate in sorted(Path("rtl", row["unit"]).glob("*.v")):
            for index, line in enumerate(candidate.read_text().split("\n"), start=1):
                if line == row["old"]:
                    matches.append((str(candidate), index))
        if len(matches) == 1:
            row["file"], row["line"] = matches[0][0], str(matches[0][1])
            print(f"mutants_repoint: {row['id']} moved to {row['file']}:{row['line']}")
        else:
            gone.append(row["id"])
            print(f"mutants_repoint: {row['id']} has {len(matches)} matching lines, left as it is")

    TABLE.write_text("\n".join(["\t".join(header)] +
                               ["\t".join(row[field] for field in header) for row in rows]) + "\n")
    print(f"mutants_repoint: {len(rows)} rows, {len(gone)} without a unique line")
    return 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Move mutant rows whose line has moved to where the same text now stands"""

import argparse
import difflib
import subprocess
import sys
from pathlib import Path

TABLE = Path("dv/mutants/mutants.tsv")


def git_lines(commit, path):
    """Lines of one file at a commit, or None when it did not exist there"""
    result = subprocess.run(["git", "show", f"{commit}:{path}"], capture_output=True, text=True)
    return result.stdout.split("\n") if result.returncode == 0 else None


def table_commits():
    """Commits that changed the table, newest first"""
    try:
        result = subprocess.run(["git", "log", "--format=%H", "--", str(TABLE)],
                                capture_output=True, text=True)
    except OSError:
        return []
    return result.stdout.split() if result.returncode == 0 else []


def follow_diff(row, text, commits):
    """Carry the row's line through the diff from the last commit where it matched"""
    number = int(row["line"])
    for commit in commits:
        before = git_lines(commit, row["file"])
        if before is None or not 0 < number <= len(before) or before[number - 1] != row["old"]:
            continue
        matcher = difflib.SequenceMatcher(None, before, text, autojunk=False)
        for tag, start, end, new_start, _ in matcher.get_opcodes():
            if tag == "equal" and start < number <= end:
                return new_start + number - start
        return None
    return None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default=str(TABLE), help="mutant table to read")
    parser.add_argument("--output", help="table to write, default the one read")
    args = parser.parse_args()
    source = Path(args.table)
    lines = source.read_text().splitlines()
    header = lines[0].split("\t")
    rows = [dict(zip(header, line.split("\t"))) for line in lines[1:] if line.strip()]
    commits = table_commits()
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
            continue

        # Follow the file's own diff when the text stands at several lines. When every match
        # lies in one other file, the line moved there with its neighbours, so diff against it.
        target = row["file"]
        files = {name for name, _ in matches}
        if len(files) == 1 and target not in files:
            target = files.pop()
            text = Path(target).read_text().split("\n")
        moved = follow_diff(row, text, commits) if matches else None
        if moved is not None and (target, moved) in matches:
            row["file"], row["line"] = target, str(moved)
            print(f"mutants_repoint: {row['id']} moved to {row['file']}:{row['line']} "
                  f"(one of {len(matches)} equal lines, by the diff of its file)")
        else:
            gone.append(row["id"])
            print(f"mutants_repoint: {row['id']} has {len(matches)} matching lines, left as it is")

    Path(args.output or source).write_text("\n".join(["\t".join(header)] +
                               ["\t".join(row[field] for field in header) for row in rows]) + "\n")
    print(f"mutants_repoint: {len(rows)} rows, {len(gone)} without a unique line")
    return 0


if __name__ == "__main__":
    sys.exit(main())

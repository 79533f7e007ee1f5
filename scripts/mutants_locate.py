#!/usr/bin/env python3
"""Move each mutant row's line number to where its drawn text now stands.

A row whose text is found once in its file gets that line; a row whose text
is gone or found more than once is reported and left as it is.
"""
import sys

TABLE = "dv/mutants/mutants.tsv"


def main():
    rows = open(TABLE).read().split("\n")
    problems = 0
    moved = 0
    for index, row in enumerate(rows):
        if not row or row.startswith("#"):
            continue
        fields = row.split("\t")
        path, line, old = fields[2], int(fields[3]), fields[5]
        try:
            lines = open(path).read().split("\n")
        except OSError:
            print(f"{fields[0]}: {path} is missing")
            problems += 1
            continue
        if line <= len(lines) and lines[line - 1] == old:
            continue
        found = [n + 1 for n, text in enumerate(lines) if text == old]
        if len(found) != 1:
            print(f"{fields[0]}: drawn text found {len(found)} times in {path}")
            problems += 1
            continue
        print(f"{fields[0]}: {path} line {line} -> {found[0]}")
        fields[3] = str(found[0])
        rows[index] = "\t".join(fields)
        moved += 1
    open(TABLE, "w").write("\n".join(rows))
    print(f"{moved} rows moved, {problems} rows not found")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())

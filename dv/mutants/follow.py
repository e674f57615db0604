#!/usr/bin/env python3
# ============================================================================
# follow.py : move mutant rows to where their lines now stand
# ============================================================================
"""Usage: dv/mutants/follow.py [--check]

For every row of dv/mutants/mutants.tsv whose line number no longer reads as
the row's old text, finds the same text in the same file and takes the
nearest occurrence as the row's new line. A row whose text is gone from its
file is reported and left as it is, since a row leaves the table only by
hand. With --check nothing is written and the exit status is 1 if any row
is out of place.
"""

import sys

TABLE = "dv/mutants/mutants.tsv"


def main():
    check = "--check" in sys.argv[1:]
    with open(TABLE, encoding="utf-8") as handle:
        rows = handle.read().split("\n")

    moved = gone = 0
    for index, row in enumerate(rows):
        fields = row.split("\t")
        if len(fields) != 7 or not fields[0].startswith("m"):
            continue
        ident, _, path, line, old = fields[:5]
        try:
            with open(path, encoding="utf-8") as source:
                lines = [text.strip() for text in source.read().split("\n")]
        except OSError:
            print(f"{ident}: {path} is missing")
            gone += 1
            continue
        number = int(line)
        if 0 < number <= len(lines) and lines[number - 1] == old:
            continue
        found = [n + 1 for n, text in enumerate(lines) if text == old]
        if not found:
            print(f"{ident}: old text is gone from {path}")
            gone += 1
            continue
        nearest = min(found, key=lambda n: abs(n - number))
        print(f"{ident}: {path} line {number} -> {nearest}")
        fields[3] = str(nearest)
        rows[index] = "\t".join(fields)
        moved += 1

    if not check:
        with open(TABLE, "w", encoding="utf-8") as handle:
            handle.write("\n".join(rows))
    print(f"{moved} moved, {gone} gone")
    return 1 if check and (moved or gone) else 0


if __name__ == "__main__":
    sys.exit(main())

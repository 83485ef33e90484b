#!/usr/bin/env python3
"""Write the mutated copy of one table row's RTL file."""
import os
import sys

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))
from run import load, mutate_lines  # noqa: E402


def main():
    if len(sys.argv) != 3:
        print("usage: mutate.py ID OUTDIR")
        return 1
    ident, outdir = sys.argv[1], sys.argv[2]
    rows = [row for row in load("dv/mutants/table.tsv") if row["id"] == ident]
    if len(rows) != 1:
        print(f"FAIL {ident}: not in the table")
        return 1
    row = rows[0]
    with open(row["file"]) as handle:
        lines = handle.read().split("\n")

    index = mutate_lines(lines, row)
    if index is None:
        print(f"FAIL {ident}: line gone from {row['file']}")
        return 1

    os.makedirs(outdir, exist_ok=True)
    target = os.path.join(outdir, os.path.basename(row["file"]))
    with open(target, "w") as handle:
        handle.write("\n".join(lines))
    print(f"{ident}: {row['file']}:{index + 1} mutated into {target}")
    return 0


if __name__ == "__main__":
    sys.exit(main())

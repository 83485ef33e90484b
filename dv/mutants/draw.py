#!/usr/bin/env python3
"""Draw the mutant lines once with shuf and write the mutant table, or add rows to it."""
import argparse
import fnmatch
import glob
import os
import re
import subprocess

UNITS = ["fe", "cdc", "ted", "rsm", "meq", "mup", "foe", "cpr", "frm", "dmp", "ctl"]

# fixed operator list, tried in order on the drawn line
OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("lt-to-le", r"(?<=[\w\)\]]) < (?=[\w\(])", " <= "),
    ("gt-to-ge", r"(?<=[\w\)\]]) > (?=[\w\(])", " >= "),
    ("ge-to-gt", r"(?<=[\w\)\]]) >= (?=[\w\(])", " > "),
    ("add-to-sub", r"(?<=[\w\)\]]) \+ (?=[\w\(\{])", " - "),
    ("sub-to-add", r"(?<=[\w\)\]]) - (?=[\w\(\{])", " + "),
    ("drop-not", r"!(?=[\w\(])", ""),
    ("drop-invert", r"~(?=[\w\(\{])", ""),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("bitand-to-bitor", r"(?<=[\w\)\]]) & (?=[\w\(~])", " | "),
    ("bitor-to-bitand", r"(?<=[\w\)\]]) \| (?=[\w\(~])", " & "),
    ("ashr-to-shr", r">>>", ">>"),
]

SKIP = re.compile(r"^\s*(//|/\*|\*|`|module\b|endmodule\b|input\b|output\b|wire\b|reg\b|"
                  r"localparam\b|parameter\b|genvar\b|integer\b|end\b|begin\b|else\b|"
                  r"endcase\b|endgenerate\b|generate\b|default\b|\)|\.)")
CONTROL = re.compile(r"state|valid|_cnt|count|sync|lock|erase|suspect|timeout|"
                     r"\bif\b|==|!=|rst|restart|swap|enable|pslverr|pready|irq|bank|beat")


# A wire declared with its assignment is logic, but its width may hold an
# operator too, so such a line is drawn only with --wires and mutated right of
# its first " = ".
WIRE_ASSIGN = re.compile(r"^\s*wire\b[^=]*? = ")


def candidates(unit, wires=False):
    lines = []
    for path in sorted(glob.glob(f"rtl/dvk_{unit}.v") + glob.glob(f"rtl/dvk_{unit}_*.v")):
        with open(path) as handle:
            for number, text in enumerate(handle, 1):
                text = text.rstrip("\n")
                if not text.strip():
                    continue
                if SKIP.match(text) and not (wires and WIRE_ASSIGN.match(text)):
                    continue
                body = text[WIRE_ASSIGN.match(text).end():] if WIRE_ASSIGN.match(text) else text
                if not any(re.search(pattern, body) for _, pattern, _ in OPERATORS):
                    continue
                control = unit == "ctl" or bool(CONTROL.search(text))
                lines.append((path, number, text, control))
    return lines


def shuffled(items, seed):
    keys = "\n".join(str(index) for index in range(len(items)))
    source = f"/tmp/dvk_mutant_seed_{seed}"
    with open(source, "wb") as handle:
        handle.write((str(seed) * 4096).encode())
    out = subprocess.run(["shuf", f"--random-source={source}"], input=keys,
                         capture_output=True, text=True, check=True).stdout.split()
    os.remove(source)
    return [items[int(index)] for index in out]


def mutate(text):
    head = WIRE_ASSIGN.match(text)
    start = head.end() if head else 0
    for name, pattern, replacement in OPERATORS:
        if re.search(pattern, text[start:]):
            return name, text[:start] + re.sub(pattern, replacement, text[start:], count=1)
    return None, None


def add_row(args, tests, pools):
    """Later draws only add rows. The first line of the unit's shuffled pool that no row holds
    yet, of the kind asked for, gets the next id. --files and --match narrow the pool to a
    path that no row covers, keeping the pool's order."""
    unit, kind = args.add.split(":")
    with open(args.out) as handle:
        text = handle.read()
    rows = [line.split("\t") for line in text.splitlines() if line.startswith("M")]
    with open(os.path.join(os.path.dirname(args.out), "retired.tsv")) as handle:
        retired = [line.split("\t") for line in handle.read().splitlines() if line.startswith("M")]
    taken = {(row[2], row[6]) for row in rows + retired}
    for path, number, line, control in pools[unit][kind == "control"]:
        if (path, line.strip()) in taken:
            continue
        if args.files and not fnmatch.fnmatch(path, args.files):
            continue
        if args.match and not re.search(args.match, line):
            continue
        operator, new_text = mutate(line)
        index = max(int(row[0][1:]) for row in rows + retired) + 1
        fields = [f"M{index:02d}", unit, path, str(number), kind, operator, line.strip(), new_text.strip(),
                  tests.get(unit, "none")]
        with open(args.out, "a") as handle:
            handle.write("\t".join(fields) + "\n")
        print("added " + " ".join(fields))
        return 0
    print(f"no {kind} line of {unit} left to draw")
    return 1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", type=int, default=20261220)
    parser.add_argument("--tests", default="dv/mutants/unit_tests.txt")
    parser.add_argument("--out", default="dv/mutants/table.tsv")
    parser.add_argument("--add", default="", help="unit:kind (control or data), one row added to the table")
    parser.add_argument("--files", default="", help="with --add, only files matching this pattern")
    parser.add_argument("--match", default="", help="with --add, only lines matching this expression")
    parser.add_argument("--wires", action="store_true", help="with --add, wires declared with their assignment too")
    args = parser.parse_args()

    tests = {}
    with open(args.tests) as handle:
        for line in handle:
            if line.strip() and not line.startswith("#"):
                unit, test = line.split()
                tests[unit] = test

    pools = {unit: {True: [], False: []} for unit in UNITS}
    for unit in UNITS:
        for entry in candidates(unit, args.wires and bool(args.add)):
            pools[unit][entry[3]].append(entry)
    for unit in UNITS:
        for kind in (True, False):
            pools[unit][kind] = shuffled(pools[unit][kind], args.seed + UNITS.index(unit))

    if args.add:
        return add_row(args, tests, pools)

    rows = []
    wanted = {True: args.count // 2, False: args.count - args.count // 2}
    turn = 0
    while any(wanted.values()) and any(pools[u][k] for u in UNITS for k in (True, False)):
        unit = UNITS[turn % len(UNITS)]
        kind = turn // len(UNITS) % 2 == 0
        if not wanted[kind]:
            kind = not kind
        turn += 1
        if not pools[unit][kind]:
            continue
        path, number, text, control = pools[unit][kind].pop(0)
        operator, new_text = mutate(text)
        rows.append((unit, path, number, "control" if control else "data", operator,
                     text.strip(), new_text.strip(), tests.get(unit, "none")))
        wanted[kind] -= 1

    with open(args.out, "w") as handle:
        handle.write("# Deliberate test bugs. Each row is applied to a copy of the RTL, never to\n")
        handle.write("# the product, and run against the named test. Drawn once by draw.py.\n")
        handle.write("id\tunit\tfile\tline\tkind\toperator\told\tnew\ttest\n")
        for index, row in enumerate(rows, 1):
            handle.write("\t".join([f"M{index:02d}"] + [str(field) for field in row]) + "\n")
    print(f"{len(rows)} rows written to {args.out}")


if __name__ == "__main__":
    raise SystemExit(main())

#!/usr/bin/env python3
"""Merge the coverage files of the last test run and check them against the targets."""
import argparse
import glob
import os
import re
import subprocess
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
COVER_SOURCES = ["dv/sva/*.sv", "dv/unit/gearbox/dvk_rsm_gearbox_sva.sv"]
COVER_LABEL = re.compile(r"^\s*(c_\w+)\s*:\s*cover\s+property\b", re.M)
SUMMARY = re.compile(r"^\s*(line|branch|user)\s*:\s*([\d.]+)%\s*\(\s*(\d+)\s*/\s*(\d+)\s*\)")


def known_issues(path):
    """Waivers by name: the regular expression for the miss's line and the reason."""
    names = {}
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            if line and not line.startswith("#"):
                name, check, reason = (line.split(None, 2) + ["", ""])[:3]
                names[name] = (re.compile(check), reason)
    return names


def exclusions(path):
    """Excluded line ranges: file, first line, last line and the reason."""
    rules = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            fields = line.split(None, 2)
            if len(fields) < 3 or not re.fullmatch(r"\d+(-\d+)?", fields[1]):
                raise SystemExit(f"{path}:{number}: expected file, line range and reason")
            first, _, last = fields[1].partition("-")
            rules.append((fields[0], int(first), int(last or first), fields[2]))
    return rules


def source_path(name):
    path = os.path.relpath(name, ROOT) if os.path.isabs(name) else os.path.normpath(name)
    # copies of the tree keep their own prefix in front of rtl/ and dv/
    for top in ("rtl/", "dv/"):
        at = path.find("/" + top)
        if at >= 0:
            path = path[at + 1:]
    return path


def normalize(path, out, rules, dropped):
    """Drop the instance path and page from each point, so that a source line's
    points merge across testbenches, builds and generate instances. Line and
    branch points outside rtl/ and excluded lines are left out."""
    kept = []
    with open(path, encoding="latin-1") as handle:
        lines = handle.read().splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage"):
        raise SystemExit(f"{path}: not a Verilator coverage file")
    for line in lines[1:]:
        match = re.fullmatch(r"C '(.*)' (\d+)", line)
        if not match:
            raise SystemExit(f"{path}: unparsed line {line[:80]!r}")
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            key, _, value = item.partition("\x02")
            fields[key] = value
        kind = fields.get("t")
        fields["f"] = source_path(fields.get("f", ""))
        if kind in ("line", "branch"):
            if not fields["f"].startswith("rtl/"):
                continue
            first = int(fields.get("l", "0"))
            rule = next((r for r in rules if r[0] == fields["f"] and r[1] <= first <= r[2]), None)
            if rule is not None:
                dropped.add((fields["f"], first, fields.get("o", ""), rule[3]))
                continue
        elif kind != "user":
            continue
        fields.pop("h", None)
        fields.pop("page", None)
        key = "".join(f"\x01{k}\x02{v}" for k, v in sorted(fields.items()))
        kept.append(f"C '{key}' {match.group(2)}")
    with open(out, "w", encoding="latin-1") as handle:
        handle.write("# SystemC::Coverage-3\n" + "\n".join(kept) + "\n")


def cover_labels():
    labels = {}
    for pattern in COVER_SOURCES:
        for path in sorted(glob.glob(os.path.join(ROOT, pattern))):
            with open(path) as handle:
                text = handle.read()
            for match in COVER_LABEL.finditer(text):
                labels[match.group(1)] = (os.path.relpath(path, ROOT), text.count("\n", 0, match.start()) + 1)
    return labels


def points(merged):
    """Each point of the merged file as its fields and its count."""
    with open(merged, encoding="latin-1") as handle:
        for line in handle:
            match = re.fullmatch(r"C '(.*)' (\d+)\n?", line)
            if match:
                fields = dict(item.partition("\x02")[::2] for item in match.group(1).split("\x01")[1:])
                yield fields, int(match.group(2))


def user_counts(merged):
    counts = {}
    for fields, count in points(merged):
        if fields.get("t") == "user":
            label = fields.get("o", "")
            counts[label] = counts.get(label, 0) + count
    return counts


def line_points(merged):
    """Line points of each rtl/ file: total, hit, and the lines of every point not hit."""
    files = {}
    for fields, count in points(merged):
        if fields.get("t") != "line":
            continue
        entry = files.setdefault(fields.get("f", ""), [0, 0, []])
        entry[0] += 1
        if count:
            entry[1] += 1
        else:
            entry[2].append(fields.get("S") or fields.get("l", "?"))
    return files


def print_unhit(merged):
    files = line_points(merged)
    print("line points of rtl/ by file: not hit, total, and the lines of each point not hit")
    for name in sorted(files, key=lambda n: files[n][1] - files[n][0]):
        total, hit, missed = files[name]
        if missed:
            missed.sort(key=lambda lines: int(re.match(r"\d*", lines).group() or 0))
            print(f"  {name:28s} {total - hit:4d} of {total:4d}  " + " ".join(missed))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", required=True, help="folder of the runs' coverage files")
    parser.add_argument("--out", required=True)
    parser.add_argument("--exclusions", default=os.path.join(ROOT, "dv/cov/exclusions.txt"))
    parser.add_argument("--known", default=os.path.join(ROOT, "dv/known_issues.txt"))
    parser.add_argument("--line-target", type=float, default=90.0)
    parser.add_argument("--branch-target", type=float, default=90.0)
    parser.add_argument("--unhit", action="store_true", help="list the line points not hit, by file")
    args = parser.parse_args()

    runs = sorted(glob.glob(os.path.join(args.dir, "*.dat")))
    if not runs:
        print(f"FAIL coverage: no coverage files in {args.dir}; run make test first")
        return 1
    rules = exclusions(args.exclusions)
    norm_dir = os.path.join(args.out, "runs")
    os.makedirs(norm_dir, exist_ok=True)
    for old in glob.glob(os.path.join(norm_dir, "*.dat")):
        os.remove(old)
    dropped = set()
    for path in runs:
        normalize(path, os.path.join(norm_dir, os.path.basename(path)), rules, dropped)

    merged = os.path.join(args.out, "merged.dat")
    tool = "verilator_coverage"
    subprocess.run([tool, "--write", merged] + sorted(glob.glob(os.path.join(norm_dir, "*.dat"))), check=True)
    report = subprocess.run([tool, "--report", "summary", merged], capture_output=True, text=True, check=True)
    subprocess.run([tool, "--annotate", os.path.join(args.out, "annotate"), "--annotate-points", merged],
                   stdout=subprocess.DEVNULL, check=True)
    figures = {}
    for line in report.stdout.splitlines():
        match = SUMMARY.match(line)
        if match:
            figures[match.group(1)] = (float(match.group(2)), int(match.group(3)), int(match.group(4)))
    for kind in ("line", "branch"):
        if kind not in figures or figures[kind][2] == 0:
            print(f"FAIL coverage: no {kind} figure in the verilator_coverage summary")
            print(report.stdout)
            return 1

    labels = cover_labels()
    counts = user_counts(merged)
    unknown = sorted(set(counts) - set(labels))
    if unknown:
        print("FAIL coverage: cover points in the data but not in the checkers: " + " ".join(unknown))
        return 1
    missed = [label for label in sorted(labels) if counts.get(label, 0) == 0]

    print(f"coverage of {len(runs)} runs, merged in {merged}, annotated in {args.out}/annotate")
    print(f"{len(dropped)} excluded points, reasons in {os.path.relpath(args.exclusions, ROOT)}")
    line_pct, line_hit, line_all = figures["line"]
    branch_pct, branch_hit, branch_all = figures["branch"]
    print(f"rtl/ lines    {line_pct:5.1f} % ({line_hit}/{line_all}), target {args.line_target:.0f} %")
    print(f"rtl/ branches {branch_pct:5.1f} % ({branch_hit}/{branch_all}), target {args.branch_target:.0f} %")
    print(f"cover points  {len(labels) - len(missed)} hit of {len(labels)}")
    for label in sorted(labels):
        state = "hit" if counts.get(label, 0) else "NOT HIT"
        print(f"  {label:36s} {state:8s} {counts.get(label, 0):10d}  {labels[label][0]}:{labels[label][1]}")
    if args.unhit:
        print_unhit(merged)

    # Each miss fails the target unless dv/known_issues.txt lists it, as make test does with failing tests.
    listed = known_issues(args.known)
    checks = [
        ("coverage_lines", line_hit * 100.0 >= args.line_target * line_all,
         f"lines {line_pct:.1f} % against {args.line_target:.0f} %"),
        ("coverage_branches", branch_hit * 100.0 >= args.branch_target * branch_all,
         f"branches {branch_pct:.1f} % against {args.branch_target:.0f} %"),
        ("coverage_points", not missed, f"{len(missed)} cover points not hit: {' '.join(missed)}"),
    ]
    failed = []
    for name, ok, what in checks:
        if ok:
            print(f"{name:18s} pass")
        elif name in listed and listed[name][0].search(what):
            print(f"{name:18s} FAIL (known issue: {listed[name][1]})  {what}")
        else:
            print(f"{name:18s} FAIL  {what}")
            failed.append(name)
    if failed:
        print("FAIL coverage: " + " ".join(failed))
        return 1
    print("coverage done, misses listed as known issues: "
          + (" ".join(name for name, ok, _ in checks if not ok) or "none"))
    return 0


if __name__ == "__main__":
    sys.exit(main())

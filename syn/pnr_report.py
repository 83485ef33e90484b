#!/usr/bin/env python3
"""Layout results table of make pnr runs, one row per run folder."""

import argparse
import glob
import os
import re
import sys

SUMMARY_LINES = {
    "cells": re.compile(r"^cells (\d+)$"),
    "area": re.compile(r"^area ([0-9.]+) um2$"),
    "routed": re.compile(r"^nets routed (\d+)$"),
    "unrouted": re.compile(r"^nets unrouted (\d+)$"),
}
SLACK_LINE = re.compile(r"^(WC|BC) (setup|hold) slack (-?[0-9.]+) ps depth (\d+) from (\S+) to (\S+)$")
DRC_LINE = re.compile(r"Number of violations = (\d+)")


class ReportError(Exception):
    pass


def base_dir(run, kind):
    found = glob.glob(os.path.join(run, kind, "asap7", "*", "base"))
    if len(found) != 1:
        raise ReportError(f"{run}: expected one {kind} folder, found {len(found)}")
    return found[0]


def read_summary(path):
    if not os.path.isfile(path):
        raise ReportError(f"missing {path}")
    values = {}
    with open(path) as handle:
        lines = handle.read().splitlines()
    for line in lines:
        if line.startswith(("design ", "parameters ", "clock period ")):
            continue
        if line == "" or line.startswith(("Startpoint", "=")):
            break
        for key, pattern in SUMMARY_LINES.items():
            match = pattern.match(line)
            if match:
                values[key] = match.group(1)
                break
        else:
            match = SLACK_LINE.match(line)
            if not match:
                raise ReportError(f"{path}: unparsed line: {line}")
            corner, check, slack, depth, start, end = match.groups()
            values[f"{corner} {check}"] = (float(slack), int(depth), start, end)
    wanted = list(SUMMARY_LINES) + ["WC setup", "WC hold", "BC setup", "BC hold"]
    missing = [key for key in wanted if key not in values]
    if missing:
        raise ReportError(f"{path}: no {', '.join(missing)}")
    return values


def read_drc(log):
    if not os.path.isfile(log):
        raise ReportError(f"missing {log}")
    with open(log) as handle:
        counts = DRC_LINE.findall(handle.read())
    if not counts:
        raise ReportError(f"{log}: no violation count")
    return int(counts[-1])


def row(run):
    reports = base_dir(run, "reports")
    logs = base_dir(run, "logs")
    values = read_summary(os.path.join(reports, "pnr_summary.rpt"))
    drc = read_drc(os.path.join(logs, "5_2_route.log"))
    slacks = [values[key][0] for key in ("WC setup", "WC hold", "BC setup", "BC hold")]
    passed = drc == 0 and int(values["unrouted"]) == 0 and min(slacks) >= 0
    return [
        f"`{os.path.basename(os.path.normpath(run))}`",
        f"{int(values['cells']):,}",
        f"{float(values['area']):,.1f}",
        *[f"{slack:+.1f}" for slack in slacks],
        str(drc),
        f"{int(values['routed']):,}",
        values["unrouted"],
        "pass" if passed else "fails",
    ]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("runs", nargs="+", help="run folders, $(BUILD)/syn/<name>_p<SPC>_n<NFFT>")
    args = parser.parse_args()

    header = [
        "Run",
        "Cells",
        "Area (um2)",
        "WC setup (ps)",
        "WC hold (ps)",
        "BC setup (ps)",
        "BC hold (ps)",
        "Router DRC",
        "Routed nets",
        "Unrouted nets",
        "Result",
    ]
    rows = []
    errors = []
    for run in args.runs:
        try:
            rows.append(row(run))
        except ReportError as error:
            errors.append(str(error))

    print("| " + " | ".join(header) + " |")
    print("|" + "---|" * len(header))
    for cells in rows:
        print("| " + " | ".join(cells) + " |")
    for error in errors:
        print(f"error: {error}", file=sys.stderr)
    if errors:
        sys.exit(1)
    if any(cells[-1] != "pass" for cells in rows):
        sys.exit(2)


if __name__ == "__main__":
    main()

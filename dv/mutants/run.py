#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the tree and run its test."""
import argparse
import concurrent.futures
import os
import re
import shutil
import signal
import subprocess
import sys
import time

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))
from run_tests import classify, failure_lines, known_issues  # noqa: E402

# a simulation that ran and failed prints one of these; a compile error does not
SIM_FAIL = re.compile(r"\bFAIL\b|Assertion failed|(?i:watchdog)|MISMATCH|\b[1-9][0-9]* mismatch|mismatches [1-9]")
# a build error: Verilator's or the compiler's, or make stopping on a target that is not a test
BUILD_ERROR = re.compile(r"%Error: Exiting due to|: (fatal )?error:|^make(\[\d+\])?: \*\*\* \[(?![^\]]*: (test|case)-)")

# Each row's test runs at its smallest size. A size left out here still runs in `make test`.
SMALL = {
    "ted": {"TED_SIZES": "32"},
    "cpr": {"CPR_PHASES": "32"},
    "cpr_restart": {"CPR_PHASES": "32"},
    "cpr_pilot": {"CPR_PHASES": "32"},
    "dmp": {"DMP_QAM64": "1", "DMP_SIZES": "8"},
    "ctl_unit": {"CTL_UNIT_BUILDS": "full"},
    "cdc_os": {"CDC_OS_SIZES": "32"},
    "cdc_fft": {"CDC_FFT_SIZES": "32"},
    "fe": {"FE_LANES": "0 9"},
}


def load(path):
    rows = []
    with open(path) as handle:
        header = None
        for line in handle:
            if line.startswith("#") or not line.strip():
                continue
            fields = line.rstrip("\n").split("\t")
            if header is None:
                header = fields
                continue
            rows.append(dict(zip(header, fields)))
    return rows


def mutate_lines(lines, row):
    """Apply the row to the file's lines in place; return the line index, or None if gone."""
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # the line may have moved since the draw, so take the nearest match
        matches = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
        if not matches:
            return None
        index = min(matches, key=lambda number: abs(number - index))
    lines[index] = lines[index].replace(row["old"], row["new"])
    return index


def run_one(row, files, build, timeout, driver, waivers):
    """Run one row in its own copy, then delete the copy's sources and build and keep its log."""
    copy = os.path.join(build, "mutants", row["id"])
    try:
        return run_in_copy(row, files, copy, timeout, driver, waivers)
    finally:
        # a top-level build is several hundred megabytes, and a row's outcome needs only the log
        for entry in os.listdir(copy) if os.path.isdir(copy) else []:
            if entry != "mutant.log":
                target = os.path.join(copy, entry)
                if os.path.isdir(target):
                    shutil.rmtree(target, ignore_errors=True)
                else:
                    os.remove(target)


def copy_tree(files, copy):
    shutil.rmtree(copy, ignore_errors=True)
    for name in files:
        # a file that another change removed since the list was taken is left out
        if not os.path.isfile(name):
            continue
        target = os.path.join(copy, name)
        os.makedirs(os.path.dirname(target), exist_ok=True)
        shutil.copy2(name, target)
    # newer than the model's sources in the copy, so make finds it up to date
    shutil.copytree(os.path.join(os.environ.get("BUILD", "build"), "model"), os.path.join(copy, "build", "model"))


def run_test(test, copy, timeout, driver):
    """Run one test in a copy at its smallest size: the exit code (None on a time-out) and the output."""
    env = dict(os.environ, BUILD="build", DVK_UNIT=driver, COVERAGE="0", **SMALL.get(test, {}))
    log = os.path.join(copy, f"run_{test}.log")
    with open(log, "w") as handle:
        # own process group, so that a time-out stops the simulations too
        process = subprocess.Popen(["make", "-s", f"test-{test}"], cwd=copy, env=env, stdout=handle,
                                   stderr=subprocess.STDOUT, start_new_session=True)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            code = None
    with open(log, errors="replace") as handle:
        return code, handle.read()


def judge(code, text, waivers):
    """killed, passed or the reason a failed run is no kill."""
    if code is None:
        return "wall-clock time-out (not a kill)"
    if code == 0 and "\nPASS" in "\n" + text:
        return "passed"
    if any(BUILD_ERROR.search(line) for line in text.splitlines()):
        return "build error (not a kill)"
    waived, other = failure_lines(text, waivers)
    if any(SIM_FAIL.search(line) for line in other):
        return "killed"
    if waived:
        return "failed only on its waived check (not a kill)"
    return "no simulation result (not a kill)"


def run_in_copy(row, files, copy, timeout, driver, waivers):
    copy_tree(files, copy)
    path = os.path.join(copy, row["file"])
    with open(path) as handle:
        lines = handle.read().split("\n")
    if mutate_lines(lines, row) is None:
        return row, "line gone", ""
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    # the reference model is the same for every row, so the copy uses the one built up front
    # lint the mutated module with what it instantiates, not the whole chip
    module = os.path.splitext(os.path.basename(row["file"]))[0]
    lint = subprocess.run(["verilator", "--lint-only", "-Wno-fatal", "-Irtl", "-y", "rtl", row["file"],
                           "--top-module", module], cwd=copy, capture_output=True, text=True)
    if lint.returncode != 0:
        return row, "does not build (not a kill)", lint.stderr
    # a row may name several tests, run in turn until one kills it
    log = ""
    for test in row["test"].split(","):
        code, text = run_test(test, copy, timeout, driver)
        log += f"== {test}\n" + text
        with open(os.path.join(copy, "mutant.log"), "w") as handle:
            handle.write(log)
        verdict = judge(code, text, waivers.get(test, []))
        if verdict == "passed":
            continue
        if verdict == "killed":
            return row, f"killed by {test}", log
        return row, f"{verdict.replace(' (', f' in {test} (', 1)}", log
    return row, "survived", log


def run_baseline(tests, files, build, timeout, driver, waivers, jobs):
    """Each kill test once on an unmutated copy. Returns the tests whose run fails."""
    copy = os.path.join(build, "mutants", "baseline")
    copy_tree(files, copy)

    def one(test):
        code, text = run_test(test, copy, timeout, driver)
        with open(os.path.join(build, "mutants", f"baseline_{test}.log"), "w") as handle:
            handle.write(text)
        outcome, reason = classify(code, text, waivers.get(test, []))
        if code is None:
            outcome, reason = "fail", "wall-clock time-out"
        return test, outcome, reason, text

    failed = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        for test, outcome, reason, text in pool.map(one, tests):
            state = {"pass": "passes", "known": "fails only on its waived check"}.get(outcome, "FAILS")
            print(f"baseline {test:16s} {state}" + (f" ({reason})" if reason else ""))
            if outcome == "fail":
                failed.append(test)
                for line in text.splitlines()[-15:]:
                    print("    " + line)
            sys.stdout.flush()
    shutil.rmtree(copy, ignore_errors=True)
    return failed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/table.tsv")
    parser.add_argument("--units", default="dv/mutants/ci_units.txt")
    parser.add_argument("--waived", default="dv/mutants/waived.txt")
    parser.add_argument("--equivalent", default="dv/mutants/equivalent.txt")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--test", default="", help="run the rows against this test instead")
    parser.add_argument("--ids", default="", help="comma-separated rows to run, all selected units by default")
    parser.add_argument("--baseline-only", action="store_true", help="run the kill tests unmutated and stop")
    args = parser.parse_args()

    with open(args.units) as handle:
        units = {line.split()[0] for line in handle if line.strip() and not line.startswith("#")}
    table = load(args.table)
    rows = [row for row in table if row["unit"] in units]
    if args.ids:
        wanted = set(args.ids.split(","))
        rows = [row for row in table if row["id"] in wanted]
    if args.test:
        rows = [dict(row, test=args.test) for row in rows]
    if not rows:
        print("no mutant rows selected")
        return 1
    def reasons(path):
        found = {}
        if os.path.exists(path):
            with open(path) as handle:
                for line in handle:
                    if line.strip() and not line.startswith("#"):
                        name, _, reason = line.strip().partition(" ")
                        found[name] = reason
        return found

    waived = reasons(args.waived)
    if len(waived) > 2:
        print("more than two waived mutants")
        return 1
    # a mutant proved equivalent to the design cannot be killed by any test
    waived.update(reasons(args.equivalent))
    build = os.environ.get("BUILD", "build")
    # the reference model does not change with a row, so every copy starts from this build of it
    os.makedirs(build, exist_ok=True)
    made = subprocess.run(["flock", f"{build}/.lock_model", "make", "-s", "-f", "model/model.mk", f"BUILD={build}",
                           f"{build}/model/dvk_unit", f"{build}/model/dvk_model"])
    if made.returncode != 0:
        print("FAIL mutants: the reference model does not build")
        return 1
    driver = os.path.abspath(os.path.join(build, "model", "dvk_unit"))
    # tracked files and new ones not yet committed, outside the build folders
    listed = subprocess.run(["git", "ls-files", "--cached", "--others", "--exclude-standard"],
                            capture_output=True, text=True, check=True).stdout.split()
    files = [name for name in listed if os.path.isfile(name) and not name.startswith("build")]
    known = known_issues("dv/known_issues.txt")

    # A kill test that fails on the clean tree cannot tell a kill, so every one runs unmutated first.
    tests = list(dict.fromkeys(test for row in rows for test in row["test"].split(",")))
    start = time.time()
    broken = run_baseline(tests, files, build, args.timeout, driver, known, args.jobs)
    print(f"baseline: {len(tests)} tests in {time.time() - start:.0f} s")
    if broken:
        print("FAIL mutants: the unmutated tree fails " + " ".join(broken) + ", so no row can be judged")
        return 1
    if args.baseline_only:
        return 0

    survivors = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, outcome, _ in pool.map(lambda r: run_one(r, files, build, args.timeout, driver, known), rows):
            print(f"{row['id']} {row['unit']:4s} {row['file']}:{row['line']} {row['test']:12s} {outcome}")
            sys.stdout.flush()
            if not outcome.startswith("killed"):
                if row["id"] in waived:
                    print(f"    not counted: {waived[row['id']]}")
                else:
                    survivors.append(row["id"])
    print(f"mutants: {len(rows) - len(survivors)} killed, proved equivalent or waived of {len(rows)}")
    if survivors:
        print("not killed: " + " ".join(survivors))
        return 1
    print("PASS mutants")
    return 0


if __name__ == "__main__":
    sys.exit(main())

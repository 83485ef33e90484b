#!/usr/bin/env python3
"""Run the unit and top-level tests named by the Makefile and summarize them."""
import argparse
import concurrent.futures
import os
import re
import signal
import subprocess
import sys
import time

# a failed check prints one line of its own
CHECK_LINE = re.compile(r"^FAIL \S+: ")
FAIL_WORD = re.compile(r"\bFAIL\b")
# A build error, a crash, a time-out or a mismatch is never waived.
NEVER_WAIVED = re.compile(r"%Error|%Fatal|Assertion failed|Traceback|Segmentation|core dumped|\bKilled\b|"
                          r"\bAborted\b|MISMATCH|\b[1-9][0-9]* mismatch|mismatches [1-9]|mismatching|"
                          r"TIMEOUT|(?i:watchdog)|: (fatal )?error:|\*\*\*")
# make's own line when a test or case recipe ends on its failed checks, or a make inside it does
RECIPE_EXIT = re.compile(r"^make(\[\d+\])?: \*\*\* \[[^\]]*: (test|case)-[\w.-]+\] Error [12]$")


def known_issues(path):
    """Waivers by test: the test, a regular expression without spaces for the failed check's line, the reason."""
    waivers = {}
    if not os.path.exists(path):
        return waivers
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            fields = line.split(None, 2)
            if len(fields) < 3:
                raise SystemExit(f"{path}:{number}: a waiver needs a test, a check and a reason")
            name, check, reason = fields
            waivers.setdefault(name, []).append((re.compile(check), reason))
    return waivers


def failure_lines(text, waivers):
    """The log's lines of waived checks, and its other failure lines."""
    waived, other = [], []
    for line in text.splitlines():
        line = line.strip()
        if RECIPE_EXIT.match(line):
            continue
        if NEVER_WAIVED.search(line):
            other.append(line)
        elif FAIL_WORD.search(line):
            if CHECK_LINE.match(line) and any(check.search(line) for check, _ in waivers):
                waived.append(line)
            else:
                other.append(line)
    return waived, other


def classify(code, text, waivers):
    """pass, known (only waived checks failed) or fail, with the reason for a listed test."""
    if code == 0 and "\nPASS" in "\n" + text:
        return "pass", ""
    if not waivers:
        return "fail", ""
    if code is None:
        return "fail", "wall-clock time-out, never waived"
    waived, other = failure_lines(text, waivers)
    if other:
        return "fail", "listed, but this is not a waived check: " + other[0]
    if not waived:
        return "fail", "listed, but no waived check failed"
    reasons = [reason for check, reason in waivers if any(check.search(line) for line in waived)]
    return "known", "; ".join(reasons)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--test", default="all")
    parser.add_argument("--timeout", type=int, default=None,
                        help="seconds per test: 3600 in the suite, 14400 for one test run by name")
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    args = parser.parse_args()

    listed = subprocess.run(["make", "-s", "test-list"], capture_output=True, text=True, check=True)
    tests = listed.stdout.split()
    if args.test != "all":
        if args.test not in tests:
            print(f"unknown test: {args.test}")
            return 2
        tests = [args.test]
    if args.timeout is None:
        args.timeout = 3600 if args.test == "all" else 14400
    if not tests:
        print("no tests defined")
        return 2

    build = os.environ.get("BUILD", "build")
    os.makedirs(os.path.join(build, "logs"), exist_ok=True)
    waived = known_issues("dv/known_issues.txt")

    # each simulation writes its coverage file here, and a whole run starts afresh
    coverage_dir = os.path.join(build, "cov")
    os.makedirs(coverage_dir, exist_ok=True)
    if args.test == "all":
        for name in os.listdir(coverage_dir):
            if name.endswith(".dat"):
                os.remove(os.path.join(coverage_dir, name))

    # shared model binaries are built once, before tests run side by side
    if os.path.exists("model/model.mk"):
        subprocess.run(["make", "-s", "-f", "model/model.mk", f"BUILD={build}", "model-build"], check=True)
    passed, failed, known = [], [], []

    # The slow tests go first, longest first, and the default top-level build starts beside them.
    # The other top-level tests follow the unit tests, the long ones first.
    order = subprocess.run(["make", "-s", "test-list-order"], capture_output=True, text=True,
                           check=True).stdout.split("\n")
    slow, top_first, top_last, top = (line.split() for line in order[:4])
    listed_at = {name: index for index, name in enumerate(tests)}

    def place(name):
        if name in slow:
            return 0, slow.index(name)
        if name in top_first:
            return 2, top_first.index(name)
        if name in top_last:
            return 4, top_last.index(name)
        return (3 if name in top else 1), listed_at[name]

    tests.sort(key=place)
    prebuild = None
    if len(tests) > 1:
        prebuild_log = os.path.join(build, "logs", "prebuild.log")
        prebuild = subprocess.Popen(["make", "-s", "test-prebuild"], stdout=open(prebuild_log, "w"),
                                    stderr=subprocess.STDOUT)

    def run(name):
        log_path = os.path.join(build, "logs", f"{name}.log")
        start = time.time()
        with open(log_path, "w") as log:
            # own process group, so that a time-out stops the simulations too
            process = subprocess.Popen(["make", "-s", f"test-{name}"], stdout=log, stderr=subprocess.STDOUT,
                                       start_new_session=True)
            try:
                code = process.wait(timeout=args.timeout)
            except subprocess.TimeoutExpired:
                os.killpg(process.pid, signal.SIGKILL)
                process.wait()
                code = None
                log.write("\nTIMEOUT (wall clock)\n")
        with open(log_path) as log:
            text = log.read()
        return name, code, text, time.time() - start, log_path

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for name, code, text, took, log_path in pool.map(run, tests):
            outcome, reason = classify(code, text, waived.get(name, []))
            if outcome == "pass":
                passed.append(name)
                state = "pass" + (" (listed in dv/known_issues.txt)" if name in waived else "")
            elif outcome == "known":
                known.append(name)
                state = "FAIL (known issue: " + reason + ")"
            else:
                failed.append(name)
                state = "FAIL" + (" (" + reason + ")" if reason else "")
            print(f"{name:28s} {state}  {took:6.1f} s  {log_path}")
            if outcome != "pass":
                for line in text.splitlines()[-15:]:
                    print("    " + line)
            sys.stdout.flush()

    if prebuild is not None and prebuild.wait() != 0:
        failed.append("prebuild")
        print(f"{'prebuild':28s} FAIL  {prebuild_log}")
    print(f"listed known issues that failed: {len(known)} {' '.join(known)}")
    print(f"{len(passed)} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

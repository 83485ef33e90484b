#!/usr/bin/env python3
"""Run the unit and top-level tests named by the Makefile and summarize them."""
import argparse
import concurrent.futures
import os
import subprocess
import sys
import time


def known_issues(path):
    names = {}
    if not os.path.exists(path):
        return names
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            name, _, reason = line.partition(" ")
            names[name] = reason.strip()
    return names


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

    # the slow tests go first, and the top-level builds start beside them
    slow = subprocess.run(["make", "-s", "test-list-slow"], capture_output=True, text=True,
                          check=True).stdout.split()
    tests.sort(key=lambda name: slow.index(name) if name in slow else len(slow))
    prebuild = None
    if len(tests) > 1:
        prebuild_log = os.path.join(build, "logs", "prebuild.log")
        prebuild = subprocess.Popen(["make", "-s", "test-prebuild"], stdout=open(prebuild_log, "w"),
                                    stderr=subprocess.STDOUT)

    def run(name):
        log_path = os.path.join(build, "logs", f"{name}.log")
        start = time.time()
        with open(log_path, "w") as log:
            try:
                result = subprocess.run(["make", "-s", f"test-{name}"], stdout=log,
                                        stderr=subprocess.STDOUT, timeout=args.timeout)
                code = result.returncode
            except subprocess.TimeoutExpired:
                code = -1
                log.write("\nTIMEOUT (wall clock)\n")
        with open(log_path) as log:
            text = log.read()
        return name, code, text, time.time() - start, log_path

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for name, code, text, took, log_path in pool.map(run, tests):
            ok = code == 0 and "\nPASS" in "\n" + text
            if ok:
                passed.append(name)
                state = "pass"
            elif name in waived:
                known.append(name)
                state = "FAIL (known issue: " + waived[name] + ")"
            else:
                failed.append(name)
                state = "FAIL"
            print(f"{name:28s} {state}  {took:6.1f} s  {log_path}")
            if not ok:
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

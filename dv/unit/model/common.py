"""Helpers shared by the reference model self-checks."""
import os
import subprocess
import sys

BUILD = os.environ.get("BUILD", "build")
SPC = int(os.environ.get("SPC", "8"))
UNIT = os.path.join(BUILD, "model", "dvk_unit")
OUT = os.path.join(BUILD, "model_test")


class Checker:
    def __init__(self, name):
        self.name = name
        self.failures = []

    def check(self, label, ok, detail):
        # one word per check, so that dv/known_issues.txt can name it
        label = "_".join(label.split())
        print(f"{'ok  ' if ok else 'FAIL'} {label}: {detail}")
        if not ok:
            self.failures.append(label)

    def finish(self):
        if self.failures:
            print(f"{self.name}: {len(self.failures)} checks failed: {' '.join(self.failures)}")
            return 1
        print(f"PASS {self.name}")
        return 0


def read_status(run):
    """The standalone model's status dump: LOS clear clock, LOCKED clock and the states in order of visit."""
    rows = []
    with open(os.path.join(run, "status.txt")) as handle:
        for line in handle:
            if not line.startswith("#"):
                rows.append([int(v) for v in line.split()])
    clear = next((r[0] for r in rows if r[2] == 0), None)
    locked = next((r[0] for r in rows if r[1] == 9), None)
    states = []
    for r in rows:
        if not states or states[-1] != r[1]:
            states.append(r[1])
    return clear, locked, states

def run_unit(unit, mod, lines, tag, use_float=False, extra=()):
    os.makedirs(OUT, exist_ok=True)
    stim = os.path.join(OUT, f"{tag}.stim")
    result = os.path.join(OUT, f"{tag}.out")
    with open(stim, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    command = [UNIT, unit, str(SPC), str(mod), stim, result] + (["float"] if use_float else []) + list(extra)
    subprocess.run(command, check=True)
    with open(result) as handle:
        return [line.split() for line in handle]


def main_guard(function):
    try:
        return function()
    except Exception as error:
        print(f"FAIL run: {type(error).__name__}: {error}")
        return 1


if __name__ == "__main__":
    sys.exit(0)

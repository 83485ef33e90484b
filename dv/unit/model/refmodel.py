"""Calls into the C++ reference model's unit driver for the unit testbenches."""
import os
import subprocess


def driver():
    path = os.environ.get("DVK_UNIT") or os.path.join(os.environ.get("BUILD", "build"), "model", "dvk_unit")
    if not os.path.isfile(path):
        raise SystemExit(f"FAIL: reference model driver {path} is missing (make -f model/model.mk model-build)")
    return path


def run(unit, spc, mod, lines, options=(), work=None, header=0):
    """Step the unit once per stimulus line after the first header lines; returns the fields of every clock."""
    work = work or os.environ.get("BUILD", "build")
    os.makedirs(work, exist_ok=True)
    stim = os.path.join(work, f"{unit}_model_in.txt")
    out = os.path.join(work, f"{unit}_model_out.txt")
    with open(stim, "w") as handle:
        for line in lines:
            handle.write(line + "\n")
    result = subprocess.run([driver(), unit, str(spc), str(mod), stim, out, *options], capture_output=True, text=True)
    if result.returncode != 0:
        raise SystemExit(f"FAIL: reference model {unit} stopped: {result.stderr.strip()}")
    with open(out) as handle:
        rows = [line.split() for line in handle]
    if len(rows) != len(lines) - header:
        raise SystemExit(f"FAIL: reference model {unit} gave {len(rows)} lines for {len(lines) - header} clocks")
    return rows


class Coprocess:
    """The unit stepped one clock at a time, for stimuli that follow the unit's own outputs."""

    def __init__(self, unit, spc, mod, options=()):
        self.unit = unit
        self.proc = subprocess.Popen([driver(), unit, str(spc), str(mod), "-", "-", *options], stdin=subprocess.PIPE,
                                     stdout=subprocess.PIPE, text=True, bufsize=1)

    def step(self, line):
        self.proc.stdin.write(line + "\n")
        self.proc.stdin.flush()
        reply = self.proc.stdout.readline()
        if not reply:
            raise SystemExit(f"FAIL: reference model {self.unit} stopped")
        return reply.split()

    def close(self):
        self.proc.stdin.close()
        self.proc.wait()

"""Helpers shared by the reference model self-checks."""
import collections
import json
import os
import subprocess
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "top"))
from acq_check import confident_limit, read_model_dump, read_truth, score  # noqa: E402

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


LlrDump = collections.namedtuple("LlrDump", "clocks start erased llr")


def read_adc_beats(vec, spc):
    """The valid beats of a vector's ADC file as codes (beat, bus XI XQ YI YQ, lane 0 first), and the idle lines."""
    lanes = 2 * spc
    beats = []
    idle = 0
    with open(os.path.join(vec, "adc.txt")) as handle:
        for line in handle:
            fields = line.split()
            if fields[0] != "1":
                idle += 1
                continue
            codes = np.frombuffer(bytes.fromhex("".join(fields[1:5])), dtype=np.int8)
            if codes.size != 4 * lanes:
                raise RuntimeError(f"{vec}: ADC lines of the wrong width")
            # lane 0 is the low byte, so the bytes of each bus run from the highest lane down
            beats.append(codes.reshape(4, lanes)[:, ::-1])
    return np.array(beats, dtype=np.float64), idle


def read_llr(run, spc, locked=None):
    """The standalone model's LLR dump, from the first beat at clock locked on when given."""
    path = os.path.join(run, "llr.txt")
    start, erased, llr = read_model_dump(path, spc)
    with open(path) as handle:
        clocks = np.array([int(line.split(maxsplit=1)[0]) for line in handle if not line.startswith("#")])
    if locked is None:
        return LlrDump(clocks, start, erased, llr)
    keep = clocks >= locked
    return LlrDump(clocks[keep], start[keep], erased[keep], llr[keep])


class Truth:
    """Transmitted symbols and bits of a vector, against which the model's LLR dumps are scored."""

    def __init__(self, vec):
        with open(os.path.join(vec, "header.json")) as handle:
            self.header = json.load(handle)
        self.slot_bits = 2 * self.header["bits_per_dim"]
        self.position, self.kind, self.labels, self.levels = read_truth(os.path.join(vec, "truth.txt"),
                                                                        self.slot_bits)

    def score(self, dump, slips=True):
        """acq_check.score of a dump, with the transmitted symbol of every aligned lane (-1 elsewhere) under index.

        Without slips the runs that fit a turned or shifted transmission are not looked for, which saves time
        where only the bit error rate is wanted.
        """
        spc = dump.erased.shape[2]
        index = np.full((len(dump.start), spc), -1, dtype=np.int64)
        result = score(dump.start, dump.erased, dump.llr, spc, self.position, self.kind, self.labels,
                       self.slot_bits, self.levels if slips else None, index=index)
        result["index"] = index
        return result


def llr_rule(result, reference=None):
    """The LLR rule on a score: its unerased LLRs wrong at full magnitude within the 1e-6 Poisson tail, and with
    the floating-point model's score on the same vector, no more of them than it has."""
    mean, limit = confident_limit(result["saturated"])
    rule = {"confident": result["wrong_full"] <= limit, "limit": limit, "mean": mean}
    if reference is not None:
        rule["float"] = result["wrong_full"] <= reference["wrong_full"]
    return rule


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

#!/usr/bin/env python3
"""Model chain on the example channel: LOCKED within 2^19 symbols of LOS clearing, and with --llr the LLR BER."""
import argparse
import json
import os
import subprocess
import sys

import numpy as np

from common import BUILD, SPC, Checker, Truth, llr_rule, main_guard, read_llr, read_status

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))

NFFT = 128
SPAN = 48
BUDGET = 1 << 19
MODS = {"qpsk": 0, "16qam": 1, "64qam": 2}

# the requirements' example channel, with P and the length set by the test
CHANNEL = ["--snr-at-ber", "2e-2", "--margin", "3", "--cd", str(SPAN), "--dgd", "2", "--sop-rate", "1e-5",
           "--fo", "2e9", "--linewidth", "200e3", "--ppm", "500", "--clip", "0.01", "--seed", "11"]


def read_symbols(path):
    """Clock and symbols per polarization of a fixed-point stream dump of the standalone model."""
    clocks, words = [], []
    with open(path) as handle:
        for line in handle:
            if line.startswith("#"):
                continue
            fields = line.split()
            clocks.append(int(fields[0]))
            words.append(int(fields[3], 16))
    values = np.array([[(w >> (10 * k)) & 0x3FF for k in range(4 * SPC)] for w in words], dtype=np.int64)
    values[values >= 512] -= 1024
    sym = (values[:, 0::2] + 1j * values[:, 1::2]).reshape(len(words), 2, SPC)
    return np.array(clocks), sym.transpose(1, 0, 2).reshape(2, -1)


def fits(part, sent, at):
    """Whether part follows sent from at, each 64 symbols with a phase of its own.

    The phase may turn within the block, so that a slip inside it does not end
    the alignment and cost a search over the whole stream.
    """
    if at < 0 or at + len(part) > len(sent):
        return False
    error = (part * np.conj(sent[at:at + len(part)])).reshape(-1, 64).sum(axis=1)
    return np.sum(np.abs(error)) >= 0.3 * np.linalg.norm(part) * np.linalg.norm(sent[at:at + len(part)])


def cpr_slips(vec, run, grid):
    """Quadrant slips of the CPR output in LOCKED against the transmitted symbols.

    Each LOCKED stretch is aligned with the transmitted stream by correlation
    over 2,048 symbols and followed from there in blocks of that length, and
    the quadrant of the phase error, averaged over 64 symbols, is followed. A slip is a change of that quadrant which
    holds for the next 128 symbols, so a slip that is undone within 128
    symbols counts once.
    """
    clocks, sym = read_symbols(os.path.join(run, "cpr.txt"))
    rows = []
    with open(os.path.join(vec, "truth.txt")) as handle:
        for line in handle:
            if not line.startswith("#"):
                fields = line.split()
                rows.append([int(v) for v in fields[3:7]])
    levels = np.array(rows, dtype=np.int64) * grid
    sent = np.stack([levels[:, 0] + 1j * levels[:, 1], levels[:, 2] + 1j * levels[:, 3]])
    with open(os.path.join(run, "status.txt")) as handle:
        status = [[int(v) for v in line.split()[:2]] for line in handle if not line.startswith("#")]
    state = np.zeros(clocks.max() + 1, dtype=np.int64)
    for clock, value in status:
        state[clock:] = value
    locked = np.repeat(state[clocks] == 9, SPC)
    edges = np.flatnonzero(np.diff(np.concatenate([[0], locked.astype(int), [0]])))
    block = 2048
    size = 1 << int(np.ceil(np.log2(sent.shape[1] + block)))
    spectra = np.fft.fft(sent, size, axis=1)
    energy = np.mean(np.abs(sent[0]) ** 2)
    result = []
    for pol in range(2):
        y = sym[pol]
        slips, scored = 0, 0
        for first, last in zip(edges[0::2], edges[1::2]):
            start = first + 512
            offset = None
            while start + block <= last:
                if offset is None:
                    part = y[start:start + block]
                    corr = np.fft.ifft(spectra * np.conj(np.fft.fft(part, size)), axis=1)
                    source, at = np.unravel_index(np.argmax(np.abs(corr)), corr.shape)
                    if np.abs(corr[source, at]) < 0.3 * np.linalg.norm(part) * np.sqrt(energy * block) or \
                            at + block > sent.shape[1]:
                        start += block
                        continue
                    offset = at - start
                end = start + block
                while end + block <= last and fits(y[end:end + block], sent[source], end + offset):
                    end += block
                error = y[start:end] * np.conj(sent[source, start + offset:end + offset])
                total = np.cumsum(np.concatenate([[0], error]))
                mean = total[64:] - total[:-64]
                quadrant = np.round(np.angle(mean) / (np.pi / 2)).astype(np.int64) % 4
                last_slip = -1000
                for k in np.flatnonzero(np.diff(quadrant) != 0):
                    held = quadrant[k + 1:k + 129]
                    if k - last_slip > 128 and len(held) == 128 and np.all(held == held[0]):
                        slips += 1
                        last_slip = k
                scored += end - start
                start = end
                # a symbol gained or lost moves the offset, which a local search finds
                step = next((d for d in (-1, 1, -2, 2) if start + block <= last and
                             fits(y[start:start + block], sent[source], start + offset + d)), None)
                offset = None if step is None else offset + step
        result.append((slips, scored))
    return result


def model_options(frm_checks, pilots=False, pa_len=None, cpr_ctrl=None):
    options = ["--frm-checks"] if frm_checks else ["--no-frm-checks"]
    if pilots:
        options.append("--pilots")
    if pa_len is not None:
        options += ["--pa-len", str(pa_len)]
    if cpr_ctrl is not None:
        options += ["--cpr-ctrl", hex(cpr_ctrl)]
    return options


def run_model(vec, run, mod, options, use_float=False, nfft=NFFT):
    command = [os.path.join(BUILD, "model", "dvk_model"), "--vec", vec, "--out", run, "--nfft", str(nfft),
               "--mod", str(MODS[mod]), "--cd-span", str(8 * SPAN)] + options + (["--float"] if use_float else [])
    return subprocess.run(command, check=True, stdout=subprocess.PIPE, text=True).stdout


def summary_field(text, key):
    """The text after key on the model's summary line that has it, or None."""
    return next((line.split(key)[1] for line in text.splitlines() if key in line), None)


def released_share(run, locked, spc):
    """Unerased share of the LLR symbols from the first LOCKED clock on."""
    unerased, total = 0, 0
    with open(os.path.join(run, "llr.txt")) as handle:
        for line in handle:
            if line.startswith("#"):
                continue
            clock, _, erasures = line.split(maxsplit=3)[:3]
            if int(clock) >= locked:
                unerased += erasures.count("0")
                total += 2 * spc
    return unerased / total if total else float("nan")


def run_one(checker, mod, superframes, check_llr, frm_checks, count_slips=False, pilots=False, pa_len=None,
            float_bound=False):
    # each test has its own folder, because the tests that share a vector run side by side
    vec = os.path.join(BUILD, "model_test", checker.name, f"lock_{mod}_{superframes}")
    subprocess.run([sys.executable, os.path.join(ROOT, "model", "chan.py"), "--mod", mod] + CHANNEL +
                   ["--superframes", str(superframes), "--spc", str(SPC), "--out", vec],
                   check=True, stdout=subprocess.DEVNULL)
    run = vec + "_model"
    run += "_checks" if frm_checks else ""
    run += "_pilots" if pilots else ""
    options = model_options(frm_checks, pilots, pa_len)
    model = run_model(vec, run, mod, options)
    print(f"{mod} model: {model.strip()}")
    slips = summary_field(model, "frm slips ")
    if slips is None:
        raise SystemExit(f"FAIL no slip count in the model's summary: {model.strip()}")
    slips = slips.split()[0]
    counts = summary_field(model, "frm checks ")
    if frm_checks and counts is None:
        raise SystemExit(f"FAIL no check counts in the model's summary: {model.strip()}")

    clear, locked, states = read_status(run)
    limit = None if clear is None else clear + BUDGET // SPC
    symbols = None if locked is None or clear is None else (locked - clear) * SPC
    checker.check(f"{mod} locked", locked is not None and locked <= limit,
                  f"LOS clear at clock {clear}, LOCKED at {locked} ({symbols} symbols after LOS clear), "
                  f"limit {limit}, {len(states)} state changes, last state {states[-1] if states else None}")
    if locked is not None and count_slips:
        with open(os.path.join(vec, "header.json")) as handle:
            grid = json.load(handle)["grid_step"]
        (slips_x, symbols_x), (slips_y, symbols_y) = cpr_slips(vec, run, grid)
        scored = symbols_x + symbols_y
        rate = (slips_x + slips_y) / scored * 1e5 if scored else float("nan")
        print(f"{mod} cpr slips in LOCKED: X {slips_x} in {symbols_x} symbols, Y {slips_y} in {symbols_y}, "
              f"{rate:.1f} per 1e5 symbols")
    if locked is None or not check_llr:
        return

    truth = Truth(vec)
    result = truth.score(read_llr(run, SPC))
    exits = sum(1 for a, b in zip(states, states[1:]) if a == 9 and b != 9)
    print(f"{mod} llr: {result['payload_bits']} payload bits unerased, BER {result['ber']:.3e} "
          f"(theory 2e-2 at 3 dB less SNR), {result['saturated']} unerased LLRs at full magnitude, "
          f"{result['wrong_full']} of them wrong, unerased without alignment {result['unaligned']}, wrong signs on "
          f"turned or shifted runs {result['slip_wrong']} of {result['slip_symbols']}, LOCKED left {exits} times, "
          f"FRM checks {'on' if frm_checks else 'off'}, pilots {'on' if pilots else 'off'}, slips confirmed "
          f"{slips}, {released_share(run, locked, SPC):.1%} of the symbols from LOCKED on released")
    checker.check(f"llr_payload_{mod}", result["payload_bits"] > 0,
                  f"{result['payload_bits']} payload bits unerased")
    checker.check(f"llr_ber_{mod}", result["ber"] <= 2e-2, f"BER {result['ber']:.3e} against 2e-2")
    checker.check(f"llr_unaligned_{mod}", result["unaligned"] == 0,
                  f"{result['unaligned']} unerased symbols outside a known frame alignment")
    if not float_bound:
        return

    # the top-level LLR rules, with the floating-point model on the same vector as an extra check
    reference = run_model(vec, run + "_float", mod, options, use_float=True)
    bound = truth.score(read_llr(run + "_float", SPC), slips=False)
    rule = llr_rule(result, bound)
    checker.check(f"llr_confident_{mod}", rule["confident"],
                  f"{result['wrong_full']} unerased LLRs wrong at full magnitude of {result['saturated']}, "
                  f"limit {rule['limit']} (Poisson mean {rule['mean']:.3g})")
    checker.check(f"llr_float_{mod}", rule["float"],
                  f"{result['wrong_full']} unerased LLRs wrong at full magnitude, floating-point model "
                  f"{bound['wrong_full']} (its BER {bound['ber']:.3e} on {bound['payload_bits']} payload bits, "
                  f"slips confirmed {summary_field(reference, 'frm slips ').split()[0]})")
    checker.check(f"llr_slip_{mod}", result["slip_wrong"] == 0,
                  f"{result['slip_symbols']} unerased symbols fit a turned or shifted transmission, "
                  f"{result['slip_wrong']} of their LLRs with the wrong sign")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--mods", default="16qam")
    parser.add_argument("--superframes", type=int, default=20)
    parser.add_argument("--llr", action="store_true", help="also score the LLRs against truth.txt")
    parser.add_argument("--name", default="model_lock")
    parser.add_argument("--frm-checks", action="store_true", help="run the FRM known-symbol checks and slip correction")
    parser.add_argument("--cpr-slips", action="store_true", help="also count the CPR's quadrant slips in LOCKED")
    parser.add_argument("--pilots", action="store_true", help="pilot-aided phase recovery (MODE.PILOTS)")
    parser.add_argument("--pa-len", type=int, default=None, help="PA_LEN, left at its reset value when not given")
    parser.add_argument("--float-bound", action="store_true",
                        help="with --llr, also run the floating-point model and apply the top-level LLR rules")
    args = parser.parse_args()
    checker = Checker(args.name)
    for mod in args.mods.split(","):
        run_one(checker, mod, args.superframes, args.llr, args.frm_checks, args.cpr_slips, args.pilots, args.pa_len,
                args.float_bound)
    return checker.finish()


if __name__ == "__main__":
    sys.exit(main_guard(main))

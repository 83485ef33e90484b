#!/usr/bin/env python3
"""Drive dvk_top and the reference model with the same ADC beats and APB accesses, compare the dumps."""
import argparse
import os
import subprocess
import sys
import time

LEAD_IN = 8
ADC_START = 56
TAIL = 400

REG_ACQ_CTRL = 0x008
REG_MODE = 0x020
REG_CD_CTRL = 0x024
REG_CD_SPAN = 0x028
REG_SKEW = 0x02C
REG_TONE_THR = 0x034

# name, spc, nfft, chan.py options, CD_SPAN in 1/8 symbol, TONE_THR, SKEW, clock of a second ACQ_START
# The thresholds sit well below the tone metric of this signal, so the timing lock is reached. At
# N=32 XQ arrives two samples late and ACQ_START is repeated with beats in flight.
CASES = [
    ("n32", 8, 32, ["--skew", "0", "2", "0", "0"], 0, 64, 2 << 8, 3000),
    ("n128", 8, 128, ["--cd", "48"], 48 * 8, 96, 0, None),
]

STREAMS = ["fe", "cdc", "bin", "tim", "tone", "rsm"]
STATUS = ["los", "fe_settled", "tim_lock", "tim_loss", "gb_overflow", "seq_state"]


def write_clocks(address, data):
    # setup, access with its wait state, then one idle clock
    return [(1, 0, 1, address, data), (1, 1, 1, address, data), (1, 1, 1, address, data), None]


def apb_schedule(lead_in, cd_span, tone_thr, skew, restart):
    writes = [(REG_MODE, 1), (REG_CD_CTRL, 0), (REG_CD_SPAN, cd_span & 0xFFF), (REG_TONE_THR, tone_thr),
              (REG_SKEW, skew), (REG_ACQ_CTRL, 1)]
    schedule = {}
    clock = lead_in
    for address, data in writes:
        for access in write_clocks(address, data):
            schedule[clock] = access
            clock += 1
    if restart is not None:
        for k, access in enumerate(write_clocks(REG_ACQ_CTRL, 1)):
            schedule[restart + k] = access
    return schedule


def make_stimulus(vec_dir, path, schedule, spc):
    idle_bus = "0" * (4 * spc)
    adc = []
    with open(os.path.join(vec_dir, "adc.txt")) as handle:
        for line in handle:
            parts = line.split()
            if len(parts) != 5:
                raise ValueError(f"bad adc.txt line: {line.strip()}")
            adc.append(parts)
    total = ADC_START + len(adc) + TAIL
    with open(path, "w") as out:
        for clock in range(total):
            access = schedule.get(clock)
            a = clock - ADC_START
            beat = adc[a] if 0 <= a < len(adc) else ["0", idle_bus, idle_bus, idle_bus, idle_bus]
            psel, penable, pwrite, address, data = access if access else (0, 0, 0, 0, 0)
            out.write(f"{beat[0]} {beat[1]} {beat[2]} {beat[3]} {beat[4]} "
                      f"{psel} {penable} {pwrite} {address:x} {data:x}\n")
    return total


def parse(path):
    rows = []
    with open(path) as handle:
        for line in handle:
            f = line.split()
            i = f.index
            row = {"clock": int(f[0])}
            p = i("fe")
            row["fe"] = (f[p + 1], f[p + 2], f[p + 3])
            p = i("cdc")
            row["cdc"] = (f[p + 1], f[p + 2], f[p + 3])
            p = i("bin")
            row["bin"] = (f[p + 1], f[p + 2], f[p + 3], f[p + 4])
            p = i("tim")
            row["tim"] = (f[p + 1], f[p + 2], f[p + 3])
            p = i("tone")
            row["tone"] = (f[p + 1], f[p + 2], f[p + 3])
            p = i("rsm")
            row["rsm"] = (f[p + 1], f[p + 2], f[p + 3])
            p = i("st")
            for k, name in enumerate(STATUS):
                row[name] = f[p + 1 + k]
            p = i("apb")
            row["apb"] = (f[p + 1], f[p + 2], f[p + 3])
            rows.append(row)
    return rows


def norm(value):
    # fields compare by value, so hex padding does not matter, and an x or z digit stays text and never matches
    out = []
    for v in value:
        try:
            out.append(int(v, 16))
        except ValueError:
            out.append(v)
    return tuple(out)


def short(value, width=48):
    text = " ".join(value) if isinstance(value, tuple) else value
    return text if len(text) <= width else text[:width] + "..."


def differ_at(name, rtl, ref):
    """First differing field of a valid beat, as lane index for sample buses."""
    if name in ("fe", "cdc", "rsm") and rtl[0] == "1" and ref[0] == "1" and rtl[2] != ref[2]:
        a, b = int(rtl[2], 16), int(ref[2], 16)
        for word in range(10_000):
            if (a >> (10 * word)) & 0x3FF != (b >> (10 * word)) & 0x3FF:
                ra = (a >> (10 * word)) & 0x3FF
                rb = (b >> (10 * word)) & 0x3FF
                sx = lambda v: v - 1024 if v >= 512 else v
                return f" (first differing 10-bit field {word}: rtl {sx(ra)} model {sx(rb)})"
    return ""


def compare(rows_rtl, rows_ref, log, skip=()):
    failures = 0
    clocks = min(len(rows_rtl), len(rows_ref))
    if len(rows_rtl) != len(rows_ref):
        log(f"FAIL dump length: rtl {len(rows_rtl)} clocks, model {len(rows_ref)} clocks")
        failures += 1
    for name in STREAMS + ["apb"]:
        first, count, beats_rtl, beats_ref = None, 0, [], []
        for c in range(clocks):
            a, b = rows_rtl[c][name], rows_ref[c][name]
            if name == "apb":
                # PRDATA and PSLVERR mean something only while PREADY is high
                same = a[0] == b[0] and (a[0] != "1" or norm(a[1:]) == norm(b[1:]))
            else:
                same = a[0] == b[0] and (a[0] != "1" or norm(a[1:]) == norm(b[1:]))
                if a[0] == "1":
                    beats_rtl.append((c, a))
                if b[0] == "1":
                    beats_ref.append((c, b))
            if not same:
                count += 1
                if first is None:
                    first = (c, a, b)
        if first is None:
            log(f"ok   {name}: {clocks} clocks match, {len(beats_ref)} valid beats")
        else:
            c, a, b = first
            failures += 1
            log(f"FAIL {name}: {count} of {clocks} clocks differ, first at clock {c}: "
                f"rtl [{short(a)}] model [{short(b)}]{differ_at(name, a, b)}")
        if name != "apb":
            n = min(len(beats_rtl), len(beats_ref))
            k = next((k for k in range(n) if norm(beats_rtl[k][1][1:]) != norm(beats_ref[k][1][1:])), None)
            note = f"beats rtl {len(beats_rtl)} model {len(beats_ref)}"
            if k is not None:
                note += (f", first differing beat {k} (rtl clock {beats_rtl[k][0]}, model clock "
                         f"{beats_ref[k][0]}){differ_at(name, beats_rtl[k][1], beats_ref[k][1])}")
            elif len(beats_rtl) == len(beats_ref):
                lags = {beats_rtl[j][0] - beats_ref[j][0] for j in range(n)}
                note += f", beat contents agree, rtl minus model clock {sorted(lags)[:4]}"
            log(f"     {name} beat order: {note}")
    for name in STATUS:
        if name in skip:
            continue
        diffs = [c for c in range(clocks) if rows_rtl[c][name] != rows_ref[c][name]]
        changes = sum(1 for c in range(1, clocks) if rows_ref[c][name] != rows_ref[c - 1][name])
        if not diffs:
            log(f"ok   {name}: {clocks} clocks match, {changes} model transitions")
        else:
            c = diffs[0]
            failures += 1
            log(f"FAIL {name}: {len(diffs)} of {clocks} clocks differ, first at clock {c}: "
                f"rtl {rows_rtl[c][name]} model {rows_ref[c][name]}")
    return failures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/top_front")
    parser.add_argument("--symbols", type=int, default=65536)
    parser.add_argument("--case", action="append")
    parser.add_argument("--lead-in", type=int, default=LEAD_IN, help="clock of the first APB setup")
    args = parser.parse_args()

    failures = 0
    for name, spc, nfft, options, cd_span, tone_thr, skew, restart in CASES:
        if args.case and name not in args.case:
            continue
        work = os.path.join(args.build, name)
        os.makedirs(work, exist_ok=True)
        vec = os.path.join(work, "vec")
        log_path = os.path.join(work, "compare.txt")
        lines = []

        def log(text):
            print(f"[{name}] {text}")
            lines.append(text)
            sys.stdout.flush()

        start = time.time()
        subprocess.run([sys.executable, "model/chan.py", "--mod", "16qam", "--snr-at-ber", "2e-2", "--margin", "3",
                        "--ppm", "100", "--fo", "1e9", "--clip", "0.01", "--gap-prob", "0.05",
                        "--symbols", str(args.symbols), "--spc", str(spc), "--seed", "5", "--out", vec] + options,
                       check=True, stdout=subprocess.DEVNULL)
        stim = os.path.join(work, "stim.txt")
        schedule = apb_schedule(args.lead_in, cd_span, tone_thr, skew, restart)
        clocks = make_stimulus(vec, stim, schedule, spc)
        rtl_dump = os.path.join(work, "rtl.txt")
        ref_dump = os.path.join(work, "model.txt")
        binary = os.path.join(args.build, f"n{nfft}", "Vtb_front")
        result = subprocess.run([binary, f"+stim={stim}", f"+dump={rtl_dump}"], capture_output=True, text=True)
        if result.returncode != 0:
            log(f"FAIL simulation exited {result.returncode}: {result.stderr.strip()[-300:]}")
            failures += 1
            continue
        model = os.path.join(args.build, "front_model")
        subprocess.run([model, str(spc), str(nfft), stim, ref_dump], check=True)
        log(f"{clocks} clocks, SPC={spc} NFFT={nfft} {' '.join(options) or 'no dispersion'}, "
            f"{time.time() - start:.0f} s")
        rows_rtl = parse(rtl_dump)
        log("model with its own sequencer:")
        failures += compare(rows_rtl, parse(ref_dump), log)

        # Later units steer seq_state, so we also run the model on the design's state sequence to
        # keep the front-end streams comparable after the sequencers part.
        if any(rows_rtl[c]["seq_state"] != row["seq_state"] for c, row in enumerate(parse(ref_dump))):
            state_list = os.path.join(work, "states.txt")
            follow_dump = os.path.join(work, "model_follow.txt")
            with open(state_list, "w") as handle:
                handle.write("\n".join(row["seq_state"] for row in rows_rtl) + "\n")
            subprocess.run([model, str(spc), str(nfft), stim, follow_dump, state_list], check=True)
            log("model on the design's seq_state:")
            failures += compare(rows_rtl, parse(follow_dump), log, skip=("seq_state",))
        with open(log_path, "w") as handle:
            handle.write("\n".join(lines) + "\n")

    if failures:
        print(f"FAIL top_front: {failures} streams differ")
        return 1
    print("PASS top_front")
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except Exception as error:
        print(f"FAIL run: {type(error).__name__}: {error}")
        sys.exit(1)

#!/usr/bin/env python3
"""Replays the ctl_unit trace through the reference model and compares every clock."""
import argparse
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))
import refmodel  # noqa: E402

FIELDS = ("prdata", "pready", "pslverr", "irq", "seq_state", "force_erase", "acq_restart", "clip_clear", "cfg_mod",
          "cfg_cd_mode", "cfg_cd_span", "cfg_skew", "cfg_los_level")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--trace", required=True)
    parser.add_argument("--spc", type=int, required=True)
    parser.add_argument("--nfft", type=int, required=True)
    parser.add_argument("--options", default="")
    args = parser.parse_args()
    with open(args.trace) as handle:
        rows = [line.split("|") for line in handle]
    if not rows:
        print(f"FAIL ctl replay: empty trace {args.trace}")
        return 1
    options = [f"nfft={args.nfft}"] + args.options.split()
    model = refmodel.run("ctl", args.spc, 0, [row[0].strip() for row in rows], options,
                         os.path.dirname(os.path.abspath(args.trace)))
    differ = {}
    first = None
    for clock, (row, out) in enumerate(zip(rows, model)):
        rtl = dict(zip(FIELDS, (int(v) for v in row[1].split())))
        exp = dict(zip(FIELDS, (int(v) for v in out)))
        exp["cfg_mod"] &= 3
        exp["cfg_cd_mode"] &= 3
        names = ["pready", "seq_state", "force_erase", "acq_restart", "irq", "clip_clear", "cfg_mod", "cfg_cd_mode",
                 "cfg_cd_span", "cfg_skew", "cfg_los_level"]
        if rtl["pready"]:
            names += ["pslverr", "prdata"]
        for name in names:
            if rtl[name] != exp[name]:
                differ[name] = differ.get(name, 0) + 1
                if first is None:
                    first = (clock, name, rtl[name], exp[name])
    print(f"ctl replay {args.trace}: {len(rows)} clocks against the reference model, differences {differ or 'none'}")
    if first:
        print(f"first at clock {first[0]}: {first[1]} RTL {first[2]} model {first[3]}")
        print("FAIL ctl replay")
        return 1
    print("PASS ctl replay")
    return 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Recovery stress draws with one rule of the bit-accurate model switched off at a time, to find which rule a failing
draw depends on."""
import argparse
import sys
from multiprocessing import Pool
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

import recovery_stress  # noqa: E402
from bitacc import foe, fsync, pll, slip, top, xpose_out  # noqa: E402


def _no_lanes(foreign, last_end=None):
    return np.zeros(np.asarray(foreign).shape[-1], dtype=bool)


def _no_segments(turn, erase):
    return np.zeros(np.asarray(turn).shape, dtype=bool)


def _no_end_check(pll_end, bps_angle, turn, next_head, fmt):
    return np.zeros(np.asarray(pll_end).shape, dtype=bool)


def _unchecked(mixed, coarse_angle, word, word_refined, far_angle, p):
    return foe.refine(mixed, far_angle, p)


def _no_relock_vote(mixed, relock, far_angle, p):
    return None


def _untracked_foreign(foreign, lock, qam):
    return np.asarray(foreign, dtype=bool).copy()


def _whole_head(x, y, freq):
    return 0


def _no_miss_count(lanes):
    return lanes + 1


# rule name, what switching it off does, and the patch
RULES = {
    "lock_detect": ("no erasure by the lock detector of lds_pll", (top.Back, "lock_detect", False)),
    "held_flags": ("QPSK lock flags from the count alone", (pll.Lanes, "held", False)),
    "drift_check": ("no departure check", (pll.Lanes, "drift_check", False)),
    "trend_hold": ("no held seed trend", (pll.Lanes, "trend_hold", False)),
    "tight": ("no loose pilots, and the end bounds of 16-QAM in 64-QAM", (slip, "tight", False)),
    "end_check": ("no end check", (slip, "end_check", _no_end_check)),
    "step_bound": ("every tracking update of lds_foe applied", (foe, "STEP_BOUND", 1 << 21)),
    "keep": ("no kept QPSK word", (foe, "KEEP_BOUND", 0)),
    "agreement": ("no FOE agreement check", (foe, "vote", _unchecked)),
    "carry_acquisition": ("no window carried after the last QPSK acquisition", (foe, "carry_acquisition", False)),
    "relock_vote": ("no vote of the tracked word of the old lock", (foe, "relock_vote", _no_relock_vote)),
    "shifted_lanes": ("no erasure of shifted lanes", (xpose_out, "shifted_lanes", _no_lanes)),
    "foreign_tracking": ("QPSK foreign flags also from lanes that do not track",
                         (slip, "foreign_tracking", _untracked_foreign)),
    "unclean_next": ("no erasure of turns without a clean next lane",
                     (xpose_out, "turns_before_unclean", _no_segments)),
    "miss_count": ("no erasure of a superframe by its count of missed heads",
                   (xpose_out, "miss_limit", _no_miss_count)),
    "head_start": ("head phase from all four head pilots", (pll, "head_start", _whole_head)),
    "head_floor": ("no energy floor of the hunt heads", (fsync, "HEAD_FLOOR", 0)),
}


def one(job):
    seed, lanes, rule = job
    if rule != "none":
        owner, name, value = RULES[rule][1]
        setattr(owner, name, value)
    run, verdict = recovery_stress.one(seed, lanes)
    worst = max((item["data_after"] / item["limit"] for item in verdict["recoveries"]
                 if not item["interrupted"] and item["data_after"] is not None), default=0.0)
    return rule, recovery_stress.check_line(run, verdict, 0), worst


def main(argv=None):
    parser = argparse.ArgumentParser()
    parser.add_argument("seed", type=int, nargs="?")
    parser.add_argument("--lanes", type=int, default=8)
    parser.add_argument("--rules", nargs="+", default=["none"] + list(RULES), choices=["none"] + list(RULES))
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--list", action="store_true", help="prints every rule and what switching it off does")
    args = parser.parse_args(argv)
    if args.list or args.seed is None:
        for rule, (meaning, _) in RULES.items():
            print(f"{rule:18} {meaning}")
        return 0
    jobs = [(args.seed, args.lanes, rule) for rule in args.rules]
    # every job patches its own process, so a worker never runs a second rule
    with Pool(args.jobs, maxtasksperchild=1) as pool:
        for rule, line, worst in pool.imap(one, jobs):
            print(f"{rule:18} {worst:.3f} of the limit: {line}", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())

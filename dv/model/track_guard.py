#!/usr/bin/env python3
"""Recovery stress draws with and without the step bound of the FOE tracking update, and with the held trend of the
integrator seed, without it or with a bound on the trend instead."""
import argparse
import json
import sys
import time
from multiprocessing import Pool
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

import recovery_stress  # noqa: E402
from bitacc import foe, pll, top  # noqa: E402

# trend rules: hold T over a superframe whose lanes restarted from the window (the model's own rule), no hold, or
# no hold and a T beyond the bound cleared, which lies above the trend of the steepest tone slope over one
# superframe period at every LANES
TREND_RULES = ("hold", "none", "bound")


def trend_bound(lanes):
    return 256 * max(512, 16 * lanes)


class TrendLanes(pll.Lanes):
    rule = "hold"

    def run(self, r, head, cfg, s, first_after_lock, foe_delta, number=None, correction=0, window=0):
        self.trend_hold = self.rule == "hold"
        out = super().run(r, head, cfg, s, first_after_lock, foe_delta, number, correction, window)
        if self.rule == "bound":
            self.trend = np.where(np.abs(self.trend) > trend_bound(self.lanes), 0, self.trend)
        return out


def setup(step_bound, trend_rule):
    foe.STEP_BOUND = step_bound
    TrendLanes.rule = trend_rule
    top.Lanes = TrendLanes


def one(job):
    seed, lanes, step_bound, trend_rule = job
    setup(step_bound, trend_rule)
    began = time.time()
    run, verdict = recovery_stress.one(seed, lanes)
    return dict(run=run, verdict=verdict, seconds=round(time.time() - began, 1))


def main(argv=None):
    parser = argparse.ArgumentParser()
    parser.add_argument("--lanes", type=int, default=8)
    parser.add_argument("--first", type=int, default=11000)
    parser.add_argument("--count", type=int, default=400)
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--no-step-bound", action="store_true", help="applies every tracking update")
    parser.add_argument("--trend", choices=TREND_RULES, default="hold")
    parser.add_argument("--out", type=Path, required=True)
    args = parser.parse_args(argv)
    step_bound = 1 << 21 if args.no_step_bound else foe.STEP_BOUND
    jobs = [(seed, args.lanes, step_bound, args.trend) for seed in range(args.first, args.first + args.count)]
    failed = 0
    with open(args.out, "w") as handle, Pool(args.jobs) as pool:
        for line in pool.imap(one, jobs):
            handle.write(json.dumps(line) + "\n")
            handle.flush()
            print(recovery_stress.check_line(line["run"], line["verdict"], line["seconds"]), flush=True)
            failed += bool(line["verdict"]["wrong"] or line["verdict"]["late"] or line["verdict"]["moved"])
    recovery_stress.summary([args.out])
    lines = [json.loads(text) for text in open(args.out)]
    wrong = [line for line in lines if line["verdict"]["wrong"]]
    tracked = sum(1 for line in lines for update in line["verdict"]["foe_updates"] if update["rule"] == "track")
    print(f"{len(wrong)} draws with unflagged wrong segments ({sum(len(line['verdict']['wrong']) for line in wrong)}), "
          f"{sum(bool(line['verdict']['late']) for line in lines)} late, {tracked} tracking updates applied")
    return int(failed > 0)


if __name__ == "__main__":
    sys.exit(main())

import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

import channel  # noqa: E402
from bitacc import foe, fsync, pll, regs, top, xpose_in  # noqa: E402
from bitacc.fixed import sat  # noqa: E402

S_MAX = 512
MHZ = 51.2e9 / 2 / np.pi / 1e6
INTEG_RAD = 2 * np.pi / 2**20 / 256


class Lanes(pll.Lanes):
    """The bit-accurate lanes, with the first two superframes after a lock either by the rule of the model or both
    from zero, and the trend after a lock by the rule of the model or forced to the lane slope, seeds logged."""

    def __init__(self, lanes, zero, slope):
        super().__init__(lanes)
        self.zero = zero
        self.slope = slope
        self.previous_first = False
        self.seeds = []

    def run(self, r, head, cfg, s, first_after_lock, foe_delta, number=None, correction=0):
        # the second superframe starts from zero as a first one without a correction would
        if self.zero:
            first_after_lock, self.previous_first = first_after_lock or self.previous_first, first_after_lock
            correction = 0
        follows_unseeded = self.unseeded
        out = super().run(r, head, cfg, s, first_after_lock, foe_delta, number, correction)
        self.seeds.append(self.initial)
        if self.slope and (self.unseeded or follows_unseeded):
            half = self.lanes // 2
            difference = self.sample[:, half:].sum(axis=1) - self.sample[:, :half].sum(axis=1)
            self.trend = sat(difference >> (int(np.log2(self.lanes)) - 2), 26)
        return out


def run(case, zero, slope):
    """Per superframe after the lock: rms seed error of X in MHz, errors and counted bits of the unerased data."""
    received = channel.run(case)
    cfg = regs.config_from_case(case, S_MAX)
    records = fsync.run(received.beats, cfg, case.lanes, S_MAX, ())
    foe.run(records, np.moveaxis(received.beats, 0, 1).reshape(2, -1, 2), case.lanes, S_MAX)
    frames = xpose_in.accept(top.superframes(records, np.flatnonzero(received.valid), case.lanes, S_MAX), S_MAX)
    back = top.Back(case.lanes)
    back.pll = Lanes(case.lanes, zero, slope)
    frequency = np.diff(received.carrier, append=received.carrier[-1])

    rows = []
    after = None
    for frame in frames:
        result = back.run(frame)
        after = 1 if frame["first_after_lock"] else after and after + 1
        if after is None:
            continue

        # carrier less the FOE word at the first symbol of every sub-block
        s, start = frame["s"], frame["stream_symbol"]
        word = np.array([tap["freq"] for tap in frame["taps"]]) * 2 * np.pi / 2**20
        truth = frequency[start + np.arange(case.lanes) * s] - word
        error = np.sqrt(np.mean((back.pll.seeds[-1][0] * INTEG_RAD - truth) ** 2)) * MHZ

        m = cfg.m
        sent = received.bits[:, start:start + case.lanes * s, :2 * m]
        wrong = ((result["llr"][..., :2 * m] < 0) != sent).sum(axis=-1)
        keep = ~result["pilot"][None] & ~result["erase"]
        rows.append((after, error, int(wrong[keep].sum()), int(keep.sum()) * 2 * m))
    return rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("case", nargs="?", default="qam64_impaired")
    parser.add_argument("--lanes", type=int, default=128)
    parser.add_argument("--superframes", type=int, default=5)
    parser.add_argument("--cross", type=int, default=3, help="superframe at whose start the tone crosses zero")
    parser.add_argument("--runs", type=int, default=1)
    parser.add_argument("--slope", action="store_true", help="lane slope after a lock at every LANES")
    args = parser.parse_args()

    for zero in (True, False):
        totals = {}
        for trial in range(args.runs):
            seeds = dict(noise_seed=100 + trial, phase_seed=200 + trial, data_seed=300 + trial) if args.runs > 1 else {}
            case = channel.Case.load(args.case, lanes=args.lanes, superframes=args.superframes, **seeds)
            case.tone_cross = args.cross * case.s * case.lanes
            for after, error, errors, bits in run(case, zero, args.slope):
                entry = totals.setdefault(after, [0.0, 0, 0, 0])
                entry[0] += error**2
                entry[1] += 1
                entry[2] += errors
                entry[3] += bits
        label = "both from zero" if zero else "first from the word correction"
        trend = "lane slope" if args.slope else "trend of the model"
        print(f"{args.case}, LANES = {args.lanes}, {args.runs} run(s), first two superframes after a lock {label}, "
              f"{trend} after a lock")
        for after, (square, count, errors, bits) in sorted(totals.items()):
            rate = f"{errors / bits:.2e}" if bits else "erased"
            print(f"  superframe {after} after the lock: seed error {np.sqrt(square / count):.1f} MHz rms, BER {rate}")


if __name__ == "__main__":
    main()

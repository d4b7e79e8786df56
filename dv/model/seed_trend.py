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

RULES = {
    "zero": "both from zero",
    "drop_zero": "first from the correction, second from zero after a drop",
    "model": "the rule of the model",
}


class Lanes(pll.Lanes):
    """The bit-accurate lanes with the start after a lock by the rule of the model or an older one, and the trend
    after a lock by the rule of the model or forced to the lane slope, seeds logged."""

    def __init__(self, lanes, rule, slope):
        super().__init__(lanes)
        self.rule = rule
        self.slope = slope
        self.previous_first = False
        self.seeds = []

    def run(self, r, head, cfg, s, first_after_lock, foe_delta, number=None, correction=0):
        # an older zero start is the model's own start of a first superframe without a correction
        continues = number == (self.number + 1) % pll.SF_NUMBERS and cfg.s_half == self.s_half
        second = self.previous_first
        self.previous_first = bool(first_after_lock)
        if self.rule == "zero":
            first_after_lock, correction = first_after_lock or second, 0
        elif self.rule == "drop_zero" and second and not continues and not first_after_lock:
            first_after_lock, correction = True, 0
        follows_unseeded = self.unseeded
        out = super().run(r, head, cfg, s, first_after_lock, foe_delta, number, correction)
        self.seeds.append(self.initial)
        if self.slope and (self.unseeded or follows_unseeded):
            half = self.lanes // 2
            difference = self.sample[:, half:].sum(axis=1) - self.sample[:, :half].sum(axis=1)
            self.trend = sat(difference >> (int(np.log2(self.lanes)) - 2), 26)
        return out


def commit_after_lock(received, cfg, lanes, changes):
    """A commit of changes that becomes pending inside the first superframe after the lock, so that it applies at
    the start of the second."""
    records = fsync.run(received.beats, cfg, lanes, S_MAX, ())
    first = next(record for record in records if record.get("sof") and record["first_after_lock"])
    if "bps_m" in changes:
        changes = dict(bps_m=32 if cfg.bps_m != 32 else 48)
    return [(first["u"] + S_MAX // 2, cfg.copy(**changes))]


def run(case, rule, slope, changes):
    """Per superframe in the lanes after the lock: rms seed error of X in MHz, errors and counted bits of the
    unerased data."""
    received = channel.run(case)
    cfg = regs.config_from_case(case, S_MAX)
    commits = commit_after_lock(received, cfg, case.lanes, changes) if changes else ()
    records = fsync.run(received.beats, cfg, case.lanes, S_MAX, commits)
    foe.run(records, np.moveaxis(received.beats, 0, 1).reshape(2, -1, 2), case.lanes, S_MAX)
    frames = xpose_in.accept(top.superframes(records, np.flatnonzero(received.valid), case.lanes, S_MAX), S_MAX)
    back = top.Back(case.lanes)
    back.pll = Lanes(case.lanes, rule, slope)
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
    parser.add_argument("--commit", choices=("m", "s"), help="commit of M or S_HALF applied at the start of the "
                        "second superframe after the lock")
    args = parser.parse_args()

    changes = {"m": {"bps_m": None}, "s": {"s_half": 1}}.get(args.commit)
    rules = ("zero", "drop_zero", "model") if changes else ("zero", "model")
    for rule in rules:
        totals = {}
        for trial in range(args.runs):
            seeds = dict(noise_seed=100 + trial, phase_seed=200 + trial, data_seed=300 + trial) if args.runs > 1 else {}
            case = channel.Case.load(args.case, lanes=args.lanes, superframes=args.superframes, **seeds)
            case.tone_cross = args.cross * case.s * case.lanes
            for after, error, errors, bits in run(case, rule, args.slope, changes):
                entry = totals.setdefault(after, [0.0, 0, 0, 0, []])
                entry[0] += error**2
                entry[1] += 1
                entry[2] += errors
                entry[3] += bits
                entry[4].append(errors / bits if bits else 0.0)
        trend = "lane slope" if args.slope else "trend of the model"
        commit = f", commit of {args.commit.upper()} at the second superframe" if changes else ""
        print(f"{args.case}, LANES = {args.lanes}, {args.runs} run(s), start after a lock {RULES[rule]}, {trend} "
              f"after a lock{commit}")
        for after, (square, count, errors, bits, rates) in sorted(totals.items()):
            rate = f"{errors / bits:.2e} ({min(rates):.2e} to {max(rates):.2e})" if bits else "erased"
            print(f"  superframe {after} in the lanes after the lock: seed error {np.sqrt(square / count):.1f} MHz "
                  f"rms, BER {rate}")


if __name__ == "__main__":
    main()

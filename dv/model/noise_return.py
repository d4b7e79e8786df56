#!/usr/bin/env python3
"""Hunt candidates around the return of the signal after a superframe of Gaussian noise, and the reacquisition, in
the bit-accurate model."""
import argparse
import itertools
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

import directed  # noqa: E402
from bitacc import fsync, regs  # noqa: E402

S_MAX = 512
# candidates that start this many beats before the return or later can hide the true hit
REACH = 24


def run(case_name, lanes, fmt, p, sigma, seed, noise_seed, balances):
    case, events = directed.load(case_name, lanes)
    case.fmt, case.p, case.data_seed = fmt, p, seed
    superframe = case.s * lanes
    back = case.stream_offset + 4 * superframe
    events["silences"] = [[back - superframe, superframe]]
    events["noise_fills"] = [[back - superframe, superframe, sigma, noise_seed]]
    received = directed.transmit(case, events)
    cfg = regs.config_from_case(case, S_MAX)

    # false candidates that pass the ratio and the floor, and those each balance bound keeps
    rough = fsync.coarse(np.moveaxis(received.beats, 0, 1).reshape(2, -1, 2))
    ratio, heads = fsync.hunt_terms(rough, cfg, case.s)
    near = np.arange(back - REACH * lanes, back)
    near = near[ratio[near] & (heads[:, near].min(axis=0) >= fsync.HEAD_FLOOR)]
    kept = [int(fsync.balanced(heads[:, near], balance).sum()) for balance in balances]

    # first superframe with data after the return, with the rule of the model
    records = fsync.run(received.beats, cfg, lanes, S_MAX)
    sofs = [record["u"] for record in records if record["sof"] and record["u"] * lanes > back]
    late = len(sofs) < 2 or (sofs[1] - 1) * lanes - back >= 3 * superframe
    return near.size, kept, late


def main(argv=None):
    parser = argparse.ArgumentParser()
    parser.add_argument("case", nargs="?", default="top128_zero_return_16qam")
    parser.add_argument("--lanes", type=int, default=128)
    parser.add_argument("--fmt", nargs="+", default=["16qam", "qpsk"])
    parser.add_argument("--p", type=int, nargs="+", default=[128, 64])
    parser.add_argument("--sigma", type=float, nargs="+", default=[8, 10, 12], help="noise in LSB per component")
    parser.add_argument("--seeds", type=int, default=8, help="data seeds 1 to this")
    parser.add_argument("--noise-offset", type=int, default=0, help="noise seed minus data seed")
    parser.add_argument("--balance", type=int, nargs="+", default=[16, 12, 10])
    args = parser.parse_args(argv)

    print(f"{args.case} at LANES = {args.lanes}, superframe 3 replaced by noise, data seeds 1 to {args.seeds} and "
          f"noise seeds {args.noise_offset} above them; false "
          f"candidates up to {REACH} beats before the return that pass the ratio and the floor, those that each "
          f"balance bound keeps, and runs with late data under the model's bound of 1/{fsync.HEAD_BALANCE}")
    for fmt, p, sigma in itertools.product(args.fmt, args.p, args.sigma):
        passed = 0
        kept = np.zeros(len(args.balance), dtype=np.int64)
        late = 0
        for seed in range(1, args.seeds + 1):
            count, seed_kept, seed_late = run(args.case, args.lanes, fmt, p, sigma, seed, seed + args.noise_offset,
                                              args.balance)
            passed += count
            kept += seed_kept
            late += seed_late
        print(f"  {fmt:5s} P {p:3d} noise {sigma:4g} LSB: {passed:4d} pass the ratio and the floor, kept "
              + ", ".join(f"{int(count)} at 1/{balance}" for balance, count in zip(args.balance, kept))
              + f"; late {late} of {args.seeds}", flush=True)


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
"""Head misses of a superframe sent with a foreign seed, for every nonzero foreign seed, without noise."""
import argparse
import functools
import itertools
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

from bitacc import fsync  # noqa: E402
from bitacc.fixed import LFSR_MASK, lfsr_step  # noqa: E402

SYMBOL = np.array([[1, 1], [-1, 1], [-1, -1], [1, -1]])
AMPLITUDE = 256


def head_quarters(seeds, k, s, p):
    """Quarters (seeds, 4, POLS) of the head pilots of sub-block k, one LFSR per seed."""
    state = np.asarray(seeds, dtype=np.int64).copy()
    for _ in range(k * 4 * (3 + s // p)):
        state = lfsr_step(state)
    bits = np.empty((state.size, 16), dtype=np.int64)
    for index in range(16):
        state = lfsr_step(state)
        bits[:, index] = state & 1
    bits = bits.reshape(state.size, 4, 2, 2)
    return fsync.QUARTER[bits[..., 0], bits[..., 1]]


@functools.lru_cache(maxsize=None)
def match_table(threshold):
    """Result of the model's head check for every quarter error d (3 steps x POLS, each 0 to 3) of a noiseless head,
    where d = (foreign step - true step) mod 4 and a step is the quarter of pilot n minus that of pilot n + 1."""
    state = 1
    true = fsync.quarters(state, 4)
    table = np.zeros(4 ** 6, dtype=bool)
    for index, d in enumerate(itertools.product(range(4), repeat=6)):
        d = np.array(d).reshape(3, 2)
        foreign = np.zeros((4, 2), dtype=np.int64)
        for n in range(3):
            foreign[n + 1] = (foreign[n] - d[n] - true[n] + true[n + 1]) % 4
        symbols = AMPLITUDE * np.moveaxis(SYMBOL[foreign], 0, 1)
        table[index] = fsync.head_check(symbols, 0, state, threshold)
    return table


def error_index(true, foreign):
    step_true = (true[:, :3] - true[:, 1:]) % 4
    step_foreign = (foreign[:, :3] - foreign[:, 1:]) % 4
    d = (step_foreign - step_true) % 4
    weights = 4 ** np.arange(5, -1, -1).reshape(3, 2)
    return (d * weights).sum(axis=(1, 2))


def spot_check(table, seed, threshold, s, p, lanes, rng):
    """Direct calls of the model's head check on states from the LFSR, against the table."""
    for foreign in rng.integers(1, LFSR_MASK + 1, 64):
        for k in range(lanes):
            true = head_quarters([seed], k, s, p)
            sent = head_quarters([foreign], k, s, p)
            symbols = AMPLITUDE * np.moveaxis(SYMBOL[sent[0]], 0, 1)
            direct = fsync.head_check(symbols, 0, fsync.sub_block_state(seed, k, s, p), threshold)
            if direct != table[error_index(true, sent)[0]]:
                raise SystemExit(f"table differs from the head check at foreign seed {foreign}, k {k}")


def main(argv=None):
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=lambda text: int(text, 0), default=0x7FFF, help="programmed SEED")
    parser.add_argument("--s", type=int, default=512)
    parser.add_argument("--p", type=int, nargs="+", default=[32, 64, 128])
    parser.add_argument("--lanes", type=int, default=8)
    parser.add_argument("--thr", type=int, nargs="+", default=[64, 80, 96, 112, 128])
    args = parser.parse_args(argv)

    rng = np.random.default_rng(1)
    foreign = np.arange(1, LFSR_MASK + 1)
    foreign = foreign[foreign != args.seed]
    limit = max(2, args.lanes // 8)
    print(f"SEED 0x{args.seed:04X}, S {args.s}, LANES {args.lanes}, {foreign.size} foreign seeds, "
          f"escape at {limit - 1} or fewer misses")
    print("P CHECK_THR matches_per_head escaping_pairs escape_share misses_histogram")
    for p in args.p:
        errors = []
        for k in range(args.lanes):
            true = head_quarters([args.seed], k, args.s, p)
            errors.append(error_index(np.repeat(true, foreign.size, axis=0), head_quarters(foreign, k, args.s, p)))
        errors = np.stack(errors, axis=1)
        for threshold in args.thr:
            table = match_table(threshold)
            spot_check(table, args.seed, threshold, args.s, p, args.lanes, rng)
            match = table[errors]
            misses = args.lanes - match.sum(axis=1)
            escaping = int((misses < limit).sum())
            histogram = np.bincount(misses, minlength=args.lanes + 1)
            print(p, threshold, f"{match.mean():.4f}", escaping, f"{escaping / foreign.size:.2e}",
                  " ".join(str(int(count)) for count in histogram))


if __name__ == "__main__":
    main()

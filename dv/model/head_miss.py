#!/usr/bin/env python3
"""Misses of the fsync head check on true QPSK heads, per impairment of the channel, and the chance that the pilots
of a shifted QPSK sub-block confirm it."""
import argparse
import math
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

import channel  # noqa: E402
import tx  # noqa: E402
from bitacc.fsync import coarse, mag  # noqa: E402

# data symbols on each side of the head, more than the skew filter reaches
CONTEXT = 14
GRID = 2 ** tx.grid_shift("qpsk")
IMBALANCE = dict(gain=(0.05, -0.04), phase=(5.0, -3.0))
SETTINGS = (
    ("AWGN", {}),
    ("AWGN, 300 MHz", dict(offset=3e8)),
    ("AWGN, 1 GHz", dict(offset=1e9)),
    ("imbalance", IMBALANCE),
    ("skew 0.1T", dict(skew=0.1)),
    ("impairment set", dict(skew=0.1, offset=3e8, linewidth=1e6, **IMBALANCE)),
)


def head_ratios(count, snr_db, rng, gain=(0.0, 0.0), phase=(0.0, 0.0), skew=0.0, offset=0.0, linewidth=0.0):
    """256 mag(Zc) / Ec of count true heads, each with random pilots and random data around it."""
    length = 2 * CONTEXT + 4
    symbols = (2 * rng.integers(0, 2, (2, count, length)) - 1) + 1j * (2 * rng.integers(0, 2, (2, count, length)) - 1)
    pattern = symbols[:, :, CONTEXT:CONTEXT + 4]

    shaped = np.empty_like(symbols)
    for pol in range(2):
        row = symbols[pol]
        if skew:
            taps_i, taps_q = channel.skew_taps(skew)
            span = slice(channel.SKEW_SPAN, channel.SKEW_SPAN + length)
            row = (np.apply_along_axis(lambda r: np.convolve(r, taps_i)[span], 1, row.real)
                   + 1j * np.apply_along_axis(lambda r: np.convolve(r, taps_q)[span], 1, row.imag))
        shaped[pol] = channel.apply_matrix(channel.imbalance_matrix(gain[pol], phase[pol]), row)

    # the tone moves the phase by at most 0.02 rad per symbol and is left out
    n = np.arange(length)
    walk = np.cumsum(rng.normal(0.0, math.sqrt(2 * math.pi * linewidth / channel.BAUD), (count, length)), axis=-1)
    theta = rng.uniform(0, 2 * math.pi, (count, 1)) + 2 * math.pi * offset / channel.BAUD * n + walk
    sigma = math.sqrt(tx.symbol_energy("qpsk") / 10 ** (snr_db / 10) / 2)
    analog = shaped * np.exp(1j * theta) + sigma * (rng.standard_normal(shaped.shape)
                                                    + 1j * rng.standard_normal(shaped.shape))
    raw = np.clip(np.floor(np.stack([analog.real, analog.imag], axis=-1) * GRID + 0.5), -512, 511)
    head = coarse(raw.astype(np.int64))[:, :, CONTEXT:CONTEXT + 4]

    z = head[..., 0] + 1j * head[..., 1]
    strip = np.conj(pattern[:, :, 1:] * np.conj(pattern[:, :, :-1])) / 2
    zc = (z[:, :, 1:] * np.conj(z[:, :, :-1]) * strip).sum(axis=(0, 2))
    energy = (head * head).sum(axis=-1)
    ec = (energy[:, :, 1:] + energy[:, :, :-1]).sum(axis=(0, 2))
    vector = np.stack([np.rint(zc.real), np.rint(zc.imag)], axis=-1).astype(np.int64)
    return np.where(ec > 0, 256 * mag(vector) / np.maximum(ec, 1), -1.0)


def shifted_confirm(segments):
    """Chance that a QPSK sub-block read at shifted positions passes the pilot rules of lds_slip in both
    polarizations. Every pilot then reads a data symbol of random turn, the head decision needs three of four
    votes for one turn (13/64), and each in-body pilot must show that turn (1/4)."""
    return (13 / 64 * 0.25 ** (segments - 1)) ** 2


def main(argv=None):
    parser = argparse.ArgumentParser()
    parser.add_argument("--heads", type=int, default=200_000)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--snr", type=float, nargs="+", default=[9.8, 10.43])
    parser.add_argument("--thresholds", type=int, nargs="+", default=[80, 88, 96])
    args = parser.parse_args(argv)
    rng = np.random.default_rng(args.seed)

    print(f"true QPSK heads missed, {args.heads} heads per row")
    print("Es/N0  setting           mean ratio  " + "  ".join(f"CHECK_THR {thr}" for thr in args.thresholds))
    for snr in args.snr:
        for name, setting in SETTINGS:
            ratio = np.concatenate([head_ratios(min(50_000, args.heads - start), snr, rng, **setting)
                                    for start in range(0, args.heads, 50_000)])
            misses = "  ".join(f"{np.mean(ratio <= thr):13.2e}" for thr in args.thresholds)
            print(f"{snr:5.2f}  {name:16s}  {ratio.mean():10.1f}  {misses}")

    print("shifted QPSK sub-block confirmed by its own pilots in both polarizations")
    for segments in (2, 4, 8, 16):
        print(f"N = {segments:2d}  {shifted_confirm(segments):.2e}")


if __name__ == "__main__":
    main()

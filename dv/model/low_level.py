#!/usr/bin/env python3
"""Wrong segments without erasure and the final C of a stream whose input level is scaled down, from the
bit-accurate and the floating-point model."""
import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

import channel  # noqa: E402
import directed  # noqa: E402
import float_model  # noqa: E402
import make_vectors  # noqa: E402
import tx  # noqa: E402
from bitacc import fsync, regs, top  # noqa: E402
from bitacc.fixed import C_FRAC  # noqa: E402

S_MAX = make_vectors.S_MAX


def scale_input(received, level):
    """Signal and noise scaled alike ahead of the 10-bit input, as a wrong level from the equalizer would."""
    case = received.case
    grid = 2 ** tx.grid_shift(received.fmt)
    limit = 2 ** (channel.IQ_W - 1)
    scaled = np.stack([received.analog.real, received.analog.imag], axis=-1) * grid * level
    received.iq = np.clip(np.floor(scaled + 0.5), -limit, limit - 1).astype(np.int64)
    count = received.iq.shape[1]
    received.beats = received.iq.reshape(2, count // case.lanes, case.lanes, 2).transpose(1, 0, 2, 3)
    return received


def wrong_segments(hard, sent, counted, s, p):
    """Segments of one superframe with at least 16 counted bits of which more than a quarter are wrong.

    hard, sent: (POLS, symbols, bits); counted: (POLS, symbols) data slots without erasure."""
    errors = (hard != sent).sum(axis=-1)
    n = np.arange(hard.shape[1])
    segment = (n // s) * (s // p) + (n % s) // p
    total = 0
    for pol in range(2):
        bits = np.bincount(segment, counted[pol]) * hard.shape[-1]
        wrong = np.bincount(segment, np.where(counted[pol], errors[pol], 0))
        total += int(((bits >= 16) & (4 * wrong > bits)).sum())
    return total


def matrix_report(c):
    singular = np.linalg.svd(c, compute_uv=False)
    entries = " ".join(f"{value:+.4f}" for value in c.ravel())
    return f"{entries}  det {np.linalg.det(c):+.4f}  singular values {singular[0]:.4f} {singular[1]:.4f}"


def bit_accurate(case, received, m):
    cfg = regs.config_from_case(case, S_MAX).copy(bps_m=m)
    backs = []
    original = top.Back

    class Kept(original):
        def __init__(self, lanes):
            super().__init__(lanes)
            backs.append(self)

    top.Back = Kept
    try:
        _, frames, _ = make_vectors.simulate(case, received, cfg, case.lanes)
    finally:
        top.Back = original
    rows = []
    for frame in frames:
        s = frame["s"]
        start = frame["stream_symbol"]
        count = s * case.lanes
        width = 2 * {0: 1, 1: 2, 2: 3}[cfg.fmt]
        hard = (frame["llr"].reshape(2, count, -1)[..., :width] < 0).astype(np.uint8)
        sent = received.bits[:, start:start + count, :width]
        erase = frame["erase"].reshape(2, count).astype(bool)
        counted = ~erase & ~frame["pilot"].reshape(count) & ~received.pilot[start:start + count]
        rows.append((start // (s * case.lanes), wrong_segments(hard, sent, counted, s, case.p), erase.mean()))
    c = backs[0].pll.c.reshape(2, 2, 2) / 2**C_FRAC if backs else None
    return rows, c


def floating_point(case, received, m):
    cfg = regs.config_from_case(case, S_MAX)
    settings = float_model.Settings(kp_shift=cfg.pll_kp, ki_shift=cfg.pll_ki, m=m, iq_mu_shift=cfg.iq_mu,
                                    skew_mu_shift=cfg.skew_mu)
    result = float_model.run(received, settings)
    count = case.s * case.lanes
    width = result.bits.shape[-1]
    rows = []
    for index in range(case.superframes):
        start = index * count
        stream = received.offset + start
        hard = result.bits[:, start:start + count]
        sent = received.bits[:, stream:stream + count, :width]
        erase = result.erased[:, start:start + count]
        counted = ~erase & result.data[start:start + count][None]
        rows.append((index, wrong_segments(hard, sent, counted, case.s, case.p), erase.mean()))
    return rows, result.c_final


def head_energies(case, received):
    """Energy of the hunt at every true head of the stream, which the floor of the hunt must not reach."""
    rough = fsync.coarse(received.iq)
    energy = (rough * rough).sum(axis=-1).sum(axis=0)
    starts = received.offset + np.arange(case.superframes * case.lanes) * case.s
    return sum(energy[starts + n] + energy[starts + n + 1] for n in range(3))


def main(argv=None):
    parser = argparse.ArgumentParser()
    parser.add_argument("case", nargs="?", default="top_dir_low_level_16qam")
    parser.add_argument("--snr", type=float, nargs="+", default=[15.0, 16.0, 17.0])
    parser.add_argument("--level", type=float, default=0.2)
    parser.add_argument("--superframes", type=int)
    parser.add_argument("--m", type=int, default=32, help="BPS window of both models")
    parser.add_argument("--lanes", type=int, default=8)
    parser.add_argument("--iq-mu", type=int, help="IQ MU of both models, the case's own when not given")
    parser.add_argument("--heads", action="store_true", help="only the hunt energy of the true heads")
    args = parser.parse_args(argv)

    for snr in args.snr:
        case, _ = directed.load(args.case, args.lanes)
        case.snr_db = snr
        if args.superframes is not None:
            case.superframes = args.superframes
        if args.iq_mu is not None:
            case.model["iq_mu"] = args.iq_mu
        received = scale_input(channel.run(case), args.level)
        if args.heads:
            heads = head_energies(case, received)
            values, counts = np.unique(heads, return_counts=True)
            print(f"{case.name} at {snr} dB, input level {args.level}: {heads.size} true heads, smallest energy "
                  f"{heads.min()}, {int((heads < fsync.HEAD_FLOOR).sum())} below the floor of {fsync.HEAD_FLOOR}; "
                  + ", ".join(f"{value}: {count}" for value, count in zip(values, counts)))
            # every run of four heads S apart, as the hunt weighs them
            runs = np.lib.stride_tricks.sliding_window_view(heads, 4)
            share = runs.min(axis=1) / runs.sum(axis=1)
            print(f"  {runs.shape[0]} runs of four heads: smallest share of the weakest head {share.min():.4f}, "
                  f"{int((fsync.HEAD_BALANCE * runs.min(axis=1) < runs.sum(axis=1)).sum())} below "
                  f"1/{fsync.HEAD_BALANCE}")
            continue
        print(f"{case.name} at {snr} dB, input level {args.level}, {case.superframes} superframes, M {args.m}, "
              f"IQ MU {regs.config_from_case(case, S_MAX).iq_mu}")
        for label, (rows, c) in (("bit-accurate", bit_accurate(case, received, args.m)),
                                 ("floating-point", floating_point(case, received, args.m))):
            total = sum(wrong for _, wrong, _ in rows)
            print(f"  {label}: {total} wrong segments without erasure in {len(rows)} output superframes")
            print("    per superframe (sent index: wrong, erased fraction): "
                  + ", ".join(f"{index}: {wrong}, {erased:.3f}" for index, wrong, erased in rows))
            if c is not None:
                for pol, name in enumerate("XY"):
                    print(f"    C {name}: {matrix_report(c[pol])}")


if __name__ == "__main__":
    main()

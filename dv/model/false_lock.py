#!/usr/bin/env python3
import argparse
import math
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

from bitacc.fsync import HEAD_BALANCE, HEAD_FLOOR, coarse  # noqa: E402

BAUD = 51.2e9
QPSK_GRID = 64
MAG_BOUND = 1.068
HEAD_PRODUCTS = 6
HUNT_PRODUCTS = 24
S_MAX = 512
RESET_HUNT_THR = 104
RESET_CHECK_THR = 96
RESET_K = 4


def received(values, snr_db, rng, freq_hz=0.0):
    """values: complex unit-grid symbols (..., n) in stream order; returns coarse (..., n, 2)."""
    sigma = math.sqrt(2 / 10 ** (snr_db / 10) / 2)
    n = np.arange(values.shape[-1])
    phase = rng.uniform(0, 2 * np.pi, values.shape[:-1] + (1,)) + 2 * np.pi * freq_hz / BAUD * n
    noisy = values * np.exp(1j * phase) + sigma * (rng.standard_normal(values.shape)
                                                   + 1j * rng.standard_normal(values.shape))
    raw = np.clip(np.floor(np.stack([noisy.real, noisy.imag], axis=-1) * QPSK_GRID + 0.5), -512, 511)
    return coarse(raw.astype(np.int64))


def qpsk(shape, rng):
    return (2 * rng.integers(0, 2, shape) - 1) + 1j * (2 * rng.integers(0, 2, shape) - 1)


def mag(x, y):
    a = np.abs(x)
    b = np.abs(y)
    return np.maximum(a, b) + ((3 * np.minimum(a, b)) >> 3)


def stripped(later, earlier, pattern_later, pattern_earlier):
    """Stripped products of coarse pairs (..., 2) against the expected unit pilots, as complex integers."""
    a = later[..., 0] + 1j * later[..., 1]
    b = earlier[..., 0] + 1j * earlier[..., 1]
    strip = np.conj(pattern_later * np.conj(pattern_earlier)) / 2
    product = a * np.conj(b) * strip
    return np.rint(product.real).astype(np.int64), np.rint(product.imag).astype(np.int64)


def energy(symbol):
    return (symbol * symbol).sum(axis=-1)


def head_ratio(head, pattern):
    """head (N, POLS, 4, 2) coarse, pattern (POLS, 4) unit pilots; returns 256 mag(Zc) / Ec."""
    x, y = stripped(head[:, :, 1:], head[:, :, :-1], pattern[:, 1:], pattern[:, :-1])
    e = energy(head)
    ec = (e[:, :, 1:] + e[:, :, :-1]).sum(axis=(1, 2))
    return 256 * mag(x.sum(axis=(1, 2)), y.sum(axis=(1, 2))) / np.maximum(ec, 1), ec == 0


def hunt_ratio(heads, body, head_pattern, body_pattern):
    """heads (N, 4, POLS, 4, 2), body (N, POLS, J + 1, 2) coarse pilots of sub-block 0 at 0, P, 2P and so on."""
    x, y = stripped(heads[..., 1:, :], heads[..., :-1, :], head_pattern[..., 1:], head_pattern[..., :-1])
    e = energy(heads)
    head_energy = (e[..., 1:] + e[..., :-1]).sum(axis=(2, 3))
    eh = head_energy.sum(axis=1)
    zh = mag(x.sum(axis=(1, 2, 3)), y.sum(axis=(1, 2, 3)))
    u, v = stripped(body[:, :, 1:], body[:, :, :-1], body_pattern[:, 1:], body_pattern[:, :-1])
    f = energy(body)
    ew = (f[:, :, 1:] + f[:, :, :-1]).sum(axis=(1, 2))
    w = mag(u.sum(axis=(1, 2)), v.sum(axis=(1, 2)))
    weak = (head_energy < HEAD_FLOOR).any(axis=1) | (HEAD_BALANCE * head_energy.min(axis=1) < eh)
    return 256 * (zh + w) / np.maximum(eh + ew, 1), ((eh + ew) == 0) | weak


def tail_gauss(threshold, products, energies):
    """Closed form: P(256 MAG_BOUND |Z| > thr E) with Z ~ CN(0, products mu^2) and E = energies mu."""
    c = threshold * energies / (256 * MAG_BOUND)
    return math.exp(-c * c / products)


def hunt_tail_gauss(threshold, j):
    """Zh and W independent circular Gaussians, N = MAG_BOUND (|Zh| + |W|), E at its mean."""
    c = threshold * (48 + 4 * j) / (256 * MAG_BOUND)
    sh = math.sqrt(HUNT_PRODUCTS / 2)
    sw = math.sqrt(2 * j / 2)
    w = np.linspace(0, c, 4001)
    density = w / sw ** 2 * np.exp(-w * w / (2 * sw * sw))
    inner = np.exp(-(c - w) ** 2 / (2 * sh * sh))
    return float(np.trapezoid(density * inner, w) + math.exp(-c * c / (2 * sw * sw)))


def measure_head(rng, snr_db, count, thresholds, kind, freq_hz=1e9):
    pattern = qpsk((2, 4), rng)
    ratios = []
    for start in range(0, count, 200_000):
        n = min(200_000, count - start)
        values = np.broadcast_to(pattern, (n, 2, 4)) if kind == "true" else qpsk((n, 2, 4), rng)
        # noise alone at the power of a unit QPSK symbol
        if kind == "noise":
            values = np.zeros((n, 2, 4))
        level = 0.0 if kind == "noise" else snr_db
        ratio, empty = head_ratio(received(values, level, rng, freq_hz if kind == "true" else 0.0), pattern)
        ratio[empty] = -1
        ratios.append(ratio)
    ratio = np.concatenate(ratios)
    return {thr: int((ratio > thr).sum()) for thr in thresholds}


def measure_hunt(rng, snr_db, count, thresholds, j, kind, freq_hz=0.7e9, p=128):
    head_pattern = qpsk((4, 2, 4), rng)
    body_pattern = qpsk((2, j + 1), rng)
    passes = dict.fromkeys(thresholds, 0)
    for start in range(0, count, 100_000):
        n = min(100_000, count - start)
        if kind == "true":
            heads = np.broadcast_to(head_pattern, (n, 4, 2, 4))
            body = np.broadcast_to(body_pattern, (n, 2, j + 1))
        elif kind == "noise":
            heads = np.zeros((n, 4, 2, 4))
            body = np.zeros((n, 2, j + 1))
        else:
            heads = qpsk((n, 4, 2, 4), rng)
            body = qpsk((n, 2, j + 1), rng)
        shift = 2 * np.pi * freq_hz / BAUD
        level = 0.0 if kind == "noise" else snr_db
        head_rx = received(heads, level, rng, freq_hz if kind == "true" else 0.0)
        body_rx = received(body, level, rng, 0.0)
        if kind == "true":
            # lag-P products rotate by P symbols of offset, which the magnitude ignores
            turn = np.exp(1j * shift * p * np.arange(j + 1))
            body_rx = received(body * turn, snr_db, rng, 0.0)
        ratio, refused = hunt_ratio(head_rx, body_rx, head_pattern, body_pattern)
        ratio[refused] = -1
        for thr in thresholds:
            passes[thr] += int((ratio > thr).sum())
    return passes


def verified(match, k):
    """Verify of rows of head results: k consecutive matches, or k + 1 after one miss (k up to 7), before a second
    miss."""
    passed = np.zeros(match.shape[0], dtype=bool)
    for row in range(match.shape[0]):
        run = 0
        missed = False
        for result in match[row]:
            if result:
                run += 1
                if run >= k + missed:
                    passed[row] = True
                    break
            elif missed or k >= 8:
                break
            else:
                missed = True
                run = 0
    return passed


def chain(rng, snr_db, candidates, hunt_thr, check_thr, k, j=1):
    """False hits among random-data candidates, and how many of them pass the verify on further heads."""
    hits = passes = 0
    head_pattern = qpsk((2, 4), rng)
    for start in range(0, candidates, 100_000):
        n = min(100_000, candidates - start)
        passed = measure_hunt_ratio(rng, snr_db, n, j) > hunt_thr
        count = int(passed.sum())
        hits += count
        if count:
            heads = received(qpsk((count * (2 * k + 1), 2, 4), rng), snr_db, rng)
            ratio, empty = head_ratio(heads, head_pattern)
            match = (ratio > check_thr) & ~empty
            passes += int(verified(match.reshape(count, 2 * k + 1), k).sum())
    return hits, passes


def measure_hunt_ratio(rng, snr_db, n, j):
    head_pattern = qpsk((4, 2, 4), rng)
    body_pattern = qpsk((2, j + 1), rng)
    ratio, refused = hunt_ratio(received(qpsk((n, 4, 2, 4), rng), snr_db, rng),
                                received(qpsk((n, 2, j + 1), rng), snr_db, rng), head_pattern, body_pattern)
    ratio[refused] = -1
    return ratio


def false_lock_bound(hunt_thr, check_thr, k, candidates, j=1):
    q = tail_gauss(check_thr, HEAD_PRODUCTS, 12)
    return candidates * hunt_tail_gauss(hunt_thr, j) * q ** k * (1 + q * (1 - q ** k))


def main(argv=None):
    parser = argparse.ArgumentParser()
    parser.add_argument("--snr", type=float, default=10.43)
    parser.add_argument("--heads", type=int, default=1_000_000)
    parser.add_argument("--candidates", type=int, default=1_000_000)
    parser.add_argument("--hunts", type=int, default=0)
    parser.add_argument("--lanes", type=int, default=128)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--noise", action="store_true", help="hunt and head check on noise alone")
    args = parser.parse_args(argv)
    rng = np.random.default_rng(args.seed)

    if args.noise:
        check = (64, 80, 96)
        hunt = (64, 72, 80, 88, 96, 104)
        heads = measure_head(rng, 0.0, args.heads, check, "noise")
        passes = measure_hunt(rng, 0.0, args.candidates, hunt, 1, "noise")
        print("noise alone")
        for thr in check:
            print(f"CHECK_THR {thr:3d}  match {heads[thr] / args.heads:10.3e}  approximation "
                  f"{tail_gauss(thr, HEAD_PRODUCTS, 12):10.3e}")
        for thr in hunt:
            print(f"HUNT_THR  {thr:3d}  pass  {passes[thr] / args.candidates:10.3e}  approximation "
                  f"{hunt_tail_gauss(thr, 1):10.3e}")
        q = heads[RESET_CHECK_THR] / args.heads
        rate = 1e10 * hunt_tail_gauss(RESET_HUNT_THR, 1) * q ** RESET_K * (1 + q * (1 - q ** RESET_K))
        print(f"reset values: false locks per 1e10 candidates {rate:.3g}, with the measured head match rate and "
              f"the hunt approximation")
        return

    check = (64, 72, 80, 88, 96, 104)
    data = measure_head(rng, args.snr, args.heads, check, "data")
    true = measure_head(rng, args.snr, args.heads, check, "true")
    print("CHECK_THR  data match  closed form  true miss")
    for thr in check:
        print(f"{thr:9d}  {data[thr] / args.heads:10.3e}  {tail_gauss(thr, HEAD_PRODUCTS, 12):11.3e}  "
              f"{1 - true[thr] / args.heads:9.3e}")

    hunt = (56, 64, 72, 80, 88, 96, 104, 112)
    false = measure_hunt(rng, args.snr, args.candidates, hunt, 1, "data")
    true = measure_hunt(rng, args.snr, args.candidates // 10, hunt, 1, "true")
    print("HUNT_THR  false pass  closed form  true miss")
    for thr in hunt:
        print(f"{thr:8d}  {false[thr] / args.candidates:10.3e}  {hunt_tail_gauss(thr, 1):11.3e}  "
              f"{1 - true[thr] / (args.candidates // 10):9.3e}")

    # the product form where false locks are frequent enough to count
    print("HUNT_THR CHECK_THR K  candidates  hits  locks  per candidate  closed form")
    for hunt_thr, check_thr, k in ((64, 64, 2), (72, 64, 2), (64, 80, 2), (64, 64, 3)):
        hits, locks = chain(rng, args.snr, args.candidates, hunt_thr, check_thr, k)
        print(f"{hunt_thr:8d} {check_thr:9d} {k:1d}  {args.candidates:10d}  {hits:4d}  {locks:5d}  "
              f"{locks / args.candidates:13.3e}  {false_lock_bound(hunt_thr, check_thr, k, 1):11.3e}")

    candidates = S_MAX * args.lanes
    bound = false_lock_bound(RESET_HUNT_THR, RESET_CHECK_THR, RESET_K, candidates)
    print(f"reset values, {candidates} candidates per hunt: false lock per hunt at most {bound:.2e}")
    if args.hunts:
        hits, locks = chain(rng, args.snr, args.hunts * candidates, RESET_HUNT_THR, RESET_CHECK_THR, RESET_K)
        print(f"{args.hunts} hunts of {candidates} candidates at the reset values: {hits} false hits, "
              f"{locks} false locks")


if __name__ == "__main__":
    main()

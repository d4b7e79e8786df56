#!/usr/bin/env python3
"""Chance that the step test of the FOE window leaves a clean head out or keeps a head with a quarter step inside it,
under AWGN, at no carrier and at the capture limit, where the carrier turns every lag-1 product by 14.1 degrees."""
import argparse

import numpy as np

# energy of a pilot on the outer ring over the mean symbol energy
PILOT_GAIN = {"qpsk": 1.0, "16qam": 1.8, "64qam": 98 / 42}
LIMIT_TURN = 2 * np.pi * 40960 / 2**20


def stepped(pilots):
    """pilots: (heads, POLS, 4) stripped head samples."""
    products = pilots[..., 1:] * np.conj(pilots[..., :-1])
    apart = np.abs(products.imag) > 2 * products.real
    return apart.all(axis=1).any(axis=-1) & (apart.sum(axis=(1, 2)) == 2)


def rates(fmt, snr, heads, turn, rng):
    noise = (rng.normal(size=(heads, 2, 4)) + 1j * rng.normal(size=(heads, 2, 4))) * np.sqrt(0.5 / 10 ** (snr / 10))
    clean = np.sqrt(PILOT_GAIN[fmt]) * np.exp(1j * turn * np.arange(4))
    # a quarter step against the carrier at head pilot 1, 2 or 3, which lands nearest to the bound
    first = rng.integers(1, 4, size=heads)[:, None, None]
    step = np.where(np.arange(4) >= first, np.exp(-1j * np.pi / 2 * np.sign(turn or 1)), 1)
    return stepped(clean + noise).mean(), 1 - stepped(clean * step + noise).mean()


def main(argv=None):
    parser = argparse.ArgumentParser()
    parser.add_argument("--awgn", nargs="*", default=["qpsk:10.43", "16qam:17.17", "64qam:25.58"], help="format:SNR")
    parser.add_argument("--heads", type=int, default=4_000_000)
    args = parser.parse_args(argv)
    rng = np.random.default_rng(1)
    for item in args.awgn:
        fmt, snr = item.split(":")
        for turn in (0.0, LIMIT_TURN):
            clean, kept = np.mean([rates(fmt, float(snr), 1_000_000, turn, rng)
                                   for _ in range(max(1, args.heads // 1_000_000))], axis=0)
            print(f"AWGN {fmt} at {snr} dB, carrier {np.degrees(turn):.1f} degrees per symbol: clean head left out "
                  f"{clean:.2e}, head with a quarter step kept {kept:.2e}")


if __name__ == "__main__":
    main()

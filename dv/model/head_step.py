#!/usr/bin/env python3
"""Heads whose phase starts after pilot 0 on a channel without steps, and the chance that noise hides a step inside
the head from the pair test of the lds_pll chapter or moves two pilots of a clean head apart, at a carrier offset
that the frequency word carries exactly."""
import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

import channel  # noqa: E402
from bitacc import pll  # noqa: E402
from bitacc.fixed import HEAD_PAIR_SHIFT, HEAD_PILOTS, HEAD_TURN_GAIN, HEAD_TURN_SHIFT, PHASE_MOD  # noqa: E402

# energy of a pilot on the outer ring over the mean symbol energy
PILOT_GAIN = {"qpsk": 1.0, "16qam": 1.8, "64qam": 98 / 42}
BAUD = 51.2e9


def frequency_word(offset_hz):
    return round(offset_hz / BAUD * PHASE_MOD)


def channel_starts(name, snr, superframes):
    case = channel.Case.load(name, snr_db=snr, superframes=superframes)
    received = channel.run(case)
    freq = frequency_word(case.freq_offset_hz)
    starts = []
    for block in range(superframes * case.lanes):
        first = case.stream_offset + block * case.s
        for pol in range(2):
            sent = received.symbols[pol, first:first + HEAD_PILOTS]
            sign_i = np.sign(sent.real).astype(np.int64)
            sign_q = np.sign(sent.imag).astype(np.int64)
            x = received.iq[pol, first:first + HEAD_PILOTS, 0].astype(np.int64)
            y = received.iq[pol, first:first + HEAD_PILOTS, 1].astype(np.int64)
            starts.append(pll.head_start(sign_i * x + sign_q * y, sign_i * y - sign_q * x, freq))
    return np.bincount(starts, minlength=HEAD_PILOTS)


def pair_rates(fmt, snr, pairs, rng, offset_hz=0.0, turned=True):
    """Chances that a clean pair reads apart and that a quarter or half turn between the two pilots reads as
    agreeing either way. Without turned the product is tested as it
    comes, as before the frequency word was taken out."""
    word = frequency_word(offset_hz)
    carrier = np.exp(2j * np.pi * word / PHASE_MOD)
    back = (HEAD_TURN_GAIN - 1j * (word >> HEAD_TURN_SHIFT)) / 2 ** HEAD_PAIR_SHIFT if turned else 1.0
    noise = (rng.normal(size=(pairs, 2)) + 1j * rng.normal(size=(pairs, 2))) * np.sqrt(0.5 / 10 ** (snr / 10))
    pilots = np.sqrt(PILOT_GAIN[fmt]) * np.array([1.0, carrier]) + noise
    product = pilots[:, 1] * np.conj(pilots[:, 0]) * back

    def agree(value):
        return (value.real > 0) & (np.abs(value.imag) < 4 * value.real)

    return (~agree(product)).mean(), agree(1j * product).mean(), agree(-1j * product).mean(), agree(-product).mean()


def main(argv=None):
    parser = argparse.ArgumentParser()
    parser.add_argument("--case", nargs="*", default=["qpsk_impaired:10.43", "qam16_impaired:17.17",
                                                     "qam64_impaired:25.58"], help="case:SNR channels without steps")
    parser.add_argument("--superframes", type=int, default=17)
    parser.add_argument("--awgn", nargs="*", default=["qpsk:10.43", "qpsk:9.8", "16qam:17.17", "16qam:16.54",
                                                     "64qam:25.58", "64qam:22.5"], help="format:SNR")
    parser.add_argument("--offset", type=float, nargs="*", default=[0.0], help="carrier offsets in GHz")
    parser.add_argument("--untuned", action="store_true", help="pair test without the frequency word")
    parser.add_argument("--pairs", type=int, default=20_000_000)
    args = parser.parse_args(argv)

    for item in args.case:
        name, snr = item.split(":")
        starts = channel_starts(name, float(snr), args.superframes)
        print(f"{name} at {snr} dB: {starts.sum()} heads and polarizations, first pilot of the sum 0 to 3: "
              f"{starts.tolist()}")
    rng = np.random.default_rng(1)
    for offset in args.offset:
        for item in args.awgn:
            fmt, snr = item.split(":")
            rates = [pair_rates(fmt, float(snr), 1_000_000, rng, offset * 1e9, not args.untuned)
                     for _ in range(max(1, args.pairs // 1_000_000))]
            false, left, right, half = np.mean(rates, axis=0)
            quarter = max(left, right)
            print(f"AWGN {fmt} at {snr} dB, {offset:g} GHz: clean pair apart {false:.2e}, quarter turn missed "
                  f"{quarter:.2e}, half turn missed {half:.2e}")


if __name__ == "__main__":
    main()

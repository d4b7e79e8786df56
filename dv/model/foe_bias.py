#!/usr/bin/env python3
import argparse
import json
import sys
from multiprocessing import Pool
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

import channel  # noqa: E402
import directed  # noqa: E402
from bitacc import foe, fsync, regs  # noqa: E402

S_MAX = 512
WORDS_PER_RADIAN = 2**20 / (2 * np.pi)


def window_reference(received, window_starts, p):
    """Mean carrier frequency (offset and tone, without the laser walk) between the first and last head."""
    first, last = min(window_starts), max(window_starts)
    last = min(max(last, first + p), received.carrier.size - 1)
    return (received.carrier[last] - received.carrier[first]) / (last - first) * WORDS_PER_RADIAN


def one(settings):
    case = channel.Case(**settings)
    received = directed.transmit(case, {})
    cfg = regs.config_from_case(case, S_MAX)
    records = fsync.run(received.beats, cfg, case.lanes, S_MAX)
    symbols = np.moveaxis(received.beats, 0, 1).reshape(2, -1, 2)

    # heads of every window, to set its reference
    starts = []
    heads_since = []
    for index, record in enumerate(records):
        if record["valid"] and record["hit"]:
            heads_since = []
        if record["valid"] and record["sb_first"]:
            heads_since.append((index, record["start"]))
        starts.append(list(heads_since))
    updates = foe.run(records, symbols, case.lanes, S_MAX)

    out = {"acquire": [], "previous": [], "window": [], "previous_window": []}
    for update in updates:
        window = update["window"]
        heads = [start for index, start in starts[update["index"]]][-window.heads:]
        reference = window_reference(received, heads, case.p)
        if update["rule"] == "acquire":
            # a refined word measures the heads with far products, the last ones of the window
            own = window_reference(received, heads[-window.far:], case.p) if update["refined"] else reference
            out["acquire"].append(update["word"] - own)
            # before the mixed word, an unrefined word was the coarse angle alone
            previous = update["word"] if update["refined"] else foe.clamp(update["coarse_angle"])
            out["previous"].append(previous - own)
        else:
            # estimate of one tracked window with the coarse word at the true value
            if foe.track_gate(window, case.p):
                estimate = previous = foe.refine(int(round(reference)), update["far_angle"], case.p)
            else:
                estimate, previous = update["mixed"], update["coarse_angle"]
            out["window"].append(estimate - reference)
            out["previous_window"].append(previous - reference)
    return out


def summary(values):
    values = np.asarray(values, dtype=float)
    if values.size == 0:
        return "-"
    return f"{np.sqrt((values**2).mean()):.0f} / {np.abs(values).max():.0f}"


def main():
    parser = argparse.ArgumentParser(description="FOE word errors of the bit-accurate model, rms / max in words")
    parser.add_argument("--lanes", type=int, default=8)
    parser.add_argument("--fmt", default="16qam")
    parser.add_argument("--p", type=int, default=64)
    parser.add_argument("--snr", type=float, default=None)
    parser.add_argument("--gain", type=json.loads, default=[0.10, -0.08])
    parser.add_argument("--phase", type=json.loads, default=[0.0, 0.0])
    parser.add_argument("--skews", type=float, nargs="*", default=[0.0])
    parser.add_argument("--linewidth", type=float, default=0.0)
    parser.add_argument("--tone", type=float, default=0.0)
    parser.add_argument("--offsets", type=lambda text: [float(v) for v in text.split(",")], default=[0.0])
    parser.add_argument("--seeds", type=int, default=4, help="SEED 32767 and further seeds from a fixed generator")
    parser.add_argument("--superframes", type=int, default=5)
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()

    seeds = [32767] + [int(v) for v in np.random.default_rng(99).integers(1, 32768, args.seeds - 1)]
    jobs = [dict(fmt=args.fmt, lanes=args.lanes, s=512, p=args.p, seed=seed, superframes=args.superframes,
                 stream_offset=500, snr_db=args.snr, gain_imbalance=args.gain, phase_imbalance_deg=args.phase,
                 skew=skew, linewidth_hz=args.linewidth, tone_hz=args.tone, freq_offset_hz=hz,
                 data_seed=seed + 11, noise_seed=seed + 12, phase_seed=seed + 13)
            for seed in seeds for hz in args.offsets for skew in args.skews]
    with Pool(args.jobs) as pool:
        results = pool.map(one, jobs)

    table = {}
    for out in results:
        for key, values in out.items():
            for position, value in enumerate(values[:2] if key in ("acquire", "previous") else values):
                name = f"{key} {position + 1}" if key in ("acquire", "previous") else key
                table.setdefault(name, []).append(value)
    print(f"runs {len(results)}, seeds {seeds}")
    for name in ("previous 1", "acquire 1", "previous 2", "acquire 2", "previous_window", "window"):
        print(f"{name:16s} {summary(table.get(name, []))}")


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
"""Framing jumps, or first locks, at LANES = 8 with a fixed format, S and P: the time from the event to the first
superframe with data and the FOE words acquired after it, over draws of the recovery stress."""
import argparse
import json
import sys
from multiprocessing import Pool
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

import channel  # noqa: E402
import recovery_stress  # noqa: E402
from bitacc import top  # noqa: E402

LANES = 8


def jump_draw(seed, fmt, s, p, superframe=3, move=0, first_lock=False):
    """Draw seed of the recovery stress with its format, S and P replaced and one framing jump at the given
    superframe in place of its events, the carrier moved by move words at the jump. A first lock has no event."""
    rng = np.random.default_rng(seed + 900000)
    run = recovery_stress.draw(seed, LANES)
    run.update(fmt=fmt, snr_db=round(recovery_stress.ACCEPT_SNR[fmt] - float(rng.uniform(0, 0.5)), 2), s=s, p=p)
    jump = dict(kind="jump", superframe=superframe, offset=int(rng.integers(s * LANES)),
                length=int(rng.integers(65, s * LANES)), move=move)
    run["events"] = [] if first_lock else [jump]
    run["stream_offset"] = int(rng.integers(s * LANES))
    run["superframes"] = 6 if first_lock else superframe + 7
    run["superframes"] = recovery_stress.observed_superframes(run)
    return run


def measure(run):
    cfg, sent, _ = recovery_stress.plan_configs(run)
    beats, bits, pilot, times, _ = recovery_stress.transmit(run, sent)
    result = top.run(beats, np.ones(beats.shape[0], bool), cfg, LANES, recovery_stress.S_MAX, [])
    placed = recovery_stress.sent_positions(run, sent, bits.shape[1])
    verdict = recovery_stress.judge(run, result.frames, result.superframes, bits, pilot, times, sent, placed)
    offset = recovery_stress.IMPAIRMENTS["freq_offset_hz"] / channel.BAUD * 2**20
    carrier = offset + (run["events"][0]["move"] if run["events"] else 0)
    at = times[0] if times else 0
    acquired = [dict(beat=update["index"], heads=update["window"].heads, far=update["window"].far,
                     word_error=round(update["word"] - carrier),
                     mixed_error=round(update["mixed"] - carrier), kept=update["kept"])
                for update in result.foe_updates if update["rule"] == "acquire" and update["index"] * LANES > at]
    if run["events"]:
        recovery = verdict["recoveries"][0]
        data_after, limit = recovery["data_after"], recovery["limit"]
        late = not recovery["interrupted"] and (data_after is None or data_after >= limit)
    else:
        # a first lock is counted from the first input beat
        starts = [frame["stream_symbol"] / LANES for frame in result.frames if not frame["erase"].all()]
        data_after, limit = (starts[0] if starts else None), 3 * run["s"]
        late = data_after is None or data_after >= limit
    # words acquired from far products beyond the alias limit of 2^19/P words
    beyond = [item for item in acquired if item["far"] and abs(item["word_error"]) >= 2**19 // run["p"]]
    return dict(seed=run["seed"], data_after=data_after, limit=limit, late=late, wrong=len(verdict["wrong"]),
                moved=len(verdict["moved"]), acquired=acquired, beyond=bool(beyond))


def one(arguments):
    seed, options = arguments
    recovery_stress.IMPAIRMENTS.update(options.set)
    return measure(jump_draw(seed, options.fmt, options.s, options.p, move=options.move,
                             first_lock=options.first_lock))


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--fmt", choices=list(recovery_stress.ACCEPT_SNR), default="64qam")
    parser.add_argument("--s", type=int, choices=(256, 512), default=256)
    parser.add_argument("--p", type=int, choices=(32, 64, 128), default=128)
    parser.add_argument("--first", type=int, default=0)
    parser.add_argument("--count", type=int, default=40)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--move", type=int, default=0, help="carrier move at the jump in FOE words")
    parser.add_argument("--first-lock", action="store_true", help="no event, the first lock is measured")
    parser.add_argument("--set", type=json.loads, default={}, help="impairments of the stress to replace, as JSON")
    options = parser.parse_args(argv)
    with Pool(options.jobs) as pool:
        rows = pool.map(one, [(seed, options) for seed in range(options.first, options.first + options.count)])
    for row in rows:
        print(json.dumps(row))
    print(f"{options.fmt} S={options.s} P={options.p} move={options.move} set={json.dumps(options.set)} "
          f"{'first lock' if options.first_lock else 'jump'}: "
          f"{sum(row['late'] for row in rows)} late of {len(rows)}, "
          f"{sum(row['wrong'] for row in rows)} wrong segments, {sum(row['moved'] for row in rows)} moved slots, "
          f"{sum(row['beyond'] for row in rows)} draws with an acquired word beyond the alias limit")


if __name__ == "__main__":
    main()

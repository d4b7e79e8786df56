#!/usr/bin/env python3
"""Second FOE word after a lock and the data of the superframes after it, over draws of one directed case's
channel with the noise, data and phase seeds 1000 + i, 2000 + i and 3000 + i."""
import argparse
import dataclasses
import json
import sys
from multiprocessing import Pool
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

import channel  # noqa: E402
import directed  # noqa: E402
from bitacc import foe, fsync, regs  # noqa: E402

S_MAX = directed.S_MAX
WORD_HZ = channel.BAUD / 2**20
FAR_OFF = 8192
PREPARE = foe.prepare


def wrong_segments(frames, received, m, lanes):
    """Segments with more than a quarter of their counted bits wrong and no erasure, as the directed checker."""
    wrong = 0
    for frame in frames:
        s = frame["s"]
        p = frame["cfg"].p if "cfg" in frame else received.case.p
        counted, errors, segment = directed.slot_errors(frame, received, m, p, lanes)
        for pol in range(2):
            bits = np.bincount(segment, counted[pol], minlength=lanes * s // p) * 2 * m
            bad = np.bincount(segment, np.where(counted[pol], errors[pol], 0), minlength=lanes * s // p)
            wrong += int(((bits >= 16) & (4 * bad > bits)).sum())
    return wrong


def forced(error, true):
    """foe.prepare with the second acquisition word and c set to the carrier plus error, to measure pull-in."""
    def second(copy, acquire, *args):
        update = PREPARE(copy, acquire, *args)
        if update is not None and update["rule"] == "acquire" and copy.far:
            update["word"] = update["coarse"] = int(round(true)) + error
        return update
    return second


def one(job):
    name, lanes, index, override, words_only, error = job
    case, events = directed.load(name, lanes)
    case = dataclasses.replace(case, noise_seed=1000 + index, data_seed=2000 + index, phase_seed=3000 + index,
                               **override)
    true = case.freq_offset_hz / WORD_HZ
    foe.prepare = PREPARE if error is None else forced(error, true)
    received = directed.transmit(case, events)
    cfg = regs.config_from_case(case, S_MAX)
    records = fsync.run(received.beats, cfg, lanes, S_MAX)
    updates = foe.run(records, np.moveaxis(received.beats, 0, 1).reshape(2, -1, 2), lanes, S_MAX)
    second = [update for update in updates if update["rule"] == "acquire"][1]
    out = dict(draw=index, word=second["word"] - true, coarse=second["coarse_angle"] - true,
               span=second["span_angle"] / 3 - true, refined=second["refined"])
    if not words_only:
        _, frames, _, _ = directed.simulate(case, received, cfg, lanes)
        out["erased"] = [float(frame["erase"].mean()) for frame in frames]
        out["wrong"] = wrong_segments(frames, received, cfg.m, lanes)
    return out


def summary(rows, words_only):
    for key, label in (("coarse", "coarse angle A_c"), ("span", "span angle A_s/3"), ("word", "second word")):
        errors = np.array([row[key] for row in rows], dtype=float)
        print(f"{label:17s} rms {np.sqrt((errors**2).mean()):.0f}, mean {errors.mean():.0f}, "
              f"max {np.abs(errors).max():.0f}, beyond {FAR_OFF}: {int((np.abs(errors) > FAR_OFF).sum())}")
    coarse = np.array([row["coarse"] for row in rows])
    span = np.array([row["span"] for row in rows])
    print(f"correlation of the A_c and A_s/3 errors {np.corrcoef(coarse, span)[0, 1]:.2f}")
    print(f"refined in {sum(row['refined'] for row in rows)} of {len(rows)} draws")
    if words_only:
        return
    # the first output superframe is the erased one after the lock
    erased = np.array([np.mean(row["erased"][1:]) for row in rows])
    wrong = [row["wrong"] for row in rows]
    print(f"erased share of the later superframes: mean {erased.mean():.3f}, max {erased.max():.3f}, "
          f"draws above 0.1: {int((erased > 0.1).sum())}")
    print(f"draws with unflagged wrong segments: {sum(1 for value in wrong if value)}, segments {sum(wrong)}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("case", nargs="?", default="top_dir_stress_lock_qpsk")
    parser.add_argument("--lanes", type=int, default=8)
    parser.add_argument("--first", type=int, default=0)
    parser.add_argument("--runs", type=int, default=40)
    parser.add_argument("--set", type=json.loads, default={}, help="case fields to replace, as JSON")
    parser.add_argument("--words-only", action="store_true", help="frame sync and FOE only, no data")
    parser.add_argument("--force", type=int, help="second word set to the carrier plus this many words")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--out", type=Path)
    args = parser.parse_args()

    jobs = [(args.case, args.lanes, index, args.set, args.words_only, args.force)
            for index in range(args.first, args.first + args.runs)]
    with Pool(args.jobs) as pool:
        rows = pool.map(one, jobs)
    if args.out:
        args.out.write_text("".join(json.dumps(row) + "\n" for row in rows))
    summary(rows, args.words_only)


if __name__ == "__main__":
    main()

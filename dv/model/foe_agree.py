#!/usr/bin/env python3
"""Agreement check of the FOE references over many windows of one channel. With SHIFT = 0 (the default here) every
tracked window is refined on its own and checked. Draw i uses the noise, data and phase seeds 1000 + i, 2000 + i and
3000 + i."""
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


def keep_raw(symbols, phase):
    # the angles use the raw heads, so the de-rotated data is not needed here
    return symbols


def one(job):
    name, lanes, index, override, shift, force = job
    case, events = directed.load(name, lanes)
    model = dict(case.model)
    model["foe_shift"] = shift
    case = dataclasses.replace(case, noise_seed=1000 + index, data_seed=2000 + index, phase_seed=3000 + index,
                               model=model, **override)
    true = int(round(case.freq_offset_hz / WORD_HZ))
    received = directed.transmit(case, events)
    cfg = regs.config_from_case(case, S_MAX)
    records = fsync.run(received.beats, cfg, lanes, S_MAX)
    derotate = foe.derotate
    vote, relock_vote = foe.vote, foe.relock_vote
    foe.derotate = keep_raw
    if force:
        foe.vote, foe.relock_vote = directed.forced_checks(force)
    try:
        updates = foe.run(records, np.moveaxis(received.beats, 0, 1).reshape(2, -1, 2), lanes, S_MAX)
    finally:
        foe.derotate = derotate
        foe.vote, foe.relock_vote = vote, relock_vote
    rows = []
    previous = 0
    checked = 0
    for update in updates:
        current, previous = previous, update["word"]
        if not update["checked"]:
            continue
        checked += 1
        p = case.p
        far = update["far_angle"]
        right = foe.refine(true, far, p)
        # the reference of the rule before the check: m in an acquisition, c = A_c in tracking
        reference = update["mixed"] if update["rule"] == "acquire" else update["coarse"]
        rows.append(dict(draw=index, rule=update["rule"], heads=update["window"].heads,
                         mixed_error=update["mixed"] - true, coarse_error=update["coarse_angle"] - true,
                         current_error=current - true,
                         before_alias=foe.refine(reference, far, p) != right,
                         disagree=update["disagree"], failed=update["failed"], forced=checked == force,
                         relocked=update["relocked"], retried=update["retried"], mixed=update["mixed"],
                         coarse_angle=update["coarse_angle"], far_angle=far, true=true, p=p,
                         after_alias=not update["failed"] and update["target"] != foe.clamp(right)))
    return rows


def summary(rows):
    count = len(rows)
    if count == 0:
        print("no checked update")
        return
    heads = sorted({row["heads"] for row in rows})
    rules = {rule: sum(row["rule"] == rule for row in rows) for rule in ("acquire", "track")}
    mixed = np.array([row["mixed_error"] for row in rows], dtype=float)
    coarse = np.array([row["coarse_error"] for row in rows], dtype=float)
    print(f"checked updates {count} ({rules['acquire']} acquisitions), heads {heads}")
    print(f"m error rms {np.sqrt((mixed**2).mean()):.0f}, A_c error rms {np.sqrt((coarse**2).mean()):.0f}, "
          f"mean {coarse.mean():.0f}")
    print(f"aliased words under the rule without the check {sum(row['before_alias'] for row in rows)}")
    print(f"references disagree {sum(row['disagree'] for row in rows)}, "
          f"check failed {sum(row['failed'] for row in rows)}, "
          f"failed with a correct reference {sum(row['failed'] and not row['before_alias'] for row in rows)}")
    print(f"aliased words passed by the check {sum(row['after_alias'] for row in rows)}")
    for key, name in (("relocked", "on the tracked word of the old lock"), ("retried", "right after a failure")):
        passed = [row for row in rows if row.get(key)]
        print(f"passed {name} {len(passed)}, aliased {sum(row['after_alias'] for row in passed)}")
    forced = [index for index, row in enumerate(rows) if row.get("forced")]
    if forced:
        # the check that follows a forced failure in the same draw
        after = [rows[index + 1] for index in forced
                 if index + 1 < len(rows) and rows[index + 1]["draw"] == rows[index]["draw"]]
        print(f"forced failures {len(forced)}, checked next {len(after)}, "
              f"failed again {sum(row['failed'] for row in after)}, "
              f"heads of the next check {sorted({row['heads'] for row in after})}, "
              f"aliased next {sum(row['after_alias'] for row in after)}")


def moves(rows):
    """The acquisitions of the rows again, each with a tracked word of an old lock at the carrier less a move of 0 to
    24,576 words in steps of 1,024, both signs, and no other second word. A tracked word of an unmoved carrier is
    exact here, while a real one carries the bias of its refined windows."""
    bands = {"none": [0], "below 8,192 words": range(1024, 8192, 1024), "8,192 to 24,576 words": range(8192, 24577, 1024)}
    acquisitions = [row for row in rows if row["rule"] == "acquire"]
    for name, steps in bands.items():
        cases = failed = failed_before = aliased = 0
        for row in acquisitions:
            mixed, coarse_angle, far, p = row["mixed"], row["coarse_angle"], row["far_angle"], row["p"]
            right = foe.clamp(foe.refine(row["true"], far, p))
            before = foe.vote(mixed, coarse_angle, 0, False, far, p)
            for step in steps:
                for sign in (1, -1) if step else (1,):
                    chosen = before
                    if chosen is None:
                        chosen = foe.relock_vote(mixed, row["true"] - sign * step, far, p)
                    cases += 1
                    failed_before += before is None
                    failed += chosen is None
                    aliased += chosen is not None and before is None and foe.clamp(chosen) != right
        print(f"move {name}: cases {cases}, failed {failed_before} without the tracked word and {failed} with it, "
              f"aliased words passed on it {aliased}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("case", nargs="?", default="top_dir_stress_alias_16qam")
    parser.add_argument("--lanes", type=int, default=8)
    parser.add_argument("--first", type=int, default=0)
    parser.add_argument("--runs", type=int, default=20)
    parser.add_argument("--superframes", type=int, default=60)
    parser.add_argument("--set", type=json.loads, default={}, help="case fields to replace, as JSON")
    parser.add_argument("--shift", type=int, default=0, help="FOE.SHIFT of the run")
    parser.add_argument("--force-fail", type=int, default=0,
                        help="force the check of this checked window of every draw to fail, counted from 1")
    parser.add_argument("--moves", action="store_true",
                        help="also check every acquisition with the tracked word of an old lock after a carrier move")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--out", type=Path)
    args = parser.parse_args()

    override = dict(superframes=args.superframes, **args.set)
    jobs = [(args.case, args.lanes, index, override, args.shift, args.force_fail)
            for index in range(args.first, args.first + args.runs)]
    rows = []
    with Pool(args.jobs) as pool:
        for part in pool.imap(one, jobs):
            rows += part
            if args.out:
                with args.out.open("a") as handle:
                    handle.write("".join(json.dumps(row) + "\n" for row in part))
    summary(rows)
    if args.moves:
        moves(rows)


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
"""Segments that the lane lock detector and the departure check erase, measured through the bit-accurate model with
each on and off: the erasures they add on clean traffic, and the unflagged wrong segments of the recovery stress
draws."""
import argparse
import json
import math
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

import directed  # noqa: E402
import recovery_stress  # noqa: E402
from bitacc import demap, pll, regs, slip, top  # noqa: E402
from bitacc.fixed import Config  # noqa: E402

CASES = {"qpsk": "top_dir_accept_qpsk", "16qam": "top_accept_16qam", "64qam": "top_dir_accept_64qam"}
# output superframes before this one still hold lanes that pull in after the lock
STEADY_FROM = 4


def clean_frames(name, lanes, detect, held=True, **changes):
    case, events = directed.load(name, lanes)
    for key, value in changes.items():
        setattr(case, key, value)
    received = directed.transmit(case, events)
    cfg = regs.config_from_case(case, directed.S_MAX)
    top.Back.lock_detect = detect
    pll.Lanes.held = held
    try:
        _, frames, _, _ = directed.simulate(case, received, cfg, lanes)
    finally:
        top.Back.lock_detect = True
        pll.Lanes.held = True
    return case, frames


def opening_erased(frame, p, lanes):
    return frame["erase"].reshape(2, lanes, frame["s"])[..., ::p].astype(bool)


def added(name, lanes, rule="detect", **changes):
    """Segments erased with the detector, or with its held flags, and not without, in steady state and in the
    pull-in after the lock."""
    if rule == "held":
        case, on = clean_frames(name, lanes, True, **changes)
        _, off = clean_frames(name, lanes, True, held=False, **changes)
    else:
        case, on = clean_frames(name, lanes, True, **changes)
        _, off = clean_frames(name, lanes, False, **changes)
    result = dict(steady=0, steady_segments=0, pull_in=0, pull_in_segments=0, removed=0)
    for index, (with_detector, without) in enumerate(zip(on, off)):
        if with_detector["first_after_lock"]:
            continue
        erased_on = opening_erased(with_detector, case.p, lanes)
        erased_off = opening_erased(without, case.p, lanes)
        part = "steady" if index >= STEADY_FROM else "pull_in"
        result[part] += int((erased_on & ~erased_off).sum())
        result[part + "_segments"] += int((~erased_off).sum())
        result["removed"] += int((erased_off & ~erased_on).sum())
    return result


def false_erasures(args):
    """Clean traffic at the acceptance SNR and 0.5 dB below, every format and P, or with --held QPSK at 10.43 and
    9.8 dB with the held flags against the count alone."""
    chosen = {"qpsk": CASES["qpsk"]} if args.held else CASES
    for fmt, name in chosen.items():
        for p in args.p:
            for margin in ((0.0, 0.63) if args.held else (0.0, 0.5)):
                snr = round(recovery_stress.ACCEPT_SNR[fmt] - margin, 2)
                totals = dict(steady=0, steady_segments=0, pull_in=0, pull_in_segments=0, removed=0)
                for seed in args.seeds:
                    result = added(name, args.lanes, "held" if args.held else "detect", superframes=args.superframes,
                                   p=p, snr_db=snr, data_seed=seed, noise_seed=seed + 1, phase_seed=seed + 2)
                    for key in totals:
                        totals[key] += result[key]
                print(f"{fmt} P={p} {snr} dB: steady state {totals['steady']} added of "
                      f"{totals['steady_segments']} unerased segments, pull-in {totals['pull_in']} of "
                      f"{totals['pull_in_segments']}, {totals['removed']} erasures removed", flush=True)
    if args.held:
        return
    case, on = clean_frames("top_dir_qpsk_erasure", 8, True)
    _, off = clean_frames("top_dir_qpsk_erasure", 8, False)
    print(f"top_dir_qpsk_erasure: {directed.erased_segments(on[1:-1], case.p, 8)} erased with the detector, "
          f"{directed.erased_segments(off[1:-1], case.p, 8)} without", flush=True)


class Departures:
    """Counts the departed lanes and the erased last segments of every superframe that the lanes run, of the first
    after a lock only when asked, and keeps the offset of every sample from its group median and from the mean of
    the other lanes of its group."""

    def __init__(self, after_lock=False):
        self.after_lock = after_lock
        self.departed = self.restarted = self.scattered = self.flagged = self.added = self.pull_in = self.sampled = 0
        self.age = {}
        self.median_offsets = []
        self.others_offsets = []
        self.run = pll.Lanes.run

    def __enter__(self):
        counter = self

        def run(lanes, r, head, cfg, s, first_after_lock, *rest, **named):
            out = counter.run(lanes, r, head, cfg, s, first_after_lock, *rest, **named)
            counter.age[id(lanes)] = 0 if first_after_lock else counter.age.get(id(lanes), STEADY_FROM) + 1
            if counter.after_lock or not first_after_lock:
                counter.departed += int(lanes.departed.sum())
                counter.restarted += int(lanes.restarted.sum())
                counter.scattered += int((lanes.restarted & lanes.scattered).sum())
                counter.flagged += int(lanes.flagged.sum())
                detector = pll.lock_flags(lanes.error, cfg.fmt, cfg.p).any(axis=-1)
                counter.added += int((lanes.flagged & ~detector).sum())
                if counter.age[id(lanes)] < STEADY_FROM:
                    counter.pull_in += int((lanes.flagged & ~detector).sum())
                counter.sampled += lanes.departed.size
                sample = lanes.sample
                group = min(lanes.lanes, pll.DRIFT_GROUP)
                sums = np.repeat(sample.reshape(2, -1, group).sum(axis=-1), group, axis=-1)
                counter.median_offsets.append((sample - lanes.group_centre).ravel())
                counter.others_offsets.append((sample - (sums - sample) / (group - 1)).ravel())
            return out

        pll.Lanes.run = run
        return self

    def __exit__(self, *exc):
        pll.Lanes.run = self.run


def with_drift_check(enabled, work):
    pll.Lanes.drift_check = enabled
    try:
        return work()
    finally:
        pll.Lanes.drift_check = True


def departures(args):
    """Departed lanes and the erasures they add on clean 16-QAM and 64-QAM traffic at the acceptance SNR, and the
    unflagged wrong segments of the stress draws given with --first, with and without the departure check."""
    for fmt, name in (("16qam", "top_accept_16qam"), ("64qam", "top_dir_accept_64qam")):
        snr = recovery_stress.ACCEPT_SNR[fmt]
        for p in args.p:
            counter = Departures()
            totals = dict(steady=0, steady_segments=0, pull_in=0, pull_in_segments=0, removed=0)
            for seed in args.seeds:
                changes = dict(superframes=args.superframes, p=p, snr_db=snr, data_seed=seed, noise_seed=seed + 1,
                               phase_seed=seed + 2)
                with counter:
                    case, on = with_drift_check(True, lambda: clean_frames(name, args.lanes, True, **changes))
                _, off = with_drift_check(False, lambda: clean_frames(name, args.lanes, True, **changes))
                for index, (with_check, without) in enumerate(zip(on, off)):
                    if with_check["first_after_lock"]:
                        continue
                    erased_on = opening_erased(with_check, case.p, args.lanes)
                    erased_off = opening_erased(without, case.p, args.lanes)
                    part = "steady" if index >= STEADY_FROM else "pull_in"
                    totals[part] += int((erased_on & ~erased_off).sum())
                    totals[part + "_segments"] += int((~erased_off).sum())
                    totals["removed"] += int((erased_off & ~erased_on).sum())
            print(f"{fmt} P={p} {snr} dB: {counter.departed} departed and {counter.flagged} flagged of "
                  f"{counter.sampled} sub-blocks, steady state {totals['steady']} added of "
                  f"{totals['steady_segments']} unerased segments, pull-in "
                  f"{totals['pull_in']} of {totals['pull_in_segments']}, {totals['removed']} erasures removed",
                  flush=True)


def departure_rates(args):
    """Departed lanes and erased last segments on clean traffic at the acceptance SNR, without the run with the
    check off, and the sub-blocks whose sample lies beyond each of a few bounds in MHz from its group median and from
    the mean of the other lanes of its group."""
    words_per_mhz = 2**20 / 51.2e3
    names = {"16qam": "top_accept_16qam", "64qam": "top_dir_accept_64qam"}
    for fmt in args.fmt:
        name = names[fmt]
        snr = recovery_stress.ACCEPT_SNR[fmt]
        for p in args.p:
            counter = Departures()
            seeds = []
            with counter:
                for seed in args.seeds:
                    before = counter.departed
                    clean_frames(name, args.lanes, True, superframes=args.superframes, p=p, snr_db=snr,
                                 data_seed=seed, noise_seed=seed + 1, phase_seed=seed + 2)
                    if counter.departed > before:
                        seeds.append(f"{seed}: {counter.departed - before}")
            median = np.abs(np.concatenate(counter.median_offsets)) / 256 / words_per_mhz
            others = np.abs(np.concatenate(counter.others_offsets)) / 256 / words_per_mhz
            beyond = ", ".join(f"{bound}: {int((median > bound).sum())} / {int((others > bound).sum())}"
                               for bound in args.bounds)
            print(f"{fmt} P={p} {snr} dB LANES={args.lanes} seeds {len(args.seeds)}: {counter.departed} departed, "
                  f"{counter.restarted} restarted ({counter.scattered} from the window) and "
                  f"{counter.flagged} flagged ({counter.added} in lanes without a flag of the lock detector, "
                  f"{counter.pull_in} of them in the first {STEADY_FROM - 1} superframes after the lock) of "
                  f"{counter.sampled} sub-blocks, departures per seed {', '.join(seeds) or 'none'}, rms offset from the "
                  f"median "
                  f"{np.sqrt((median ** 2).mean()):.1f} MHz, beyond MHz (median / others) {beyond}", flush=True)


def poisson_interval(count, trials):
    """Exact 95 % interval of a rate from count events in trials."""
    from scipy.stats import chi2
    low = chi2.ppf(0.025, 2 * count) / 2 / trials if count else 0.0
    return low, chi2.ppf(0.975, 2 * count + 2) / 2 / trials


def last_segments(case, received, frames, lanes):
    """Per output superframe (POLS, LANES): the last segment holds more than a quarter of its data bits wrong, by
    the hard decisions of the demapper input, which an erasure does not clear, and its opening slot is erased."""
    cfg = regs.config_from_case(case, directed.S_MAX)
    m = cfg.m
    rows = []
    for frame in frames:
        s = frame["s"]
        p = case.p
        count = s * lanes
        start = frame["stream_symbol"]
        value = frame["value"].reshape(2, count, 2)
        decided = np.concatenate([demap.metrics(value[..., 0], cfg.g, m), demap.metrics(value[..., 1], cfg.g, m)],
                                 axis=-1) < 0
        sent = received.bits[:, start:start + count, :2 * m].astype(bool)
        data = ~frame["pilot"].reshape(count) & ~received.pilot[start:start + count]
        errors = (decided != sent).sum(axis=-1).reshape(2, lanes, s)[..., s - p:]
        counted = np.broadcast_to(data.reshape(lanes, s)[:, s - p:], errors.shape)
        wrong = 4 * np.where(counted, errors, 0).sum(axis=-1) > counted.sum(axis=-1) * 2 * m
        erased = frame["erase"].reshape(2, lanes, s)[..., s - p].astype(bool)
        rows.append((wrong, erased))
    return rows


def audit_seed(name, fmt, p, seed, lanes, superframes, ki):
    """One clean channel at the acceptance SNR: per superframe after the first after a lock and per lane, the
    offset of the sample from its group median, the departure, restart and flag bits with the cause of each flag,
    the flag of the lock detector, and whether the last segment held more than a quarter of its bits wrong and
    whether it was erased."""
    case, events = directed.load(name, lanes)
    for key, value in dict(superframes=superframes, p=p, snr_db=recovery_stress.ACCEPT_SNR[fmt], data_seed=seed,
                           noise_seed=seed + 1, phase_seed=seed + 2).items():
        setattr(case, key, value)
    if ki is not None:
        case.model = dict(case.model, ki_shift=ki)
    received = directed.transmit(case, events)
    cfg = regs.config_from_case(case, directed.S_MAX)
    states = []
    original = pll.Lanes.run

    def run(lanes_model, *rest, **named):
        prior = lanes_model.departed.copy()
        out = original(lanes_model, *rest, **named)
        offset = lanes_model.sample - lanes_model.group_centre
        states.append(dict(offset=offset, prior=prior, departed=lanes_model.departed.copy(),
                           restarted=lanes_model.restarted.copy(), flagged=lanes_model.flagged.copy(),
                           repeat=lanes_model.departed & prior,
                           far=lanes_model.departed & pll.far_lanes(lanes_model.sample, lanes_model.group_centre),
                           group=pll.unsettled_lanes(lanes_model.departed),
                           detector=pll.lock_flags(lanes_model.error, cfg.fmt, p).any(axis=-1)))
        return out

    pll.Lanes.run = run
    try:
        _, frames, _, _ = directed.simulate(case, received, cfg, lanes)
    finally:
        pll.Lanes.run = original
    rows = []
    for index, (frame, state, (wrong, erased)) in enumerate(zip(frames, states,
                                                                last_segments(case, received, frames, lanes))):
        if frame["first_after_lock"]:
            continue
        rows.append(dict({key: value.astype(int).ravel().tolist() for key, value in state.items()},
                         wrong=wrong.astype(int).ravel().tolist(), erased=erased.astype(int).ravel().tolist(),
                         index=index))
    return rows


def audit_totals(rows, rule=None):
    """Flags beyond the lock detector, false ones among them, and last segments left wrong, for the flags of the
    model or for rule(row) giving other flags from the same samples."""
    totals = dict(blocks=0, flagged=0, false=0, caught=0, first=0, first_wrong=0, wrong_left=0, wrong_any=0,
                  restarted=0, departed=0, square=0.0)
    for row in rows:
        detector = np.array(row["detector"], bool)
        flagged_model = np.array(row["flagged"], bool)
        flagged = flagged_model if rule is None else rule(row)
        wrong = np.array(row["wrong"], bool)
        # the erasure of the segment without the departure check, then with the flags asked for
        erased = np.array(row["erased"], bool) & ~(flagged_model & ~detector)
        erased = erased | flagged
        first = np.array(row["departed"], bool) & ~np.array(row["prior"], bool)
        added = flagged & ~detector
        totals["blocks"] += wrong.size
        totals["flagged"] += int(added.sum())
        totals["false"] += int((added & ~wrong).sum())
        totals["caught"] += int((added & wrong).sum())
        totals["first"] += int(first.sum())
        totals["first_wrong"] += int((first & wrong & ~erased).sum())
        totals["wrong_left"] += int((wrong & ~erased).sum())
        totals["wrong_any"] += int(wrong.sum())
        totals["restarted"] += int(np.array(row["restarted"], bool).sum())
        totals["departed"] += int(np.array(row["departed"], bool).sum())
        totals["square"] += float((np.array(row["offset"], float) ** 2).sum())
    return totals


def audit_line(label, totals):
    low, high = poisson_interval(totals["false"], totals["blocks"])
    rate = totals["false"] / max(totals["blocks"], 1)
    rms = np.sqrt(totals["square"] / max(totals["blocks"], 1)) / 256 * 51.2e3 / 2**20
    return (f"{label}: {totals['blocks']} sub-blocks, sample offset {rms:.1f} MHz rms, {totals['departed']} departed, "
            f"{totals['restarted']} restarted, {totals['flagged']} flagged "
            f"beyond the lock detector, {totals['false']} of them false ({rate:.2e}, 95 % {low:.2e} to {high:.2e}) "
            f"and {totals['caught']} on wrong segments, {totals['first']} first departures, {totals['first_wrong']} "
            f"of them left wrong, {totals['wrong_left']} last segments left wrong of {totals['wrong_any']} wrong")


def departure_audit(args):
    """Last segments that the departure check erases on clean traffic at the acceptance SNR, split into segments
    that held wrong bits and segments that did not (false erasures), and last segments left wrong without
    erasure, those after a first departure apart. With --out every seed adds one line of raw rows."""
    names = {"16qam": "top_accept_16qam", "64qam": "top_dir_accept_64qam"}
    handle = open(args.out, "a") if args.out else None
    for fmt in args.fmt:
        for p in args.p:
            rows = []
            for seed in args.seeds:
                found = audit_seed(names[fmt], fmt, p, seed, args.lanes, args.superframes, args.ki)
                rows += found
                if handle:
                    handle.write(json.dumps(dict(fmt=fmt, p=p, seed=seed, lanes=args.lanes, ki=args.ki,
                                                 rows=found)) + "\n")
                    handle.flush()
            ki = args.ki if args.ki is not None else "case"
            print(audit_line(f"{fmt} P={p} LANES={args.lanes} KI={ki} seeds {len(args.seeds)}", audit_totals(rows)),
                  flush=True)


def stress_audit(args):
    """First departures, flags and unflagged wrong segments of the recovery stress draws given with --first, with
    the departure check on."""
    for seed in range(args.first, args.first + args.count):
        counts = dict(first=0, departed=0, flagged=0, sampled=0)
        original = pll.Lanes.run

        def run(lanes, *rest, **named):
            prior = lanes.departed.copy()
            out = original(lanes, *rest, **named)
            counts["first"] += int((lanes.departed & ~prior).sum())
            counts["departed"] += int(lanes.departed.sum())
            counts["flagged"] += int(lanes.flagged.sum())
            counts["sampled"] += lanes.departed.size
            return out

        pll.Lanes.run = run
        try:
            drawn, verdict = recovery_stress.one(seed, args.lanes)
        finally:
            pll.Lanes.run = original
        late = verdict["late"]
        print(f"seed {seed} {drawn['fmt']} P={drawn['p']}: {counts['sampled']} lane superframes, {counts['first']} "
              f"first departures, {counts['departed']} departures, {counts['flagged']} last segments flagged, "
              f"{len(verdict['wrong'])} unflagged wrong, {len(late)} late", flush=True)


def departures_at(args):
    """Departed lanes of one acceptance case file, as it stands or with other seeds, for LANES = 128."""
    for seed in args.case_seeds or [None]:
        case, events = directed.load(args.case, args.lanes)
        if seed is not None:
            case.data_seed, case.noise_seed, case.phase_seed = seed, seed + 1, seed + 2
        received = directed.transmit(case, events)
        cfg = regs.config_from_case(case, directed.S_MAX)
        with Departures() as counter:
            directed.simulate(case, received, cfg, args.lanes)
        print(f"{args.case} LANES={args.lanes} seeds {case.data_seed}: {counter.departed} departed and "
              f"{counter.flagged} flagged of {counter.sampled} sub-blocks", flush=True)


def segment_verdicts(case, received, frames, lanes, counts=False):
    """Per output superframe after the first after a lock: every segment (POLS, LANES, N) that holds more than a
    quarter of its counted data bits wrong by the hard decisions of the demapper input, and whether its opening slot
    is erased. With counts, the wrong and counted bits of every segment follow."""
    cfg = regs.config_from_case(case, directed.S_MAX)
    rows = []
    for frame in frames:
        if frame["first_after_lock"]:
            continue
        p = frame["cfg"].p if "cfg" in frame else case.p
        errors, bits = segment_errors(frame, received, cfg, lanes, p)
        wrong = (bits >= 16) & (4 * errors > bits)
        erased = frame["erase"].reshape(2, lanes, frame["s"])[..., ::p].astype(bool)
        rows.append((wrong, erased, errors, bits) if counts else (wrong, erased))
    return rows


def segment_errors(frame, received, cfg, lanes, p):
    """Wrong and counted data bits of every segment (POLS, LANES, N) of one output superframe, by the hard decisions
    of the demapper input."""
    s = frame["s"]
    count = s * lanes
    start = frame["stream_symbol"]
    value = frame["value"].reshape(2, count, 2)
    decided = np.concatenate([demap.metrics(value[..., 0], cfg.g, cfg.m),
                              demap.metrics(value[..., 1], cfg.g, cfg.m)], axis=-1) < 0
    sent = received.bits[:, start:start + count, :2 * cfg.m].astype(bool)
    data = ~frame["pilot"].reshape(count) & ~received.pilot[start:start + count]
    errors = (decided != sent).sum(axis=-1).reshape(2, lanes, s // p, p)
    counted = np.broadcast_to(data.reshape(lanes, s // p, p), errors.shape)
    return np.where(counted, errors, 0).sum(axis=-1), counted.sum(axis=-1) * 2 * cfg.m


def tight_rule(args):
    """Wrong segments left without erasure and erased segments of a case, with the loose pilots and the 64-QAM end
    bounds of lds_slip and without them, or with the drift rule and without it (--drift)."""
    switch = "drift_rule" if args.drift else "tight"
    changes = json.loads(args.set) if args.set else {}
    draws = [("seed", seed) for seed in args.case_seeds or []]
    draws += [("noise seed", seed) for seed in args.noise_seeds or []]
    for kind, seed in draws or [("seed", None)]:
        found = {}
        for enabled in (False, True):
            case, events = directed.load(args.case, args.lanes)
            for key, value in changes.items():
                setattr(case, key, value)
            if kind == "noise seed":
                case.noise_seed = seed
            elif seed is not None:
                case.data_seed, case.noise_seed, case.phase_seed = seed, seed + 1, seed + 2
            received = directed.transmit(case, events)
            cfg = regs.config_from_case(case, directed.S_MAX)
            setattr(slip, switch, enabled)
            try:
                _, frames, _, _ = directed.simulate(case, received, cfg, args.lanes)
            finally:
                setattr(slip, switch, True)
            rows = segment_verdicts(case, received, frames, args.lanes, counts=True)
            left = [(index, *map(int, where)) for index, (wrong, erased, _, _) in enumerate(rows)
                    for where in np.argwhere(wrong & ~erased)]
            # unerased with 1/16 to a quarter of their bits wrong
            partly = sum(int((~wrong & ~erased & (bits >= 16) & (16 * errors >= bits)).sum())
                         for wrong, erased, errors, bits in rows)
            found[enabled] = (left, sum(int(row[1].sum()) for row in rows),
                              sum(row[1].size for row in rows), sum(row[1][..., 0].size for row in rows), rows, partly)
        # segments that the rule adds, judged on the run without it
        added = [(on[1] & ~row[1], row) for on, row in zip(found[True][4], found[False][4])]
        right = sum(int((new & ~row[0]).sum()) for new, row in added)
        # and by their share of wrong bits: under 2 %, under 1/16
        clean = sum(int((new & (50 * row[2] < row[3])).sum()) for new, row in added)
        fine = sum(int((new & (16 * row[2] < row[3])).sum()) for new, row in added)
        blocks = sum(int(new.any(axis=-1).sum()) for new, _ in added)
        print(f"{args.case} LANES={args.lanes} {kind} {seed if seed is not None else case.data_seed}: "
              f"{found[True][3]} sub-blocks, {found[True][2]} segments; without the rule {len(found[False][0])} wrong "
              f"left {found[False][0]}, {found[False][1]} erased; with it {len(found[True][0])} wrong left "
              f"{found[True][0]}, {found[True][1]} erased, {right} of the added segments right, {fine} under 1/16 "
              f"and {clean} under 2 % of their bits wrong, in {blocks} sub-blocks; unerased with 1/16 to 1/4 of their "
              f"bits wrong {found[False][5]} without the rule and {found[True][5]} with it", flush=True)


def reference_loss(args):
    """The misfit reference R of every superframe of a case, with the silences of --silences (stream symbol, length)
    added and without them, beside the plain misfit sum of the reference lanes over every symbol, the mean misfit
    per segment position of the reference lanes and of their kept sums from the third superframe on, and the
    segments that leave wrong without erasure."""
    changes = json.loads(args.set) if args.set else {}
    for silences in ([], json.loads(args.silences)):
        fits = []
        reference = slip.fit_reference

        def logged(fit, p):
            fits.append((np.asarray(fit, dtype=np.int64), p))
            return reference(fit, p)

        case, events = directed.load(args.case, args.lanes)
        for key, value in changes.items():
            setattr(case, key, value)
        events["silences"] = events.get("silences", []) + silences
        received = directed.transmit(case, events)
        cfg = regs.config_from_case(case, directed.S_MAX)
        slip.fit_reference = logged
        try:
            _, frames, _, _ = directed.simulate(case, received, cfg, args.lanes)
        finally:
            slip.fit_reference = reference
        rows = segment_verdicts(case, received, frames, args.lanes)
        left = [(index, *map(int, where)) for index, (wrong, erased) in enumerate(rows)
                for where in np.argwhere(wrong & ~erased)]
        group, keep = slip.reference_shape(args.lanes)
        drop = (group - keep) // 2
        print(f"{args.case} LANES={args.lanes} silences {events['silences']}: {len(left)} wrong left {left}")
        for index, (fit, p) in enumerate(fits):
            plain = fit[:, :group].sum(axis=(1, 2))
            print(f"  superframe {index}: R {reference(fit, p).tolist()}, sum of every symbol {plain.tolist()}")
        steady = [(fit[:, :group].reshape(2, group, -1, p).sum(axis=-1), p) for fit, p in fits[2:]]
        if steady and all(p == steady[0][1] and sums.shape == steady[0][0].shape for sums, p in steady):
            every = np.mean([sums.mean(axis=(0, 1)) / p for sums, p in steady], axis=0)
            kept = np.mean([np.sort(sums, axis=1)[:, drop:group - drop].mean(axis=(0, 1)) / p
                            for sums, p in steady], axis=0)
            print(f"  mean misfit per segment from superframe 2 on, every sum {np.round(every, 2).tolist()}, "
                  f"kept sums {np.round(kept, 2).tolist()}", flush=True)


def drift_stress(args):
    for seed in range(args.first, args.first + args.count):
        found = {}
        for enabled in (False, True):
            with Departures(after_lock=True) as counter:
                run, verdict = with_drift_check(enabled, lambda: recovery_stress.one(seed, args.lanes))
            found[enabled] = (verdict["wrong"], counter.departed, len(verdict["late"]), counter.flagged)
        print(f"seed {seed} {run['fmt']} P={run['p']}: without the departure check {len(found[False][0])} unflagged "
              f"wrong, {found[False][2]} late, with it {len(found[True][0])} unflagged wrong, {found[True][2]} late, "
              f"{found[True][1]} departed lanes, {found[True][3]} last segments flagged", flush=True)


def stress(args):
    handle = open(args.out, "a") if args.out else None
    for seed in range(args.first, args.first + args.count):
        counts = {}
        for detect in (False, True):
            top.Back.lock_detect = detect
            try:
                run, verdict = recovery_stress.one(seed, args.lanes)
            finally:
                top.Back.lock_detect = True
            counts["on" if detect else "off"] = verdict["wrong"]
        line = dict(seed=seed, fmt=run["fmt"], p=run["p"], s=run["s"], off=counts["off"], on=counts["on"])
        print(f"seed {seed} {run['fmt']} P={run['p']}: {len(counts['off'])} unflagged wrong without the detector, "
              f"{len(counts['on'])} with it", flush=True)
        if handle:
            handle.write(json.dumps(line) + "\n")
            handle.flush()


def summary(paths):
    lines = [json.loads(line) for path in paths for line in open(path)]
    print(f"{len(lines)} draws")
    for fmt in CASES:
        for p in (32, 64, 128):
            chosen = [line for line in lines if line["fmt"] == fmt and line["p"] == p]
            if not chosen:
                continue
            off = [item for line in chosen for item in line["off"]]
            on = [item for line in chosen for item in line["on"]]
            print(f"{fmt} P={p}: {len(chosen)} draws, without the detector {len(off)} wrong segments "
                  f"({sum(item[3] == 0 for item in off)} of them segment 0) in "
                  f"{sum(bool(line['off']) for line in chosen)} draws, with it {len(on)} "
                  f"({sum(item[3] == 0 for item in on)}) in {sum(bool(line['on']) for line in chosen)} draws")


def turning_lanes(seed, p, snr_db, lanes=128, s=512, superframes=4, spread=(3000, 26000)):
    """QPSK lanes of both polarizations through the bit-accurate lanes, each a fixed offset of 3,000 to 26,000 words
    from its carrier with laser phase noise, the first superframe after a lock and the rest from their own seeds.
    Returns per superframe the flags with and without the held rule, the counts, and per segment whether it turns
    and is wrong (the lane moves by more than an eighth of a turn over the segment, and more than a quarter of its
    symbols lie off the quarter its opening pilot reads, with the closing pilot reading the same quarter, so that the
    pilot rules cannot see it), whether the lane has settled by its last quarter, and the turn of the lane over the
    segment. The turn keeps out segments whose single opening pilot was read wrong by noise."""
    rng = np.random.default_rng(seed)
    cfg = Config(fmt=0, p_sel={32: 0, 64: 1, 128: 2}[p])
    sigma = math.sqrt(1 / 10 ** (snr_db / 10))
    walk = math.sqrt(2 * math.pi * 1e6 / 51.2e9)
    offset = rng.uniform(*spread, size=(2, lanes)) * rng.choice([-1, 1], size=(2, lanes))
    start = rng.uniform(0, 2 * math.pi, size=(2, lanes))
    held, plain = pll.Lanes(lanes), pll.Lanes(lanes)
    plain.held = False
    quarter = math.pi / 2
    result = []
    for number in range(superframes):
        sent = (2 * rng.integers(0, 2, size=(2, lanes, s, 2)) - 1) @ np.array([1, 1j])
        carrier = start[..., None] + np.cumsum(rng.normal(0, walk, size=(2, lanes, s)), axis=-1) \
            + 2 * math.pi * offset[..., None] * np.arange(s) / 2**20
        start = carrier[..., -1] + rng.normal(0, 0.3, size=(2, lanes))
        noise = sigma * (rng.normal(size=sent.shape) + 1j * rng.normal(size=sent.shape))
        received = 64 * (sent * np.exp(1j * carrier) + noise)
        r = np.clip(np.floor(np.stack([received.real, received.imag], axis=-1) + 0.5), -512, 511).astype(np.int64)
        head = np.round((carrier[..., 0] + rng.normal(0, 0.05, size=(2, lanes))) * 2**20 / (2 * math.pi))
        head = head.astype(np.int64) % 2**20
        z, _ = held.run(r, head, cfg, s, number == 0, 0)
        plain.run(r, head, cfg, s, number == 0, 0)
        phase = np.angle((z[..., 0] + 1j * z[..., 1]) * np.conj(sent))
        opening = np.round(phase[..., ::p] / quarter)
        closing = np.concatenate([opening[..., 1:], np.round(phase[..., -1:] / quarter)], axis=-1)
        relative = (phase.reshape(2, lanes, -1, p) - opening[..., None] * quarter + math.pi) % (2 * math.pi) - math.pi
        unwrapped = np.unwrap(phase, axis=-1).reshape(2, lanes, -1, p)
        edge = max(p // 4, 8)
        turn = np.abs(unwrapped[..., -8:].mean(axis=-1) - unwrapped[..., :8].mean(axis=-1))
        wrong = (np.abs(relative) > math.pi / 4).mean(axis=-1) > 0.25
        result.append(dict(first=number == 0, held=held.lock.copy(), plain=plain.lock.copy(),
                           count=pll.lock_counts(held.error, 0, p),
                           hidden=wrong & (closing == opening) & (turn > math.pi / 4),
                           settled=np.abs(unwrapped[..., -1] - unwrapped[..., -edge]) < math.pi / 8, turn=turn))
    return result


def turning(args):
    """Wrong segments of turning QPSK lanes left without a flag with the held rule and without it, the counts of
    segments over which a lane turns by a quarter or more, against the clear limit, and the flags on lanes without an
    offset, from the second superframe after the lock on."""
    for p in args.p:
        for snr in args.snr:
            totals = dict(hidden=0, partly=0, missed_plain=0, missed_held=0, partly_plain=0, partly_held=0)
            calm = []
            for seed in args.seeds:
                for frame in turning_lanes(seed, p, snr, superframes=args.superframes):
                    if frame["first"]:
                        continue
                    hidden, partly = frame["hidden"], frame["hidden"] & frame["settled"]
                    totals["hidden"] += int(hidden.sum())
                    totals["partly"] += int(partly.sum())
                    for rule in ("plain", "held"):
                        totals["missed_" + rule] += int((hidden & ~frame[rule]).sum())
                        totals["partly_" + rule] += int((partly & ~frame[rule]).sum())
                    calm.append(frame["count"][frame["turn"] > math.pi / 2])
            calm = np.concatenate(calm)
            clean = dict(plain=0, held=0, segments=0)
            for seed in args.seeds:
                for frame in turning_lanes(seed + 1000, p, snr, superframes=args.superframes, spread=(0, 1)):
                    if frame["first"]:
                        continue
                    clean["plain"] += int(frame["plain"].sum())
                    clean["held"] += int(frame["held"].sum())
                    clean["segments"] += frame["held"].size
            print(f"P={p} {snr} dB: {totals['hidden']} hidden wrong segments, {totals['partly']} of them with the lane "
                  f"settled by their last quarter, unflagged {totals['missed_plain']} ({totals['partly_plain']}) "
                  f"without the held rule and {totals['missed_held']} ({totals['partly_held']}) with it; "
                  f"{len(calm)} segments turning by a quarter or more, {int((calm <= pll.LOCK_CLEAR[p]).sum())} of "
                  f"them at most {pll.LOCK_CLEAR[p]}, {int((calm < pll.LOCK_LIMIT[0][p]).sum())} below "
                  f"{pll.LOCK_LIMIT[0][p]}; without an offset {clean['plain']} and {clean['held']} flags of "
                  f"{clean['segments']} segments", flush=True)


def random_head_lanes(seed, p, s, snr_db, lanes=128):
    """Flags of QPSK lanes on the carrier whose head phase is drawn at random in the third superframe after a lock, as
    a lane that reads its head from data after a symbol shift. Returns the flags (POLS, LANES, N) of the second to the
    fourth superframe."""
    rng = np.random.default_rng(seed)
    cfg = Config(fmt=0, p_sel={32: 0, 64: 1, 128: 2}[p])
    sigma = math.sqrt(1 / 10 ** (snr_db / 10))
    walk = math.sqrt(2 * math.pi * 1e6 / 51.2e9)
    start = rng.uniform(0, 2 * math.pi, size=(2, lanes))
    model = pll.Lanes(lanes)
    flags = []
    for number in range(4):
        sent = (2 * rng.integers(0, 2, size=(2, lanes, s, 2)) - 1) @ np.array([1, 1j])
        carrier = start[..., None] + np.cumsum(rng.normal(0, walk, size=(2, lanes, s)), axis=-1)
        start = carrier[..., -1] + rng.normal(0, 0.3, size=(2, lanes))
        noise = sigma * (rng.normal(size=sent.shape) + 1j * rng.normal(size=sent.shape))
        received = 64 * (sent * np.exp(1j * carrier) + noise)
        r = np.clip(np.floor(np.stack([received.real, received.imag], axis=-1) + 0.5), -512, 511).astype(np.int64)
        head = np.round((carrier[..., 0] + rng.normal(0, 0.05, size=(2, lanes))) * 2**20 / (2 * math.pi))
        if number == 2:
            head = rng.integers(0, 2**20, size=(2, lanes))
        model.run(r, head.astype(np.int64) % 2**20, cfg, s, number == 0, 0)
        if number > 0:
            flags.append(model.lock.copy())
    return flags


def random_heads(args):
    """Lanes flagged in some segment and in every segment before the last, after a random head phase and in the
    settled superframes before and after it."""
    for p in args.p:
        for s in (256, 512):
            counts = np.zeros((3, 3), dtype=np.int64)
            for seed in args.seeds:
                for index, flags in enumerate(random_head_lanes(seed, p, s, args.snr[0])):
                    before_last = flags[..., :-1]
                    counts[index] += (before_last.shape[0] * before_last.shape[1], int(before_last.any(axis=-1).sum()),
                                      int(before_last.all(axis=-1).sum()))
            print(f"P={p} S={s} N={s // p} {args.snr[0]} dB: lanes and polarizations flagged in some segment and in "
                  f"every segment before the last, " + ", ".join(
                      f"{label} {counts[index, 1]} and {counts[index, 2]} of {counts[index, 0]}"
                      for index, label in enumerate(("settled", "random head", "after it"))), flush=True)


def main(argv=None):
    parser = argparse.ArgumentParser()
    parser.add_argument("--lanes", type=int, default=8)
    parser.add_argument("--false-erasures", action="store_true")
    parser.add_argument("--superframes", type=int, default=24)
    parser.add_argument("--seeds", type=int, nargs="+", default=[101])
    parser.add_argument("--first", type=int)
    parser.add_argument("--count", type=int, default=1)
    parser.add_argument("--out", type=Path)
    parser.add_argument("--summary", type=Path, nargs="+")
    parser.add_argument("--departures", action="store_true")
    parser.add_argument("--case")
    parser.add_argument("--case-seeds", type=int, nargs="+")
    parser.add_argument("--noise-seeds", type=int, nargs="+",
                        help="with --tight: runs the case once with each noise seed, the other seeds unchanged")
    parser.add_argument("--tight", action="store_true",
                        help="with --case: segments left wrong and erased with and without the loose pilots")
    parser.add_argument("--drift", action="store_true", help="with --tight: with and without the drift rule instead")
    parser.add_argument("--set", help="case fields to replace, as JSON")
    parser.add_argument("--silences", help="with --case: the misfit reference with these silences, as JSON pairs of "
                        "stream symbol and length")
    parser.add_argument("--p", type=int, nargs="+", default=[32, 64, 128])
    parser.add_argument("--rates", action="store_true")
    parser.add_argument("--audit", action="store_true")
    parser.add_argument("--ki", type=int)
    parser.add_argument("--turning", action="store_true")
    parser.add_argument("--held", action="store_true")
    parser.add_argument("--random-head", action="store_true")
    parser.add_argument("--snr", type=float, nargs="+", default=[10.43, 9.8])
    parser.add_argument("--fmt", nargs="+", choices=["16qam", "64qam"], default=["16qam", "64qam"])
    parser.add_argument("--bounds", type=float, nargs="+",
                        default=[30.0, 35.0, 37.5, 40.0, 42.9, 50.0, 60.0, 75.0, 90.0])
    args = parser.parse_args(argv)
    if args.summary:
        summary(args.summary)
    elif args.departures and args.audit and args.first is not None:
        stress_audit(args)
    elif args.departures and args.audit:
        departure_audit(args)
    elif args.turning:
        turning(args)
    elif args.random_head:
        random_heads(args)
    elif args.departures and args.rates:
        departure_rates(args)
    elif args.tight and args.case:
        tight_rule(args)
    elif args.silences and args.case:
        reference_loss(args)
    elif args.departures and args.case:
        departures_at(args)
    elif args.departures and args.first is not None:
        drift_stress(args)
    elif args.departures:
        departures(args)
    elif args.false_erasures:
        false_erasures(args)
    elif args.first is not None:
        stress(args)
    else:
        parser.error("give --false-erasures, --departures, --turning, --random-head, --first or --summary")


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
"""Segments left without erasure by random symbol shifts, from the bit-accurate pilot rules of lds_slip, the head
erasure and the erasure of turns without a clean next lane of lds_xpose_out and the head check of lds_fsync, with the
carrier recovered ideally."""
import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

import tx  # noqa: E402
from bitacc import fsync, slip, xpose_out  # noqa: E402
from bitacc.fixed import HEAD_PILOTS, PHASE_MOD, PQ_W, Config, sat  # noqa: E402
from bitacc.pll import end_phase, head_phase  # noqa: E402
from recovery_stress import ACCEPT_SNR  # noqa: E402

IQ_LIMIT = 512
FORMATS = ("qpsk", "16qam", "64qam")
# the stress draws shift by 1 to 64 symbols at a uniform offset
LENGTH_MAX = 64


def random_data(rng, shape, cfg):
    """Data symbols of the format on the input grid."""
    levels = 1 << cfg.m
    return (2 * rng.integers(0, levels, size=shape) - levels + 1) << cfg.g


def sent_stream(rng, states, s, cfg):
    """Data with the pilots of three consecutive sub-blocks: (POLS, trials, 3 S, 2)."""
    trials = states.shape[0]
    data = random_data(rng, (2, trials, 3 * s, 2), cfg)
    for block in range(3):
        positions, reference = slip.pilot_reference(states[:, block], s, cfg.p, cfg.fmt, cfg.g, cfg.outer)
        data[:, :, block * s + positions] = reference
    return data


def receive(rng, sent, kind, at, length, cfg):
    """The first two sub-blocks as the framing reads them after a deletion (kind 0) or insertion (kind 1) of length
    symbols at at, or a quarter turn of the carrier from at on (kind 3)."""
    trials = sent.shape[1]
    s2 = 2 * sent.shape[2] // 3
    out = np.empty((2, trials, s2, 2), dtype=np.int64)
    for trial in range(trials):
        row = sent[:, trial].copy()
        if kind[trial] == 0:
            row = np.delete(row, np.s_[at[trial]:at[trial] + length[trial]], axis=1)
        elif kind[trial] == 1:
            extra = random_data(rng, (2, length[trial], 2), cfg)
            row = np.insert(row, [at[trial]] * length[trial], extra, axis=1)
        elif kind[trial] == 3:
            row[:, at[trial]:] = np.stack([-row[:, at[trial]:, 1], row[:, at[trial]:, 0]], axis=-1)
        out[:, trial] = row[:, :s2]
    return out


def judge(rng, received, states, cfg, s, threshold, at):
    """Wrong segments of the first sub-block left without erasure (POLS, trials, segments) with and without the
    erasure of turns without a clean next lane, the same before the head erasure, the segments that the rule erases
    beyond the others, the segments that hold moved symbols and leave without erasure, and the trials whose second
    sub-block is clean. at: first moved symbol of the first sub-block, S when none moved."""
    trials = received.shape[1]
    segments = s // cfg.p

    # A lane starts from its head phase and the decision-directed loop pulls it to the nearest quarter of the
    # carrier, so a lane whose head holds data leaves turned by a random quarter.
    heads = np.array([[head_phase(received[:, trial, block * s:block * s + HEAD_PILOTS], int(states[trial, block]),
                                  0, 0) for block in range(2)] for trial in range(trials)])
    quarter = PHASE_MOD // 4
    start = ((heads + quarter // 2) // quarter % 4).transpose(2, 0, 1)
    lanes = received[:, :, :2 * s].reshape(2, trials, 2, s, 2).copy()
    for step in range(3):
        turned = start[..., None] > step
        lanes = np.where(turned[..., None], np.stack([lanes[..., 1], -lanes[..., 0]], axis=-1), lanes)
    lanes = lanes.reshape(2, trials * 2, s, 2)
    p = lanes
    q = np.stack([sat(-lanes[..., 1], PQ_W), lanes[..., 0]], axis=-1)
    turn, erase = slip.run(p, q, states[:, :2].reshape(-1), cfg, s)
    turn = turn.reshape(2, trials, 2, segments)
    erase = erase.reshape(2, trials, 2, segments)

    miss = np.zeros((trials, 2), dtype=bool)
    head = np.zeros(trials, dtype=bool)
    rule = np.zeros((2, trials, segments), dtype=bool)
    for trial in range(trials):
        for block in range(2):
            miss[trial, block] = not fsync.head_check(received[:, trial], block * s, int(states[trial, block]),
                                                      threshold)
        # the second sub-block stands in for the next one, whose own erasure is not counted
        head[trial] = xpose_out.head_erase(miss[trial], True, erase[:, trial], s, cfg.p)[0]
        rule[:, trial] = xpose_out.turns_before_unclean(turn[:, trial], erase[:, trial])[:, 0]
    clean_next = ~erase[:, :, 1].any(axis=(0, 2))

    # The lane ends on its start quarter, because no shift moves the carrier, and the BPS of a clean lane picks one
    # of the two test phases next to zero.
    first_turn = turn[:, :, 0]
    bps_angle = rng.choice([-2, 2], size=(2, trials))
    following = heads[:, 1].T
    e = (end_phase(following) - end_phase(start[:, :, 0] * quarter) + bps_angle + 128 * first_turn[..., -1]) % 512
    end_fail = slip.end_fails(e)
    segment = np.arange(segments)
    base = erase[:, :, 0] | xpose_out.turn_guard(first_turn) | (end_fail[..., None] & (segment >= segments - 2))
    before = base | head[None, :, None]
    present = before | rule

    # the applied turn undoes the start quarter of a lane that is right
    wrong = (first_turn - start[:, :, :1]) % 4 != 0
    moved = np.broadcast_to(((segment + 1) * cfg.p > at[:, None])[None], wrong.shape)
    return dict(before=wrong & ~before, present=wrong & ~present, pilots=wrong & ~base,
                pilots_rule=wrong & ~(base | rule), cost=rule & ~before,
                moved=moved & ~present, moved_right=moved & ~wrong & ~present,
                head_pass=~head, clean_next=clean_next)


def interval(hits, total):
    """Rate with its 95 % Wilson interval."""
    if total == 0:
        return 0.0, 0.0, 0.0
    z = 1.96
    rate = hits / total
    centre = (rate + z * z / (2 * total)) / (1 + z * z / total)
    half = z * np.sqrt(rate * (1 - rate) / total + z * z / (4 * total * total)) / (1 + z * z / total)
    return rate, max(centre - half, 0.0), centre + half


def main(argv=None):
    parser = argparse.ArgumentParser()
    parser.add_argument("--shifts", type=int, default=20000)
    parser.add_argument("--batch", type=int, default=2000)
    parser.add_argument("--s", type=int, default=512)
    parser.add_argument("--p", type=int, default=64)
    parser.add_argument("--format", choices=FORMATS, default="qpsk")
    parser.add_argument("--snr", type=float, help="the acceptance SNR of the format unless given")
    parser.add_argument("--length", type=int, default=0,
                        help="shift by exactly this many symbols instead of 1 to 64 (P puts pilots under pilots)")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--lanes", type=int, default=128, help="sub-block indices are drawn from 0 to LANES - 3")
    parser.add_argument("--place", choices=("inside", "whole", "none", "slip"), default="inside",
                        help="shift inside the first sub-block or before it, no event, or a quarter turn of the "
                        "carrier inside the first sub-block")
    parser.add_argument("--verbose", action="store_true", help="list every trial that is wrong without the rule")
    args = parser.parse_args(argv)

    fmt = FORMATS.index(args.format)
    snr = ACCEPT_SNR[args.format] if args.snr is None else args.snr
    cfg = Config(fmt=fmt, s_half=int(args.s != 512), p_sel={32: 0, 64: 1, 128: 2}[args.p])
    s = args.s
    segments = s // args.p
    sigma = np.sqrt(tx.symbol_energy(fmt) * (1 << 2 * cfg.g) / 10 ** (snr / 10) / 2)
    rng = np.random.default_rng(args.seed)
    seed = cfg.seed

    names = ("before", "present", "pilots", "pilots_rule", "cost", "moved", "moved_right")
    events = dict.fromkeys(names, 0)
    counts = {name: np.zeros(segments, dtype=np.int64) for name in names}
    head_passes = clean_next = done = 0
    while done < args.shifts:
        trials = min(args.batch, args.shifts - done)
        k = rng.integers(0, args.lanes - 2, size=trials)
        states = np.array([[fsync.sub_block_state(seed, int(index) + block, s, args.p) for block in range(3)]
                           for index in k], dtype=np.int64)
        sent = sent_stream(rng, states, s, cfg)
        kind = rng.integers(0, 2, size=trials)
        length = rng.integers(1, LENGTH_MAX + 1, size=trials)
        if args.length:
            length[:] = args.length
        at = rng.integers(HEAD_PILOTS, s, size=trials)
        if args.place == "whole":
            at[:] = 0
        elif args.place == "none":
            kind[:] = 2
        elif args.place == "slip":
            kind[:] = 3
        received = receive(rng, sent, kind, at, length, cfg)
        noisy = received + np.floor(sigma * rng.standard_normal(received.shape) + 0.5).astype(np.int64)
        noisy = np.clip(noisy, -IQ_LIMIT, IQ_LIMIT - 1)

        first_moved = np.where(kind < 2, at, s)
        result = judge(rng, noisy, states, cfg, s, cfg.check_thr, first_moved)
        for name in names:
            events[name] += int(result[name].any(axis=(0, 2)).sum())
            counts[name] += result[name].sum(axis=(0, 1))
        if args.verbose:
            for trial in np.flatnonzero(result["before"].any(axis=(0, 2))):
                print(f"wrong without the rule: trial {done + trial}, sub-block {k[trial]}, "
                      f"{('deletion', 'insertion')[kind[trial]] if kind[trial] < 2 else 'none'} of "
                      f"{length[trial]} at symbol {at[trial]}, erased by the rule "
                      f"{not result['present'][:, trial].any()}")
        head_passes += int(result["head_pass"].sum())
        clean_next += int(result["clean_next"].sum())
        done += trials

    shift = f"shift {args.length}" if args.length else "shift 1 to 64"
    print(f"{args.format} at {snr} dB, S = {s}, P = {args.p}, {args.place}, {shift}, {done} trials, seed {args.seed}")
    labels = {"before": "wrong segment without erasure, without the rule of turns without a clean next lane",
              "present": "wrong segment without erasure",
              "pilots": "wrong segment left by the pilot rules and the end check, head erasure aside",
              "pilots_rule": "wrong segment left by the pilot rules, the end check and the rule of turns without a "
                             "clean next lane, head erasure aside",
              "cost": "segments erased by the rule of turns without a clean next lane alone",
              "moved": "segment with moved symbols without erasure, in any quarter",
              "moved_right": "segment with moved symbols without erasure, in the right quarter"}
    for name in names:
        # after a real slip the right turn is not zero, so only the cost of the rule is meaningful
        if args.place == "slip" and name not in ("cost", "moved"):
            continue
        rate, low, high = interval(events[name], done)
        print(f"{labels[name]}: {events[name]} trials of {done}, {rate:.2e} (95 % interval {low:.2e} to "
              f"{high:.2e}), segments {int(counts[name].sum())} by segment {' '.join(map(str, counts[name]))}")
    for label, hits in (("sub-block not erased by the head checks", head_passes),
                        ("next sub-block clean in both polarizations", clean_next)):
        rate, low, high = interval(hits, done)
        print(f"{label}: {hits} of {done}, {rate:.2e} (95 % interval {low:.2e} to {high:.2e})")


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
"""Quarter and half phase steps at every pilot position class through the bit-accurate model, judged with the
segment and window checks of the directed top-level cases."""
import argparse
import json
import sys
import time
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

import channel  # noqa: E402
import directed  # noqa: E402
from bitacc import bps, pll, regs  # noqa: E402
from bitacc.fixed import HEAD_PILOTS, PHASE_MOD, sat  # noqa: E402

S_MAX = directed.S_MAX
ACCEPT_SNR = {"qpsk": 10.43, "16qam": 17.17, "64qam": 25.58}
IMPAIRMENTS = dict(gain_imbalance=[0.05, -0.04], phase_imbalance_deg=[5.0, -3.0], skew=0.1, linewidth_hz=1e6,
                   tone_hz=140e6, tone_freq_hz=35e3)
ANGLES = (np.pi / 2, -np.pi / 2, np.pi)
CLASSES = ("head0", "head1", "head2", "head3", "before_pilot", "after_pilot", "before_last", "at_last", "after_last",
           "segment_n3", "segment_n2", "segment_n1", "end3", "end1")
LAST_LANE = ("last_mid", "last_end")
ACCEPT_REGISTERS = dict(pll_kp=5, pll_ki=11, pll_joint=1, bps_m=48, bps_narrow=1)
TURN_STATISTICS = ("angle", "phase")
STEP_SUB_BLOCKS = (1, 3, 5)
LEAD = 2


def class_symbol(name, s, p):
    """Symbol of the sub-block that is the first in the new phase. At N = 2 the class segment_n3 falls in the
    sub-block before."""
    n = s // p
    return {"head0": 0, "head1": 1, "head2": 2, "head3": 3,
            "before_pilot": (n // 2) * p - 1, "after_pilot": (n // 2) * p + 1,
            "before_last": s - p - 1, "at_last": s - p, "after_last": s - p + 1,
            "segment_n3": s - 3 * p + p // 2 + 1, "segment_n2": s - 2 * p + p // 2 + 1,
            "segment_n1": s - p + p // 2 + 1, "end3": s - 3, "end1": s - 1,
            "last_mid": s // 2 + 5, "last_end": s - 2, "at_pilot": (s // p // 2) * p, "at_first_pilot": p}[name]


def layout(names, s, p, lanes, offset, angle_shift, first=LEAD, sparse=False):
    """Steps of the given classes, three to a superframe in sub-blocks 1, 3 and 5 or one to a superframe in a sub-block
    of 1 to LANES - 2, and the last-lane classes in the last sub-block, with the angle cycled over a quarter each way
    and a half turn."""
    steps = []
    plain = [name for name in names if name not in LAST_LANE]
    last = [name for name in names if name in LAST_LANE]
    for index, name in enumerate(plain):
        if sparse:
            sub_block = 1 + (index + angle_shift) % (lanes - 2)
            superframe = first + index
        else:
            sub_block = STEP_SUB_BLOCKS[index % len(STEP_SUB_BLOCKS)]
            superframe = first + index // len(STEP_SUB_BLOCKS)
        steps.append((name, superframe, sub_block))
    for index, name in enumerate(last):
        steps.append((name, first + index, lanes - 1))
    result = []
    for index, (name, superframe, sub_block) in enumerate(steps):
        symbol = offset + superframe * lanes * s + sub_block * s + class_symbol(name, s, p)
        result.append(dict(name=name, superframe=superframe, sub_block=sub_block, symbol=int(symbol),
                           angle=ANGLES[(index + angle_shift) % len(ANGLES)]))
    return result, max((superframe for _, superframe, _ in steps), default=first) + 2


# characterized ranges of the interface chapter
GAIN_RANGES = {"qpsk": dict(pll_kp=(3, 5), pll_ki=(8, 13), iq_mu=(4, 15), skew_mu=(4, 15)),
               "16qam": dict(pll_kp=(4, 6), pll_ki=(10, 15), iq_mu=(5, 11), skew_mu=(5, 10)),
               "64qam": dict(pll_kp=(4, 5), pll_ki=(10, 12), iq_mu=(5, 8), skew_mu=(5, 10))}


def drawn_registers(fmt, p, seed):
    """Loop gains and step sizes inside the characterized ranges, and the BPS and joint detector settings."""
    rng = np.random.default_rng([seed, p, len(fmt)])
    fields = {name: int(rng.integers(low, high + 1)) for name, (low, high) in GAIN_RANGES[fmt].items()}
    fields.update(bps_m=int(rng.choice([16, 24, 32, 40, 48])), bps_b16=int(rng.integers(2)),
                  bps_narrow=int(rng.integers(2)), pll_joint=int(rng.integers(2)))
    return fields


def make_case(fmt, p, offset_hz, seed, names, s=S_MAX, lanes=8, snr=None, extra=None, angle_shift=None,
              sparse=False):
    stream_offset = 300 + 97 * seed
    steps, superframes = layout(names, s, p, lanes, stream_offset, seed if angle_shift is None else angle_shift,
                                sparse=sparse)
    values = dict(fmt=fmt, s=s, p=p, seed=0x7FFF, superframes=superframes, stream_offset=stream_offset,
                  snr_db=ACCEPT_SNR[fmt] if snr is None else snr, freq_offset_hz=offset_hz,
                  data_seed=10 * seed + 1, noise_seed=10 * seed + 2, phase_seed=10 * seed + 3,
                  phase_steps=[[step["symbol"], step["angle"]] for step in steps],
                  directed={"segment_check": 1, "min_out_superframes": 3}, **IMPAIRMENTS)
    for key, value in (extra or {}).items():
        if key == "directed":
            values["directed"].update(value)
        else:
            values[key] = value
    return values, steps


def wrap_angle(x):
    return (np.asarray(x) + 256) % 512 - 256


def lane_phases(initial, head, error, cfg):
    """PLL phase of every symbol (POLS, LANES, S) in 1/512 turn, rebuilt by the loop update of the lds_pll chapter
    from the head phases, the start frequency words and the detector outputs of one superframe."""
    theta = np.asarray(head, dtype=np.int64) % PHASE_MOD
    f = np.asarray(initial, dtype=np.int64).copy()
    delayed = [np.zeros_like(theta)] * 4
    phases = np.empty(error.shape, dtype=np.int64)
    for j in range(error.shape[-1]):
        e = error[..., j]
        delayed.append(np.stack([e[0] + e[1]] * 2) if cfg.pll_joint else 2 * e)
        old = delayed.pop(0)
        phases[..., j] = theta
        theta = (theta + (f >> 8) + (old >> (cfg.pll_kp + 1))) % PHASE_MOD
        f = sat(f + pll.shift(old, 7 - cfg.pll_ki), pll.F_W)
    return phases * 512.0 / PHASE_MOD


def turn_walks(angle, p, theta=None):
    """Turn statistic (POLS, LANES, N - 1) of every segment with a pilot on both sides, over symbols i P to (i + 1) P
    of segment i in 1/512 turn. Without theta, the largest distance of the BPS angle from its value at the opening
    pilot. With theta, the largest distance of the lane phase theta - angle from the line between its values at the
    two pilots."""
    angle = np.asarray(angle, dtype=float)
    trace = -angle if theta is None else np.asarray(theta, dtype=float) - angle
    steps = wrap_angle(np.diff(trace, axis=-1))
    trace = trace[..., :1] + np.concatenate([np.zeros(trace.shape[:-1] + (1,)), np.cumsum(steps, axis=-1)], axis=-1)
    segments = angle.shape[-1] // p
    walks = np.zeros(angle.shape[:-1] + (segments - 1,))
    for i in range(segments - 1):
        part = trace[..., i * p:(i + 1) * p + 1]
        if theta is None:
            line = part[..., :1]
        else:
            line = part[..., :1] + (part[..., -1:] - part[..., :1]) * np.arange(p + 1) / p
        walks[..., i] = np.abs(part - line).max(axis=-1)
    return walks


def unwrap_steps(unwrap, p):
    """Steps of the BPS unwrap count (POLS, LANES, N - 1) from the opening to the closing pilot of every segment with a
    pilot on both sides."""
    steps = np.diff(np.asarray(unwrap), axis=-1) != 0
    segments = (steps.shape[-1] + 1) // p
    return np.stack([steps[..., i * p:(i + 1) * p].sum(axis=-1) for i in range(segments - 1)], axis=-1)


class LaneTrace:
    """Keeps the PLL phase and the BPS angle of every superframe that passes the lanes."""

    def __init__(self):
        self.frames = []
        self.pll_run = pll.Lanes.run
        self.bps_run = bps.run
        trace = self

        def pll_run(lanes, r, head, cfg, s, *args, **kwargs):
            out = trace.pll_run(lanes, r, head, cfg, s, *args, **kwargs)
            trace.frames.append(dict(theta=lane_phases(lanes.initial, head, lanes.error, cfg)))
            return out

        def bps_run(p, q, cfg, *args, **kwargs):
            out = trace.bps_run(p, q, cfg, *args, **kwargs)
            trace.frames[-1].update(angle=bps.angle(out[2], out[3], cfg), unwrap=np.asarray(out[3]))
            return out

        pll.Lanes.run = pll_run
        bps.run = bps_run

    def restore(self):
        pll.Lanes.run = self.pll_run
        bps.run = self.bps_run


def run_case(values, lanes=8, trace=False):
    """Model output of a case given as the dictionary of a case file, with trace set also the lane traces of the
    output superframes."""
    values = json.loads(json.dumps(values))
    events = values.pop("directed", {})
    values.pop("name", None)
    case = channel.Case(name="probe", lanes=lanes, **values)
    received = directed.transmit(case, events)
    cfg = regs.config_from_case(case, S_MAX)
    recorder = LaneTrace() if trace else None
    try:
        _, frames, _, _ = directed.simulate(case, received, cfg, lanes)
    finally:
        if recorder:
            recorder.restore()
    if recorder:
        return case, received, cfg, frames, recorder.frames[len(recorder.frames) - len(frames):]
    return case, received, cfg, frames


def next_pilot_symbol(n, s, p):
    return min(s, max(HEAD_PILOTS, (n // p + 1) * p))


def judge(case, received, cfg, frames, steps, lanes=8, zero_counts=False):
    """Unerased wrong segments (more than a quarter of at least 16 bits wrong) and unerased wrong windows from each
    step to the next pilot (more than a quarter of at least 8 bits), each put down to the step of its sub-block or
    of the sub-block before or in the next head, or to none. With zero_counts set an LLR of zero is judged as the
    directed testbench judges it, as the bit 0."""
    m = cfg.m
    segments = []
    windows = []
    step_at = {}
    for step in steps:
        step_at.setdefault(step["symbol"], step)
    for index, frame in enumerate(frames):
        s = frame["s"]
        p = frame["cfg"].p if "cfg" in frame else case.p
        start = frame["stream_symbol"]
        count = s * lanes
        # an LLR of zero carries no decision, as the LLRs of a silent input do, unless zero_counts is set
        counted, errors, segment = directed.slot_errors(frame, received, m, p, lanes, zero_counts=zero_counts)
        for pol in range(2):
            bits = np.bincount(segment, counted[pol], minlength=lanes * s // p) * 2 * m
            wrong = np.bincount(segment, np.where(counted[pol], errors[pol], 0), minlength=lanes * s // p)
            for seg in np.flatnonzero((bits >= 16) & (4 * wrong > bits)):
                sub_block, part = divmod(int(seg), s // p)
                first = start + sub_block * s
                # a step in this sub-block, in the one before it, or in the head that follows it
                near = [step["name"] for step in steps if first - s <= step["symbol"] < first + s + HEAD_PILOTS]
                segments.append(dict(out=index, pol=pol, sub_block=sub_block, segment=part,
                                     symbol=first + part * p, bits=int(bits[seg]), wrong=int(wrong[seg]),
                                     step=near[-1] if near else None))
        for step in steps:
            if not start <= step["symbol"] < start + count:
                continue
            at = step["symbol"] - start
            sub_block, k = divmod(at, s)
            end = sub_block * s + next_pilot_symbol(k, s, p)
            for pol in range(2):
                inside = slice(at, end)
                bits = int(counted[pol, inside].sum()) * 2 * m
                wrong = int(np.where(counted[pol, inside], errors[pol, inside], 0).sum())
                if bits >= 8 and 4 * wrong > bits:
                    windows.append(dict(out=index, pol=pol, step=step["name"], symbol=step["symbol"],
                                        bits=bits, wrong=wrong))
    return segments, windows


def turn_rule(case, received, cfg, frames, traces, segments, windows, bound, statistic, lanes=8):
    """A rule that erases a segment with a pilot on both sides whose turn statistic reaches bound (half of it with
    NARROW set), applied to the output. Returns the unerased segments that it erases, each with its counted and wrong
    bits and whether the probe found it or its window wrong, the unerased segments with more than 1/16 of their bits
    wrong, and the count of unerased segments that it judged."""
    m = cfg.m
    found = {(item["out"], item["pol"], item["sub_block"], item["segment"]) for item in segments}
    for item in windows:
        frame = frames[item["out"]]
        sub_block, k = divmod(item["symbol"] - frame["stream_symbol"], frame["s"])
        found.add((item["out"], item["pol"], sub_block, k // case.p))
    flagged = []
    partial = []
    details = {}
    judged = 0
    for index, (frame, trace) in enumerate(zip(frames, traces)):
        s, p = frame["s"], case.p
        walks = turn_walks(trace["angle"], p, trace["theta"] if statistic == "phase" else None)
        # the PLL phase alone against the line between the pilots, and the steps of the unwrap count
        drifts = turn_walks(np.zeros_like(trace["angle"]), p, trace["theta"])
        quarters = unwrap_steps(trace["unwrap"], p)
        counted, errors, segment = directed.slot_errors(frame, received, m, p, lanes, zero_counts=False)
        for pol in range(2):
            bits = np.bincount(segment, counted[pol], minlength=lanes * s // p).reshape(lanes, s // p) * 2 * m
            wrong = np.bincount(segment, np.where(counted[pol], errors[pol], 0),
                                minlength=lanes * s // p).reshape(lanes, s // p)
            open_segments = bits[:, :-1] >= 16
            judged += int(open_segments.sum())
            # the bound is halved with the test phases over +/-pi/8
            erased = open_segments & (walks[pol] >= bound >> cfg.bps_narrow)
            for sub_block, part in zip(*np.nonzero(erased)):
                flagged.append(dict(out=index, pol=pol, sub_block=int(sub_block), segment=int(part),
                                    walk=round(float(walks[pol, sub_block, part]), 1),
                                    pll=round(float(drifts[pol, sub_block, part]), 1),
                                    unwrap=int(quarters[pol, sub_block, part]),
                                    bits=int(bits[sub_block, part]), wrong=int(wrong[sub_block, part]),
                                    found=(index, pol, int(sub_block), int(part)) in found))
            for key in found:
                if key[:2] == (index, pol) and key[3] < s // p - 1:
                    details[key] = dict(walk=round(float(walks[pol, key[2], key[3]]), 1),
                                        pll=round(float(drifts[pol, key[2], key[3]]), 1),
                                        unwrap=int(quarters[pol, key[2], key[3]]))
            for sub_block, part in zip(*np.nonzero(open_segments & (16 * wrong[:, :-1] > bits[:, :-1]))):
                partial.append(dict(out=index, pol=pol, sub_block=int(sub_block), segment=int(part),
                                    walk=round(float(walks[pol, sub_block, part]), 1),
                                    pll=round(float(drifts[pol, sub_block, part]), 1),
                                    unwrap=int(quarters[pol, sub_block, part]),
                                    bits=int(bits[sub_block, part]), wrong=int(wrong[sub_block, part]),
                                    erased=bool(erased[sub_block, part])))
    inner = [key for key in found if key[3] < frames[key[0]]["s"] // case.p - 1]
    erased = {(item["out"], item["pol"], item["sub_block"], item["segment"]) for item in flagged}
    missed = [dict(out=key[0], pol=key[1], sub_block=key[2], segment=key[3], **details.get(key, {}))
              for key in sorted(inner) if key not in erased]
    return dict(statistic=statistic, bound=bound, judged=judged, found=len(inner), flagged=flagged, partial=partial,
                missed=missed)


def probe(values, steps, lanes=8, turn=None, zero_counts=False):
    """turn, a pair of statistic and bound, adds the outcome of turn_rule."""
    if turn is None:
        case, received, cfg, frames = run_case(values, lanes)
        segments, windows = judge(case, received, cfg, frames, steps, lanes, zero_counts)
        return dict(out_superframes=len(frames), segments=segments, windows=windows)
    case, received, cfg, frames, traces = run_case(values, lanes, trace=True)
    segments, windows = judge(case, received, cfg, frames, steps, lanes, zero_counts)
    return dict(out_superframes=len(frames), segments=segments, windows=windows,
                turn=turn_rule(case, received, cfg, frames, traces, segments, windows, turn[1], turn[0], lanes))


def matrix(args):
    """Runs of the main grid: format, P, carrier offset and seed, with every position class in each run."""
    runs = []
    for fmt in args.formats:
        for p in args.p:
            for offset in args.offsets:
                for seed in args.seeds:
                    if args.clean:
                        runs.append(dict(kind="clean", fmt=fmt, p=p, s=args.s, offset_hz=offset * 1e9, seed=seed,
                                         superframes=args.superframes, accept=args.accept_registers))
                        continue
                    if args.s == 256 and p == 128 and not args.sparse:
                        continue
                    if args.single:
                        runs.append(dict(kind="single", fmt=fmt, p=p, s=args.s, offset_hz=offset * 1e9, seed=seed,
                                         name=args.single, quarters=args.quarters))
                        continue
                    run = dict(kind="sparse" if args.sparse else "grid", fmt=fmt, p=p, s=args.s,
                               offset_hz=offset * 1e9, seed=seed, registers=args.registers)
                    if args.accept_registers:
                        run["accept"] = True
                    runs.append(run)
    return runs


def specials(seeds):
    """Runs of the special classes: two steps in one sub-block, a step in a gap across a superframe boundary, a step
    right after a relock, and 64-QAM at 0.2T skew with large imbalance."""
    runs = []
    for seed in seeds:
        for fmt in ACCEPT_SNR:
            runs.append(dict(kind="double", fmt=fmt, p=64, offset_hz=0.3e9, seed=seed))
            runs.append(dict(kind="gap", fmt=fmt, p=64, offset_hz=0.3e9, seed=seed))
            runs.append(dict(kind="relock", fmt=fmt, p=64, offset_hz=0.3e9, seed=seed))
            runs.append(dict(kind="adjacent", fmt=fmt, p=64, offset_hz=0.3e9, seed=seed))
            runs.append(dict(kind="at_pilot", fmt=fmt, p=32 << seed % 3, offset_hz=0.3e9, seed=seed))
        runs.append(dict(kind="saturate", fmt="64qam", p=64, offset_hz=0.3e9, seed=seed))
        runs.append(dict(kind="saturate", fmt="64qam", p=128, offset_hz=1e9, seed=seed))
        runs.append(dict(kind="saturate_load", fmt="64qam", p=64, offset_hz=-1e9, seed=seed))
    return runs


def build(spec, lanes=8):
    kind = spec["kind"]
    fmt, p, offset_hz, seed = spec["fmt"], spec["p"], spec["offset_hz"], spec["seed"]
    s = spec.get("s", S_MAX)
    if kind == "clean":
        # traffic without steps for the false erasures of a rule
        extra = {"model": dict(ACCEPT_REGISTERS)} if spec.get("accept") else None
        values, steps = make_case(fmt, p, offset_hz, seed, (), s=s, lanes=lanes, extra=extra)
        values["superframes"] = spec["superframes"]
        return values, steps
    if kind in ("grid", "sparse"):
        extra = {"model": drawn_registers(fmt, p, seed)} if spec.get("registers") else None
        if spec.get("accept"):
            extra = {"model": dict(ACCEPT_REGISTERS)}
        return make_case(fmt, p, offset_hz, seed, CLASSES + LAST_LANE, s=s, lanes=lanes, sparse=kind == "sparse",
                         extra=extra)
    if kind == "single":
        # one class at one angle in superframes 2 to 5 of seven, in sub-block 1 + (seed + index) mod 6
        values, _ = make_case(fmt, p, offset_hz, seed, (), s=s, lanes=lanes)
        steps = []
        for index, superframe in enumerate(range(LEAD, 6)):
            sub_block = 1 + (seed + index) % (lanes - 2)
            symbol = values["stream_offset"] + superframe * lanes * s + sub_block * s + class_symbol(spec["name"], s, p)
            steps.append(dict(name=spec["name"], superframe=superframe, sub_block=sub_block, symbol=int(symbol),
                              angle=spec["quarters"] * np.pi / 2))
        values["superframes"] = 7
        values["phase_steps"] = [[step["symbol"], step["angle"]] for step in steps]
        return values, steps
    if kind == "adjacent":
        # steps in two neighbouring sub-blocks, so that the lane after the first step is not clean
        values, steps = make_case(fmt, p, offset_hz, seed, ("after_pilot", "segment_n2", "head2", "before_pilot"),
                                  s=s, lanes=lanes, sparse=True)
        extra = []
        for index, step in enumerate(list(steps)):
            name = ("after_pilot", "before_last", "segment_n3", "head1")[index]
            sub_block = step["sub_block"] + 1
            symbol = step["symbol"] - class_symbol(step["name"], s, p) + s + class_symbol(name, s, p)
            extra.append(dict(name=f"next_{name}", superframe=step["superframe"], sub_block=sub_block,
                              symbol=int(symbol), angle=ANGLES[(index + seed + 1) % 3]))
        steps += extra
        values["phase_steps"] = [[step["symbol"], step["angle"]] for step in steps]
        return values, steps
    if kind == "at_pilot":
        values, steps = make_case(fmt, p, offset_hz, seed, ("at_pilot", "at_pilot", "at_pilot", "at_first_pilot"),
                                  s=s, lanes=lanes, sparse=True)
        return values, steps
    if kind == "double":
        values, steps = make_case(fmt, p, offset_hz, seed, ("before_pilot", "after_pilot", "segment_n3"), s=s,
                                  lanes=lanes, sparse=True)
        # a second step in the same sub-block, a quarter the other way or the same way, P / 2 or 1.5 P later
        extra = []
        for index, step in enumerate(list(steps)):
            later = step["symbol"] + (p // 2 if index % 2 == 0 else 3 * p // 2)
            angle = -step["angle"] if index == 0 else ANGLES[(index + seed) % 2]
            extra.append(dict(name=step["name"] + "_second", superframe=step["superframe"],
                              sub_block=step["sub_block"], symbol=int(later), angle=angle))
        steps += extra
        values["phase_steps"] = [[step["symbol"], step["angle"]] for step in steps]
        return values, steps
    if kind == "gap":
        # a gap of a few cycles across the superframe boundaries of the steps, at the last symbol before a boundary
        # and at head pilots 0 and 2 after it, and the earlier superframes without gaps for the latency
        values, steps = make_case(fmt, p, offset_hz, seed, (), s=s, lanes=lanes)
        stream_offset = values["stream_offset"]
        steps = []
        for index, (where, angle) in enumerate(((-1, np.pi / 2), (0, -np.pi / 2), (2, np.pi))):
            superframe = LEAD + 1 + index
            symbol = stream_offset + superframe * lanes * s + where
            steps.append(dict(name=f"boundary{where:+d}", superframe=superframe, sub_block=0 if where >= 0 else 7,
                              symbol=int(symbol), angle=angle * (1 if seed % 2 else -1)))
        values["superframes"] = LEAD + 1 + len(steps) + 2
        values["phase_steps"] = [[step["symbol"], step["angle"]] for step in steps]
        gaps = []
        for index in range(len(steps)):
            beat = (stream_offset + (LEAD + 1 + index) * lanes * s) // lanes
            gaps += [[beat, 3 + seed % 5], [beat + 1, 7]]
        values["directed_gaps"] = gaps
        return values, steps
    if kind == "relock":
        # silence of 1.5 superframes, the carrier resumes 1 GHz higher, and a step in each of the first two data
        # superframes after the relock (the hunt takes superframe 4 and superframe 5 leaves blanked)
        values, steps = make_case(fmt, p, offset_hz, seed, (), s=s, lanes=lanes)
        stream_offset = values["stream_offset"]
        silence_start = stream_offset + 2 * lanes * s + s // 2
        silence = 3 * lanes * s // 2
        back = silence_start + silence
        steps = []
        names = ("after_pilot", "before_last")
        for index, name in enumerate(names):
            superframe = 6 + index
            symbol = stream_offset + superframe * lanes * s + 2 * s + class_symbol(name, s, p)
            steps.append(dict(name=f"relock_{name}", superframe=superframe, sub_block=2, symbol=int(symbol),
                              angle=ANGLES[(index + seed) % 3]))
        values["superframes"] = 9
        values["phase_steps"] = [[step["symbol"], step["angle"]] for step in steps]
        values["directed"].update(silences=[[silence_start, silence]], freq_steps=[[back, 1e9]])
        return values, steps
    if kind == "saturate":
        values, steps = make_case(fmt, p, offset_hz, seed, CLASSES[:9], s=s, lanes=lanes)
        values.update(skew=0.2, gain_imbalance=[0.12, -0.10], phase_imbalance_deg=[12.0, -10.0])
        return values, steps
    if kind == "saturate_load":
        # 30 % and 30 degrees on both polarizations, C loaded near the inverse so that c00 sits at 1.63
        values, steps = make_case(fmt, p, offset_hz, seed, CLASSES[:9], s=s, lanes=lanes, sparse=True)
        inverse = (26693, -4901, -4901, 13768)
        values.update(skew=0.2, gain_imbalance=0.3, phase_imbalance_deg=30.0,
                      model=dict(iq_c=[inverse, inverse], iq_load=1))
        return values, steps
    raise ValueError(kind)


def main(argv=None):
    parser = argparse.ArgumentParser()
    parser.add_argument("--formats", nargs="+", default=list(ACCEPT_SNR))
    parser.add_argument("--p", type=int, nargs="+", default=[32, 64, 128])
    parser.add_argument("--offsets", type=float, nargs="+", default=[0.0, 1.0, -1.0, 1.5, -1.5], help="GHz")
    parser.add_argument("--seeds", type=int, nargs="+", default=[1, 2])
    parser.add_argument("--special", action="store_true", help="runs the special classes instead of the grid")
    parser.add_argument("--sparse", action="store_true", help="one step to a superframe instead of three")
    parser.add_argument("--s", type=int, default=S_MAX, choices=[256, 512])
    parser.add_argument("--single", choices=CLASSES + LAST_LANE, help="runs of four steps of this class alone")
    parser.add_argument("--quarters", type=int, default=1, choices=[-1, 1, 2], help="angle of --single")
    parser.add_argument("--registers", action="store_true",
                        help="draws the loop gains, step sizes and BPS settings of each run inside their ranges")
    parser.add_argument("--clean", action="store_true", help="runs of the grid without steps")
    parser.add_argument("--superframes", type=int, default=12, help="length of the --clean runs")
    parser.add_argument("--accept-registers", action="store_true",
                        help="KP 5, KI 11, JOINT 1, M 48 and NARROW 1 in place of the reset values")
    parser.add_argument("--turn-bound", type=int,
                        help="applies a rule that erases a segment with a pilot on both sides whose turn statistic "
                             "reaches this bound in 1/512 turn, or half of it with NARROW set")
    parser.add_argument("--turn-statistic", choices=TURN_STATISTICS, default="angle",
                        help="angle: walk of the BPS angle from the opening pilot; phase: lane phase against the "
                             "line between the two pilots")
    parser.add_argument("--part", type=int, nargs=2, default=[0, 1], metavar=("INDEX", "PARTS"))
    parser.add_argument("--out", type=Path)
    parser.add_argument("--case", type=Path, help="judges one case file, its steps taken from phase_steps")
    parser.add_argument("--summary", type=Path, nargs="+")
    parser.add_argument("--noise-seeds", type=int, nargs="+", help="runs the --case once with each noise seed")
    parser.add_argument("--zero-counts", action="store_true",
                        help="judges an LLR of zero as the bit 0, as the directed testbench does, in --case runs")
    args = parser.parse_args(argv)
    if args.summary:
        return summary(args.summary)
    turn = None if args.turn_bound is None else (args.turn_statistic, args.turn_bound)
    if args.case:
        values = json.loads(args.case.read_text())
        steps = [dict(name=f"step{index}", symbol=int(symbol), angle=angle)
                 for index, (symbol, angle) in enumerate(values.get("phase_steps", []))]
        if not args.noise_seeds:
            print(json.dumps(probe(values, steps, turn=turn, zero_counts=args.zero_counts)))
            return 0
        with open(args.out, "a") if args.out else open("/dev/null", "w") as handle:
            for seed in args.noise_seeds[args.part[0]::args.part[1]]:
                result = probe(dict(values, noise_seed=seed), steps, turn=turn, zero_counts=args.zero_counts)
                spec = dict(kind="case", fmt=values["fmt"], p=values["p"], offset_hz=values.get("freq_offset_hz", 0.0),
                            seed=seed, case=args.case.stem)
                handle.write(json.dumps(dict(spec=spec, steps=steps, result=result)) + "\n")
                print(json.dumps(dict(noise_seed=seed, segments=result["segments"], windows=result["windows"],
                                      turn=result.get("turn"))), flush=True)
        return 0
    specs = specials(args.seeds) if args.special else matrix(args)
    index, parts = args.part
    handle = open(args.out, "a") if args.out else None
    for spec in specs[index::parts]:
        began = time.time()
        values, steps = build(spec)
        result = probe(values, steps, turn=turn)
        line = dict(spec=spec, steps=steps, result=result, seconds=round(time.time() - began, 1))
        if handle:
            handle.write(json.dumps(line) + "\n")
            handle.flush()
        found = result["segments"] + result["windows"]
        print(f"{spec['kind']} {spec['fmt']} P={spec['p']} {spec['offset_hz'] / 1e9:+.1f} GHz seed {spec['seed']}: "
              f"{len(steps)} steps, {len(result['segments'])} wrong segments, {len(result['windows'])} wrong "
              f"windows {sorted({item['step'] for item in found if item['step']})}, {line['seconds']} s", flush=True)
    return 0


def summary(paths):
    """Steps per run kind and class, and the steps that left a wrong segment or window without erasure."""
    lines = [json.loads(line) for path in paths for line in open(path)]
    steps = {}
    failed = {}
    for line in lines:
        kind = line["spec"]["kind"]
        for step in line["steps"]:
            key = (kind, step["name"])
            steps[key] = steps.get(key, 0) + 1
        for item in line["result"]["segments"] + line["result"]["windows"]:
            key = (kind, str(item["step"]))
            failed.setdefault(key, set()).add(json.dumps(line["spec"], sort_keys=True) + str(item["step"]))
    print(f"{len(lines)} runs, {sum(steps.values())} steps, "
          f"{sum(len(value) for value in failed.values())} steps with a wrong segment or window without erasure")
    for fmt in ACCEPT_SNR:
        chosen = [line for line in lines if line["spec"]["fmt"] == fmt]
        bad = {json.dumps(line["spec"], sort_keys=True) + str(item["step"]) for line in chosen
               for item in line["result"]["segments"] + line["result"]["windows"]}
        print(f"{fmt}: {len(chosen)} runs, {sum(len(line['steps']) for line in chosen)} steps, {len(bad)} failed")
    for key in sorted(set(steps) | set(failed)):
        print(f"{key[0]:8} {key[1]:22} {steps.get(key, 0):5} steps {len(failed.get(key, ())):3} failed")
    for line in lines:
        for item in line["result"]["segments"] + line["result"]["windows"]:
            print(json.dumps(line["spec"]), json.dumps(item))
    turns = [line for line in lines if "turn" in line["result"]]
    for key in sorted({(line["result"]["turn"]["statistic"], line["result"]["turn"]["bound"]) for line in turns}):
        chosen = [line["result"]["turn"] for line in turns
                  if (line["result"]["turn"]["statistic"], line["result"]["turn"]["bound"]) == key]
        flagged = [item for turn in chosen for item in turn["flagged"]]
        caught = [item for item in flagged if item["found"]]
        rest = [item for item in flagged if not item["found"]]
        right = [item for item in rest if 32 * item["wrong"] <= item["bits"]]
        judged = sum(turn["judged"] for turn in chosen)
        print(f"turn rule {key[0]} >= {key[1]} ({key[1] >> 1} with NARROW set): {len(chosen)} runs, {judged} "
              f"unerased segments with a pilot on both sides, {len(caught)} of "
              f"{sum(turn['found'] for turn in chosen)} found wrong caught, {len(rest)} more erased "
              f"({len(right)} with at most 1/32 of the bits wrong, {len(right) / max(judged, 1):.2e} per segment)")
        if caught and "pll" in caught[0]:
            print(f"  caught: statistic {min(item['walk'] for item in caught)} to "
                  f"{max(item['walk'] for item in caught)}, PLL phase off the line between the pilots by at most "
                  f"{max(item['pll'] for item in caught)}, unwrap steps {min(item['unwrap'] for item in caught)} to "
                  f"{max(item['unwrap'] for item in caught)}")
        for line in turns:
            turn = line["result"]["turn"]
            if (turn["statistic"], turn["bound"]) == key:
                for item in turn.get("missed", []):
                    print("  missed", json.dumps(line["spec"]), json.dumps(item))
                for item in turn["flagged"]:
                    if not item["found"]:
                        print("  erased", json.dumps(line["spec"]), json.dumps(item))
        partial = [item for turn in chosen for item in turn.get("partial", [])]
        shares = [item["wrong"] / item["bits"] for item in partial] or [0.0]
        print(f"  unerased segments with a pilot on both sides and more than 1/16 of the bits wrong {len(partial)} "
              f"({100 * min(shares):.1f} % to {100 * max(shares):.1f} %), erased by the rule "
              f"{sum(item['erased'] for item in partial)}")
        kept = [item for item in partial if not item["erased"] and "pll" in item]
        if kept:
            print(f"  the others: statistic at most {max(item['walk'] for item in kept)}, PLL phase off the line "
                  f"between the pilots by at most {max(item['pll'] for item in kept)}, "
                  f"{sum(item['unwrap'] > 0 for item in kept)} with a step of the unwrap count")
    return 0


if __name__ == "__main__":
    sys.exit(main())

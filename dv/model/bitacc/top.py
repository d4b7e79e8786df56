from dataclasses import dataclass, field

import numpy as np

from . import bps, foe, fsync, slip, xpose_in, xpose_out
from .demap import Demap
from .pll import Lanes, end_phase, head_phase
from .skew import Skew

FSYNC_LATENCY = 9


@dataclass
class Result:
    frames: list = field(default_factory=list)
    events: dict = field(default_factory=dict)
    superframes: list = field(default_factory=list)
    records: list = field(default_factory=list)
    foe_updates: list = field(default_factory=list)


class Back:
    """Everything behind the input transposer, with the state that runs on across superframes."""

    lock_detect = True

    def __init__(self, lanes):
        self.lanes = lanes
        self.pll = Lanes(lanes)
        self.skew = Skew()
        self.demap = Demap()
        # misfit reference of the last superframe, with the settings it holds for
        self.fit_reference = None
        # failed end checks of the last lane, which reach the head of the next superframe read out
        self.last_lane_end = np.zeros(2, dtype=bool)

    def run(self, frame):
        cfg = frame["cfg"]
        s = frame["s"]
        lanes = self.lanes
        r = frame["data"].reshape(2, lanes, s, 2)
        head = np.array([head_phase(tap["head"], tap["sb_lfsr"], tap["phase"], tap["freq"]) for tap in frame["taps"]]).T
        p1, q1 = self.pll.run(r, head, cfg, s, frame["first_after_lock"], frame["foe_delta"], frame.get("number"),
                              frame.get("foe_correction", 0), frame.get("foe_window", 0))
        p2, q2, best, unwrap, fit = bps.run(p1, q1, cfg, with_fit=True)
        # the reference holds for the next superframe with the same format, framing and BPS settings
        key = (cfg.fmt, s, cfg.p, cfg.bps_m, cfg.bps_b16, cfg.bps_narrow)
        reference = self.fit_reference[1] if self.fit_reference and self.fit_reference[0] == key else None
        if frame["first_after_lock"]:
            reference = None
        drifted = slip.drift(bps.angle(best, unwrap, cfg), fit, s, cfg.p, cfg.fmt, cfg.bps_narrow, reference)
        self.fit_reference = (key, slip.fit_reference(fit, cfg.p))
        events = {}
        turn, erase = slip.run(p2, q2, frame["sb_lfsr"], cfg, s, events, drifted)
        lock_end = None
        if self.lock_detect:
            locked, lock_end = slip.lock_erase(erase, self.pll.lock)
            flags = np.asarray(self.pll.lock, dtype=bool)[..., :-1]
            events["seg_erased"] += int((flags & ~events["segment_erase"][..., :-1]).sum())
            erase = locked
            events["foreign"] = slip.foreign_tracking(events["foreign"], self.pll.lock, cfg.fmt != 0)
        next_head = frame.get("next_head")
        if next_head is not None:
            next_head = end_phase(head_phase(next_head["head"], next_head["sb_lfsr"], next_head["phase"],
                                             next_head["freq"]))
        end_fail = slip.end_check(self.pll.end, bps.angle(best[..., -1], unwrap[..., -1], cfg), turn, next_head,
                                   cfg.fmt)
        last_end = end_fail[:, -1].copy()
        if lock_end is not None:
            end_fail |= lock_end
        value, pilot, slot_erase = xpose_out.readout(p2, q2, turn, erase, frame["sb_miss"], frame["next_miss"], s,
                                                     cfg.p, end_fail=end_fail, foreign=events["foreign"],
                                                     last_end=last_end, last_drift=drifted[..., -1],
                                                     previous_end=self.last_lane_end)
        self.last_lane_end = end_fail[:, -1].copy() if next_head is not None else np.zeros(2, dtype=bool)
        equalized = self.skew.run(value, slot_erase, cfg, lanes)
        llr = self.demap.run(equalized, pilot, slot_erase, cfg, s, frame["first_after_lock"])

        # the word and the lane seeds are still settling in the first superframe after a lock
        if frame["first_after_lock"]:
            slot_erase = np.ones_like(slot_erase)
            llr[:] = 0
        # SEG_ERASED adds every failed end check, that of the last lane only after a tail status that hit
        seg_erased = events["seg_erased"] + int(end_fail[:, :-1].sum())
        if next_head is not None:
            seg_erased += int(end_fail[:, -1].sum())
        return dict(s=s, llr=llr, pilot=pilot, erase=slot_erase, stream_symbol=frame["stream_symbol"],
                    value=equalized, first_after_lock=frame["first_after_lock"], seg_erased=seg_erased,
                    skew_updates=self.skew.updates_used, noise_pilots=self.demap.pilots_used)


def out_cycle(record, cycles):
    """Cycle in which an aligned beat leaves lds_fsync, counted from the first cycle of the input stream."""
    u = record["u"]
    if record["lane"] == 0:
        return int(cycles[u - 1]) + FSYNC_LATENCY + 1
    return int(cycles[u]) + FSYNC_LATENCY


def next_head_record(records, eof_index, cycles, s, lanes):
    """The sof record that gives the tail status of a superframe, None when the tail status is a miss. The tail status
    is made by the first TAIL_HEADS sub-block heads of the next superframe, which must follow the eof beat as valid
    beats of one framing, the first of them as the first valid beat, the last within 2 S - S/LANES cycles."""
    eof_cycle = out_cycle(records[eof_index], cycles)
    heads = []
    for record in records[eof_index + 1:]:
        if not record["valid"] or record["sof"] != (not heads):
            return None
        if out_cycle(record, cycles) - eof_cycle > 2 * s - s // lanes:
            return None
        if record["sb_first"]:
            heads.append(record)
            if len(heads) == xpose_out.TAIL_HEADS:
                return None if any(head["sb_miss"] for head in heads) else heads[0]
    return None


def next_head_miss(records, eof_index, cycles, s, lanes):
    """Tail status of a superframe: a miss unless every head that makes it came and matched."""
    return next_head_record(records, eof_index, cycles, s, lanes) is None


def superframes(records, cycles, lanes, s_max):
    """Groups the valid aligned beats into superframes from sof to eof or abandon."""
    frames = []
    current = None
    for index, record in enumerate(records):
        if record["abandon"] and current is not None:
            current["abandoned"] = True
            current = None
        if not record["valid"]:
            continue
        if record["sof"]:
            cfg = record["cfg"]
            current = dict(cfg=cfg, s=cfg.s(s_max), s_half=cfg.s_half, bps_m=cfg.bps_m, beats=[], abandoned=False,
                           sof_cycle=out_cycle(record, cycles), eof_cycle=None,
                           first_after_lock=record["first_after_lock"], foe_delta=record["foe_delta"],
                           stream_symbol=record["start"], in_beat=record["start"] // lanes)
            frames.append(current)
        if current is None:
            continue
        current["beats"].append(record)
        if record["eof"]:
            current["eof_cycle"] = out_cycle(record, cycles)
            current["foe_correction"] = record["foe_correction"]
            current["foe_window"] = record["foe_window"]
            current["next_miss"] = next_head_miss(records, index, cycles, current["s"], lanes)
            following = next_head_record(records, index, cycles, current["s"], lanes)
            if following is not None and not current["next_miss"]:
                current["next_head"] = dict(head=following["head"], sb_lfsr=following["sb_lfsr"],
                                            phase=following["phase"], freq=following["freq"])
            current = None

    for number, frame in enumerate(frames, start=1):
        frame["number"] = number
        if frame["eof_cycle"] is None:
            frame["abandoned"] = True
            continue
        beats = frame.pop("beats")
        assert len(beats) == frame["s"]
        data = np.stack([record["data"] for record in beats], axis=1)
        frame["data"] = data.reshape(2, frame["s"] * lanes, 2)
        heads = [record for record in beats if record["sb_first"]]
        frame["taps"] = [dict(head=record["head"], sb_lfsr=record["sb_lfsr"], phase=record["phase"],
                              freq=record["freq"]) for record in heads]
        frame["sb_lfsr"] = np.array([record["sb_lfsr"] for record in heads])
        frame["sb_miss"] = np.array([record["sb_miss"] for record in heads])
    return frames


def run(beats, valid, cfg, lanes, s_max, commits=()):
    cycles = np.flatnonzero(valid)
    symbols = np.moveaxis(beats, 0, 1).reshape(2, -1, 2)
    records = fsync.run(beats, cfg, lanes, s_max, commits)
    for record in records:
        if record["valid"]:
            record["cycle"] = out_cycle(record, cycles)
    updates = foe.run(records, symbols, lanes, s_max)
    frames = superframes(records, cycles, lanes, s_max)
    complete = xpose_in.accept(frames, s_max)
    back = Back(lanes)
    result = Result(superframes=frames, records=records, foe_updates=updates)
    result.frames = [back.run(frame) for frame in complete]
    return result

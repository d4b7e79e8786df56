#!/usr/bin/env python3
import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

import channel  # noqa: E402
from bitacc import regs, top  # noqa: E402
from bitacc.fixed import LLR_N, LLR_W  # noqa: E402

S_MAX = 512


def hex_rows(values, width):
    """values: (rows, fields) ints; field f sits at bit width*f of each row; returns one hex string per row."""
    values = np.asarray(values, dtype=np.int64)
    rows, count = values.shape
    bits = (values[..., None] >> np.arange(width)) & 1
    bits = bits.reshape(rows, count * width)
    pad = (-bits.shape[1]) % 4
    bits = np.concatenate([bits, np.zeros((rows, pad), np.int64)], axis=1)
    nibbles = (bits.reshape(rows, -1, 4) << np.arange(4)).sum(axis=-1)[:, ::-1]
    digits = np.array(list("0123456789abcdef"))[nibbles]
    return ["".join(row) for row in digits]


def read_meta(folder):
    meta = {}
    with open(Path(folder) / "meta.txt") as handle:
        for line in handle:
            key, value = line.split()
            meta[key] = int(value)
    return meta


def write_meta(folder, meta):
    with open(Path(folder) / "meta.txt", "w") as handle:
        handle.writelines(f"{key} {value}\n" for key, value in meta.items())


def write_rows(path, rows):
    with open(path, "w") as handle:
        handle.writelines(row + "\n" for row in rows)


def output_rows(frames, lanes, m):
    data, user, last, bits, mask = [], [], [], [], []
    for frame in frames:
        s = frame["s"]
        pilot = np.broadcast_to(frame["pilot"].reshape(s, lanes), (2, s, lanes)).transpose(1, 0, 2)
        erase = frame["erase"].reshape(2, s, lanes).transpose(1, 0, 2)
        llr = frame["llr"].reshape(2, s, lanes, LLR_N).transpose(1, 0, 2, 3)
        data += hex_rows(llr.reshape(s, -1), LLR_W)
        user += hex_rows(np.stack([pilot, erase], axis=-1).reshape(s, -1), 1)
        last += ["1" if beat == s - 1 else "0" for beat in range(s)]
        label = np.zeros((2, s * lanes, LLR_N), dtype=np.int64)
        label[..., :2 * m] = frame["tx_bits"][..., :2 * m]
        label = label.reshape(2, s, lanes, LLR_N).transpose(1, 0, 2, 3)
        label[pilot] = 0
        bits += hex_rows(label.reshape(s, -1), 1)
        mask += hex_rows((~pilot).reshape(s, -1), 1)
    return data, user, last, bits, mask


def insert_gap(valid, cycle, length):
    return np.concatenate([valid[:cycle], np.zeros(length, dtype=bool), valid[cycle:]])


def simulate(case, received, cfg, lanes):
    """Applies the directed events of the case to the stimulus and runs the model over every reset segment."""
    valid = received.valid.copy()
    writes = regs.config_writes(cfg)
    events = {}
    commits = []
    s = case.s

    def first_beat(superframe):
        return (case.stream_offset + superframe * lanes * s) // lanes

    # commit written in the middle of the superframe before the one it must reach, or from commit_beat of it on
    if "commit_superframe" in case.model:
        new_cfg = regs.with_fields(cfg, case.model.get("commit", {}))
        late = regs.config_writes(new_cfg)
        events["late_regs_from"] = len(writes)
        writes = writes + late
        cycles = np.flatnonzero(valid)
        cycle = int(cycles[first_beat(case.model["commit_superframe"] - 1) + case.model.get("commit_beat", s // 2)])
        events["late_regs_cycle"] = cycle
        commits.append((int(np.searchsorted(cycles, cycle + 2 * len(late))), new_cfg))

    # stream cut short by whole beats at its end
    if "trim_beats" in case.model:
        keep = received.beats.shape[0] - int(case.model["trim_beats"])
        received.beats = received.beats[:keep]
        valid = valid[:int(np.flatnonzero(valid)[keep - 1]) + 1]

    # reset in the middle of a superframe after the one before it has drained, or at a given beat before the first
    # lock, when nothing is in flight
    segments = [(0, received.beats.shape[0], valid)]
    if "reset_superframe" in case.model or "reset_beat" in case.model:
        length = int(case.model.get("reset_len", 4))
        if "reset_beat" in case.model:
            reset_beat = int(case.model["reset_beat"])
        else:
            first = first_beat(case.model["reset_superframe"])
            valid = insert_gap(valid, int(np.flatnonzero(valid)[first + 8]), 3 * S_MAX + 400)
            reset_beat = first + s // 2
        reset_cycle = int(np.flatnonzero(valid)[reset_beat])
        valid = insert_gap(valid, reset_cycle + length, 2 * len(writes) + 16)
        cycles = np.flatnonzero(valid)
        resume = int(np.searchsorted(cycles, reset_cycle + length))
        events["reset_cycle"] = reset_cycle
        events["reset_len"] = length
        segments = [(0, reset_beat, valid[:reset_cycle]), (resume, received.beats.shape[0],
                                                              valid[reset_cycle + length:])]
        commits = [(beat, new) for beat, new in commits if beat < reset_beat]

    received.valid = valid
    frames = []
    for begin, end, segment_valid in segments:
        segment_commits = [(beat - begin, new) for beat, new in commits if begin <= beat < end]
        result = top.run(received.beats[begin:end], segment_valid, cfg, lanes, S_MAX, segment_commits)
        for frame in result.frames:
            frame["stream_symbol"] += begin * lanes
        frames += result.frames
    return writes, frames, events


def write(directory, case, received, cfg, writes, frames, events, lanes):
    directory = Path(directory)
    directory.mkdir(parents=True, exist_ok=True)
    channel.write_stimulus(received, directory)
    write_rows(directory / "regs.hex", [f"{addr:08x}{data & 0xFFFF_FFFF:08x}" for addr, data in writes])

    for frame in frames:
        start = frame["stream_symbol"]
        frame["tx_bits"] = received.bits[:, start:start + lanes * frame["s"], :]
    data, user, last, bits, mask = output_rows(frames, lanes, cfg.m)
    for name, rows in (("out_data", data), ("out_user", user), ("out_last", last), ("tx_bits", bits),
                       ("tx_mask", mask)):
        write_rows(directory / f"{name}.hex", rows)

    meta = {
        "lanes": lanes,
        "s_max": S_MAX,
        "s": case.s,
        "p": case.p,
        "fmt": cfg.fmt,
        "seed": case.seed,
        "cycles": int(received.valid.size),
        "in_beats": int(received.beats.shape[0]),
        "out_beats": len(data),
    }

    meta.update(latency_keys(frames, received.valid, lanes))
    meta.update(events)
    write_meta(directory, meta)
    return meta


def latency_keys(frames, valid, lanes, s=None):
    """Latency on the first output superframe (of size s, when given) that arrived without gaps, together with the
    input beat that completes its last aligned beat when the framing does not start at lane 0."""
    beat_cycles = np.flatnonzero(valid)
    out_beat = 0
    for frame in frames:
        first = frame["stream_symbol"] // lanes
        last = first + frame["s"]
        if (s is None or frame["s"] == s) and last < beat_cycles.size and \
                beat_cycles[last] - beat_cycles[first] == last - first:
            return dict(latency_in_beat=first, latency_out_beat=out_beat, latency_s=frame["s"])
        out_beat += frame["s"]
    return {}


def build(name, out, lanes):
    case = channel.Case.load(name, lanes=lanes)
    received = channel.run(case)
    cfg = regs.config_from_case(case, S_MAX)
    writes, frames, events = simulate(case, received, cfg, lanes)
    return write(out, case, received, cfg, writes, frames, events, lanes)


def case_command(build_case, argv=None):
    """Command line shared by the vector writers: case, output folder and lane count."""
    parser = argparse.ArgumentParser()
    parser.add_argument("case")
    parser.add_argument("out")
    parser.add_argument("--lanes", type=int, default=8)
    args = parser.parse_args(argv)
    meta = build_case(args.case, args.out, args.lanes)
    print(" ".join(f"{key}={value}" for key, value in meta.items()))


def main(argv=None):
    case_command(build, argv)


if __name__ == "__main__":
    main()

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


def write(directory, case, received, cfg, result, lanes):
    directory = Path(directory)
    directory.mkdir(parents=True, exist_ok=True)
    channel.write_stimulus(received, directory)

    writes = regs.config_writes(cfg)
    write_rows(directory / "regs.hex", [f"{addr:08x}{data & 0xFFFF_FFFF:08x}" for addr, data in writes])

    frames = result.frames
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
    # latency on the first output superframe that arrived without gaps
    beat_cycles = np.flatnonzero(received.valid)
    out_beat = 0
    for frame in frames:
        first = frame["stream_symbol"] // lanes
        last = first + frame["s"] - 1
        if last < beat_cycles.size and beat_cycles[last] - beat_cycles[first] == frame["s"] - 1:
            meta["latency_in_beat"] = first
            meta["latency_out_beat"] = out_beat
            meta["latency_s"] = frame["s"]
            break
        out_beat += frame["s"]
    meta.update(result.events)
    with open(directory / "meta.txt", "w") as handle:
        handle.writelines(f"{key} {value}\n" for key, value in meta.items())
    return meta


def main(argv=None):
    parser = argparse.ArgumentParser()
    parser.add_argument("case")
    parser.add_argument("out")
    parser.add_argument("--lanes", type=int, default=8)
    args = parser.parse_args(argv)

    case = channel.Case.load(args.case, lanes=args.lanes)
    received = channel.run(case)
    cfg = regs.config_from_case(case, S_MAX)
    result = top.run(received.beats, received.valid, cfg, args.lanes, S_MAX)
    meta = write(args.out, case, received, cfg, result, args.lanes)
    print(" ".join(f"{key}={value}" for key, value in meta.items()))


if __name__ == "__main__":
    main()

import argparse
import functools
import unittest.mock

import numpy as np

import ber
import channel
import float_model
from bitacc import bps, regs, top, xpose_in

S_MAX = 512


def measure(case, received, skip=1, reference=None):
    """Errors and bits of the unerased data slots of the bit-accurate model after the first skip output superframes;
    with a floating-point result as reference, also its errors on the same slots and the number of data slots."""
    cfg = regs.config_from_case(case, S_MAX)
    records = top.fsync.run(received.beats, cfg, case.lanes, S_MAX, ())
    top.foe.run(records, np.moveaxis(received.beats, 0, 1).reshape(2, -1, 2), case.lanes, S_MAX)
    frames = xpose_in.accept(top.superframes(records, np.flatnonzero(received.valid), case.lanes, S_MAX), S_MAX)
    back = top.Back(case.lanes)
    errors = counted = same = slots = 0
    for index, frame in enumerate(frames):
        result = back.run(frame)
        if index < skip:
            continue
        start = result["stream_symbol"]
        span = slice(start, start + case.lanes * result["s"])
        sent = received.bits[:, span, :2 * cfg.m]
        hard = (result["llr"][..., :2 * cfg.m] < 0).astype(np.uint8)
        wrong = (hard != sent).sum(axis=-1)
        data = ~result["pilot"][None]
        keep = data & ~result["erase"]
        errors += int(wrong[keep].sum())
        counted += int(keep.sum()) * 2 * cfg.m
        if reference is not None:
            offset = slice(span.start - received.offset, span.stop - received.offset)
            same += int((reference.bits[:, offset] != sent).sum(axis=-1)[keep].sum())
            slots += int(data.sum()) * 2
    if reference is not None:
        return errors, counted, same, slots
    return errors, counted


def ratio(case, skip):
    received = channel.run(case)
    whole = float_model.run(received, float_model.Settings(**case.model), skip=1)
    errors, counted, same, slots = measure(case, received, skip, whole)
    print(f"{case.name} at {case.snr_db:.2f} dB, LANES = {case.lanes}, {case.superframes} superframes: "
          f"floating-point BER {whole.ber:.4e} after one superframe, bit-accurate BER {errors / counted:.4e} on its "
          f"unerased data slots after {skip} output superframes ({errors} of {counted}), ratio "
          f"{errors / counted / whole.ber:.3f}; floating-point BER on the same slots {same / counted:.4e}, ratio "
          f"{errors / max(same, 1):.3f}; bit-accurate erased "
          f"{1 - counted / (slots * 2 * regs.config_from_case(case, S_MAX).m):.4f} of the data slots", flush=True)


def closed_form(case, skip, distance_frac):
    received = channel.run(case)
    reference = float(ber.closed_form(case.fmt, case.snr_db))
    whole = float_model.run(received, float_model.Settings(**case.model), skip=1)
    errors, counted, same, _ = measure(case, received, skip, whole)
    print(f"{case.name} at {case.snr_db:.2f} dB, LANES = {case.lanes}, {case.superframes} superframes, seeds "
          f"{case.data_seed} and {case.noise_seed}, closed form {reference:.4e}")
    print(f"bit-accurate model: BER {errors / counted:.4e} ({errors} of {counted}), ratio {errors / counted / reference:.4f}"
          f"; floating-point model on the same slots {same / counted:.4e} ({same}), ratio {same / counted / reference:.4f}",
          flush=True)
    if distance_frac is not None:
        widths = bps.WIDTHS.copy(dist_frac=distance_frac, dist_w=distance_frac + 2, narrow_dist_w=distance_frac + 1)
        with unittest.mock.patch.object(bps, "run", functools.partial(bps.run, widths=widths)):
            errors, counted = measure(case, received, skip)
        print(f"bit-accurate model with BPS distances in 2^-{distance_frac} of the squared grid unit: BER "
              f"{errors / counted:.4e} ({errors} of {counted}), ratio {errors / counted / reference:.4f}", flush=True)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("case", nargs="?", default="qam16_awgn")
    parser.add_argument("--superframes", type=int)
    parser.add_argument("--snr", type=float)
    parser.add_argument("--data-seed", type=int)
    parser.add_argument("--noise-seed", type=int)
    parser.add_argument("--ratio", action="store_true", help="bit-accurate against floating-point BER")
    parser.add_argument("--skip", type=int, default=1, help="output superframes left out of the bit-accurate count")
    parser.add_argument("--distance-frac", type=int, help="also run the BPS with distances in 2^-N")
    parser.add_argument("--model", action="append", default=[], metavar="NAME=VALUE",
                        help="replaces one integer setting of the case, for example kp_shift=7")
    args = parser.parse_args()
    overrides = {key: value for key, value in (("superframes", args.superframes), ("snr_db", args.snr),
                                               ("data_seed", args.data_seed), ("noise_seed", args.noise_seed))
                 if value is not None}
    case = channel.Case.load(args.case, **overrides)
    for item in args.model:
        name, value = item.split("=")
        case.model = dict(case.model, **{name: int(value)})
    if args.ratio:
        ratio(case, args.skip)
    else:
        closed_form(case, args.skip, args.distance_frac)


if __name__ == "__main__":
    main()

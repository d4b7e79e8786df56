import argparse
from types import SimpleNamespace

import numpy as np

import channel
import float_model
import tx
from bitacc import bps, regs, slip, top, xpose_in, xpose_out
from bitacc.fixed import PHASE_MOD

S_MAX = 512
STAGES = ("pll", "bps", "skew", "demap")


class FloatLanes:
    """The PLL lanes in floating point behind the same interface as the bit-accurate lanes."""

    def __init__(self, lanes):
        self.lanes = lanes
        self.sample = np.zeros((2, lanes))
        self.mean = np.zeros(2)
        self.trend = np.zeros(2)
        self.after_lock = False
        self.number = 0
        self.s_half = 0
        self.correction = 0
        self.unseeded = False
        self.iq = {"c": np.stack([np.eye(2)] * 2), "steps": [None, None], "history": []}

    def run(self, r, head, cfg, s, first_after_lock, foe_delta, number, correction=0):
        grid = 2.0**cfg.g
        change = 2 * np.pi * foe_delta / PHASE_MOD
        settings = float_model.Settings(kp_shift=cfg.pll_kp, ki_shift=cfg.pll_ki, joint=bool(cfg.pll_joint),
                                        iq_mu_shift=cfg.iq_mu, iq_freeze=bool(cfg.iq_freeze[0]))
        config = SimpleNamespace(m=cfg.m, fmt=cfg.fmt)
        continues = number == self.number + 1 and cfg.s_half == self.s_half
        self.number, self.s_half = number, cfg.s_half
        unseeded = bool(first_after_lock)
        follows_unseeded = self.unseeded
        missed = self.correction if self.after_lock and not continues else 0
        self.after_lock, self.unseeded = bool(first_after_lock), unseeded
        self.correction = correction if first_after_lock else 0
        if first_after_lock:
            seed = np.full((2, self.lanes), 2 * np.pi * correction / PHASE_MOD)
        else:
            seed = self.sample + self.trend[:, None] - change - 2 * np.pi * missed / PHASE_MOD
        previous = self.mean - change
        head_phase = 2 * np.pi * np.asarray(head, dtype=float) / PHASE_MOD
        x = (r[..., 0] + 1j * r[..., 1]) / grid
        y, c_symbol, self.sample = float_model.run_pll(x, head_phase, seed, self.iq, settings, config)
        self.mean = self.sample.mean(axis=1)
        half = self.lanes // 2
        slope = 2 * (self.sample[:, half:].mean(axis=1) - self.sample[:, :half].mean(axis=1))
        if unseeded or follows_unseeded:
            self.trend = slope if self.lanes >= float_model.SLOPE_LANES else np.zeros(2)
        else:
            self.trend = self.mean - previous
        c = np.moveaxis(c_symbol, 0, 1)[:, None]
        p = float_model.apply_c(c, y) * grid
        q = float_model.apply_c(c, 1j * y) * grid
        return np.stack([p.real, p.imag], axis=-1), np.stack([q.real, q.imag], axis=-1)


def float_bps(p, q, cfg):
    grid = 2.0**cfg.g
    p1 = (p[..., 0] + 1j * p[..., 1]) / grid
    q1 = (q[..., 0] + 1j * q[..., 1]) / grid
    count = 16 if cfg.bps_b16 else 32
    half_range = np.pi / 8 if cfg.bps_narrow else np.pi / 4
    phases = (2 * np.arange(count) - count + 1) * half_range / count
    distance = np.stack([np.abs(z - float_model.slice_grid(z, cfg.m)) ** 2
                         for z in (np.cos(phase) * p1 + np.sin(phase) * q1 for phase in phases)])
    best = np.argmin(bps.window_sums(distance, cfg.bps_m), axis=0)
    quarter = np.zeros_like(best)
    if not cfg.bps_narrow:
        delta = np.diff(best, axis=-1)
        step = np.where(delta > count // 2, -1, np.where(delta < -(count // 2), 1, 0))
        quarter[..., 1:] = np.cumsum(step, axis=-1)
    angle = phases[best] + quarter * np.pi / 2
    p2 = (np.cos(angle) * p1 + np.sin(angle) * q1) * grid
    q2 = (-np.sin(angle) * p1 + np.cos(angle) * q1) * grid
    return np.stack([p2.real, p2.imag], axis=-1), np.stack([q2.real, q2.imag], axis=-1)


class FloatSkew:
    def __init__(self):
        self.taps = np.zeros((2, 2, float_model.SKEW_TAPS))
        self.taps[..., float_model.SKEW_CENTER] = 1.0
        self.state = [{}, {}]

    def run(self, value, erase, cfg, lanes):
        settings = float_model.Settings(skew_mu_shift=cfg.skew_mu, skew_freeze=bool(cfg.skew_freeze))
        config = SimpleNamespace(lanes=lanes, m=cfg.m, fmt=cfg.fmt)
        grid = 2.0**cfg.g
        out = np.empty(value.shape)
        for pol in range(2):
            x = (value[pol, :, 0] + 1j * value[pol, :, 1]) / grid
            y = float_model.run_skew(x, erase[pol], self.taps[pol], self.state[pol], settings, config) * grid
            out[pol, :, 0] = y.real
            out[pol, :, 1] = y.imag
        return out


class Back(top.Back):
    """The back end with any of its stages in floating point."""

    def __init__(self, lanes, floating):
        super().__init__(lanes)
        self.floating = floating
        if "pll" in floating:
            self.pll = FloatLanes(lanes)
        if "skew" in floating:
            self.skew = FloatSkew()

    def run(self, frame):
        cfg = frame["cfg"]
        s = frame["s"]
        r = frame["data"].reshape(2, self.lanes, s, 2)
        head = np.array([top.head_phase(tap["head"], tap["sb_lfsr"], tap["phase"], tap["freq"])
                         for tap in frame["taps"]]).T
        p1, q1 = self.pll.run(r, head, cfg, s, frame["first_after_lock"], frame["foe_delta"], frame["number"],
                                frame.get("foe_correction", 0))
        if "bps" in self.floating:
            p2, q2 = float_bps(p1, q1, cfg)
        else:
            if "pll" in self.floating:
                p1, q1 = np.floor(p1 + 0.5).astype(np.int64), np.floor(q1 + 0.5).astype(np.int64)
            p2, q2, _, _ = bps.run(p1, q1, cfg)
        turn, erase = slip.run(p2, q2, frame["sb_lfsr"], cfg, s)
        if p2.dtype.kind == "f":
            # the bit-accurate quarter turn saturates in integers
            segment = np.arange(s) // cfg.p
            value = float_model.turn(p2[..., 0] + 1j * p2[..., 1], q2[..., 0] + 1j * q2[..., 1],
                                     turn[:, :, segment][None])[0]
            value = np.stack([value.real, value.imag], axis=-1).reshape(2, self.lanes * s, 2)
            _, pilot, slot_erase = xpose_out.readout(np.zeros(p2.shape, np.int64), np.zeros(q2.shape, np.int64),
                                                     turn, erase, frame["sb_miss"], s, cfg.p)
        else:
            value, pilot, slot_erase = xpose_out.readout(p2, q2, turn, erase, frame["sb_miss"], s, cfg.p)
        if "skew" not in self.floating and value.dtype.kind == "f":
            value = np.floor(value + 0.5).astype(np.int64)
        equalized = self.skew.run(value, slot_erase, cfg, self.lanes)
        if "demap" in self.floating:
            hard = tx.demodulate_hard((equalized[..., 0] + 1j * equalized[..., 1]) / 2.0**cfg.g, cfg.m)
        else:
            llr = self.demap.run(np.floor(equalized + 0.5).astype(np.int64), pilot, slot_erase, cfg, s,
                                 frame["first_after_lock"])
            hard = (llr[..., :2 * cfg.m] < 0).astype(np.uint8)
        return dict(s=s, hard=hard, pilot=pilot, erase=slot_erase, stream_symbol=frame["stream_symbol"])


def measure(case, received, floating, skip=1, reference=None):
    """Errors and bits of the unerased data slots after the first skip superframes; with a floating-point result as
    reference, also its errors on the same slots and the number of data slots."""
    cfg = regs.config_from_case(case, S_MAX)
    records = top.fsync.run(received.beats, cfg, case.lanes, S_MAX, ())
    top.foe.run(records, np.moveaxis(received.beats, 0, 1).reshape(2, -1, 2), case.lanes, S_MAX)
    frames = xpose_in.accept(top.superframes(records, np.flatnonzero(received.valid), case.lanes, S_MAX), S_MAX)
    back = Back(case.lanes, floating)
    errors = counted = same = slots = 0
    for index, frame in enumerate(frames):
        result = back.run(frame)
        if index < skip:
            continue
        start = result["stream_symbol"]
        span = slice(start, start + case.lanes * result["s"])
        sent = received.bits[:, span, :2 * cfg.m]
        wrong = (result["hard"] != sent).sum(axis=-1)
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


def ratio(name, superframes, skip):
    overrides = {"superframes": superframes} if superframes else {}
    case = channel.Case.load(name, **overrides)
    received = channel.run(case)
    whole = float_model.run(received, float_model.Settings(**case.model), skip=1)
    errors, counted, same, slots = measure(case, received, frozenset(), skip=skip, reference=whole)
    print(f"{case.name} at {case.snr_db:.2f} dB, LANES = {case.lanes}, {case.superframes} superframes: "
          f"floating-point BER {whole.ber:.4e} after one superframe, bit-accurate BER {errors / counted:.4e} on its "
          f"unerased data slots after {skip} output superframes ({errors} of {counted}), ratio {errors / counted / whole.ber:.3f}; floating-point BER "
          f"on the same slots {same / counted:.4e}, ratio {errors / max(same, 1):.3f}; bit-accurate erased "
          f"{1 - counted / (slots * 2 * regs.config_from_case(case, S_MAX).m):.4f} of the data slots", flush=True)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("case", nargs="?", default="qam16_awgn")
    parser.add_argument("--superframes", type=int)
    parser.add_argument("--snr", type=float)
    parser.add_argument("--rows", default="fixed,float,one-fixed,one-float")
    parser.add_argument("--ratio", action="store_true", help="bit-accurate against floating-point BER only")
    parser.add_argument("--skip", type=int, default=1, help="output superframes left out of the bit-accurate count")
    args = parser.parse_args()
    if args.ratio:
        ratio(args.case, args.superframes, args.skip)
        return
    overrides = {key: value for key, value in (("superframes", args.superframes), ("snr_db", args.snr))
                 if value is not None}
    case = channel.Case.load(args.case, **overrides)
    received = channel.run(case)

    rows = []
    for kind in args.rows.split(","):
        if kind == "fixed":
            rows.append(("every stage fixed", frozenset()))
        elif kind == "float":
            rows.append(("every stage float", frozenset(STAGES)))
        elif kind == "one-fixed":
            rows += [(f"only {stage} fixed", frozenset(STAGES) - {stage}) for stage in STAGES]
        elif kind == "one-float":
            rows += [(f"only {stage} float", frozenset({stage})) for stage in STAGES]

    whole = float_model.run(received, float_model.Settings(**case.model), skip=1)
    print(f"{case.name} at {case.snr_db:.2f} dB, LANES = {case.lanes}, {case.superframes} superframes")
    print(f"floating-point model: BER {whole.ber:.4e} ({whole.errors} of {whole.counted})")
    for label, floating in rows:
        errors, counted = measure(case, received, floating)
        print(f"{label}: BER {errors / counted:.4e} ({errors} of {counted})", flush=True)


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
import argparse
import multiprocessing
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

import channel  # noqa: E402
from bitacc import bps, regs, top  # noqa: E402
from bitacc.fixed import BITS_PER_DIM  # noqa: E402
from loss_budget import SECTION, table  # noqa: E402

ROOT = Path(__file__).resolve().parents[2]
S_MAX = 512
CASES = ("qam16_impaired", "qam64_impaired", "qpsk_impaired")
MODES = {
    "B = 32, +/-pi/4": dict(bps_b16=0, bps_narrow=0),
    "B = 32, +/-pi/8": dict(bps_b16=0, bps_narrow=1),
    "B = 16, +/-pi/4": dict(bps_b16=1, bps_narrow=0),
    "B = 16, +/-pi/8": dict(bps_b16=1, bps_narrow=1),
}

PRESENT = bps.Widths(test_frac=None, test_w=None, coef_frac=10, err_frac=4, err_w=5, dist_frac=4, dist_w=5,
                     narrow_dist_w=5)
CHOSEN = bps.WIDTHS
STEPS = [
    ("p' and q' rounded to 1/16 grid unit", PRESENT.copy(test_frac=4)),
    ("p' and q' rounded to 1/16 grid unit, 9 bits", PRESENT.copy(test_frac=4, test_w=9)),
    ("p' and q' rounded to 1/16 grid unit, 8 bits", PRESENT.copy(test_frac=4, test_w=8)),
    ("p' and q' rounded to 1/8 grid unit, error in 1/8", PRESENT.copy(test_frac=3, err_frac=3, err_w=4, dist_frac=3,
                                                                      dist_w=4, narrow_dist_w=4)),
    ("coefficients with 8 fraction bits", PRESENT.copy(coef_frac=8)),
    ("coefficients with 7 fraction bits", PRESENT.copy(coef_frac=7)),
    ("distance clipped at 63/16 (6 bits)", PRESENT.copy(dist_w=6, narrow_dist_w=6)),
    ("distance clipped at 63/16 over +/-pi/4 only", PRESENT.copy(dist_w=6)),
    ("distance in 1/8, clipped at 31/8 (5 bits)", PRESENT.copy(dist_frac=3, narrow_dist_w=5)),
    ("distance in 1/8, clipped at 15/8 (4 bits)", PRESENT.copy(dist_frac=3, dist_w=4, narrow_dist_w=4)),
    ("error in 1/8 (4 bits), distance clipped at 63/16", PRESENT.copy(err_frac=3, err_w=4, dist_w=6,
                                                                      narrow_dist_w=6)),
    ("error in 1/8 (4 bits), distance in 1/8 (5 bits)", PRESENT.copy(err_frac=3, err_w=4, dist_frac=3)),
    ("chosen set", CHOSEN),
]
STEP_MODES = ("B = 32, +/-pi/4", "B = 32, +/-pi/8")
NAMES = {"qam16_impaired": "16-QAM", "qam64_impaired": "64-QAM", "qpsk_impaired": "QPSK"}


class Back(top.Back):
    """The back end with the PLL output of a first run, so that only the BPS and the units behind it rerun."""

    def __init__(self, lanes, cache, widths, mode):
        super().__init__(lanes)
        self.cache = cache
        self.widths = widths
        self.mode = mode

    def run(self, frame):
        index = frame["index"]
        if index not in self.cache:
            cfg = frame["cfg"]
            s = frame["s"]
            r = frame["data"].reshape(2, self.lanes, s, 2)
            head = np.array([top.head_phase(tap["head"], tap["sb_lfsr"], tap["phase"], tap["freq"])
                             for tap in frame["taps"]]).T
            self.cache[index] = self.pll.run(r, head, cfg, s, frame["first_after_lock"], frame["foe_delta"],
                                             correction=frame.get("foe_correction", 0))
        p1, q1 = self.cache[index]
        cfg = frame["cfg"].copy(**self.mode)
        s = frame["s"]
        p2, q2, _, _ = bps.run(p1, q1, cfg, self.widths)
        turn, erase = top.slip.run(p2, q2, frame["sb_lfsr"], cfg, s)
        value, pilot, slot_erase = top.xpose_out.readout(p2, q2, turn, erase, frame["sb_miss"], s, cfg.p)
        equalized = self.skew.run(value, slot_erase, cfg, self.lanes)
        llr = self.demap.run(equalized, pilot, slot_erase, cfg, s, frame["first_after_lock"])
        return dict(s=s, llr=llr, pilot=pilot, erase=slot_erase, stream_symbol=frame["stream_symbol"])


class Study:
    def __init__(self, name, superframes, lanes):
        self.case = channel.Case.load(name, lanes=lanes)
        if superframes:
            middle = (1 + (superframes - 1) // 2) * lanes * S_MAX
            self.case = channel.Case.load(name, lanes=lanes, superframes=superframes, tone_cross=middle)
        self.lanes = lanes
        self.received = channel.run(self.case)
        self.cfg = regs.config_from_case(self.case, S_MAX)
        self.cycles = np.flatnonzero(self.received.valid)
        records = top.fsync.run(self.received.beats, self.cfg, lanes, S_MAX)
        symbols = np.moveaxis(self.received.beats, 0, 1).reshape(2, -1, 2)
        top.foe.run(records, symbols, lanes, S_MAX)
        frames = top.superframes(records, self.cycles, lanes, S_MAX)
        self.frames = top.xpose_in.accept(frames, S_MAX)
        for index, frame in enumerate(self.frames):
            frame["index"] = index
        self.cache = {}

    def ber(self, widths, mode, skip=1):
        back = Back(self.lanes, self.cache, widths, mode)
        errors = bits = erased = slots = 0
        m = BITS_PER_DIM[self.cfg.fmt]
        for frame in self.frames:
            out = back.run(frame)
            if frame["index"] < skip:
                continue
            start = out["stream_symbol"]
            sent = self.received.bits[:, start:start + out["llr"].shape[1], :2 * m]
            data = ~out["pilot"]
            kept = data[None, :] & ~out["erase"]
            decided = out["llr"][..., :2 * m] < 0
            errors += int((decided != sent)[kept].sum())
            bits += int(kept.sum()) * 2 * m
            erased += int((data[None, :] & out["erase"]).sum())
            slots += 2 * int(data.sum())
        return errors / bits, erased / slots, bits


def measure(name, superframes, lanes):
    study = Study(name, superframes, lanes)
    results = {}
    for mode_name, mode in MODES.items():
        results[mode_name, "present"] = study.ber(PRESENT, mode)
        for label, widths in (STEPS if mode_name in STEP_MODES else STEPS[-1:]):
            results[mode_name, label] = study.ber(widths, mode)
    return name, study.case, results


def section(results, cases, superframes, command):
    symbols = results[cases[0]][2][STEP_MODES[0], "present"][2] // (2 * BITS_PER_DIM[1] * 2)
    frames = results[cases[0]][1].superframes
    lines = [
        SECTION,
        "-" * len(SECTION),
        "",
        f"This section is generated by ``{command}`` from the bit-accurate model. It runs the whole bit-accurate"
        " chain once up to the PLL output and then the BPS and every unit behind it once per arithmetic, on the"
        f" same channel. Each case runs {frames} superframes with the tone crossing in the middle of the"
        " measured ones and counts the hard decisions of the unerased data slots after one superframe of settling"
        f" (about {symbols} symbols per polarization for 16-QAM). The ratio is to the BER with the present"
        " arithmetic, which keeps p' and q' at full resolution, uses the 10-bit coefficients, and clips the error"
        " at 31/16 of the grid unit and the distance at 31/16 of its square. The channels are the impaired cases"
        " at the SNR of their case files. Differences of about 2% are within the noise of the count.",
        "",
        "Chosen arithmetic",
        "~~~~~~~~~~~~~~~~~",
        "",
    ]
    chosen = CHOSEN
    rows = [
        ["p' and q' in the tests", "full, 12 bits", f"1/{1 << chosen.test_frac} grid unit, {chosen.test_w} bits"],
        ["test coefficients", "10 fraction bits", f"{chosen.coef_frac} fraction bits"],
        ["test vector z", "13 bits", f"{chosen.test_w + 1} bits"],
        ["slicer error", "1/16 grid unit, 5 bits", f"1/{1 << chosen.err_frac} grid unit, {chosen.err_w} bits"],
        ["distance", "1/16 grid unit squared, clipped at 31/16",
         f"1/{1 << chosen.dist_frac} grid unit squared, clipped at {(1 << chosen.dist_w) - 1}/16 over +/-pi/4"
         f" and {(1 << chosen.narrow_dist_w) - 1}/16 over +/-pi/8"],
        ["window RAM word", "160 bits", f"{32 * chosen.dist_w} bits"],
        ["running sums and argmin", "11 bits", f"{chosen.sum_w()} bits"],
    ]
    lines += table(rows, ["Quantity", "Present", "Chosen"])
    lines += ["", "One change at a time with B = 32, over +/-pi/4 (the register default) and +/-pi/8:", ""]
    rows = []
    for label, _ in STEPS:
        row = [label]
        for name in cases:
            for mode_name in STEP_MODES:
                rate, _, _ = results[name][2][mode_name, label]
                base, _, _ = results[name][2][mode_name, "present"]
                row.append(f"{rate / base:.3f}")
        rows.append(row)
    header = ["Change from the present arithmetic"]
    for name in cases:
        header += [f"{NAMES[name]} pi/4", f"{NAMES[name]} pi/8"]
    lines += table(rows, header)
    lines += ["", "The chosen set in every mode (BER with the present arithmetic, then the ratio):", ""]
    rows = []
    for mode_name in MODES:
        row = [mode_name]
        for name in cases:
            rate, _, _ = results[name][2][mode_name, "chosen set"]
            base, _, _ = results[name][2][mode_name, "present"]
            row += [f"{base:.3e}", f"{rate / base:.3f}"]
        rows.append(row)
    header = ["Mode"]
    for name in cases:
        header += [f"{NAMES[name]} BER", "Ratio"]
    lines += table(rows, header)
    return lines


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--superframes", type=int)
    parser.add_argument("--lanes", type=int, default=128)
    parser.add_argument("--output", default=str(ROOT / "doc" / "loss_budget.rst"))
    args = parser.parse_args()

    with multiprocessing.Pool(len(CASES)) as pool:
        done = pool.starmap(measure, [(name, args.superframes, args.lanes) for name in CASES])
    results = {name: (name, case, rows) for name, case, rows in done}

    command = "python3 dv/model/bps_widths.py"
    if args.superframes:
        command += f" --superframes {args.superframes}"
    path = Path(args.output)
    text = path.read_text()
    if f"\n{SECTION}\n" in text:
        text = text[:text.index(f"\n{SECTION}\n") + 1]
    else:
        text += "\n"
    path.write_text(text + "\n".join(section(results, list(CASES), args.superframes, command)) + "\n")


if __name__ == "__main__":
    main()

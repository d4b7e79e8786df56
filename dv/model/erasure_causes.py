#!/usr/bin/env python3
"""Erased segments of a directed case by cause, per output superframe, from the bit-accurate model."""
import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

import directed  # noqa: E402
import lock_detect  # noqa: E402
from bitacc import demap, fsync, pll, regs, slip, xpose_out  # noqa: E402
from bitacc.fixed import HEAD_PILOTS  # noqa: E402

CAUSES = ("head", "segment", "tail", "edge", "end", "turn", "shifted")

# failing end sums of a 64-QAM check from 1/16 turn, against the 7/64 turn of lds_slip
SIXTEENTH_LOW, SIXTEENTH_HIGH = 32, 480
END_BINS = ("below 1/16 turn", "1/16 to 7/64 turn", "7/64 turn or more")
BIT_BINS = ("under 2 %", "2 to 10 %", "10 % to 1/4", "over 1/4")

# drift bounds that --drift-table tries on the 64-QAM end checks: d = e - k* and e + lean of the last pilot
DRIFT_END, DRIFT_LEAN = 42, 50
DRIFT_LOOSER = (38, 40)
LEAN_MAX = 127


class Recorder:
    """Keeps the slip outcomes and the readout inputs of every superframe that reaches lds_xpose_out."""

    def __init__(self):
        self.frames = []
        self.head_ratios = []
        self.slip_run = slip.run
        self.readout = xpose_out.readout
        self.head_check = fsync.head_check
        self.end_check = slip.end_check
        slip.end_check = self.record_end
        slip.run = self.record_slip
        xpose_out.readout = self.record_readout
        fsync.head_check = self.record_head

    def restore(self):
        slip.run = self.slip_run
        xpose_out.readout = self.readout
        fsync.head_check = self.head_check
        slip.end_check = self.end_check

    def record_end(self, pll_end, bps_angle, turn, next_head, fmt):
        e = slip.end_sum(pll_end, bps_angle, turn)
        if next_head is not None:
            e[:, -1] = (e[:, -1] + np.asarray(next_head)) % 512
        signed = np.where(e >= 256, e - 512, e)
        self.frames[-1]["e"] = signed
        test = (np.asarray(bps_angle) + 64) % 128 - 64
        self.frames[-1]["d"] = (signed - test + 256) % 512 - 256
        self.frames[-1]["e_valid"] = np.ones(signed.shape, dtype=bool)
        if next_head is None:
            self.frames[-1]["e_valid"][:, -1] = False
        return self.end_check(pll_end, bps_angle, turn, next_head, fmt)

    def record_head(self, symbols, start, state, threshold):
        head = fsync.quarters(state, 4)
        zc = np.zeros(2, dtype=np.int64)
        ec = 0
        for n in range(3):
            for pol in range(2):
                a = symbols[pol, start + n]
                b = symbols[pol, start + n + 1]
                product = np.array([b[0] * a[0] + b[1] * a[1], b[1] * a[0] - b[0] * a[1]])
                zc += fsync.turn(product, (head[n, pol] - head[n + 1, pol]) % 4)
                ec += int((a * a).sum() + (b * b).sum())
        self.head_ratios.append(256 * int(fsync.mag(zc)) / ec if ec else 0.0)
        return self.head_check(symbols, start, state, threshold)

    def record_slip(self, p, q, sb_lfsr, cfg, s, events=None, *rest):
        positions, reference = slip.pilot_reference(sb_lfsr, s, cfg.p, cfg.fmt, cfg.g, cfg.outer)
        turn, passed = slip.pilot_turns(p[:, :, positions], q[:, :, positions], reference, cfg.fmt)
        strong = slip.pilot_strong(p[:, :, positions], q[:, :, positions], reference, cfg.fmt)
        loose = slip.pilot_loose(p[:, :, positions], q[:, :, positions], reference, cfg.fmt)
        votes = np.stack([((turn[..., :HEAD_PILOTS] == k) & passed[..., :HEAD_PILOTS]).sum(axis=-1)
                          for k in range(4)])
        opening_turn = np.concatenate([np.argmax(votes, axis=0)[..., None], turn[..., HEAD_PILOTS:]], axis=-1)
        opening_pass = np.concatenate([(votes.max(axis=0) >= 3)[..., None], passed[..., HEAD_PILOTS:]], axis=-1)
        opening_strong = np.concatenate([np.ones(opening_pass.shape[:-1] + (1,), dtype=bool),
                                         strong[..., HEAD_PILOTS:]], axis=-1)
        opening_loose = np.concatenate([np.zeros(opening_pass.shape[:-1] + (1,), dtype=bool),
                                        loose[..., HEAD_PILOTS:]], axis=-1)
        _, segment_erase = slip.segment_turns(opening_turn, opening_pass & ~opening_loose, opening_strong)
        cut = slip.tail_cut(opening_turn, opening_pass, cfg.fmt != 0)
        # weak pilots among the in-body pilots that pass with the head turn, and their margins
        steady = opening_pass[..., 1:] & (opening_turn[..., 1:] == opening_turn[..., :1])
        pp, qq = p[:, :, positions[HEAD_PILOTS:]], q[:, :, positions[HEAD_PILOTS:]]
        chosen = np.take_along_axis(np.stack([pp, qq, -pp, -qq]), turn[None, ..., HEAD_PILOTS:, None], axis=0)[0]
        margins = (chosen * np.sign(reference[..., HEAD_PILOTS:, :])).min(axis=-1)[steady]
        # lean of the last in-body pilot with its own turn, positive when it lies counterclockwise of the pilot
        pp, qq = p[:, :, positions[-1]], q[:, :, positions[-1]]
        own, _ = slip.pilot_turns(pp[..., None, :], qq[..., None, :], reference[..., -1:, :], cfg.fmt)
        chosen = np.where((own[..., 0] % 2 == 0)[..., None], pp, qq)
        spread = np.abs(chosen[..., 1]) - np.abs(chosen[..., 0])
        same = (reference[..., -1, 0] > 0) == (reference[..., -1, 1] > 0)
        lean = np.clip(np.where(same, spread, -spread), -LEAN_MAX, LEAN_MAX)
        self.frames.append(dict(lean=lean, segment=segment_erase.astype(bool), cut=cut,
                                loose=int((opening_loose & opening_pass)[..., 1:].sum()),
                                failed=int((~opening_pass[..., 1:]).sum()),
                                pilots=opening_pass[..., 1:].size, steady=int(steady.sum()), margins=margins,
                                weak=int((steady & ~opening_strong[..., 1:]).sum())))
        return self.slip_run(p, q, sb_lfsr, cfg, s, events, *rest)

    def record_readout(self, p, q, turn, erase, sb_miss, next_miss, s, p_len, end_fail=None, foreign=None,
                       last_end=None, **rest):
        miss = np.asarray(sb_miss, dtype=bool)
        end = np.zeros(turn.shape[:-1], dtype=bool) if end_fail is None else np.asarray(end_fail, dtype=bool)
        unconfirmed = xpose_out.unconfirmed(miss, erase, s, p_len)
        self.frames[-1].update(turn=turn.copy(), erase=np.asarray(erase, dtype=bool).copy(), miss=miss, next_miss=bool(next_miss), s=s, p=p_len, end=end.copy(),
                               head=xpose_out.head_erase(miss, next_miss, erase, s, p_len),
                               unclean_next=xpose_out.turns_before_unclean(turn, erase),
                               misses_unconfirmed=int(unconfirmed.sum()),
                               foreign=None if foreign is None else np.asarray(foreign, dtype=bool).copy(),
                               shifted=np.zeros(miss.shape, dtype=bool) if foreign is None else
                               xpose_out.shifted_lanes(foreign, last_end),
                               whole=bool(unconfirmed.sum() >= xpose_out.miss_limit(miss.size)))
        return self.readout(p, q, turn, erase, sb_miss, next_miss, s, p_len, end_fail=end_fail, foreign=foreign,
                            last_end=last_end, **rest)


def causes(frame):
    """Per segment (POLS, LANES, N) flags of each cause, judged by the opening slot as the testbench does."""
    segments = frame["s"] // frame["p"]
    return dict(head=np.broadcast_to(frame["head"][None, :, None], frame["segment"].shape),
                segment=frame["segment"],
                tail=np.arange(segments) >= frame["cut"][..., None],
                edge=xpose_out.turn_guard(frame["turn"]) |
                xpose_out.turn_edges(frame["turn"], frame["erase"], frame["s"], frame["p"])[..., ::frame["p"]],
                end=frame["end"][..., None] & (np.arange(segments) == segments - 1),
                turn=frame["unclean_next"],
                shifted=np.broadcast_to(frame["shifted"][None, :, None], frame["segment"].shape))


def end_bin(e):
    """0 where a 64-QAM check passes at 1/16 turn, 1 where it fails at 1/16 turn and passes at 7/64 turn, 2 where it
    fails at 7/64 turn, for end sums e in 1/512 turn, signed or not."""
    e = np.asarray(e) % 512
    sixteenth = (e >= SIXTEENTH_LOW) & (e < SIXTEENTH_HIGH)
    seventh = (e >= slip.END_LOW[2]) & (e < slip.END_HIGH[2])
    return sixteenth.astype(int) + seventh


def bit_bin(errors, bits):
    """0 under 2 % of the counted data bits wrong, 1 under 10 %, 2 up to a quarter, 3 beyond a quarter (0 to 7, 8 to
    37, 38 to 94 and over 94 of the 378 data bits of a 64-QAM segment at P = 64)."""
    errors, bits = np.asarray(errors), np.asarray(bits)
    return (50 * errors >= bits).astype(int) + (10 * errors >= bits) + (4 * errors > bits)


def end_table(e, errors, bits, erased, others, quarter):
    """Completed end checks by end sum bin (rows) against the wrong bit bin of their last segment (columns). Per bit
    bin, the last segments that a bound of 1/16 turn would erase beyond the run (they fail at 1/16 turn, pass at 7/64
    turn and are not erased), whose first bin holds its false end checks, and the false end checks of the bound of
    7/64 turn (it fails on a segment with at most a quarter of its bits wrong whose last symbol leaves in the right
    quarter, and no rule other than the end write erases the segment)."""
    rows = end_bin(e).ravel()
    columns = bit_bin(errors, bits).ravel()
    table = np.zeros((len(END_BINS), len(BIT_BINS)), dtype=np.int64)
    np.add.at(table, (rows, columns), 1)
    added = (rows == 1) & ~np.asarray(erased, dtype=bool).ravel()
    false = (rows == 2) & (columns < 3) & ~np.asarray(others, dtype=bool).ravel() & \
        ~np.asarray(quarter, dtype=bool).ravel()
    return (table, np.bincount(columns[added], minlength=len(BIT_BINS)),
            np.bincount(columns[false], minlength=len(BIT_BINS)))


def last_quarter_wrong(frame, received, cfg, lanes):
    """Per (POLS, LANES): the hard decision of the last symbol of the sub-block lies in the wrong quarter."""
    s = frame["s"]
    last = np.arange(lanes) * s + s - 1
    value = frame["value"].reshape(2, s * lanes, 2)[:, last]
    signs = np.stack([demap.metrics(value[..., 0], cfg.g, cfg.m)[..., 0],
                      demap.metrics(value[..., 1], cfg.g, cfg.m)[..., 0]], axis=-1) < 0
    sent = received.bits[:, frame["stream_symbol"] + last][..., [0, cfg.m]].astype(bool)
    return (signs != sent).any(axis=-1)


def drift_fires(d, e, lean, end_bound=DRIFT_END, lean_bound=DRIFT_LEAN):
    """End checks that the drift bounds would fail: d at least end_bound to one side and e + lean at least lean_bound
    to the same side, for the signed end sums e that pass the 7/64 turn bound (-56 <= e < 56)."""
    d, e, lean = np.asarray(d), np.asarray(e), np.asarray(lean)
    weight = e + lean
    inside = (e < slip.END_LOW[2]) & (e >= slip.END_HIGH[2] - 512)
    return inside & (((d >= end_bound) & (weight >= lean_bound)) | ((d <= -end_bound) & (weight <= -lean_bound)))


def print_drift_table(rows, sub_blocks, bounds):
    """rows: (superframe, pol, lane, wrong bits, counted bits, d, e, lean) of the completed end checks whose last
    segment no rule erases."""
    print(f"drift bounds on {sub_blocks} completed end checks whose last segment no rule erases")
    wrong = [row for row in rows if 4 * row[3] > row[4]]
    for superframe, pol, lane, errors, bits, d, e, lean in wrong:
        caught = [f"{end}/{lean_bound}" for end, lean_bound in bounds if drift_fires(d, e, lean, end, lean_bound)]
        print(f"  superframe {superframe} {'XY'[pol]} lane {lane}: {errors} of {bits} bits wrong, d {d}, e {e}, "
              f"lean {lean}, erased by the bounds {' '.join(caught) if caught else 'none'}")
    right = [row for row in rows if 50 * row[3] < row[4]]
    print(f"right last segments (under 2 % of their bits wrong) {len(right)}, with |d| >= {DRIFT_LOOSER[0]} "
          f"{sum(abs(row[5]) >= DRIFT_LOOSER[0] for row in right)}, with |e| >= 14 "
          f"{sum(abs(row[6]) >= 14 for row in right)}")
    for end, lean_bound in bounds:
        fired = [row for row in rows if drift_fires(row[5], row[6], row[7], end, lean_bound)]
        false = [row for row in fired if 50 * row[3] < row[4]]
        degraded = [row for row in fired if 50 * row[3] >= row[4] and 4 * row[3] <= row[4]]
        for superframe, pol, lane, errors, bits, d, e, lean in false:
            print(f"  false at {end}/{lean_bound}: superframe {superframe} {'XY'[pol]} lane {lane}, {errors} of {bits} "
                  f"bits wrong, d {d}, e {e}, lean {lean}")
        print(f"bounds |d| >= {end} and |e + lean| >= {lean_bound}: wrong last segments {len(wrong)}, erased "
              f"{sum(4 * row[3] > row[4] for row in fired)}, false end checks added {len(false)} "
              f"({rate(len(false), sub_blocks)}), degraded segments erased {len(degraded)}")


def rate(count, sub_blocks):
    low, high = lock_detect.poisson_interval(int(count), sub_blocks)
    return f"{count / max(sub_blocks, 1):.2e} per sub-block, 95 % {low:.2e} to {high:.2e}"


def print_end_table(table, added, false, sub_blocks, listed, wrong_left, wrong_all):
    width = max(len(label) for label in END_BINS)
    print("completed end checks by end sum (rows) and wrong data bits of the last segment (columns)")
    print(" " * width, *(f"{label:>11}" for label in BIT_BINS))
    for label, row in zip(END_BINS, table):
        print(f"{label:<{width}}", *(f"{count:>11}" for count in row))
    for superframe, pol, lane, e, errors, bits, others, quarter in listed:
        print(f"  superframe {superframe} {'XY'[pol]} lane {lane}: e {e}, {errors} of {bits} bits wrong, last symbol "
              f"{'in the wrong' if quarter else 'in the right'} quarter{', erased by another rule' if others else ''}")
    print(f"a bound of 1/16 turn would add {added[0]} false end checks in {sub_blocks} sub-blocks "
          f"({rate(added[0], sub_blocks)}), and erase {added[1] + added[2]} last segments with 2 % to a quarter of "
          f"their bits wrong and {added[3]} with more")
    print(f"the bound of 7/64 turn made {int(false.sum())} false end checks ({rate(false.sum(), sub_blocks)}), "
          f"{false[0]} of them on segments with under 2 % of their bits wrong")
    print(f"segments with more than a quarter of their data bits wrong left without erasure {wrong_left} of "
          f"{wrong_all}")


def main(argv=None):
    parser = argparse.ArgumentParser()
    parser.add_argument("case", nargs="?", default="top_dir_qpsk_erasure")
    parser.add_argument("--format", choices=("qpsk", "16qam", "64qam"), help="replaces the format of the case")
    parser.add_argument("--snr", type=float)
    parser.add_argument("--superframes", type=int)
    parser.add_argument("--p", type=int, help="pilot spacing in place of the case's")
    parser.add_argument("--seed", type=int, help="data seed; the noise and phase seeds follow it")
    parser.add_argument("--lanes", type=int, default=8)
    parser.add_argument("--always-erase", action="store_true",
                        help="a missed head erases whatever the pilots of its lane show")
    parser.add_argument("--miss-limit", type=int,
                        help="unconfirmed misses that erase a superframe whole, in place of max(2, LANES/8)")
    parser.add_argument("--head-all-pilots", action="store_true",
                        help="every head phase sums all four pilots, without the pair test of the lds_pll chapter")
    parser.add_argument("--end-table", action="store_true",
                        help="64-QAM: end checks by end sum against the wrong bits of their last segment, and the "
                             "false end checks that a bound of 1/16 turn would add")
    parser.add_argument("--drift-table", action="store_true",
                        help="64-QAM: the completed end checks that drift bounds on d = e - k* and on e plus the lean "
                             "of the last pilot would fail, against the wrong bits of their last segment")
    parser.add_argument("--drift-bounds", type=int, nargs="+", default=(DRIFT_END, DRIFT_LEAN) + DRIFT_LOOSER,
                        help="pairs of bounds on |d| and |e + lean| for --drift-table")
    args = parser.parse_args(argv)
    if args.head_all_pilots:
        pll.head_start = lambda x, y, freq: 0
    if args.always_erase:
        xpose_out.CONFIRM_MIN_SEGMENTS = directed.S_MAX + 1
    if args.miss_limit is not None:
        xpose_out.miss_limit = lambda lanes: args.miss_limit

    case, events = directed.load(args.case, args.lanes)
    if args.format is not None:
        case.fmt = args.format
    if args.snr is not None:
        case.snr_db = args.snr
    if args.superframes is not None:
        case.superframes = args.superframes
    if args.p is not None:
        case.p = args.p
    if args.seed is not None:
        case.data_seed, case.noise_seed, case.phase_seed = args.seed, args.seed + 1, args.seed + 2
    if (args.end_table or args.drift_table) and case.fmt != "64qam":
        parser.error("--end-table and --drift-table need a 64-QAM run")
    if len(args.drift_bounds) % 2:
        parser.error("--drift-bounds takes pairs")

    recorder = Recorder()
    try:
        received = directed.transmit(case, events)
        cfg = regs.config_from_case(case, directed.S_MAX)
        _, frames, _, _ = directed.simulate(case, received, cfg, args.lanes)
    finally:
        recorder.restore()
    records = recorder.frames[-len(frames):] if frames else []

    # head: a missed check of the own or the next head, or the tail status
    print("superframe erased head segment tail edge end turn shifted head_only slip_only heads_missed pilots_failed")
    totals = dict.fromkeys(("erased", "head_only", "slip_only", "edge_only", "end_only", "turn_only", "shifted_only",
                            "shifted_lanes", "foreign_lanes", "end_checks",
                            "misses", "misses_unconfirmed", "whole", "heads", "failed", "loose", "pilots", "steady",
                            "weak", "unclean"), 0)
    counted = 0
    end_clean = []
    margins = []
    table = np.zeros((len(END_BINS), len(BIT_BINS)), dtype=np.int64)
    added = np.zeros(len(BIT_BINS), dtype=np.int64)
    false = np.zeros(len(BIT_BINS), dtype=np.int64)
    listed = []
    sub_blocks = wrong_left = wrong_all = 0
    drift_rows = []
    drift_blocks = 0
    for index, (frame, record) in enumerate(zip(frames, records)):
        flags = causes(record)
        erased = frame["erase"].reshape(2, args.lanes, frame["s"])[..., ::case.p].astype(bool)
        slip_any = flags["segment"] | flags["tail"] | flags["end"]
        head_only = erased & flags["head"] & ~slip_any
        slip_only = erased & slip_any & ~flags["head"]
        edge_only = erased & flags["edge"] & ~slip_any & ~flags["head"]
        misses = int(record["miss"].sum())
        print(index, int(erased.sum()), *(int((erased & flags[name]).sum()) for name in CAUSES),
              int(head_only.sum()), int(slip_only.sum()), f"{misses}+{int(record['next_miss'])}", record["failed"])
        # the first output superframe follows lock and the last has no next head
        if 0 < index < len(frames) - 1:
            totals["erased"] += int(erased.sum())
            totals["head_only"] += int(head_only.sum())
            totals["slip_only"] += int(slip_only.sum())
            totals["edge_only"] += int(edge_only.sum())
            end_only = erased & flags["end"] & ~(flags["segment"] | flags["tail"] | flags["head"])
            totals["end_only"] += int(end_only.sum())
            turn_only = erased & flags["turn"] & ~(slip_any | flags["head"] | flags["edge"])
            totals["turn_only"] += int(turn_only.sum())
            shifted_only = erased & flags["shifted"] & ~(slip_any | flags["head"] | flags["edge"] | flags["turn"])
            totals["shifted_only"] += int(shifted_only.sum())
            totals["shifted_lanes"] += int(record["shifted"].sum())
            if record["foreign"] is not None:
                totals["foreign_lanes"] += int(record["foreign"].any(axis=0).sum())
            totals["end_checks"] += int(record["end"].sum())
            # e of the sub-blocks whose last segment no other rule erases
            others = flags["head"] | flags["segment"] | flags["tail"]
            clean = record["e_valid"] & ~others[..., -1]
            end_clean.append(record["e"][clean])
            totals["misses"] += misses
            totals["misses_unconfirmed"] += record["misses_unconfirmed"]
            totals["whole"] += int(record["whole"])
            totals["heads"] += args.lanes
            totals["unclean"] += int(record["erase"].any(axis=(0, 2)).sum())
            totals["failed"] += record["failed"]
            totals["loose"] += record["loose"]
            totals["pilots"] += record["pilots"]
            totals["steady"] += record["steady"]
            totals["weak"] += record["weak"]
            margins.append(record["margins"])
            counted += erased.size
            if args.end_table or args.drift_table:
                errors, bits = lock_detect.segment_errors(frame, received, cfg, args.lanes, case.p)
                wrong = (bits >= 16) & (4 * errors > bits)
                wrong_all += int(wrong.sum())
                wrong_left += int((wrong & ~erased).sum())
                valid = record["e_valid"]
                others = (flags["head"] | flags["segment"] | flags["tail"] | flags["edge"] | flags["turn"] |
                          flags["shifted"])[..., -1]
                quarter = last_quarter_wrong(frame, received, cfg, args.lanes)
                part, more, false_part = end_table(record["e"][valid], errors[..., -1][valid], bits[..., -1][valid],
                                                   erased[..., -1][valid], others[valid], quarter[valid])
                table += part
                added += more
                false += false_part
                sub_blocks += int(valid.sum())
                if args.drift_table:
                    open_checks = valid & ~erased[..., -1]
                    drift_blocks += int(open_checks.sum())
                    for pol, lane in np.argwhere(open_checks):
                        drift_rows.append((index, pol, lane, int(errors[pol, lane, -1]), int(bits[pol, lane, -1]),
                                           int(record["d"][pol, lane]), int(record["e"][pol, lane]),
                                           int(record["lean"][pol, lane])))
                for pol, lane in np.argwhere(valid & (end_bin(record["e"]) > 0)):
                    listed.append((index, pol, lane, int(record["e"][pol, lane]), int(errors[pol, lane, -1]),
                                   int(bits[pol, lane, -1]), bool(others[pol, lane]), bool(quarter[pol, lane])))

    both = (totals["erased"] - totals["head_only"] - totals["slip_only"] - totals["edge_only"] - totals["turn_only"] -
            totals["shifted_only"])
    print(f"counted superframes 1 to {len(frames) - 2}: {totals['erased']} of {counted} segments erased "
          f"({100 * totals['erased'] / max(counted, 1):.2f}%), head checks only {totals['head_only']}, "
          f"slip rules only {totals['slip_only']}, turn edges only {totals['edge_only']}, turns without a clean next lane only "
          f"{totals['turn_only']}, shifted lanes only {totals['shifted_only']} "
          f"({100 * totals['shifted_only'] / max(counted, 1):.2f}%), several causes {both}")
    print(f"lanes with foreign pilots {totals['foreign_lanes']} of {totals['heads']}, lanes erased whole as shifted "
          f"{totals['shifted_lanes']}")
    print(f"end checks failed {totals['end_checks']} of {2 * totals['heads']}, segments erased by the end check "
          f"only {totals['end_only']}")
    if end_clean:
        e = np.concatenate(end_clean)
        print(f"end check e where no other rule erases the last segment, {e.size} checks, in 1/512 turn: "
              f"mean {e.mean():.2f}, rms {np.sqrt((e * e).mean()):.2f}, largest magnitude {np.abs(e).max()}, "
              f"at 32 or more {int((np.abs(e) >= 32).sum())}, at 48 or more {int((np.abs(e) >= 48).sum())}, "
              f"at 56 or more {int((np.abs(e) >= 56).sum())}, at 64 or more {int((np.abs(e) >= 64).sum())}")
    print(f"lanes not clean (a segment erased by a side write in either polarization) {totals['unclean']} of "
          f"{totals['heads']} ({100 * totals['unclean'] / max(totals['heads'], 1):.2f}%)")
    print(f"heads missed {totals['misses']} of {totals['heads']}, not confirmed {totals['misses_unconfirmed']}, "
          f"superframes erased whole by the miss count {totals['whole']} of {len(frames) - 2}")
    print(f"in-body pilots failed {totals['failed']}, passed loose {totals['loose']} of "
          f"{totals['pilots']}, head checks made {len(recorder.head_ratios)}, lowest "
          f"256 mag / E {min(recorder.head_ratios, default=0.0):.1f} against CHECK_THR {cfg.check_thr}")
    margins = np.concatenate(margins) if margins else np.zeros(1)
    print(f"in-body pilots with the head turn {totals['steady']}, weak {totals['weak']} "
          f"({100 * totals['weak'] / max(totals['steady'], 1):.2f}%), median margin {np.median(margins):.1f} lsb")
    if args.end_table:
        print_end_table(table, added, false, sub_blocks, listed, wrong_left, wrong_all)
    if args.drift_table:
        pairs = list(zip(args.drift_bounds[::2], args.drift_bounds[1::2]))
        print_drift_table(drift_rows, drift_blocks, pairs)


if __name__ == "__main__":
    main()

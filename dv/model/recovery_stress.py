#!/usr/bin/env python3
"""Random recovery events through the bit-accurate model, judged with the segment and reacquisition checks of the
directed top-level cases."""
import argparse
import json
import sys
import time
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

import channel  # noqa: E402
import make_vectors  # noqa: E402
import modes  # noqa: E402
import tx  # noqa: E402
from bitacc import regs, top  # noqa: E402
from bitacc.fixed import HEAD_PILOTS, PHASE_MOD  # noqa: E402

S_MAX = make_vectors.S_MAX
# acceptance SNRs of the case files qpsk_impaired, qam16_impaired and qam64_impaired
ACCEPT_SNR = {"qpsk": 10.43, "16qam": 17.17, "64qam": 25.58}
IMPAIRMENTS = dict(gain_imbalance=[0.05, -0.04], phase_imbalance_deg=[5.0, -3.0], skew=0.1, linewidth_hz=1e6,
                   tone_hz=140e6, tone_freq_hz=35e3, freq_offset_hz=300e6)
KINDS = ("quarter", "half", "delete", "insert", "cut", "seed_commit", "seed_foreign", "jump", "commit_s", "commit_m",
         "commit_p", "commit_fmt", "load_c")
SPACING = 6


def step_symbol(rng, s, p):
    """Symbol of a sub-block for a phase step: anywhere, among its last symbols, or one before a pilot."""
    where = rng.integers(3)
    if where == 0:
        return int(rng.integers(HEAD_PILOTS, s)), "random"
    if where == 1:
        return s - 1 - int(rng.integers(4)), "tail"
    return p * int(rng.integers(1, s // p)) - 1, "before_pilot"


def observed_superframes(run):
    """Superframes the stream needs so that every recovery can be judged: after the end of each event, the
    reacquisition limit, the superframe that enters just before it and the beat that completes its last beat."""
    lanes = run["lanes"]
    sizes = [run["s"]] * run["superframes"]
    for event in run["events"]:
        if event["kind"] == "commit_s":
            sizes[event["superframe"]:] = [event["s"]] * (len(sizes) - event["superframe"])
    while True:
        edges = run["stream_offset"] + lanes * np.concatenate([[0], np.cumsum(sizes)])
        short = False
        for index, event in enumerate(run["events"]):
            kind = event["kind"]
            end = int(edges[event["superframe"]])
            if kind in ("cut", "delete", "jump"):
                end += event["offset"] + event["length"]
            elif kind == "insert":
                end += event["offset"]
            elif kind in ("quarter", "half"):
                end += event["sub_block"] * sizes[event["superframe"]] + event["symbol"]
            elif kind == "seed_foreign":
                end = int(edges[event["superframe"] + event["span"]])
            removed = sum(item["length"] for item in run["events"][index + 1:] if item["kind"] in ("delete", "jump"))
            after = sizes[min(event["superframe"] + 1, len(sizes) - 1)]
            short |= int(edges[-1]) - removed - end < (4 * after + 1) * lanes
        if not short:
            return len(sizes)
        sizes.append(sizes[-1])


def draw(seed, lanes):
    """One random run: format, SNR, framing and up to two events, each at least six superframes apart."""
    rng = np.random.default_rng(seed)
    fmt = str(rng.choice(list(ACCEPT_SNR)))
    snr = round(ACCEPT_SNR[fmt] - float(rng.uniform(0.0, 0.5)), 2)
    s = int(rng.choice([256, 512]))
    p = int(rng.choice([32, 64, 128] if s == 512 else [32, 64]))
    count = int(rng.integers(1, 3))
    events = []
    superframe = 3
    for _ in range(count):
        kind = str(rng.choice(KINDS))
        event = dict(kind=kind, superframe=superframe)
        if kind in ("quarter", "half"):
            event["sub_block"] = int(rng.integers(lanes))
            event["symbol"], event["where"] = step_symbol(rng, s, p)
            event["angle"] = float(rng.choice([-1, 1])) * np.pi / 2 if kind == "quarter" else np.pi
        elif kind in ("delete", "insert"):
            event["offset"] = int(rng.integers(s * lanes))
            event["length"] = int(rng.integers(1, 65))
        elif kind == "jump":
            event["offset"] = int(rng.integers(s * lanes))
            event["length"] = int(rng.integers(65, s * lanes))
        elif kind == "cut":
            event["offset"] = int(rng.integers(s * lanes))
            event["length"] = int(rng.integers(s, 2 * s * lanes))
        elif kind in ("seed_commit", "seed_foreign"):
            event["seed"] = int(rng.integers(1, 0x8000))
            event["span"] = int(rng.integers(1, 3))
            superframe += event["span"]
        elif kind == "commit_s":
            event["s"] = 256 if s == 512 else 512
        elif kind == "commit_m":
            event["m"] = int(rng.choice([16, 24, 40, 48]))
        elif kind == "commit_p":
            event["p"] = int(rng.choice([value for value in (32, 64, 128) if value != p]))
        elif kind == "commit_fmt":
            event["fmt"] = str(rng.choice([value for value in ACCEPT_SNR if value != fmt]))
        elif kind == "load_c":
            event["c"] = [[int(0x4000 + rng.integers(-800, 801)), int(rng.integers(-800, 801)),
                           int(rng.integers(-800, 801)), int(0x4000 + rng.integers(-800, 801))] for _ in range(2)]
        events.append(event)
        superframe += SPACING
    superframes = superframe + 1
    run = dict(seed=seed, lanes=lanes, fmt=fmt, snr_db=snr, s=s, p=p, superframes=superframes,
               stream_offset=int(rng.integers(s * lanes)), events=events,
               data_seed=int(rng.integers(1 << 16)), noise_seed=int(rng.integers(1 << 16)),
               phase_seed=int(rng.integers(1 << 16)))
    # offsets and lengths are drawn for the first S, so after a commit of S = 256 a cut or a jump can end so late
    # that the stream would stop before its limit
    run["superframes"] = observed_superframes(run)
    return run


def plan_configs(run):
    """Transmitter configuration per superframe and the receiver commits, each written in the middle of the
    superframe before the one it reaches."""
    fmt = tx.format_code(run["fmt"])
    cfg = regs.with_fields(regs.Config(fmt=fmt, s_half=int(run["s"] != S_MAX),
                                       p_sel={32: 0, 64: 1, 128: 2}[run["p"]], seed=0x7FFF), {})
    sent = [cfg] * run["superframes"]
    current = cfg
    commits = []
    for event in run["events"]:
        at = event["superframe"]
        kind = event["kind"]
        change = {}
        if kind == "seed_commit":
            change = dict(seed=event["seed"])
        elif kind == "commit_s":
            change = dict(s_half=int(event["s"] != S_MAX))
        elif kind == "commit_m":
            change = dict(bps_m=event["m"])
        elif kind == "commit_p":
            change = dict(p_sel={32: 0, 64: 1, 128: 2}[event["p"]])
        elif kind == "commit_fmt":
            change = dict(fmt=tx.format_code(event["fmt"]))
        elif kind == "load_c":
            change = dict(iq_load=1, iq_c=tuple(tuple(row) for row in event["c"]))
        if kind == "seed_foreign":
            for index in range(at, min(at + event["span"], run["superframes"])):
                sent[index] = sent[index].copy(seed=event["seed"])
            continue
        if not change:
            continue
        current = current.copy(**{"iq_load": 0, **change})
        commits.append((at, current))
        for index in range(at, run["superframes"]):
            sent[index] = sent[index].copy(**{key: value for key, value in change.items()
                                              if key in ("seed", "s_half", "p_sel", "fmt")})
    return cfg, sent, commits


def transmit(run, sent):
    """Channel of the directed cases with per-superframe format, S, P and seed, and edits of the stream."""
    lanes = run["lanes"]
    configs = [tx.FrameConfig(cfg.fmt, lanes, cfg.s(S_MAX), cfg.p, cfg.seed) for cfg in sent]
    rng = np.random.default_rng(run["data_seed"])
    frames = [tx.superframe(config, rng) for config in configs]
    body, bits, pilot = tx.concatenate(frames)
    width = bits.shape[-1]
    sizes = np.array([config.symbols for config in configs])
    starts = run["stream_offset"] + np.concatenate([[0], np.cumsum(sizes)[:-1]])
    lead, lead_bits = tx.data_symbols(configs[0].fmt, run["stream_offset"], rng)
    symbols = np.concatenate([lead, body], axis=1)
    bits = np.concatenate([modes.widen(lead_bits, width), bits], axis=1)
    pilot = np.concatenate([np.zeros(run["stream_offset"], bool), pilot])
    fmt = np.concatenate([np.full(run["stream_offset"], configs[0].fmt)]
                         + [np.full(config.symbols, config.fmt) for config in configs])

    # stream edits, with the sent position of every received symbol kept for the event times
    source = np.arange(symbols.shape[1], dtype=float)
    edits = [event for event in run["events"] if event["kind"] in ("delete", "insert", "jump")]
    for event in sorted(edits, key=lambda item: -(int(starts[item["superframe"]]) + item["offset"])):
        at = int(starts[event["superframe"]]) + event["offset"]
        if event["kind"] == "insert":
            code = int(fmt[at])
            extra, extra_bits = tx.data_symbols(code, event["length"], rng)
            symbols = np.insert(symbols, [at] * event["length"], extra, axis=1)
            bits = np.insert(bits, [at] * event["length"], modes.widen(extra_bits, width), axis=1)
            pilot = np.insert(pilot, [at] * event["length"], False)
            fmt = np.insert(fmt, [at] * event["length"], code)
            source = np.insert(source, [at] * event["length"], at - 0.5)
        else:
            cut = slice(at, at + event["length"])
            symbols = np.delete(symbols, cut, axis=1)
            bits = np.delete(bits, cut, axis=1)
            pilot = np.delete(pilot, cut)
            fmt = np.delete(fmt, cut)
            source = np.delete(source, cut)

    def received_at(position):
        return int(np.searchsorted(source, position))

    tail_count = (-symbols.shape[1]) % lanes
    tail, tail_bits = tx.data_symbols(configs[-1].fmt, tail_count, rng)
    symbols = np.concatenate([symbols, tail], axis=1)
    bits = np.concatenate([bits, modes.widen(tail_bits, width)], axis=1)
    pilot = np.concatenate([pilot, np.zeros(tail_count, bool)])
    fmt = np.concatenate([fmt, np.full(tail_count, configs[-1].fmt)])
    count = symbols.shape[1]

    grid = 2.0 ** np.array(tx.GRID_SHIFT)[fmt]
    energy = np.array([tx.symbol_energy(code) for code in range(3)])[fmt]
    gains = channel.per_pol(IMPAIRMENTS["gain_imbalance"])
    phases = channel.per_pol(IMPAIRMENTS["phase_imbalance_deg"])
    matrices = np.stack([channel.imbalance_matrix(gains[pol], phases[pol]) for pol in range(2)])
    shaped = np.stack([channel.apply_matrix(matrices[pol], channel.apply_skew(symbols[pol] * grid,
                                                                              IMPAIRMENTS["skew"]))
                       for pol in range(2)])

    case = channel.Case(name=f"stress{run['seed']}", fmt=run["fmt"], lanes=lanes, s=run["s"], p=run["p"],
                        superframes=run["superframes"], snr_db=run["snr_db"], stream_offset=run["stream_offset"],
                        phase_seed=run["phase_seed"], noise_seed=run["noise_seed"], data_seed=run["data_seed"],
                        **{key: value for key, value in IMPAIRMENTS.items()
                           if key not in ("gain_imbalance", "phase_imbalance_deg", "skew")})
    theta, carrier = channel.carrier_phase(case, count, np.random.default_rng(run["phase_seed"]))

    # event times in received symbols
    times = []
    for event in run["events"]:
        kind = event["kind"]
        first = int(starts[event["superframe"]])
        if kind in ("quarter", "half"):
            at = received_at(first + event["sub_block"] * sent[event["superframe"]].s(S_MAX) + event["symbol"])
            theta[at:] += event["angle"]
        elif kind in ("delete", "insert", "jump", "cut"):
            at = received_at(first + event["offset"])
            # a jump can also move the carrier by a number of FOE words, which no draw of the stress does
            if event.get("move"):
                theta[at:] += 2 * np.pi * event["move"] / 2**20 * np.arange(count - at)
        elif kind == "seed_foreign":
            back = event["superframe"] + event["span"]
            at = received_at(int(starts[back])) if back < len(starts) else count
        else:
            at = received_at(first)
        times.append(at)
    analog = shaped * np.exp(1j * theta)
    for event, at in zip(run["events"], times):
        if event["kind"] == "cut":
            analog[:, at:at + event["length"]] = 0
    # a format commit keeps the margin below the acceptance SNR, because the new format at the old SNR would be
    # wrong from noise alone
    noise_rng = np.random.default_rng(run["noise_seed"])
    margin = ACCEPT_SNR[run["fmt"]] - run["snr_db"]
    snr = np.array([ACCEPT_SNR[name] - margin for name in tx.FORMAT_CODES])[fmt]
    sigma = np.sqrt(energy / 10 ** (snr / 10) / 2) * grid
    analog = analog + sigma * (noise_rng.standard_normal((2, count)) + 1j * noise_rng.standard_normal((2, count)))
    for index, event in enumerate(run["events"]):
        if event["kind"] == "cut":
            times[index] += event["length"]

    limit = 2 ** (channel.IQ_W - 1)
    iq = np.clip(np.floor(np.stack([analog.real, analog.imag], axis=-1) + 0.5), -limit, limit - 1).astype(np.int64)
    beats = iq.reshape(2, count // lanes, lanes, 2).transpose(1, 0, 2, 3)
    commit_beats = [received_at(int(starts[at - 1])) // lanes + sent[at - 1].s(S_MAX) // 2
                    for at, _ in plan_configs(run)[2]]
    return beats, bits, pilot, times, commit_beats


def sent_positions(run, sent, count):
    """Position of every received symbol in the superframe it was sent in, -1 for an inserted symbol and outside every
    superframe. count is the length of the received stream."""
    sizes = np.array([cfg.s(S_MAX) * run["lanes"] for cfg in sent])
    starts = run["stream_offset"] + np.concatenate([[0], np.cumsum(sizes)[:-1]])
    origin = np.arange(run["stream_offset"] + sizes.sum())
    edits = [event for event in run["events"] if event["kind"] in ("delete", "insert", "jump")]
    for event in sorted(edits, key=lambda item: -(int(starts[item["superframe"]]) + item["offset"])):
        at = int(starts[event["superframe"]]) + event["offset"]
        if event["kind"] == "insert":
            origin = np.insert(origin, [at] * event["length"], -1)
        else:
            origin = np.delete(origin, slice(at, at + event["length"]))
    origin = np.concatenate([origin, np.full(count - origin.size, -1)])
    index = np.searchsorted(starts, origin, side="right") - 1
    inside = (origin >= run["stream_offset"]) & (index >= 0)
    return np.where(inside, origin - starts[np.maximum(index, 0)], -1)


def starts_of(run, times):
    """Received symbol at which each event starts to act, the start of a cut rather than its end."""
    return [at - event["length"] if event["kind"] == "cut" else at for event, at in zip(run["events"], times)]


def judge(run, frames, superframes, bits, pilot, times, sent, placed=None):
    """Unflagged wrong segments per output superframe, time from each event to the first superframe with data and
    to the first clean one, and the erased fraction away from the events. With placed, the sent positions of the
    received symbols, also the data slots that carry a symbol sent at another position and leave without erasure."""
    lanes = run["lanes"]
    by_start = {frame["stream_symbol"]: frame["cfg"] for frame in superframes if "cfg" in frame}
    rows = []
    for index, frame in enumerate(frames):
        s = frame["s"]
        cfg = by_start[frame["stream_symbol"]]
        p = cfg.p
        m = tx.bits_per_dim(cfg.fmt)
        start = frame["stream_symbol"]
        count = s * lanes
        llr = frame["llr"].reshape(2, count, -1)[..., :2 * m]
        sent_bits = bits[:, start:start + count, :2 * m].astype(bool)
        erase = frame["erase"].reshape(2, count).astype(bool)
        counted = ~erase & ~frame["pilot"].reshape(count) & ~pilot[start:start + count]
        errors = ((llr < 0) != sent_bits).sum(axis=-1)
        n = np.arange(count)
        segment = (n // s) * (s // p) + (n % s) // p
        wrong = []
        for pol in range(2):
            total = np.bincount(segment, counted[pol], minlength=lanes * s // p) * 2 * m
            wrong_bits = np.bincount(segment, np.where(counted[pol], errors[pol], 0), minlength=lanes * s // p)
            for seg in np.flatnonzero((total >= 16) & (4 * wrong_bits > total)):
                wrong.append([index, pol, int(seg) // (s // p), int(seg) % (s // p)])
        # the sent bits follow a moved symbol, so the segment rule cannot see that it left its position
        moved = []
        if placed is not None:
            shifted = (placed[start:start + count] != n) & ~frame["pilot"].reshape(count)
            for pol in range(2):
                left = shifted & ~erase[pol]
                if left.any():
                    sub_blocks = sorted({int(slot) // s for slot in np.flatnonzero(left)})
                    moved.append([index, pol, int(left.sum()), sub_blocks])
        opening = erase.reshape(2, lanes, s)[..., ::p]
        rows.append(dict(start=start, s=s, wrong=wrong, moved=moved, all_erased=bool(erase.all()),
                         erased=int(opening.sum()), segments=int(opening.size)))

    # times in beats from the event to the entry of a superframe, and a recovery that the next event reaches
    # before its limit and before any data is counted as interrupted
    recoveries = []
    for index, (event, at) in enumerate(zip(run["events"], times)):
        limit = 3 * sent[min(event["superframe"] + 1, len(sent) - 1)].s(S_MAX)
        later = [row for row in rows if row["start"] >= at]
        data = next(((row["start"] - at) / lanes for row in later if not row["all_erased"]), None)
        clean = next(((row["start"] - at) / lanes for row in later if not row["all_erased"] and not row["wrong"]),
                     None)
        following = starts_of(run, times)[index + 1:]
        interrupted = bool(following) and following[0] < at + limit * lanes and (
            data is None or at + data * lanes >= following[0])
        recoveries.append(dict(kind=event["kind"], beat=at // lanes, data_after=data, clean_after=clean, limit=limit,
                               interrupted=interrupted))

    # each unflagged wrong segment is put down to the acquisition, to an event whose window holds its superframe,
    # or to steady state
    for row in rows:
        cause = "acquisition" if not times or row["start"] < starts_of(run, times)[0] - S_MAX * lanes else "steady"
        for event, at, recovery in zip(run["events"], starts_of(run, times), recoveries):
            if at - S_MAX * lanes <= row["start"] < at + (recovery["limit"] + S_MAX) * lanes:
                cause = event["kind"]
        for item in row["wrong"] + row["moved"]:
            item.append(cause)
            item.append(row["start"])

    # steady state leaves out the first and the last output superframe and every event window
    quiet = rows[1:-1]
    for recovery, at in zip(recoveries, starts_of(run, times)):
        low = at // lanes - S_MAX
        high = recovery["beat"] + recovery["limit"] + S_MAX
        quiet = [row for row in quiet if not low <= row["start"] // lanes < high]
    return dict(wrong=[item for row in rows for item in row["wrong"]],
                moved=[item for row in rows for item in row["moved"]], recoveries=recoveries,
                steady_erased=sum(row["erased"] for row in quiet),
                steady_segments=sum(row["segments"] for row in quiet), out_superframes=len(rows))


def one(seed, lanes):
    run = draw(seed, lanes)
    cfg, sent, commits = plan_configs(run)
    beats, bits, pilot, times, commit_beats = transmit(run, sent)
    valid = np.ones(beats.shape[0], bool)
    timed = [(beat + 2 * len(regs.config_writes(new)), new) for beat, (_, new) in zip(commit_beats, commits)]
    result = top.run(beats, valid, cfg, lanes, S_MAX, timed)
    placed = sent_positions(run, sent, bits.shape[1])
    verdict = judge(run, result.frames, result.superframes, bits, pilot, times, sent, placed)
    verdict["late"] = [item for item in verdict["recoveries"] if not item["interrupted"]
                       and (item["data_after"] is None or item["data_after"] >= item["limit"])]
    verdict["foe_words"] = [frame["taps"][0]["freq"] for frame in result.superframes if frame.get("taps")]
    verdict["foe_updates"] = [dict(rule=item["rule"], heads=item["window"].heads, far=item["window"].far,
                                   coarse_angle=item["coarse_angle"], mixed=item["mixed"], far_angle=item["far_angle"],
                                   coarse=item["coarse"], refined=item["refined"], kept=item["kept"], word=item["word"],
                                   checked=item["checked"], disagree=item["disagree"], failed=item["failed"],
                                   relocked=item.get("relocked", False), retried=item.get("retried", False))
                              for item in result.foe_updates]
    verdict["times"] = times
    return run, verdict


def summary(paths):
    """Totals of earlier runs: draws, findings per cause, recovery times per event and steady-state erasure."""
    lines = [json.loads(line) for path in paths for line in open(path)]
    print(f"{len(lines)} draws, {sum(line['seconds'] for line in lines):.0f} s of model time")
    causes = {}
    for line in lines:
        for item in line["verdict"]["wrong"]:
            causes.setdefault(item[4], set()).add(line["run"]["seed"])
    for cause, seeds in sorted(causes.items()):
        print(f"unflagged wrong segments, {cause}: draws {sorted(seeds)}")
    moved = {}
    for line in lines:
        for item in line["verdict"].get("moved", []):
            moved.setdefault(item[4], set()).add(line["run"]["seed"])
    for cause, seeds in sorted(moved.items()):
        print(f"unflagged moved data slots, {cause}: draws {sorted(seeds)}")
    late = sorted(line["run"]["seed"] for line in lines if line["verdict"]["late"])
    print(f"reacquisition at or beyond three superframes: draws {late}")
    print("event            count  interrupted  data after (beats, median and max)  clean after (max)  limit beaten")
    for kind in KINDS:
        items = [item for line in lines for item in line["verdict"]["recoveries"] if item["kind"] == kind]
        timed = [item for item in items if not item["interrupted"] and item["data_after"] is not None]
        if not items:
            continue
        data = [item["data_after"] for item in timed]
        clean = [item["clean_after"] for item in timed if item["clean_after"] is not None]
        worst = max((item["data_after"] / item["limit"] for item in timed), default=0.0)
        print(f"{kind:16} {len(items):5}  {len(items) - len(timed):11}  {np.median(data) if data else 0:8.1f} "
              f"{max(data, default=0):8.1f}  {max(clean, default=0):20.1f}  {worst:.4f} of the limit")
    # the carrier offset of every draw is 300 MHz, and the tone moves it by less than 25 MHz over a run
    offset = IMPAIRMENTS["freq_offset_hz"] / channel.BAUD * PHASE_MOD
    for fmt in ACCEPT_SNR:
        for p in (32, 64, 128):
            chosen = [line for line in lines if line["run"]["fmt"] == fmt and line["run"]["p"] == p]
            if not chosen:
                continue
            erased = sum(line["verdict"]["steady_erased"] for line in chosen)
            counted = sum(line["verdict"]["steady_segments"] for line in chosen)
            far = [line["run"]["seed"] for line in chosen
                   if any(abs(word - offset) / PHASE_MOD * channel.BAUD > 200e6
                          for word in line["verdict"]["foe_words"][1:])]
            print(f"{fmt} P={p}: {len(chosen)} draws, steady state {erased} of {counted} segments erased"
                  + (f" ({erased / counted:.2e})" if counted else "")
                  + f", FOE word more than 200 MHz off after the first superframe in draws {far}")

    # a checked word is aliased when it lies half an alias or more from the offset, far beyond tone and bias
    checked = [(line["run"]["seed"], line["run"]["p"], item) for line in lines for item in line["verdict"]["foe_updates"]
               if item["checked"]]
    aliased = sorted({seed for seed, p, item in checked if not item["failed"] and abs(item["word"] - offset) >= 2**19 / p})
    print(f"FOE agreement check: {len(checked)} checked updates, {sum(item['disagree'] for _, _, item in checked)} "
          f"disagree, failed in draws {sorted(seed for seed, _, item in checked if item['failed'])}, "
          f"passed on the tracked word of the old lock in draws "
          f"{sorted(seed for seed, _, item in checked if item.get('relocked'))}, passed right after a failure in "
          f"draws {sorted(seed for seed, _, item in checked if item.get('retried'))}, aliased words in draws {aliased}")


def check_line(run, verdict, seconds):
    """One line in the form of the test scripts: the draw fails on any unflagged wrong segment, on any unflagged
    moved data slot and on any reacquisition at or beyond its limit."""
    kinds = ",".join(event["kind"] for event in run["events"])
    head = f"stress{run['lanes']}/{run['seed']} {run['fmt']} {run['snr_db']} dB S={run['s']} P={run['p']} {kinds}"
    wrong = verdict["wrong"]
    late = verdict["late"]
    moved = verdict.get("moved", [])
    if not wrong and not late and not moved:
        worst = max((item["data_after"] / item["limit"] for item in verdict["recoveries"]
                     if not item["interrupted"] and item["data_after"] is not None), default=0.0)
        return f"PASS {head} (recovery at most {worst:.3f} of the limit, {seconds} s)"
    found = []
    if wrong:
        # items are output superframe, polarization, sub-block, segment, cause, stream symbol
        where = "; ".join(f"{item[4]}: superframe {item[0]} {'XY'[item[1]]} sub-block {item[2]} segment {item[3]}"
                          for item in wrong[:4])
        found.append(f"{len(wrong)} unflagged wrong ({where}{'; ...' if len(wrong) > 4 else ''})")
    if moved:
        # items are output superframe, polarization, slot count, sub-blocks, cause, stream symbol
        where = "; ".join(f"{item[4]}: superframe {item[0]} {'XY'[item[1]]} {item[2]} slots in sub-blocks "
                          f"{','.join(str(sub_block) for sub_block in item[3])}" for item in moved[:4])
        found.append(f"unflagged moved slots ({where}{'; ...' if len(moved) > 4 else ''})")
    for item in late:
        after = "no data" if item["data_after"] is None else f"data {item['data_after']} beats"
        found.append(f"late after {item['kind']} at beat {item['beat']} ({after} against {item['limit']})")
    return f"FAIL {head} {', '.join(found)}"


def main(argv=None):
    parser = argparse.ArgumentParser()
    parser.add_argument("--lanes", type=int, default=8)
    parser.add_argument("--first", type=int, default=1)
    parser.add_argument("--count", type=int, default=10)
    parser.add_argument("--out", type=Path)
    parser.add_argument("--summary", type=Path, nargs="+", help="prints the totals of earlier --out files")
    parser.add_argument("--check", action="store_true",
                        help="prints one PASS or FAIL line per draw and exits with 1 when any draw fails")
    args = parser.parse_args(argv)
    if args.summary:
        summary(args.summary)
        return 0
    handle = open(args.out, "a") if args.out else None
    failed = 0
    for seed in range(args.first, args.first + args.count):
        began = time.time()
        run, verdict = one(seed, args.lanes)
        line = dict(run=run, verdict=verdict, seconds=round(time.time() - began, 1))
        if handle:
            handle.write(json.dumps(line) + "\n")
            handle.flush()
        if args.check:
            print(check_line(run, verdict, line["seconds"]), flush=True)
            failed += bool(verdict["wrong"] or verdict["late"] or verdict["moved"])
            continue
        kinds = ",".join(event["kind"] for event in run["events"])
        print(f"seed {seed} {run['fmt']} {run['snr_db']} dB S={run['s']} P={run['p']} {kinds}: "
              f"{len(verdict['wrong'])} unflagged wrong {sorted(set(item[4] for item in verdict['wrong']))}, "
              f"{len(verdict['late'])} late, "
              f"{verdict['out_superframes']} out, "
              f"steady {verdict['steady_erased']}/{verdict['steady_segments']} erased, "
              f"recovery {[(item['data_after'], item['clean_after']) for item in verdict['recoveries']]} beats, "
              f"{line['seconds']} s", flush=True)
    return int(failed > 0)


if __name__ == "__main__":
    sys.exit(main())

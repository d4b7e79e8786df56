#!/usr/bin/env python3
"""Directed top-level cases: channel events that channel.run has no key for, and the checks the testbench
reads from meta.txt. The bit-accurate model itself is used unchanged."""
import json
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

import channel  # noqa: E402
import make_vectors  # noqa: E402
import tx  # noqa: E402
from bitacc import foe, regs, top  # noqa: E402
from bitacc.fixed import HEAD_PILOTS  # noqa: E402

S_MAX = make_vectors.S_MAX
SNAPSHOT = 0x110
SF_DROPPED = 0x184
SEG_ERASED = 0x1B0
C_SAT = 0x1C0
C_READ = 0x120


def load(name, lanes):
    path = Path(name)
    if not path.suffix:
        path = channel.CASE_DIR / f"{name}.json"
    values = json.loads(path.read_text())
    events = values.pop("directed", {})
    values.setdefault("name", path.stem)
    values["lanes"] = lanes
    return channel.Case(**values), events


def frame_configs(case, events):
    seed = case.seed
    s = case.s
    p = case.p
    fmt = case.fmt
    configs = []
    for index in range(case.superframes):
        seed = int(case.seed_changes.get(str(index), seed))
        s = int(events.get("s_changes", {}).get(str(index), s))
        p = int(events.get("p_changes", {}).get(str(index), p))
        fmt = events.get("fmt_changes", {}).get(str(index), {}).get("fmt", fmt)
        configs.append(tx.FrameConfig(fmt, case.lanes, s, p, seed))
    return configs


def fitted(bits, width):
    pad = width - bits.shape[-1]
    return np.concatenate([bits, np.zeros(bits.shape[:-1] + (pad,), bits.dtype)], axis=-1) if pad > 0 \
        else bits[..., :width]


def transmit(case, events):
    """Like channel.run, with per-superframe S, symbol deletions, carrier jumps and a signal cut."""
    fmt = tx.format_code(case.fmt)
    configs = frame_configs(case, events)
    rng = np.random.default_rng(case.data_seed)
    frames = [tx.superframe(config, rng) for config in configs]
    body, bits, pilot = tx.concatenate(frames)

    # head pilot n of the chosen sub-blocks turned by n d words, so that the heads carry d more than the carrier
    for superframe, first, last, words in events.get("head_turns", []):
        origin = sum(config.symbols for config in configs[:superframe])
        s = configs[superframe].s
        for sub_block in range(first, last):
            for n in range(1, HEAD_PILOTS):
                body[:, origin + sub_block * s + n] *= np.exp(2j * np.pi * n * words / 2**20)

    lead, lead_bits = tx.data_symbols(fmt, case.stream_offset, rng)
    width = bits.shape[-1]
    symbols = np.concatenate([lead, body], axis=1)
    bits = np.concatenate([fitted(lead_bits, width), bits], axis=1)
    pilot = np.concatenate([np.zeros(case.stream_offset, bool), pilot])

    # pilots of the first superframe written again from another symbol on, so that the hunt finds a second
    # framing there: the heads of its first sub-blocks and the in-body pilots of fewer of them
    if "pilot_copy" in events:
        at, heads, bodies = (int(value) for value in events["pilot_copy"])
        s = configs[0].s
        for sub_block in range(max(heads, bodies)):
            offsets = np.flatnonzero(frames[0].pilot[sub_block * s:(sub_block + 1) * s])
            offsets = offsets[((offsets < HEAD_PILOTS) & (sub_block < heads)) |
                              ((offsets >= HEAD_PILOTS) & (sub_block < bodies))]
            source = case.stream_offset + sub_block * s + offsets
            symbols[:, at + sub_block * s + offsets] = symbols[:, source]
    for symbol in events.get("negated", []):
        symbols[:, int(symbol)] = -symbols[:, int(symbol)]

    # every symbol keeps the format it was sent in, for the grid and the noise after a format change
    codes = np.concatenate([np.full(case.stream_offset, fmt)] + [np.full(config.symbols, config.fmt)
                                                                 for config in configs])

    # a deleted symbol takes its bits along, so the later slots still compare against what was sent
    deletions = sorted(events.get("deletions", []) + [symbol for start, length in events.get("deleted_runs", [])
                                                       for symbol in range(start, start + length)])
    if deletions:
        symbols = np.delete(symbols, deletions, axis=1)
        bits = np.delete(bits, deletions, axis=1)
        pilot = np.delete(pilot, deletions)
        codes = np.delete(codes, deletions)

    # inserted data symbols, placed in the stream after the deletions and drawn last first as the stress does
    for start, length in sorted(events.get("inserted_runs", []), reverse=True):
        extra, extra_bits = tx.data_symbols(fmt, length, rng)
        symbols = np.insert(symbols, [start] * length, extra, axis=1)
        bits = np.insert(bits, [start] * length, fitted(extra_bits, width), axis=1)
        pilot = np.insert(pilot, [start] * length, False)
        codes = np.insert(codes, [start] * length, fmt)

    tail_count = (-symbols.shape[1]) % case.lanes
    tail, tail_bits = tx.data_symbols(configs[-1].fmt, tail_count, rng)
    symbols = np.concatenate([symbols, tail], axis=1)
    bits = np.concatenate([bits, fitted(tail_bits, width)], axis=1)
    pilot = np.concatenate([pilot, np.zeros(tail_count, bool)])
    codes = np.concatenate([codes, np.full(tail_count, configs[-1].fmt)])
    count = symbols.shape[1]

    # after a format change every symbol is sent on the grid and at the SNR of its own format, as in
    # dv/model/recovery_stress.py
    changes = events.get("fmt_changes", {})
    symbols_on_grid = symbols
    if changes:
        snr_of = {fmt: case.snr_db}
        snr_of.update({tx.format_code(change["fmt"]): change["snr_db"] for change in changes.values()})
        placed = 2.0 ** np.array(tx.GRID_SHIFT)[codes]
        energy = np.array([tx.symbol_energy(code) for code in range(3)])[codes]
        snr = np.array([snr_of.get(code, case.snr_db) for code in range(3)])[codes]
        sigma = np.sqrt(energy / 10 ** (snr / 10) / 2) * placed
        symbols_on_grid = symbols * placed

    gains = channel.per_pol(case.gain_imbalance)
    phases = channel.per_pol(case.phase_imbalance_deg)
    skews = channel.per_pol(case.skew)
    matrices = np.stack([channel.imbalance_matrix(gains[pol], phases[pol]) for pol in range(2)])
    shaped = np.stack([channel.apply_matrix(matrices[pol], channel.apply_skew(symbols_on_grid[pol], skews[pol]))
                       for pol in range(2)])

    theta, carrier = channel.carrier_phase(case, count, np.random.default_rng(case.phase_seed))
    n = np.arange(count)
    for position, hz in events.get("freq_steps", []):
        jump = 2 * np.pi * hz / channel.BAUD * np.maximum(n - position, 0)
        theta += jump
        carrier += jump
    analog = shaped * np.exp(1j * theta)
    for start, length in events.get("cuts", []):
        analog[:, start:start + length] = 0
    if case.snr_db is not None:
        noise_rng = np.random.default_rng(case.noise_seed)
        if not changes:
            sigma = np.sqrt(tx.symbol_energy(fmt) / 10 ** (case.snr_db / 10) / 2)
        analog = analog + sigma * (noise_rng.standard_normal((2, count)) + 1j * noise_rng.standard_normal((2, count)))

    # a silence is a loss of signal, the equalizer then delivers zeros
    for start, length in events.get("silences", []):
        analog[:, start:start + length] = 0

    # a wrong level from the equalizer scales signal and noise alike
    grid = (1.0 if changes else 2 ** tx.grid_shift(fmt)) * float(events.get("input_level", 1.0))
    limit = 2 ** (channel.IQ_W - 1)
    scaled = np.stack([analog.real, analog.imag], axis=-1) * grid
    iq = np.clip(np.floor(scaled + 0.5), -limit, limit - 1).astype(np.int64)

    # an equalizer without signal may also deliver weak noise, drawn in input LSB and rounded
    for start, length, sigma, seed in events.get("noise_fills", []):
        noise = sigma * np.random.default_rng(int(seed)).standard_normal((2, int(length), 2))
        iq[:, start:start + length] = np.clip(np.floor(noise + 0.5), -limit, limit - 1)

    beats = iq.reshape(2, count // case.lanes, case.lanes, 2).transpose(1, 0, 2, 3)
    sizes = [config.symbols for config in configs]
    starts = case.stream_offset + np.concatenate([[0], np.cumsum(sizes)[:-1]])
    valid = channel.gap_pattern(case, beats.shape[0], starts)
    return channel.Received(case, frames, symbols, bits, pilot, case.stream_offset, theta, carrier, matrices,
                            analog, iq, beats, valid)


def sent_s(case, events, symbol):
    """S of the transmitted superframe that holds a stream symbol, counted before deletions and insertions."""
    edge = case.stream_offset
    configs = frame_configs(case, events)
    for config in configs:
        edge += config.symbols
        if symbol < edge:
            return config.s
    return configs[-1].s


def simulate_results(case, received, cfg, lanes):
    """make_vectors.simulate, keeping the result of every model run."""
    results = []
    run = top.run

    def keep(*args, **kwargs):
        results.append(run(*args, **kwargs))
        return results[-1]

    top.run = keep
    try:
        writes, frames, events = make_vectors.simulate(case, received, cfg, lanes)
    finally:
        top.run = run
    return writes, frames, events, results


def simulate_superframes(case, received, cfg, lanes):
    """make_vectors.simulate, keeping the model's superframe list, dropped and abandoned ones included."""
    writes, frames, events, results = simulate_results(case, received, cfg, lanes)
    return writes, frames, events, [frame for result in results for frame in result.superframes]


def simulate(case, received, cfg, lanes):
    """make_vectors.simulate with the model's drop count."""
    writes, frames, events, superframes = simulate_superframes(case, received, cfg, lanes)
    dropped = sum(1 for frame in superframes if not frame.get("accepted", True))
    return writes, frames, events, dropped


def next_pilot(case, position):
    """Stream symbol of the first pilot of the same sub-block after a step at position."""
    n = (position - case.stream_offset) % case.s
    following = max(HEAD_PILOTS, (n // case.p + 1) * case.p)
    return position - n + following


def slot_symbols(frames, lanes):
    """Stream symbol of every output slot, one row per output beat."""
    rows = [frame["stream_symbol"] + np.arange(frame["s"] * lanes).reshape(frame["s"], lanes) for frame in frames]
    return np.concatenate(rows) if rows else np.zeros((0, lanes), np.int64)


def sent_positions(case, events, count):
    """Position of every stream symbol in the superframe it was sent in, -1 outside every superframe or when
    inserted, for the stream that transmit gives."""
    configs = frame_configs(case, events)
    sizes = np.array([config.symbols for config in configs])
    starts = case.stream_offset + np.concatenate([[0], np.cumsum(sizes)[:-1]])
    origin = np.arange(case.stream_offset + sizes.sum())
    deletions = sorted(events.get("deletions", []) + [symbol for start, length in events.get("deleted_runs", [])
                                                       for symbol in range(start, start + length)])
    if deletions:
        origin = np.delete(origin, deletions)
    for start, length in sorted(events.get("inserted_runs", []), reverse=True):
        origin = np.insert(origin, [start] * length, -1)
    origin = np.concatenate([origin, np.full(count - origin.size, -1)])
    index = np.searchsorted(starts, origin, side="right") - 1
    inside = (origin >= case.stream_offset) & (index >= 0)
    return np.where(inside, origin - starts[np.maximum(index, 0)], -1)


def moved_rows(case, events, received, frames, lanes):
    """Data slots, one row per output beat, that carry a symbol sent at another position of its superframe."""
    sent = sent_positions(case, events, received.symbols.shape[1])
    rows = []
    for frame in frames:
        framed = np.arange(frame["s"] * lanes)
        moved = sent[frame["stream_symbol"] + framed] != framed
        rows.append((moved & ~frame["pilot"].reshape(frame["s"] * lanes)).reshape(frame["s"], lanes))
    return np.concatenate(rows) if rows else np.zeros((0, lanes), bool)


def moved_unerased(frames, rows, lanes):
    """Marked data slots that leave without the erasure flag, per output superframe and polarization."""
    found = []
    beat = 0
    for index, frame in enumerate(frames):
        s = frame["s"]
        erase = frame["erase"].reshape(2, s, lanes).astype(bool)
        left = rows[beat:beat + s][None] & ~erase
        for pol in range(2):
            if left[pol].any():
                sub_blocks = sorted({int(n) // s for n in np.flatnonzero(left[pol].reshape(-1))})
                found.append((index, pol, int(left[pol].sum()), sub_blocks))
        beat += s
    return found


def erased_segments(frames, period, lanes):
    """Erased segments and all segments of the given superframes, each polarization and sub-block apart."""
    erased = 0
    counted = 0
    for frame in frames:
        opening = frame["erase"].reshape(2, lanes, frame["s"])[..., ::period].astype(bool)
        erased += int(opening.sum())
        counted += opening.size
    return erased, counted


def hard_errors(frames, received, m, mask_rows, lanes):
    errors = 0
    bits = 0
    beat = 0
    for frame in frames:
        s = frame["s"]
        llr = frame["llr"].reshape(2, s * lanes, -1)[..., :2 * m]
        sent = received.bits[:, frame["stream_symbol"]:frame["stream_symbol"] + s * lanes, :2 * m]
        counted = mask_rows[beat:beat + s].reshape(s, 2, lanes).transpose(1, 0, 2).reshape(2, s * lanes)
        counted = counted & ~frame["erase"].reshape(2, s * lanes).astype(bool)
        wrong = (llr < 0) != sent.astype(bool)
        errors += int(wrong[counted].sum())
        bits += int(counted.sum()) * 2 * m
        beat += s
    return errors, bits


def slot_errors(frame, received, m, p, lanes, zero_counts=True):
    """Counted data slots, wrong bits per slot and the segment of each slot of one output superframe. An LLR of zero
    counts as wrong unless zero_counts is cleared."""
    s = frame["s"]
    start = frame["stream_symbol"]
    count = s * lanes
    llr = frame["llr"].reshape(2, count, -1)[..., :2 * m]
    sent = received.bits[:, start:start + count, :2 * m].astype(bool)
    erase = frame["erase"].reshape(2, count).astype(bool)
    counted = ~erase & ~frame["pilot"].reshape(count) & ~received.pilot[start:start + count]
    wrong = (llr < 0) != sent
    if not zero_counts:
        wrong &= llr != 0
    errors = wrong.sum(axis=-1)
    n = np.arange(count)
    segment = (n // s) * (s // p) + (n % s) // p
    return counted, errors, segment


def recovery_report(name, lanes):
    """The testbench's segment and reacquisition checks, applied to the model's own output."""
    case, events = load(name, lanes)
    received = transmit(case, events)
    cfg = regs.config_from_case(case, S_MAX)
    _, frames, _, _ = simulate(case, received, cfg, lanes)
    m = cfg.m
    wrong = []
    data = None
    recover = -(-int(events["clean_from_symbol"]) // lanes) if "clean_from_symbol" in events else None
    for index, frame in enumerate(frames):
        s = frame["s"]
        p = frame["cfg"].p if "cfg" in frame else case.p
        counted, errors, segment = slot_errors(frame, received, m, p, lanes)
        for pol in range(2):
            bits = np.bincount(segment, counted[pol], minlength=lanes * s // p) * 2 * m
            wrong_bits = np.bincount(segment, np.where(counted[pol], errors[pol], 0), minlength=lanes * s // p)
            for seg in np.flatnonzero((bits >= 16) & (4 * wrong_bits > bits)):
                wrong.append((index, pol, int(seg) // (s // p), int(seg) % (s // p)))
        start = frame["stream_symbol"]
        if recover is not None and data is None and start // lanes >= recover and not frame["erase"].all():
            data = start // lanes - recover
    limit = 3 * (sent_s(case, events, int(events["clean_from_symbol"])) if recover is not None else case.s)
    return dict(superframes=len(frames), wrong=wrong, data_after=data, limit=limit)


def forced_checks(window, refused=0):
    """The FOE agreement check with a failure forced on the given checked window, counted from 1, as foe.vote and
    foe.relock_vote. The testbench forces the same window of the design to fail, so that the erasure of a failed check
    runs in simulation. Every vote of the refused window is refused as well, so that only the rule after a failed
    check can pass it."""
    vote = foe.vote
    relock_vote = foe.relock_vote
    seen = []

    def forced(key):
        return key in seen and seen.index(key) + 1 in (window, refused)

    def forced_vote(mixed, coarse_angle, word, word_refined, far_angle, p):
        # the eof beat and the boundary both prepare an update, so a window is known by its angles
        key = (mixed, coarse_angle, far_angle)
        if key not in seen:
            seen.append(key)
        return None if forced(key) else vote(mixed, coarse_angle, word, word_refined, far_angle, p)

    def forced_relock_vote(mixed, relock, far_angle, p):
        # called only after foe.vote of the same window
        if any(forced(key) for key in seen if key[0] == mixed and key[2] == far_angle):
            return None
        return relock_vote(mixed, relock, far_angle, p)
    return forced_vote, forced_relock_vote


def build(name, out, lanes, reference=None, count_erasures=False, foe_words=False):
    case, events = load(name, lanes)
    received = transmit(case, events)
    cfg = regs.config_from_case(case, S_MAX)
    vote, relock_vote = foe.vote, foe.relock_vote
    original_back = top.Back
    backs = []
    if events.get("read_c"):
        # modes imports this module, so it is imported here
        import modes
        tally = modes.Tally()

        class Recorded(original_back):
            def __init__(self, count):
                super().__init__(count)
                tally.watch(self)
                backs.append(self)

        top.Back = Recorded
    if "foe_fail_window" in events:
        foe.vote, foe.relock_vote = forced_checks(int(events["foe_fail_window"]),
                                                  int(events.get("foe_refuse_window", 0)))
    try:
        writes, frames, sim_events, results = simulate_results(case, received, cfg, lanes)
    finally:
        foe.vote, foe.relock_vote = vote, relock_vote
        top.Back = original_back
    superframes = [frame for result in results for frame in result.superframes]
    dropped = sum(1 for frame in superframes if not frame.get("accepted", True))
    meta = make_vectors.write(out, case, received, cfg, writes, frames, sim_events, lanes)

    # a slot counts when the transmitter sent data there and the block framed it as data, because a shifted
    # stream puts data symbols under the block's pilot slots
    symbols = slot_symbols(frames, lanes)
    sent_pilot = received.pilot[symbols]
    framed_pilot = np.concatenate([frame["pilot"].reshape(frame["s"], lanes) for frame in frames]) \
        if frames else np.zeros((0, lanes), bool)
    data_rows = ~sent_pilot & ~framed_pilot
    mask_rows = np.concatenate([data_rows, data_rows], axis=1)
    # C needs some superframes to converge, so a BER comparison starts later
    warm_up = int(events.get("count_from_superframe", 0))
    mask_rows[:sum(frame["s"] for frame in frames[:warm_up])] = False
    make_vectors.write_rows(Path(out) / "tx_mask.hex", make_vectors.hex_rows(mask_rows.astype(np.int64), 1))

    # slots after a late step, too few for a segment of their own
    if "window_check" in events:
        inside = np.zeros(symbols.shape, bool)
        for start, length in events["window_check"]:
            inside |= (symbols >= start) & (symbols < start + length)
        window_rows = np.concatenate([data_rows & inside] * 2, axis=1).astype(np.int64)
        make_vectors.write_rows(Path(out) / "window_mask.hex", make_vectors.hex_rows(window_rows, 1))

    # the sent bits follow a moved symbol, so the segment check cannot see that it left its position
    moved = moved_rows(case, events, received, frames, lanes)
    shifted = any(events.get(key) for key in ("deletions", "deleted_runs", "inserted_runs"))
    if events.get("moved_check", shifted):
        moved_slots = np.concatenate([moved, moved], axis=1).astype(np.int64)
        make_vectors.write_rows(Path(out) / "moved_mask.hex", make_vectors.hex_rows(moved_slots, 1))

    # slots of a silence carry no signal, so every one of them that leaves must be erased
    if events.get("zero_check"):
        silent = np.zeros(symbols.shape, bool)
        for start, length in events.get("silences", []):
            silent |= (symbols >= start) & (symbols < start + length)
        zero_rows = data_rows & silent
        zero_slots = np.concatenate([zero_rows, zero_rows], axis=1).astype(np.int64)
        make_vectors.write_rows(Path(out) / "zero_mask.hex", make_vectors.hex_rows(zero_slots, 1))

    # the framing that a case must reach, checked on the model so that the stimulus keeps doing its job
    if "first_superframe_beat" in events:
        first = frames[0]["stream_symbol"] // lanes if frames else None
        if first != int(events["first_superframe_beat"]):
            raise ValueError(f"{name}: the first output superframe starts at beat {first}")

    keys = {"segment_check": int(events.get("segment_check", 0)),
            "min_out_beats": int(events.get("min_out_superframes", 1)) * case.s}
    if "window_check" in events:
        keys["window_check"] = 1
    if events.get("moved_check", shifted):
        keys["moved_check"] = 1
        keys["model_moved_unerased"] = sum(count for _, _, count, _ in moved_unerased(frames, moved, lanes))
    if events.get("zero_check"):
        keys["zero_check"] = 1
        keys["model_zero_unerased"] = sum(count for _, _, count, _ in moved_unerased(frames, zero_rows, lanes))

    # a head that misses the fsync check while the pilots of its lane all pass, erased at N below 8 only
    if "missed_head_symbol" in events:
        symbol = int(events["missed_head_symbol"])
        index = next(index for index, frame in enumerate(frames)
                     if frame["stream_symbol"] <= symbol < frame["stream_symbol"] + frame["s"] * lanes)
        frame = frames[index]
        sub_block, offset = divmod(symbol - frame["stream_symbol"], frame["s"])
        model_frame = next(item for item in superframes if item["stream_symbol"] == frame["stream_symbol"])
        if offset != 0 or not model_frame["sb_miss"][sub_block]:
            raise ValueError(f"{name}: the fsync check of the head at symbol {symbol} does not miss")
        keys["head_superframe"] = index
        keys["head_sub_block"] = sub_block
        keys["head_expect_erased"] = int(frame["s"] // model_frame["cfg"].p < 8)
    if "clean_from_symbol" in events:
        keys["clean_from_beat"] = -(-int(events["clean_from_symbol"]) // lanes)
        keys["clean_s"] = sent_s(case, events, int(events["clean_from_symbol"]))
        # the entry of a superframe is its output cycle less the latency, which depends on S
        if keys["clean_s"] != meta.get("latency_s"):
            latency = make_vectors.latency_keys(frames, received.valid, lanes, keys["clean_s"])
            if not latency:
                raise ValueError(f"{name}: no superframe of S = {keys['clean_s']} arrives without gaps")
            keys.update(latency)
        blank = [index for index, frame in enumerate(frames)
                 if frame.get("first_after_lock") and frame["stream_symbol"] // lanes >= keys["clean_from_beat"]]
        if blank:
            keys["blank_superframe"] = blank[0]
            # the estimators adapt only on slots that lds_slip and lds_xpose_out leave unerased
            keys["blank_taps_expected"] = int(frames[blank[0]].get("skew_updates", 1) > 0)
            keys["blank_noise_expected"] = int(frames[blank[0]].get("noise_pilots", 1) > 0)
    # the first superframe delivered after the signal returns must leave blank whatever the model flags
    if "blank_after_symbol" in events:
        beat = -(-int(events["blank_after_symbol"]) // lanes)
        later = [index for index, frame in enumerate(frames) if frame["stream_symbol"] // lanes >= beat]
        if not later:
            raise ValueError(f"{name}: no superframe is delivered after the signal returns")
        keys["blank_superframe"] = later[0]
        keys["first_dropped"] = int(any(frame["first_after_lock"] and not frame["accepted"] and frame["in_beat"] >= beat
                                        for frame in superframes))
        keys["require_first_dropped"] = int(bool(events.get("require_first_dropped")))
    # the carrier word, without the tone, and the distance that a word of the FOE may keep from it
    if "foe_limit" in events:
        keys["foe_center"] = int(round(case.freq_offset_hz / channel.BAUD * 2**20))
        keys["foe_limit"] = int(events["foe_limit"])
    # the word after every applied FOE update, in order
    if foe_words:
        words = [update["word"] for result in results for update in result.foe_updates]
        make_vectors.write_rows(Path(out) / "foe_words.hex", [f"{word & 0x3FFFF:05x}" for word in words])
        keys["foe_words"] = len(words)
    # the superframe after the forced failure must leave blank
    if "foe_fail_window" in events:
        keys["foe_fail_window"] = int(events["foe_fail_window"])
        blank = [index for index, frame in enumerate(frames) if frame.get("first_after_lock")]
        if len(blank) < 2:
            raise ValueError(f"{name}: the forced failure of the FOE check flags no superframe")
        keys["blank_superframe"] = blank[1]
        keys["blank_taps_expected"] = int(frames[blank[1]].get("skew_updates", 1) > 0)
        keys["blank_noise_expected"] = int(frames[blank[1]].get("noise_pilots", 1) > 0)
    # the check right after the forced failure must pass although its votes are refused
    if "foe_refuse_window" in events:
        keys["foe_refuse_window"] = int(events["foe_refuse_window"])
        if len(blank) != 2:
            raise ValueError(f"{name}: the check after the forced failure of the FOE check fails again")
    if "ber_max_errors" in events:
        keys["ber_max_errors"] = int(events["ber_max_errors"])
    if events.get("erasure_count"):
        keys["erasure_count"] = 1
        keys["erasure_limit_permille"] = int(events["erasure_limit_permille"])
        erased, counted = erased_segments(frames[1:-1], case.p, lanes)
        keys["model_erased_segments"] = erased
        keys["model_counted_segments"] = counted
    # counters after the drain, behind one SNAPSHOT. A reset in the stream restarts SEG_ERASED, whose count
    # the model keeps over the whole stream.
    reads = []
    if events.get("count_drops"):
        reads.append((SF_DROPPED, dropped))
    if count_erasures and "reset_superframe" not in case.model and "reset_beat" not in case.model:
        reads.append((SEG_ERASED, sum(frame["seg_erased"] for frame in frames)))
    # C of the model after the stream, and its saturation count as lds_mon counts it
    if events.get("read_c"):
        c = backs[-1].pll.c & 0xFFFF
        reads.append((C_SAT, tally.c_sat))
        for pol in range(2):
            reads.append((C_READ + 8 * pol, int(c[pol, 0] | (c[pol, 1] << 16))))
            reads.append((C_READ + 8 * pol + 4, int(c[pol, 2] | (c[pol, 3] << 16))))
    if reads:
        with open(Path(out) / "readback.txt", "w") as handle:
            handle.write(f"w {SNAPSHOT:03x} 00000001 00000000\n")
            handle.writelines(f"r {address:03x} {value:08x} ffffffff\n" for address, value in reads)
    errors, bits = hard_errors(frames, received, cfg.m, mask_rows, lanes)
    keys["model_ber_errors"] = errors
    keys["model_ber_bits"] = bits
    if reference is not None:
        keys["reference_ber_errors"] = reference["model_ber_errors"]
        keys["reference_ber_bits"] = reference["model_ber_bits"]

    meta.update(keys)
    make_vectors.write_meta(out, meta)
    return meta


def main(argv=None):
    make_vectors.case_command(build, argv)


if __name__ == "__main__":
    main()

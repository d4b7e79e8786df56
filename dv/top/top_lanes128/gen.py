#!/usr/bin/env python3
import json
import math
import os
import sys
import time
from pathlib import Path

import numpy as np

root = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(root / "dv/model"))

import ber  # noqa: E402
import channel  # noqa: E402
import directed  # noqa: E402
import float_model  # noqa: E402
import make_vectors  # noqa: E402
import tx  # noqa: E402
from bitacc import fsync, regs  # noqa: E402

LANES = 128
S_MAX = make_vectors.S_MAX
TARGET_BER = 1e-3

# the case's SNR is the operating point when the full-length model is this close to the target
OPERATING_TOLERANCE = 0.1

# the lock falls in the first superframe and the next one is erased, so the count starts with the third, and the
# acceptance channels count 16 superframes (2^20 symbols per polarization), those not named here four (2^18) unless
# LDS_LANES128_FULL=1
FIRST_COUNTED = 2
FULL_SUPERFRAMES = 18
SHORT_SUPERFRAMES = 6
ALWAYS_FULL = {"accept16", "awgn", "accept64_full", "accept_qpsk_full"}

AWGN_TOLERANCE = 0.1
C_LIMIT_PERMILLE = 20
C_SUPERFRAMES = 4
PENALTY_MIN_PERCENT = 200
MODEL_C_ONE = 2**20

# name: (case, ratio of the RTL BER to the floating-point model's)
ACCEPTANCE = {
    "accept16": ("qam16_impaired", 1.2),
    "accept64": ("qam64_impaired", 1.35),
    "accept_qpsk": ("qpsk_impaired", 1.2),
    "accept64_full": ("qam64_impaired", 1.35),
    "accept_qpsk_full": ("qpsk_impaired", 1.2),
}

AWGN_SOURCE = "qam16_impaired"
AWGN_PROFILE = "qam16_awgn_profile"
AWGN_MIN_ERRORS = 8000
# registers that the profile without laser phase noise sets; every other register is that of accept16
PROFILE_FIELDS = ("pll_kp", "pll_ki", "bps_b16", "bps_narrow", "bps_m", "iq_mu", "skew_mu")
AWGN_CLEAN = dict(gain_imbalance=0.0, phase_imbalance_deg=0.0, skew=0.0, linewidth_hz=0.0, tone_hz=0.0,
                  freq_offset_hz=0.0)

DIRECTED = {
    "foe_plus2g_16qam": "top128_foe_plus2g_16qam",
    "foe_minus2g_16qam": "top128_foe_minus2g_16qam",
    "foe_plus2g_64qam": "top128_foe_plus2g_64qam",
    "foe_minus2g_64qam": "top128_foe_minus2g_64qam",
    "foe_fail_16qam": "top128_foe_fail_16qam",
    "iq_adaptive": "top128_iq_adaptive_16qam",
    "iq_frozen": "top128_iq_frozen_16qam",
    "reset_traffic": "top128_reset_traffic_16qam",
    "reset_hunt": "top128_reset_hunt_16qam",
    "reset_verify": "top128_reset_verify_16qam",
    "alias_tone_qpsk": "top128_alias_tone_qpsk",
    "stress_depart_64qam": "top128_stress_depart_64qam",
    "stress_resize_64qam": "top128_stress_resize_64qam",
    "zero_return": "top128_zero_return_16qam",
    "track_64qam": "top128_track_64qam",
    "noise_return_16qam": "top128_noise_return_16qam",
    "noise_return_qpsk": "top128_noise_return_qpsk",
    "noise_return_p64_16qam": "top128_noise_return_p64_16qam",
    "track_draw28_64qam": "top128_track_draw28_64qam",
    "track_draw79_64qam": "top128_track_draw79_64qam",
    "track_draw28_gap_64qam": "top128_track_draw28_gap_64qam",
    "track_draw178_64qam": "top128_track_draw178_64qam",
}

# the frozen-C run is judged against the adaptive run
REFERENCE = {"iq_frozen": "iq_adaptive"}

RESET_STATES = {"hunt": fsync.HUNT, "verify": fsync.VERIFY}


def read_rows(path):
    with open(path) as handle:
        return [int(line, 16) for line in handle if line.strip()]


def add_keys(folder, keys):
    meta = make_vectors.read_meta(folder)
    meta.update(keys)
    make_vectors.write_meta(folder, meta)


def valid_cycles(folder):
    with open(folder / "in_valid.hex") as handle:
        return np.flatnonzero([line.strip() == "1" for line in handle])


def counted_bits(folder, bits_per_symbol):
    masks = read_rows(folder / "tx_mask.hex")
    users = read_rows(folder / "out_user.hex")
    slots = 0
    for mask, user in zip(masks, users):
        for slot in range(2 * LANES):
            if (mask >> slot) & 1 and not (user >> (2 * slot + 1)) & 1:
                slots += 1
    return slots * bits_per_symbol


def generate(case, folder):
    received = channel.run(case)
    cfg = regs.config_from_case(case, S_MAX)
    writes, frames, events = make_vectors.simulate(case, received, cfg, LANES)
    make_vectors.write(folder, case, received, cfg, writes, frames, events, LANES)
    first = frames[0]["stream_symbol"] // (case.s * LANES) + 1 if frames else None
    if first != FIRST_COUNTED:
        raise SystemExit(f"{case.name}: the first counted superframe is {first}, not {FIRST_COUNTED}")
    return frames


def length_overrides(full, s=512):
    superframes = FULL_SUPERFRAMES if full else SHORT_SUPERFRAMES
    # the tone crosses zero on its steepest slope in the middle of the counted superframes
    return dict(superframes=superframes, tone_cross=(FIRST_COUNTED + superframes) // 2 * s * LANES)


def design_errors(received, frames, bits_per_symbol):
    """Hard-decision errors of the bit-accurate model, which the design must equal, on the counted slots."""
    errors = 0
    for frame in frames:
        start = frame["stream_symbol"]
        count = frame["s"] * LANES
        keep = ~frame["pilot"][None] & ~frame["erase"]
        decided = frame["llr"][..., :bits_per_symbol] < 0
        errors += int((decided != received.bits[:, start:start + count, :bits_per_symbol]).sum(axis=-1)[keep].sum())
    return errors


def same_slot_errors(case, frames, bits_per_symbol):
    """Hard-decision errors of the floating-point model on exactly the data slots the design counts."""
    received = channel.run(case)
    expected = design_errors(received, frames, bits_per_symbol)

    # the model has no frame sync, so it starts on the superframe in which the design's lanes start after the lock
    if not frames[0]["first_after_lock"]:
        raise SystemExit(f"{case.name}: the first output superframe is not the first after the lock")
    first = (frames[0]["stream_symbol"] - received.offset) // (case.s * LANES)
    received.frames = received.frames[first:]
    received.offset += first * case.s * LANES
    result = float_model.run(received, float_model.Settings(**case.model))
    errors = 0
    for frame in frames:
        start = frame["stream_symbol"]
        count = frame["s"] * LANES
        keep = ~frame["pilot"][None] & ~frame["erase"]
        decided = result.bits[:, start - received.offset:start - received.offset + count]
        wrong = (decided != received.bits[:, start:start + count, :bits_per_symbol]).sum(axis=-1)
        errors += int(wrong[keep].sum())
    return errors, expected


def operating_point(case_name):
    """BER of the floating-point model over 2^20 symbols at the case's SNR."""
    case = channel.Case.load(case_name, lanes=LANES)
    rate, _ = ber.model_ber(case, case.snr_db, float_model.Settings(**case.model), skip=1)
    return rate, case.snr_db


def acceptance(name, case_name, ratio, out, full):
    folder = out / name
    case = channel.Case.load(case_name, lanes=LANES, **length_overrides(full))
    frames = generate(case, folder)
    bits_per_symbol = 2 * tx.bits_per_dim(case.fmt)
    bits = counted_bits(folder, bits_per_symbol)
    errors, expected = same_slot_errors(case, frames, bits_per_symbol)
    keys = {"ber_max_errors": int(ratio * errors)}

    point, snr = operating_point(case_name)
    if abs(point / TARGET_BER - 1) > OPERATING_TOLERANCE:
        keys.update(no_reference=1, model_ber_e9=round(point * 1e9), model_snr_cdb=round(snr * 100))
    print(f"{name}: {case.superframes} superframes at {case.snr_db} dB, model BER {errors / bits:.4e} on the "
          f"{bits} counted bits ({errors} errors) and {point:.4e} over 2^20 symbols, at most "
          f"{keys['ber_max_errors']} errors, bit-accurate model {expected} errors (ratio {expected / max(errors, 1):.3f})"
          + (", no operating point" if "no_reference" in keys else ""))
    add_keys(folder, keys)


def awgn(out, full):
    folder = out / "awgn"
    snr = ber.closed_form_snr("16qam", TARGET_BER)
    case = channel.Case.load(AWGN_PROFILE, lanes=LANES, snr_db=snr, **length_overrides(full))
    accept = channel.Case.load(AWGN_SOURCE, lanes=LANES, **length_overrides(full))
    for name, value in AWGN_CLEAN.items():
        setattr(accept, name, value)
    accept.snr_db = snr
    received = channel.run(case)
    if received.iq.tobytes() != channel.run(accept).iq.tobytes():
        raise SystemExit("awgn: the channel differs from that of the acceptance case without impairments")
    accept_cfg = regs.config_from_case(accept, S_MAX)
    kept = {name: getattr(accept_cfg, name) for name in PROFILE_FIELDS}
    if regs.config_from_case(case, S_MAX).copy(**kept) != accept_cfg:
        raise SystemExit("awgn: registers outside the profile differ from those of the acceptance case")
    frames = generate(case, folder)

    rate = float(ber.closed_form(case.fmt, snr))
    bits_per_symbol = 2 * tx.bits_per_dim(case.fmt)
    bits = counted_bits(folder, bits_per_symbol)
    if rate * bits < AWGN_MIN_ERRORS:
        raise SystemExit(f"awgn: {rate * bits:.0f} errors expected at the closed form, fewer than {AWGN_MIN_ERRORS}")
    keys = {"ber_max_errors": int((1 + AWGN_TOLERANCE) * rate * bits),
            "ber_min_errors": math.ceil((1 - AWGN_TOLERANCE) * rate * bits)}

    # the spread of the per-superframe counts of the bit-accurate model gives the uncertainty of the ratio
    counts = np.array([design_errors(received, [frame], bits_per_symbol) for frame in frames
                       if not frame["first_after_lock"]])
    expected = int(counts.sum())
    ratio = expected / (rate * bits)
    spread = counts.std(ddof=1) / np.sqrt(counts.size) / counts.mean()
    print(f"awgn: {case.superframes} superframes at {snr:.2f} dB, closed form {rate:.4e}, {bits} counted bits, "
          f"{keys['ber_min_errors']} to {keys['ber_max_errors']} errors; bit-accurate model {expected} errors, ratio "
          f"{ratio:.4f} +/- {ratio * spread:.4f} (one standard deviation from {counts.size} superframes, "
          f"+/- {ratio / np.sqrt(expected):.4f} for independent bit errors)")
    add_keys(folder, keys)


def reset_beat(case_name, state):
    """Input beat inside the first stretch of the given sync state, from the model's frame sync."""
    case, events = directed.load(case_name, LANES)
    case.superframes = 2
    received = directed.transmit(case, events)
    records = fsync.run(received.beats, regs.config_from_case(case, S_MAX), LANES, S_MAX)
    beats = []
    for record in records:
        if record["state"] == fsync.LOCK:
            break
        if record["state"] == RESET_STATES[state]:
            if beats and record["u"] != beats[-1] + 1:
                break
            beats.append(record["u"])
        elif beats:
            break
    if len(beats) < 16:
        raise SystemExit(f"{case_name}: {len(beats)} beats in {state}, too few to place a reset")
    # hunt: late enough that the true candidate is half summed; verify: a few beats past the middle
    return beats[-12] if state == "hunt" else beats[len(beats) // 2 + 3], beats


def directed_case(name, case_name, out, metas):
    folder = out / name
    source = case_name
    values = json.loads((channel.CASE_DIR / f"{case_name}.json").read_text())
    state = values.get("directed", {}).get("reset_state")
    if state:
        beat, beats = reset_beat(case_name, state)
        values["model"]["reset_beat"] = beat
        source = out / f"{case_name}.json"
        source.write_text(json.dumps(values, indent=2))
        print(f"{name}: {state} from input beat {beats[0]} to {beats[-1]}, reset at {beat}")
    meta = directed.build(str(source), folder, LANES, metas.get(REFERENCE.get(name)))
    keys = {}

    # reacquisition counted from the first beat after the reset
    if "reset_cycle" in meta:
        cycles = valid_cycles(folder)
        keys["clean_from_beat"] = int(np.searchsorted(cycles, meta["reset_cycle"] + meta["reset_len"]))
        if state:
            keys["status_check_cycle"] = meta["reset_cycle"] - 6
            keys["status_expect"] = RESET_STATES[state]

    if name in ("iq_adaptive", "iq_frozen"):
        case, events = directed.load(case_name, LANES)
        received = directed.transmit(case, events)
        result = float_model.run(received, float_model.Settings(**case.model))
        if name == "iq_adaptive":
            if meta.get("latency_out_beat") != 0:
                raise SystemExit("iq_adaptive: the first output superframe is not gapless")
            first = meta["latency_in_beat"]
            cycles = valid_cycles(folder)
            # the lanes work on a superframe while the next one enters, so when output superframe 5 starts to
            # enter, superframe 3 has almost passed them
            keys["c_read_cycle"] = int(cycles[first + (C_SUPERFRAMES + 1) * case.s])
            keys["c_limit_permille"] = C_LIMIT_PERMILLE
            for index, value in enumerate(result.c_final.ravel()):
                keys[f"c_model_{index}"] = int(round(value * MODEL_C_ONE))
            settle = np.abs(np.diff(result.c_history[-64:], axis=0)).max()
            print(f"{name}: model C X {result.c_final[0].ravel().round(5)}, Y {result.c_final[1].ravel().round(5)}, "
                  f"largest step over the last 64 updates {settle:.2e}")
        else:
            keys["penalty_min_percent"] = PENALTY_MIN_PERCENT
        print(f"{name}: floating-point model BER {result.ber:.4e}")

    meta.update(keys)
    make_vectors.write_meta(folder, meta)
    metas[name] = meta
    print(name, " ".join(f"{key}={value}" for key, value in meta.items() if not key.startswith("c_model")))


def main():
    out = Path(sys.argv[1])
    wanted = set(sys.argv[2:])
    wanted |= {REFERENCE[name] for name in wanted if name in REFERENCE}
    full = os.environ.get("LDS_LANES128_FULL", "0") == "1"
    out.mkdir(parents=True, exist_ok=True)
    metas = {}

    jobs = {name: (acceptance, (name, case, ratio, out, full or name in ALWAYS_FULL))
            for name, (case, ratio) in ACCEPTANCE.items()}
    jobs["awgn"] = (awgn, (out, full or "awgn" in ALWAYS_FULL))
    jobs.update({name: (directed_case, (name, case, out, metas)) for name, case in DIRECTED.items()})
    for name, (job, args) in jobs.items():
        if wanted and name not in wanted:
            continue
        start = time.monotonic()
        job(*args)
        print(f"{name}: generated in {time.monotonic() - start:.0f} s", flush=True)


if __name__ == "__main__":
    main()

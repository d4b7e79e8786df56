import dataclasses
import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
sys.path.insert(0, str(Path(__file__).resolve().parent))

import channel  # noqa: E402
import directed  # noqa: E402
from bitacc import foe, fsync, regs  # noqa: E402
from bitacc.cordic import angle  # noqa: E402
from bitacc.fixed import Config, lfsr_step  # noqa: E402
from test_bitacc_front import clean_stream  # noqa: E402

S_MAX = 512
QUARTER = {(1, 1): 0, (0, 1): 1, (0, 0): 2, (1, 0): 3}


# independent reference, complex arithmetic

def pilot_quarters(state):
    """Quarters [pol][n] of the head pilots (n = 0 to 3) and the far pilot (n = 4)."""
    bits = []
    for _ in range(20):
        state = lfsr_step(state)
        bits.append(state & 1)
    return [[QUARTER[(bits[4 * n + 2 * pol], bits[4 * n + 2 * pol + 1])] for n in range(5)] for pol in range(2)]


def strip(later, earlier, k_earlier, k_later):
    return later * earlier.conjugate() * 1j ** ((k_earlier - k_later) % 4)


def reference_sums(heads):
    """heads: list of (samples[pol][n] complex for n = 0 to 3 and far, quarters[pol][n]); far may be None."""
    coarse = 0j
    far_sum = 0j
    widest = 0
    for pol in range(2):
        classes = {"eq": 0j, "a": 0j, "b": 0j}
        counts = {"eq": 0, "a": 0, "b": 0}
        for samples, k, far in heads:
            for n in range(3):
                parity = (k[pol][n] % 2, k[pol][n + 1] % 2)
                name = "eq" if parity[0] == parity[1] else ("a" if parity == (0, 1) else "b")
                classes[name] += strip(samples[pol][n + 1], samples[pol][n], k[pol][n], k[pol][n + 1])
                counts[name] += 1
        na, nb = counts["a"], counts["b"]
        coarse += (na + nb + 1) * classes["eq"] + 2 * nb * classes["a"] + 2 * na * classes["b"]
        widest = max([widest] + [abs(part) for value in classes.values() for part in (value.real, value.imag)])
    for samples, k, far in heads:
        if far is not None:
            for pol in range(2):
                far_sum += strip(far[pol], samples[pol][0], k[pol][0], k[pol][4])
    return coarse, far_sum, widest


def reference_span(heads):
    """Balanced sum of the pilot 3 and pilot 0 products, with the parity classes of pilots 0 and 3."""
    span = 0j
    for pol in range(2):
        classes = {"eq": 0j, "a": 0j, "b": 0j}
        counts = {"eq": 0, "a": 0, "b": 0}
        for samples, k, _ in heads:
            parity = (k[pol][0] % 2, k[pol][3] % 2)
            name = "eq" if parity[0] == parity[1] else ("a" if parity == (0, 1) else "b")
            classes[name] += strip(samples[pol][3], samples[pol][0], k[pol][0], k[pol][3])
            counts[name] += 1
        ma, mb = counts["a"], counts["b"]
        span += (ma + mb + 1) * classes["eq"] + 2 * mb * classes["a"] + 2 * ma * classes["b"]
    return span


def signed(value):
    return value - 2**20 if value >= 2**19 else value


def reference_refine(reference, far_angle, p):
    difference = (far_angle - reference * p) % 2**20
    if difference >= 2**19:
        difference -= 2**20
    return reference + (difference + p // 2) // p


def clamp(value):
    return max(-40960, min(40960, value))


def as_complex(pair):
    return complex(int(pair[0]), int(pair[1]))


# worked window

def test_worked_window():
    # pol X pilots k = 0, 1, 1, 2 and far k = 3; pol Y k = 2, 2, 3, 0 and far k = 0
    k = np.array([[0, 2], [1, 2], [1, 3], [2, 0], [3, 0]])
    head = np.array([[[110, 90], [-95, 105], [-90, 110], [-105, -100]],
                     [[-100, -100], [-98, -102], [101, -99], [100, 100]]])
    window = foe.Window()
    window.add_head(head, k)
    window.add_far(head[:, 0], np.array([[99, -101], [97, 103]]), k)

    # X: u0 even-odd T3(-1000, 20100), u1 odd-odd T0(20100, -1000), u2 odd-even T3(-1550, 20550)
    # Y: u0 even-even T0(20000, 400), u1 even-odd T3(200, 20004), u2 odd-even T3(200, 20000)
    assert window.zeq.tolist() == [[20100, -1000], [20000, 400]]
    assert window.za.tolist() == [[20100, 1000], [20004, -200]]
    assert window.zb.tolist() == [[20550, 1550], [20000, -200]]
    assert window.na.tolist() == [1, 1] and window.nb.tolist() == [1, 1]

    # 3 Zeq + 2 Za + 2 Zb per polarization
    total = window.coarse_sum()
    assert [int(total[0]), int(total[1])] == [141600 + 140008, 2100 + 400]

    # far: X T1(1800, -20020), Y T2(-20000, -600)
    assert window.zp.tolist() == [20020 + 20000, 1800 + 600]

    # span: X pilots 0 and 3 even T2(-20550, -1550), Y even T2(-20000, 0), both in the same-parity class
    assert window.span[:, 0].tolist() == [[20550, 1550], [20000, 0]]
    assert window.span_count.tolist() == [[1, 0, 0], [1, 0, 0]]
    span = window.span_sum()
    assert [int(span[0]), int(span[1])] == [40550, 1550]
    expected, far_sum, _ = reference_sums([(
        [[as_complex(head[pol, n]) for n in range(4)] for pol in range(2)],
        [[int(k[n, pol]) for n in range(5)] for pol in range(2)],
        [99 - 101j, 97 + 103j])])
    assert complex(int(total[0]), int(total[1])) == expected
    assert complex(int(window.zp[0]), int(window.zp[1])) == far_sum
    assert window.heads == 1 and window.far == 1

    # refinement at P = 64: a far angle of 64 x 1000 selects 1000 from any reference within 8191 words
    assert foe.refine(1000 + 8191, 64 * 1000, 64) == 1000
    assert foe.refine(1000 - 8191, 64 * 1000, 64) == 1000
    assert foe.refine(1000 + 8193, 64 * 1000, 64) == 1000 + 16384


def test_window_sums_match_complex_arithmetic():
    rng = np.random.default_rng(17)
    for _ in range(200):
        heads = []
        window = foe.Window()
        for _ in range(int(rng.integers(1, 6))):
            head = rng.integers(-512, 512, size=(2, 4, 2))
            far = rng.integers(-512, 512, size=(2, 2))
            k = rng.integers(0, 4, size=(5, 2))
            window.add_head(head, k)
            window.add_far(head[:, 0], far, k)
            heads.append(([[as_complex(head[pol, n]) for n in range(4)] for pol in range(2)],
                          [[int(k[n, pol]) for n in range(5)] for pol in range(2)],
                          [as_complex(far[pol]) for pol in range(2)]))
        expected, far_sum, _ = reference_sums(heads)
        total = window.coarse_sum()
        assert complex(int(total[0]), int(total[1])) == expected
        assert complex(int(window.zp[0]), int(window.zp[1])) == far_sum
        span = window.span_sum()
        assert complex(int(span[0]), int(span[1])) == reference_span(heads)


# refinement and gates

@pytest.mark.parametrize("p", [32, 64, 128])
def test_refinement_holds_within_the_alias_limit(p):
    limit = 2**19 // p
    rng = np.random.default_rng(p)
    for true in list(rng.integers(-40960, 40961, 300)) + [-40960, 40960, 0]:
        true = int(true)
        far_angle = signed((true * p) % 2**20)
        for offset in (-limit + 1, -limit // 2, -1, 0, 1, limit // 3, limit - 1):
            assert foe.refine(true + offset, far_angle, p) == true
        # one alias away beyond the limit
        assert foe.refine(true + limit + 1, far_angle, p) == true + 2**20 // p
        assert foe.refine(true - limit - 1, far_angle, p) == true - 2**20 // p
        for reference in rng.integers(-60000, 60000, 20):
            reference = int(reference)
            assert foe.refine(reference, far_angle, p) == reference_refine(reference, far_angle, p)


def counted(heads, far):
    window = foe.Window()
    window.heads, window.far = heads, far
    return window


@pytest.mark.parametrize("p, qpsk, other, track", [(32, 13, 2, 1), (64, 52, 7, 4), (128, 205, 26, 16)])
def test_gates_open_at_the_stated_counts(p, qpsk, other, track):
    for fmt, smallest in ((0, qpsk), (1, other), (2, other)):
        assert foe.acquire_gate(counted(smallest, 1), fmt, p)
        assert not foe.acquire_gate(counted(smallest - 1, smallest - 1), fmt, p)
        assert not foe.acquire_gate(counted(4 * 128 - 1, 0), fmt, p)
    assert foe.track_gate(counted(track, 1), p) and not foe.track_gate(counted(track - 1, track - 1), p)
    assert not foe.track_gate(counted(4 * 128 - 1, 0), p)
    # the steady state of c holds about 2^(SHIFT+1) - 1 windows
    for shift in range(8):
        windows = (1 << (shift + 1)) - 1
        heads = -(-qpsk // windows)
        assert foe.steady_gate(counted(heads, 0), 0, p, shift)
        assert heads == 1 or not foe.steady_gate(counted(heads - 1, 0), 0, p, shift)


# channel runs

def channel_run(lanes, seed, superframes, p=64, fmt="16qam", **impairments):
    case = channel.Case(fmt=fmt, lanes=lanes, s=512, p=p, seed=seed, superframes=superframes, stream_offset=500,
                        data_seed=seed + 11, noise_seed=seed + 12, phase_seed=seed + 13, **impairments)
    received = directed.transmit(case, {})
    records = fsync.run(received.beats, regs.config_from_case(case, S_MAX), lanes, S_MAX)
    symbols = np.moveaxis(received.beats, 0, 1).reshape(2, -1, 2)
    return records, foe.run(records, symbols, lanes, S_MAX)


def previous_word(window):
    total = (window.zeq + window.za + window.zb).sum(axis=0)
    return foe.clamp(foe.signed_angle(total))


@pytest.mark.parametrize("lanes, seed", [(8, 32767), (8, 24826), (8, 31397), (8, 16582), (128, 32767)])
def test_coarse_word_is_exact_under_imbalance(lanes, seed):
    # noiseless, 0 Hz, gain and phase imbalance of both polarizations
    records, updates = channel_run(lanes, seed, 4, gain_imbalance=[0.10, -0.08], phase_imbalance_deg=[5, -3])
    assert [update["rule"] for update in updates][:3] == ["acquire", "acquire", "track"]
    assert all(update["coarse"] == 0 and update["span_angle"] == 0 for update in updates)
    # the sum of every product without the parity weights is off in the same windows
    assert max(abs(previous_word(update["window"])) for update in updates) > 100


def test_unbalanced_sum_fails_by_thousands_of_words():
    _, updates = channel_run(8, 24826, 3, gain_imbalance=[0.10, -0.08])
    assert previous_word(updates[0]["window"]) < -4000
    assert updates[0]["coarse"] == 0 and updates[0]["word"] == 0


def test_refined_word_removes_skew_error():
    # full transmitter impairments without noise; a tracked window refined around the true word
    errors_refined = []
    errors_coarse = []
    for seed in (32767, 31397, 16582, 24826):
        _, updates = channel_run(8, seed, 5, gain_imbalance=[0.10, -0.08], phase_imbalance_deg=[5, -3], skew=0.2)
        for update in updates[2:]:
            assert update["window"].far == update["window"].heads == 8
            errors_refined.append(foe.refine(0, update["far_angle"], 64))
            errors_coarse.append(update["coarse_angle"])
    assert max(abs(error) for error in errors_refined) <= 400
    assert max(abs(error) for error in errors_coarse) > 1000


def test_far_pilot_on_the_close_beat_is_left_out():
    # LANES = 8 with P = 128: the far pilot of the last head before the close point is the close beat itself
    _, updates = channel_run(8, 32767, 4, p=128, gain_imbalance=[0.10, -0.08])
    tracked = [update for update in updates if update["rule"] == "track"]
    assert tracked
    for update in tracked:
        assert update["window"].heads == 8 and update["window"].far == 7
        assert update["word"] == update["coarse"]


# acquisition window from the hit to the close point

def acquisition_reference(records, symbols, lanes, p, hit, close):
    """Word of an acquisition from every head between the hit and the close beat, by the chapter's rule."""
    heads = []
    locked = False
    for index in range(hit, close):
        record = records[index]
        locked = locked or (record["valid"] and record["sof"])
        if not (record["valid"] and record["sb_first"]):
            continue
        samples = [[as_complex(symbols[pol, record["start"] + n]) for n in range(4)] for pol in range(2)]
        target = record["beat"] + p // lanes
        far_index = next((later for later in range(index, close)
                          if records[later]["valid"] and records[later]["beat"] == target), None)
        far = None
        if locked and far_index is not None:
            far = [as_complex(symbols[pol, records[far_index]["start"] + p % lanes]) for pol in range(2)]
        heads.append((samples, pilot_quarters(record["sb_lfsr"]), far))
    coarse, far_sum, widest = reference_sums(heads)
    coarse_angle = signed(int(angle(int(coarse.real), int(coarse.imag), 20)))
    far_angle = signed(int(angle(int(far_sum.real), int(far_sum.imag), 20)))
    count = sum(far is not None for _, _, far in heads)
    if count > 0 and len(heads) * 640 >= p * p:
        word = clamp(reference_refine(coarse_angle, far_angle, p))
    else:
        word = clamp(coarse_angle)
    return word, len(heads), coarse, far_sum, widest


@pytest.mark.parametrize("p, hz", [(64, 2.6e9), (128, 2.6e9), (64, -2.6e9), (32, -2.6e9)])
def test_offset_beyond_the_capture_range_stays_limited(p, hz):
    # the coarse word is not limited, so the refined target keeps the true alias past 2 GHz
    records, updates = channel_run(8, 32767, 8, p=p, freq_offset_hz=hz)
    assert len(updates) >= 6
    for update in updates:
        assert update["word"] == (foe.LIMIT if hz > 0 else -foe.LIMIT)
        assert abs(update["coarse"] - hz / channel.BAUD * 2**20) < 3000
    assert any(update["refined"] for update in updates) == (p < 128)


def test_first_window_has_no_far_products():
    # LANES = 128: the heads before the first sof give no far product, so the first word is not refined
    _, updates = channel_run(128, 32767, 3, gain_imbalance=[0.10, -0.08])
    first, second = updates[0], updates[1]
    assert first["rule"] == second["rule"] == "acquire"
    assert first["window"].heads == 110 and first["window"].far == 0
    assert not first["refined"] and first["word"] == foe.clamp(first["coarse_angle"])
    assert second["window"].heads == 238 and second["window"].far == 116 and second["refined"]


@pytest.mark.parametrize("lanes, p, fmt", [(8, 64, "16qam"), (8, 32, "16qam"), (128, 64, "qpsk")])
def test_refined_word_bias_under_imbalance_is_bounded(lanes, p, fmt):
    # noiseless, 0 Hz, 10 % and -8 % gain: the far pairs are not balanced, so the bias is at most the
    # mixed-pair angle (0.2 rad) divided by P
    bound = 0.2 * 2**20 / (2 * np.pi) / p
    seeds = (32767, 31397, 16582) if lanes == 8 else (32767,)
    for seed in seeds:
        _, updates = channel_run(lanes, seed, 4, p=p, fmt=fmt, gain_imbalance=[0.10, -0.08])
        refined = [update for update in updates if update["refined"]]
        assert refined
        assert all(abs(update["word"]) <= bound for update in refined)
        assert all(update["coarse"] == 0 for update in updates)


def alias_errors(lanes, p, shift, seeds, superframes, s=512):
    """Tracked updates of QPSK at the acceptance SNR under the impairment set: the error of every refined target
    against the carrier frequency of its window, in units of the alias spacing."""
    spacing = 2**20 // p
    errors = []
    ready = []
    for seed in seeds:
        case = channel.Case(fmt="qpsk", lanes=lanes, s=s, p=p, seed=seed, superframes=superframes,
                            stream_offset=500, snr_db=10.4, gain_imbalance=[0.10, -0.08], phase_imbalance_deg=[5, -3],
                            skew=0.1, linewidth_hz=1e6, tone_hz=140e6, freq_offset_hz=1e9, data_seed=seed + 11,
                            noise_seed=seed + 12, phase_seed=seed + 13, model={"foe_shift": shift})
        received = directed.transmit(case, {})
        records = fsync.run(received.beats, regs.config_from_case(case, S_MAX), lanes, S_MAX)
        symbols = np.moveaxis(received.beats, 0, 1).reshape(2, -1, 2)
        updates = foe.run(records, symbols, lanes, S_MAX)
        true = 1e9 / channel.BAUD * 2**20
        ready.append([])
        for update in updates:
            if update["rule"] != "track":
                continue
            ready[-1].append(update["ready"])
            if update["refined"]:
                target = foe.refine(update["coarse"], update["far_angle"], p)
                errors.append(round((target - true) / spacing))
    return errors, ready


def test_tracking_refinement_waits_for_a_settled_coarse_word():
    # LANES = 8, P = 64, SHIFT = 4: the acquisition of 12 QPSK heads fails its gate, so the refinement starts
    # after 32 tracked updates, and no refined target is an alias
    errors, ready = alias_errors(8, 64, 4, (32767, 31397), 44)
    for run in ready:
        assert not any(run[:31]) and all(run[31:])
    assert len(errors) >= 20 and all(error == 0 for error in errors)


def test_tracking_refinement_is_off_with_an_unaveraged_coarse_word():
    # LANES = 128, P = 128, S = 256, SHIFT = 0: c is one window of 104 heads, below the QPSK gate of 205, after the
    # first tracked window, which also holds the heads of the acquisition
    errors, ready = alias_errors(128, 128, 0, (32767,), 6, s=256)
    assert len(ready[0]) >= 2 and not any(ready[0][1:]) and all(error == 0 for error in errors)


@pytest.mark.parametrize("k, refined", [(12, False), (13, True)])
def test_acquisition_gate_at_p128_needs_two_boundaries(k, refined):
    cfg = Config(fmt=1, s_half=0, p_sel=2, seed=0x1357, sync_k=k)
    rng = np.random.default_rng(5)
    beats = clean_stream(cfg, 8, 512, 8 * 7, 6, rng)
    records = fsync.run(beats, cfg, 8, S_MAX)
    updates = foe.run(records, np.moveaxis(beats, 0, 1).reshape(2, -1, 2), 8, S_MAX)
    acquisitions = [update for update in updates if update["rule"] == "acquire"]
    assert acquisitions[-1]["window"].heads == (28 if k == 13 else 20)
    assert acquisitions[-1]["refined"] == refined


# mixed word of the unrefined updates

def test_mixed_word_rounds_half_up():
    assert foe.mixed_word(1000, 3010) == 1003
    assert foe.mixed_word(-1001, -3000) == -1000
    assert foe.mixed_word(0, 2) == 1 and foe.mixed_word(0, -2) == 0
    assert foe.mixed_word(40960, 3 * 40960) == 40960


def test_unrefined_words_are_mixed():
    # LANES = 8, QPSK at P = 64: the first window has no far products and keeps A_c, the second fails the gate
    # and takes m, and tracking moves w toward m until the refinement starts
    _, updates = channel_run(8, 32767, 8, fmt="qpsk", snr_db=10.4, gain_imbalance=[0.05, -0.04],
                             phase_imbalance_deg=[5, -3], skew=0.1, freq_offset_hz=300e6)
    first, second = updates[0], updates[1]
    assert first["window"].far == 0 and first["word"] == foe.clamp(first["coarse_angle"])
    assert second["window"].far > 0 and not second["refined"]
    assert second["word"] == foe.clamp(foe.mixed_word(second["coarse_angle"], second["span_angle"]))
    assert second["coarse"] == second["mixed"]
    word = second["word"]
    for update in updates[2:]:
        assert update["rule"] == "track" and not update["refined"]
        step = int(foe.rnd(foe.wrap(update["mixed"] - word, 21), 4))
        assert update["word"] == foe.clamp(word + step)
        word = update["word"]


def test_acquisition_refines_around_the_mixed_word():
    # draw 1519 of the recovery stress, 16-QAM at P = 64: the window after the switch holds seven heads and its
    # coarse angle lies beyond the alias limit of 8192 words
    import recovery_stress
    _, verdict = recovery_stress.one(1519, 8)
    offset = recovery_stress.IMPAIRMENTS["freq_offset_hz"] / channel.BAUD * 2**20
    acquired = [update for update in verdict["foe_updates"] if update["rule"] == "acquire" and update["far"]]
    assert len(acquired) == 2
    assert abs(acquired[-1]["coarse_angle"] - offset) > 8192
    for update in acquired:
        assert update["refined"] and update["coarse"] == update["mixed"]
        assert update["word"] == foe.clamp(reference_refine(update["mixed"], update["far_angle"], 64))
        assert abs(update["word"] - offset) < 1000
    assert not verdict["wrong"]


def test_second_word_after_a_lock_has_less_noise_than_the_coarse_angle():
    # the channel of top_directed8/stress_lock_qpsk over 40 draws of its noise, data and phase
    import foe_acquire
    rows = [foe_acquire.one(("top_dir_stress_lock_qpsk", 8, index, {}, True, None)) for index in range(40)]
    assert not any(row["refined"] for row in rows)
    word = np.sqrt(np.mean([row["word"] ** 2 for row in rows]))
    coarse = np.sqrt(np.mean([row["coarse"] ** 2 for row in rows]))
    assert word < 0.8 * coarse


# agreement check

@pytest.mark.parametrize("p", [32, 64, 128])
def test_reference_in_the_inner_half_of_its_interval_passes_alone(p):
    carrier = 6144
    far = (carrier * p) % 2**20
    limit = 2**19 // p
    away, elsewhere = carrier + 4 * limit, carrier - 4 * limit
    assert reference_refine(carrier, far, p) == carrier
    for offset in (-limit // 2 + 1, -1, 0, 1, limit // 2):
        assert foe.vote(carrier + offset, away, elsewhere, True, far, p) == carrier
    # the outer half needs a second word, and with none the check fails
    for offset in (-limit // 2, limit // 2 + 1, limit):
        assert reference_refine(carrier + offset, far, p) == carrier
        assert foe.vote(carrier + offset, away, elsewhere, True, far, p) is None
        assert foe.vote(carrier + offset, carrier - 100, elsewhere, False, far, p) == carrier
        assert foe.vote(carrier + offset, away, carrier + 30, True, far, p) == carrier
        assert foe.vote(carrier + offset, away, away, True, far, p) == reference_refine(away, far, p)
    # just beyond the limit the reference refines to the next alias
    assert reference_refine(carrier - limit, far, p) == carrier - 2 * limit
    assert foe.vote(carrier - limit, carrier + 100, carrier - 100, True, far, p) == carrier
    assert foe.vote(carrier - limit, carrier + 100, carrier - 100, False, far, p) is None


def test_a_refined_current_word_decides_between_the_two_estimates():
    p, carrier = 64, -2000
    far = (carrier * p) % 2**20
    # m beyond the limit, A_c and a refined w inside: the word of A_c
    assert foe.vote(carrier + 9000, carrier + 300, carrier - 50, True, far, p) == carrier
    # an unrefined w does not vote
    assert foe.vote(carrier + 9000, carrier + 300, carrier - 50, False, far, p) is None
    # two words on the same alias pass it, which is the residual of the check
    assert foe.vote(carrier + 9000, carrier + 8300, carrier, False, far, p) == carrier + 16384
    # an aliased reference beyond one and a half limits lies in the inner half of the next interval
    assert foe.vote(carrier + 13000, carrier, carrier, True, far, p) == carrier + 16384


def alias_track_run(fail_far=None):
    case, _ = directed.load("top_dir_alias_track_16qam", 8)
    received = directed.transmit(case, {})
    cfg = regs.config_from_case(case, S_MAX)
    records = fsync.run(received.beats, cfg, 8, S_MAX)
    vote = foe.vote

    # the eof beat and the boundary prepare the same update, so the window is told by its far angle
    def forced(reference, other, word, word_refined, far_angle, p):
        return None if far_angle == fail_far else vote(reference, other, word, word_refined, far_angle, p)

    foe.vote = forced
    try:
        updates = foe.run(records, np.moveaxis(received.beats, 0, 1).reshape(2, -1, 2), 8, S_MAX)
    finally:
        foe.vote = vote
    return case, records, updates


def test_current_word_outvotes_an_aliased_coarse_angle():
    # top_directed8/alias_track: 16-QAM at SHIFT = 0, where every tracked window is refined around its own A_c
    case, _, updates = alias_track_run()
    true = case.freq_offset_hz / channel.BAUD * 2**20
    checked = [update for update in updates if update["checked"]]
    assert len(checked) >= 8 and not any(update["failed"] for update in checked)
    aliased = [update for update in checked
               if abs(reference_refine(update["coarse"], update["far_angle"], 64) - true) > 8192]
    assert aliased and all(update["rule"] == "track" and update["disagree"] for update in aliased)
    for update in aliased:
        assert update["word"] == foe.clamp(reference_refine(update["mixed"], update["far_angle"], 64))
    assert all(abs(update["word"] - true) < 1000 for update in checked)


def test_failed_check_erases_the_next_superframe_and_acquires_again():
    # the fourth checked update is forced to fail, a copy of the rule rather than a channel that fails it
    _, _, updates = alias_track_run()
    fourth = [update for update in updates if update["checked"]][3]
    _, records, updates = alias_track_run(fail_far=fourth["far_angle"])
    failed = next(update for update in updates if update["failed"])
    assert failed["index"] == fourth["index"]
    assert failed["failed"] and failed["rule"] == "track" and not failed["refined"]
    assert failed["word"] == foe.clamp(failed["mixed"])
    record = records[failed["index"]]
    assert record["sof"] and record["first_after_lock"]
    flagged = [index for index, item in enumerate(records) if item["valid"] and item["sof"] and item["first_after_lock"]]
    assert flagged == [flagged[0], failed["index"]]
    after = updates[updates.index(failed) + 1]
    # the failed window is kept, so the acquisition sums the heads of both superframes
    assert after["rule"] == "acquire" and after["checked"]
    assert after["window"].heads > 2 * failed["window"].heads
    assert failed["second"] == foe.clamp(reference_refine(failed["mixed"], failed["far_angle"], 64))
    assert updates[updates.index(failed) + 2]["rule"] == "track"


def test_hit_clears_the_second_word():
    # after every switch of lds_fsync the acquisition is checked without the word of the old lock
    case, events = directed.load("foe_switch_16qam", 8)
    received = directed.transmit(case, events)
    records = fsync.run(received.beats, regs.config_from_case(case, S_MAX), 8, S_MAX)
    vote = foe.vote
    calls = []

    def recorded(reference, other, word, word_refined, far_angle, p):
        calls.append(word_refined)
        return vote(reference, other, word, word_refined, far_angle, p)

    foe.vote = recorded
    try:
        updates = foe.run(records, np.moveaxis(received.beats, 0, 1).reshape(2, -1, 2), 8, S_MAX)
    finally:
        foe.vote = vote
    hits = sum(1 for record in records if record["valid"] and record["hit"])
    acquisitions = [update for update in updates if update["rule"] == "acquire" and update["checked"]]
    assert hits >= 3 and len(acquisitions) >= 2
    assert calls and not any(calls)


@pytest.mark.parametrize("p", [32, 64, 128])
def test_tracked_word_of_the_old_lock_votes_for_m_alone(p):
    carrier = -3000
    far = (carrier * p) % 2**20
    limit = 2**19 // p
    outer = carrier + 3 * limit // 4
    assert foe.vote(outer, carrier + 5 * limit // 4, 0, False, far, p) is None
    # an unmoved carrier: the old word confirms m from anywhere in the inner half
    for tracked in (carrier, carrier - limit // 2 + 1, carrier + limit // 2):
        assert foe.relock_vote(outer, tracked, far, p) == carrier
    # a move by a whole alias leaves the old word inner on the wrong alias, where it confirms only an aliased m
    assert foe.relock_vote(outer, carrier - 2 * limit, far, p) is None
    assert foe.relock_vote(outer - 2 * limit, carrier - 2 * limit, far, p) == carrier - 2 * limit
    # a move by half an alias leaves it in the outer half, where it does not vote
    for tracked in (carrier + limit // 2 + 1, carrier - limit // 2, carrier + limit - 1):
        assert foe.relock_vote(outer, tracked, far, p) is None


def agree_run(seed=10985, relock=True):
    import recovery_stress
    relock_vote = foe.relock_vote
    if not relock:
        foe.relock_vote = lambda *arguments: None
    try:
        return recovery_stress.one(seed, 8)[1]
    finally:
        foe.relock_vote = relock_vote


def test_relock_with_the_same_seed_is_checked_against_the_old_tracked_word():
    # draw 10985, top_directed8/stress_agree_16qam: after a deletion the eleven-head m lies 4,850 words above the
    # offset in the outer half of its interval, A_c refines to the next alias and no other second word exists
    verdict = agree_run()
    assert not verdict["late"] and not verdict["wrong"]
    true = recovery_stress_offset()
    updates = [update for update in verdict["foe_updates"] if update["checked"]]
    assert not any(update["failed"] for update in updates)
    relocked = [update for update in updates if update["disagree"] and update["rule"] == "acquire"]
    assert len(relocked) == 1 and abs(relocked[0]["mixed"] - true) > 4096
    assert abs(relocked[0]["word"] - true) < 512
    # without the vote the same update fails and data comes one superframe late
    verdict = agree_run(relock=False)
    assert [update["failed"] for update in verdict["foe_updates"]].count(True) == 1
    assert verdict["late"]


def test_relock_vote_needs_the_same_seed_and_an_unmoved_carrier():
    _, result = stress_run(10985)
    updates = result.foe_updates
    hits = [index for index, record in enumerate(result.records) if record["valid"] and record["hit"]]
    before = [update for update in updates if update["index"] < hits[1]][-1]
    relocked = next(update for update in updates if update["index"] > hits[1] and update["checked"])
    assert before["rule"] == "track" and before["refined"] and relocked["disagree"]
    frame_cfg = result.records[relocked["index"] - 1]["cfg"]
    arguments = dict(acquire=True, tracked=True, coarse=0, ready=False, age=0, word=0, word_refined=False,
                     tracked_cfg=frame_cfg)
    window = relocked["window"]
    assert foe.prepare(window, **arguments)["failed"]
    passed = foe.prepare(window, relock=(before["word"], frame_cfg.seed), **arguments)
    assert not passed["failed"] and passed["word"] == relocked["word"]
    assert foe.prepare(window, relock=(before["word"], frame_cfg.seed ^ 1), **arguments)["failed"]
    # the same word after a move of a whole alias, one of them onto the alias of A_c, or into the outer half
    for move in (16384, -16384, 6000, -6000):
        assert foe.prepare(window, relock=(before["word"] - move, frame_cfg.seed), **arguments)["failed"]


def test_check_right_after_a_failure_takes_m():
    # top_directed8/alias_retry: the fourth checked update is forced to fail and every vote of the fifth is refused
    case, events = directed.load("top_dir_alias_retry_16qam", 8)
    received = directed.transmit(case, events)
    records = fsync.run(received.beats, regs.config_from_case(case, S_MAX), 8, S_MAX)
    vote, relock_vote = foe.vote, foe.relock_vote
    foe.vote, foe.relock_vote = directed.forced_checks(events["foe_fail_window"], events["foe_refuse_window"])
    try:
        updates = foe.run(records, np.moveaxis(received.beats, 0, 1).reshape(2, -1, 2), 8, S_MAX)
    finally:
        foe.vote, foe.relock_vote = vote, relock_vote
    checked = [update for update in updates if update["checked"]]
    failed, retried = checked[3], checked[4]
    assert failed["failed"] and not retried["failed"] and retried["retried"]
    assert retried["rule"] == "acquire" and retried["window"].heads > 2 * failed["window"].heads
    assert retried["word"] == foe.clamp(reference_refine(retried["mixed"], retried["far_angle"], 64))
    assert [update["failed"] for update in updates].count(True) == 1
    flagged = [record for record in records if record["valid"] and record["sof"] and record["first_after_lock"]]
    assert len(flagged) == 2


# tracked word kept after a relock

def stress_run(seed):
    """The bit-accurate top of one draw of the recovery stress at LANES = 8, with its commits."""
    import recovery_stress
    from bitacc import top
    run = recovery_stress.draw(seed, 8)
    cfg, sent, commits = recovery_stress.plan_configs(run)
    beats, _, _, _, commit_beats = recovery_stress.transmit(run, sent)
    timed = [(beat + 2 * len(regs.config_writes(new)), new) for beat, (_, new) in zip(commit_beats, commits)]
    return run, top.run(beats, np.ones(beats.shape[0], bool), cfg, 8, S_MAX, timed)


def insert_run():
    # draw 10501 of the recovery stress, the channel and events of top_directed8/stress_insert_qpsk
    run, result = stress_run(10501)
    return run, result.records, result.foe_updates


def test_switch_in_qpsk_keeps_the_tracked_word():
    # top_directed8/stress_insert_qpsk: after the switch at P = 128 the seven-head m lies about 9,400 words below
    # the carrier, and the acquisition keeps the tracked word, which the far angle of the window still confirms
    run, records, updates = insert_run()
    hits = [index for index, record in enumerate(records) if record["valid"] and record["hit"]]
    assert len(hits) == 2
    after = [update for update in updates if update["index"] > hits[1]]
    kept = after[0]
    before = [update for update in updates if update["index"] < hits[1]][-1]
    assert kept["rule"] == "acquire" and kept["kept"] and not kept["refined"] and kept["window"].far
    assert before["rule"] == "track" and not before["failed"]
    assert kept["word"] == kept["coarse"] == kept["target"] == before["word"]
    assert abs(kept["mixed"] - before["word"]) > 8192
    true = recovery_stress_offset()
    assert abs(kept["word"] - true) < 2048 and abs(kept["mixed"] - true) > 8192
    assert not any(update["kept"] for update in updates if update["index"] < hits[1])


def test_no_tracked_word_is_kept_at_shift_zero():
    # draw 10501 with SHIFT = 0, where the tracked word is the word of one window
    import recovery_stress
    from bitacc import top
    run = recovery_stress.draw(10501, 8)
    cfg, sent, commits = recovery_stress.plan_configs(run)
    cfg = dataclasses.replace(cfg, foe_shift=0)
    commits = [(old, dataclasses.replace(new, foe_shift=0)) for old, new in commits]
    beats, _, _, _, commit_beats = recovery_stress.transmit(run, sent)
    timed = [(beat + 2 * len(regs.config_writes(new)), new) for beat, (_, new) in zip(commit_beats, commits)]
    result = top.run(beats, np.ones(beats.shape[0], bool), cfg, 8, S_MAX, timed)
    updates = result.foe_updates
    tracked = [update for update in updates if update["rule"] == "track" and not update["failed"]]
    acquired = [update for update in updates if update["rule"] == "acquire" and update["window"].far]
    assert len(tracked) >= 4 and len(acquired) >= 2
    assert not any(update["kept"] for update in updates)


def recovery_stress_offset():
    import recovery_stress
    return recovery_stress.IMPAIRMENTS["freq_offset_hz"] / channel.BAUD * 2**20


def test_keep_needs_the_same_seed_qpsk_and_an_unrefined_window():
    _, records, updates = insert_run()
    kept = next(update for update in updates if update["kept"])
    cfg = records[kept["index"] - 1]["cfg"]
    word = kept["word"]
    arguments = dict(acquire=True, tracked=True, coarse=0, ready=False, age=0, word=word, word_refined=False)
    assert foe.prepare(kept["window"], tracked_cfg=cfg, last_track=cfg.seed, **arguments)["kept"]
    for other in (None, cfg.seed ^ 1):
        result = foe.prepare(kept["window"], tracked_cfg=cfg, last_track=other, **arguments)
        assert not result["kept"] and result["word"] == foe.clamp(result["mixed"])
    for fmt in (1, 2):
        result = foe.prepare(kept["window"], tracked_cfg=dataclasses.replace(cfg, fmt=fmt),
                             last_track=cfg.seed, **arguments)
        assert not result["kept"]


def test_keep_bound():
    assert foe.KEEP_BOUND == 24576
    for word in (-40960, 6000, 40960):
        bound = foe.KEEP_BOUND
        assert foe.keeps(word, word + bound - 1) and foe.keeps(word, word - bound + 1)
        assert not foe.keeps(word, word + bound) and not foe.keeps(word, word - bound)


def insert_run_with_gap(at, length):
    """insert_run with a gap of tvalid of the given length before input beat at."""
    import recovery_stress
    from bitacc import top
    run = recovery_stress.draw(10501, 8)
    cfg, sent, commits = recovery_stress.plan_configs(run)
    beats, _, _, _, commit_beats = recovery_stress.transmit(run, sent)
    timed = [(beat + 2 * len(regs.config_writes(new)), new) for beat, (_, new) in zip(commit_beats, commits)]
    valid = np.concatenate([np.ones(at, bool), np.zeros(length, bool), np.ones(beats.shape[0] - at, bool)])
    return top.run(beats, valid, cfg, 8, S_MAX, timed).foe_updates


def test_long_gap_clears_the_kept_word():
    # draw 10501 keeps the tracked word at the acquisition after its switch, the last tracked update before the
    # switch is applied at input beat 2617, and the hit comes at beat 2856
    kept = [update["kept"] for update in insert_run_with_gap(2700, S_MAX - 1)]
    assert sum(kept) == 1
    assert not any(update["kept"] for update in insert_run_with_gap(2700, S_MAX))


def test_tracked_superframe_with_a_missed_head_leaves_k():
    # the superframe of the last tracked update of draw 10501 before its switch holds missed heads after the
    # insertion, so that update leaves K as the update before it set it, and a gap inside that superframe leaves
    # K clear, while the same gap one superframe earlier is followed by a tracked update that sets K again
    run, records, updates = insert_run()
    last = [update for update in updates if update["rule"] == "track" and update["index"] < 2857][-1]
    start = last["index"] - 256
    assert any(record["valid"] and record["sb_miss"] for record in records[start:last["index"]])
    assert not any(record["valid"] and record["sb_miss"] for record in records[start - 256:start])
    assert any(update["kept"] for update in updates)
    assert any(update["kept"] for update in insert_run_with_gap(start - 100, S_MAX))
    assert not any(update["kept"] for update in insert_run_with_gap(start + 100, S_MAX))


def test_first_tracked_window_after_a_relock_holds_the_acquisition_heads():
    # top_directed8/insert_move_qpsk: the carrier moves by 1 GHz at the insertion, the kept word and m of the seven
    # heads after the switch are both beyond the pull-in of the lanes, and the lost lanes of the second superframe
    # after the lock restart from the target of the next window, which also holds the acquisition heads
    report = directed.recovery_report("top_dir_insert_move_qpsk", 8)
    assert report["data_after"] < report["limit"] and not report["wrong"]
    case, events = directed.load("top_dir_insert_move_qpsk", 8)
    received = directed.transmit(case, events)
    cfg = regs.config_from_case(case, S_MAX)
    records = fsync.run(received.beats, cfg, 8, S_MAX)
    updates = foe.run(records, np.moveaxis(received.beats, 0, 1).reshape(2, -1, 2), 8, S_MAX)
    acquired = [number for number, update in enumerate(updates) if update["rule"] == "acquire"]
    following = updates[acquired[-1] + 1]
    assert following["rule"] == "track"
    assert following["window"].heads == updates[acquired[-1]]["window"].heads + 8


def test_late_qpsk_relocks_of_the_recovery_stress_are_on_time():
    # draws 10501 (insertion, P = 128), 1021 (deletion, P = 64) and 1079 (framing jump, P = 128, S = 512) came one
    # superframe late with the word of m
    import recovery_stress
    for seed in (10501, 1021, 1079):
        _, verdict = recovery_stress.one(seed, 8)
        assert not verdict["late"] and not verdict["wrong"]
        assert any(update["kept"] for update in verdict["foe_updates"])


# unrefined relock in 16-QAM and 64-QAM at P = 128

def test_unrefined_64qam_relock_comes_late_without_wrong_output():
    # draw 10373, the channel of top_directed8/stress_jump_64qam: after the switch at P = 128 the seven-head m is
    # not refined and carries the skew error of its pilot pattern, beyond the pull-in of the 64-QAM lanes, so the
    # lanes are erased until data enters 990 beats after the jump against 768 (known issue)
    import recovery_stress
    _, verdict = recovery_stress.one(10373, 8)
    assert not verdict["wrong"] and not verdict["moved"]
    jump = next(item for item in verdict["recoveries"] if item["kind"] == "jump")
    assert jump["limit"] == 768 and 768 <= jump["data_after"] < 1024
    last = [update for update in verdict["foe_updates"] if update["rule"] == "acquire"][-1]
    assert last["heads"] == 7 and last["far"] and not last["refined"] and not last["checked"]
    assert last["word"] == last["mixed"] and abs(last["mixed"] - recovery_stress_offset()) > 1500


@pytest.mark.parametrize("seed, move", [(98, 0), (108, -3000)])
def test_aliased_64qam_relock_at_02t_leaves_no_wrong_segment(monkeypatch, seed, move):
    # framing jumps 98 and 108 of relock_rate.py at a skew of 0.2T (top_directed8/jump_reach_64qam and
    # jump_move_64qam): m lies beyond the alias limit of 4,096 words, and every superframe after the jump is erased
    import recovery_stress
    import relock_rate
    monkeypatch.setitem(recovery_stress.IMPAIRMENTS, "skew", 0.2)
    row = relock_rate.measure(relock_rate.jump_draw(seed, "64qam", 256, 128, move=move))
    assert row["beyond"] and row["acquired"][-1]["far"]
    assert row["wrong"] == 0 and row["moved"] == 0


def test_step_bound_drops_a_tracking_window_far_from_c():
    records, updates = channel_run(8, 32767, 6, snr_db=17.2)
    tracked = next(update for update in updates if update["rule"] == "track")
    cfg = records[tracked["index"] - 1]["cfg"]
    coarse_angle = tracked["coarse_angle"]
    bound = foe.STEP_BOUND
    assert bound == 32768
    arguments = dict(tracked=True, tracked_cfg=cfg, ready=True, age=40, word=6000, word_refined=True)
    for coarse in (coarse_angle - bound, coarse_angle + bound):
        assert foe.prepare(tracked["window"], acquire=False, coarse=coarse, **arguments) is None
        # an acquisition sets c afresh and is never dropped
        assert foe.prepare(tracked["window"], acquire=True, coarse=coarse, **arguments)["rule"] == "acquire"
    for coarse in (coarse_angle - bound + 1, coarse_angle + bound - 1):
        result = foe.prepare(tracked["window"], acquire=False, coarse=coarse, **arguments)
        assert result["rule"] == "track"
        assert result["coarse"] == coarse + int(foe.rnd(coarse_angle - coarse, cfg.foe_shift))


@pytest.mark.parametrize("bounded", [True, False])
def test_foreign_window_in_lock_leaves_c_inside_the_alias_limit(monkeypatch, bounded):
    # draw 11405 of the recovery stress, top_directed8/stress_track_64qam: 64-QAM at P = 64 with SEED 633 sent for
    # one superframe while the framing stays locked
    import recovery_stress
    if not bounded:
        monkeypatch.setattr(foe, "STEP_BOUND", 1 << 21)

        # the erasure of shifted lanes catches most of these lanes as well, so it is left out to show the fault
        from bitacc import xpose_out
        readout = xpose_out.readout

        def without_foreign(*args, **kwargs):
            kwargs.pop("foreign", None)
            return readout(*args, **kwargs)

        monkeypatch.setattr(xpose_out, "readout", without_foreign)

        # so do the loose 64-QAM pilots, the 64-QAM end bound and the drift rule, and with the pair test of the head
        # phase the lanes no longer reach the wrong segments, so every head is summed over its four pilots
        from bitacc import pll, slip
        monkeypatch.setattr(slip, "tight", False)
        monkeypatch.setattr(slip, "drift_rule", False)
        monkeypatch.setattr(pll, "head_start", lambda x, y, freq: 0)
    _, verdict = recovery_stress.one(11405, 8)
    offset = recovery_stress_offset()
    tracked = [update for update in verdict["foe_updates"] if update["rule"] == "track"]
    far = [update for update in tracked if abs(update["coarse"] - offset) >= 8192]
    if bounded:
        assert len(tracked) == 13 and not far and not verdict["wrong"]
        assert max(abs(word - offset) for word in verdict["foe_words"][1:]) < 1000
    else:
        assert len(tracked) == 14 and far and abs(far[0]["coarse"] - offset) > 16384
        assert verdict["wrong"]


def directed_copies(name, monkeypatch):
    """Records, updates and the copy of every close beat of a directed case at LANES = 8."""
    case, events = directed.load(name, 8)
    received = directed.transmit(case, events)
    records = fsync.run(received.beats, regs.config_from_case(case, S_MAX), 8, S_MAX)
    copies = []
    copy = foe.Window.copy

    def kept(window):
        copies.append(copy(window))
        return copies[-1]

    monkeypatch.setattr(foe.Window, "copy", kept)
    updates = foe.run(records, np.moveaxis(received.beats, 0, 1).reshape(2, -1, 2), 8, S_MAX)
    closes = [index for index, record in enumerate(records)
              if record["valid"] and record["beat"] in (S_MAX // 2 - 48, S_MAX - 48)]
    assert len(closes) == len(copies)
    return case, records, updates, dict(zip(closes, copies))


def test_second_copy_beyond_the_step_bound_drops_the_window(monkeypatch):
    # top_directed8/foe_bound_second: the heads of superframe 3 carry 20,000 words more than the carrier up to the
    # first close beat and 387,000 words more after it, at S = S_MAX and SHIFT = 0
    case, records, updates, copies = directed_copies("top_dir_foe_bound_second_qpsk", monkeypatch)
    start = case.stream_offset + 3 * case.s * 8
    first, second = [index for index in copies if start <= records[index]["start"] < start + case.s * 8]
    boundary = next(index for index, record in enumerate(records)
                    if record["valid"] and record["sof"] and record["start"] == start + case.s * 8)
    before = [update for update in updates if update["index"] < boundary][-1]
    assert before["rule"] == "track"
    angles = [foe.signed_angle(copies[index].coarse_sum()) for index in (first, second)]
    assert abs(angles[0] - before["coarse"] - 20000) < 1000
    assert abs(angles[0] - before["coarse"]) < foe.STEP_BOUND <= abs(foe.wrap(angles[1] - before["coarse"], 21))
    # the later copy decides, so no rule applies and the word stays
    assert all(update["index"] != boundary for update in updates)
    after = next(update for update in updates if update["index"] > boundary)
    assert after["rule"] == "track" and records[after["index"]]["start"] == start + 2 * case.s * 8
    assert records[boundary]["freq"] == before["word"]


@pytest.mark.parametrize("name, lag, span", [("top_dir_foe_hit_stale_qpsk", 2, 57),
                                             ("top_dir_foe_hit_busy_qpsk", 11, 34)])
def test_hit_after_a_close_beat_discards_its_update(monkeypatch, name, lag, span):
    # top_directed8/foe_hit_stale and foe_hit_busy: a deletion makes lds_fsync switch lag cycles after a close beat of
    # the old framing whose copy holds heads, and the first boundary of the new framing comes span cycles after it
    _, records, updates, copies = directed_copies(name, monkeypatch)
    valid = [index for index, record in enumerate(records) if record["valid"]]
    hit = [index for index in valid if records[index]["hit"]][1]
    position = valid.index(hit)
    close = max(index for index in copies if index < hit)
    boundary = next(index for index in valid[position:] if records[index]["beat"] == 0)
    assert copies[close].heads > 0
    assert hit - close == lag and boundary - close == span
    # a close beat of the new framing before its first head leaves a copy without heads
    assert all(copies[index].heads == 0 for index in copies if hit < index < boundary)
    assert all(update["index"] != boundary for update in updates)
    after = next(update for update in updates if update["index"] > boundary)
    assert after["rule"] == "acquire"


def test_step_test_bound_is_exact():
    # every pilot k = 0, so the stripped products are the raw ones; pilots 1 to 3 of a polarization are alike, so
    # u_0 carries the step and u_1, u_2 are real
    k = np.zeros((5, 2), dtype=np.int64)

    def head(x, y):
        return np.array([[[100, 0]] + [list(x)] * 3, [[100, 0]] + [list(y)] * 3])

    # u_0 of X on atan(2), (10000, 20000), and just beyond it
    assert not foe.stepped(head((100, 200), (100, 201)), k)
    assert foe.stepped(head((100, 201), (100, -201)), k)
    # a half step, and a step in one polarization only
    assert foe.stepped(head((-100, 0), (-100, 0)), k)
    assert not foe.stepped(head((100, 201), (100, 0)), k)
    # u_0 and u_1 of X apart, as data in place of the pilots leave them
    garbage = head((100, 201), (100, 201))
    garbage[0, 2] = [100, 0]
    garbage[0, 3] = [100, 0]
    assert not foe.stepped(garbage, k)
    assert not foe.stepped(np.zeros((2, 4, 2), dtype=np.int64), k)


@pytest.mark.parametrize("words", [-40960, 0, 40960])
def test_step_test_sees_every_quarter_and_half_step_inside_the_range(words):
    k = np.array(pilot_quarters(0x5A5A)).T
    values = np.exp(1j * np.pi / 4) * 1j ** k
    turn = np.exp(2j * np.pi * words / 2**20 * np.arange(5))[:, None]
    for pilot in (None, 1, 2, 3):
        for step in (np.pi / 2, -np.pi / 2, np.pi):
            phase = np.ones((5, 1)) if pilot is None else np.where(np.arange(5)[:, None] >= pilot,
                                                                    np.exp(1j * step), 1)
            samples = 360 * values * turn * phase
            head = np.rint(np.stack([samples[:4].T.real, samples[:4].T.imag], axis=-1)).astype(np.int64)
            assert foe.stepped(head, k) == (pilot is not None)


def step_case_updates(stepped=True, steps=None):
    """Updates of lds_foe on the channel of top_directed8/head_step_imp64, with the head test on or off and the phase
    steps replaced where given."""
    case, events = directed.load("top_dir_head_step_imp_64qam", 8)
    if steps is not None:
        case = dataclasses.replace(case, phase_steps=steps)
    received = directed.transmit(case, events)
    records = fsync.run(received.beats, regs.config_from_case(case, S_MAX), 8, S_MAX)
    test = foe.stepped
    if not stepped:
        foe.stepped = lambda head, k: False
    try:
        return foe.run(records, np.moveaxis(received.beats, 0, 1).reshape(2, -1, 2), 8, S_MAX)
    finally:
        foe.stepped = test


def test_head_with_a_step_is_left_out_of_the_tracking_window():
    # a -pi/2 step at head pilot 2 of sub-block 6 of the fifth superframe, 64-QAM at -1.5 GHz, P = 128
    clean = step_case_updates(steps=[])[-1]
    kept = step_case_updates(stepped=False)[-1]
    mended = step_case_updates()[-1]
    assert clean["rule"] == kept["rule"] == mended["rule"] == "track"
    assert clean["window"].heads == kept["window"].heads == 7 and mended["window"].heads == 6
    assert abs(kept["target"] - clean["target"]) > 8000
    assert abs(mended["target"] - clean["target"]) < 1000

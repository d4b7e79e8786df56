import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from bitacc import bps, demap, fixed, pll, slip, xpose_in, xpose_out  # noqa: E402


def test_detector_table_matches_the_chapter():
    table = {1: (326, 65, 25, 13), 3: (196, 109, 58, 34), 5: (125, 96, 65, 44), 7: (91, 79, 62, 47)}
    for a, row in table.items():
        for b, value in zip((1, 3, 5, 7), row):
            assert pll.detector_table(a, b) == value
            assert pll.detector_table(-a, b) == -value
            assert pll.detector_table(a, -b) == value


def test_pll_locks_on_a_rotated_constellation():
    rng = np.random.default_rng(5)
    lanes, s = 8, 256
    cfg = fixed.Config(fmt=1)
    level = 2 * rng.integers(0, 4, size=(2, lanes, s, 2)) - 3
    turn = 2 * np.pi * 0.01
    symbols = (level[..., 0] + 1j * level[..., 1]) * np.exp(1j * turn) * 32
    r = np.stack([np.round(symbols.real), np.round(symbols.imag)], axis=-1).astype(np.int64)
    lanes_model = pll.Lanes(lanes)
    head = np.full((2, lanes), round(0.01 * 2**20))
    p, q = lanes_model.run(r, head, cfg, s, True, 0)
    assert np.abs(p[:, :, 64:] - level[:, :, 64:] * 32).max() <= 2


def head_samples(sb_lfsr, phases, amplitude=224):
    """Raw head pilots of both polarizations, pilot i turned by phases[i] turns."""
    bits = fixed.lfsr_run(sb_lfsr, 16)[0].reshape(4, 4)
    head = np.zeros((2, 4, 2), dtype=np.int64)
    for pol in range(2):
        pilot = (2 * bits[:, 2 * pol] - 1) + 1j * (2 * bits[:, 2 * pol + 1] - 1)
        sample = pilot * amplitude * np.exp(2j * np.pi * np.asarray(phases))
        head[pol, :, 0] = np.round(sample.real)
        head[pol, :, 1] = np.round(sample.imag)
    return head


@pytest.mark.parametrize("first", [0, 1, 2, 3])
@pytest.mark.parametrize("turn", [0.25, -0.25, 0.5])
@pytest.mark.parametrize("freq", [0, 40000, -40000])
def test_head_phase_starts_after_a_step_in_the_head(first, turn, freq):
    # a carrier that advances by freq per symbol, which the head phase takes out at the mean position of its pilots
    base = 0.07
    phases = [base + i * freq / 2**20 + (turn if i >= first else 0.0) for i in range(4)]
    head = head_samples(0x2A5B, phases)
    expected = round((base + turn) * 2**20) % 2**20
    for h in pll.head_phase(head, 0x2A5B, 0, freq):
        error = (int(h) - expected + 2**19) % 2**20 - 2**19
        assert abs(error) < 2**20 // 360


@pytest.mark.parametrize("freq, turn", [(40960, -0.25), (-40960, 0.25), (-30720, 0.25), (30720, -0.25)])
def test_head_phase_finds_a_quarter_turn_against_the_carrier_advance(freq, turn):
    # 2 and 1.5 GHz, with pilot 2 leaning 5 degrees back towards pilot 1 as noise might, so that the raw pair lies
    # within atan(4) and only the turn by the frequency word finds the step
    lean = -np.sign(turn) * 5 / 360
    phases = [0.07 + i * freq / 2**20 + (turn if i >= 2 else 0.0) + (lean if i == 2 else 0.0) for i in range(4)]
    head = head_samples(0x2A5B, phases)
    expected = round((0.07 + turn + lean / 2) * 2**20) % 2**20
    for h in pll.head_phase(head, 0x2A5B, 0, freq):
        error = (int(h) - expected + 2**19) % 2**20 - 2**19
        assert abs(error) < 2**20 // 360


def test_head_phase_keeps_every_pilot_within_atan_4():
    # pilot 3 lies 70 degrees from pilot 2, inside the bound, so all four pilots are summed
    phases = [0.0, 0.0, 0.0, 70 / 360]
    head = head_samples(0x1357, phases)
    expected = np.angle(3 + np.exp(2j * np.pi * 70 / 360)) / (2 * np.pi) * 2**20
    for h in pll.head_phase(head, 0x1357, 0, 0):
        assert abs((int(h) - round(expected) + 2**19) % 2**20 - 2**19) < 2**20 // 360
    x = [1, 1, 1, 1]
    y = [0, 0, 0, 4]
    assert pll.head_agrees(x, y, 0) == [True, True, False]
    assert pll.head_start(x, y, 0) == 3


def test_bps_picks_the_right_phase():
    cfg = fixed.Config(fmt=1, bps_m=32)
    rng = np.random.default_rng(3)
    level = (2 * rng.integers(0, 4, size=(2, 8, 256, 2)) - 3) * 32
    angle = 20 * np.pi / 256
    c, s_ = np.cos(angle), np.sin(angle)
    y = np.stack([level[..., 0] * c - level[..., 1] * s_, level[..., 0] * s_ + level[..., 1] * c], axis=-1)
    p = np.round(y).astype(np.int64)
    q = np.stack([-p[..., 1], p[..., 0]], axis=-1)
    out_p, out_q, best, unwrap = bps.run(p, q, cfg)
    assert np.all(bps.test_phases(0, 0)[best] == -22)
    assert np.abs(out_p - level).max() <= 4
    assert not unwrap.any()


def test_bps_misfit_rises_beyond_the_outermost_test_phase():
    cfg = fixed.Config(fmt=2, bps_m=48, bps_narrow=1)
    rng = np.random.default_rng(5)
    level = (2 * rng.integers(0, 8, size=(2, 2, 256, 2)) - 7) * 16
    # lane 0 lies inside the test phases of NARROW (+/-pi/8), lane 1 beyond them
    angle = np.array([10, 40])[None, :, None] * np.pi / 256
    c, s_ = np.cos(angle), np.sin(angle)
    y = np.stack([level[..., 0] * c - level[..., 1] * s_, level[..., 0] * s_ + level[..., 1] * c], axis=-1)
    p = np.round(y).astype(np.int64)
    q = np.stack([-p[..., 1], p[..., 0]], axis=-1)
    _, _, best, _, fit = bps.run(p, q, cfg, with_fit=True)
    sums = bps.window_sums(bps.distances(p, q, bps.test_phases(0, 1), 2, narrow=1), 48)
    assert (fit == np.minimum(127, sums.min(axis=0) >> 3)).all()
    assert (fit == np.minimum(127, np.take_along_axis(sums, best[None], 0)[0] >> 3)).all()
    assert fit[:, 0].max() <= 7 and fit[:, 1, 24:-24].min() >= 32


def test_llr_of_16qam_points():
    # 16-QAM, component z = 32 (level +1): bit 0 is 1 for +1 and +3, bit 1 is 1 for -1 and +1
    d = demap.metrics(np.array([32, 96, -96, 0]), 5, 2)
    assert d.tolist() == [[-4096, -4096], [-16384, 4096], [16384, 4096], [0, -8192]]
    # default noise 64 LSB^2 per component gives D / 128
    assert demap.scale(0x400, 64) == (4096, 19)
    assert int(fixed.rnd(-4096 * 4096, 19)) == -32
    assert demap.scale(8, 0) == (0, 15)


def test_noise_estimate_leaves_out_a_pilot_in_another_quadrant():
    lanes, s = 8, 256
    cfg = fixed.Config(fmt=2, s_half=1, p_sel=2)
    pilot = np.tile(fixed.pilot_positions(s, cfg.p), lanes)
    bits = demap.superframe_pilot_bits(cfg.seed, pilot)
    value = np.zeros((2, lanes * s, 2), dtype=np.int64)
    level = cfg.outer << cfg.g
    value[:, pilot] = (2 * bits.reshape(-1, 2, 2).transpose(1, 0, 2) - 1) * level + 3
    erase = np.zeros((2, lanes * s), dtype=bool)
    clean = demap.Demap()
    clean.run(value, pilot, erase, cfg, s, False)
    assert clean.estimate == [144, 144]

    # head pilot 0 of X a quarter off, as after a step at head pilot 1
    value[0, 0] = [-value[0, 0, 1], value[0, 0, 0]]
    turned = demap.Demap()
    turned.run(value, pilot, erase, cfg, s, False)
    assert turned.estimate == [144, 144]
    assert turned.pilots_used == clean.pilots_used - 2


def test_slip_turn_and_erasure():
    lanes, s, p_len = 2, 256, 64
    cfg = fixed.Config(fmt=0, p_sel=1)
    positions, reference = slip.pilot_reference(np.array([0x7FFF, 0x1234]), s, p_len, 0, 6, 1)
    values = np.zeros((2, lanes, s, 2), dtype=np.int64)
    values[:, :, positions] = reference
    # a quarter turn from symbol 100 of lane 1 in X is undone from the pilot at 128 on
    turned = values.copy()
    turned[0, 1, 100:] = np.stack([values[0, 1, 100:, 1], -values[0, 1, 100:, 0]], axis=-1)
    p = turned
    q = np.stack([-turned[..., 1], turned[..., 0]], axis=-1)
    turn, erase = slip.run(p, q, np.array([0x7FFF, 0x1234]), cfg, s)
    assert turn[0, 1].tolist() == [0, 0, 1, 1]

    # only the last pilot confirms the new turn, so the segments from the slip on stay erased
    assert erase[0, 1].tolist() == [False, True, True, True]
    assert not erase[0, 0].any()
    assert not turn[1].any() and not erase[1].any()


def test_accept_rules():
    frames = [dict(s_half=0, bps_m=32, sof_cycle=512 * i, eof_cycle=512 * i + 511, abandoned=False) for i in range(3)]
    frames += [dict(s_half=1, bps_m=32, sof_cycle=1536 + 256 * i, eof_cycle=1536 + 256 * i + 255, abandoned=False)
               for i in range(4)]
    xpose_in.accept(frames, 512)
    assert [frame["drop_reason"] for frame in frames] == [None, None, None, "commit", "halved", None, None]


def test_dropped_first_superframe_hands_its_flag_on():
    frames = [dict(s_half=0, bps_m=32, sof_cycle=512 * i, eof_cycle=512 * i + 511, abandoned=False,
                   first_after_lock=False) for i in range(2)]
    frames += [dict(s_half=1, bps_m=32, sof_cycle=1024 + 256 * i, eof_cycle=1024 + 256 * i + 255, abandoned=False,
                    first_after_lock=(i == 0)) for i in range(4)]
    accepted = xpose_in.accept(frames, 512)
    assert [frame["drop_reason"] for frame in frames] == [None, None, "commit", "halved", None, None]
    assert [frame["first_after_lock"] for frame in accepted] == [False, False, True, False]

    # a lock S_MAX cycles or more after the last written superframe takes the halved S at once
    frames = [dict(s_half=0, bps_m=32, sof_cycle=0, eof_cycle=511, abandoned=False, first_after_lock=False)]
    frames += [dict(s_half=1, bps_m=32, sof_cycle=1024 + 256 * i, eof_cycle=1024 + 256 * i + 255, abandoned=False,
                    first_after_lock=(i == 0)) for i in range(3)]
    xpose_in.accept(frames, 512)
    assert [frame["drop_reason"] for frame in frames] == [None, None, None, None]

    # one cycle earlier the commit rows still drop it and the flag moves on
    frames[1]["sof_cycle"] = 1023
    frames[1]["first_after_lock"] = True
    accepted = xpose_in.accept(frames, 512)
    assert [frame["drop_reason"] for frame in frames] == [None, "commit", "halved", None]
    assert [frame["first_after_lock"] for frame in accepted] == [False, True]

    # an accepted superframe takes its own flag, and nothing is carried
    frames = [dict(s_half=0, bps_m=32, sof_cycle=512 * i, eof_cycle=512 * i + 511, abandoned=False,
                   first_after_lock=(i == 1)) for i in range(3)]
    assert [frame["first_after_lock"] for frame in xpose_in.accept(frames, 512)] == [False, True, False]



def test_load_requests_move_past_a_drop_and_an_abandon():
    c_one = ((1, 2, 3, 4), (5, 6, 7, 8))
    c_two = ((9, 10, 11, 12), (13, 14, 15, 16))

    def frame(index, s_half=0, bps_m=32, abandoned=False, **fields):
        return dict(s_half=s_half, bps_m=bps_m, sof_cycle=512 * index, eof_cycle=512 * index + 511,
                    abandoned=abandoned, first_after_lock=False,
                    cfg=fixed.Config(s_half=s_half, bps_m=bps_m).copy(**fields))

    # a new M drops the superframe with LOAD_C, and the next one loads its own C
    frames = [frame(0), frame(1, bps_m=16, iq_load=1, iq_c=c_one), frame(2, bps_m=16, iq_c=c_two)]
    accepted = xpose_in.accept(frames, 512)
    assert [item["drop_reason"] for item in frames] == [None, "commit", None]
    assert [(item["cfg"].iq_load, item["cfg"].iq_c) for item in accepted][1] == (1, c_two)
    assert sum(item["cfg"].iq_load for item in accepted) == 1

    # a halving commit drops two, and an abandon moves both requests once more
    frames = [frame(0), frame(1, s_half=1, iq_load=1), frame(2, s_half=1), frame(3, s_half=1, abandoned=True),
              frame(4, s_half=1, skew_load=1), frame(5, s_half=1)]
    accepted = xpose_in.accept(frames, 512)
    assert [item["drop_reason"] for item in frames] == [None, "commit", "halved", None, None, None]
    assert [(item["cfg"].iq_load, item["cfg"].skew_load) for item in accepted] == [(0, 0), (1, 1), (0, 0)]

    # with nothing dropped every superframe keeps its own bits
    frames = [frame(0, iq_load=1), frame(1), frame(2, skew_load=1)]
    accepted = xpose_in.accept(frames, 512)
    assert [(item["cfg"].iq_load, item["cfg"].skew_load) for item in accepted] == [(1, 0), (0, 0), (0, 1)]


def test_missed_head_confirmed_by_the_pilots_of_its_lane():
    lanes = 8
    miss = np.zeros(lanes, dtype=bool)
    miss[[0, 3, 5]] = True
    for s, p_len in ((512, 64), (256, 32), (512, 32), (256, 64), (512, 128), (256, 128)):
        segments = s // p_len
        erase = np.zeros((2, lanes, segments), dtype=bool)
        erase[1, 5, segments - 1] = True
        head = xpose_out.head_erase(miss, True, erase, s, p_len)
        if segments >= 8:
            # lanes 0 and 3 pass every pilot, lane 5 does not, and the tail status always erases the last
            assert np.flatnonzero(head).tolist() == [4, 5, 7]
            assert np.flatnonzero(xpose_out.head_erase(miss, False, erase, s, p_len)).tolist() == [4, 5]
        else:
            # three unconfirmed misses reach the miss count
            assert head.all() and xpose_out.head_erase(miss, False, erase, s, p_len).all()
        single = np.zeros(lanes, dtype=bool)
        single[5] = True
        assert np.flatnonzero(xpose_out.head_erase(single, False, erase, s, p_len)).tolist() == [4, 5]


@pytest.mark.parametrize("lanes", [8, 16, 128])
def test_miss_count_erases_the_superframe(lanes):
    limit = max(2, lanes // 8)
    assert xpose_out.miss_limit(lanes) == limit
    for s, p_len in ((512, 128), (512, 64)):
        segments = s // p_len
        erase = np.zeros((2, lanes, segments), dtype=bool)
        miss = np.zeros(lanes, dtype=bool)
        miss[1:2 * limit:2] = True
        # one short of the limit erases each missed sub-block and the one before it
        below = miss.copy()
        below[1] = False
        head = xpose_out.head_erase(below, False, erase, s, p_len)
        if segments >= 8:
            assert not head.any()
        else:
            assert np.flatnonzero(head).tolist() == sorted(set(np.flatnonzero(below)) | set(np.flatnonzero(below) - 1))
        # at the limit every sub-block goes, unless the pilots of the missed lanes confirm them
        head = xpose_out.head_erase(miss, False, erase, s, p_len)
        assert head.all() == (segments < 8)
        erase[1, 1, 0] = True
        assert xpose_out.head_erase(miss, False, erase, s, p_len).all() == (segments < 8)
        erase[0, 1:2 * limit:2, segments - 1] = True
        assert xpose_out.head_erase(miss, False, erase, s, p_len).all()


def test_skew_update_delay_and_freeze():
    from bitacc import skew
    lanes, s = 8, 256
    rng = np.random.default_rng(2)
    value = (2 * rng.integers(0, 4, size=(2, lanes * s, 2)) - 3) * 32 + rng.integers(-6, 7, size=(2, lanes * s, 2))
    erase = np.zeros((2, lanes * s), dtype=bool)
    cfg = fixed.Config(fmt=1, skew_mu=2)
    model = skew.Skew()
    out = model.run(value, erase, cfg, lanes)
    # the first seven beats use the reset taps, which pass the input through
    assert np.array_equal(out[:, :7 * lanes], value[:, :7 * lanes])
    model.apply_due()
    assert len(model.pending) == 6
    frozen = skew.Skew()
    frozen.run(value, erase, cfg, lanes)
    taps = frozen.acc.copy()
    frozen.run(value, erase, cfg.copy(skew_freeze=1), lanes)
    assert len(frozen.pending) == 0 and not np.array_equal(frozen.acc, taps)

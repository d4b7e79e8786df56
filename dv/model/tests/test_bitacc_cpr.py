import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import channel  # noqa: E402
import directed  # noqa: E402
import float_model  # noqa: E402
import low_level  # noqa: E402
from bitacc import fixed, foe, fsync, pll, regs, skew, top, xpose_in  # noqa: E402


def run_silent(model, lanes, s, first_after_lock, foe_delta, number=None, s_half=0, correction=0, window=0):
    # zero input slices to (1, 1) with zero error, so every integrator holds its seed for the whole superframe
    r = np.zeros((2, lanes, s, 2), dtype=np.int64)
    head = np.zeros((2, lanes), dtype=np.int64)
    cfg = fixed.Config(fmt=1, iq_freeze=(1, 1), s_half=s_half)
    model.run(r, head, cfg, s, first_after_lock, foe_delta, number, correction, window)


def test_far_lane_restarts_from_the_median_or_the_window():
    # lane 2 of X restarts from its group median, and lanes 0 to 3 of Y, half their group, from the window
    lanes, s = 8, 256
    model = pll.Lanes(lanes)
    model.sample = np.full((2, lanes), 700)
    model.mean = np.array([700, 700])
    model.group_centre = np.full((2, lanes), 5000)
    model.restarted = np.zeros((2, lanes), dtype=bool)
    model.restarted[0, 2] = True
    model.restarted[1, :4] = True
    model.scattered = pll.unsettled_lanes(model.restarted)
    run_silent(model, lanes, s, False, 2, window=-12000)
    assert model.sample[0].tolist() == [188, 188, 4488, 188, 188, 188, 188, 188]
    assert model.sample[1].tolist() == [-3072000] * 4 + [188] * 4


def test_departure_check_is_off_below_ki_10():
    # lane 3 of X holds a seed 240,000 below its group, which departs and restarts at KI 10 and 11 and is left
    # alone at KI 9, where the samples of lanes in lock spread beyond the bounds
    lanes, s = 8, 256
    r = np.zeros((2, lanes, s, 2), dtype=np.int64)
    head = np.zeros((2, lanes), dtype=np.int64)
    for ki, expected in ((9, False), (10, True), (11, True), (15, True)):
        model = pll.Lanes(lanes)
        model.sample[0, 3] = -240000
        cfg = fixed.Config(fmt=2, iq_freeze=(1, 1), pll_ki=ki)
        model.run(r, head, cfg, s, False, 0)
        assert model.sample[0, 3] == -240000
        assert model.departed[0, 3] == expected and model.restarted[0, 3] == expected
        assert model.departed.sum() == int(expected) and not model.flagged.any()
    assert not pll.drift_enabled(0, 12) and pll.drift_enabled(1, 10) and not pll.drift_enabled(2, 9)


def test_seed_is_own_sample_plus_trend():
    lanes, s = 8, 256
    model = pll.Lanes(lanes)
    model.sample = np.array([[100, 200, 300, 400, 500, 600, 700, 800], [-8, -16, 0, 8, 16, 24, 32, 40]])
    model.mean = np.array([450, 12])
    model.trend = np.array([48, -3])
    run_silent(model, lanes, s, False, 1)
    assert model.sample.tolist() == [[-108, -8, 92, 192, 292, 392, 492, 592], [-267, -275, -259, -251, -243, -235,
                                                                            -227, -219]]
    assert model.mean.tolist() == [242, -247]
    assert model.trend.tolist() == [48, -3]

    run_silent(model, lanes, s, False, 0)
    assert model.sample[0, 0] == -108 + 48 and model.sample[1, 7] == -219 - 3


def test_lost_lane_restarts_from_the_window():
    lanes, s = 8, 256
    lock = np.zeros((2, lanes, 4), dtype=bool)
    lock[0, 1, :3] = True
    lock[0, 2, 1:] = True
    lock[0, 3, 3] = True
    lock[1, 7, :] = True
    lost = pll.lost_lanes(lock)
    assert np.flatnonzero(lost[0]).tolist() == [1] and np.flatnonzero(lost[1]).tolist() == [7]
    assert pll.lost_lanes(np.ones((2, lanes, 2), dtype=bool)).all()
    assert not pll.lost_lanes(np.eye(2, dtype=bool)[None, None, 1].repeat(lanes, axis=1).repeat(2, axis=0)).any()

    model = pll.Lanes(lanes)
    model.sample = np.full((2, lanes), 700)
    model.mean = np.array([700, 700])
    model.trend = np.array([48, -3])
    model.lost = lost
    run_silent(model, lanes, s, False, 2, window=-12000)
    assert model.sample[0].tolist() == [236, -3072000, 236, 236, 236, 236, 236, 236]
    assert model.sample[1].tolist() == [185] * 7 + [-3072000]

    # the first superframe after a lock starts from its correction whatever the flags
    model.lost = np.ones((2, lanes), dtype=bool)
    run_silent(model, lanes, s, True, 0, correction=40, window=-12000)
    assert np.all(model.sample == 10240)

    # a window at the end of its range saturates
    model.lost = np.ones((2, lanes), dtype=bool)
    run_silent(model, lanes, s, False, 0, window=2**18)
    assert np.all(model.sample == 2**25 - 1)


def test_trend_is_held_over_a_window_start():
    # lane 1 of X restarts from the window, whose jump would otherwise enter the trend of X, and stays inside
    # the restart bound of its group
    lanes, s = 8, 256
    for hold, expected in ((False, (7 * 236 + 768 >> 3) - 700 + 512), (True, 48)):
        model = pll.Lanes(lanes)
        model.trend_hold = hold
        model.sample = np.full((2, lanes), 700)
        model.mean = np.array([700, 700])
        model.trend = np.array([48, -3])
        model.lost[0, 1] = True
        run_silent(model, lanes, s, False, 2, window=3)
        assert model.sample[0, 1] == 768 and model.trend.tolist() == [expected, -3]

    # the next superframe forms the trend from the means again
    run_silent(model, lanes, s, False, 1)
    assert not model.lost.any() and model.trend.tolist() == [expected, -3]

    # the first superframe after a lock takes no window, so its trend follows the lock rule
    model.trend = np.array([48, -3])
    model.lost = np.ones((2, lanes), dtype=bool)
    run_silent(model, lanes, s, True, 0, correction=40, window=-12000)
    assert not model.trend.any()


def test_first_superframe_after_a_lock_starts_from_its_correction():
    lanes, s = 8, 256
    model = pll.Lanes(lanes)
    model.sample = np.full((2, lanes), 700)
    model.mean = np.array([700, 700])
    model.trend = np.array([48, -3])
    run_silent(model, lanes, s, True, 5, correction=-3000)
    assert np.all(model.sample == -768000) and model.mean.tolist() == [-768000, -768000] and not model.trend.any()

    # the second continues the first and starts from its own samples less 256 foe_delta, with T = 0 below 64 lanes
    model.sample = -768000 + np.stack([10 * np.arange(lanes), -10 * np.arange(lanes)])
    run_silent(model, lanes, s, False, -3000)
    assert model.sample[0].tolist() == (10 * np.arange(lanes)).tolist() and not model.trend.any()
    assert model.sample[1, 7] == -70 and model.mean.tolist() == [35, -35]

    # the third forms the trend from the means of the second and the third
    model.mean = model.mean - 10
    run_silent(model, lanes, s, False, 1)
    assert model.sample[0, 0] == -256 and model.trend.tolist() == [10, 10]

    # a correction at either end of its range needs no saturation
    run_silent(model, lanes, s, True, 0, correction=-2**17)
    assert np.all(model.sample == -2**25)
    run_silent(model, lanes, s, True, 0, correction=2**17 - 1)
    assert np.all(model.sample == 256 * (2**17 - 1))

    # a new lock without a prepared update starts from zero
    run_silent(model, lanes, s, True, 0)
    assert not model.sample.any() and not model.trend.any()


def test_second_superframe_dropped_after_a_lock():
    lanes, s = 8, 256
    model = pll.Lanes(lanes)
    run_silent(model, lanes, s, True, 0, number=1, correction=4)
    assert np.all(model.sample == 1024)

    # 2 was dropped, so 3 is the second superframe in the lanes and also takes out the correction of 1
    model.sample = np.full((2, lanes), 900)
    run_silent(model, lanes, s, False, 2, number=3)
    assert np.all(model.sample == 900 - 256 * 6) and not model.trend.any()

    run_silent(model, lanes, s, False, 1, number=4)
    assert np.all(model.sample == 900 - 256 * 7) and not model.trend.any()


def test_first_superframe_after_an_abandon_starts_from_its_correction():
    lanes, s = 8, 256
    model = pll.Lanes(lanes)
    run_silent(model, lanes, s, True, 0, number=1, correction=-3000)
    assert np.all(model.sample == -768000)

    # 2 was abandoned by a loss of lock, and 3 is the first of the next lock
    run_silent(model, lanes, s, True, 2000, number=3, correction=2000)
    assert np.all(model.sample == 512000)

    model.sample = 512000 + np.stack([10 * np.arange(lanes)] * 2)
    run_silent(model, lanes, s, False, 2000, number=4)
    assert model.sample[0].tolist() == (10 * np.arange(lanes)).tolist() and not model.trend.any()


def test_trend_after_a_lock_is_the_lane_slope():
    lanes, s = 128, 256
    model = pll.Lanes(lanes)
    run_silent(model, lanes, s, True, 0)
    assert not model.trend.any()

    # g = 10 k: G_lo = 20160 and G_hi = 61120, so 40960 >>> 5 = 1280; Y differs by -33 and rounds down to -2
    model.sample = np.stack([10 * np.arange(lanes), np.zeros(lanes, dtype=np.int64)])
    model.sample[1, 0] = 33
    run_silent(model, lanes, s, False, 0)
    assert model.trend.tolist() == [1280, -2]

    # the third starts with the slope and forms its trend from the means
    run_silent(model, lanes, s, False, 0)
    assert model.sample[0, :3].tolist() == [1280, 1290, 1300] and model.trend.tolist() == [1280, -2]

    # both halves at opposite limits saturate the slope
    model = pll.Lanes(lanes)
    run_silent(model, lanes, s, True, 0)
    model.sample = np.full((2, lanes), 2**25 - 1)
    model.sample[0, lanes // 2:] = -2**25
    model.sample[1, :lanes // 2] = -2**25
    run_silent(model, lanes, s, False, 0)
    assert model.trend.tolist() == [-2**25, 2**25 - 1]

    # at LANES = 8 the slope is mostly noise and the trend stays 0
    lanes = 8
    model = pll.Lanes(lanes)
    run_silent(model, lanes, s, True, 0)
    model.sample = np.array([[100, 200, 300, 400, 500, 600, 700, 800]] * 2)
    run_silent(model, lanes, s, False, 0)
    assert not model.trend.any()


def test_trend_is_held_across_a_gap_or_a_change_of_s():
    lanes, s = 8, 256
    model = pll.Lanes(lanes)
    model.sample = np.array([[100, 200, 300, 400, 500, 600, 700, 800], [-8, -16, 0, 8, 16, 24, 32, 40]])
    model.mean = np.array([450, 12])
    model.trend = np.array([48, -3])
    model.number = 5

    # superframe 6 was dropped, so 7 starts with the trend and keeps it instead of forming one over two periods
    run_silent(model, lanes, s, False, 1, number=7)
    assert model.sample.tolist() == [[-108, -8, 92, 192, 292, 392, 492, 592], [-267, -275, -259, -251, -243, -235,
                                                                            -227, -219]]
    assert model.trend.tolist() == [48, -3]

    # 8 halves S, so the trend is halved with the period
    run_silent(model, lanes, s // 2, False, 0, number=8, s_half=1)
    assert model.sample[0, 0] == -60 and model.trend.tolist() == [24, -2]

    # 9 continues 8, so its trend comes from the means again
    run_silent(model, lanes, s // 2, False, 2, number=9, s_half=1)
    assert model.sample[0, 0] == -60 + 24 - 512 and model.trend.tolist() == [24, -2]

    # 10 doubles S
    run_silent(model, lanes, s, False, 0, number=10)
    assert model.trend.tolist() == [48, -4]


def test_numbers_wrap_at_256():
    lanes, s = 8, 256
    model = pll.Lanes(lanes)
    model.trend = np.array([64, 64])
    model.number = 255
    run_silent(model, lanes, s, False, 0, number=256)
    assert model.sample[0, 0] == 64 and model.number == 0


def test_seed_saturates():
    lanes, s = 8, 256
    model = pll.Lanes(lanes)
    model.sample = np.full((2, lanes), 2**25 - 10)
    model.trend = np.array([100, -100])
    run_silent(model, lanes, s, False, 0)
    assert np.all(model.sample[0] == 2**25 - 1) and np.all(model.sample[1] == 2**25 - 110)


def awgn_16qam(rng, shape, snr_db):
    level = 2 * rng.integers(0, 4, size=shape + (2,)) - 3
    sigma = np.sqrt(10 / 10 ** (snr_db / 10) / 2)
    return np.round((level + sigma * rng.standard_normal(level.shape)) * 32).astype(np.int64)


def test_c_is_not_shrunk_by_noise():
    lanes, s = 8, 512
    rng = np.random.default_rng(11)
    model = pll.Lanes(lanes)
    head = np.zeros((2, lanes), dtype=np.int64)
    cfg = fixed.Config(fmt=1, pll_kp=6, pll_ki=12)
    for index in range(6):
        model.run(awgn_16qam(rng, (2, lanes, s), 16.5), head, cfg, s, index == 0, 0)

    # a regressor of y would settle near 0.978 of identity at this SNR
    diagonal = model.c[:, [0, 3]] / 0x4000
    assert abs(diagonal.mean() - 1) < 0.004
    assert np.all(np.abs(diagonal - 1) < 0.015)
    assert np.all(np.abs(model.c[:, 1:3]) < 0.015 * 0x4000)


def test_skew_update_uses_neighbour_decisions():
    lanes = 8
    value = np.zeros((2, lanes * 256, 2), dtype=np.int64)
    value[:, :lanes] = [[-70, 20], [5, 90], [40, -33], [-100, 1], [34, 30], [96, -97], [-2, 64], [66, 0]]
    erase = np.zeros((2, lanes * 256), dtype=bool)
    model = skew.Skew()
    model.run(value[:, :lanes], erase[:, :lanes], fixed.Config(fmt=1, skew_mu=4), lanes)
    issued, update = model.pending[0]
    assert issued == 0

    # slot 4 is (34, 30), decided to (32, 32), so e_I < 0 and e_Q > 0
    decisions_i = [32, 32, -96, 32, 96, -32, 96]
    decisions_q = [96, -32, 32, 32, -96, 96, 32]
    expected_i = [fixed.rnd(-d * 256, 4) for d in decisions_i[::-1]]
    expected_q = [fixed.rnd(d * 256, 4) for d in decisions_q[::-1]]
    assert update[0, 0].tolist() == expected_i
    assert update[0, 1].tolist() == expected_q


def test_skew_centre_tap_is_not_shrunk_by_noise():
    lanes, s = 8, 256
    rng = np.random.default_rng(4)
    model = skew.Skew()
    cfg = fixed.Config(fmt=1)
    for _ in range(8):
        value = awgn_16qam(rng, (2, lanes * s), 16.5)
        model.run(value, np.zeros((2, lanes * s), dtype=bool), cfg, lanes)
    centre = model.acc[..., 3] / (1024 * 256)
    assert np.all(np.abs(centre - 1) < 0.01)


def test_c_reaches_the_float_model_in_2_18_symbols():
    # five superframes reach the lanes, the fourth ends at 2^18 symbols per polarization
    case = channel.Case.load("qam16_impaired", superframes=6, tone_cross=3 * 65536)
    received = channel.run(case)
    cfg = regs.config_from_case(case, 512)
    records = fsync.run(received.beats, cfg, case.lanes, 512, ())
    foe.run(records, np.moveaxis(received.beats, 0, 1).reshape(2, -1, 2), case.lanes, 512)
    frames = top.superframes(records, np.flatnonzero(received.valid), case.lanes, 512)
    back = top.Back(case.lanes)
    for frame in xpose_in.accept(frames, 512)[:4]:
        back.run(frame)
    c = back.pll.c / 2**14

    reference = channel.Case.load("qam16_impaired", superframes=12, tone_cross=6 * 65536)
    converged = float_model.run(channel.run(reference), float_model.Settings(**reference.model)).c_final.reshape(2, 4)
    for pol in range(2):
        assert np.linalg.norm(c[pol] - converged[pol]) / np.linalg.norm(converged[pol]) < 0.02
        assert np.linalg.norm(np.array([1, 0, 0, 1]) - converged[pol]) / np.linalg.norm(converged[pol]) > 0.05


def test_skew_converges_in_64qam_at_0_2t():
    # about 17% of the decided window inputs are wrong here, and the update still reaches the least-squares taps
    lanes, s, frames, g = 8, 512, 24, 4
    rng = np.random.default_rng(5)
    count = lanes * s * frames
    levels = np.arange(-7, 8, 2)
    sent = rng.choice(levels, count) + 1j * rng.choice(levels, count)
    sigma = np.sqrt(42 / 10 ** (25.58 / 10) / 2)
    received = channel.apply_skew(sent, 0.2) + sigma * (rng.standard_normal(count) + 1j * rng.standard_normal(count))
    value = np.round(np.stack([received.real, received.imag], axis=-1) * 2**g).astype(np.int64)
    value = np.stack([value, value])
    truth = np.stack([sent.real, sent.imag], axis=-1) * 2**g
    assert 0.15 < np.mean(fixed.slicer(value[0], 2) != truth) < 0.2

    model = skew.Skew()
    cfg = fixed.Config(fmt=2, skew_mu=6)
    errors = []
    for index in range(frames):
        part = slice(index * lanes * s, (index + 1) * lanes * s)
        out = model.run(value[:, part], np.zeros((2, lanes * s), dtype=bool), cfg, lanes)
        errors.append(np.mean(np.any(fixed.slicer(out[0], 2) != truth[part], axis=-1)))
    assert errors[0] > 0.05 and np.mean(errors[-8:]) < 1.5e-3
    assert np.abs(model.acc[0] / 2**18 - float_model.skew_inverse(0.2)).max() < 0.025


def test_off_diagonal_held_while_a_diagonal_term_saturates():
    cases = [
        ([32760, 1000, 1000, 16384], [20, 50, 50, 10], [32767, 1000, 1000, 16394]),
        ([16384, -200, -200, -32760], [5, 40, 40, -20], [16389, -200, -200, -32768]),
        ([32767, 500, 500, 32767], [-5, 30, 30, -5], [32762, 530, 530, 32762]),
        ([16384, 32760, 32760, 16384], [1, 20, 20, 1], [16385, 32767, 32767, 16385]),
        ([16384, 0, 0, 16384], [100, -30, -30, 90], [16484, -30, -30, 16474]),
    ]
    for c, step, expected in cases:
        assert pll.step_c(np.array(c), np.array(step)).tolist() == expected


def test_low_level_qpsk_keeps_c_full_rank():
    # at 0.2 of the level the diagonal stays at its limit, and at IQ MU 4 a free off-diagonal walked to +/-2
    case, _ = directed.load("top_dir_level_qpsk", 8)
    case.model["iq_mu"] = 4
    received = low_level.scale_input(channel.run(case), 0.2)
    rows, c = low_level.bit_accurate(case, received, 32)
    assert sum(wrong for _, wrong, _ in rows) == 0
    assert np.all(c[:, [0, 1], [0, 1]] > 1.99)
    assert np.all(np.linalg.det(c) > 3.5)

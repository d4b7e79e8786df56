import numpy as np

import step_probe
from bitacc import pll
from bitacc.fixed import Config, PHASE_MOD


def test_angle_walk_of_a_lane_that_turns_back_between_two_pilots():
    p = 64
    j = np.arange(4 * p)
    angle = np.full((2, 1, 4 * p), 10)
    angle[..., :p] += (j[:p] % 3) - 1

    # a quarter turn back over 30 symbols in segment 1, and a walk through zero in segment 2
    ramp = np.clip(j - (p + 20), 0, 30) * 128 // 30
    angle[..., p:] = 10 - ramp[p:]
    angle[..., 2 * p:] = (np.arange(2 * p) // 8 - 4) % 512
    walks = step_probe.turn_walks(angle % 512, p)
    assert walks.shape == (2, 1, 3)
    assert walks[0, 0, 0] == 2
    assert walks[0, 0, 1] == 128
    assert walks[0, 0, 2] == 8

    unwrap = np.zeros((2, 1, 4 * p), dtype=np.int64)
    unwrap[..., p + 40:] = 1
    unwrap[..., p + 45:] = 2
    assert step_probe.unwrap_steps(unwrap, p)[0, 0].tolist() == [0, 2, 0]


def test_phase_statistic_against_the_line_between_the_pilots():
    p = 64
    j = np.arange(4 * p)
    theta = 2 * j + np.where((j >= 100) & (j < 2 * p + 1), 128, 0) + np.where(j > 2 * p, 128, 0)
    walks = step_probe.turn_walks(np.zeros((1, 1, 4 * p)), p, theta=(theta % 512)[None, None])
    assert walks[0, 0, 0] == 0
    assert walks[0, 0, 1] == 70
    assert walks[0, 0, 2] == 0


def test_rebuilt_pll_phase_ends_where_the_lane_ends():
    rng = np.random.default_rng(5)
    lanes = pll.Lanes(2)
    cfg = Config(fmt=2, pll_kp=5, pll_ki=11, pll_joint=1)
    r = rng.integers(-600, 600, size=(2, 2, 64, 2))
    head = rng.integers(0, PHASE_MOD, size=(2, 2))
    lanes.run(r, head, cfg, 64, False, 0)
    theta = step_probe.lane_phases(lanes.initial, head, lanes.error, cfg)
    assert np.allclose(theta[..., 0], head * 512 / PHASE_MOD)
    # the end difference of the last lane holds ph of its last phase alone
    last = ((np.round(theta[:, -1, -1] * PHASE_MOD / 512).astype(np.int64) + 512) % PHASE_MOD) >> 11
    assert np.array_equal(lanes.end[:, -1], (-last) % 512)

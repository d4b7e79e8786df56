import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import float_model  # noqa: E402
from bitacc import fixed, slip, xpose_out  # noqa: E402

FORMATS = ("qpsk", "16qam", "64qam")


def bitacc_check(points, reference, fmt):
    p = np.asarray(points, dtype=np.int64)
    q = np.stack([-p[..., 1], p[..., 0]], axis=-1)
    return slip.pilot_turns(p, q, np.asarray(reference, dtype=np.int64), fmt)


def float_check(points, reference, fmt):
    p = np.asarray(points, dtype=float) @ np.array([1, 1j])
    target = np.asarray(reference, dtype=float) @ np.array([1, 1j])
    return float_model.pilot_check(p, 1j * p, target, FORMATS[fmt])[:2]


def both_models(points, reference, fmt):
    # points and reference in grid units, scaled to input lsbs for the bit-accurate model
    unit = 1 << fixed.GRID_SHIFT[fmt]
    points = np.asarray(points, dtype=float)
    reference = np.asarray(reference, dtype=float)
    lsb = np.round(points * unit).astype(np.int64)
    bit_turn, bit_pass = bitacc_check(lsb, (reference * unit).astype(np.int64), fmt)
    float_turn, float_pass = float_check(points, reference, fmt)
    assert np.array_equal(bit_turn, float_turn)
    assert np.array_equal(bit_pass, float_pass)
    return bit_turn, bit_pass


def test_16qam_pilot_moved_inward_passes():
    pilots = [[3, 3], [3, -3], [-3, 3], [-3, -3]]
    inward = [[x - 1.2 * np.sign(x), y - 1.2 * np.sign(y)] for x, y in pilots]
    turn, passed = both_models(inward, pilots, 1)
    assert passed.all() and not turn.any()

    # the old rule sliced 1.8 to the inner level
    assert not np.any(fixed.slicer(np.round(np.array(inward) * 32).astype(np.int64), 1) == np.array(pilots) * 32)


def test_16qam_inner_points_fail():
    points = [[1, 1], [1, 3], [3, 1], [-1, -1], [-3, 1]]
    pilots = [[3, 3], [3, 3], [3, 3], [-3, -3], [-3, 3]]
    _, passed = both_models(points, pilots, 1)
    assert not passed.any()


def test_16qam_margin_edge_in_lsbs():
    _, passed = bitacc_check([[48, 96], [47, 96], [96, 48], [96, 47]], [[96, 96]] * 4, 1)
    assert passed.tolist() == [True, False, True, False]


def test_qpsk_pilots_pass_off_the_axes_and_away_from_the_origin():
    rng = np.random.default_rng(11)
    points = rng.integers(-2048, 2048, size=(4000, 2))
    points[:40, rng.integers(0, 2)] = 0
    points[40:400] = rng.integers(-24, 25, size=(360, 2))
    pilots = (2 * rng.integers(0, 2, size=(4000, 2)) - 1) * 64
    expected = (points != 0).all(axis=-1) & (np.abs(points).sum(axis=-1) >= 32)
    assert 0 < expected[40:400].sum() < 360
    _, passed = bitacc_check(points, pilots, 0)
    assert np.array_equal(passed, expected)
    _, passed = float_check(points / 64, pilots / 64, 0)
    assert np.array_equal(passed, expected)

    # a zero component fails in every turn, and so does weak noise near the origin
    edge = [[0, 0], [0, 40], [-40, 0], [0, -40], [40, 0], [1, 1], [-15, 16], [16, 16], [-1, 31], [31, -1]]
    _, passed = bitacc_check(edge, [[64, 64]] * 10, 0)
    assert passed.tolist() == [False] * 7 + [True] * 3


def test_silent_qpsk_sub_block_is_erased_and_leaves_its_missed_head_unconfirmed():
    lanes, s, period = 3, 256, 32
    seeds = np.array([0x7FFF, 0x1234, 0x0F0F])
    cfg = fixed.Config(fmt=0, s_half=1, p_sel=0)
    positions, reference = slip.pilot_reference(seeds, s, period, 0, 6, 1)
    values = np.zeros((2, lanes, s, 2), dtype=np.int64)
    values[:, :, positions] = reference

    # lane 1 silent throughout, lane 2 from symbol 100 in X only
    values[:, 1] = 0
    values[0, 2, 100:] = 0
    q = np.stack([-values[..., 1], values[..., 0]], axis=-1)
    turn, erase = slip.run(values, q, seeds, cfg, s)
    assert not erase[:, 0].any() and not turn.any()
    assert erase[:, 1].all()
    assert erase[0, 2].tolist() == [False] * 3 + [True] * 5 and not erase[1, 2].any()

    # the heads of the silent lanes miss, and their pilots confirm neither
    miss = np.array([False, True, True])
    assert xpose_out.unconfirmed(miss, erase, s, period).tolist() == [False, True, True]
    assert xpose_out.head_erase(miss, False, erase, s, period).all()


def test_64qam_component_of_3_fails_and_5_passes():
    points = [[3, 7], [7, 3], [5, 7], [7, 5], [5, 5], [-5, 3]]
    pilots = [[7, 7], [7, 7], [7, 7], [7, 7], [7, 7], [-7, 7]]
    _, passed = both_models(points, pilots, 2)
    assert passed.tolist() == [False, False, True, True, True, False]

    _, passed = bitacc_check([[64, 112], [63, 112]], [[112, 112]] * 2, 2)
    assert passed.tolist() == [True, False]


def test_turned_pilot_passes_with_its_turn():
    # a pilot turned back by a quarter turn is found by q'' (k = 1)
    pilots = np.array([[3.0, 3.0], [-3.0, 3.0], [1.6, -3.0]])
    received = np.stack([pilots[:, 1], -pilots[:, 0]], axis=-1) * 0.9
    turn, passed = both_models(received, [[3, 3], [-3, 3], [3, -3]], 1)
    assert turn.tolist() == [1, 1, 1]
    assert passed.tolist() == [True, True, False]


def test_failed_body_pilot_erases_both_segments():
    lanes, s, period = 2, 256, 64
    seeds = np.array([0x7FFF, 0x1234])
    cfg = fixed.Config(fmt=1, p_sel=1)
    positions, reference = slip.pilot_reference(seeds, s, period, 1, 5, 3)
    values = np.zeros((2, lanes, s, 2), dtype=np.int64)
    values[:, :, positions] = reference

    # lane 0 of X: pilot at 128 lands on the inner ring, pilot at 64 just inside the margin
    at_128 = list(positions).index(128)
    values[0, 0, 128] = np.sign(reference[0, 0, at_128]) * 32
    at_64 = list(positions).index(64)
    values[0, 0, 64] = np.sign(reference[0, 0, at_64]) * 50
    q = np.stack([-values[..., 1], values[..., 0]], axis=-1)
    turn, erase = slip.run(values, q, seeds, cfg, s)
    assert erase[0, 0].tolist() == [False, True, True, False]
    assert not turn.any()
    assert not erase[1].any() and not erase[0, 1].any()


def test_qpsk_guard_margin():
    """A QPSK pilot is strong from 3/8 of a grid unit (24 lsbs) on its side, in both models."""
    unit = 1 << fixed.GRID_SHIFT[0]
    points = np.array([[0.375, 1.0], [0.36, 1.0], [1.0, 0.375], [1.0, -0.1]])
    reference = np.array([[1, 1]] * 4)
    lsb = np.round(points * unit).astype(np.int64)
    q = np.stack([-lsb[..., 1], lsb[..., 0]], axis=-1)
    strong = slip.pilot_strong(lsb, q, reference * unit, 0)
    assert strong.tolist() == [True, False, True, False]
    p = points @ np.array([1, 1j])
    float_strong = float_model.pilot_check(p, 1j * p, reference @ np.array([1, 1j]), FORMATS[0])[2]
    assert float_strong.tolist() == [True, False, True, False]


def test_loose_64qam_pilot_erases_both_segments_and_keeps_the_rules_that_use_passing_pilots():
    lanes, s, period = 2, 512, 64
    seeds = np.array([0x7FFF, 0x1234])
    cfg = fixed.Config(fmt=2, p_sel=1)
    positions, reference = slip.pilot_reference(seeds, s, period, 2, 4, 7)
    values = np.zeros((2, lanes, s, 2), dtype=np.int64)
    values[:, :, positions] = reference

    # lane 0 of X: pilot at 192 turned so that its magnitudes differ by 48, pilot at 320 by 47
    at_192 = list(positions).index(192)
    values[0, 0, 192, 0] = np.sign(reference[0, 0, at_192, 0]) * 64
    at_320 = list(positions).index(320)
    values[0, 0, 320, 1] = np.sign(reference[0, 0, at_320, 1]) * 65
    # lane 1 of Y: the last pilot is loose
    at_448 = list(positions).index(448)
    values[1, 1, 448, 1] = np.sign(reference[1, 1, at_448, 1]) * 64
    q = np.stack([-values[..., 1], values[..., 0]], axis=-1)
    events = {}
    turn, erase = slip.run(values, q, seeds, cfg, s, events)
    assert erase[0, 0].tolist() == [False, False, True, True, False, False, False, False]
    assert erase[1, 1].tolist() == [False] * 6 + [True, True]
    assert not turn.any()
    assert not erase[1, 0].any() and not erase[0, 1].any()
    assert not events["foreign"].any()

    # the same pilots pass the 16-QAM rules unchanged, and a loose pilot is no failed pilot
    loose = slip.pilot_loose(values[:, :, positions], q[:, :, positions], reference, 2)
    assert loose.sum() == 2 and loose[0, 0, at_192] and loose[1, 1, at_448]
    assert slip.pilot_turns(values[:, :, positions], q[:, :, positions], reference, 2)[1].all()
    assert not slip.pilot_loose(values[:, :, positions], q[:, :, positions], reference, 1).any()


def test_loose_bound_agrees_with_the_float_model():
    # a corner pilot of 64-QAM at (7, 7) grid units, one component moved inward
    for moved, expect in ((3.0, True), (2.9375, False), (0.5, False)):
        p = np.array([(7.0 - moved) + 7.0j])
        target = np.array([7.0 + 7.0j])
        _, passed, _, loose = float_model.pilot_check(p, 1j * p, target, "64qam")
        assert passed[0] and loose[0] == expect
        lsb = np.array([[int(round((7.0 - moved) * 16)), 112]])
        q = np.stack([-lsb[..., 1], lsb[..., 0]], axis=-1)
        assert slip.pilot_loose(lsb, q, np.array([[112, 112]]), 2)[0] == expect
